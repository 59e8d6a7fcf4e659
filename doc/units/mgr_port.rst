Manager port and manager node
=============================

This page describes ``hk_mgr_port`` and ``hk_mgr_node`` (``rtl/mgr``). The port lists are in
the architecture specification, section "Unit interfaces"; the ordering rules named here are in
its section "Ordering rules".

Function
--------

``hk_mgr_node`` is the fabric entry of one manager port, instantiated once per manager with
its index ``MGR_IDX``. It is a thin top over four blocks:

* ``hk_mgr_port``: one ``hk_reg_slice`` per AXI channel. The AW, W and AR fields are packed
  into the fabric payloads of ``hk_fabric.vh`` before their slices (AW and AR region 0, AR atop
  0, manager-ID field = AWID / ARID); B and R are unpacked after their slices, with the manager
  ID beside the payload in the slice word. ``SLICE`` sets the mode per channel, bit order
  ``{R, AR, B, W, AW}``: 1 = full (two-entry skid buffer), 0 = bypass (wires).
* ``hk_mgr_wr_path`` (``rtl/mgr``): the AW ``hk_addr_dec`` (its region into the payload), the
  write ``hk_id_remap`` (``PAYLOAD_W = AX_W``, ``req_space_i`` tied high) and its skid entry
  ``hk_remap_skid`` (section "Remapper output skid buffer"), the steering of the skid buffer's
  output to the request crossbar or to the error responder, the W buffer (``hk_fifo_sync``,
  ``W_BUF_DEPTH`` beats, section "W buffer") behind the manager-port W slice, the W-route FIFO
  (``hk_fifo_sync``, ``MAX_OUT_WR`` entries of ``{decode error, subordinate index}``) with the W
  steering at the W buffer's head, and the write-response reorder table ``hk_rob_wr`` between ``b_*_i`` and the
  manager-port B slice, followed by the B ID restore (write remapper lookup) and the write
  completion.
