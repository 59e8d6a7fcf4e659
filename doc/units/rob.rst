Reorder buffer and write-response reorder table (rtl/rob)
==========================================================

This page specifies the manager-side ordering machinery of one manager node: the read reorder
buffer ``hk_rob_rd``, the write-response reorder table ``hk_rob_wr`` and the order table
``hk_rob_ord`` that both use. The ID remapper's side of the rule (when a transaction needs
reorder space) is in the ID remapper page (``doc/units/remap.rst``); the node's wiring is in the
manager-port page (``doc/units/mgr_port.rst``). Terms: a *transaction* is one AR or one AW;
*delivered* means that its last response (the R beat with RLAST, or the B) has been handed to the
manager-port slice; *rid* is the remapper table entry that the transaction took.

Ordering contract
-----------------

What the manager sees at its port (the AMBA AXI protocol specification, section "Transaction
ID", read and write ordering):

1. Per manager ID, transactions are delivered in the order the manager issued them, separately
   for reads and for writes (R and B are independent channels).
2. The beats of one read leave contiguously: no beat of another read with the same manager ID
   between its first and its last beat. Reads of different manager IDs may interleave at beat
   granularity.
3. Nothing is dropped, and no response waits for a transaction issued after it with the same
   manager ID, or for any request that has not been issued yet (no deadlock, see "Deadlock
   freedom").

The fabric ID of every transaction is ``{manager index, write-table bit, rid}`` (architecture
specification, section "IDs"). The remapper keys its table entries by ``{manager ID,
destination}`` (``doc/units/remap.rst``), so all transactions of one rid go to one subordinate
(or to the error responder) with one AXI ID there, and come back in issue order: per rid, the
response stream is in order. A manager ID outstanding at several destinations holds one rid per
destination, and the order between those rids is what this unit restores.

Transaction classes
-------------------

Every accepted AR and AW takes an entry (a *tag*) in the order table of its direction at the
cycle it is accepted into the remapper's output register. Its *predecessor* is the youngest
older transaction of the same manager ID and direction that has not been delivered at that
cycle, if any.

* *Direct*: no predecessor, or the predecessor is a direct transaction on the same rid. Its
  responses come on its rid after those of all older transactions of its ID (all direct, same
  rid, by induction) and pass straight to the manager: no buffer space.
* *Buffered*: any other case, that is the manager ID has an older undelivered transaction at
  another destination, or the predecessor is itself buffered. A buffered read needs AxLEN+1
  beats of buffer space, allocated when it is accepted; a buffered write needs nothing beyond
  its tag (the table stores its BRESP). Its responses wait until the predecessor has been
  delivered.
* *Converted*: a buffered transaction whose predecessor has already been delivered when its first
  response beat arrives becomes direct from that beat on; a read's buffer space is then released
  unused. So data that arrives in order passes by the RAM even where the remapper had to plan for
  reordering.
* *Atomic with read data* (AWATOP[5] = 1: AtomicLoad, AtomicSwap, AtomicCompare): a write whose
  manager ID, by the AXI rule for atomics, is unique among all outstanding reads and writes of
  the manager. It has no predecessor and no successor while it is outstanding. Its R beats carry
  the write-table bit 1 and bypass the read reorder buffer; its B is held in the write-response
  table until its last R beat has been delivered, and then released.

The remapper makes the direct/buffered decision at acceptance from its table alone: a request is
buffered exactly when the manager ID has a valid entry and that entry set is not "only the
request's own entry, whose youngest transaction is direct" (the rule and its stall signals are
in ``doc/units/remap.rst``).

Read reorder buffer (hk_rob_rd)
-------------------------------

Parameters: ``RID_W``, ``MAX_OUT`` (= ``MAX_OUT_RD``, the tags), ``DEPTH`` (=
``HK_ROB_RD_BEATS``: 256 in smartnic-main, 32 in bringup-min; a power of two, at least 2),
``DATA_W``.

Ports:

=============================  ==============================================================
Group                          Ports
=============================  ==============================================================
Clock, reset                   ``clk_i, rst_ni``
Space query (combinational)    ``req_len_i[8]`` (AxLEN of the request at the remapper input),
                               ``space_ok_o`` (AxLEN+1 beats and an allocation slot are free)
Allocation (remapper accept)   ``alloc_valid_i, alloc_rid_i[RID_W], alloc_buf_i,
                               alloc_pred_valid_i, alloc_pred_rid_i[RID_W]``; the length is
                               ``req_len_i`` of the same cycle
R in (response crossbar)       ``in_valid_i, in_ready_o, in_rid_i[RID_W+1]`` ({write-table bit,
                               rid}), ``in_payload_i[R_W]``
R out (to the ID restore)      ``out_valid_o, out_ready_i, out_rid_o[RID_W+1],
                               out_payload_o[R_W]``
Status                         ``idle_o`` (no tag in use, no buffer space allocated)
=============================  ==============================================================

Pipeline
~~~~~~~~

::

   in_* --> input slice --> stage 1: rid head lookup ---- direct ----+
            (hk_reg_slice)           |                              |--> 2:1 round-robin --> out_*
                                     +-- buffered: RAM write        |    (hk_rr_arb, grant
                                                                    |     held until taken)
            scheduler --> RAM read (registered) --> read register --+

* Input slice: a full ``hk_reg_slice`` on the R stream, so ``in_ready_o`` is a register and the
  rid lookup starts from a register. It is the one cycle this unit adds.
* Stage 1: the beat's rid selects the head of that rid's arrival queue (the oldest
  transaction of the rid with beats still to arrive) and the head's flags, kept per rid in
  registers (see "Order table"). A beat with write-table bit 1 (an atomic's
  R beat) skips the lookup and is direct. A beat of a direct (or converted) transaction requests
  the output. A beat of a buffered transaction is written to the RAM at the transaction's write
  pointer and taken in the same cycle: the RAM's write port is free every cycle, so stored beats
  never wait. A beat whose rid has an empty queue (a subordinate fault) is taken and dropped.
* Output: a two-input ``hk_rr_arb`` between the stage-1 direct beat and the RAM read register;
  the grant is held until ``out_ready_i``, so ``out_*`` keeps the valid/ready rule. The
  round-robin bounds the wait of either source to one beat of the other.
* Read-out: the scheduler picks the lowest-numbered tag that is buffered, fully received and
  whose predecessor has been delivered or is the transaction being read out (a binary-tree
  priority encode over ``MAX_OUT`` ready flags, one predecessor comparator per tag, no search), loads its base address and length into the read-out registers and reads
  one beat per cycle while the read register is empty or being taken. The RAM output register is
  the read register (``hk_ram_2p`` holds ``rdata_o`` until the next read); RLAST is set on the
  beat whose remaining count is zero. The scheduler loads the next transaction in the cycle the
  last read of the current one is issued, so stored transactions read back to back, also a
  chain of stored transactions of one ID (each one's predecessor is the one being read out, whose
  beats leave the read register first).

Latency (full slices, no contention): the first beat of a direct transaction reaches the
manager-port slice one cycle after the subordinate-port slice presents it, so the R path from
subordinate port to manager port is **3 cycles** (subordinate-port slice, this unit's input
slice, manager-port slice), within the requirements' 3. A stored transaction's first beat is
offered to the output 3 cycles after the cycle its last beat is written, if its predecessor is
delivered by then (eligible in the next cycle, scheduler load, RAM read into the read register),
then one beat per cycle.

Throughput: one beat in per cycle (stored or direct) and one beat out per cycle; the RAM takes
one write and one read in every cycle. Between transactions of one ID the output has no idle
cycle when both are stored or both direct, and two idle cycles where a direct transaction is
followed by a stored one (the stored one becomes eligible in the cycle after its predecessor's
last beat is delivered, then the scheduler load and the RAM read). A design check on
``hk_mgr_node`` (bringup-min parameters, RREADY high, four INCR8 reads of one ID, the first to a subordinate 60 cycles slow,
the other three to a fast one and stored) delivered the first read's 8 beats in 8 cycles, then
after 2 idle cycles the 24 stored beats in 24 consecutive cycles. For B, three stored single-beat
writes behind a slow one left in three consecutive cycles, one idle cycle after the first.

Buffer space
~~~~~~~~~~~~

The data RAM holds ``DEPTH`` beats of exactly ``DATA_W`` bits; the beats' RRESP sit in a side
array of ``DEPTH`` x 2 bits at the same addresses, and RLAST is rebuilt from the length (section
"RAM and its macros"). Space is a ring in allocation order:

* Allocation (a buffered read accepted by the remapper): base = ring tail, tail += AxLEN+1
  (modulo ``DEPTH``, a power of two), free count -= AxLEN+1, and an allocation slot is written
  with the length. ``space_ok_o = (req_len_i < free count) && (slots in use < MAX_OUT)``:
  AxLEN+1 <= free without an adder.
* A burst's beats are written at base, base+1, ... (one write pointer per tag); they never
  overlap another allocation because the free count covers the whole burst from acceptance on.
* Release: a slot is marked done when its transaction is delivered or converts. The ring head
  frees the oldest slot when it is done (its length back to the free count), one slot per cycle,
  in allocation order. A delivered transaction behind an undelivered older one therefore holds
  its space until the older one is delivered; that delays, never blocks (the older one does not
  wait for space).
* An AR that needs buffering and finds no space waits at the remapper (``rd_stall_dest_o`` or
  ``rd_stall_space_o``); a burst longer than ``DEPTH`` beats waits until it no longer needs
  buffering, that is until the older transactions of its ID at other destinations have been
  delivered. Nothing is dropped.

Sizing: 256 beats are the requirements' 32 outstanding INCR8 reads; 32 beats in bringup-min are
its 4 outstanding reads of 8 beats.

RAM and its macros
~~~~~~~~~~~~~~~~~~

Two ``hk_ram_2p`` (one write and one read port, registered read) per manager, written and read
with the same enables and addresses, so that the two output registers always hold the same beat:

* Data RAM, ``DEPTH`` x ``DATA_W``: smartnic-main 256 x 256 bits (65,536 bits), bringup-min
  32 x 64 bits (2,048 bits). It is instantiated with ``MACRO = 1``: under ``HK_TECH_ASAP7`` the
  wrapper maps it to ``fakeregfile_64x64`` tiles (1R1W) whatever its size, so the reorder buffer
  is a small RAM in every configuration (the requirements, bringup-min: "Its reorder buffers and
  trace buffer are small RAMs"). smartnic-main: 4 rows x 4 columns = 16 tiles per manager (the
  word is the fabric width, no fifth column for two side bits); bringup-min: one tile, of which
  32 of the 64 words are used. Without a technology define (simulation, lint) it is the
  wrapper's flop array.
* RRESP side array, ``DEPTH`` x 2 (512 bits in smartnic-main, 64 in bringup-min), ``MACRO = 0``:
  below the wrapper's 4,096-bit threshold, so it stays in flops. A 2-bit-wide column of tiles
  would waste 62 of every 64 bits.

The read cycle of the RAM is hidden, not added: the RAM's output register is the read register
(``hk_ram_2p`` holds ``rdata_o`` until the next read), direct beats bypass the RAM (stage 1 to
the output arbiter), and the scheduler issues the next read in the cycle the read register is
taken, so stored beats leave one per cycle. The first R beat of a direct read therefore still
reaches the manager-port slice one cycle after it leaves the subordinate-port slice (section
"Pipeline"). The register-file macro writes and reads in the same cycle, so the one-port, no-mask
fakeram macros are not needed and the buffer sustains one write and one read per cycle: a read
never targets a word written in the same cycle (a beat is read only after the cycle that counted
it received), so the 2-port wrapper's old-word rule on a same-address collision never applies.
The macro's clock-to-output (218 ps in its Liberty view) replaces the flop array's clock-to-Q
at the start of the read-out path into the output arbiter.

Order table (hk_rob_ord)
~~~~~~~~~~~~~~~~~~~~~~~~

Shared by ``hk_rob_rd`` and ``hk_rob_wr``. ``MAX_OUT`` tags of ``TAG_W = clog2(MAX_OUT)`` bits.

=================  =========================================================================
Per tag            Meaning
=================  =========================================================================
valid              allocated, not yet delivered (reset)
buf                buffered (cleared when it converts)
rid                the transaction's rid
pred_valid, pred   predecessor tag, while the predecessor is undelivered (pred_valid reset)
next               next tag of the same rid's arrival queue (its successor)
succ flags         the successor's buf, pred_valid, pred and user flag, written when the
                   successor is linked; its pred_valid follows deliveries like the tag's own
is_tail            the youngest tag allocated on its rid (reset)
user               write side: atomic whose read data is still to come (reset)
=================  =========================================================================

=================  =========================================================================
Per rid            Meaning
=================  =========================================================================
q_valid, head      arrival queue: the oldest transaction of the rid with responses to come
tail               the rid's youngest transaction (kept after the queue empties; the
                   remapper tells whether it is still undelivered)
