ID remapper (hk_id_remap)
=========================

Function
--------

``hk_id_remap`` (``rtl/remap``) compresses the AXI IDs of one manager port and one direction to
remapped IDs (``rid``) and counts the transactions in flight. Each manager node has two
instances: one on AW (parameter ``MAX_OUT = MAX_OUT_WR``) and one on AR (``MAX_OUT =
MAX_OUT_RD``). The port list is in the architecture specification, section "Unit interfaces",
"Manager node", plus the reorder and status ports below.

On the request side the unit takes one AW or AR per cycle from the address decoder, looks its
``{manager ID, destination}`` up in a table, and passes the request with its ``rid`` (the table
entry index) to the output register. On the response side it gives the manager ID of an entry
back (``rsp_id_o``, and a second lookup port ``rsp2_id_o``) and retires one transaction of an
entry per completion (``cpl_valid_i``: the delivery of a transaction's last response).

The unit keeps requests in arrival order (the architecture specification's ordering rule 1) and
implements the requirements' ID remapper rule: a reused manager ID aimed at a different
destination does not stall if reorder space is free. It decides for every accepted request
whether the reorder buffer must hold its responses (a *buffered* transaction) and hands that
decision with the request's predecessor to the reorder buffer (``doc/units/rob.rst``).

Parameters
----------

=============  ==============================================  ===============  ============
Parameter      Meaning                                         smartnic-main    bringup-min
=============  ==============================================  ===============  ============
``MGR_ID_W``   manager ID width                                8                4
``RID_W``      remapped ID width; the table has 2**RID_W       4 (16 entries)   2 (4)
               entries
``MAX_OUT``    transactions in flight, all entries together    32               4
``SUB_IDX_W``  subordinate index width                         3                2
``PAYLOAD_W``  request payload width (the AX payload)          91               73
=============  ==============================================  ===============  ============

Each parameter must be at least 1; a smaller value stops elaboration with
``ERROR: hk_id_remap: <parameter> ...``. Derived: ``NUM_RID = 2**RID_W`` entries, counter width
``CNT_W = clog2(MAX_OUT + 1)`` (6 bits in smartnic-main, 3 in bringup-min).

Ports added to the architecture's list
--------------------------------------

==============================  =============================================================
Port                            Meaning
==============================  =============================================================
``req_space_i``                 reorder space for the request at the input is free (reads:
                                the reorder buffer has AxLEN+1 beats and a slot; writes: tie
                                to 1, the write-response table has a tag per write)
``alloc_buf_o``                 the request at the input is buffered (meaningful in the cycle
                                of ``req_valid_i && req_ready_o``)
``alloc_rid_o``                 its rid (the entry it takes)
``alloc_pred_valid_o``          its manager ID has an undelivered older transaction
``alloc_pred_rid_o``            the rid of the youngest such transaction
``rsp2_rid_i``, ``rsp2_id_o``   second ID lookup (the node uses the write instance's for the
                                R beats of atomics)
``cpl_rid_i``                   the rid of the completion (``cpl_valid_i``); ``rsp_rid_i`` is
                                the lookup only, so that the node can register the completion
``stall_full_o``                the request is held because the table has no free entry for
                                a new ``{ID, destination}`` or ``MAX_OUT`` are in flight
``stall_dest_o``                held because it needs reorder space (its ID is outstanding
                                at another destination) and ``req_space_i`` is low
``stall_space_o``               held because it needs reorder space (its ID's youngest
                                transaction, at the same destination, is buffered) and
                                ``req_space_i`` is low
==============================  =============================================================

Each ``stall_*_o`` is high in every cycle in which a request is valid, the output register can
take it (``!out_valid_o || out_ready_i``) and that cause holds it; at most one of them is high
(priority full, dest, space).

The table
---------

One entry per ``rid`` value. An entry stands for one ``{manager ID, destination}`` pair with
transactions in flight; a manager ID outstanding at several destinations holds several
entries. Fields:

=============  ================  ========================================================
Field          Bits              Meaning
=============  ================  ========================================================
valid          1                 the entry has transactions in flight
id             MGR_ID_W          the manager ID; written when the entry is allocated
dest           SUB_IDX_W + 1     destination ``{decode error, subordinate index}``; written
                                 when the entry is allocated
count          CNT_W             transactions of this entry in flight
young          1                 the entry holds the youngest transaction of its manager ID
ybuf           1                 that youngest transaction is buffered
=============  ================  ========================================================

Besides the table, a total counter (``CNT_W`` bits) holds the number of transactions in flight
of the instance. The valid flags, young flags and all counters are reset to zero; the id, dest
and ybuf fields have no reset and are read only while their entry is valid.

A transaction is *in flight* from the cycle it is accepted into the output register to the
cycle of its completion. A decode error is a destination of its own (the manager's error
responder): two requests have the same destination when both their decode-error flags and their
subordinate indices are equal (the decoder gives subordinate index 0 with every decode error).

Invariants, held in every cycle after reset (a bound checker can test each one):

* the total count equals the sum of the entry counts, and is at most ``MAX_OUT``;
* an entry is valid exactly when its count is not zero;
* no two valid entries hold the same ``{manager ID, destination}``;
* among the valid entries of one manager ID exactly one has young set;
* ``idle_o`` is high exactly when the total count is zero.

Request side
------------

The request (``req_valid_i``, ``req_id_i``, ``req_sub_i``, ``req_err_i``, ``req_payload_i``)
arrives combinationally from the address decoder, which sits behind the manager-port slice. In
the same cycle the unit compares, for every valid entry in parallel, the entry's id with
``req_id_i`` (*ID match*) and its dest with the request's destination:

* *Hit*: an ID-matching entry has the request's destination. The request goes to it (count + 1).
* *Miss*: no such entry. The request goes to the lowest-numbered entry that is not valid; the
  entry is allocated (valid, id and dest written, count 1).

Reorder decision. Let Y be the ID-matching entry with young set (none if the ID has no valid
entry). The request is *buffered* (``alloc_buf_o``) when Y exists and is not "the hit entry,
with ybuf clear". In words: it is buffered when its manager ID has an undelivered transaction at
another destination, or when the ID's youngest transaction (at the same destination) is itself
buffered; otherwise all older transactions of the ID are direct on the request's own rid and the
request is direct. ``alloc_pred_valid_o`` = Y exists, ``alloc_pred_rid_o`` = Y's index.

Stall rules. ``req_ready_o`` is low when the output register is full and not emptied in this
cycle (``out_valid_o && !out_ready_i``), or when any of the following holds, all evaluated on the
table as it stands at the start of the cycle:

================  =============================================================================
Stall             Condition
================  =============================================================================
table full        miss, and every entry is valid.
total             the total count equals ``MAX_OUT``.
reorder space     buffered and ``req_space_i`` low (``stall_dest_o`` when Y is not the hit
                  entry, ``stall_space_o`` when it is). Holds until space frees or the ID's
                  older transactions have been delivered (then the request is direct).
================  =============================================================================

There is no separate stall for an entry count at its maximum: an entry count never exceeds the
total count, and the total stall keeps that at ``MAX_OUT``, which ``CNT_W`` bits hold.

Accepted request (``req_valid_i && req_ready_o``): the table and the total counter are updated at
the end of the cycle (the selected entry's count + 1, total + 1; the selected entry's young set
and ybuf = the buffered decision; young cleared in every other ID-matching entry), and the
request enters the output register with ``out_rid_o`` = the entry index, and ``out_sub_o``,
``out_err_o``, ``out_payload_o`` copied from the request. A request in the next cycle sees the
updated table, so back-to-back requests with one ID and destination hit the entry that the first
one allocated, and see its young and ybuf.

Completion side
---------------

* ``rsp_id_o`` is the id field of entry ``rsp_rid_i``, a combinational select from the table.
  It is meaningful while that entry is valid; for a free entry it is the last ID the entry held
  (unknown before the entry's first allocation).
* ``cpl_valid_i`` high: one transaction of entry ``cpl_rid_i`` completes in this cycle. At the end
  of the cycle the entry's count and the total count decrease by one; an entry whose count
  reaches zero is no longer valid. A completion on an entry that is not valid is ignored (no
  count changes); it can only come from a fault outside the unit.
* At most one completion per cycle (the manager node completes on its one B or R delivery).
* ``rsp2_id_o`` is the same select for ``rsp2_rid_i``.
* Completion is the delivery of the transaction's last response to the manager-port slice (the
  R beat with RLAST, the B; for an atomic with read data its B, which the write-response table
  releases only after the last R beat). Since delivery per manager ID is in issue order, an
  entry's youngest transaction completes last: an entry with young set stays valid until the
  ID's last transaction is delivered.

Capacity freed by a completion (a count, an entry, the total) is used from the next cycle on: no
stall condition looks at ``cpl_valid_i``, which keeps the response path out of ``req_ready_o``.

Same-cycle cases
----------------

An accepted request and a completion in one cycle, with the table state at the start of the
cycle:

=======================================  ======================================================
Case                                     Result at the end of the cycle
=======================================  ======================================================
hit on entry e (same destination) and    e's count unchanged and e stays valid, also when the
completion on e                          completion was e's last one; total unchanged
hit on entry e and completion on entry   e + 1; f - 1, and f frees if its count was 1; total
f != e                                   unchanged
miss, allocation of entry e, and         e valid with count 1; f - 1; total unchanged. The
completion on entry f                    allocated entry is never the completing one (f is
                                         valid, e is not).
request with e's ID and another          e is still valid and young at the start of the
destination, and e's last completion     cycle, so the request is buffered (it needs reorder
                                         space, or stalls on it); in the next cycle, with e
                                         free, the same request would be direct
miss with every entry valid, and some    the request stalls in this cycle and allocates the
entry's last completion                  freed entry (or a lower free one) in the next cycle
total count at ``MAX_OUT`` and a         the request stalls in this cycle and is accepted in
completion                               the next cycle
output register full, ``out_ready_i``    the held request leaves and the new one enters in
high, request without stall              the same cycle
=======================================  ======================================================

Latency and throughput
----------------------

* One cycle: a request accepted in cycle N is on ``out_valid_o`` in cycle N + 1. This is the
  "decode + remap lookup, remap output register" stage of the AR/AW path in the architecture
  specification, section "Transaction path and latency".
* Full throughput: the output register takes a new request in the cycle its current one is
  taken (``req_ready_o`` depends combinationally on ``out_ready_i``), so one request per cycle
  moves while no stall holds.
* ``rsp_id_o``, ``rsp2_id_o``: zero cycles (combinational from ``rsp_rid_i``, ``rsp2_rid_i``).
* ``alloc_*_o`` and ``stall_*_o``: combinational from the request and the table registers, in
  the cycle of the request.
* A completion in cycle N frees capacity for a request in cycle N + 1. At the ``MAX_OUT`` limit
  this is one cycle between a completion and the request it lets in.

Handshakes
----------

* Request in: valid/ready. ``req_ready_o`` = ``(!out_valid_o || out_ready_i) && !stall``, where
  stall is the OR of the three stall rules above. It depends on ``out_ready_i``, ``req_id_i``,
  ``req_sub_i``, ``req_err_i``, ``req_space_i`` and the registers, never on ``req_valid_i``. The upstream side
  keeps the AXI rule (request stable while valid and not ready), so a stalled request is the
  same request in the next cycle.
* Request out: valid/ready from the output register. ``out_valid_o`` and ``out_rid_o``,
  ``out_sub_o``, ``out_err_o``, ``out_payload_o`` are registers; while ``out_valid_o`` is high
  and ``out_ready_i`` low they stay stable. While ``out_valid_o`` is low the data outputs may
  change (the register loads whenever a request is presented and the register is free, stalled
  or not) and carry no meaning.
* ``cpl_valid_i`` is a one-cycle event qualified by ``cpl_rid_i``; it has no ready.
* ``idle_o`` comes from the total-count register.

Buffer sizes and why
--------------------

* 16 entries in smartnic-main (the requirements' ID remapper: a 16-entry table per manager),
  4 in bringup-min (its 4 remap IDs). The entry count bounds the distinct {ID, destination} pairs in
  flight per manager and direction, not the transactions: the SmartNIC's managers (packet DMA engines with
  several queues, the host PCIe bridge, the CPU cluster) run fewer independent ordered streams
  than they have ID values. Remapping 8-bit manager IDs to 4 bits keeps the fabric ID at
  ``MGR_IDX_W + 1 + RID_W`` = 3 + 1 + 4 = 8 bits at every subordinate port instead of 12, which
  is what subordinates and the reorder buffer track per ID. 16 entries also keep the ID compare a
  16-way register compare that fits the cycle.
* Counts up to ``MAX_OUT`` = 32 (4 in bringup-min), both per entry and in total: the
  requirements set 32 outstanding reads and 32 outstanding writes per manager, and one ID may own
  all of them (a DMA engine streaming reads with one ID). The requirements' sizing: 32
  outstanding INCR8 reads cover 256 beats, which hides about 200 cycles of memory latency. A
  32-count needs ``clog2(33)`` = 6 bits.
* Storage: ``NUM_RID x (1 + MGR_ID_W + SUB_IDX_W + 1 + CNT_W + 2)`` table flops plus ``CNT_W``
  for the total and ``1 + RID_W + SUB_IDX_W + 1 + PAYLOAD_W`` in the output register: 336 + 6 +
  100 flops in smartnic-main, 52 + 3 + 79 in bringup-min. No RAM: every entry is compared in
  every cycle. The node's skid entry behind the output register (``hk_remap_skid``) adds the
  same ``1 + RID_W + SUB_IDX_W + 1 + PAYLOAD_W`` flops and a 2:1 multiplexer of that width per
  direction; its area is in the node's figures (the manager-port page, section "Area").
* Keying entries by ``{manager ID, destination}``: each rid's transactions go to one destination
  with one AXI ID there, so the responses of one rid come back in issue order and the reorder
  buffer only has to order whole rid streams against each other (``doc/units/rob.rst``). The
  other organisation, one entry per manager ID with responses from several destinations on one
  rid, would need the reorder buffer to tell the destinations apart per beat, and the fabric ID
  would no longer name one ordered stream at the subordinate. The cost: an ID outstanding at d
  destinations uses d entries, which counts against the 16 (4).

Hazards
-------

Same-ID ordering across destinations
  Two destinations return responses independently, so responses of one ID from two destinations
  could reach the manager out of issue order, and R beats of one ID could interleave. A request
  whose ID is in flight at another destination is always buffered: the reorder buffer (reads) or
  the write-response table (writes) holds its responses until its predecessor has been delivered
  (the proof is in ``doc/units/rob.rst``). The table is updated in the cycle the request is
  accepted, so the next request (in the next cycle) already sees the new young entry and its
  ybuf: there is no window in which a request takes a stale decision.

Issue order
  Requests leave through one output register in acceptance order, and the table is updated in
  the acceptance cycle: the table's view of what is in flight always matches the order the
  crossbar sees (ordering rule 1). A stalled request blocks the requests behind it of the same
  manager and direction; it never lets a later request pass.

Counter overflow and underflow
  The total stall keeps the total count at most ``MAX_OUT``; each entry count is at most the
  total, so ``CNT_W = clog2(MAX_OUT + 1)`` bits never overflow. A count only decreases on a
  completion of a valid entry, whose count is at least 1, so no counter goes below zero. A
  spurious completion on a valid entry (a fault outside the unit) would free capacity early;
  the unit cannot detect it.

Same-cycle allocate and complete
  An increment and a decrement of one entry in one cycle cancel, so a hit in the cycle of the
  entry's last completion keeps the entry with its ID, destination and count 1 (and takes young
  and ybuf from the request). An entry freed by a completion becomes free at the end of the
  cycle; it is allocatable from the next cycle. A request of the freeing entry's ID in that
  cycle still sees the entry and decides buffered, which is safe (the reorder buffer finds the
  predecessor delivered in the same cycle and converts or releases it). An allocation only takes
  an entry that is already free, so it never meets a completion on the same entry.

