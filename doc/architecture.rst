Hickory-AXI architecture
========================

Hickory-AXI is an AXI4 crossbar interconnect with AXI5 atomics (AWATOP) for up to 8 manager
ports and 8 subordinate ports. This chapter is the specification of the whole block: its units,
the internal fabric channels between them, ordering and error rules, clocks and resets, the
address map and the two configurations. Each unit has a microarchitecture page under
``doc/units/``; the registers are in ``doc/registers.rst``, integration in
``doc/integration.rst`` and the checks in ``doc/test_plan.rst``.

Terms: a *manager* issues transactions, a *subordinate* serves them (AMBA AXI protocol
specification terms). A *manager port* of the crossbar faces a manager, so it is an AXI
subordinate interface; a *subordinate port* faces a subordinate and is an AXI manager interface.

Block diagram
-------------

::

   manager port m                                                   subordinate port s
   +-------------------------+   +---------------------------+   +---------------------------------+
   | hk_mgr_conv             |   | hk_mgr_node               |   | hk_sub_node                     |
   |                         |   |                           |   |  hk_fw (firewall, DECERR)       |
   |  hk_axi_cdc (async)     |-->|  hk_mgr_port (slices)     |   |  hk_atomic_eng (no native       |
   |  hk_axi_upsizer or      |   |  hk_addr_dec (AW, AR)     |   |    atomics)                     |
   |  hk_axi_downsizer       |   |  hk_id_remap (AW, AR)     |   |  hk_excl_mon (no native         |
   |  (port width differs)   |   |  W-route FIFO, hk_err_sub |   |    exclusives)                  |
   +-------------------------+   |  read reorder buffer,     |   |  hk_sub_port (slices)           |
                                 |  B reorder table          |   +---------------------------------+
                                 +---------------------------+                |
                                     |  AW, W, AR        ^  B, R              v
                                     v                   |          +---------------------+
                                 +---------------------------+      | hk_sub_conv         |
                                 | hk_xbar_req               |----->|  hk_axi_upsizer or  |
                                 |  hk_sub_arb (AW, AR) per s|      |  hk_axi_downsizer   |
                                 |  W-order FIFO per s       |      |  hk_axi_cdc (async) |
                                 | hk_xbar_resp              |<-----+---------------------+
                                 |  B, R arbiter per m       |
                                 +---------------------------+
   decode errors, denials --> hk_fault_log_regs --+
   firewall shadow tables <-- hk_fw_regs ---------+-- register bus -- hk_regs (fabric clock)
                                                         <-- hk_apb_cdc <-- APB4 (pclk); --> irq

The manager-side path of a transaction runs through the manager's conversion (clock, then width),
its manager node (slices, decode, ID remapping, ordering), the request crossbar, the subordinate
node (firewall, atomic engine, exclusive monitor, slices) and the subordinate's conversion
(width, then clock); responses return the same way. A conversion unit or a subordinate-side unit
that a port does not need is not instantiated.

Units and files
---------------

=================  ==================  ==========================================================
Unit               Folder              Modules
=================  ==================  ==========================================================
Common cells       ``rtl/common``      hk_reg_slice, hk_fifo_sync, hk_fifo_async, hk_rr_arb,
                                       hk_sync, hk_reset_sync, hk_ram_1p, hk_ram_2p
Manager port       ``rtl/mgr``         hk_mgr_port, hk_mgr_node and its read and write paths
Address decoder    ``rtl/decode``      hk_addr_dec, hk_err_sub
Firewall           ``rtl/fw``          hk_fw (hk_fw_check, hk_fw_resp), hk_fw_regs
                                       (hk_fw_shadow)
ID remapper        ``rtl/remap``       hk_id_remap
Reorder buffer     ``rtl/rob``         read reorder buffer, write-response reorder table
Arbiter            ``rtl/arb``         hk_sub_arb
Crossbar           ``rtl/xbar``        hk_xbar_req, hk_xbar_resp
Subordinate port   ``rtl/sub``         hk_sub_port, hk_sub_node
Width converter    ``rtl/wconv``       hk_axi_upsizer, hk_axi_downsizer, hk_axi_wgate
Clock converter    ``rtl/cdc``         hk_axi_cdc, hk_apb_cdc
Exclusive monitor  ``rtl/excl``        hk_excl_mon
Atomic engine      ``rtl/atomic``      hk_atomic_eng
QoS regulator      ``rtl/qos``         hk_qos, hk_qos_bucket, hk_qos_lat, hk_qos_regs,
                                       hk_qos_regs_mgr
Register block     ``rtl/regs``        hk_regs, hk_regs_arb; the fault log hk_fault_log_regs
                                       (hk_fault_log); the SystemRDL map hk_regs.rdl
Performance        ``rtl/perf``        hk_perf (counter groups, register block), hk_perf_lat
monitor                                (per-transaction latency per manager)
Trace              ``rtl/trace``       hk_trace and its sources, ring writer, register block
Top level          ``rtl/top``         hk_xbar, hk_mgr_conv, hk_sub_conv
=================  ==================  ==========================================================

The periphery observes or gates the core at fixed places: the QoS regulator between each
manager's port conversion and its node (``doc/units/qos.rst``); the firewall first in each
subordinate node (``doc/units/firewall.rst``); the performance monitor and the per-transaction
latency unit (``doc/units/perf.rst``) and the trace (``doc/units/trace.rst``) observe the
manager ports' fabric-side AXI, the request crossbar's inputs and arbiters and the subordinate
nodes' fabric-side streams, and never stall traffic. The debug AXI manager
(``doc/units/dbg.rst``) is one more fabric manager with a manager node of its own; the
outstanding-transaction snapshot (``doc/units/snapshot.rst``) reads every manager node's
remapper tables live and captures its totals, reorder occupancy and oldest-transaction ages.

Fabric managers
~~~~~~~~~~~~~~~