head flags         the head's buf, pred_valid, pred, user flag and started (a beat of it has
                   arrived), in registers, so that stage 1 reads them with one select by the
                   beat's rid
=================  =========================================================================

* Allocation: the lowest free tag (a binary-tree priority encode). pred = tail[pred_rid];
  pred_valid = ``alloc_pred_valid_i``, the predecessor tag still valid, and not the tag being
  delivered in this cycle. The tag is appended to its rid's queue (linked behind the tag with
  is_tail and the same rid, one comparator per tag, or a new head) and becomes the rid's tail.
  A free tag always exists: tags in use are at most the remapper's in-flight count, which is
  below ``MAX_OUT`` whenever the remapper accepts (the remapper frees its count one cycle after
  the tag, see "Timing").
* Arrival of a transaction's last response beat pops its rid's queue (head = next, or empty; an
  append in the same cycle is handled). The new head's flags come from the popped tag's
  successor flags (one table read). If the new head's predecessor is delivered in that same
  cycle by the read-out (not by the popping beat itself, which is caught), the copied
  pred_valid is one cycle stale: the head then does not convert and is stored, which is safe
  (its tag's own pred_valid is exact and the scheduler uses that).
* Delivery frees the tag and clears pred_valid in every tag (and every successor copy) whose pred
  equals it (one comparator per tag, in parallel).
* At most one allocation, one arrival pop and one delivery per cycle.

Write-response reorder table (hk_rob_wr)
----------------------------------------

Parameters ``RID_W``, ``MAX_OUT`` (= ``MAX_OUT_WR``). Ports: ``clk_i, rst_ni``; allocation
``alloc_valid_i, alloc_rid_i, alloc_buf_i, alloc_atom_i`` (AWATOP[5]), ``alloc_pred_valid_i,
alloc_pred_rid_i``; B in ``in_valid_i, in_ready_o, in_rid_i[RID_W], in_resp_i[2]``; B out
``out_valid_o, out_ready_i, out_rid_o[RID_W], out_resp_o[2]``; atomic read done
``atom_done_i, atom_rid_i[RID_W]`` (the last R beat of an atomic with that write rid has been
delivered); ``idle_o``.

One tag per outstanding write (``MAX_OUT_WR``), in flops, no SRAM: ``hk_rob_ord`` plus, per tag,
a received flag, the stored BRESP, the atomic flag and the atomic's read-done flag. Pipeline as
for reads: input slice; stage 1 looks up the head tag of the B's rid and pops the queue; a B
passes direct when its transaction is not buffered or its predecessor has been delivered, and it
is not an atomic whose R beats are still to come; otherwise it is stored (received, BRESP) and
taken in the same cycle. Stored Bs whose predecessor has been delivered or is the B in the output
register (and, for an atomic, whose read is done) are picked by a priority encode into an output
register, one per cycle, so stored Bs of one ID leave back to back; a two-input round-robin
(grant held) merges it with the direct B. Latency: B from subordinate port to manager port 3
cycles. A write never waits for reorder space: its tag is its space.

The atomic's "read pending" user flag is cleared through the rid's tail tag when its last R beat
is delivered: by the AXI rule the atomic is the only outstanding transaction of its manager ID, so
it is the only transaction of its rid (head and tail).

Atomics with read data
----------------------

* Issue: the AW takes a write remapper entry and a write tag like any write (fabric ID with
  write-table bit 1). The subordinate (or the atomic engine) returns B and R beats with that
  fabric ID; the response crossbar routes R to the manager with ``{1, rid}``.
* R beats: direct through ``hk_rob_rd`` stage 1 without a lookup in the read order table. The ID
  restore takes the manager ID from the write remapper (its second lookup port) for a beat with
  write-table bit 1. The read remapper and the read tags are not involved.
* R beat count, per the AMBA AXI protocol specification, section "Atomic transactions": AtomicLoad
  and AtomicSwap return as many R beats as they have W beats, AWLEN+1; AtomicCompare returns
  read data of half the outbound size, so (AWLEN+1)/2 beats when AWLEN > 0 and 1 beat when
  AWLEN = 0, that is ARLEN-equivalent ``AWLEN >> 1``. RLAST is on the last of them.
* Completion: the B is held in the write-response table until the last R beat has been
  delivered; the B's delivery then completes the write remapper entry. So an atomic completes
  when both its B and its last R beat have been delivered, and the write remapper sees one
  completion per cycle at most.
* Uniqueness: the node relies on the AXI rule that an atomic's manager ID is not in use by any
  outstanding read or write; a checker asserts it at the manager port. A violation can misroute
  the atomic's read-done flag; it cannot block the fabric's R or B inputs (both take every beat).
* Decode error: ``hk_err_sub`` answers an atomic with data with DECERR on B and on the R beats
  above (data zero, RLAST on the last), both after WLAST.

Per-ID order: proof
-------------------

Claim: for each manager ID and direction, transactions are delivered in issue order, and each
read's beats leave contiguously with respect to its ID.

1. Per rid, responses arrive in issue order (one destination, one AXI ID there, the AXI ordering
   rule for one ID), and the arrival queue lists the rid's tags in issue order (appended at
   acceptance, which is issue order), so each arriving beat is matched to its own transaction.
