Debug AXI manager
=================

``rtl/dbg``: ``hk_dbg_mgr`` (the AXI manager and its transfer control, with ``hk_dbg_axi``) and
``hk_dbg_regs`` (its register-bus block and the data buffers). One instance per crossbar, in both
configurations.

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
* The performance monitor's manager-port groups and the trace's sources observe the manager
  ports only: the debug manager's transactions are counted by groups bound to subordinate
  ports and do not reach the trace (its request and response sources sit at the manager
  ports' nodes).

Transfer
--------

Registers (``doc/registers.rst``, "Debug manager registers"): ``DBG_ADDR_LO``/``DBG_ADDR_HI``
(start address), ``DBG_CFG`` (LEN, SIZE, BURST, WRITE, PROT, QOS, CACHE), ``DBG_CMD`` (START,
ABORT), ``DBG_STATUS``, ``DBG_TIMEOUT`` (LIMIT) and the buffers ``DBG_WBUF`` and ``DBG_RBUF``
(16 beats of ``DATA_W`` bits each).

A write of ``DBG_CMD.START = 1``:

* while ``BUSY = 1`` or ``DRAIN = 1`` (section "Time-out"): is refused. ``REFUSED`` is set, the
  ``DBG_ERR`` interrupt event pulses, the transfer in progress is not affected.
* with illegal attributes: is refused and nothing is issued. ``BAD_PROG`` is set and ``DBG_ERR``
  pulses. Illegal: ``SIZE > clog2(DATA_W/8)``; ``BURST = 3``; ``BURST = WRAP`` with ``LEN`` not
  1, 3, 7 or 15, or with an address not aligned to ``2**SIZE``; ``BURST = INCR`` whose bytes
  from the address aligned down to ``2**SIZE`` cross a 4 KB boundary.
* otherwise: ``BUSY`` is 1 from the cycle the write takes effect, and the manager issues one
  transaction with ``AxADDR = {DBG_ADDR_HI, DBG_ADDR_LO}`` (ADDR_W bits), ``AxLEN = LEN``,
  ``AxSIZE = SIZE``, ``AxBURST = BURST``, ``AxPROT`` (section "Security"), ``AxQOS``,
  ``AxCACHE`` from ``DBG_CFG``, AXI ID 0, ``AxLOCK = 0``, ``AxUSER = 0``, ``AWATOP = 0``.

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
the age of the debug manager's transaction) until the time-out, if one is programmed.

Security
~~~~~~~~

The secure bit of the debug manager's requests follows the requester that started them:
``AxPROT[1]`` (1 = non-secure) is ``DBG_CFG.PROT[1] OR PPROT[1]`` of the APB write that set
START, ``AxPROT[0]`` and ``AxPROT[2]`` are ``DBG_CFG.PROT[0]`` and ``DBG_CFG.PROT[2]``. The rule
forces, it does not refuse: a non-secure START write (PPROT[1] = 1) is decided like any START
(refusals by BUSY, DRAIN and the attribute check only) and issues a non-secure access whatever
``DBG_CFG.PROT[1]`` holds; a secure START write issues the programmed bit. ``DBG_CFG`` reads back
as written; ``DBG_STATUS.NONSEC`` shows the PPROT[1] of the last accepted START (the forced bit
of the transfer in progress or last done). So a non-secure requester cannot issue a secure
access through the debug manager, and the firewalls judge the bit the manager really issued. The
PPROT reaches the block on the register bus (``rb_prot``, the access's PPROT, as the firewall
registers use it).

Abort
~~~~~

A write of ``DBG_CMD.ABORT = 1`` (strobe lane 0), decided in cycle 1 of the write like START:

* while ``BUSY = 0``: is ignored (no status change, no error);
* while ``BUSY = 1``: the transfer is marked aborted. The debug manager issues nothing more and
  keeps every AXI handshake it owes: an AWVALID or ARVALID that is high stays high until its
  handshake (the AXI rule), and a write whose AW is valid sends all its LEN + 1 W beats (the
  manager node counts the W beats of every burst by AWLEN, the manager port page, "Manager
  protocol faults", so a burst cannot end early). It then waits for the responses in flight
  (the B, or every R beat to RLAST; BREADY and RREADY stay 1; R beats are still stored) and
  completes as a transfer does, with these differences: ``ABORTED = 1`` instead of
  ``DONE = 1``, and the ``DBG_ERR`` interrupt event pulses instead of ``DBG_DONE``; ``RESP``,
  ``RESP_ERR`` and ``RBEATS`` are updated as at a completion.

The debug manager has one transaction and its address handshake is presented in the cycle of
the START write's acknowledge, before any ABORT write can be decided, so ABORT ends a transfer
at its own completion; it cannot shorten one whose subordinate does not answer: the time-out
does that. A START and an ABORT in one write: the START is decided as above (refused while
BUSY), the ABORT acts on the transfer that is in progress at the decision (none when the START
is accepted).

Time-out
~~~~~~~~

``DBG_TIMEOUT.LIMIT`` (32 bits, reset 0) is a cycle limit for the whole transfer; 0 = no
time-out. Cycle T is the cycle of ``start_o`` (cycle 2 of the START write). If the transfer's
completion event (the B handshake once the AW and every W beat have gone, or the R beat with
RLAST) has not happened in cycles T + 1 to T + LIMIT - 1, the transfer *times out* in cycle
T + LIMIT (a completion event in cycle T + LIMIT itself wins). LIMIT is sampled at the START:
DBG_TIMEOUT is held like DBG_CFG while BUSY or DRAIN.

On the time-out: ``BUSY = 0``, ``TIMEOUT = 1`` (W1C), ``ABORTED = 1`` as well if an ABORT was
written, ``RESP`` and ``RBEATS`` keep their previous values, ``DONE`` is not set; the
``DBG_ERR`` interrupt event pulses; all two cycles after cycle T + LIMIT, like a completion.
The transfer is then *abandoned*, safely:

* every AXI handshake owed is still made: an AWVALID or ARVALID still high stays high until
  taken, the remaining W beats of a write whose AW was valid are sent from DBG_WBUF;
* the responses that arrive later (its B, its R beats) are accepted (BREADY and RREADY stay 1)
  and dropped: they change no status bit, are not stored in DBG_RBUF and not counted in RBEATS,
  and raise no interrupt;
* ``DBG_STATUS.DRAIN`` is 1 from the cycle after the time-out (one cycle before BUSY falls, so
  BUSY and DRAIN are never both 0 in between) to the cycle after the abandoned transaction's
  last handshake (the write's B once AW and every W beat have gone; the read's R beat with
  RLAST, once its AR has gone). While DRAIN = 1 a START is refused (REFUSED, DBG_ERR) and the held
  registers (DBG_ADDR_LO/HI, DBG_CFG, DBG_TIMEOUT, DBG_WBUF) are refused with ``pslverr`` as
  while BUSY, so the owed W beats keep their data and a new transfer's responses can never be
  taken for the abandoned one's. A subordinate that never answers leaves DRAIN = 1 until reset:
  the manager node counts that transaction as outstanding, and a new ID-0 transfer would be
  ordered behind it anyway.

Register rules
--------------

* Byte strobes are honoured on every RW register and buffer word; ``DBG_CMD`` acts on a write
  with strobe lane 0; each W1C bit of ``DBG_STATUS`` is cleared by a 1 written with the strobe
  of its byte lane (DONE, REFUSED, BAD_PROG, RESP_ERR and ABORTED in lane 0, TIMEOUT in lane
  1).
* While ``BUSY = 1`` or ``DRAIN = 1``, writes to ``DBG_ADDR_LO``, ``DBG_ADDR_HI``, ``DBG_CFG``,
  ``DBG_TIMEOUT`` and ``DBG_WBUF`` are ignored and answered with ``pslverr``: the transfer's
  attributes and data cannot change under it. ``DBG_STATUS`` (W1C) and ``DBG_CMD`` stay
  writable; every register stays readable, and ``DBG_RBUF`` reads return the beats received so
  far.
* Reset values are 0 except ``DBG_CFG.BURST = 1`` (INCR); ``DBG_WBUF`` and ``DBG_RBUF`` read 0
  until written.
* PPROT: the only PPROT rule is the secure bit of the START write (section "Security"); access
  to the registers themselves is an integration decision (the integration guide, "Debug
  manager").

Microarchitecture
-----------------

Files and modules (``rtl/dbg``; names of offsets, fields and limits in ``rtl/include/hk_dbg.vh``):

==============  ===============================================================================
Module          Function
==============  ===============================================================================
hk_dbg_mgr      top: the ports of the unit, the parameter checks, the two halves below
hk_dbg_regs     register-bus block: request register, decode and refusals, DBG_ADDR_LO/HI,
                DBG_CFG, the registered attribute check, DBG_STATUS, the START decision, the
                buffers DBG_WBUF and DBG_RBUF with their valid bits, the read tree, the
                acknowledge and the two interrupt events
hk_dbg_axi      transfer sequencing: AWVALID, ARVALID, the W beats with their strobes, B and R
                intake, the R-beat writes into DBG_RBUF, the completion report
hk_dbg_mux      binary two-input multiplexer tree (``2**SEL_W`` entries of ``W`` bits), used for
                every beat and word selection of the buffers
==============  ===============================================================================

Parameters: ``ADDR_W`` 32 to 64 (``DBG_ADDR_LO`` holds 32 bits, ``DBG_ADDR_HI`` at most 32),
``DATA_W`` 64, 128, 256 or 512 (``NW = 16 x DATA_W / 32`` words must fit the 256-word buffer
windows; 64 is the narrowest fabric of the shipped configurations), ``USER_W`` and ``MGR_ID_W``
at least 1. Each module checks its own at elaboration (``ERROR: hk_dbg_...``).

Register-bus pipeline
~~~~~~~~~~~~~~~~~~~~~

Cycle 0 is the cycle of ``rb_req_i``; every request of the range takes the same path and is
acknowledged in cycle 3 (the bus allows 1 to 8).

======  =====================================================================================
Cycle   Action
======  =====================================================================================
0       Request register: in-range flag (``rb_addr_i[15:8]`` from ``HK_RB_DBG_FIRST`` to
        ``HK_RB_DBG_LAST``), write flag, window (``rb_addr_i[11:10]``: control, WBUF, RBUF),
        word index (``rb_addr_i[9:2]``), write data, strobes.
1       Decode: the offset, the PSLVERR cases (an offset that is no register, a buffer word at
        or above ``NW``, a write to DBG_ADDR_LO/HI, DBG_CFG or DBG_WBUF while BUSY). Writes take
        effect at the end of the cycle (byte strobes merged; W1C bits and DBG_CMD on strobe lane
        0). START is decided: refused while BUSY (REFUSED), refused on ``dbr_chk_bad_q``
        (BAD_PROG), otherwise BUSY is set. A buffer read goes through the first level of the
        read tree: 32 entries (16 DBG_WBUF beats, 16 DBG_RBUF beats) of ``DATA_W`` bits, five
        levels of two-input multiplexers, masked by the words' valid bits, into a
        ``DATA_W``-bit register.
2       Second level: the word of the registered beat (``DATA_W/32`` entries: 3 levels in
        smartnic-main, 1 in bringup-min), or the control register word (DBG_CMD and the
        unwritten offsets read 0), into the read-data register; the accepted START is the
        one-cycle ``start_o`` register.
3       ``rb_ack_o``, ``rb_rdata_o``, ``rb_err_o`` from registers; read data 0 on writes and
        on refused reads, and in every other cycle.
======  =====================================================================================

Writes to DBG_RBUF and to the read-only fields of DBG_STATUS are ignored without error (the
general rule of the register map). A DBG_WBUF write with all strobes 0 changes nothing and leaves
an unwritten word unwritten.

START and the attribute check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``dbr_chk_bad_q`` is a register loaded every cycle from the stored DBG_ADDR_LO and DBG_CFG:
  SIZE above ``clog2(DATA_W/8)``; BURST = 3; WRAP with LEN not 1, 3, 7 or 15 or with address
  bits below ``2**SIZE`` not 0; INCR with ``(DBG_ADDR_LO[11:0] aligned down to 2**SIZE) +
  (LEN + 1) x 2**SIZE > 4096`` (a 13-bit add after a shift of at most 7). FIXED has no boundary
  check. No path runs from the register bus to the check or from the check to an AXI output.
* Hazard: the check follows a DBG_ADDR or DBG_CFG write one cycle late (the write takes effect at
  the end of its cycle 1, the check at the end of cycle 2). A START is decided in cycle 1 of a
  later request, and by the bus rules that request starts no earlier than the cycle after the
  previous acknowledge (cycle 4), so its cycle 1 is cycle 5 or later: the check is current.
* BUSY is 1 from cycle 2 of the START write (before its acknowledge in cycle 3); from then on the
  held registers are refused, so the attribute registers drive the AW and AR payload directly
  without a copy.

Transfer (``hk_dbg_axi``)
~~~~~~~~~~~~~~~~~~~~~~~~~

* Latency: ``start_o`` in cycle 2 sets AWVALID, WVALID with beat 0 (write) or ARVALID (read) at
  the end of cycle 2: the address channel is presented in cycle 3, the cycle of the START
  write's acknowledge (the specification allows up to 3 cycles after it).
* AXI outputs: AWVALID, ARVALID, WVALID, WLAST, WDATA and WSTRB are registers of
  ``hk_dbg_axi``; AxADDR, AxLEN, AxSIZE, AxBURST, AxPROT, AxQOS and AxCACHE are the attribute
  registers of ``hk_dbg_regs`` (AxPROT[1] with the START write's PPROT[1] ORed in, section
  "Security"); AxID, AxLOCK, AxUSER, AWATOP are constant 0, BREADY and RREADY constant 1.
* W: the registers ``dba_widx_q`` (index of the next beat to load, 0 when no W is due) and
  ``dba_waddr_q`` (its lane address, ``clog2(DATA_W/8)`` bits) make beat ``n + 1`` ready for the
  handshake of beat ``n``, so beats follow one per cycle while WREADY is high. The beat data comes
  from a 16-entry tree over DBG_WBUF (four levels, ``DATA_W`` bits) masked by the valid bits;
  WLAST is ``index = LEN``.
* W strobes, on lane addresses (the beat address modulo ``DATA_W/8``): lane ``i`` is set when
  ``i >= a`` and ``i | m = a | m``, ``a`` the beat's lane address and ``m = 2**SIZE - 1``. The
  next lane address is ``(a & ~k) | (((a | m) + 1) & k)`` with the burst mask ``k``: 0 for FIXED
  (the address repeats), all ones for INCR (``(a | m) + 1`` is the address aligned down plus
  ``2**SIZE``, which also takes an unaligned beat 0 to the aligned beat 1), ``(LEN << SIZE) | m``
  for WRAP (``(LEN + 1) x 2**SIZE - 1``, LEN + 1 being a power of two); the wrap boundary above
  the lane bits does not change the lanes.
* Completion of a write: one cycle after the B handshake, ``done_o`` (register) with BRESP. A B
  that arrives before the AW handshake or the last W handshake (outside the AXI protocol) is
  kept in ``dba_bseen_q`` and completes the transfer once both have gone, so the node never holds
  W beats of a finished transfer.
* Read: every R beat with ARVALID low and a read in progress is taken; beat ``n`` (``n < 16``) is
  written into DBG_RBUF beat ``n`` at its handshake, straight from RDATA (enable from the 5-bit
  beat counter); ``dba_racc_q`` keeps the first RRESP that is not OKAY. The beat with RLAST
  completes the transfer one cycle later (``done_o`` with the response and the counter). Beats
  past the 16th (outside the protocol for LEN below 16) are counted, saturating at 31, and not
  stored.
* Status update: at ``done_o`` ``hk_dbg_regs`` clears BUSY, sets DONE, loads RESP, loads RBEATS
  (read only; a write leaves it), sets RESP_ERR on SLVERR or DECERR, and pulses ``evt_done_o``
  (and ``evt_err_o`` with RESP_ERR) one cycle later: BUSY = 0 and the events two cycles after the
  B handshake or the R beat with RLAST. RESP and RBEATS therefore keep the previous transfer's
  values while a transfer is in progress. ``evt_err_o`` also pulses in cycle 2 of a refused
  START.

Abort, time-out and the secure bit (RTL)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``hk_dbg_regs``: the request register also keeps ``rb_prot[1]``; an accepted START loads it
  into ``dbr_nonsec_q`` (``prot_o[1] = DBG_CFG.PROT[1] | dbr_nonsec_q``, one OR behind two
  registers). An ABORT write while BUSY sets ``dbr_abort_q``, cleared at the next completion or
  time-out; at ``done_i`` the status takes ABORTED (instead of DONE) from it. START and the held
  registers are refused while ``BUSY | drain_i``. DBG_TIMEOUT is a 32-bit register at word
  index 5 of the control window.
* ``hk_dbg_axi``: a 32-bit down-counter ``dba_tmo_q`` is loaded with LIMIT at ``start_i`` and
  counts down by one per cycle while it is not 0; the time-out is ``dba_tmo_q == 1`` with the
  transfer active, not abandoned and no completion event in that cycle (a compare of a
  register; the decrement is alone in its cycle). It sets ``dba_drop_q`` (abandoned) and gives
  ``done_o`` with ``done_tmo_o`` one cycle later. While ``dba_drop_q``: R beats are taken and
  not stored or counted, and the completion event clears the transfer's state without a
  ``done_o``; ``drain_o = dba_drop_q``.

Buffers
~~~~~~~

* DBG_WBUF and DBG_RBUF: 16 x ``DATA_W`` flops each, with enables and no reset; DBG_WBUF has one
  enable per byte of each 32-bit word, DBG_RBUF one per beat.
* Valid bits (reset): one per DBG_WBUF word, one per DBG_RBUF beat (a beat is always written
  whole, so a bit per word would repeat it). A word or beat whose bit is 0 reads 0 and is sent
  as 0 in WDATA. The first write of a DBG_WBUF word writes 0 into the bytes whose strobe is 0,
  so a word marked valid holds no unwritten byte and no read-modify-write is needed.
* DBG_RBUF reads during a read return the beats received so far: an R beat written in the cycle
  of a read's first level is seen by that read or by the next, both of which are "received so
  far".

Cases the specification leaves open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sections above do not decide these; the RTL takes the readings below.

* RESP and RBEATS change at completion only ("At completion: ... updated"); while a transfer is
  in progress they show the previous transfer's values, and a write leaves RBEATS as it was.
* A B before the AW handshake or the last W handshake, R beats past the 16th, and an early RLAST
  are outside the AXI protocol: the first completes the write once AW and every W beat have
  gone; the second are counted (RBEATS saturates at 31) and not stored; the third completes the
  read with the beats counted so far.
* EXOKAY counts as a response that is not OKAY for RESP (it cannot occur: AxLOCK is 0) and does
  not set RESP_ERR.
* A DBG_WBUF write with all byte strobes 0 changes nothing (while BUSY it is refused like every
  DBG_WBUF write).

Flop count and timing
~~~~~~~~~~~~~~~~~~~~~

The figures of this section were taken before the abort, the time-out and the secure-bit rule
were added (they add the 32-bit DBG_TIMEOUT register, the 32-bit down-counter and about 6 status
and control flops; not re-measured).

Flops of ``hk_dbg_mgr`` (the parts by the RTL's declarations; the total as Yosys counts it after
``proc``, ``opt`` and ``techmap`` of the unit alone, which removes a few constant bits):

=============================================  ==============  ===============
Part                                           smartnic-main   bringup-min
=============================================  ==============  ===============
DBG_WBUF + DBG_RBUF (2 x 16 x ``DATA_W``)      8,192           2,048
valid bits (``NW`` + 16)                       144             48
read tree first-level register                 256             64
W beat registers (WDATA, WSTRB)                288             72
request, decode stage, read data, acknowledge  92              90
transfer registers, check, status, events      77              70
transfer sequencing (``hk_dbg_axi`` control)   29              27
sum of the parts                               9,078           2,419
**total (Yosys)**                              **9,075**       **2,418**
=============================================  ==============  ===============

Deepest paths by construction (register to register): the START decision (request registers,
offset compare, BUSY and the check register, to BUSY and ``start_o``); the read tree's first
level (five multiplexer levels over 32 entries, select fan-out ``DATA_W`` x 16 per level-0
select bit); the W beat load (four levels over 16 entries, to WDATA); the strobe and next-address
logic (a ``clog2(DATA_W/8)``-bit add and compares). The attribute check is a 13-bit add behind a
shift, alone in its cycle.

Standalone synthesis (``make synth-unit SYN_TOP=hk_dbg_mgr``, smartnic-main parameters
``ADDR_W`` 40, ``DATA_W`` 256, ``USER_W`` 8, ``MGR_ID_W`` 8; OpenROAD flow on ASAP7, slang front
end, ``-noabc``), then static timing of the synthesized netlist before placement at the slow
corner, 2 ns clock, input and output delays of 600 ps: 54,621 cells, 7,367 um2; worst slack
register to register +1.27 ns (DBG_CFG.SIZE through the 4 KB check to ``dbr_chk_bad_q``), input
to register +1.00 ns (RVALID to the DBG_RBUF beat enables), register to output +1.11 ns, no
input-to-output path; no failing endpoint. Not run: placement, routing (the buffering of the
tree selects' fan-out is therefore not in these figures), the fast corner, bringup-min.

Area
~~~~

Budget (``make synth-unit``, ASAP7, slow corner, 500 MHz, bringup-min parameters, cells without
RAM macros): ``hk_dbg_mgr`` together with its manager node at most **6,000 cells**.

Measured (bringup-min: ``make synth-unit SYN_TOP=hk_dbg_mgr SYN_CFG=bringup_min SYN_PARAMS="ADDR_W
32 DATA_W 64 USER_W 2 MGR_ID_W 4"``; the node as on the manager-port page, section "Area"), in the
state before the manager node's reorder and skid buffer changes:

==================================  ===========  ==========================================
Part                                Cells        Note
==================================  ===========  ==========================================
``hk_dbg_mgr``                      15,747       2,065 um2; the RTL of this page is unchanged
its ``hk_mgr_node``                 19,219       two reads and two writes in flight, a
                                                 32-beat read reorder buffer in flops
**sum**                             **34,966**   budget 6,000: **not met**
==================================  ===========  ==========================================

``hk_dbg_mgr`` alone: reg2reg +1228.0 ps (DBG_CFG through the 4 KB check to ``dbr_chk_bad_q``),
in2reg +944.3 ps, reg2out +1052.0 ps, no failing endpoint. Its cells are mostly the two buffers
(2 x 16 x 64 flops in bringup-min, with their enables, the 32-entry read tree and the 16-entry W
beat tree, section "Flop count and timing"). The node's figure after the reorder buffer moved to
a RAM macro was not measured for the debug manager's sizes.

Not done:

* The node sized for one transaction (one read and one write in flight, one remapper entry, no
  read reorder buffer: a single read of one ID returns in order). A synthesis of that sizing
  gave 5,958 cells for the node, but its bringup-min tests were not run, so it is not part of
  this state.
* One data buffer behind the RAM wrapper instead of the two flop buffers. The register
  view (sections "Transfer" and "Register rules") keeps DBG_WBUF and DBG_RBUF apart: a write
  transfer sends what software wrote into DBG_WBUF whatever reads happened since, and DBG_RBUF
  keeps the beats above a read's LEN. One buffer consistent with that view is one store of 32
  beats (the DBG_WBUF half and the DBG_RBUF half) behind ``hk_ram_2p``: in bringup-min 32 x 64 =
  2,048 bits, below the wrapper's 4,096-bit threshold, so it stays in flops unless instantiated
  with ``MACRO = 1``; in smartnic-main 32 x 256 bits, four tiles. It needs a read-modify-write for
  byte-strobed word writes (the wrapper has no write mask), the W beats read one cycle ahead of
  their handshake (the RAM's registered read), and an arbiter on the read port between the W beats
  and register reads during a write transfer (a register read then acknowledged a cycle later).
  A single 16-beat buffer shared by both directions would change the register view and is not an
  option.