* ``hk_mgr_rd_path`` (``rtl/mgr``): the AR ``hk_addr_dec``, the read ``hk_id_remap`` and its
  ``hk_remap_skid``, the AR steering, and the read reorder buffer ``hk_rob_rd`` between ``r_*_i`` and the manager-port R
  slice, followed by the R ID restore: a beat with write-table bit 0 takes its manager ID from
  the read remapper, a beat with bit 1 (an atomic's R) from the write remapper's second lookup
  port; the read completion and the atomic read-done event to the write path.
* ``hk_err_sub`` (``rtl/decode``): the decode-error responder, and the forming of its response
  payloads on ``err_b_*`` / ``err_r_*``: response DECERR, R data zero, RLAST from the responder,
  R ID ``{write-table bit, rid}`` (bit 1 on the R beats of a decode-error atomic).

The reorder rule, the classes of transactions (direct, buffered, atomic) and the proofs of
per-ID order and deadlock freedom are in ``doc/units/rob.rst``; the remapper's decision and
stall causes in ``doc/units/remap.rst``.

Ports: the architecture specification's list ("Unit interfaces", "Manager node") with
``r_rid_i[RID_W+1]`` and ``err_r_rid_o[RID_W+1]`` (``{write-table bit, rid}``), plus:

* parameter ``ROB_RD_BEATS`` (the read reorder buffer, fabric beats: ``HK_ROB_RD_BEATS``, 256 in
  smartnic-main, 32 in bringup-min; a power of two);
* parameter ``W_BUF_DEPTH`` (the W buffer, fabric beats, 0 for none: ``HK_MGR_W_BUF_DEPTH``, 4
  in both configurations, for every manager port's node; 0 for the debug manager's node;
  section "W buffer");
* performance status outputs, one cycle high for every cycle in which the remapper holds a
  request for that cause: ``rd_stall_full_o`` (read remapper full: no free entry or
  ``MAX_OUT_RD`` in flight), ``rd_stall_dest_o`` (the AR's ID is outstanding at another
  destination and the reorder buffer has no space for the burst), ``rd_stall_space_o`` (the AR
  must be buffered behind a buffered transaction of its ID and there is no space),
  ``wr_stall_full_o`` (write remapper full). A write never stalls for reorder space (the
  write-response table has a tag per outstanding write). The top level leaves them unconnected
  for the performance monitor;
* on the decode-error events (with ``derr_aw_valid_o`` / ``derr_ar_valid_o``):
  ``derr_aw_cause_o[2]``, ``derr_aw_proto_o[3]``, ``derr_aw_lock_o``, ``derr_aw_atop_o[6]``,
  ``derr_ar_cause_o[2]``, ``derr_ar_proto_o[3]``, ``derr_ar_lock_o`` (section "Manager
  protocol faults");
* the WLAST-fault event: ``wflt_valid_o`` (one-cycle pulse, a register), ``wflt_len_o[8]``
  (the AWLEN of the faulty burst).

Pipeline and latency
--------------------

Cycle counts with every slice in full mode and no backpressure; cycle 0 is the handshake at
the manager port.

===============================  ======  ====================================================
Path                             Cycles  Stages in this unit
===============================  ======  ====================================================
AW/AR: port to ``aw_valid_o`` /  2       1: manager-port slice; 2: decode and remap lookup
``ar_valid_o``                           into the remapper output register (its skid entry
                                         passes it through while empty: no cycle). The
                                         crossbar's grant into the subordinate-port slice is
                                         the third cycle of the architecture's 3-cycle path.
W: port to ``w_valid_o``         2       1: manager-port slice; 2: the W buffer (``hk_fifo_sync``,
                                         its entry is at the head in the cycle after the
                                         push), then combinational steering. A beat also
                                         waits for the W-route entry of its burst, visible in
                                         the cycle after the AW's grant, and at the
                                         subordinate's firewall for its W-order entry
                                         (section "W buffer"). 1 without the buffer.
R: ``r_valid_i`` to the          1       the read reorder buffer's input slice; a direct beat
manager-port R slice input               then passes stage 1, the output arbiter and the ID
                                         restore combinationally into the slice. The R path
                                         from subordinate port to manager port is 3 cycles
                                         (subordinate-port slice, reorder input slice,
                                         manager-port slice).
B: ``b_valid_i`` to the          1       the write-response table's input slice, then as R:
manager-port B slice input               3 cycles from subordinate port to manager port.
Buffered R or B                  2+      after the last beat (B) has been stored and the
                                         predecessor delivered: scheduler load, RAM read
                                         (reads) or output register (B).
Decode-error AW to the           1       the responder's AW FIFO; W beats are taken from the
responder's first ``w_ready``            next cycle on.
Decode-error counted last W      1       the responder's B FIFO (and, for an atomic with
beat to ``err_b_valid_o``                data, its R FIFO).
Decode-error AR to               1       the responder's AR FIFO; then one beat per cycle.
``err_r_valid_o``
===============================  ======  ====================================================

A slice in bypass mode removes its cycle. Every stream moves one beat per cycle: the slices are
full-throughput skid buffers, the remapper output is a two-entry skid buffer that takes a
request in every cycle while its skid entry is empty (section "Remapper output skid buffer"), the
W buffer takes and gives one beat per cycle while it is neither empty nor full, the W-route FIFO
shows the next burst's destination in the cycle after the counted last beat, and the reorder
units take one beat in and give one beat out per cycle.

Buffers
-------

=====================  ===========================  =============================================
Buffer                 Size                         Why
=====================  ===========================  =============================================
Manager-port slices    2 entries per channel        A skid buffer: ready, valid and data leave
                                                    registers and one beat per cycle still moves.
W buffer               ``W_BUF_DEPTH`` = 4 beats    A burst's W may pass its firewall only from
                       of ``W_W`` bits (289 in      the third cycle after its AW left the
                       smartnic-main, 73 in         manager-port slice, but reaches the steering
                       bringup-min), flops          one cycle after it left the W slice; 4
                                                    beats hold the W stream of an AW lead of 0
                                                    or more cycles without a low WREADY (section
                                                    "W buffer").
Remapper output        2 entries per direction:     One request presented downstream at a
skid buffer            the remapper's output        time, in issue order; the second entry makes
                       register and the skid entry  the remapper's ready a register (section
                       (``hk_remap_skid``)          "Remapper output skid buffer").
W-route FIFO           ``MAX_OUT_WR`` entries of    An entry lives from the AW's issue to its
                       ``SUB_IDX_W + 10`` bits      counted last W beat, inside the write
                       (AWLEN, AWLEN = 0, decode    remapper's window of
                       error, subordinate)          ``MAX_OUT_WR`` writes in flight, so the FIFO
                                                    is never full while the remapper holds an AW.
                                                    The room check still gates the AW, so the
                                                    FIFO cannot overflow even if that limit
                                                    changes.
