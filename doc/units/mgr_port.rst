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
  write ``hk_id_remap`` (``PAYLOAD_W = AX_W``, ``req_space_i`` tied high), the steering of the
  remapper output to the request crossbar or to the error responder, the W-route FIFO
  (``hk_fifo_sync``, ``MAX_OUT_WR`` entries of ``{decode error, subordinate index}``) with the W
  steering, and the write-response reorder table ``hk_rob_wr`` between ``b_*_i`` and the
  manager-port B slice, followed by the B ID restore (write remapper lookup) and the write
  completion.
* ``hk_mgr_rd_path`` (``rtl/mgr``): the AR ``hk_addr_dec``, the read ``hk_id_remap``, the AR
  steering, and the read reorder buffer ``hk_rob_rd`` between ``r_*_i`` and the manager-port R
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
* performance status outputs, one cycle high for every cycle in which the remapper holds a
  request for that cause: ``rd_stall_full_o`` (read remapper full: no free entry or
  ``MAX_OUT_RD`` in flight), ``rd_stall_dest_o`` (the AR's ID is outstanding at another
  destination and the reorder buffer has no space for the burst), ``rd_stall_space_o`` (the AR
  must be buffered behind a buffered transaction of its ID and there is no space),
  ``wr_stall_full_o`` (write remapper full). A write never stalls for reorder space (the
  write-response table has a tag per outstanding write). The top level leaves them unconnected
  for the performance monitor.

Pipeline and latency
--------------------

Cycle counts with every slice in full mode and no backpressure; cycle 0 is the handshake at
the manager port.

===============================  ======  ====================================================
Path                             Cycles  Stages in this unit
===============================  ======  ====================================================
AW/AR: port to ``aw_valid_o`` /  2       1: manager-port slice; 2: decode and remap lookup
``ar_valid_o``                           into the remapper output register. The crossbar's
                                         grant into the subordinate-port slice is the third
                                         cycle of the architecture's 3-cycle path.
W: port to ``w_valid_o``         1       manager-port slice, then combinational steering. A
                                         beat also waits for the W-route entry of its burst,
                                         visible in the cycle after the AW's grant.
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
Decode-error WLAST to            1       the responder's B FIFO (and, for an atomic with
``err_b_valid_o``                        data, its R FIFO).
Decode-error AR to               1       the responder's AR FIFO; then one beat per cycle.
``err_r_valid_o``
===============================  ======  ====================================================

A slice in bypass mode removes its cycle. Every stream moves one beat per cycle: the slices are
full-throughput skid buffers, the remapper takes a request in the cycle its output register is
emptied, the W-route FIFO shows the next burst's destination in the cycle after WLAST, and the
reorder units take one beat in and give one beat out per cycle.

Buffers
-------

=====================  ===========================  =============================================
Buffer                 Size                         Why
=====================  ===========================  =============================================
Manager-port slices    2 entries per channel        A skid buffer: ready, valid and data leave
                                                    registers and one beat per cycle still moves.
Remapper output        1 entry per direction        One request presented downstream at a
register                                            time, in issue order.
W-route FIFO           ``MAX_OUT_WR`` entries of    An entry lives from the AW's issue to its
                       ``SUB_IDX_W + 1`` bits       WLAST, inside the write remapper's window of
                                                    ``MAX_OUT_WR`` writes in flight, so the FIFO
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
                       of ``DATA_W + 2`` bits),     (256 beats; 32 in bringup-min); tags: one per
                       ``MAX_OUT_RD`` tags          read in flight (``doc/units/rob.rst``).
Write-response table   ``MAX_OUT_WR`` tags in       One per write in flight, so a write never
                       flops                        waits for reorder space.
Reorder input slices   2 entries on R and on B      Registered ready towards the response
                                                    crossbar and a registered start for the rid
                                                    lookup (the one added R/B cycle).
=====================  ===========================  =============================================

Handshakes
----------

* All inside streams are valid/ready pairs with the AXI rules: every output valid of the node
  comes from registers (remapper output register, W slice, FIFO flags) and is held with its
  payload until taken.
