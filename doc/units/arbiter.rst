Arbiter (``hk_sub_arb``)
========================

``rtl/arb/hk_sub_arb.v`` arbitrates one address channel (AW or AR) of one subordinate port among
the ``NUM_MGR`` managers it serves: the fabric managers (architecture specification, "Fabric
managers"), that is the manager ports and the debug manager, so the top level sets ``NUM_MGR``
to ``NUM_FMGR = HK_NUM_MGR + 1`` and manager index ``HK_NUM_MGR`` is the debug manager. The
request crossbar (``doc/units/xbar.rst``) has two per subordinate
port. The scheme is the two-level arbitration of Lahtinen, "Design and Analysis of
Interconnection Architectures for On-Chip Digital Systems", section 6.3 "Arbitration of HIBI"
(its table 6.3 lists the parameters: time frame length, timeslots, priority, send limit),
adapted to AXI address channels:

1. First level, time-division multiple access (TDMA): a repeating frame of programmable slots;
   each slot is reserved for one manager or unreserved. The owner of the current slot wins
   while it requests.
2. Second level, for unreserved slots and for reserved slots whose owner does not request:
   the highest AxQOS wins, round-robin among equal AxQOS, and a send limit caps the beats one
   manager takes per grant sequence.

The slot table, the frame and the send limits are programmed through the register block
(``doc/registers.rst``, "Arbiter registers"); the frame and the slot table through shadow
registers that swap into the arbiter at a frame boundary.

Files and modules
-----------------

==================  ===========================================================================
Module              Function
==================  ===========================================================================
``hk_sub_arb``      One channel: candidate selection of the two levels, grant hold, payload mux,
                    events, the round-robin pointer. Instantiates the three below and
                    the common cell ``hk_rr_pick`` (round-robin pick).
``hk_arb_slot``     Active slot table and frame position of one channel: the owner of the
                    current slot (a register), the beat charge of the slot, the swap from the
                    shadow registers.
``hk_arb_prio``     AxQOS priority: the mask of requesters at the highest requesting AxQOS,
                    by a parallel pairwise compare.
``hk_arb_limit``    Send limit: the grant-sequence owner, its beat count and whether its
                    sequence continues.
==================  ===========================================================================

Shared definitions: ``rtl/include/hk_arb.vh`` (configuration bus fields, slot entry fields,
widths).

Ports
-----

Parameters: ``NUM_MGR`` (1 to 9 fabric managers), ``MGR_IDX_W`` (max(1, clog2(NUM_MGR))),
``PAYLOAD_W``, ``LEN_LSB`` and ``QOS_LSB`` (positions of the 8-bit AxLEN and the 4-bit AxQOS
fields in each request payload), ``ARB_SLOTS`` (slots of the frame table: 8 to 64, a multiple of
8).

=============================  =================================================================
Port group                     Ports
=============================  =================================================================
Clock, reset                   ``clk_i``, ``rst_ni``
Requests, one per manager      ``req_valid_i[NUM_MGR]``, ``req_ready_o[NUM_MGR]``,
                               ``req_payload_i[NUM_MGR][PAYLOAD_W]``; ``hold_i[NUM_MGR]`` (section
                               "Hold mask")
Grant, to the subordinate      ``gnt_valid_o``, ``gnt_ready_i``, ``gnt_mgr_o[MGR_IDX_W]``,
port                           ``gnt_payload_o[PAYLOAD_W]``
Configuration, from the        ``cfg_i[ARB_CFG_W]`` (the subordinate's configuration bus, shared by
register block                 its AW and AR arbiters), ``swap_req_i`` (a swap is requested for
                               this channel)
Status, to the register        ``swap_ack_o`` (one-cycle pulse, a register: this channel's active
block                          table was loaded from the shadow registers in the previous cycle)
Events, to the performance     ``evt_own_used_o``, ``evt_own_unused_o``, ``evt_other_used_o``,
monitor                        ``evt_wait_o[NUM_MGR]`` (one-cycle pulses, see "Events")
=============================  =================================================================

The request and grant ports are unchanged from the round-robin arbiter they replace; the request
crossbar passes each subordinate's configuration bus, swap requests and acknowledges and the
events through (``arb_*`` ports of ``hk_xbar_req``, ``doc/units/xbar.rst``).

Configuration bus (``hk_arb.vh``), per subordinate, driven by registers of ``hk_regs``:

=====================  ==========================  =============================================
Field                  Bits                        Meaning
=====================  ==========================  =============================================
``QOS_EN``             1                           1: AxQOS priority on the second level; 0: all
                                                   requests have equal priority
``FRAME_LEN``          7                           shadow frame length in slots, 0 to
                                                   ``ARB_SLOTS``; 0 disables TDMA
``SLOT_LEN``           8                           shadow slot length in beats, minus 1
``SEND_LIMIT``         ``NUM_MGR`` x 12            send limit of each manager in beats
``SLOT``               ``ARB_SLOTS`` x 4           shadow slot table, the register's slot values:
                                                   0 = unreserved, m + 1 = reserved for manager
                                                   m; a value above ``NUM_MGR`` names no manager
=====================  ==========================  =============================================

``QOS_EN`` and ``SEND_LIMIT`` act directly (they change between grants only, see "Hazards").
``FRAME_LEN``, ``SLOT_LEN`` and ``SLOT`` are the shadow copy; the arbiter reads them only in the
cycle of a swap.

Frame and slots (first level)
-----------------------------

AW and AR have one frame each. Both channels of a subordinate are programmed by the same
registers (one shadow table per subordinate), and each channel keeps its own active copy and its
own frame position, charged with its own beats: the AW frame with W beats (AxLEN+1 of every
granted AW), the AR frame with R beats (AxLEN+1 of every granted AR). So the share that a slot
gives holds for writes and for reads separately, and therefore for the port's beats in total,
also when one direction is idle; a frame never waits for the other direction's traffic.

Slot time is charged in data beats, at the grant:

* Each slot lasts ``SLOT_LEN + 1`` beats (1 to 256). A grant taken in a slot, by its owner or by
  the second level, charges AxLEN+1 beats to that slot. The slot ends with the grant that brings
  its charge to ``SLOT_LEN + 1`` or beyond; the next arbitration (the next cycle) belongs to the
  next slot, and the frame wraps from slot ``FRAME_LEN - 1`` to slot 0.
* A grant is never split. A burst longer than the slot's remaining beats is granted whole and
  charged whole to the slot, which ends with it. The overrun is not carried into the next slot:
  every slot starts with its full length.
* A slot that nobody uses does not advance: with no grant, no beats are charged. Time in a frame
  is the count of beats granted, not of cycles, so a manager's slot is never lost to a cycle in
  which the subordinate was not ready.
* The owner of the current slot is a register (``slot_owner_q``, one-hot, zero for an unreserved
  slot or with TDMA off). The owner of the following slot is read from the active table at the
  registered position ``slot_pos_next_q`` (a mux on a register index, parallel to arbitration)
  and loaded in the cycle whose grant ends the slot. Counting uses "beats remaining minus 1"
  (``slot_rem_q``) and compares it with each request's AxLEN in parallel; no divide, modulo or
  search.

Share under saturation. Every manager requests the port in every cycle, every burst has B beats
and the slot length L is a multiple of B. Then in a reserved slot the owner requests at every
arbitration, wins every grant of the slot, and the slot ends with its (L/B)-th grant exactly:
each visit of a slot carries L beats, all to its owner. A manager holding a fraction f of the
frame's slots, all slots reserved, therefore receives exactly the fraction f of the channel's
beats over whole frames; with unreserved slots it receives f plus its second-level share of the
rest. Over a window of W beats the last, incomplete frame moves the share by at most
``FRAME_LEN x L / W``; a window of 50 frames keeps the deviation within 2% (25% of the slots:
25% +- 2% of the beats). Bursts of different lengths, the longest B_max <= L: a visit carries
between L and L + B_max - 1 beats, so the share lies between f x L / (L + B_max - 1) and
f x (L + B_max - 1) / L; program L as a multiple of the burst length in use for exact shares.

The owner requests "in every cycle" under saturation because the ID remapper's output register
presents the manager's next request in the cycle after the previous one is taken
(``doc/units/remap.rst``). A cycle in which the owner has no request (its outstanding limit is
reached, or its next request goes elsewhere) falls to the second level, as in the reference
document ("competition is also started when a wrapper does not want to use its reserved
timeslot"); the grant given then is charged to the slot.

Priority, round-robin and send limit (second level)
---------------------------------------------------

The second level arbitrates when the current slot is unreserved, TDMA is off, or the slot owner
does not request.

* Priority: with ``QOS_EN`` = 1 the candidates are the requesters whose AxQOS equals the highest
  AxQOS among the requesters (16 levels, 15 highest). The AxQOS is the request payload's field
  (from the manager's AxQOS; the QoS regulator's elevation would act on the same field). With
  ``QOS_EN`` = 0 every requester is a candidate. Reference: table 6.3 has one fixed priority per
  agent; AxQOS gives the priority per transaction.
* Round-robin: ``hk_rr_pick`` picks one candidate from the arbiter's own pointer
  (``sarb_rr_mask_q``, a thermometer mask), which moves past the manager of every second-level
  grant taken. ``hk_rr_arb`` is not used: its contract forbids a request that disappears before
  its grant, and the candidate set here shrinks between grants by design. First-level
  (slot-owner) grants bypass the pick and leave the
  pointer where it was, so reserved slots cannot shift the round-robin order of the others.
* Send limit: the manager of the last second-level grant owns a *grant sequence*. While it keeps
  requesting, stays among the highest-AxQOS requesters and its sequence has taken fewer beats
  than its ``SEND_LIMIT``, it alone is the candidate, so it wins consecutive grants (for example
  the pages of a DDR bank). The grant that brings the sequence's beat count to the limit or
  beyond ends the sequence; the round-robin pointer is then past that manager and the next
  requester of its priority wins. A burst longer than the remaining limit is granted whole and
  charged whole: a sequence carries at most ``SEND_LIMIT - 1 + 256`` beats. ``SEND_LIMIT`` = 0
  (reset) or 1 ends every sequence after one grant: plain round-robin. Slot-owner grants neither
  count against the limit nor end a sequence. Reference: table 6.3 limits the clock cycles of
  one priority-based access; here the limit is in data beats, which is what the bus time of a
  burst is on AXI.
* A higher AxQOS arriving ends a sequence between grants, never inside one: the held grant keeps
  its place (see "Handshakes").

Starvation bound. Among requesters of the highest requesting AxQOS, a requester is granted after
at most ``NUM_MGR - 1`` grant sequences of other managers, each of at most ``SEND_LIMIT - 1 +
256`` beats (``NUM_MGR - 1`` grants with ``SEND_LIMIT`` <= 1), plus the slot-owner grants of the
reserved slots that pass meanwhile. A requester below the highest requesting AxQOS has no bound
from the second level (strict priority, as AxQOS asks); a manager that needs a bound under
higher-priority load is given a reserved slot: it then waits at most one frame,
``FRAME_LEN x (SLOT_LEN + 1 + 255)`` beats of other grants, for its slot. With the reset values
(TDMA off, ``QOS_EN`` = 0) the bound is ``NUM_MGR - 1`` grants, as for the round-robin arbiter.

Candidate selection
-------------------

In each cycle, in this order:

1. A grant that was offered and not taken (``sarb_hold_q``) is offered again, to the same
   manager and at the same level.
2. Else, if the current slot's owner requests, the owner is granted (first level).
3. Else, if the grant-sequence owner continues (send limit not reached, requesting, among the
   highest AxQOS), it is the only candidate of the round-robin pick.
4. Else the highest-AxQOS requesters (or all requesters with ``QOS_EN`` = 0) are the candidates
   of the round-robin pick.

The grant is the first-level one-hot (cases 1 and 2 at the first level) or the pick's
grant. A request is always granted when any manager requests: no case can leave every
requester out.

Hold mask
---------

Input ``hold_i[NUM_MGR]`` (registered at its source: the subordinate's firewall, firewall and
fault log page, "Denial, hold and ordering"; ``hk_xbar_req``'s ``aw_hold_i`` / ``ar_hold_i``,
subordinate s at bits ``[s*NUM_MGR +: NUM_MGR]``). A held manager's request is removed from
every candidate case and from ``gnt_valid_o`` before arbitration, except for the grant that is
already presented and not taken (``sarb_hold_q`` with ``sarb_hold_oh_q``): that grant stays
offered until its handshake (AXI stability), and a hold that rises under it takes effect after
the handshake. The arbiter sees ``req_valid_i & (~hold_i | (sarb_hold_oh_q & {N{sarb_hold_q}}))``:
the mask comes from registers, so it adds one AND on each request of the request-to-grant path.
A held manager's request counts as waiting in ``evt_wait_o`` (it is not taken); a slot owner
that is held does not request, so its slot falls to the second level as for an idle owner. The
starvation bound (section "Priority, round-robin and send limit") applies to a manager while
it is not held. Its pointer and sequence state are unchanged by the hold.

Shadow tables and the swap
--------------------------

* Software writes the shadow frame length, slot length and slot table (``doc/registers.rst``)
  and then writes ARB_COMMIT. The register block then raises ``swap_req_i`` of both channels
  and marks the swap pending (ARB_STATUS.PENDING).
* Each channel loads its active frame length, slot length and table from the shadow in one cycle
  at its next frame boundary, restarts at slot 0 with the full slot length, and pulses
  ``swap_ack_o`` in the next cycle. It swaps once per request: a lock flag keeps it from
  swapping again until ``swap_req_i`` has fallen. A frame boundary is:

  - the cycle of the grant that ends the frame's last slot (the swap then takes effect for the
    next arbitration, so no grant straddles two tables);
  - any cycle while TDMA is off (active ``FRAME_LEN`` = 0): there is no frame to finish;
  - any cycle in which the channel has no request and no grant waiting: no traffic, nothing to
    keep atomic, so a channel without traffic never delays a swap.

* The register block keeps the request of a channel up until that channel's acknowledge. When
  both channels have swapped, PENDING clears, ARB_STATUS.SWAP_DONE is set and, if enabled, the
  interrupt is raised. Between the two swaps, the channel that swapped runs the new table and
  the other the old one; each channel's swap is atomic.
* Traffic is not drained: the swap changes the owner register and the slot counters only. A
  grant waiting for its handshake keeps its place (candidate case 1), bursts already granted
  continue, and the W-order FIFO is untouched.
* While a swap is pending, the shadow registers and ARB_COMMIT are locked: a write to them is
  ignored and answered with PSLVERR. A commit while a swap is pending therefore has no effect;
  software waits for PENDING = 0 (or SWAP_DONE) before it writes the shadow again.
* The time a swap waits is bounded: a frame lasts at most ``FRAME_LEN`` slots of at most
  ``SLOT_LEN + 256`` beats each while traffic moves, and an idle channel swaps at once.

Bad programming
---------------

Nothing hangs and every value has a defined meaning:

* ``FRAME_LEN`` = 0: TDMA off, every slot unreserved, the second level arbitrates every grant.
  This is the reset value; it is not an error.
* ``FRAME_LEN`` > ``ARB_SLOTS``: the swap loads ``FRAME_LEN`` = 0 (TDMA off) and ARB_STATUS.
  BAD_FRAME is set at the commit.
* A slot within the frame whose value is above ``NUM_MGR`` (value m + 1 reserves a slot for
  manager m, so such a value names no manager): that slot is loaded as unreserved (the second
  level uses it) and ARB_STATUS.BAD_SLOT is set at the commit. Slots at or beyond
  ``FRAME_LEN`` are not used and not checked. The loaded entry is {valid, value - 1}: a 4-bit
  compare and decrement per slot, evaluated only in the swap cycle.
* ``SLOT_LEN``: every value is legal (1 to 256 beats); ``SEND_LIMIT``: every value is legal.
* A frame with no slot reserved for a manager gives it second-level grants only.

Reset values
------------

TDMA off (``FRAME_LEN`` = 0, also in the active copies), ``SLOT_LEN`` = 7 (8 beats, one INCR8),
``QOS_EN`` = 0, every ``SEND_LIMIT`` = 0, slot table all unreserved. A block that is never
programmed therefore arbitrates every channel as the plain round-robin arbiter with grant hold:
one grant per manager in turn, whatever AxQOS the managers send, so that no manager is starved
by strict priority before software has chosen to enable it. Writing ARB_CTRL.QOS_EN = 1 turns the
AxQOS priority on.

Handshakes and grant stability
------------------------------

* Both sides use AXI valid/ready. ``req_ready_o[m] = grant[m] && gnt_ready_i``.
* A grant that is not taken (``gnt_valid_o && !gnt_ready_i``) is recorded in ``sarb_hold_q`` and
  ``sarb_hold_oh_q`` (and its level in ``sarb_hold_lvl1_q``) and is offered again in the next
  cycle, whatever changed meanwhile: a slot boundary, a swap, a higher AxQOS, a send-limit
  change. So ``gnt_valid_o``, ``gnt_mgr_o`` and ``gnt_payload_o`` stay stable until the
  handshake, also with the subordinate-port slice in bypass mode. Requesters never withdraw a
  request (AXI rule). ``gnt_valid_o`` is the OR of the requests; a requester that withdrew a
  held request (an AXI violation that the remapper's output register never commits) would leave
  ``gnt_valid_o`` high with an empty grant and a zero payload.
* Arbitration decisions therefore take effect at the next arbitration after a handshake.

Latency and throughput
----------------------

Zero cycles: combinational from ``req_*`` to ``gnt_*`` and from ``gnt_ready_i`` to
``req_ready_o``, as before. AR and AW stay at 3 cycles from the manager port to the subordinate
port (architecture, "Transaction path and latency"); the requirements allow 4 for AR. One grant
per cycle per channel; the slot and sequence registers update in the cycle of the handshake, so a
new grant can follow in every cycle with the right owner and candidates.

Buffers and state
-----------------

No payload buffer. Per channel (``NUM_MGR`` = N, ``ARB_SLOTS`` = S):

* ``hk_arb_slot``: active table S x (1 + MGR_IDX_W) bits (datapath, loaded only at a swap, no
  reset; it is read only while the active frame length, which is reset, is non-zero), active
  frame length 7 bits, slot length 8, position and next position 2 x 6, remaining beats 8, the
  owner one-hot N (all reset).
* ``hk_arb_limit``: sequence valid 1, owner one-hot N, beat count 13 (reset).
* ``hk_sub_arb``: hold flag, level and one-hot N + 2, round-robin pointer N (reset).

smartnic-main (S = 64, N = 9 fabric managers, MGR_IDX_W = 4): 320 table bits per channel, 16
channels: 5,120 flops of active tables, plus the 2,048 shadow bits in the register block.
bringup-min (S = 16, N = 3, MGR_IDX_W = 2): 48 table bits per channel, 6 channels. (Figures
computed from the widths, not read from a synthesis report.)

Table size: smartnic-main has 64 slots, a share step of 1/64 (1.6%) for 8 managers. bringup-min
has 16 slots: with 2 managers a step of 6.25% expresses every split to within the 2% target's
granularity that matters for it (25% is 4 slots, 50% is 8), at a quarter of the flops; the
register map keeps the same layout with 2 slot words instead of 8.

Events
------

One-cycle pulses per channel, for the performance monitor's slot-use and arbitration-wait
counters (left unconnected at the top until the monitor is built):

==================  ============================================================================
Event               Cycle in which
==================  ============================================================================
evt_own_used        a grant to the current reserved slot's owner is taken (first level)
evt_own_unused      the current slot is reserved and its owner does not request
evt_other_used      a grant to another manager is taken in a reserved slot (second level)
evt_wait[m]         manager m requests this channel and its request is not taken
==================  ============================================================================

Cycle accounting: the reference document's section 8.2 "Performance of HIBI" counts clock
cycles, reserved clock cycles and clock cycles transmitting data (bus efficiency, its equation
8.1; throughput, equation 8.2). On an address channel a cycle with a request pending is
*reserved*; it is *transferring* when a grant is taken. Per channel: requested cycles with a
handshake = sum over m of taken grants; waiting manager-cycles = sum of ``evt_wait``; reserved
slot cycles split into own-used handshakes, other-used handshakes and own-unused cycles. The data
beats themselves (W and R) are counted by the performance monitor at the subordinate port.

Timing
------

Requests come from the ID remappers' output registers. The added logic on the request-to-grant
path:

* AxQOS priority: 8 x 8 pairwise 4-bit compares ``qos[m] >= qos[n]`` in parallel, then for each
  m an AND over n of ``!req[n] || ge[m][n]``: about 5 gate levels, a tree, not a chain over the
  16 levels or 8 managers.
* Owner: ``req & slot_owner_q`` and an OR: the owner is a register.
* ``hk_rr_pick`` (two parallel priority encoders) on the highest-AxQOS requesters runs in
  parallel with the case decision (held grant, slot owner, continuing sequence: each one-hot,
  without a pick); a 3-way one-hot select follows, then the AND-OR payload mux as before.
  ``gnt_valid_o`` is the OR of the requests (every case grants a requester whenever one
  requests), off the candidate path.
* After the grant: the slot-end compare, the remaining-beats difference and the sequence sums
  are formed per manager in parallel from registers and request payloads; the grant only selects
  them through one-hot AND-OR muxes into the registers.

Estimate (Yosys, ``synth -flatten`` and ``abc`` to two-input gates and 2:1 muxes, unit delay,
no placement, ``hk_sub_arb`` alone with the smartnic-main parameters): 27 gate levels from a
request payload's AxQOS bits to the one-hot grant, 38 on the longest path, which ends in the
slot owner register (grant, slot-end select, next-owner select). The round-robin loop of
``hk_rr_arb`` alone is 17 levels (``doc/units/common.rst``). In the crossbar the request valid
also passes the subordinate-index compare, and the payload goes to the subordinate-port slice.
``make synth-unit SYN_TOP=hk_sub_arb`` with the smartnic-main parameters (ASAP7, slow corner,
before placement, 500 MHz, 600 ps input and 600 ps output delay on every port, the unit SDC's
30% shares): 3,801 cells; worst slack register to register +1,054 ps, input to register
+465 ps, register to output +682 ps, input to output -57 ps. The failing group is the
combinational request-to-grant path, about 860 ps, against the 800 ps that the unit SDC leaves
between its input and output delays; in the crossbar that path has the cycle between the
remapper's output register and the subordinate-port slice, less the subordinate-index compare
and the ready OR, which the top-level synthesis has to confirm. If it fails there, the pairwise
AxQOS compares (which depend on the remapper's output registers only) are the first candidates
for a register stage, at the cost of the AR latency's spare cycle.

Hazards
-------

* Grant stability: see "Handshakes". No state change removes a held grant.
* Configuration changes (``QOS_EN``, ``SEND_LIMIT``) take effect at the next arbitration; a
  sequence running under a limit that is lowered ends at its next grant.
* Swap: atomic per channel, at a frame boundary or an idle cycle; shadow locked while pending.
* W order: the arbiter decides only which AW is granted when. The W-order FIFO of
  ``hk_xbar_req`` is written in the cycle of each AW handshake, as before, so W data follows AW
  grant order and the W-ordering deadlock rule of the architecture holds for any grant order:
  its argument uses only that grant order is the W-order FIFO order and that each manager
  presents one AW at a time.
* One-hot select: the grant is one-hot or zero in every case, so the payload mux never mixes two
  payloads.
