Debug AXI manager
=================

``rtl/dbg``: ``hk_dbg_mgr`` (the AXI manager and its transfer control) and ``hk_dbg_regs`` (its
register-bus block and the data buffers). One instance per crossbar, in both configurations.

Purpose
-------

The debug manager lets software (or a debugger on the APB bus) read and write any subordinate
through the fabric, with the same address decoding, firewall checks and arbitration as the
manager ports, without a manager of its own on the chip. It is a bring-up and diagnostic aid: one
transfer at a time, up to 16 beats at the fabric width.

Place in the fabric
-------------------

* It is **fabric manager ``NUM_MGR``** (the architecture specification, "Fabric managers"): the
  manager ports are fabric managers 0 to ``NUM_MGR - 1``, the debug manager is the next index.
  ``CFG3`` reports ``NUM_FMGR = NUM_MGR + 1`` and ``DBG_IDX = NUM_MGR``.
* Its AXI interface runs at the fabric width (``DATA_W``) on the fabric clock and connects to a
  manager node (``hk_mgr_node``) of its own, so decoding, the ID remapper, the reorder units, the
  request crossbar, the firewalls, the two-level arbiters and the response crossbar treat it as
  any other manager. It has no clock or width converter and no QoS regulator.
* The firewall masks (``REGION_PERM`` bit ``NUM_MGR``), the TDMA slot tables (slot value
  ``NUM_MGR + 1``) and the send limits name it by its index. The fault log records its decode
  errors and denials with manager index ``NUM_MGR``.
* The performance monitor's manager-port groups and the trace's manager-side sources observe the
  manager ports only; the debug manager's transactions are seen by groups bound to subordinate
  ports and by the subordinate-side trace events, with manager index ``NUM_MGR``.

Transfer
--------

Registers (``doc/registers.rst``, "Debug manager registers"): ``DBG_ADDR_LO``/``DBG_ADDR_HI``
(start address), ``DBG_CFG`` (LEN, SIZE, BURST, WRITE, PROT, QOS, CACHE), ``DBG_CMD`` (START),
``DBG_STATUS`` and the buffers ``DBG_WBUF`` and ``DBG_RBUF`` (16 beats of ``DATA_W`` bits each).

A write of ``DBG_CMD.START = 1``:

* while ``BUSY = 1``: is refused. ``REFUSED`` is set, the ``DBG_ERR`` interrupt event pulses, the
  transfer in progress is not affected.
* with illegal attributes: is refused and nothing is issued. ``BAD_PROG`` is set and ``DBG_ERR``
  pulses. Illegal: ``SIZE > clog2(DATA_W/8)``; ``BURST = 3``; ``BURST = WRAP`` with ``LEN`` not
  1, 3, 7 or 15, or with an address not aligned to ``2**SIZE``; ``BURST = INCR`` whose bytes
  from the address aligned down to ``2**SIZE`` cross a 4 KB boundary.
* otherwise: ``BUSY`` is 1 from the cycle the write takes effect, and the manager issues one
  transaction with ``AxADDR = {DBG_ADDR_HI, DBG_ADDR_LO}`` (ADDR_W bits), ``AxLEN = LEN``,
  ``AxSIZE = SIZE``, ``AxBURST = BURST``, ``AxPROT``, ``AxQOS``, ``AxCACHE`` from ``DBG_CFG``,
  AXI ID 0, ``AxLOCK = 0``, ``AxUSER = 0``, ``AWATOP = 0``.

Write (``WRITE = 1``): AW, then the ``LEN + 1`` W beats (W may be presented in the same cycle as
AW or later; the node holds W until its AW is granted). Beat ``n`` carries ``WDATA`` = beat
``n`` of ``DBG_WBUF`` (all ``DATA_W`` bits) and ``WSTRB`` = the byte lanes of the bytes that beat
transfers by the AMBA AXI protocol specification's rules ("Transfer address", "Narrow transfers",
"Unaligned transfers"): the beat's address by the burst type (FIXED: the start address every
beat; INCR: the start address aligned down to ``2**SIZE`` plus ``n * 2**SIZE``, except beat 0 at
the start address; WRAP: as INCR, wrapped at the ``(LEN + 1) * 2**SIZE`` boundary), lanes from
that address up to the next ``2**SIZE`` boundary, within the ``DATA_W/8`` lanes. ``WLAST`` on beat
``LEN``. The transfer completes at the B handshake: ``RESP = BRESP``.

Read (``WRITE = 0``): AR; beat ``n`` of R is stored whole (``DATA_W`` bits) in beat ``n`` of
``DBG_RBUF``, beats above ``LEN`` keep their contents. ``RRESP`` of every beat is looked at:
``RESP`` is the first ``RRESP`` that is not OKAY, or OKAY. The transfer completes at the R beat
with ``RLAST``; ``RBEATS`` counts the beats received.

At completion: ``BUSY = 0``, ``DONE = 1``, ``RESP`` and ``RBEATS`` (read) updated, ``RESP_ERR = 1``
when ``RESP`` is SLVERR or DECERR; the ``DBG_DONE`` interrupt event pulses, and ``DBG_ERR`` pulses
too when ``RESP_ERR`` was set by this transfer. BREADY and RREADY are always high: the debug
manager never back-pressures responses. A response with an error never hangs the manager; a
subordinate that never answers leaves ``BUSY = 1`` (the outstanding-transaction snapshot shows
the age of the debug manager's transaction).

Register rules
--------------

* Byte strobes are honoured on every RW register and buffer word; the W1C bits and ``DBG_CMD`` act
  on a write with strobe lane 0.
* While ``BUSY = 1``, writes to ``DBG_ADDR_LO``, ``DBG_ADDR_HI``, ``DBG_CFG`` and ``DBG_WBUF`` are
  ignored and answered with ``pslverr``: the transfer's attributes and data cannot change under
  it. ``DBG_STATUS`` (W1C) and ``DBG_CMD`` stay writable; every register stays readable, and
  ``DBG_RBUF`` reads return the beats received so far.
* Reset values are 0 except ``DBG_CFG.BURST = 1`` (INCR); ``DBG_WBUF`` and ``DBG_RBUF`` read 0
  until written.
* No PPROT rule: the firewall checks the debug manager's transactions with the AxPROT programmed
  in ``DBG_CFG``; access to the registers themselves is an integration decision (the integration
  guide, "Debug manager").

Microarchitecture
-----------------

The unit page's module headers state the implementation; the requirements on it:

* The buffers are datapath registers with enables (16 x ``DATA_W`` bits each), with a valid bit
  per buffer word (reset) so that unwritten words read 0; the register-bus read path is
  registered (the answer within the bus's 8 cycles) and its multiplexer is a tree.
* The AXI outputs come from registers; the attribute check at START is a registered comparison
  (no combinational path from the register bus to AXI outputs).
* Latency: AR or AW is presented to the node no more than 3 cycles after the START write's
  acknowledge; W beat ``n + 1`` follows beat ``n`` in the next cycle while WREADY is high.