* ``aw_valid_o = out_valid && !out_err && room`` and the responder's AW valid is the same with
  ``out_err``. ``room`` (W-route FIFO not full) changes only by a push, and a push only happens
  with the waiting AW's own handshake, so neither valid can drop while it waits.
* Remapper ``out_ready_i = room && (out_err ? responder ready : aw_ready_i)``; the W-route push
  is the remapper output handshake itself.
* ``w_valid_o = W beat valid && head valid && !head error``; the W slice's ready is the ready of
  the head's destination. The FIFO pops on the WLAST handshake.
* ``b_ready_o`` / ``r_ready_o`` are the reorder units' input-slice ready (a register).
* Completion: the write remapper's ``cpl_valid_i`` is the B handshake into the manager-port B
  slice, registered (the remapper sees it one cycle later, with its rid in ``cpl_rid_i``); the
  read remapper's is the R handshake into the R slice with the payload's last bit set and
  write-table bit 0, registered the same way. The restored manager ID is read in the handshake
  cycle, before the entry can free. The late free only makes the remapper conservative for a
  cycle (a request may be decided buffered and then convert in the reorder buffer). The R handshake of the last beat with write-table bit 1 is the atomic
  read-done event to ``hk_rob_wr``.

Hazards and how they are handled
--------------------------------

W-ordering deadlock rule. Two managers whose AWs are granted in opposite orders at
two subordinates would each wait for the other's data. The rule holds only if each manager's
W-route FIFO lists its AWs in grant order. Two properties of this unit give that order:

* The remapper presents one AW at a time from a single output register, in the order the
  manager issued them. The next AW is presented only after the previous one
  was taken.
* The W-route entry is written in the cycle the AW leaves the remapper, and the AW leaves in
  the cycle the crossbar grants it (``aw_ready_i`` is the grant being taken). The subordinate's
  W-order FIFO is written in that same cycle.

So the W-route FIFO order is this manager's grant order, and the oldest granted AW with
unfinished data is at the head of both its W-route FIFO and its subordinate's W-order FIFO: its
beats can always move. Writing the entry later (for example from a queue behind the remapper),
or letting a second AW pass the remapper before the first is granted, would break that
argument; the RTL does neither.

W before AW. The manager may present W beats before their AW. They wait in the W slice
(``w_valid_o`` stays low while the W-route FIFO is empty) and the AW path does not depend on W,
so the AW proceeds and opens the route. W beats never move before their AW's grant, as the
crossbar requires.

Decode errors. An AW or AR with no matching rule still passes the remapper, so it takes a
remapped ID and is ordered with the ID's other transactions: the error responder is one more
destination, and a decode error behind a transaction of its ID at a subordinate (or the other
way round) is buffered like any reuse of an ID at another destination. The W-route entry of a decode-error AW has the error flag set, and its
beats go to the responder, which accepts and drops them and pushes the B (DECERR) only on the
WLAST handshake, so B never precedes WLAST. The responder takes W beats only while it holds an
AW and its B FIFO has room, so a WLAST is never taken without space for its response.

Decode-error events. ``derr_aw_valid_o`` / ``derr_ar_valid_o`` pulse for one cycle on the
handshake of the request into the responder, with the address and the manager ID from the
remapper's output payload: ``hk_mgr_port`` writes AWID / ARID into the payload's manager-ID
field (``HK_AX_MID``), which travels with every request and is never driven onto a subordinate
port. The AW and AR slices therefore hold the ID once, inside the payload.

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

Atomics
-------

An AXI5 atomic with a read response (AtomicLoad, AtomicSwap, AtomicCompare) takes a write
remapper entry and a write tag; its R beats return with write-table bit 1 and pass to the
manager's R channel with the ID from the write remapper, bypassing the read reorder buffer; its
B is released after its last R beat, and the B's delivery completes the write entry. To an
unmapped address it receives DECERR on B and on its R beats from ``hk_err_sub`` (count in
``doc/units/rob.rst``, section "Atomics with read data").