Error responder FIFOs  2 AW, 2 B, 2 AR, 2 atomic    Error traffic has no throughput target; two
                       read entries                 entries let one more error request leave the
                                                    remapper while the previous one drains, so a
                                                    following request to a subordinate is not
                                                    held behind it.
Read reorder buffer    ``ROB_RD_BEATS`` beats (RAM  The requirements' 32 outstanding INCR8 reads
                       of ``DATA_W`` bits, RRESP    (256 beats; 32 in bringup-min); tags: one per
                       in a 2-bit side array),      read in flight (``doc/units/rob.rst``).
                       ``MAX_OUT_RD`` tags
Write-response table   ``MAX_OUT_WR`` tags in       One per write in flight, so a write never
                       flops                        waits for reorder space.
Reorder input slices   2 entries on R and on B      Registered ready towards the response
                                                    crossbar and a registered start for the rid
                                                    lookup (the one added R/B cycle).
=====================  ===========================  =============================================

Handshakes
----------

* All inside streams are valid/ready pairs with the AXI rules: every output valid of the node
  comes from registers (remapper output register or skid entry, W slice, FIFO flags) and is
  held with its payload until taken.
* ``aw_valid_o = out_valid && !out_err && room`` and the responder's AW valid is the same with
  ``out_err``, where ``out_*`` is the skid buffer's output. ``room`` (W-route FIFO not full)
  changes only by a push, and a push only happens with the waiting AW's own handshake, so
  neither valid can drop while it waits.
* Skid buffer ``out_ready_i = room && (out_err ? responder ready : aw_ready_i)``; the W-route
  push is the skid buffer's output handshake itself. The remapper's ``out_ready_i`` is the skid
  entry's empty flag, a register.
* ``w_valid_o = W buffer head valid && W-route head valid && !head error``; the W buffer's
  pop is the ready of the W-route head's destination. The W slice's ready into the buffer is
  the buffer's not-full flag, a register. The W-route FIFO pops on the handshake of the
  counted last beat (section "Manager protocol faults"), which also carries WLAST downstream.
* ``b_ready_o`` / ``r_ready_o`` are the reorder units' input-slice ready (a register).
* Completion: the write remapper's ``cpl_valid_i`` is the B handshake into the manager-port B
  slice, registered (the remapper sees it one cycle later, with its rid in ``cpl_rid_i``); the
  read remapper's is the R handshake into the R slice with the payload's last bit set and
  write-table bit 0, registered the same way. The restored manager ID is read in the handshake
  cycle, before the entry can free. The late free only makes the remapper conservative for a
  cycle (a request may be decided buffered and then convert in the reorder buffer). The R handshake of the last beat with write-table bit 1 is the atomic
  read-done event to ``hk_rob_wr``.

Remapper output skid buffer
---------------------------

Each remapper's output register is the first entry of a two-entry skid buffer; the second entry
is ``hk_remap_skid`` (``rtl/remap``), between the remapper and the steering:

* While the skid entry is empty, the remapper's output register passes straight through to the
  steering (a 2:1 multiplexer selected by the skid flag, no register), so the AW or AR reaches
  ``aw_valid_o`` / ``ar_valid_o`` in the same cycle as before: the AR is still at the
  subordinate within 4 cycles of its acceptance at the manager port (the latency test).
* A request that the crossbar (or the responder) does not take in its cycle moves into the skid
  entry; the remapper may accept its next request into its output register behind it. While
  the skid entry is full the steering sees the skid entry and the remapper's output register
  holds (the remapper's ``out_ready_i`` is low).
* The remapper's ``out_ready_i`` is ``!skid full``, a register. So the crossbar's grant reaches
  the skid flag, the skid buffer's output select and the W-route push only; it no longer reaches
  the remapper's counters and table enables, the reorder units' allocation or the manager-port
  slices' enables combinationally (the remapper page, section "Timing").
* Throughput: one request per cycle while the grant is high (the remapper's output register is
  refilled every cycle while the skid entry is empty); after a stall the skid entry drains first,
  then the output register, and the remapper refills as in any skid buffer.
* Order: the skid entry is always older than the remapper's output register and the steering
  shows the older one; requests reach the crossbar in acceptance order, one at a time.
* A request is counted in flight by the remapper from its acceptance, whether it waits in the
  output register or in the skid entry; at most ``MAX_OUT_RD`` / ``MAX_OUT_WR`` are in flight in
  all, so the W-route FIFO (``MAX_OUT_WR`` entries, pushed at the skid buffer's output
  handshake) still cannot be full while an AW waits.

W buffer
--------

A write's W beats may pass the subordinate's firewall only once the firewall holds the
verdict on its AW (firewall page, "Denial, hold and ordering": a denied write's W is drained
there, so no beat passes before its verdict). The AW gets there through three registers, the
W through one; the W buffer makes up the difference, so that a manager that presents each AW
one cycle before its burst's first W beat (and the next AW with the previous burst's last W
beat, as a bridge that forwards posted writes does) sees WREADY high in the steady state.

