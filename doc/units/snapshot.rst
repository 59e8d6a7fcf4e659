Outstanding-transaction snapshot
================================

``rtl/regs``: ``hk_snap`` (capture and register-bus block) and ``hk_snap_age`` (the age of the
oldest outstanding transaction, one per fabric manager and direction).

Purpose
-------

Software reads a frozen copy of every fabric manager's outstanding-transaction state while
traffic goes on: the ID-remapper tables, the reorder occupancy and the age of the oldest
outstanding read and write. A subordinate that never answers shows as an age that grows from
capture to capture, without a debugger.

Captured state
--------------

A write of ``SNAP_CMD.CAPTURE = 1`` (strobe lane 0) captures, in one fabric cycle ``C`` (the cycle
in which the write takes effect, no later than its acknowledge), for every fabric manager ``m``
(the manager ports and the debug manager, ``NUM_FMGR`` in all):

* **ID-remapper tables**, read and write, every entry ``e`` of ``2**RID_W``: ``VALID`` (the entry
  is in use), ``MID`` (the manager ID it holds), ``DEST`` and ``DEST_ERR`` (its destination: a
  subordinate index, or the decode-error responder), ``COUNT`` (its transactions in flight). The
  values are those the remapper's table registers hold in cycle ``C``. For an entry with
  ``VALID = 0`` only ``VALID`` and ``COUNT`` (0) are defined: ``MID``, ``DEST`` and ``DEST_ERR``
  are the entry's last allocation (undefined if it was never allocated since reset).
* **Totals**: ``SNAP_OUT.RD`` and ``.WR``, the remappers' in-flight totals in cycle ``C`` (the sum
  of the valid entries' counts).
* **Reorder occupancy**: ``SNAP_ROB.RD_BEATS``, fabric beats of the read reorder buffer allocated
  in cycle ``C`` (space is reclaimed in allocation order, so a delivered read's beats count until
  every older allocation is reclaimed); ``SNAP_ROB.WR_HELD``, B responses held in the
  write-response reorder table (stored responses and its output register; a B in its input
  slice is not counted).