2. A transaction T is delivered only after its predecessor P: a stored T is picked only when
   pred_valid is clear, which happens only at P's delivery; a converted T converts only with
   pred_valid clear; a direct T has a direct P on its own rid (or none), whose beats arrive before
   T's on that rid and pass stage 1 (in order, one beat at a time) before T's first beat.
3. P is the youngest older undelivered transaction of the ID, so by induction on issue order all
   older transactions of the ID are delivered before T.
4. Contiguity: at any time at most one transaction per ID and direction can deliver (the oldest
   undelivered one; all younger ones wait for it by 2). The output interleaves the stage-1 stream
   and the read-out stream beat by beat, which therefore mixes beats of different IDs only. The
   read-out issues one transaction's beats consecutively; a direct transaction's beats arrive
   contiguously on its rid (the AXI rule for one ID).
5. Atomics have no same-ID neighbour (AXI rule), so their R and B cannot break the order of
   another transaction of their ID.

Deadlock freedom: proof
-----------------------

1. Stage 1 always drains. A stored beat is taken in its cycle (allocated space, free write port).
   A direct beat is deliverable (by 2 above) and is granted within one read-out beat; the
   read-out itself depends only on the RAM and the manager-port slice, never on stage 1. So the
   node takes every R and B beat the response crossbar offers, and one manager's reordering never
   blocks a subordinate's response channel towards the other managers.