Cycles at a synchronous subordinate, counted from the AW handshake at the node's AXI port
(cycle 0; the first cycle in which the AW is in the manager-port slice's output register), all
slices full, no contention:

=====  ======================================================================================
Cycle  AW path
=====  ======================================================================================
0      manager-port AW slice output: decode and remap lookup
1      remapper output register (the skid entry passes it): arbitration and grant; the AW
       enters the firewall's input register, and the W-route FIFO and the crossbar's W-order
       FIFO take their entries, at the end of this cycle
2      firewall input register: verdict; the AW leaves it (allowed: into the units below and
       ``hk_sub_port``'s slice; denied: to the drain) and the firewall's W-order FIFO takes
       its entry at the end of this cycle
3      first cycle in which the burst's first W beat may pass the firewall (all W-order heads
       and the W-route head hold the burst)
=====  ======================================================================================

The W path of a beat whose handshake at the node's AXI port is in cycle ``L`` (``L``: the
lead of the AW over the burst's first W beat, in cycles): the W slice's output register in
cycle ``L``, the W buffer's head from cycle ``L + 1``, then wires through the steering, the
request crossbar's W mux and the firewall into the subordinate side. The beat therefore waits
``2 - L`` cycles at the buffer's head (none for ``L >= 2``); without the buffer it would reach
the firewall in cycle ``L`` and wait ``3 - L``.

Steady state: with one beat per cycle and a burst every AWLEN + 1 cycles the whole W stream is
late by a constant, and every beat stays ``4 - L`` cycles in the node (from its handshake at
the port to the end of the cycle in which it passes the firewall): one in the W slice and
``3 - L`` in the W buffer. The buffer's not-full flag is a register, and a full buffer takes no
beat in a cycle in which it gives one (common cells page, "Synchronous FIFO"), so the W slice
keeps moving one beat per cycle while ``3 - L < W_BUF_DEPTH``, and the port's WREADY (the
slice's skid flag) stays high. With ``W_BUF_DEPTH`` = 4 that holds for every ``L >= 0``: an AW
one cycle ahead of its data (``L = 1``, 2 beats in the buffer) and an AW together with it (``L
= 0``, 3 beats). The slice alone (2 beats) holds the stream only for ``L >= 3``: at ``L = 1``
the port would idle 2 cycles per burst. Why no W beat waits at a pin: in the steady state
every beat that the firewall will take ``3 - L`` cycles later has a place in the node when it
arrives, so WVALID at the port is always taken in its cycle; below the firewall nothing waits
for its AW any more (the AW is in ``hk_sub_port``'s slice from cycle 3, one cycle ahead of
the first W beat).

At the port kinds of the shipped configurations (what the node sees at its AXI port is the
converter's output; the converters' cycles are on their pages):

=========================  ==================================================================
Port kind                  AW lead ``L`` at the node
=========================  ==================================================================
Synchronous, fabric width  ``L`` as at the pin (bringup-min M0, M1; smartnic-main M0-M3).
Clock converter            AW and W cross in separate asynchronous FIFOs of equal depth and
                           latency; ``L`` at the node is ``L`` at the pin within one fabric
                           cycle (the two synchronizers may resolve a cycle apart), and a port
                           clock faster than the fabric clock backs W up behind AW, which only
                           raises ``L`` (smartnic-main M4). ``L >= 1`` at the pin gives
                           ``L >= 0``.
Downsizer (port wider      the downsizer presents a piece's W beats from the cycle after it
than the fabric)           presents the piece's AW (width conversion page, "Pipeline and
                           latency"): ``L >= 1`` (smartnic-main M6).
Upsizer (port narrower)    the write-burst gate passes an AW only once its burst's W data is
                           in the gate or the gate is full (width conversion page): ``L <= 0``,
                           the W waits for its AW in the gate, the W slice and the buffer,
                           and the port moves one narrow beat per cycle, so the fabric side
                           needs one fabric beat every 2 to 4 cycles (smartnic-main M5, M7).
=========================  ==================================================================

A manager that presents W beats before their AW fills the slice and the buffer
(``2 + W_BUF_DEPTH`` beats) and then waits with WREADY low until the AW's route opens; the AW
path never depends on W, so the AW proceeds (section "Hazards", "W before AW").

Order and errors: the buffer is a FIFO in front of the steering, so the beats leave in the
order the manager sent them, and the W-route FIFO's head still decides each beat's
destination at the buffer's output: the W-ordering argument below is unchanged (the W-route
entry is still written at the grant). A decode-error burst's beats leave the buffer into the
error responder. A denied write's beats are drained by the firewall; the buffer holds beats in
the manager node only, above the crossbar, and changes nothing below it.