* **Ages**: ``SNAP_AGE_RD`` and ``SNAP_AGE_WR``: ``C - A``, where ``A`` is the cycle in which the
  remapper accepted the oldest transaction of that manager and direction that is still in
  flight (accepted and not yet completed by the remapper's completion); 0 when none is in
  flight; saturating at ``2**32 - 1``. The age unit may observe the set of transactions in
  flight up to ``L`` cycles late (``L`` at most 4, stated in ``hk_snap_age``'s header): the age
  is exact whenever no transaction of that manager and direction was accepted or completed in
  cycles ``C - L`` to ``C``; otherwise it is the age in ``C`` of the oldest transaction in
  flight in one of those cycles, or 0 if none was in flight in one of them.
* ``SNAP_TIME``: the time base (``hk_timestamp``) in cycle ``C``. ``SNAP_STATUS.VALID`` is 1 from
  the first capture on.

Acceptance and completion are the remapper's: a transaction is in flight from the cycle of its
acceptance (the remapper's request handshake) up to, not including, the cycle of its completion
(the last R beat or the B delivered to the manager port's side of the node). The remapper's
table retires the transaction (``COUNT``, total, ``VALID``) one cycle after the completion, so a
capture in that cycle shows it in the table and not in the age. An atomic with read data is a write; its R beats do not
make it a read.

Reading the copy
----------------

The copy stays until the next capture; reads never disturb traffic. Offsets
(``doc/registers.rst``, "Snapshot registers"): ``SNAP_CMD`` 0x4000, ``SNAP_STATUS`` 0x4004,
``SNAP_TIME`` 0x4008, and per fabric manager ``m`` a block at ``0x4100 + 0x100 x m``:
``SNAP_OUT`` +0x00, ``SNAP_ROB`` +0x04, ``SNAP_AGE_RD`` +0x08, ``SNAP_AGE_WR`` +0x0C,
``SNAP_RD_ENTRY_e`` +0x40 + 4e, ``SNAP_WR_ENTRY_e`` +0x80 + 4e. Every other offset of 0x4000 to
0x7FFF returns ``pslverr``. Reset values are 0. Fields narrower than their register
(``MID`` of ``MGR_ID_W`` bits, ``DEST`` of ``SUB_IDX_W`` bits) read 0 above their width.

Microarchitecture
-----------------

``hk_snap`` is one block on the fabric clock beside ``hk_regs``. It holds the register-bus
decoder, the copy registers, one ``hk_snap_age`` per fabric manager and direction and the
registered read multiplexer. ``hk_xbar`` wires every manager node's observation outputs into
it (index ``m``, the debug manager last) and gives it the time base ``hk_timestamp``.

Observation outputs of the manager nodes (``hk_mgr_node`` header). They are wires from
registers that already exist, passed up through ``hk_mgr_rd_path`` / ``hk_mgr_wr_path`` from
``hk_id_remap``, ``hk_rob_rd`` and ``hk_rob_wr``. They add no logic to a request or response
path and no load that a path's timing depends on:

* ``obs_{rd,wr}_valid_o``, ``_id_o``, ``_dest_o`` (``{decode error, subordinate index}``),
  ``_cnt_o``: the remapper's table registers of every entry, entry ``e`` at ``[e*W +: W]``.
  An entry's manager ID and destination registers have no reset and are written only at
  allocation: for an entry with VALID = 0 they hold the values of its last allocation (never
  written after reset). ``obs_{rd,wr}_total_o``: the remapper's total-count register.
* ``obs_rd_beats_o``: ``ROB_RD_BEATS`` minus the read reorder buffer's free-count register,
  that is the beats allocated to buffered reads and not yet reclaimed (the buffer frees space
  in allocation order, one allocation per cycle, after a read is delivered or converts to
  direct).
* ``obs_wr_held_o``: B responses held by the write-response reorder table, the number of set
  received flags (stored responses waiting for their predecessors or for an atomic's read
  data) plus the output register (a stored response picked for delivery and not yet taken).
  A B in the table's input slice is not counted.
* The counts are zero-extended to the register fields (8 bits, RD_BEATS 16), so every node
  has the same output widths. The RD_BEATS subtraction from a constant and the WR_HELD adder
  tree are formed from registers and drive only the snapshot.
* Events: the latency outputs ``lat_*_o`` that the nodes already have. Acceptance is the
  remapper's request handshake, the cycle in which the reorder unit allocates the
  transaction's tag (``lat_rd_alloc_o`` / ``lat_wr_alloc_o`` with the tag); completion is
  the RLAST handshake of a read into the manager-port R slice (``lat_r_last_o`` with
  ``lat_r_read_o`` = 1: an atomic's R beats complete nothing) or the B handshake into the B
  slice (``lat_b_dlv_o``), the cycle in which the reorder unit frees the tag
  (``lat_r_tag_o`` / ``lat_b_tag_o``). Decode errors are accepted and completed the same way.
  The remapper itself retires the transaction one cycle after that handshake, so a table
  COUNT can include a transaction that the age unit already treats as completed.

Capture. A register-bus request in cycle ``r`` is decoded into registers in ``r``; a write
of SNAP_CMD with CAPTURE = 1 and strobe lane 0 sets one capture strobe per manager (to keep
the enable fanout per manager), and the copy registers of every table field, total, reorder
count and SNAP_TIME load in the next cycle: ``C = r + 1``. The age units' outputs are
registers that give in cycle ``c + 1`` the age of cycle ``c``; the age copies load one cycle
later, in ``C + 1``, with the ages of cycle ``C``. SNAP_STATUS.VALID is set with the first
capture. The copy registers are datapath registers (a flop per captured bit, loaded only by
a capture, no reset); the read path returns 0 for every register while VALID is 0, which
gives the reset values. A capture adds nothing to the nodes and never stalls traffic.

Age of the oldest transaction (``hk_snap_age``). Per reorder tag (``MAX_OUT`` tags of the
node and direction): an in-flight flag, set by the acceptance and cleared by the completion
of the tag; the acceptance time ``A`` (``time_i`` of the acceptance cycle, loaded with the
tag's decoded acceptance as enable); a wrap count, the wraps of the time base since
acceptance, counted when ``time_i`` is 2**32-1 and saturating at 2. The oldest transaction is
the one with the largest key ``{in flight, wraps, ~A}``: a transaction accepted before the
last wrap is older than every one accepted after it, and within one epoch the smaller ``A``
is older. A tree of 4-input maximum stages finds it: each node compares inputs 0 and 1 and
inputs 2 and 3 (35-bit compares, a tie to the lower input), then the two winners, and loads
the winner into a register, so two compares and two 2:1 selects lie between registers; wrap
counts in the tree registers count on like the tags'. ``LEVELS = max(1, ceil(log4(MAX_OUT)))`` stages:
smartnic-main (32 tags) 32, 8, 2, 1 in three stages. The last stage forms ``time_i - A``
modulo 2**32 (one 33-bit addition of ``time_i``, ``~A`` and a carry-in): wraps = 0 gives the
age; wraps = 1 gives it when ``time_i < A`` and 2**32-1 otherwise (the age is 2**32 or more);
wraps = 2 gives 2**32-1; nothing in flight gives 0. No search over the tags: the tree is the
whole selection.

Lag: the tag registers and the ``LEVELS`` tree stages put the in-flight set that the age of
cycle ``c`` uses at the set after the events of cycle ``c - L``, ``L = LEVELS + 1``: L = 2
for up to 4 tags (bringup-min, the debug manager), 3 for up to 16, 4 for up to 64
(smartnic-main). The age is exact when no transaction of the manager and direction was
accepted or completed in cycles ``C - L + 1`` to ``C``, and otherwise the age in cycle ``C``
of the oldest transaction in flight after cycle ``C - L``, or 0 if none was, within the
page's definition with ``L`` at most 4.

Read path. Stage A (the cycle after the request): the decoded request, a one-hot word select
over the manager block's registers (OUT, ROB, AGE_RD, AGE_WR, the read entries, the write
entries) and a one-hot manager select from the page (0x41 + m). Stage B: per manager an
AND-OR select of its copy words by the word select, into a register; the global word
(SNAP_CMD 0, SNAP_STATUS, SNAP_TIME) into a register. Stage C: an AND-OR select over the
managers by the manager select into the read-data register with the acknowledge. Every
access is acknowledged three cycles after ``rb_req_i``. An offset of 0x4000-0x7FFF that is
no register, including the blocks of managers ``m >= NUM_FMGR``, is acknowledged with
``rb_err_o``; a write to a read-only register is ignored without an error, as elsewhere in
the map; ``rb_prot_i`` is not checked. ``rb_rdata_o`` and ``rb_err_o`` are 0 outside the
acknowledge cycle.

Sizes (register bits; synthesis removes the copies of count bits that are constant zero):
per manager 2 x 2**RID_W entries of {VALID, MID, DEST, DEST_ERR, COUNT}, two totals, RD_BEATS,
WR_HELD and two ages, 776 bits in smartnic-main (16 entries, 8-bit IDs, 8 subordinates); per
age unit 35 bits per tag and per tree node plus the 33-bit age register, 1,538 bits for 32
tags. smartnic-main (9 fabric managers): about 7,000 copy bits and 18 age units of 32 tags
(the debug manager's two of 2 tags).

Timing (500 MHz on ASAP7): the tag registers are enabled by the node's acceptance and
completion handshakes through a tag decode, as the reorder units' own tag registers are; a
tree stage is two 35-bit compares and two 2:1 selects; the age stage one 33-bit addition and
a 2:1 select; the read stages are AND-OR selects of at most 36 words and at most 63 managers
between registers.

Synthesis (``make synth-unit``, ASAP7, slow corner, 2 ns clock, 30% of the period as input
and output delay, before placement): ``hk_snap_age`` with 32 tags 12,193 cells, worst slack
register to register 943 ps, input to register 596 ps; ``hk_snap`` with the smartnic-main
parameters (9 fabric managers, the debug manager's 2 tags per direction) 217,216 cells, worst
slack register to register 757 ps, input to register 291 ps, no failing endpoint. The 16 age
units of 32 tags are about 195,000 of those cells (per tag a 35-bit register with its load
enable and its share of the compare tree): the exact ages dominate the snapshot's area. Not
run: placement and routing, and the whole crossbar's synthesis with
the snapshot.

Verification. The testbench and the checkers of the snapshot are written from this page by
someone other than the designer; they do not exist yet. The designer's own checks, not part
of the suite, in Verilator: ``hk_snap`` alone (3 fabric managers, 4 entries) with random node outputs,
every offset of the globals, the three manager blocks and one page beyond read before any
capture, after a SNAP_CMD write without strobe lane 0 and after each of five captures, with a
read and a write accepted and completed on two managers between captures: values, PSLVERR and
the three-cycle acknowledge as stated here, no mismatch; and
``hk_snap_age`` alone against a cycle model (random acceptances and completions
by lowest free tag, a 64-bit virtual time with jumps that stop short of a wrap and step
through it, quiet phases): MAX_OUT 1, 4, 13, 32 and 64, 200,000 cycles each, no mismatch
with the exact age where no event fell in the lag window and with the window rule elsewhere,
including saturated ages and ages beyond 2**31.