Deadlock
  An entry frees, and the total count drops, only through completions. Completions come from
  the B and R streams back to the manager, which never wait for this unit's request side: every
  transaction counted in the table has already been accepted into the output register, and from
  there it drains into the crossbar without any further request. A stalled request therefore
  waits only for transactions ahead of it, which complete on their own; a request waiting for
  reorder space waits for deliveries of transactions already issued, which free the space (the
  reorder buffer never needs a request to free space). For writes, the W beats
  of the transactions in flight precede the stalled AW's W beats (AXI write data follows AW
  order), so the stalled AW does not hold them back. The write and read instances are
  independent: a stall on one direction does not block the other.

Timing
------

The request-side path is part of one fabric cycle: manager-port slice register, address decoder
(address compare), this unit's lookup and stall, ``req_ready_o`` and the table enables, together
with the crossbar's grant arriving on ``out_ready_i``. The logic is arranged so that the late
inputs pass few gates:

* The manager-ID compares, the free-entry pick (a parallel priority encode: entry e is picked
  when it is free and the OR of the free flags below it is zero) and the select of the hit
  entry's destination (an AND-OR over the one-hot hit vector) depend only on registers and
  ``req_id_i``, which comes straight from the slice register. They settle while the decoder
  works.
* The decoder outputs ``req_sub_i`` and ``req_err_i`` then pass one destination comparator per
  entry (in parallel, ANDed with the ID match), the OR of the hit vector, the buffered decision
  (a few gates with the young and ybuf flags of the ID-matching entries, selected beforehand) and
  the OR of the stall terms to reach ``req_ready_o``. ``req_space_i`` comes from the reorder
  buffer's free-count register compared with the slice's AxLEN, in parallel with the decoder.
* ``out_ready_i`` passes one OR (``!out_valid_o || out_ready_i``) and one AND to reach
  ``req_ready_o``, and the per-entry increment enables to the counter registers. The output
  register's data enable leaves the stall terms out, so the wide payload load does not hang on
  the stall logic. In the manager node ``out_ready_i`` is a register: the empty flag of the
  output's skid entry ``hk_remap_skid`` (the manager-port page, section "Remapper output skid
  buffer"), which together with this unit's output register forms a two-entry skid buffer.
  The crossbar's grant therefore ends at the skid entry and does not reach this unit's table,
  the reorder allocation or the manager-port slice enables in its cycle; the skid entry adds no
  cycle (it passes the output register through while empty).
* The counters' +1 and -1 values are computed from the registers in parallel; the late enables
  only select among them.