Latency: a beat that meets no wait is one cycle later at the steering (3 cycles from the
manager port to the subordinate port, architecture specification, "Transaction path and
latency"); a burst whose AW leads by 2 cycles or less reaches the subordinate in the same
cycles as without the buffer, because its first beat waits for the firewall's W-order entry
either way. AR, R and B do not pass the buffer.

Timing: the buffer's flags (not full towards the W slice, not empty towards the steering) are
registers, so the W grant from the crossbar (``w_ready_i``, from the firewall's W-order flags
and ``hk_sub_port``'s W slice ready) ends in the buffer's read pointer, count and flags rather
than in the W slice's register enables; the head is a 4:1 multiplexer (two levels) on the data
bits in front of the crossbar's W mux, beside the W-route head's select. No valid-to-ready path
is added: the slice-to-buffer handshake is registered on both sides.

Area: ``W_BUF_DEPTH x W_W`` data flops with their write enables, two 2-bit pointers, a 3-bit
count and two flags: 1,156 data flops per manager port's node in smartnic-main (9,248 for the 8
ports), 292 in bringup-min (584 for its 2 ports); each array is below the 4,096 bits from which
the RAM wrapper would be used. The debug manager's node has no buffer (``W_BUF_DEPTH`` 0: the
debug manager presents its W beats from its registers, one burst at a time, and has no W
throughput target). Measured (``make synth-unit``, bringup-min node, the parameter set of
section "Area"): 11,038 cells and 1,791 um2 with the buffer, 9,317 cells and 1,567 um2 for the
node without it, so the buffer costs 1,721 cells and 224 um2; worst register-to-register slack
+889.7 ps (+901.2 ps without it; both from the AW slice into the write-response table's order
registers), worst input-to-register slack +963.3 ps, now from ``w_ready_i`` into the
buffer's not-full flag (+964.8 ps without it, from ``axi_rready_i``), no failing endpoint.
smartnic-main node M0: 50,633 cells plus 16 tiles and 10,815 um2 with the buffer, 45,123 cells
and 10,041 um2 without it (the buffer: 5,510 cells, 774 um2); worst input-to-register slack
+835.9 ps (+853.5 ps without it), both from ``w_ready_i`` into the W-route FIFO's not-full
flag; no failing endpoint. The worst register-to-register slack, +71.6 ps with the buffer and
+462.3 ps without it, is in both runs on a path the buffer does not touch: the read reorder
buffer's input slice into the write enables of its RRESP side array (``hk_mgr_rd_path`` and
``hk_rob_rd`` are the same sources in both runs); the difference is one net of fanout 19 that
synthesis drives with an ``INVx1`` (548 ps) in one netlist and a ``BUFx2`` (303 ps) in the
other, before any placement-based repair.

Hazards and how they are handled
--------------------------------

W-ordering deadlock rule. Two managers whose AWs are granted in opposite orders at
two subordinates would each wait for the other's data. The rule holds only if each manager's
W-route FIFO lists its AWs in grant order. Two properties of this unit give that order:

* The skid buffer presents one AW at a time (its older entry), in the order the manager issued
  them. The next AW is presented only after the previous one was taken.
* The W-route entry is written in the cycle the AW leaves the skid buffer, and the AW leaves in
  the cycle the crossbar grants it (``aw_ready_i`` is the grant being taken). The subordinate's
  W-order FIFO is written in that same cycle.

So the W-route FIFO order is this manager's grant order, and the oldest granted AW with
unfinished data is at the head of both its W-route FIFO and its subordinate's W-order FIFO: its
beats can always move. Writing the entry later than the grant (for example at the remapper's
acceptance, or from a queue behind the steering), or letting a second AW pass the first before
the first is granted, would break that argument; the RTL does neither (the skid buffer holds a
second AW behind the first, never beside it).