The fabric has ``NUM_FMGR = NUM_MGR + 1`` managers: the manager ports 0 to ``NUM_MGR - 1`` and
the debug manager, fabric manager ``NUM_MGR``. Every unit behind the manager nodes (request and
response crossbars, arbiters, firewalls, exclusive monitors, atomic engines, fault log) is sized
for ``NUM_FMGR`` managers, and the manager index field is ``MGR_IDX_W = clog2(NUM_FMGR)`` bits
(smartnic-main 4, bringup-min 2). Register fields that name a manager by its index name fabric
managers: the firewall's ``RD_MASK``/``WR_MASK`` (bit ``m``), the TDMA slot values (``m + 1``),
the send limits, the fault log's manager field. Units in front of the manager nodes exist per
manager port only: clock and width converters, QoS regulators, the performance monitor's
manager-port binding and the trace's manager-side sources.

Conventions
-----------

* Verilog-2005, one module per file, named after the module with the ``hk_`` prefix. A header of
  at most 20 lines gives function, latency and handshakes. ```default_nettype none`` at the top
  of each file and ```default_nettype wire`` at its end.
* Ports end in ``_i`` / ``_o``; the clock is ``clk_i``, the active-low asynchronous reset
  ``rst_ni``. The top level names its AXI and APB ports by the protocol's signal names behind a
  ``mgr_`` / ``sub_`` prefix (``mgr_awvalid``, ``sub_rdata``).
* Internal signals carry a unit prefix (``rmp_``, ``dec_``, ``xrq_``, ...). A register is a
  pair: next value ``*_d`` from a combinational block, current value ``*_q`` from the register
  block. Signals of pipeline stage N of a unit carry ``_sN``.
* Control registers are reset; datapath registers have an enable and no reset. Nothing relies on
  an initial value.
* Flattened vectors index port ``k`` as ``vec[k*W +: W]``.
* Parameters are checked at elaboration: a generate block that is elaborated only for an illegal
  value prints ``ERROR: <module>: <parameter> ...`` and calls ``$finish``; Yosys refuses such a
  block at elaboration and Verilator's simulation stops at time zero (``--lint-only`` does not
  evaluate initial blocks, so lint alone does not catch an illegal value).
* Shared names live in include files in ``rtl/include``: ``hk_axi_defs.vh`` (AXI widths and
  encodings), ``hk_fabric.vh`` (fabric payload packing), ``hk_cfg.vh`` (selects a configuration
  file by ``HK_CFG_BRINGUP_MIN`` or ``HK_CFG_SMARTNIC_MAIN`` and derives the index widths).
  Only the top level and the testbench include ``hk_cfg.vh``; units receive parameters.
* Assertions are SystemVerilog checkers in ``dv/assertions`` bound to each module; the RTL files
  contain none.

Fabric channels
---------------

Between units the five AXI channels travel as valid/ready streams with a packed payload and, for
AW, AR, B and R, a separate ID. The packing is in ``rtl/include/hk_fabric.vh`` (least significant
field first):

======  ======================================================================================
Stream  Payload fields
======  ======================================================================================
AX      addr (ADDR_W), len (8), size (3), burst (2), lock (1), cache (4), prot (3), qos (4),
        region (4), atop (6), user (USER_W), mid (MGR_ID_W). Shared by AW and AR; AR carries
        atop = 0. region is 0 from the manager port and set by the address decoder. mid is the
        AXI ID at the manager port, carried to the subordinate side for the exclusive monitor,
        the error responder and the fault log; it is never driven onto a subordinate port.
W       data (DATA_W), strb (DATA_W/8), last (1)
R       data (DATA_W), resp (2), last (1)
B       resp (2)
======  ======================================================================================

A valid/ready stream obeys the AXI handshake rules inside the fabric too: once valid is high, the
payload and ID are stable and valid stays high until ready. Every unit output that can reach a
port without a register keeps that rule (arbiters hold a grant until it is taken).

IDs
~~~

* Manager ID: ``MGR_ID_W`` bits at the manager port.
* Remapped ID (``rid``): ``RID_W`` bits, the index of the ID remapper table entry that holds the
  manager ID. Reads and writes have separate tables.
