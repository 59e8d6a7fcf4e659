Arbiter (``hk_arb_slot``, ``hk_sub_arb``)
==========================================

The two-level arbiter of a subordinate port decides which fabric manager's AW and which
fabric manager's AR the port takes next. It serves the fabric managers (architecture
specification, "Fabric managers"), that is the manager ports and the debug manager: the top
level sets ``NUM_MGR`` to ``NUM_FMGR = HK_NUM_MGR + 1`` and manager index ``HK_NUM_MGR`` is the
debug manager. The request crossbar (``doc/units/xbar.rst``) has, per subordinate port, one
frame (``hk_arb_slot``) and two channel arbiters (``hk_sub_arb``, one for AW, one for AR) that
both read that frame.

The scheme is the two-level arbitration of Lahtinen, "Design and Analysis of Interconnection
Architectures for On-Chip Digital Systems", section 6.3 "Arbitration of HIBI" (its table 6.3
lists the parameters: time frame length, timeslots, priority, send limit), adapted to AXI
address channels:

1. First level, time-division multiple access (TDMA): a repeating time frame counted in fabric
   clock cycles, divided into slots; each slot is reserved for one manager or unreserved. Every
   cycle of the frame belongs to exactly one slot. In a cycle of a reserved slot, the slot's
   owner wins the grant when it requests, on AW and on AR.
2. Second level, for the cycles of unreserved slots, for cycles in which the slot owner does
   not request, and for every cycle while TDMA is off: the highest AxQOS wins, round-robin
   among equal AxQOS, and a send limit caps the beats one manager takes per grant sequence.