W before AW. The manager may present W beats before their AW. They wait in the W slice and the
W buffer (``w_valid_o`` stays low while the W-route FIFO is empty) and the AW path does not depend on W,
so the AW proceeds and opens the route. W beats never move before their AW's grant, as the
crossbar requires.

Decode errors. An AW or AR with no matching rule still passes the remapper, so it takes a
remapped ID and is ordered with the ID's other transactions: the error responder is one more
destination, and a decode error behind a transaction of its ID at a subordinate (or the other
way round) is buffered like any reuse of an ID at another destination. The W-route entry of a decode-error AW has the error flag set, and its
beats go to the responder, which accepts and drops them and pushes the B (DECERR) only on the
handshake of the counted last beat (the node's WLAST, section "Manager protocol faults"), so B
never precedes the burst's last beat. The responder takes W beats only while it holds an AW and
its B FIFO has room, so a last beat is never taken without space for its response. A request
whose burst crosses a 4 KB boundary takes the same path.

Decode-error events. ``derr_aw_valid_o`` / ``derr_ar_valid_o`` pulse for one cycle on the
handshake of the request into the responder, with the address and the manager ID from the
remapper's output payload: ``hk_mgr_port`` writes AWID / ARID into the payload's manager-ID
field (``HK_AX_MID``), which travels with every request and is never driven onto a subordinate
port. The AW and AR slices therefore hold the ID once, inside the payload. The same pulse
carries the record's cause and protocol-fault code (``derr_*_cause_o``, ``derr_*_proto_o``:
CAUSE 0 / PROTO 0 for an address that matches no rule, CAUSE 3 / PROTO 1 for a 4 KB crossing,
section "Manager protocol faults"), AxLOCK (``derr_*_lock_o``) and, on AW, AWATOP
(``derr_aw_atop_o``).

Manager protocol faults
~~~~~~~~~~~~~~~~~~~~~~~

A manager that breaks the AXI protocol must not hang or expose the other managers. The node
does not trust two things a manager gives it: WLAST and the 4 KB rule.

W beat count. Every W-route FIFO entry also holds the burst's AWLEN (entry ``{AWLEN, decode
error, subordinate index}``). The node counts the W beats of the burst at the FIFO's head and
takes the *counted last* beat (beat number AWLEN, counting from 0) as the end of the burst,
whatever WLAST the manager gave:

* the W payload towards the request crossbar (``w_payload_o``) and towards the error responder
  carries WLAST = counted last, so the subordinate's W-order FIFO, the subordinate and the
  error responder see exactly AWLEN + 1 beats with WLAST on the last;
* the W-route FIFO pops on the handshake of the counted last beat;
* the manager's WDATA and WSTRB pass unchanged.

