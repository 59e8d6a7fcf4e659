Crossbar (``hk_xbar_req``, ``hk_xbar_resp``)
=============================================

``rtl/xbar/hk_xbar_req.v`` routes AW, W and AR from the manager nodes to the subordinate ports.
``rtl/xbar/hk_xbar_resp.v`` routes B and R back. Both are combinational apart from the arbiter
state and the W-order FIFOs. The register slices of the manager and subordinate ports are the
pipeline registers on either side. The ports are the ones in the architecture specification,
section "Unit interfaces".

Both serve the fabric managers (architecture specification, "Fabric managers"): the top level
sets their ``NUM_MGR`` to ``NUM_FMGR = HK_NUM_MGR + 1``, the manager ports' nodes at indices 0
to ``HK_NUM_MGR - 1`` and the debug manager's node at index ``HK_NUM_MGR``, and ``MGR_IDX_W``
to ``clog2(NUM_FMGR)`` (4 in smartnic-main, 2 in bringup-min). ``NUM_MGR`` is 1 to 9,
``NUM_SUB`` 1 to 8 (checked at elaboration).

Request crossbar (``hk_xbar_req``)
----------------------------------

Function
~~~~~~~~

For each subordinate s there are:

* One ``hk_arb_slot``, the TDMA frame of s, and two ``hk_sub_arb`` (``doc/units/arbiter.rst``),
  one for AW and one for AR, which both read the frame's slot owner. Manager m requests
  s when ``mgr_aw_valid_i[m] && mgr_aw_sub_i[m] == s`` (AR alike). An index of ``NUM_SUB`` or
  more matches no subordinate and is never granted; the address decoder never produces one.
  The arbitrated payload is ``{rid, AX payload}``. The subordinate port receives the AX payload
  unchanged and the fabric ID ``{m, write-table bit, rid}`` (``FID_W = MGR_IDX_W + 1 + RID_W``),
  the bit 1 on AW and 0 on AR, so a read and a write never share a fabric ID and an atomic's R
  beats (which carry its AW's ID) name the write table.
* ``mgr_aw_ready_o[m]`` (AR alike) is the OR over s of arbiter s's ``req_ready_o[m]``. A
  manager requests one subordinate at a time, so at most one term is high.
* The W-order FIFO, ``hk_fifo_sync`` with ``W_ORDER_DEPTH`` entries of ``MGR_IDX_W`` bits. It is
  written with ``gnt_mgr_o`` in the cycle of the AW handshake at s, so it holds the managers of
  the AWs granted at s in grant order.
* The W mux. The FIFO head is decoded one-hot. ``sub_w_valid_o[s]`` is high when the FIFO holds
  an entry, the head manager's ``mgr_w_valid_i`` is high and its ``mgr_w_sub_i`` is s. The W
  payload is the head manager's, through an AND-OR mux. ``mgr_w_ready_o[m]`` is the OR over s
  of "m heads s's FIFO, m's W stream targets s, and ``sub_w_ready_i[s]``". The head pops on the
  handshake of the beat whose W last bit (the most significant payload bit, as
  ``hk_fabric.vh`` packs it) is set.

Arbiter configuration and events. ``hk_xbar_req`` passes the register block's arbiter
programming to its frames and arbiters and their status back:

* ``arb_cfg_i[NUM_SUB][ARB_CFG_W]``: subordinate s's configuration bus (``hk_arb.vh``), to its
  frame (frame length, slot length, slot table) and both of its arbiters (QOS_EN, send limits);
* ``arb_swap_req_i[2*NUM_SUB]`` and ``arb_swap_ack_o[2*NUM_SUB]``: swap request and
  acknowledge, bit 2s for s's AW channel and 2s+1 for its AR channel. The frame of s swaps once
  for both (its request is the OR of the two bits) and its acknowledge drives both bits in the
  same cycle;
* events, registers (one cycle after the arbitration they describe), bit order (2s + c) with
  c = 0 for AW and 1 for AR: ``arb_evt_req_o``, ``arb_evt_take_o`` (``NUM_MGR`` bits each),
  ``arb_evt_lvl1_o`` from the arbiters, ``arb_evt_owner_o`` (``NUM_MGR`` bits) and
  ``arb_evt_reserved_o`` from the frame, the same for both channels of s
  (``doc/units/arbiter.rst``, "Events").

Parameters added for the arbiters: ``ARB_SLOTS``, and ``AX_LEN_LSB`` / ``AX_QOS_LSB``, the
positions of AxLEN and AxQOS in the AX payload (``HK_AX_LEN_LSB`` and ``HK_AX_QOS_LSB`` of
``hk_fabric.vh``).

The AW grant at s is taken (``gnt_ready_i`` of the AW arbiter) only when ``sub_aw_ready_i[s]``
is high and the W-order FIFO has room. ``sub_aw_valid_o[s]`` is the grant gated by that room,
so the subordinate port never takes an AW whose W-order entry was not written. The gated valid
still obeys the AXI rule: FIFO room shrinks only through a push, and a push happens only with
the AW handshake, so once ``sub_aw_valid_o`` is high it stays high until it is taken.

Latency
~~~~~~~

* AW and AR: zero cycles from ``mgr_*`` to ``sub_*``. The arbiter picks a request and the
  payload goes into the subordinate-port slice in the same cycle.
* W: zero cycles through the mux. A burst's first beat can pass at the earliest in the cycle
  after its AW handshake at the subordinate, because the W-order entry written in that cycle
  is visible at the FIFO head one cycle later.
* Between bursts: the FIFO is first-word fall-through. After the WLAST handshake, the next
  entry is at the head in the next cycle, so with ``W_ORDER_DEPTH >= 2`` and the next AW already
  granted, bursts from different managers follow each other with no idle W cycle.

Buffers and why
~~~~~~~~~~~~~~~

The W-order FIFO is the only buffer: ``W_ORDER_DEPTH`` entries per subordinate, 4 in
bringup-min and 8 in smartnic-main (``NUM_SUB * W_ORDER_DEPTH * MGR_IDX_W`` flops, 192 in
smartnic-main).

* An entry lives from the AW handshake to the WLAST handshake of its burst. The depth bounds how
  many AWs a subordinate can have accepted ahead of their data.
* Two entries are the minimum for back-to-back bursts: one for the burst in flight and one for
  the next. With one entry, the full FIFO cannot take the next AW in the cycle it pops, and
  each burst costs one idle W cycle (INCR8: 8 beats in 9 cycles).
* Deeper entries let AWs run ahead of slow W data, so the subordinate sees the next addresses
  early. This does not let W data overtake: W stays in grant order. 8 entries in smartnic-main
  allow one granted, unfinished AW per manager at one subordinate. 4 entries in bringup-min
  equal its outstanding writes per manager.
* A full FIFO stalls new AW grants at that subordinate only. It never stalls W data.

Handshakes
~~~~~~~~~~

AXI valid/ready on every stream. Grants are held until taken (``hk_sub_arb``). ``sub_w_valid_o``
is stable while it waits: the FIFO head changes only on a pop, which needs the handshake, and
the head manager's W beat and its ``mgr_w_sub_i`` come from registers that hold until ready.
``mgr_w_ready_o[m]`` does not depend on ``mgr_w_valid_i[m]``.

W ordering and deadlock
~~~~~~~~~~~~~~~~~~~~~~~

The architecture's ordering rules 3 and 4 hold as follows.

* Write data follows AW grant order. Each subordinate takes W beats only from the manager at
  the head of its W-order FIFO. Each manager node sends its W beats to the destination at the
  head of its W-route FIFO. The crossbar accepts no W beat before its AW has been granted.
* Grant order per manager equals issue order. A manager node presents one AW at a time from the
  remapper's output register and presents the next one only after the previous one has been
  taken. So a manager's AWs are granted one after another, never at two subordinates in the
  same cycle, and its W-route FIFO order is its grant order.
* The W-order entry is written in the cycle of the grant handshake and in no other cycle. Each
  FIFO's order is therefore the order of the grant times at that subordinate, with one push per
  cycle.

Two managers whose AWs are granted in opposite orders at two subordinates cannot deadlock.
Take managers M0 and M1 and subordinates S0 and S1. A deadlock would need M0's W-route head
to be S0 while S0's W-order head is M1, and M1's W-route head to be S1 while S1's W-order head
is M0. Let t(M, S) be the grant cycle of M's oldest unfinished AW to S. Those four heads give:

* S0 granted M1 before M0: t(M1, S0) < t(M0, S0);
* M0 issued, and so was granted, to S0 before S1: t(M0, S0) < t(M0, S1);
* S1 granted M0 before M1: t(M0, S1) < t(M1, S1);
* M1 was granted to S1 before S0: t(M1, S1) < t(M1, S0).

Chained together, these give t(M1, S0) < t(M1, S0), which is impossible. The same argument
holds for any number of managers and subordinates. Take the granted AW with unfinished data
whose grant is the oldest. Every AW ahead of it in its subordinate's W-order FIFO and in its
manager's W-route FIFO was granted earlier, so it has finished. The oldest AW is therefore at
both heads, and its beats can move. The subordinate already holds its AW, and the manager must
deliver the beats of an accepted AW. The crossbar needs no W buffering for this.

The conditions that the argument relies on, and that the surrounding units keep:

* One AW request per manager at a time into the crossbar, in issue order (ordering rule 1).
* The W-route entry is ahead of the W data. W beats that show up before their AW is granted
  wait in the manager node, and no beats of a later AW pass them.
* Decode-error AWs never reach the crossbar. Their W beats go to the error responder, which
  always accepts them, and ``mgr_w_valid_i`` is low while the W-route head is the error
  responder.

Timing
~~~~~~

All selects are one-hot with AND-OR muxes, without priority chains. The per-(manager,
subordinate) index compares run in parallel. The AW and AR arbiters of all subordinates are
independent; the two of one subordinate read one slot-owner register of its frame, which no
grant feeds. The W-order FIFO flags (``in_ready_o`` = not full, ``out_valid_o`` = not empty)
come from registers. The longest path runs from the remapper's output register through the
index compare, the round-robin grant and the ready OR, back to the remapper. The W mux select
has a fanout of ``W_W`` bits per manager and subordinate and is buffered in synthesis.

Response crossbar (``hk_xbar_resp``)
------------------------------------

Function
~~~~~~~~

For each manager m, a B arbiter and an R arbiter (``hk_rr_arb``) each have ``NUM_SUB + 1``
requesters:

* requester s < ``NUM_SUB``: subordinate s, while its response is valid and the manager-index
  field of its fabric ID (the upper ``MGR_IDX_W`` bits) equals m;
* requester ``NUM_SUB``: manager m's error responder (``err_*``).

The output carries the granted source's response through an AND-OR mux over the one-hot grant.
The B output carries the rid, the lower ``RID_W`` bits of the fabric ID; the R output carries
``{write-table bit, rid}``, the lower ``RID_W + 1`` bits (an atomic's R beats name the write
table). The error responder's IDs pass as they are (its R ID has the same two fields). A B whose
write-table bit is 0 is malformed: it is accepted and dropped like a response that names no
manager.
``sub_*_ready_o[s]`` is the ready of the manager that s's response names, through that
manager's grant. ``err_*_ready_o[m]`` is the grant of source ``NUM_SUB`` AND'ed with
``mgr_*_ready_i[m]``. The index decode is one compare per (subordinate, manager) pair.

Latency
~~~~~~~

Zero cycles: combinational from input to output. The subordinate-port slice and the
manager-port slice are the registers (the second stage of the R/B path in the architecture's
latency table, with the ID restore in the manager node). Every cycle can move a B and an R
beat per manager. Responses or beats from different sources follow each other without an idle
cycle.

Buffers
~~~~~~~

None. The state is each ``hk_rr_arb``'s priority mask and held grant.

Handshakes and R interleaving
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* AXI valid/ready. An ungranted response waits at its source. A granted one that is not taken
  is held by ``hk_rr_arb``, so ``mgr_*`` stays stable until ``mgr_*_ready_i``.
* B is arbitrated per response. R is arbitrated per beat: each accepted beat moves the priority
  past its source. Beats of several subordinates (and the error responder) for one manager
  therefore interleave beat by beat.
* The crossbar orders nothing between sources. Each fabric ID (one rid: one manager ID at one
  destination) comes from one source, which returns its responses in order, and the crossbar
  keeps the beat order of each source, so the beats of one rid arrive in order. A manager ID
  with reads at several destinations has one rid per destination; their streams may interleave
  here, and the manager node's reorder buffer restores per-ID order (``doc/units/rob.rst``).
* The manager's error responder is one more source, with its own rids, in the same way.

R arbitration policy
~~~~~~~~~~~~~~~~~~~~

R is arbitrated per beat, round robin, as above. Fairness bound, per beat: once a source offers
a beat for manager m, at most ``NUM_SUB`` beats of the other sources (one less than the
``NUM_SUB + 1`` requesters) are accepted before its own (``hk_rr_arb_chk``, no starvation).

The alternative, a burst hold (the R arbiter stays on a source from an accepted beat to its
RLAST while that source has a beat ready, and switches at once when it pauses or ends its
burst, with a per-burst fairness bound), was built and measured against it. Its aim: every
subordinate returns its R beats in order, so a subordinate whose beats for one manager alternate
with another source's moves at half rate, and its beats for every other manager wait behind them
(head-of-line blocking); holding to RLAST ends each burst at the full rate.

Measured with ``make perf`` (test plan, "Benchmarks"), perf_uniform: every manager keeps up to
16 full-width INCR8 reads and 16 writes in flight to subordinates drawn uniformly over all 8
ports, every port on the fabric clock, zero-wait subordinates; utilisation is the beats per
cycle at each subordinate port's own width, averaged over the 8 ports, over 10,000 cycles after
2,000; the same seeds for both policies:

==========  ===================  ======  ===================  ======
Policy      R, seeds 1, 2, 3     R mean  W, seeds 1, 2, 3     W mean
==========  ===================  ======  ===================  ======
per beat    0.297, 0.283, 0.287  0.289   0.262, 0.271, 0.262  0.265
burst hold  0.285, 0.264, 0.280  0.276   0.264, 0.265, 0.269  0.266
==========  ===================  ======  ===================  ======

Per-beat round robin measures better on R in every seed and equal on W, so it is kept. The
cause is subordinate 7, the 64-bit peripheral port, which is the bottleneck of this traffic (a
256-bit manager's INCR8 takes 32 of its cycles, and it runs at about one beat per cycle while
the other ports run at 0.1 to 0.3): its downsizer packs four narrow R beats into one fabric beat,
so its R stream offers a fabric beat only every fourth cycle. Under burst hold each such pause
hands the manager's R channel to another source until that source's RLAST, the downsizer's R
path backs up, and subordinate 7's R rate fell from 0.99 to 0.93 beats per cycle, which lowers
every port behind it. The per-beat arbiter takes each of its beats in the cycle it arrives.

The comparison ran on the same testbench and seeds, with AxCACHE drawn at random per
transaction (so the width converters packed some bursts and passed others unpacked);
``make perf`` now sends Modifiable bursts only, so its perf_uniform figures differ from this
table (per beat, after the merge: R 0.280, W 0.254, mean of the same seeds). The per-beat figures come from the crossbar
before the merge of the exclusive-monitor and width-converter fixes of the same round, the
burst-hold figures after it (those fixes change only exclusive and atomic handling, which this
traffic does not use). Not measured: burst hold under traffic without the narrow port
(perf_uniform_wide), where head-of-line blocking rather than subordinate 7 sets the rate; per
beat moves 0.345 R and 0.254 W beats per cycle there (0.484 and 0.358 fabric beats, mean of
seeds 1 to 3), still below the 0.6 of an input-queued crossbar.

Dropped responses
~~~~~~~~~~~~~~~~~

A fabric ID whose manager index is ``NUM_MGR`` or more matches no manager, and a B with
write-table bit 0 belongs to no write. This can happen only when a subordinate returns an ID
it was never given (for the manager index, only when ``NUM_MGR`` is not a power of two, as in
both shipped configurations: 9 and 3 fabric managers). Such
a response is accepted (``sub_*_ready_o[s]`` high) and dropped. A faulty subordinate therefore
cannot block its B or R channel, and with it the responses of every manager. The protocol
checker flags the response. The logic is one NOR of the decode per source, and is constant zero
when ``NUM_MGR`` is a power of two.

Timing
~~~~~~

Each source's destination decode runs in parallel with the others. The arbiters of different
managers are independent. The longest path runs from the subordinate-port slice register through
the ID compare, the round-robin grant and the payload mux into the manager node (ID restore and
manager-port slice).
