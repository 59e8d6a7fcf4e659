Outstanding-transaction snapshot
================================

``rtl/regs``: ``hk_snap`` (register-bus block, capture, live table read, age scan control and
the read pipeline) and ``hk_snap_age`` (one per fabric manager and direction: the per-tag
in-flight flags, the acceptance-time store and the scan for the oldest transaction).

Purpose
-------

Software reads every fabric manager's outstanding-transaction state while traffic goes on:
the ID-remapper tables, the in-flight totals, the reorder occupancy and the age of the oldest
outstanding read and write. A subordinate that never answers shows as an age that grows from
capture to capture, without a debugger.

What a read returns
-------------------

Two kinds of state, told apart here and on every register below:

* **Captured** (consistent with each other, frozen until the next capture): ``SNAP_TIME``,
  ``SNAP_OUT``, ``SNAP_ROB``, ``SNAP_AGE_RD`` and ``SNAP_AGE_WR`` of every manager. They all
  describe one cycle ``C``, the capture cycle.
* **Live**: the remapper table entries ``SNAP_RD_ENTRY_e`` and ``SNAP_WR_ENTRY_e``. A read
  returns the entry as it is at the time of the read (below); entries read one after the other
  are of different cycles and need not agree with each other or with the captured totals.

Capture
-------

A write of ``SNAP_CMD.CAPTURE = 1`` (strobe lane 0) whose register-bus request is in cycle
``r`` captures in cycle ``C = r + 1``, for every fabric manager ``m`` (the manager ports and
the debug manager, ``NUM_FMGR`` in all):

* **Totals**: ``SNAP_OUT.RD`` and ``.WR``, the remappers' in-flight totals (total-count
  registers) in cycle ``C``.
* **Reorder occupancy**: ``SNAP_ROB.RD_BEATS``, fabric beats of the read reorder buffer
  allocated in cycle ``C`` (space is reclaimed in allocation order, so a delivered read's beats
  count until every older allocation is reclaimed); ``SNAP_ROB.WR_HELD``, B responses held in
  the write-response reorder table (stored responses and its output register; a B in its input
  slice is not counted).
* ``SNAP_TIME``: the time base (``hk_timestamp``) in cycle ``C``. ``SNAP_STATUS.VALID`` is 1
  from cycle ``C + 1`` of the first capture on.
* **Ages**: ``SNAP_AGE_RD`` and ``SNAP_AGE_WR``, found by the scan below:
  ``C - A``, where ``A`` is the acceptance cycle of the oldest transaction of that manager and
  direction among those that are in flight in cycle ``C`` and still in flight in cycle
  ``C + t``, ``t`` the transaction's reorder tag (0 to ``MAX_OUT - 1``); 0 when there is
  none; saturating at ``2**32 - 1``. The age is therefore exactly that of the oldest
  transaction in flight in ``C`` unless a transaction in flight in ``C`` completes in cycles
  ``C + 1`` to ``C + MAX_OUT - 1``; a transaction that completes before the scan reaches its
  tag is left out (it is no longer outstanding). Acceptance times are kept with 64 bits
  (below), which do not wrap in the life of a device, so every age saturates correctly.

Acceptance and completion are the remapper's: a transaction is in flight from the cycle of its
acceptance (the remapper's request handshake, the cycle in which the reorder unit allocates its
tag) up to, not including, the cycle of its completion (the last R beat or the B delivered to
the manager port's side of the node, the cycle in which the reorder unit frees the tag).
Decode errors are accepted and completed the same way. An atomic with read data is a write; its
R beats do not make it a read. The remapper's table retires a transaction (``COUNT``, total,
``VALID``) one cycle after its completion, so a capture in that cycle counts it in
``SNAP_OUT`` while the age already treats it as completed.

A capture never stalls traffic. A capture while a scan runs abandons that scan and starts over
with the new cycle ``C``.

The age scan and SNAP_STATUS.SCAN
---------------------------------