As in the reference document, the frame length and the slots are measured in clock cycles and
the frame runs whether or not anybody transfers; a reserved slot that its owner does not use
falls to competition ("competition is also started when a wrapper does not want to use its
reserved timeslot"). The reference document gives each timeslot a start and an end cycle; here
all slots of a frame have one programmed length and the table names each slot's owner, which
keeps the register map small and expresses a share in steps of one slot.

The slot table, the frame and the send limits are programmed through the register block
(``doc/registers.rst``, "Arbiter registers"); the frame and the slot table through shadow
registers that swap into the frame at a frame boundary, for AW and AR together.

Files and modules
-----------------

==================  ===========================================================================
Module              Function
==================  ===========================================================================
``hk_arb_slot``     The frame of one subordinate port, shared by its AW and AR arbiters: active
                    frame length, slot length and slot table, the cycle counter of the current
                    slot, the frame position, the owner of the current slot (a register), the
                    shadow swap and its acknowledge.
``hk_sub_arb``      One channel (AW or AR): candidate selection of the two levels, grant hold,
                    payload mux, the round-robin pointer, the registered event outputs.
                    Instantiates the two below and the common cell ``hk_rr_pick``
                    (round-robin pick).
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
``ARB_SLOTS`` (slots of the frame table: 8 to 64, a multiple of 8); for ``hk_sub_arb`` also
``PAYLOAD_W``, ``LEN_LSB`` and ``QOS_LSB`` (positions of the 8-bit AxLEN and the 4-bit AxQOS
fields in each request payload) and ``ARB_CFG_W``. All are checked at elaboration.

``hk_arb_slot`` (one per subordinate port):

=============================  =================================================================
Port group                     Ports
=============================  =================================================================
Clock, reset                   ``clk_i``, ``rst_ni``
Shadow programming             ``frame_i[7]``, ``slot_len_i[8]``, ``table_i[ARB_SLOTS][4]`` (the
                               configuration bus fields, read only in the cycle of a swap)
Swap                           ``swap_req_i`` (a swap is requested: the OR of the register
                               block's AW and AR requests of this port), ``swap_ack_o``
                               (one-cycle pulse, a register: the active copy was loaded in the
                               previous cycle; the request crossbar returns it as the
                               acknowledge of both channels)
Current slot                   ``owner_oh_o[NUM_MGR]`` (owner of the current slot, one-hot, zero
                               for an unreserved slot or with TDMA off; a register)
Events                         ``evt_owner_o[NUM_MGR]``, ``evt_reserved_o`` (the previous cycle's
                               owner and "slot reserved", registers; see "Events")
=============================  =================================================================

``hk_sub_arb`` (one per channel):

=============================  =================================================================
Port group                     Ports
=============================  =================================================================
Clock, reset                   ``clk_i``, ``rst_ni``
Requests, one per manager      ``req_valid_i[NUM_MGR]``, ``req_ready_o[NUM_MGR]``,
                               ``req_payload_i[NUM_MGR][PAYLOAD_W]``; ``hold_i[NUM_MGR]`` (section
                               "Hold mask")
Grant, to the subordinate      ``gnt_valid_o``, ``gnt_ready_i``, ``gnt_mgr_o[MGR_IDX_W]``,
port                           ``gnt_payload_o[PAYLOAD_W]``
Configuration                  ``cfg_i[ARB_CFG_W]`` (the subordinate's configuration bus: this
                               unit reads ``QOS_EN`` and ``SEND_LIMIT``); ``slot_owner_i[NUM_MGR]``
                               (``owner_oh_o`` of the port's ``hk_arb_slot``)
Events, to the performance     ``evt_req_o[NUM_MGR]``, ``evt_take_o[NUM_MGR]``, ``evt_lvl1_o``
monitor                        (registers, the previous cycle's values; see "Events")
=============================  =================================================================

The request and grant ports are those of a plain round-robin arbiter. The request crossbar
passes each subordinate's configuration bus, swap request and acknowledge and the events
through (``arb_*`` ports of ``hk_xbar_req``, ``doc/units/xbar.rst``).

Configuration bus (``hk_arb.vh``), per subordinate, driven by registers of ``hk_regs``:

=====================  ==========================  =============================================
Field                  Bits                        Meaning
=====================  ==========================  =============================================
``QOS_EN``             1                           1: AxQOS priority on the second level; 0: all
                                                   requests have equal priority
``FRAME_LEN``          7                           shadow frame length in slots, 0 to
                                                   ``ARB_SLOTS``; 0 disables TDMA
``SLOT_LEN``           8                           shadow slot length in fabric clock cycles,
                                                   minus 1 (1 to 256 cycles)
``SEND_LIMIT``         ``NUM_MGR`` x 12            send limit of each manager in data beats
``SLOT``               ``ARB_SLOTS`` x 4           shadow slot table, the register's slot values:
                                                   0 = unreserved, m + 1 = reserved for manager
                                                   m; a value above ``NUM_MGR`` names no manager
=====================  ==========================  =============================================

``QOS_EN`` and ``SEND_LIMIT`` act directly (they change between grants only, see "Hazards").
``FRAME_LEN``, ``SLOT_LEN`` and ``SLOT`` are the shadow copy; the frame reads them only in the
cycle of a swap.

Frame and slots (first level)
-----------------------------

Notation: L = ``SLOT_LEN + 1`` cycles per slot, S = active ``FRAME_LEN`` slots per frame, the
frame F = S x L fabric clock cycles (at most 64 x 256 = 16,384).

* The frame is a counter of fabric clock cycles. While TDMA is on (active ``FRAME_LEN`` > 0)
  it advances in every cycle, whatever the traffic, the handshakes or the hold masks do: cycle
  c of the frame (0 to F - 1) belongs to slot ``c / L``, counted by a down-counter of the
  slot's remaining cycles and a slot position, so no divide is formed. After cycle L - 1 of
  slot S - 1 the frame wraps to cycle 0 of slot 0.
* The owner of the current slot is a register (``slot_owner_q``, one-hot, zero for an
  unreserved slot or with TDMA off). In the last cycle of a slot, the owner of the next slot is
  read from the active table at the registered next position (an AND-OR mux on a register
  index) and loaded, so the register holds the owner of every cycle's slot in that cycle. No
  grant, request or handshake enters the frame's state.
* One frame serves both address channels of the port: in every cycle the AW arbiter and the AR
  arbiter see the same slot owner. The owner wins on AW when it requests on AW, and on AR when
  it requests on AR; a slot owner that only reads leaves the AW cycles of its slot to the second
  level, and the other way round.
* A grant is decided by the slot of the cycle in which it is first offered: a fresh grant in a
  cycle of a reserved slot whose owner requests goes to the owner (first level); otherwise the
  second level decides it. A grant that is offered and not taken is offered again, unchanged and
  at the same level, until the port takes it (section "Handshakes"), also when its slot ends
  meanwhile. The slot's end never withdraws or splits a grant.
* A burst is never split, and the frame does not wait for data. A burst granted in the last
  cycles of a slot moves its beats afterwards, during the following slots, behind the beats the
  port has already queued; those beats count for the slot that granted the burst. The next
  slot is not shortened, and its owner is not delayed by more than the port's own admission
  (below): on a saturated port the beats in flight at a slot edge are those of earlier grants,
  and the grants that the next slot decides are its own.

Share under saturation. A manager's share is its fraction of the data beats of the grants
decided in a window of whole frames, per channel (R beats of the AR grants, W beats of the AW
grants), and therefore also of the port's beats in total. Conditions:

(a) the port admits requests at its data rate: it takes a new AR (AW) when the data of an
    earlier one completes, as a subordinate port with a bounded request queue does, so that on
    a saturated port one request is taken every P cycles on each channel, the admission period
    (the W-order FIFO paces AW in the same way); P = B for bursts of B beats on a port that
    moves one beat per cycle without a gap between bursts, more with gaps or a narrower port;
(b) every manager has a request at the port whenever the arbiter decides (its outstanding
    limits cover its share of the port's queue); the ID remapper's output register presents the
    manager's next request in the cycle after the previous one is taken
    (``doc/units/remap.rst``);
(c) every burst has B beats.

Then the arbiter decides one fresh grant in the cycle after each handshake, that is once every
P cycles at a fixed phase, and the grant then waits, held, for the next admission. A slot of L
cycles decides exactly L / P grants when L is a multiple of P, and between floor(L / P) and
ceil(L / P) otherwise. With every slot reserved, a manager holding k of the frame's S slots
(the fraction f = k / S of the frame) is granted k x L / P of the F / P grants of every frame:
exactly the fraction f of the grants and, with (c), of the beats. With unreserved slots it
receives f plus its second-level share of the unreserved cycles. Requirement: a manager holding
25% of the frame in slots receives 25% +- 2% of the beats; with L a multiple of P the share
over whole frames is exact, and the target is met with the margin left for the window's ends.

* Window. Counting the beats of the grants decided in n whole frames gives the share exactly.
  Counting the beats that the port transfers in n x F cycles instead moves the share by at most
  the bursts in flight at the two ends of the window (the port's request queue Q and the held
  grant, per channel), by at most 2 x (Q + 1) x B / (n x F). For equal bursts in smartnic-main
  (condition (c): one INCR8 of 8 fabric beats per grant, L = 32 cycles, S = 28 slots, F = 896
  cycles, Q = 2) and n = 50 frames that is 0.11 percentage points.
* Slot length not a multiple of P (also when P is not known exactly, or varies): each visit of
  a slot decides floor(L / P) or ceil(L / P) grants, so the share of a manager with fraction f
  lies within f x (1 - P / L) and f x (1 + P / L). Program L as a multiple of the admission
  period where it is known (the burst length on a port without gaps); otherwise, for 25% +- 2%,
  L must be at least 12.5 x P cycles (100 cycles for INCR8 at one beat per cycle). A slot of
  one burst (L = P) gives the requirement's share only with exact pacing.
* Bursts of different lengths, the longest B_max: the grants decided in a slot visit carry
  between L - B_max + 1 and L + B_max - 1 beats (the port moves one beat per cycle; at each edge
  at most one burst is decided on the other side), so the share lies within
  f x (L - B_max + 1) / L and f x (L + B_max - 1) / L. For 25% +- 2% that needs slots of at
  least 12.5 x (B_max - 1) cycles. The requirement's traffic in smartnic-main is of this kind:
  every manager sends INCR8 bursts of its own width, 2 to 16 fabric beats at a fabric-width
  port (B_max = 16 from M6's 512-bit port). For it, with (a) and (b), the frame meets the
  requirement with slots of at least 188 cycles (for example 256, ``SLOT_LEN`` = 255), not with
  the 32-cycle slots of the equal-burst case above, which rest on condition (c).
* A manager that cannot supply the beats of its slots (its outstanding limit is reached, a
  narrow manager behind the write-burst gate, a downsizer's pace) leaves cycles of its slots
  to the second level; its share is then the share its supply allows, not f. That is outside
  condition (b), not a property of the frame.
* In bringup-min (4 outstanding transactions per manager) condition (b) needs the owner's
  transactions in flight during its slot (the port's queue, the held grant and the responses
  on their way back) to stay below 4; a slot of more than two bursts can exceed that there.

Slot owner's worst-case wait. For manager m, let G_m be the longest run of consecutive frame
cycles, counted cyclically across the frame wrap, that are not in a slot of m (for a manager
with one slot, G_m = F - L), and let H be the most cycles in which the port sees one grant offered,
the cycle in which it takes it included (H = 1 for a port that takes every request in the cycle
it is offered). While TDMA is on and m's request is not held by ``hold_i``, a request of m that
appears in cycle t is taken by cycle t + G_m + 3 x (H - 1), for any H <= L:

* H = 1 (bound t + G_m): no grant is ever held; m's slot starts within G_m cycles, and in each
  of its cycles the owner's request wins, whatever the other managers request and whatever
  AxQOS they send.
* H > 1: a grant of another manager, offered before cycle t, may still be offered for up to
  H - 2 cycles after t. If m's slot ends meanwhile, m's next slot starts within G_m + H - 1
  cycles of t. At the start of that slot a grant decided in the cycles before may be offered
  for up to H - 2 more cycles; m's grant is decided in the cycle after it is taken, still
  inside m's slot (H <= L), and is taken within H - 1 further cycles.

With H > L a held grant can use a whole slot; the bound is then the port's, not the frame's.
The second level gives a manager no such bound in cycles (its bound is in grant sequences, below).

The swap (shadow tables)
------------------------

* Software writes the shadow frame length, slot length and slot table (``doc/registers.rst``)
  and then writes ARB_COMMIT. The register block then raises the swap request of both channels
  and marks the swap pending (ARB_STATUS.PENDING).
* The port's frame (``hk_arb_slot``, one for AW and AR) loads its active frame length, slot
  length and table from the shadow in one cycle, at its next frame boundary, and pulses
  ``swap_ack_o`` in the next cycle; the request crossbar returns that pulse as the acknowledge
  of both channels, so AW and AR change tables at the same frame boundary, in the same cycle.
  The frame swaps once per request: a lock flag keeps it from swapping again until the request
  has fallen.
* A frame boundary is the last cycle of the frame (cycle L - 1 of slot S - 1): the next cycle is
  cycle 0 of slot 0 of the new table. While TDMA is off (active ``FRAME_LEN`` = 0) there is no
  frame and every cycle is a boundary. A swap never restarts a frame in its middle: neither
  traffic nor its absence moves the boundary, and no grant is decided by a mix of two tables.
* The wait is bounded by the frame alone: a swap takes effect at most F cycles (at most 16,384)
  after the request, independent of traffic, and in the next cycle with TDMA off.
* When both channels have acknowledged (in the same cycle), PENDING clears, ARB_STATUS.SWAP_DONE
  is set and, if enabled, the interrupt is raised.
* Traffic is not drained: the swap changes the frame's registers only. A grant waiting for its
  handshake keeps its place and level (candidate case 1), bursts already granted continue, and
  the W-order FIFO is untouched.
* While a swap is pending, the shadow registers and ARB_COMMIT are locked: a write to them is
  ignored and answered with PSLVERR. A commit while a swap is pending therefore has no effect;
  software waits for PENDING = 0 (or SWAP_DONE) before it writes the shadow again.

Priority, round-robin and send limit (second level)
---------------------------------------------------

The second level arbitrates when the current slot is unreserved, TDMA is off, or the slot owner
does not request on this channel.

* Priority: with ``QOS_EN`` = 1 the candidates are the requesters whose AxQOS equals the highest
  AxQOS among the requesters (16 levels, 15 highest). The AxQOS is the request payload's field
  (the manager's AxQOS, or the QoS regulator's elevated value, ``doc/units/qos.rst``). With
  ``QOS_EN`` = 0 every requester is a candidate. Reference: table 6.3 has one fixed priority per
  agent; AxQOS gives the priority per transaction.
* Round-robin: ``hk_rr_pick`` picks one candidate from the arbiter's own pointer
  (``sarb_rr_mask_q``, a thermometer mask), which moves past the manager of every second-level
  grant taken. ``hk_rr_arb`` is not used: its contract forbids a request that disappears before
  its grant, and the candidate set here shrinks between grants by design. First-level
  (slot-owner) grants bypass the pick and leave the pointer where it was, so reserved slots
  cannot shift the round-robin order of the others.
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
256`` beats (``NUM_MGR - 1`` grants with ``SEND_LIMIT`` <= 1), plus the slot-owner grants decided
meanwhile. A requester below the highest requesting AxQOS has no bound from the second level
(strict priority, as AxQOS asks); a manager that needs a bound under higher-priority load is
given a reserved slot, and then has the bound in cycles of "Slot owner's worst-case wait". With
the reset values (TDMA off, ``QOS_EN`` = 0) the bound is ``NUM_MGR - 1`` grants, as for the
round-robin arbiter.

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
A held slot owner does not request, so the cycles of its slot fall to the second level as for
an idle owner; the frame does not stop. The bounds of "Slot owner's worst-case wait" and
"Starvation bound" apply to a manager while it is not held. Its pointer and sequence state are
unchanged by the hold. ``evt_req_o`` reports ``req_valid_i``, the request before the mask.

Bad programming
---------------

Nothing hangs and every value has a defined meaning:

* ``FRAME_LEN`` = 0: TDMA off, no frame, the second level arbitrates every grant. This is the
  reset value; it is not an error.
* ``FRAME_LEN`` > ``ARB_SLOTS``: the swap loads ``FRAME_LEN`` = 0 (TDMA off) and ARB_STATUS.
  BAD_FRAME is set at the commit.
* A slot within the frame whose value is above ``NUM_MGR`` (value m + 1 reserves a slot for
  manager m, so such a value names no manager): that slot is loaded as unreserved (the second
  level uses its cycles) and ARB_STATUS.BAD_SLOT is set at the commit. Slots at or beyond
  ``FRAME_LEN`` are not used and not checked. The loaded entry is {valid, value - 1}: a 4-bit
  compare and decrement per slot, evaluated only in the swap cycle.
* ``SLOT_LEN``: every value is legal (1 to 256 cycles); a slot shorter than the port's
  admission period B decides at most one grant per visit (and some visits none), which the
  share bounds above describe. ``SEND_LIMIT``: every value is legal.
* A frame with no slot reserved for a manager gives it second-level grants only.

Reset values
------------

TDMA off (``FRAME_LEN`` = 0, also in the active copy), ``SLOT_LEN`` = 7 (8 cycles), ``QOS_EN`` =
0, every ``SEND_LIMIT`` = 0, slot table all unreserved. A block that is never programmed
therefore arbitrates every channel as the plain round-robin arbiter with grant hold: one grant
per manager in turn, whatever AxQOS the managers send, so that no manager is starved by strict
priority before software has chosen to enable it. Writing ARB_CTRL.QOS_EN = 1 turns the AxQOS
priority on.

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
``req_ready_o``. AR and AW stay at 3 cycles from the manager port to the subordinate port
(architecture, "Transaction path and latency"); the requirements allow 4 for AR. One grant per
cycle per channel; the hold, pointer and sequence registers update in the cycle of the
handshake, so a new grant can follow in every cycle with the right candidates. The frame adds
no latency: its owner register is valid in every cycle.

Events
------

The event outputs are registers inside the arbiter: each output in cycle t + 1 is the value of
cycle t. The performance monitor and any other observer therefore load only flop outputs, and
nothing outside the arbiter hangs on the request-to-grant path. The counters count each event
one cycle after the arbitration it describes; all arbiter events are delayed alike, so their
combinations below stay those of one cycle.

==================  ============================================================================
Output              Value of the previous cycle
==================  ============================================================================
evt_req_o[m]        manager m requests this channel (``req_valid_i[m]``, before the hold mask)
evt_take_o[m]       manager m's request is taken (``req_ready_o[m]``; one-hot or zero)
evt_lvl1_o          the grant offered was a first-level (slot-owner) grant
evt_owner_o[m]      manager m owns the current slot (``hk_arb_slot``; the same for AW and AR)
evt_reserved_o      the current slot is reserved
==================  ============================================================================

The monitor forms from them, all of one cycle: slot-owner grants taken (take and lvl1),
reserved cycles whose owner does not request (reserved, and no request of the owner),
second-level grants taken in reserved slots (take, not lvl1, reserved) and waiting
manager-cycles (request and not take).

Cycle accounting: the reference document's section 8.2 "Performance of HIBI" counts clock
cycles, reserved clock cycles and clock cycles transmitting data (bus efficiency, its equation
8.1; throughput, equation 8.2). On an address channel a cycle with a request pending is
*reserved*; it is *transferring* when a grant is taken. Because the frame is counted in the
same fabric cycles, a frame of F cycles is exactly F cycles of the counters' accounting: the
cycles of a manager's slots, its own-used, own-unused and other-used cycles add up over whole
frames.

Buffers and state
-----------------

No payload buffer. With ``NUM_MGR`` = N and ``ARB_SLOTS`` = S:

* ``hk_arb_slot``, per subordinate port: active table S x (1 + MGR_IDX_W) bits (datapath,
  loaded only at a swap, no reset; it is read only while the active frame length, which is
  reset, is non-zero), active frame length 7 bits, last position 6, slot length 8, next position
  6, last-slot flag 1, remaining cycles 8, the owner one-hot N, the event copies N + 1, the swap
  lock and acknowledge 2 (all reset).
* ``hk_sub_arb``, per channel: hold flag, level and one-hot N + 2, round-robin pointer N,
  events 2N + 1 (reset); ``hk_arb_limit``: sequence valid 1, owner one-hot N, beat count 13
  (reset).

smartnic-main (S = 64, N = 9 fabric managers, MGR_IDX_W = 4): 320 table bits per port, 8 ports:
2,560 flops of active tables (one table per port, not per channel), plus the 2,048 shadow bits
in the register block. bringup-min (S = 16, N = 3, MGR_IDX_W = 2): 48 table bits per port, 3
ports. (Figures computed from the widths; the synthesized cells are in "Timing and area".)

Table size: smartnic-main has 64 slots, a share step of 1/64 (1.6%) for 8 managers. bringup-min
has 16 slots: with 2 managers a step of 6.25% expresses every split to within the 2% target's
granularity that matters for it (25% is 4 slots, 50% is 8), at a quarter of the flops; the
register map keeps the same layout with 2 slot words instead of 8.

Timing and area
---------------

Requests come from the ID remappers' output registers. The logic on the request-to-grant path:

* AxQOS priority: 8 x 8 pairwise 4-bit compares ``qos[m] >= qos[n]`` in parallel, then for each
  m an AND over n of ``!req[n] || ge[m][n]``: about 5 gate levels, a tree.
* Owner: ``req & slot_owner_i`` and an OR: the owner is a register of the frame, which depends
  on no grant, request or handshake, so the former path from the grant through the slot charge
  into the owner register no longer exists.
* ``hk_rr_pick`` (two parallel priority encoders) on the highest-AxQOS requesters runs in
  parallel with the case decision (held grant, slot owner, continuing sequence: each one-hot,
  without a pick); a 3-way one-hot select follows, then the AND-OR payload mux.
  ``gnt_valid_o`` is the OR of the requests, off the candidate path.
* After the grant: the sequence sums are formed per manager in parallel from registers and
  request payloads; the grant only selects them into the registers; the event registers take
  the grant and ready bits as D inputs only.

``make synth-unit`` figures for ``hk_sub_arb`` and ``hk_arb_slot`` at the smartnic-main
parameters are in the section "Measured" at the end of this page.

Hazards
-------

* Grant stability: see "Handshakes". No state change removes a held grant.
* Configuration changes (``QOS_EN``, ``SEND_LIMIT``) take effect at the next arbitration; a
  sequence running under a limit that is lowered ends at its next grant.
* Swap: once per commit, for AW and AR in the same cycle, at the frame's last cycle or while
  TDMA is off; shadow locked while pending.
* W order: the arbiter decides only which AW is granted when. The W-order FIFO of
  ``hk_xbar_req`` is written in the cycle of each AW handshake, so W data follows AW grant
  order and the W-ordering deadlock rule of the architecture holds for any grant order: its
  argument uses only that grant order is the W-order FIFO order and that each manager presents
  one AW at a time.
* One-hot select: the grant is one-hot or zero in every case, so the payload mux never mixes two
  payloads.

Measured
--------

``make synth-unit`` at the smartnic-main parameters (ASAP7, slow corner, before placement,
500 MHz, the unit SDC's 600 ps input and 600 ps output delay on every port):

* ``SYN_TOP=hk_sub_arb SYN_PARAMS="NUM_MGR 9 MGR_IDX_W 4 PAYLOAD_W 95 LEN_LSB 40 QOS_LSB 61
  ARB_SLOTS 64 ARB_CFG_W 380"``: 2,530 cells, 295.4 um2, 61 flops; worst slack register to
  register +862.7 ps, input to register +377.5 ps, register to output +359.9 ps, input to output
  -125.3 ps (104 failing endpoints, all of them on the combinational request-to-grant path from
  a request payload to ``gnt_payload_o``: about 825 ps of logic against the 700 ps that the unit
  SDC leaves between its input and output delays and the clock uncertainty). In the crossbar
  that path runs from the remapper's output register to the subordinate-port slice in one
  cycle, without the unit SDC's external delays, less the subordinate-index compare and the
  ready OR; the whole-design timing has to confirm it.
* ``SYN_TOP=hk_arb_slot SYN_PARAMS="NUM_MGR 9 MGR_IDX_W 4 ARB_SLOTS 64"``: 2,287 cells, 320.3
  um2, 377 flops (320 of them the active table); worst slack register to register +1,282.4 ps,
  input to register +919.9 ps, register to output +1,185.3 ps, no input-to-output path; no
  failing endpoint.

Per subordinate port of smartnic-main this is 2 x 2,530 + 2,287 = 7,347 cells for the frame and
both channel arbiters, against 2 x 3,801 = 7,602 for the two arbiters with a frame each before.
The event outputs are flops (the 61 above include them), so the performance monitor's capture
adds no load to the request-to-grant path.

Tests (``CONFIGS=bringup_min UNITS=none TESTS="smoke tdma_share tdma_swap arb_prio arb_badprog
arb_hotspot ..." dv/run_tests.sh``, this version): smoke, tdma_share, tdma_swap, arb_prio,
arb_badprog, arb_hotspot, latency, throughput and rand_traffic (seeds 1 to 3) pass. The share
test and its reference model still describe the beat-charged frame, and in bringup-min the test
prints its shares without checking them (its tables have runs of grants that 4 outstanding
transactions cannot saturate). Its printed figures, slots of one burst (L = 8 cycles, the
test's tables): W shares equal the model's in every table (for example 33.33% for 1 of 3
slots); R shares do not (50.67% against the model's 33.33% for 1 of 3 slots, 43.33% for a
manager without a slot against 33.33%), which is the case above of a slot of one burst without
exact pacing. Not run on this version: tdma_share in smartnic-main, the slot owner's
worst-case wait and the same-boundary swap of AW and AR (no test yet).