* Fabric ID (``fid``): ``{manager index, write-table bit, rid}``, ``FID_W = MGR_IDX_W + 1 +
  RID_W`` bits. It is the AXI ID at every subordinate port. The write-table bit is 1 on every AW
  (rid from the write remapper) and 0 on every AR (rid from the read remapper). An atomic that
  returns data (AtomicLoad, AtomicSwap, AtomicCompare) gets its R beats with its AW's fabric
  ID, so they carry write-table bit 1: the manager node tells them from ordinary read data by
  that bit, and the atomic's ID cannot equal the ID of any read outstanding at the
  subordinate, as the AMBA AXI protocol specification requires for atomics ("Atomic
  transactions", "ID use for atomic transactions"). The response crossbar routes B and R by the
  manager-index field; the manager node restores the manager ID from {write-table bit, rid}.
  A B whose write-table bit is 0 is malformed and is dropped like a response naming a manager
  that does not exist.

Subordinate index: ``SUB_IDX_W = max(1, clog2(NUM_SUB))`` bits. A decode error is a separate
flag, not an index value.

Transaction path and latency
----------------------------

Cycle counts are at the fabric clock, with every slice in full mode (both configurations) and no
contention. Cycle 0 is the handshake at the port.

==========================  ======  ============================================================
Path                        Cycles  Stages
==========================  ======  ============================================================
AR/AW: manager port to       3      manager-port slice; decode + remap lookup, remap output
subordinate port                    register; arbitration + grant into the subordinate-port slice
R/B: subordinate port to     3      subordinate-port slice; response arbitration into the reorder
manager port                        unit's input slice; reorder lookup (or the buffer) and ID
                                    restore into the manager-port slice
W: manager port to           3      manager-port slice; the manager node's W buffer; W mux into
subordinate port                    the subordinate-port slice (the beat waits for its AW's
                                    verdict at the firewall: from the third cycle after the AW
                                    left the manager-port slice; manager port page, "W buffer")
==========================  ======  ============================================================

The subordinate-side units (section "Port-side conversion and subordinate-side units") set the
cycles at a subordinate, the same at both configurations (all slices full):

=========================  ====  ====  ====  ====  =============================================
Subordinate-side units     AR    AW    R     B     Subordinates
=========================  ====  ====  ====  ====  =============================================
none                       4     4     3     3     smartnic-main 6
atomic engine              4     4     3     3     none shipped
exclusive monitor          4     4     3     4     none shipped
engine and monitor         4     4     3     4     smartnic-main 0-5, 7; bringup-min 0-2
=========================  ====  ====  ====  ====  =============================================

On AW and AR the node has one register above ``hk_sub_port``: the firewall's input register,
first in every node, on which its verdict is judged; the atomic engine and the exclusive monitor
have no AW or AR input register (subordinate node page, "Latency budget"). The engine's R and B
merge is a grant-held select without a register, because the responses below it already leave a
register (``hk_sub_port``'s R and B slices, the monitor's B register; the atomic engine's unit
page, section "Response merge and output registers"). The monitor's B register adds one cycle to
B; its R is wires in front of ``hk_sub_port``'s R slice. An output register on the engine's R and
B (its parameters ``R_REG``, ``B_REG``) would add one cycle to each, putting R at 4, one over the
limit. The latency test measures AR 4, AW 4, R 3, B 4 at the synchronous ports at the fabric
width (smartnic-main 4 and 5, bringup-min 0); the other rows follow from the unit pages and are
not measured (no shipped subordinate has them at a synchronous fabric-width port). The other
ports are asynchronous (smartnic-main 0-3 and 6, bringup-min 1) or have a downsizer
(smartnic-main 7, bringup-min 2), whose cycles come on top (the width conversion and clock
conversion unit pages).

The requirements' limits, for synchronous ports without contention, are 4 cycles for AR and 3
cycles for the first R beat: at the fabric width, AR has no cycle to spare where the engine is,
R none (the reorder unit's input slice keeps its lookup off the response crossbar's path). A
width converter or a clock converter on the path adds its own cycles (``doc/units/wconv.rst``,
``doc/units/cdc.rst``); the requirements' latency limits apply to synchronous ports, and the
latency test checks them on the paths at the fabric width and, separately, on those with a width
converter, which miss them (the known-issues list in the README).

Throughput: every stream moves one beat per cycle. AW and AR arbitration grant one transaction
per cycle per subordinate while the previous burst's data is still moving, and the W-order and
W-route FIFOs present the next burst's source in the cycle after WLAST, so bursts from different
managers follow each other with no idle cycle on W, R or B. The manager node's W buffer holds
the beats that arrive before their AW's firewall verdict, so a manager whose AW leads its first
W beat by zero or more cycles keeps WREADY high in the steady state (manager port page, "W
buffer").

Ordering rules
--------------

1. Per manager and direction, the remapper issues transactions into the crossbar in the order the
   manager issued them, one per cycle.
2. Per manager ID and direction, responses reach the manager in issue order. The remapper keeps
   one table entry (one rid) per {manager ID, destination}, so the responses of one rid come from
   one subordinate (or the error responder), in order. A transaction whose manager ID has an
   older undelivered transaction at another destination, or behind a buffered one, is
   *buffered*: it needs reorder space (a read: its AxLEN+1 beats in the manager's read reorder
   buffer; a write: its entry in the write-response table) and waits in the remapper until it
   has it. The reorder units release each ID's responses in issue order and pass data that
   arrives in order past the buffer (``doc/units/rob.rst``, which proves order and deadlock
   freedom).
3. Write data follows AW grant order. At each subordinate a W-order FIFO records the manager index
   of every AW the subordinate's arbiter grants; the subordinate's W mux takes beats only from the
   manager at the FIFO's head, and pops it on WLAST. In each manager node a W-route FIFO records the
   destination and AWLEN of every AW it issued, in issue order; the manager's W beats go to the
   destination at its head, popped on the counted last beat (beat AWLEN), which is also the WLAST
   that the node passes on (section "Error behaviour", W beat count).
4. W-ordering deadlock rule. Two managers whose AWs are granted in opposite orders at two
   subordinates would each wait for the other's data. The crossbar prevents this by rule 1 and by
   writing the W-order entry in the same cycle as the grant: a manager presents its next AW only
   after its previous AW has been granted, so grant times follow each manager's issue order. The
   oldest granted AW whose data is unfinished is then at the head of both its manager's W-route FIFO
   and its subordinate's W-order FIFO, and its beats can always move. A full W-order FIFO blocks
   only new AW grants at that subordinate, never W data. The crossbar accepts W beats only after
   the matching AW has been granted (the AXI protocol lets a subordinate wait for AWVALID before
   asserting WREADY).
5. R beats of different IDs may interleave at the manager; the beats of one read leave
   contiguously: a rid's reads come from one subordinate, which returns them in order and
   unbroken, and the read reorder buffer releases a buffered read only whole and only after its
   predecessor of the same ID has been delivered.
6. An atomic that returns data is a write whose manager ID is unique among the manager's
   outstanding transactions (the AXI rule for atomics, which the crossbar relies on): its R
   beats carry the write-table bit, bypass the read reorder buffer and take their manager ID
   from the write table.

Error behaviour
---------------

* Decode error: an AW or AR whose address matches no rule of the address map goes, after the
  remapper (so it is ordered with the ID's other transactions), to the manager's own error
  responder ``hk_err_sub``, never to a subordinate. A write's AWLEN+1 W beats are accepted and
  dropped; its B carries DECERR and comes only after the last of them. A read receives AxLEN+1
  R beats of zero data with DECERR and RLAST on the last beat; an atomic that returns data gets
  its R beats too (AtomicLoad, AtomicSwap AWLEN+1, AtomicCompare max(1, (AWLEN+1)/2)). Each
  decode error is an event to the fault log (CAUSE 0), which raises the ``irq`` output.
* 4 KB crossing: an AW or AR whose INCR burst crosses a 4 KB boundary (illegal AXI) is answered
  at its manager node exactly like a decode error and never forwarded; its fault record has
  CAUSE 3 (protocol fault) and PROTO 1. An address that matches no rule is a decode error
  first. So every request that reaches a firewall lies in one 4 KB page.
* W beat count: a manager node never trusts WLAST. Per AW it counts AWLEN+1 W beats and ends
  the burst on the counted last beat: WLAST towards the crossbar and the error responder is the
  count's, the W-route and W-order FIFOs pop on it. A manager's WLAST that differs from the
  count (high before the counted last beat or low on it) is one fault-log event per burst
  (CAUSE 3, PROTO 2); the counted beats, with the manager's data, reach the burst's
  destination, the next beat starts the next burst, and the write's response is the
  destination's, unchanged. One faulty manager therefore cannot hang the W channel of a
  subordinate that other managers share (the manager port page, "Manager protocol faults").
* Firewall denial: a request that the subordinate's firewall denies is answered by the firewall
  with DECERR in the same way (W drained, B after the last beat, AxLEN+1 R beats, the R beats of an
  atomic that returns data) and never reaches the subordinate; its responses follow every older
  transaction at that subordinate (``doc/units/firewall.rst``). Each denial is an event to the
  fault log.
* R beats of an atomic answered with an error (decode-error responder, firewall denial, atomic
  engine for an illegal atomic), as many as a legal atomic of that AWLEN returns: AtomicLoad,
  AtomicSwap and the reserved ``11xxxx`` codes ``AWLEN + 1`` beats, AtomicCompare
  ``max(1, (AWLEN + 1) / 2)`` beats, AtomicStore none.
* Subordinate responses (OKAY, EXOKAY, SLVERR, DECERR) pass to the manager unchanged.
* A response whose fabric ID names a manager index that does not exist is accepted and dropped,
  so that a faulty subordinate cannot hang the crossbar; the protocol checker flags it.

Clocks and resets
-----------------

============  =================  ===============================================================
Clock         Reset              Domain
============  =================  ===============================================================
``aclk``      ``aresetn``        fabric and every synchronous port (500 MHz in the reference
                                 flow)
``mgr_aclk``  ``mgr_aresetn``    per manager port; used by an asynchronous port only
``sub_aclk``  ``sub_aresetn``    per subordinate port; used by an asynchronous port only
``pclk``      ``presetn``        APB4 pins only: ``hk_apb_cdc`` takes each access to the
                                 fabric clock, where ``hk_regs`` runs (125 MHz in the reference
                                 flow)
============  =================  ===============================================================

Reference-flow clocks: ``aclk`` 500 MHz; asynchronous port clocks 625 MHz or 250 MHz (the
configuration tables give each port's); ``pclk`` 125 MHz. The clocks have no phase relation.

Resets are asserted asynchronously and released synchronously through ``hk_reset_sync`` in each
domain. The reset net reaches flop reset pins and reset synchronizers only, never logic: a unit
that must hold an output low after reset (a ready, for example) does so with a register that
reset clears and the first clock edge after the release sets. ``make elab`` fails when a reset
synchronizer output reaches any other pin, or a top-level reset input anything but a reset
synchronizer (``lint/hk_elab_checks.ys``).

A port reset (``mgr_aresetn[k]``, ``sub_aresetn[s]``) acts on an asynchronous port only, and may
be asserted while the fabric carries traffic: the port's clock converter completes the
transactions in flight through that port on the fabric side with error responses and resumes
after the release (``doc/units/cdc.rst``). ``aresetn`` resets the whole fabric and every
synchronous port.

Port-side conversion and subordinate-side units
-----------------------------------------------

* Manager port k: top-level pins (``mgr_aclk[k]`` if asynchronous) -> ``hk_axi_cdc`` (if
  ``HK_MGR_PORT_ASYNC[k]``) -> ``hk_axi_upsizer`` or ``hk_axi_downsizer`` (if the port width
  differs from the fabric width; on the fabric clock; behind an upsizer the write-burst gate
  ``hk_axi_wgate``, which passes an AW on with its burst's W data collected,
  ``doc/units/wconv.rst``) (``hk_mgr_conv``) -> ``hk_qos`` (the
  QoS regulator: gates AW and AR, may raise AxQOS, observes B and R, adds no cycle;
  ``doc/units/qos.rst``) -> ``hk_mgr_node``.
* Subordinate port s: ``hk_sub_node`` -> width converter (fabric clock) -> ``hk_axi_cdc`` (if
  ``HK_SUB_PORT_ASYNC[s]``) -> top-level pins (``sub_aclk[s]``) (``hk_sub_conv``). A width
  converter always runs on the fabric clock; a clock converter at the port's width.
* Inside ``hk_sub_node``: request and response crossbars -> ``hk_fw`` (the firewall, at every
  subordinate; it adds no cycle) -> ``hk_atomic_eng`` (if the
  subordinate lacks native atomics, ``HK_SUB_NATIVE_ATOMIC[s] = 0``) -> ``hk_excl_mon`` (if it
  lacks native exclusives, ``HK_SUB_NATIVE_EXCL[s] = 0``, and supports them,
  ``HK_SUB_EXCL_NONE[s] = 0``; with ``HK_SUB_EXCL_NONE[s] = 1`` an exclusive passes as a
  normal access, AxLOCK 0, and gets the subordinate's OKAY) -> tracker point ->
  ``hk_sub_port``. The in-flight tracker ``hk_sub_track`` beside the tracker point records
  every request accepted there until its last response (``HK_SUB_TRK_RD`` /
  ``HK_SUB_TRK_WR`` entries, the node's acceptance capability) and tells the engine and the
  monitor which older transactions overlap a request, so that they hold only the requests
  that a hazard concerns (subordinate node page). The monitor sees the engine's
  read-modify-write writes and clears overlapping monitors on them.
* The converters have the same discrete AXI signal set on both sides (``s_*`` towards the
  manager, ``m_*`` towards the subordinate), so they chain in either order; the
  subordinate-side units have the packed fabric streams of ``hk_sub_port`` on both sides.

Address map
-----------

The configuration gives ``NUM_RULES`` rules. Rule k maps an address to subordinate ``RULE_SUB[k]``
with AxREGION ``RULE_REGION[k]`` when ``(addr & RULE_MASK[k]) == RULE_BASE[k]``. Rules must not
overlap and a base must have no bit outside its mask; both are checked at elaboration. The lowest
matching rule wins (only relevant if the check is bypassed). No match is a decode error.

bringup-min (32-bit addresses):

=====  ===========  ===========  ===========  ============================
Rule   Base         Size         Subordinate  Role
=====  ===========  ===========  ===========  ============================
0      0x0000_0000  1 GiB        0            DDR
1      0x4000_0000  256 MiB      1            packet-buffer SRAM
2      0x8000_0000  16 MiB       2            peripheral segment
=====  ===========  ===========  ===========  ============================

smartnic-main (40-bit addresses):

=====  ====================  =======  ===========  ============================
Rule   Base                  Size     Subordinate  Role
=====  ====================  =======  ===========  ============================
0-3    k * 0x04_0000_0000    16 GiB   0-3          DDR channels 0-3
4      0x10_0000_0000        64 MiB   4            packet-buffer SRAM 0
5      0x10_0400_0000        64 MiB   5            packet-buffer SRAM 1
6      0x20_0000_0000        64 GiB   6            PCIe outbound
7      0x30_0000_0000        256 MiB  7            peripheral segment
=====  ====================  =======  ===========  ============================

RULE_REGION is 0 for every rule of both configurations.

Configurations
--------------

Values as specified by the requirements, and the values this specification chooses where the
requirements leave one open ("chosen here"). The README's known-issues list names every value
that the RTL does not implement yet.

==============================  ==========================  ==========================
Parameter                       smartnic-main               bringup-min
==============================  ==========================  ==========================
Managers / subordinates         8 / 8                       2 / 3
Fabric data width               256                         64
Address width                   40                          32
Manager ID width                8                           4
Remap table entries             16                          4
Outstanding rd / wr per mgr     32 / 32                     4 / 4
W-order FIFO per subordinate    8 (chosen here)             4 (chosen here)
W buffer per manager node       4 fabric beats (chosen      4 fabric beats (chosen
                                here)                       here)
Read reorder buffer per mgr     256 fabric beats            32 fabric beats (chosen
                                (32 INCR8 reads)            here)
Exclusive monitors per sub.     8                           2
Transactions in flight through  32 per direction (chosen    8 per direction (chosen
a converter                     here)                       here)
Asynchronous FIFO depth         8 entries (chosen here)     8 entries (chosen here)
Firewall regions per sub.       16                          4 (chosen here; the firewall
                                                            page gives the reason)
Fault-log FIFO                  16 records (chosen here)    4 records (chosen here)
Trace buffer                    8 KB SRAM                   256 entries
==============================  ==========================  ==========================

Ports of smartnic-main (width in bits; clock in the reference flow):

=====  ==========================  =====  ================
Port   Role                        Width  Clock
=====  ==========================  =====  ================
M0-M3  packet DMA engines          256    fabric
M4     host PCIe bridge            256    625 MHz, async.
M5     CPU cluster                 128    fabric
M6     wide packet DMA engine      512    fabric
M7     management CPU              64     fabric
S0-S3  DDR channels                512    250 MHz, async.
S4-S5  packet-buffer SRAM          256    fabric
S6     PCIe outbound               256    625 MHz, async.
S7     peripheral segment          64     fabric
=====  ==========================  =====  ================

Native atomics: S6; the others get an atomic engine. Every subordinate gets an exclusive
monitor, also those with a monitor of their own (the DDR controllers S0-S3, PCIe outbound S6):
the ID remapper maps a manager ID to a rid per direction and destination, so the exclusive read
and the exclusive write of a pair reach the subordinate with different AXI IDs (at least the
write-table bit differs), and a subordinate monitor that pairs them by AXI ID, as the AMBA AXI
protocol specification describes ("Exclusive accesses"), would fail every exclusive write. The
fabric's monitor pairs them by manager index and manager ID (``doc/units/excl.rst``). It sees
every access through this crossbar, not accesses that reach the subordinate by another path;
``HK_SUB_NATIVE_EXCL`` stays a configuration value for a subordinate whose own monitor does not
pair by ID, and is 0 for every port of both configurations.

Ports of bringup-min:

=====  ==========================  =====  =============================================
Port   Role                        Width  Clock
=====  ==========================  =====  =============================================
M0-M1  managers                    64     fabric
S0     DDR                         64     fabric
S1     packet-buffer SRAM          64     asynchronous (625 MHz in the reference flow;
                                          the tests also run it at 250 MHz)
S2     peripheral segment          32     fabric
=====  ==========================  =====  =============================================

Native atomics: none. Every subordinate gets an exclusive monitor (S0, a DDR controller with
its own monitor, too, for the reason given for smartnic-main).

Sizing: the fabric moves 32 bytes per cycle in smartnic-main; a 512-bit DDR port at half the
fabric clock matches it. 32 outstanding INCR8 reads per manager cover 256 beats, which hides
about 200 cycles of memory latency; the read reorder buffer holds those 256 beats, and a
converter passes 32 transactions per direction for the same reason.

Unit interfaces
---------------

These port lists are the contract between units. Parameters in capitals come from the
configuration through the top level; ``AX_W``, ``W_W``, ``R_W`` are the widths from
``hk_fabric.vh``. Widths are written ``[W]`` for ``[W-1:0]``; ``[N][W]`` is a flattened vector
of N fields of W bits.

Common cells (``rtl/common``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hk_reg_slice #(W, MODE)``: register slice. MODE ``HK_SLICE_FULL``: two-entry skid buffer, full
throughput, ``in_ready_o`` and ``out_valid_o``/``out_data_o`` driven by registers, one cycle of
latency. MODE ``HK_SLICE_BYPASS``: wires. Ports: ``clk_i``, ``rst_ni``, ``in_valid_i``,
``in_ready_o``, ``in_data_i[W]``, ``out_valid_o``, ``out_ready_i``, ``out_data_o[W]``.

``hk_fifo_sync #(W, DEPTH)``: synchronous first-word-fall-through FIFO in flops, DEPTH >= 1, one
push and one pop per cycle (both in the same cycle whenever the FIFO is neither empty nor full;
``in_ready_o`` is ``!full`` and ``out_valid_o`` is ``!empty``, both registered). Ports: ``clk_i``,
``rst_ni``, ``in_valid_i``, ``in_ready_o``, ``in_data_i[W]``, ``out_valid_o``, ``out_ready_i``,
``out_data_o[W]``, ``count_o[clog2(DEPTH+1)]``.

``hk_rr_arb #(N, IDX_W)``: round-robin arbiter with grant hold. ``clk_i``, ``rst_ni``, ``req_i[N]``,
``gnt_o[N]`` (one-hot or zero), ``gnt_idx_o[IDX_W]``, ``gnt_valid_o``, ``ack_i`` (the granted
request was taken this cycle). The priority rotates to the requester after the acknowledged one. A
grant that is not acknowledged is held in the next cycle even if other requests appear, so that an
output stream keeps the AXI stability rule; requesters must not withdraw a request (AXI rule).
Combinational from ``req_i`` to ``gnt_o``.

``hk_sync #(W, STAGES)``: ``clk_i``, ``rst_ni``, ``d_i[W]``, ``q_o[W]``; STAGES >= 2 flops per
bit, reset to 0. Technology wrapper.

``hk_reset_sync #(STAGES)``: ``clk_i``, ``rst_ni`` (asynchronous input), ``rst_no``: asserted
asynchronously, released after STAGES rising edges of ``clk_i``.

``hk_ram_1p #(DEPTH, W)``: one-port synchronous RAM, one-cycle read latency, no write mask:
``clk_i``, ``req_i``, ``we_i``, ``addr_i[clog2(DEPTH)]``, ``wdata_i[W]``, ``rdata_o[W]``.
``hk_ram_2p #(DEPTH, W)``: one write and one read port: ``clk_i``, ``we_i``,
``waddr_i``, ``wdata_i[W]``, ``re_i``, ``raddr_i``, ``rdata_o[W]``. Behavioural arrays in
simulation; under ``HK_TECH_ASAP7`` arrays over 4,096 bits are built from the ASAP7 fakeram
macros (see ``doc/units/common.rst``).

Manager node (``rtl/mgr/hk_mgr_node``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One per manager port, parameter ``MGR_IDX``. Contains ``hk_mgr_port`` and two paths:
``hk_mgr_wr_path`` (AW ``hk_addr_dec``, the write ``hk_id_remap``, the W buffer of
``W_BUF_DEPTH`` beats, the W-route FIFO of depth MAX_OUT_WR with entries ``{decode error,
subordinate index}``, the write-response reorder table ``hk_rob_wr``) and ``hk_mgr_rd_path`` (AR ``hk_addr_dec``, the read ``hk_id_remap``, the
read reorder buffer ``hk_rob_rd``), ``hk_err_sub`` and the ID restore on B and R. The page
``doc/units/mgr_port.rst`` gives the node's structure and its ports in full, including the
stall-cause outputs for the performance monitor.

Parameters: ``MGR_IDX, NUM_SUB, SUB_IDX_W, ADDR_W, DATA_W, USER_W, MGR_ID_W, RID_W, MAX_OUT_RD,
MAX_OUT_WR, ROB_RD_BEATS, W_BUF_DEPTH, NUM_RULES, RULE_BASE, RULE_MASK, RULE_SUB, RULE_REGION,
SLICE`` (the 5-bit slice mask).

================================  ==========================================================
Port group                        Ports
================================  ==========================================================
Clock, reset                      ``clk_i``, ``rst_ni``
AXI towards the manager           ``axi_awvalid_i, axi_awready_o, axi_awid_i[MGR_ID_W],
                                  axi_awaddr_i[ADDR_W], axi_awlen_i[8], axi_awsize_i[3],
                                  axi_awburst_i[2], axi_awlock_i, axi_awcache_i[4],
                                  axi_awprot_i[3], axi_awqos_i[4], axi_awuser_i[USER_W],
                                  axi_awatop_i[6]``; ``axi_wvalid_i, axi_wready_o,
                                  axi_wdata_i[DATA_W], axi_wstrb_i[DATA_W/8], axi_wlast_i``;
                                  ``axi_bvalid_o, axi_bready_i, axi_bid_o[MGR_ID_W],
                                  axi_bresp_o[2]``; ``axi_arvalid_i ... axi_aruser_i`` (as AW
                                  without atop); ``axi_rvalid_o, axi_rready_i,
                                  axi_rid_o[MGR_ID_W], axi_rdata_o[DATA_W], axi_rresp_o[2],
                                  axi_rlast_o``
AW to the request crossbar        ``aw_valid_o, aw_ready_i, aw_rid_o[RID_W],
                                  aw_sub_o[SUB_IDX_W], aw_payload_o[AX_W]``
W to the request crossbar         ``w_valid_o, w_ready_i, w_sub_o[SUB_IDX_W],
                                  w_payload_o[W_W]`` (valid only when the head of the W-route
                                  FIFO is a subordinate)
AR to the request crossbar        ``ar_valid_o, ar_ready_i, ar_rid_o[RID_W],
                                  ar_sub_o[SUB_IDX_W], ar_payload_o[AX_W]``
B from the response crossbar      ``b_valid_i, b_ready_o, b_rid_i[RID_W], b_resp_i[2]``
R from the response crossbar      ``r_valid_i, r_ready_o, r_rid_i[RID_W+1]`` ({write-table
                                  bit, rid}), ``r_payload_i[R_W]``
Error responder to the crossbar   ``err_b_valid_o, err_b_ready_i, err_b_rid_o[RID_W],
                                  err_b_resp_o[2]``; ``err_r_valid_o, err_r_ready_i,
                                  err_r_rid_o[RID_W+1], err_r_payload_o[R_W]``
Decode-error events               ``derr_aw_valid_o, derr_aw_addr_o[ADDR_W],
                                  derr_aw_id_o[MGR_ID_W], derr_aw_prot_o[3],
                                  derr_aw_len_o[8], derr_aw_size_o[3], derr_ar_valid_o,
                                  derr_ar_addr_o, derr_ar_id_o, derr_ar_prot_o, derr_ar_len_o,
                                  derr_ar_size_o``, ``derr_aw_cause_o[2],
                                  derr_aw_proto_o[3], derr_aw_lock_o, derr_aw_atop_o[6],
                                  derr_ar_cause_o, derr_ar_proto_o, derr_ar_lock_o`` (one-cycle
                                  pulse when the error responder accepts the request: a decode
                                  error or a 4 KB crossing)
WLAST-fault event                 ``wflt_valid_o, wflt_len_o[8]`` (one-cycle pulse, a register:
                                  a W burst whose WLAST differs from its AWLEN + 1 count)
Status                            ``wr_idle_o, rd_idle_o`` (no write / read outstanding)
================================  ==========================================================

The B and R streams from the response crossbar already include the error responder's responses
(the crossbar arbitrates them as one more source); the node reorders them per manager ID,
restores the ID and completes the remapper entry when a response is delivered into its
manager-port slice (every B; the R beat with RLAST).

``hk_mgr_port`` (``rtl/mgr``): the five manager-side register slices; packs the AXI fields into the
fabric payloads (region = 0, AR atop = 0) and unpacks B and R. Parameters ``MGR_ID_W, ADDR_W,
DATA_W, USER_W, SLICE``. Ports: the AXI group above, and on the inside ``aw_valid_o, aw_ready_i,
aw_id_o[MGR_ID_W], aw_payload_o[AX_W]``; ``w_valid_o, w_ready_i, w_payload_o[W_W]``;
``b_valid_i, b_ready_o, b_id_i[MGR_ID_W], b_resp_i[2]``; ``ar_valid_o, ar_ready_i,
ar_id_o[MGR_ID_W], ar_payload_o[AX_W]``; ``r_valid_i, r_ready_o, r_id_i[MGR_ID_W],
r_payload_i[R_W]``.

``hk_addr_dec`` (``rtl/decode``): combinational. Parameters ``ADDR_W, NUM_SUB, SUB_IDX_W,
NUM_RULES, RULE_BASE, RULE_MASK, RULE_SUB, RULE_REGION``. Ports ``addr_i[ADDR_W]``,
``sub_o[SUB_IDX_W]``, ``region_o[4]``, ``err_o`` (no rule matched; sub_o and region_o are 0);
``len_i[8]``, ``size_i[3]``, ``burst_i[2]``, ``cross_o`` (an INCR burst that crosses a 4 KB
boundary).

``hk_id_remap`` (``rtl/remap``): one direction. Parameters ``MGR_ID_W, RID_W, MAX_OUT,
SUB_IDX_W, PAYLOAD_W``. Ports: ``clk_i, rst_ni``; request in ``req_valid_i, req_ready_o,
req_id_i[MGR_ID_W], req_sub_i[SUB_IDX_W], req_err_i, req_payload_i[PAYLOAD_W]``; request out
(a register) ``out_valid_o, out_ready_i, out_rid_o[RID_W], out_sub_o[SUB_IDX_W], out_err_o,
out_payload_o[PAYLOAD_W]``; response side ``rsp_rid_i[RID_W]``, ``rsp_id_o[MGR_ID_W]``
(combinational lookup of the entry's manager ID), ``cpl_valid_i`` (the transaction of entry
``rsp_rid_i`` completes this cycle); status ``idle_o``. See ``doc/units/remap.rst``.

``hk_err_sub`` (``rtl/decode``): error responder. Parameters ``RID_W, DATA_W``. Ports ``clk_i,
rst_ni``; ``aw_valid_i, aw_ready_o, aw_rid_i[RID_W]``; ``w_valid_i, w_ready_o, w_last_i``;
``b_valid_o, b_ready_i, b_rid_o[RID_W]``; ``ar_valid_i, ar_ready_o, ar_rid_i[RID_W],
ar_len_i[8]``; ``r_valid_o, r_ready_i, r_rid_o[RID_W], r_last_o``; also ``aw_len_i[8],
aw_atop_i[6]`` (the R beats of an atomic with read data). ``w_last_i`` is the node's counted
last beat. Responses are DECERR, R data zero (the manager node forms the payloads).

Request crossbar (``rtl/xbar/hk_xbar_req``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per subordinate: an ``hk_sub_arb`` for AW and one for AR, the W-order FIFO (depth
W_ORDER_DEPTH, entries: manager index) and the W mux. Parameters ``NUM_MGR, NUM_SUB, MGR_IDX_W,
SUB_IDX_W, RID_W, FID_W, AX_W, W_W, W_ORDER_DEPTH``. Ports: ``clk_i, rst_ni``;
``mgr_aw_valid_i[NUM_MGR], mgr_aw_ready_o[NUM_MGR], mgr_aw_rid_i[NUM_MGR][RID_W],
mgr_aw_sub_i[NUM_MGR][SUB_IDX_W], mgr_aw_payload_i[NUM_MGR][AX_W]``; ``mgr_w_valid_i,
mgr_w_ready_o, mgr_w_sub_i, mgr_w_payload_i[NUM_MGR][W_W]``; ``mgr_ar_*`` as AW;
``sub_aw_valid_o[NUM_SUB], sub_aw_ready_i, sub_aw_id_o[NUM_SUB][FID_W],
sub_aw_payload_o[NUM_SUB][AX_W]``; ``sub_w_valid_o, sub_w_ready_i, sub_w_payload_o[NUM_SUB][W_W]``;
``sub_ar_*`` as AW. The AW grant at subordinate s is taken only while its W-order FIFO has room.

``hk_sub_arb`` (``rtl/arb``): one channel of one subordinate. Parameters ``NUM_MGR, MGR_IDX_W,
PAYLOAD_W``. Ports ``clk_i, rst_ni``; ``req_valid_i[NUM_MGR], req_ready_o[NUM_MGR],
req_payload_i[NUM_MGR][PAYLOAD_W]``; ``gnt_valid_o, gnt_ready_i, gnt_mgr_o[MGR_IDX_W],
gnt_payload_o[PAYLOAD_W]``. Today one level, round-robin (``hk_rr_arb``). The final structure,
into which the later levels plug without changing the ports towards the crossbar:
(1) TDMA level: a slot table per subordinate names the owner of the current cycle of a
programmable frame; a requesting owner wins. (2) Priority level: among the remaining requesters
the highest AxQOS wins, round-robin within a priority, and a send limit caps the beats one manager
takes per grant sequence (Lahtinen, "Design and Analysis of Interconnection Architectures for
On-Chip Digital Systems", section 6.3, "Arbitration of HIBI", and table 6.3 for the parameters).

Response crossbar (``rtl/xbar/hk_xbar_resp``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per manager: a B arbiter and an R arbiter over NUM_SUB + 1 sources (the subordinates and the
manager's error responder), round-robin, R at beat granularity. Parameters ``NUM_MGR, NUM_SUB,
MGR_IDX_W, RID_W, FID_W, R_W``. Ports: ``clk_i, rst_ni``; ``sub_b_valid_i[NUM_SUB],
sub_b_ready_o, sub_b_id_i[NUM_SUB][FID_W], sub_b_resp_i[NUM_SUB][2]``; ``sub_r_valid_i,
sub_r_ready_o, sub_r_id_i[NUM_SUB][FID_W], sub_r_payload_i[NUM_SUB][R_W]``;
``err_b_valid_i[NUM_MGR], err_b_ready_o, err_b_rid_i[NUM_MGR][RID_W],
err_b_resp_i[NUM_MGR][2]``; ``err_r_valid_i, err_r_ready_o, err_r_rid_i,
err_r_payload_i[NUM_MGR][R_W]``; ``mgr_b_valid_o[NUM_MGR], mgr_b_ready_i,
mgr_b_rid_o[NUM_MGR][RID_W], mgr_b_resp_o[NUM_MGR][2]``; ``mgr_r_valid_o, mgr_r_ready_i,
mgr_r_rid_o, mgr_r_payload_o[NUM_MGR][R_W]``. Combinational from input to output; the slices on
either side are the registers.

Subordinate port (``rtl/sub/hk_sub_port``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The five subordinate-side register slices; unpacks AW, W, AR to the AXI manager interface
(``axi_awvalid_o ... axi_awregion_o, axi_awatop_o, axi_awuser_o``, ID = fabric ID) and packs B
and R. Parameters ``FID_W, ADDR_W, DATA_W, USER_W, SLICE``. Inside ports: ``aw_valid_i,
aw_ready_o, aw_id_i[FID_W], aw_payload_i[AX_W]``; ``w_valid_i, w_ready_o, w_payload_i[W_W]``;
``b_valid_o, b_ready_i, b_id_o[FID_W], b_resp_o[2]``; ``ar_*`` as AW; ``r_valid_o, r_ready_i,
r_id_o[FID_W], r_payload_o[R_W]``.

Register block (``rtl/regs/hk_regs``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

APB4 subordinate on the fabric clock (the top level puts ``hk_apb_cdc`` in front of it,
``doc/units/cdc.rst``). Its own registers (0x0000 to 0x07FF: identification, configuration,
interrupts, the arbiter blocks) answer with zero wait states; every other block of the map is
reached over the register bus (``doc/registers.rst``, "Register bus"): one registered request
from ``hk_regs`` to all unit blocks, one registered acknowledge with read data and error from
the block that owns the address, combined by OR in ``hk_xbar``. So each unit keeps its
registers and its read multiplexer next to its logic, and no read path crosses the whole map
in one cycle. Parameters ``NUM_MGR, NUM_SUB, ADDR_W, DATA_W, MGR_ID_W, RID_W, FID_W,
MAX_OUT_RD, MAX_OUT_WR, W_ORDER_DEPTH, USER_W, ARB_SLOTS, ARB_CFG_W``. Ports
``clk_i, rst_ni, psel_i, penable_i, pwrite_i, paddr_i[16], pwdata_i[32], pstrb_i[4],
pprot_i[3], pready_o, prdata_o[32], pslverr_o``; the register bus ``rb_req_o, rb_write_o,
rb_addr_o[16], rb_wdata_o[32], rb_strb_o[4], rb_prot_o[3], rb_ack_i, rb_rdata_i[32],
rb_err_i``; ``irq_evt_i[16]`` (one-cycle interrupt events, bit positions of
``rtl/include/hk_regs.vh``; the fault log's and the firewall's among them); the arbiter
configuration and swap handshakes; ``irq_o``. The map is described once, in SystemRDL
(``rtl/regs/hk_regs.rdl``), and listed in ``doc/registers.rst``.

Time base (``rtl/common/hk_timestamp``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One free-running 32-bit counter of fabric cycles since reset (``top_time`` in ``hk_xbar``),
the timestamp of the fault log, the performance monitor and the trace, so that their records
compare directly. It wraps after 2^32 cycles (8.6 s at 500 MHz).

Transaction trace (``rtl/trace/hk_trace``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Parameters ``NUM_MGR, NUM_SUB, SUB_IDX_W, ADDR_W, MGR_ID_W, ENTRIES`` (``HK_TRACE_ENTRIES``),
``ENTRY_W`` (``HK_TRACE_ENTRY_W``), ``SRC_DEPTH, LAT_DELAY``. Ports: the observation inputs
per manager (requests at the request crossbar's inputs, decode-error requests, B and RLAST
handshakes at the fabric-side AXI), the latency unit's ``lat_*`` per manager, ``time_i``
(``top_time``), the triggers ``trig_fault_i`` and ``trig_perf_i``, the register bus and the
interrupt pulse ``irq_o``; all in ``doc/units/trace.rst``, section "Ports".

Top level (``rtl/top/hk_xbar``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Ports (``NM`` = NUM_MGR, ``NS`` = NUM_SUB; data vectors are the concatenation of the ports' own
widths from ``HK_MGR_PORT_DATA_W`` / ``HK_SUB_PORT_DATA_W``, port 0 least significant):

* ``aclk, aresetn``; ``mgr_aclk[NM], mgr_aresetn[NM]``; ``sub_aclk[NS], sub_aresetn[NS]``;
  ``pclk, presetn``.
* Manager ports: ``mgr_aw{valid,ready}[NM], mgr_awid[NM][MGR_ID_W], mgr_awaddr[NM][ADDR_W],
  mgr_awlen[NM][8], mgr_awsize[NM][3], mgr_awburst[NM][2], mgr_awlock[NM], mgr_awcache[NM][4],
  mgr_awprot[NM][3], mgr_awqos[NM][4], mgr_awuser[NM][USER_W], mgr_awatop[NM][6]``;
  ``mgr_w{valid,ready}[NM], mgr_wdata, mgr_wstrb, mgr_wlast[NM]``; ``mgr_b{valid,ready}[NM],
  mgr_bid[NM][MGR_ID_W], mgr_bresp[NM][2]``; ``mgr_ar*`` as AW without atop;
  ``mgr_r{valid,ready}[NM], mgr_rid, mgr_rdata, mgr_rresp[NM][2], mgr_rlast[NM]``.
* Subordinate ports: the same channels with ``sub_`` prefix, IDs of FID_W bits, plus
  ``sub_awregion[NS][4]`` and ``sub_arregion[NS][4]``.
* APB4: ``psel, penable, pwrite, paddr[16], pwdata[32], pstrb[4], pprot[3], pready, prdata[32],
  pslverr``.
* ``irq``: level interrupt, high while an enabled status bit is set.