2. Every buffered read has its full space before it is issued, so no response ever waits for
   space.
3. The oldest undelivered transaction of each ID has no undelivered predecessor. If it is direct
   its beats pass as they arrive; if stored it becomes eligible when its last beat has arrived,
   which happens because 1 keeps the response path moving and the subordinate has the request
   (every counted transaction has left or will leave the remapper's output register without any
   further request). So every ID makes progress.
4. Requests waiting for space or an entry wait only for deliveries of transactions already
   issued (3); the space ring frees in allocation order, and its oldest slot belongs to an issued
   transaction. No issued transaction waits for a later request.
5. The write side needs no space; W data follows AW order as before (the W-route FIFO is
   unchanged), and a B is always taken.

Handshakes and hazards
----------------------

* ``in_ready_o`` is the input slice's registered ready; ``out_valid_o`` and ``out_*`` are stable
  until ``out_ready_i`` (grant hold; both sources hold their beat until taken).
* A tag allocated in cycle c is visible to stage 1 from cycle c+1; the earliest response comes
  two cycles after the request left the remapper, so the allocation is always ahead of its data.
* Same-cycle allocation and delivery of the predecessor: the new tag's pred_valid is cleared by
  the compare with the delivered tag.
* Same-cycle arrival pop and append on one rid: handled in the queue update (an empty-after-pop
  queue takes the new tag as head).