A burst whose WLAST differs from the count is a *WLAST fault*: WLAST high on a beat before the
counted last, or low on the counted last. The first such beat of a burst raises one event
(``wflt_valid_o``, a register, one cycle after that beat's handshake out of the W buffer, with
the burst's AWLEN in ``wflt_len_o``); later mismatches of the same burst raise none. The burst is not cut short and
not extended: the beats up to the counted last go to the burst's destination with their data,
and the next beat the manager sends, whatever it means to the manager, is the first beat of
its next burst (or waits for the next AW). The W channel therefore always ends a burst after
AWLEN + 1 beats and never hangs; the data that a faulty manager sends is what reaches the
subordinate, beat for beat. The write response is not changed: the subordinate answered the
AWLEN + 1 beats it received, and the B it gives is the B of that write; the fault is reported
to the fault log, not in BRESP (a SLVERR would claim that the subordinate refused the data,
which it did not). The same holds for a decode-error write: the error responder drains
AWLEN + 1 beats and its DECERR B follows the counted last beat.

Counting costs no cycle: the counted-last flag comes from registers (a beat counter, a
registered "next beat is the last" flag computed from the counter and the head's AWLEN in the
cycle before, and the head entry's "AWLEN = 0" bit for a burst's first beat), so the path into
the request crossbar is one flag select behind the FIFO head, next to the subordinate index
that already takes that path.

4 KB crossing. An AW or AR whose burst crosses a 4 KB boundary (illegal AXI) is not forwarded.
The test, for INCR only (a WRAP burst is at most 2 KB and aligned to its size, a FIXED burst
repeats one address: neither can cross): with ``a`` = AxADDR[11:0] and ``m`` = 2**AxSIZE - 1,
the burst crosses when ``(a | m) + (AxLEN << AxSIZE) > 4095``, that is when the last byte of
the burst, from the start address aligned down to 2**AxSIZE, lies in another 4 KB page than
the start. It is computed beside the address decoder (``hk_addr_dec``'s ``cross_o``), in the
cycle that ends in the remapper's output register: a 3-level shift of AxLEN and one 16-bit add
(or compare) of page-offset bits, parallel to the decoder's compares. A crossing request takes
the decode-error path: the remapper sees it as one more request to the error responder
(``req_err_i`` = no rule matched OR crossing), so it is ordered with its ID's other
transactions like a decode error, and ``hk_err_sub`` answers it: a write's W beats are drained
by count and its B (DECERR) follows the counted last beat; a read gets AxLEN + 1 R beats of
zero data with DECERR; an atomic with read data also gets its R beats (AtomicLoad, AtomicSwap
AWLEN + 1, AtomicCompare max(1, (AWLEN + 1) / 2)). Its fault record has CAUSE 3 (protocol
fault) and PROTO 1 (4 KB crossing at the manager port). An address that matches no rule is a
decode error (CAUSE 0, PROTO 0) whether or not the burst also crosses. The crossing flag travels
as one bit beside the payload in the remapper's output register (``PAYLOAD_W = AX_W + 1``) and
is never driven towards the crossbar.

Fault records. The top level builds one record per event (``hk_xbar``):

==================  =========================================================================
Event               Record fields
==================  =========================================================================
Decode error,       ADDR AxADDR, LEN AxLEN, SIZE AxSIZE, PROT AxPROT, MID AxID, MGR the fabric
4 KB crossing       manager index, CAUSE 0 (decode error) or 3 (4 KB crossing), REGION 0, LOCK
(``derr_*``)        AxLOCK, ATOP AWATOP (0 for a read), PERM 0, PROTO 0 or 1; WRITE 1 for an
                    AW, 0 for an AR; SUB 0. TIME: the cycle the error responder takes the
                    request.
WLAST fault         ADDR 0, LEN the burst's AWLEN, SIZE 0, PROT 0, MID 0 (the W channel has no
(``wflt_*``)        ID and the node keeps no address per burst), MGR the fabric manager index,
                    CAUSE 3, REGION 0, LOCK 0, ATOP 0, PERM 0, PROTO 2; WRITE 1; SUB 0. TIME:
                    one cycle after the first mismatching beat's handshake out of the W
                    buffer.
==================  =========================================================================

A WLAST fault and a decode error of the same node can happen in the same cycle: the WLAST
fault has a fault-log source of its own (the firewall and fault log page, "Event sources").

Interleaved R. The ID restore is a lookup per beat, so R beats of different remapped IDs may
interleave at beat granularity and each is restored on its own. The reorder buffer keeps the
beats of one manager ID contiguous (``doc/units/rob.rst``).

Parameters
----------

``MGR_IDX`` 0..8 (the fabric manager index: the manager ports 0 to ``NUM_MGR - 1``, the debug
manager's node ``NUM_MGR``, instantiated in ``hk_xbar`` as ``g_dbg``) is checked by the node; the decoder checks the rule
table, ``NUM_SUB`` and ``SUB_IDX_W``; the remappers check ``RID_W``, ``MAX_OUT_RD`` and
``MAX_OUT_WR``; ``hk_rob_rd`` checks ``ROB_RD_BEATS``; ``hk_mgr_port`` checks ``MGR_ID_W`` 1..32, ``ADDR_W`` 12..64, ``DATA_W`` (a
power of two, 32..1024) and ``USER_W`` 1..64. An illegal value prints ``ERROR: <module>: ...``
and stops elaboration.

Area
----

Budget (``make synth-unit``, ASAP7, slow corner, 500 MHz, the configuration's parameters; cells
without the RAM macros): the node of a manager port at most **8,000 cells in bringup-min** and
at most **20,000 cells in smartnic-main** (node M0); the debug manager's node together with
``hk_dbg_mgr`` at most 6,000 cells in bringup-min (the debug manager page, section "Area").

Measured with ``make synth-unit SYN_TOP=hk_mgr_node SYN_CFG=<config> SYN_PARAMS="MGR_IDX 0
NUM_SUB .. SUB_IDX_W .. ADDR_W .. DATA_W .. USER_W .. MGR_ID_W .. RID_W .. MAX_OUT_RD ..
MAX_OUT_WR .. ROB_RD_BEATS .."`` with the values of ``hk_cfg_<config>.vh`` (the debug manager's
node: ``MGR_IDX 2``, ``MAX_OUT_RD 2``, ``MAX_OUT_WR 2``, ``ROB_RD_BEATS 32``, the sizes that
``hk_xbar`` gives it). The rule table (``NUM_RULES``, ``RULE_BASE``, ``RULE_MASK``, ``RULE_SUB``,
``RULE_REGION``) does not pass through the flow's parameter list (the apostrophe of a sized
literal breaks its quoting), so for these runs the configuration's rule table was written as the
parameter defaults of ``hk_mgr_node`` in a copy of the sources; nothing else differed. *Before*
is the state before the reorder buffer and skid buffer changes of this page, *after* this state
(measured on sources that also carried a node-size option for the debug manager's node, which
leaves a manager port's node as it is; that option is not part of this state). Cells are the
flow's instance count minus the macros; the area includes the macros.

==========================================  =======  ======  ==========  =========  =========
Node                                        Cells    Macros  Area (um2)  reg2reg    in2reg
==========================================  =======  ======  ==========  =========  =========
bringup-min, manager port, before           20,336   0       2,820       +878.3 ps  +804.5 ps
bringup-min, manager port, after            9,163    1       1,565       +815.8 ps  +969.8 ps
bringup-min, debug manager, before          19,219   0       2,652       +827.2 ps  +791.0 ps
smartnic-main, manager port M0, before      41,472   20      10,540      +460.5 ps  +758.8 ps
smartnic-main, manager port M0, after       44,795   16      10,063      +194.3 ps  +831.7 ps
==========================================  =======  ======  ==========  =========  =========

No failing endpoint in any run. The macros are ``fakeregfile_64x64`` tiles of the read reorder
buffer's data RAM (bringup-min: its 32 x 64 store in one tile, which before stayed in flops;
smartnic-main: 20 before, 4 rows x 4 columns = 16 after).
The worst input-to-register path moved: before, the grant
(``aw_ready_i`` / ``ar_ready_i``) ran into the reorder order tables' flags through the remapper's
accept; after, it ends at the W-route FIFO's push and the skid entries (section "Remapper output
skid buffer").