The ages are not ready in cycle ``C``: each manager and direction reads its acceptance-time
store one tag per cycle after the capture. ``SNAP_STATUS.SCAN`` is 1 in cycles ``C + 1`` to
``C + NMAX + 2`` and 0 from ``C + NMAX + 3`` on, ``NMAX`` the largest ``MAX_OUT`` of the
fabric managers (34 cycles in smartnic-main, ``NMAX`` = 32; 6 in bringup-min, ``NMAX`` = 4).
A read of ``SNAP_AGE_RD`` or ``SNAP_AGE_WR`` whose SCAN (as the read samples it, below) is 1
returns 0; reads never wait. Software writes CAPTURE, reads ``SNAP_STATUS`` until SCAN = 0,
then reads the ages (the driver's ``hk_snap_capture`` does so). With the APB at 125 MHz and
the fabric at 500 MHz, one APB transfer through the clock converter takes at least 6 APB cycles
(24 fabric cycles), so the first ``SNAP_STATUS`` read after the CAPTURE write finds SCAN = 0 in
bringup-min, and the second one at the latest in smartnic-main.

Reading
-------

Offsets (Hickory-AXI registers, "Snapshot registers"): ``SNAP_CMD`` 0x4000, ``SNAP_STATUS``
0x4004, ``SNAP_TIME`` 0x4008, and per fabric manager ``m`` a block at ``0x4100 + 0x100 x m``:
``SNAP_OUT`` +0x00, ``SNAP_ROB`` +0x04, ``SNAP_AGE_RD`` +0x08, ``SNAP_AGE_WR`` +0x0C,
``SNAP_RD_ENTRY_e`` +0x40 + 4e, ``SNAP_WR_ENTRY_e`` +0x80 + 4e (``e`` 0 to ``2**RID_W - 1``).
Every other offset of 0x4000 to 0x7FFF, including the blocks of managers ``m >= NUM_FMGR``,
returns ``pslverr``. Reset values are 0. Fields narrower than their register (``MID`` of
``MGR_ID_W`` bits, ``DEST`` of ``SUB_IDX_W`` bits, ``COUNT`` and the totals of the remapper's
count width) read 0 above their width.

Timing of a read whose register-bus request is in cycle ``r`` (acknowledged in ``r + 4``):

* ``SNAP_RD_ENTRY_e`` / ``SNAP_WR_ENTRY_e``: the remapper's table registers of entry ``e`` as
  they are in cycle ``r + 1`` (the state after the table's updates of cycle ``r``): ``VALID``,
  ``COUNT``, ``MID``, ``DEST``, ``DEST_ERR``. An entry with ``VALID = 0`` reads 0 (its count
  is 0; its ID and destination registers, which keep the last allocation, are not shown).
* ``SNAP_STATUS``: ``VALID`` and ``SCAN`` of cycle ``r + 1``.
* ``SNAP_AGE_RD`` / ``SNAP_AGE_WR``: the age of the last capture if ``SCAN`` is 0 in cycle
  ``r + 1``, else 0.
* ``SNAP_TIME``, ``SNAP_OUT``, ``SNAP_ROB``: the copies of the last capture (a capture cannot
  overlap a read: the bus has one request at a time).
* Before the first capture every captured register reads 0 (the copies have no reset; the read
  path gives 0 while ``VALID = 0``). The live entries read their tables from reset on.
* ``SNAP_CMD`` reads 0. A write to a read-only register is ignored without an error, as
  elsewhere in the map; ``rb_prot_i`` is not checked. ``rb_rdata_o`` and ``rb_err_o`` are 0
  outside the acknowledge cycle.

Microarchitecture
-----------------

``hk_snap`` is one block on the fabric clock beside ``hk_regs``. ``hk_xbar`` wires every manager
node's observation outputs into it (index ``m``, the debug manager last) and gives it the time
base ``hk_timestamp``.

Observation outputs of the manager nodes (``hk_mgr_node`` header). They are wires from
registers that already exist, passed up from ``hk_id_remap``, ``hk_rob_rd`` and ``hk_rob_wr``.
They add no logic to a request or response path:

* ``obs_{rd,wr}_valid_o``, ``_id_o``, ``_dest_o`` (``{decode error, subordinate index}``),
  ``_cnt_o``: the remapper's table registers of every entry, entry ``e`` at ``[e*W +: W]``;
  ``obs_{rd,wr}_total_o``: its total-count register.
* ``obs_rd_beats_o``: the beats allocated to buffered reads and not yet reclaimed;
  ``obs_wr_held_o``: B responses held by the write-response reorder table.
* Events: the latency outputs ``lat_*_o`` that the nodes already have: acceptance is
  ``lat_rd_alloc_o`` / ``lat_wr_alloc_o`` with the tag; completion ``lat_r_last_o`` with
  ``lat_r_read_o`` = 1 (an atomic's R beats complete nothing) or ``lat_b_dlv_o``, with
  ``lat_r_tag_o`` / ``lat_b_tag_o``.

Register-bus pipeline (one request at a time, every access acknowledged in ``r + 4``):

* Stage A (registers loaded at the end of ``r``, valid in ``r + 1``): the decoded request, a
  one-hot word select over the manager block (OUT, ROB, AGE_RD, AGE_WR, the read entries, the
  write entries), a one-hot manager select (page 0x41 + m), the capture strobe (one per
  manager, to keep the enable fanout per manager).
* Stage B (end of ``r + 1``): per manager an AND-OR select of its words by the word select into
  a 32-bit register. The entry words are formed from the live observation inputs of cycle
  ``r + 1``; OUT and ROB from the copy registers. In parallel one AND-OR select over the
  ``2 x NUM_FMGR`` age units of the addressed unit's result (64-bit minimum acceptance time and
  its found flag) into a register, and the global word (SNAP_STATUS of cycle ``r + 1``,
  SNAP_TIME) into a register. The ages are gated to "none found" while SCAN = 1.
* Stage C (end of ``r + 2``): AND-OR select over the managers by the manager select; the age
  ``Tc - A_min`` (64-bit subtraction, ``Tc`` the capture's 64-bit time) with its saturation
  flag (any of bits 63:32 set); a borrow (``A_min > Tc``: the unit found only transactions
  accepted after the capture) makes it "none found"; an entry word with VALID = 0 is cleared.
* Stage D (end of ``r + 3``): the read data register with the acknowledge: global, age
  (``2**32 - 1`` when saturated, 0 when none found) or manager word; ``pslverr`` for an
  offset that is no register.

Copy registers: per manager the two totals, RD_BEATS and WR_HELD (datapath registers loaded
only by a capture, no reset), and SNAP_TIME with the 64-bit capture time. No table is copied:
the entries are read live through stage B's multiplexer.

Time. ``hk_snap`` extends the 32-bit time base with a 32-bit epoch counter (counting the time
base's wraps, reset to 0) to a 64-bit time ``T``, which does not wrap (2**64 cycles are over
1,000 years at 500 MHz). It registers ``T`` once (``T`` of the previous
cycle, shared by all age units), and loads ``Tc`` = ``T`` of cycle ``C`` at a capture.

Age unit (``hk_snap_age``, one per fabric manager and direction, ``MAX_OUT`` tags of that
node and direction):

* Event registers: the node's acceptance and completion events (valid and tag) are registered
  on entry, so the store and the flags are loaded from registers only, one cycle after the
  node's handshake.
* In-flight flags: one flop per tag (control, reset), set by the registered acceptance and
  cleared by the registered completion of the tag. A tag is never accepted and completed in
  one cycle (it is accepted only while free).
* Acceptance-time store: ``MAX_OUT`` words of 64 bits in ``hk_ram_2p`` (the RAM wrapper of
  ``rtl/common``, one write port and one read port). The registered acceptance writes the
  shared ``T`` of the acceptance cycle at the tag's address. The per-transaction latency unit
  of the performance monitor keeps its own acceptance times (``rtl/perf``); the store is not
  shared with it.
* Scan: the capture strobe (registered, cycle ``C + 1``) clears the unit's result. One scan
  index, shared by all age units (``hk_snap`` drives it), reads tag ``t`` of every store in
  cycle ``C + 2 + t`` (``t`` 0 to ``NMAX - 1``; a unit with fewer tags stops at its
  ``MAX_OUT``), with the tag's in-flight flag of that cycle, which shows the tag in flight in
  cycle ``C + t`` (the events are registered on entry). In cycle ``C + 3 + t`` the word read,
  when its flag was set, enters one 64-bit compare against the unit's running minimum, which
  loads the smaller (and sets its found flag).
* Why this gives the rule of "Capture": a flag set in the read's cycle means the tag's
  current transaction was accepted, and its time written, at the latest in the cycle before
  (a write in the read's own cycle would return the old word, ``hk_ram_2p``, but such a tag's
  flag is not yet set), so the word read is that transaction's acceptance time ``A``. The
  transactions read are those in flight in ``C + t``; of them, the ones in flight in ``C``
  are those with ``A <= Tc``, and every one accepted after ``C`` has a larger ``A``. So the
  minimum is the oldest counted transaction when there is one, and above ``Tc`` when there is
  none, which the read path's subtraction turns into "none found".
* No loop searches the RAM: the scan is one read and one compare per cycle, ``NMAX`` cycles
  long, started only by a capture.

Store mapping: with ``HK_TECH_ASAP7`` the wrapper maps a store of 16 tags or more onto one
``fakeregfile_64x64`` tile (the smartnic-main stores of 32 x 64 bits, half a tile each);
smaller stores (4 x 64 bits in bringup-min, 2 x 64 bits for the debug manager) stay as flops
inside the wrapper, where a tile would be larger than the flops it replaces.

Sizes (register bits): per manager 2 totals, RD_BEATS and WR_HELD, at most 40 copy bits; per
age unit ``MAX_OUT`` in-flight flags, the event registers, 65 result bits and the 64-bit
store; globally the 64-bit time register, the 64-bit capture time, the epoch counter, the scan
index and the read pipeline.

Timing (500 MHz on ASAP7): every path runs between registers; the widest steps are the stage-B
AND-OR of up to 36 words per manager (the entry inputs are observation registers of the nodes),
the scan's 64-bit compare from the store's read data into the minimum, and stage C's 64-bit
subtraction.

Area budget (make synth-unit, cells without RAM macros): smartnic-main at most about 15,000
cells; bringup-min is stated beside it.

Synthesis: not yet run on this design (the figures follow with the RTL).

Verification. The testbench and checkers of the snapshot are written from this page by someone
other than the designer. Not run on this design yet.