* Same-cycle allocation and slot release: the free count takes both (one subtract, one add).

Status and performance signals
------------------------------

The node's performance status group (``doc/units/mgr_port.rst``) carries the remapper's stall
causes, one cycle per stalled cycle: ``rd_stall_full_o``, ``rd_stall_dest_o``,
``rd_stall_space_o``, ``wr_stall_full_o``. ``hk_rob_rd`` and ``hk_rob_wr`` add ``idle_o`` only.

Timing
------

* Stage 1 reads per-rid registers only (a select by the beat's rid) to decide direct, stored or
  dropped; the tag table is read with the head tag only for the next-state updates.
* Every priority encode (free tag, scheduler pick) is a binary tree; the scheduler's loads use
  the picked index as a mux select.
* The remapper's accept reaches this unit's state only as late enables: the space and ring
  sums are formed from registers and the slice's AxLEN before the accept selects them.
* The node registers the remapper completions (one cycle after the delivery handshake), so the
  output arbitration does not feed the remapper's counters in the same cycle.
* A Yosys estimate of ``hk_mgr_node`` in smartnic-main (generic 2-input gates and 2-input muxes
  after ABC, the fakeregfile macros as black boxes, ``ltp``) gives a longest register-to-register
  path of 32 levels (the AR slice through the remapper's accept into the space bookkeeping);
  the same estimate of the node before the reorder units gives 26. No synthesis to the ASAP7
  library or timing analysis was run for this unit.

Storage
-------

* ``hk_rob_ord``: per tag 1 + 1 + RID_W + 1 + 2 TAG_W bits, per rid 1 + 2 TAG_W bits.
* ``hk_rob_rd``: order table, per tag base, write pointer (log2 DEPTH each), length (8),
  received, slot index (TAG_W); the slot ring (MAX_OUT x 9 bits, done flags, pointers); the
  free count; read-out registers; the data RAM and the RRESP side array (above).
* ``hk_rob_wr``: order table, per tag received, BRESP, atomic, read done; output register.
* Area: the units are measured inside the node (``make synth-unit SYN_TOP=hk_mgr_node``, the
  manager-port page, section "Area", before and after the RAM change); the data RAM counts as
  ``fakeregfile_64x64`` macros there (one in bringup-min, 16 in smartnic-main), not as cells.

Parameters are checked at elaboration (``ERROR: hk_rob_rd: DEPTH ...`` for a DEPTH that is not a
power of two or below 2; MAX_OUT and RID_W at least 1).