With the W buffer (section "W buffer") the bringup-min node measures 11,038 cells, over the
8,000 budget by 3,038 (the buffer's share 1,721), and the smartnic-main node M0 50,633 cells,
over the 20,000 budget by 30,633 (the buffer's share 5,510). Against the budget, in the state
of the table:
bringup-min 9,163 cells, over the 8,000 budget by 1,163. smartnic-main
44,795 cells, over the 20,000 budget by 24,795 and 3,323 cells more than before: the four tiles
saved (916 um2 of macro area; the node's area fell from 10,540 to 10,063 um2) are not cells,
while the RRESP side array (512 flops with its write decode and two 256:1 read selects) and the
two skid entries are. The smartnic-main worst register-to-register slack fell from +460.5 ps to
+194.3 ps on the same path (the reorder buffer's input slice through stage 1 into a write
pointer; not analysed further: the stored-beat enable now also drives the side array's 512
flop enables). The debug manager's node is unchanged (19,219 cells; sizing it for one transaction is not done, the
debug manager page, section "Area").

Where the remaining cells of the bringup-min node are, by module (a Yosys generic-gate count of
the after state, ``synth -noabc`` then ``abc -g`` with the hierarchy kept, run by hand, not a make
target, for proportions only; its total, 5,790 gates, is not comparable with the flow's cells):
the reorder units 38% (``hk_rob_rd`` 851, two ``hk_rob_ord`` 1,210, ``hk_rob_wr`` 168), the five
manager-port slices 17% (963) and the reorder input slices 4% (252), the two remappers 16% (911),
the two skid entries 6% (326), the error responder with its FIFOs 5% (274), the RRESP side array
4% (250), the two decoders 4% (227), the W-route FIFO 3% (181). Not done: a redesign that would
bring the node under 8,000 cells (candidates: fewer full slices where the timing allows, the
order tables' per-tag fields in a register file).

Atomics
-------

An AXI5 atomic with a read response (AtomicLoad, AtomicSwap, AtomicCompare) takes a write
remapper entry and a write tag; its R beats return with write-table bit 1 and pass to the
manager's R channel with the ID from the write remapper, bypassing the read reorder buffer; its
B is released after its last R beat, and the B's delivery completes the write entry. To an
unmapped address it receives DECERR on B and on its R beats from ``hk_err_sub`` (count in
``doc/units/rob.rst``, section "Atomics with read data").
