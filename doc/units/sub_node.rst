Subordinate node (hk_sub_node) and in-flight tracker (hk_sub_track)
===================================================================

Function
--------

``hk_sub_node`` (``rtl/sub``) is the fabric side of one subordinate port. Requests from the
request crossbar pass, in this order:

::

   request crossbar -> hk_fw -> hk_atomic_eng -> hk_excl_mon -> [tracker point] -> hk_sub_port
   response crossbar <-------------------------------------------------------------+
                                hk_sub_track (beside, observes the tracker point)

* ``hk_fw`` (firewall page): the only register of the node's request path above
  ``hk_sub_port``: an input register on AW and AR, the verdict judged on that register.
* ``hk_atomic_eng`` (atomic engine page), where ``HK_SUB_NATIVE_ATOMIC[s] = 0``.
* ``hk_excl_mon`` (exclusive monitor page), where ``HK_SUB_NATIVE_EXCL[s] = 0`` and
  ``HK_SUB_EXCL_NONE[s] = 0``. Where ``HK_SUB_EXCL_NONE[s] = 1`` the subordinate does not
  support exclusives: there is no monitor, an exclusive access is passed on as a normal access
  (AxLOCK 0 at the port) and gets the subordinate's OKAY, never EXOKAY, as the AMBA AXI
  protocol specification, "Exclusive accesses", requires of a subordinate without exclusive
  support.
* ``hk_sub_port``: register slices and unpacking to AXI (subordinate port page).
* ``hk_sub_track``: the in-flight tracker, one per node (below).

The node's design rule: a local hazard never stalls the port. A hazard holds only the
transactions it concerns: a firewall denial holds its own manager at this subordinate; an
atomic's lock holds the requests that overlap its bytes; an exclusive read waits for the
older writes that overlap it; AXI ordering holds the later requests of the same fabric ID
behind a held one. Every other request passes at one per cycle per channel.

Latency budget
--------------

On AW and AR the node has exactly one register above ``hk_sub_port``: the firewall's input
register. The atomic engine and the exclusive monitor have no AW or AR input register; their
decisions (lock compare, tracker capacity, exclusive checks) are computed from the
firewall's register in parallel with the firewall's verdict and end in ``hk_sub_port``'s
slice input (or in a unit's park register). With full ``hk_sub_port`` slices the AR path at a
synchronous fabric-width port stays at 4 cycles from the manager port's handshake
(architecture specification, "Latency"). W, B and R add no cycle over the previous node.

In-flight tracker
-----------------

Purpose: one record of the transactions in flight below the node's units, shared by the
atomic engine and the exclusive monitor to decide hazards against the *older overlapping*
transactions only. (The firewall keeps per-manager in-flight counts at its own boundary: it
must also count the requests that the engine or the monitor hold between it and the tracker
point; firewall page.)

Tracker point: the request handshake between ``hk_excl_mon``'s ``m_`` side (or the unit above
it, where there is no monitor) and ``hk_sub_port``. Age is the order of acceptance at that
point: every entry is older than every request still above the point. Responses are observed
at the same boundary, from ``hk_sub_port`` upwards.

Entries: ``TRK_RD`` read entries and ``TRK_WR`` write entries (``HK_SUB_TRK_RD`` /
``HK_SUB_TRK_WR``: 32 and 32 in smartnic-main, 8 and 8 in bringup-min). The tracker's size is
the node's acceptance capability: with no free entry of a direction the node presents no
request of that direction to ``hk_sub_port`` (the ``rd_full_o`` / ``wr_full_o`` flags are
registers). 32 INCR8 reads in flight cover 256 beats, which hides about 200 cycles of memory
latency at one beat per cycle (requirements, "Sizing"). Each entry holds:

====================  ===========================================================================
Field                 Meaning
====================  ===========================================================================
valid                 in flight
fid                   fabric ID (``FID_W`` bits)
qpos                  number of older valid entries of the same direction and fabric ID
                      (``clog2(TRK)`` bits): responses of one ID return in order, so the entry
                      with ``qpos = 0`` is the one that the next response of that ID retires
tag                   page tag: the page number ``AxADDR[ADDR_W-1:12]`` folded by XOR into
                      ``TAG_W`` bits (``HK_SUB_TRK_TAG_W``: 12 in smartnic-main, 20 = the whole
                      page number in bringup-min). Two pages with equal tags compare as the same
                      page, so a hazard may be found where there is none, never missed.
first, last           first and last 64-byte line of the burst in its page (6 bits each)
wild                  the burst leaves its 4 KB page (illegal in AXI): overlaps every query
====================  ===========================================================================

Range of a request (allocation and queries alike), from AxADDR, AxLEN, AxSIZE, AxBURST: INCR
from AxADDR aligned to AxSIZE to that plus ``(AxLEN + 1) << AxSIZE`` minus one (wild when it
passes the page's end); WRAP the wrap container; FIXED one transfer. Overlap of two ranges:
equal tags and ``first_a <= last_b`` and ``first_b <= last_a``, or either wild. The granule
is the 64-byte line: requests to different bytes of one line compare as overlapping.

Allocation: at the request handshake at the tracker point, into the lowest free entry of the
direction (priority encoder). The entry is *pending* in the next cycle, in which its ``qpos``
is computed from registers: the number of the other valid entries of that direction with its
fabric ID, minus one if one of them retires in that cycle. At most one read and one write are
allocated per cycle, so at most one entry per direction is pending.

Retirement: a B handshake from ``hk_sub_port`` retires the write entry with the B's ID and
``qpos = 0``; an R handshake with RLAST retires the read entry with the R's ID and
``qpos = 0``; every other valid entry of that ID and direction decrements its ``qpos``. A
pending entry is retired by a response of its ID when no other valid entry has that ID (a
response in the cycle right after the request, possible only with bypassed slices), and is
never decremented (its ``qpos`` is computed net of that cycle's retirement). A
response whose ID has no valid entry (a fault below) retires nothing. The atomic engine's own
read and write pass the tracker point like any request and are tracked like them.

Outputs (all from registers, or from registers and the query inputs through comparators):

==============================  ====================================================================
Port                            Meaning
==============================  ====================================================================
``rd_full_o``, ``wr_full_o``    no free entry of that direction (registered)
``rd_free_o[TRK_RD]``,          one-hot or zero: the entry that retires in this cycle (combinational
``wr_free_o[TRK_WR]``           from the response handshake and the ID compare)
``rd_prev_o[TRK_RD]``           one-hot or zero: the read entry allocated in the previous cycle
                                (a register: the pending flags)
``q_*`` per query port          for the request at the query port's inputs (AxADDR, AxLEN, AxSIZE,
                                AxBURST, fabric ID): ``q_rd_ovl_o`` / ``q_wr_ovl_o``, the valid
                                entries that overlap it; ``q_rd_fid_o`` / ``q_wr_fid_o``, the valid
                                entries with its fabric ID; none of them includes an entry that
                                retires in this cycle
==============================  ====================================================================

Query ports (``hk_sub.vh``): ``HK_TRK_Q_ATOMIC`` wired by the node to the atomic engine's
``s_aw`` request, ``HK_TRK_Q_EXCL_AR`` and ``HK_TRK_Q_EXCL_AW`` to the monitor's ``s_ar`` and
``s_aw`` requests. A unit that needs to wait for older transactions takes a *snapshot*: it
registers the query vector in the cycle it accepts the request, then clears a bit whenever the
tracker's free vector shows that entry retiring, and waits until its snapshot is zero. A
snapshot holds only entries that were valid when it was taken, so it never waits for a
younger transaction, and an entry that is freed and allocated again is not waited for twice.

Timing: a query is a range computation (a shift and a 12-bit add) and ``TRK`` comparators of
``TAG_W + 12`` bits per direction, about 0.6 ns; its users register the result. Retirement is
an ``FID_W``-bit compare per entry on the registered response of ``hk_sub_port``'s slice.

Area budget (smartnic-main parameters, ``make synth-unit``): at most 12,000 cells; the unit's
measured figure is in section "Implementation figures".

Tracker implementation
----------------------

Files: ``hk_sub_range`` (the range of one request), ``hk_sub_track_dir`` (the entries of one
direction: allocation, retirement, queries) and ``hk_sub_track`` (two ``hk_sub_range`` for the
allocations, ``NUM_Q`` for the query ports, one ``hk_sub_track_dir`` per direction).

Ports of ``hk_sub_track`` (parameters ``FID_W``, ``ADDR_W``, ``TRK_RD``, ``TRK_WR``,
``TAG_W``, ``NUM_Q``; query port q at ``[q*width +: width]`` of a packed vector):

==============================================  ====================================================
Port                                            Meaning
==============================================  ====================================================
``clk_i``, ``rst_ni``                           fabric clock, asynchronous reset (active low)
``ar_hs_i``, ``ar_fid_i``                       AR handshake at the tracker point, its fabric ID
``ar_addr_i``, ``ar_len_i``                     its ARADDR, ARLEN
``ar_size_i``, ``ar_burst_i``                   its ARSIZE, ARBURST
``aw_hs_i``, ``aw_fid_i``                       AW handshake at the tracker point, its fabric ID
``aw_addr_i``, ``aw_len_i``                     its AWADDR, AWLEN
``aw_size_i``, ``aw_burst_i``                   its AWSIZE, AWBURST
``r_hs_i``, ``r_last_i``, ``r_id_i``            R handshake at the tracker point, RLAST, RID
``b_hs_i``, ``b_id_i``                          B handshake at the tracker point, BID
``rd_full_o``, ``wr_full_o``                    no free entry of that direction (registers)
``rd_free_o[TRK_RD]``, ``wr_free_o[TRK_WR]``    the entry that retires in this cycle
``rd_prev_o[TRK_RD]``                           the read entry allocated in the previous cycle
``q_addr_i[NUM_Q*ADDR_W]``                      per query port: AxADDR
``q_len_i[NUM_Q*8]``, ``q_size_i[NUM_Q*3]``     per query port: AxLEN, AxSIZE
``q_burst_i[NUM_Q*2]``                          per query port: AxBURST
``q_fid_i[NUM_Q*FID_W]``                        per query port: fabric ID
``q_rd_ovl_o[NUM_Q*TRK_RD]``                    the valid read entries that overlap the query
``q_wr_ovl_o[NUM_Q*TRK_WR]``                    the valid write entries that overlap the query
``q_rd_fid_o[NUM_Q*TRK_RD]``                    the valid read entries with the query's ID
``q_wr_fid_o[NUM_Q*TRK_WR]``                    the valid write entries with the query's ID
==============================================  ====================================================

Elaboration checks: ``FID_W`` 1..32, ``ADDR_W`` 13..64, ``TRK_RD`` and ``TRK_WR`` 2..32,
``TAG_W`` 1..``ADDR_W - 12``, ``NUM_Q`` at least 1.

Pipeline. The tracker has no register on the request path and adds no cycle: an allocation
writes its entry at the clock edge that ends the handshake, so the entry is valid, and seen by
the queries, from the next cycle. A user that takes a snapshot in the cycle in which an older
request of the direction it waits for passes the tracker point does not see that request's
entry; the take rules of the ordering section below keep such a request from being older (the
atomic engine takes only while its ``m_aw`` shows no request; a read and a write in flight at
the same time are unordered in AXI).

* Allocation: the lowest free entry is the lowest set bit of the inverted valid vector
  (``x & (~x + 1)``), computed from registers only. The request handshake is the latest signal
  of the node's request path (the firewall's register, the engine's lock compare, the
  monitor's pass-or-park choice), so it reaches only the entry's valid flag, its pending flag
  and the last select of the full flag: the request's ID, tag, lines and wild flag are written
  into the selected free entry in every cycle in which one is free (enable: the one-hot select,
  from registers), and the allocation's ID into the pending-ID register; an entry so written
  without a handshake stays invalid and is not read. In the next cycle the pending entry's
  ``qpos`` is the population count, a balanced adder tree of ``clog2(TRK)`` levels, of the
  valid, not pending entries whose ID equals that registered ID, less one when the entry that
  retires in the same cycle is one of them (an AND of the one-hot free vector with those
  compares, then a decrement selected by it). The count works from registers only.
* Full flags: ``full`` is registered: with the handshake, every entry kept or selected
  (``&(keep | select)``), without it every entry kept (``&keep``), where *keep* is valid and
  not retiring in this cycle; both ANDs are computed before the handshake, which selects one.
  An entry that retires in a cycle is free for an allocation from the next cycle; a node with
  all entries in use therefore accepts a request one cycle after a retirement, and a node below
  capacity accepts one request per cycle and direction.
* Retirement: per entry, ``valid``, an ``FID_W``-bit equality of the entry's ID with the
  response's ID, and ``qpos = 0``; the handshake (``r_hs_i && r_last_i``, ``b_hs_i``) is the
  last AND. The response's valid, ID and RLAST come from ``hk_sub_port``'s B and R slice
  registers (full mode) and the entries are registers, so the only late input is the response
  crossbar's ready inside the handshake. The other valid entries of that ID decrement
  ``qpos``.
* Queries: ``hk_sub_range`` (a shift of AxLEN by AxSIZE, a 16-bit add of the page offset and
  the span, the tag's XOR fold), then per entry a ``TAG_W``-bit equality, two 6-bit magnitude
  compares and an ``FID_W``-bit equality, and last the AND with ``valid`` and not retiring.
  The free vector, with the response crossbar's ready in it, enters only that last AND.

Timing argument: every path through the tracker starts at a register or at a query or
allocation input and has no loop through the node's handshakes other than the ready inside
the response handshake, which enters only the last AND of the free vector. The query path
is the longest (range, fanout to every entry, compare, AND); it ends in the users' snapshot
registers. The pending entry's count (registered ID, compares, count tree, decrement) and the
retirement path (registered response ID, compare, handshake AND) end in the entries' ``qpos``
and ``valid`` registers. Section "Implementation figures" gives the measured slack of each group; the query
path measured 0.97 ns at smartnic-main parameters, more than the 0.6 ns estimated above.

Reset: ``valid``, ``qpos``, the pending flags and the full flags are reset; an entry's ID, tag,
lines and wild flag are datapath registers written while the entry is the selected free entry
(enable: the one-hot select) and read only while the entry is valid; the pending ID register is
written in every cycle with a free entry and read only while an entry is pending.

Query outputs read by the node: at the atomic port the overlapping read and write entries, at
the exclusive read port the overlapping write entries and the read entries of its fabric ID, at
the exclusive write port the write entries of its fabric ID; 5 of the 12 vectors
(``hk_sub.vh``: ``HK_TRK_Q_RD_OVL``, ``HK_TRK_Q_WR_OVL``, ``HK_TRK_Q_RD_FID``,
``HK_TRK_Q_WR_FID``). The node leaves the other 7 unconnected and synthesis removes their
comparators. The tracker's parameters ``Q_RD_OVL``, ``Q_WR_OVL``, ``Q_RD_FID``, ``Q_WR_FID``
(bit q for query port q; default: all built) tie the vectors not built to zero, so that the
unit synthesized alone with the node's masks has the node's comparators; the tracker's checker
sees the full unit with the defaults.

Ordering rules of the node
--------------------------

* Atomic engine (atomic engine page). Because no unit above the engine reorders requests,
  every request that reaches the engine is younger than every atomic already in a slot. An
  atomic is taken into a free slot only while the engine's ``m_aw`` shows no request
  presented and not accepted, so every older write has passed the tracker point. Its
  snapshot is the overlapping read and write entries at the take, and the reads parked in the
  exclusive monitor at the take whose range overlaps the atomic: they passed the engine before
  the atomic and are older, but the tracker point is below the monitor. The monitor shows its
  parked reads and their ranges (registers) and the one forwarded in each cycle; when a read of
  the snapshot is forwarded, the tracker's allocation vector gives its entry, which replaces
  the park bit. Its read is issued when the snapshot is zero. Its lock (the container's bytes) holds every later request that overlaps
  it, from the take until the write's B: a held read is parked in the engine so that later
  reads pass; a held write is kept at the head of AW (its W data cannot be passed by another
  burst's without a buffer; the unit page states the rule it builds). A request with the same
  fabric ID as a parked or held one waits behind it (AXI orders one ID's transactions).
* Exclusive monitor (exclusive monitor page). An exclusive read takes the snapshot of the
  overlapping write entries when it arrives; it is parked until the snapshot is zero, then
  forwarded, and arms its monitor at that forward. Later reads pass it, except those with its
  fabric ID. No AW is held for it. A failing exclusive write is not forwarded: its W beats are
  drained and its B (OKAY) is answered by the monitor after the older write entries with its
  fabric ID have retired (its ``q_wr_fid`` snapshot); B responses of that ID from below pass
  while that snapshot is not zero and wait while the answer is due.
* Firewall (firewall page). A denial holds its manager at this subordinate: the firewall's
  hold mask removes that manager's requests from this subordinate's arbiter until the
  denial's response has been taken; requests of that manager already past the arbiter queue
  behind the denial. The DECERR response waits for that manager's older transactions below
  the firewall (per-manager counters) and is merged into B and R while other managers'
  responses flow.

Deadlock freedom: every wait is for a transaction that is older and below the waiting point
(a snapshot) or for an atomic that is older (a lock). An entry in the tracker retires without
any dependence on a request above the tracker point: its W beats are ahead of every later
burst's in the node's W order (no unit reorders AWs of pass-through writes), and its response
drains into the space that the manager nodes reserved at issue (architecture specification,
"Ordering rules"). So the wait-for relation points from younger to older and has no cycle.

Ports of hk_sub_node beyond the previous node
---------------------------------------------

===========================  ====================================================================
Port                         Meaning
===========================  ====================================================================
``fw_hold_aw_o[NUM_MGR]``,   the firewall's hold masks, one bit per fabric manager (registered):
``fw_hold_ar_o[NUM_MGR]``    the request crossbar's arbiter of this subordinate grants no AW / AR
                             of a manager whose bit is set
``excl_clr_o[NUM_MGR]``      one-cycle pulse: an armed monitor of that fabric manager was cleared
                             by a write of another manager (an event for wait-for-event loops;
                             ORed over the subordinates at the top level into
                             ``top_excl_evt_o``)
===========================  ====================================================================

Parameters added: ``TRK_RD``, ``TRK_WR``, ``TRK_TAG_W`` (tracker), ``ATOMIC_SLOTS``
(``HK_ATOMIC_SLOTS``: 4 in smartnic-main, 2 in bringup-min), ``EXCL_NONE`` (0 or 1),
``FW_RESET_ALLOW`` (``HK_FW_RESET_ALLOW``: 1 = the firewall's reset table allows everything,
0 = it denies everything until the first commit; 1 in both shipped configurations).

Area budgets per unit
---------------------

Per instance at smartnic-main parameters, measured with ``make synth-unit``; each unit page
states its measured cells beside its budget, and a unit over budget is in the known-issues
list with its figure.

=========================  =========
Unit                       Budget
=========================  =========
``hk_sub_track``           12,000
``hk_atomic_eng``          25,000
``hk_excl_mon``            12,000
``hk_fw``                  15,000
``hk_sub_node`` (whole)    70,000
=========================  =========

Bringup-min: the three ``hk_sub_node`` together at most 30,000 cells (each node's figure is
stated in section "Implementation figures").
Implementation figures
----------------------

Whole node, smartnic-main parameters (a DDR-channel node: atomic engine with 4 slots, exclusive
monitor with 8 monitors, 16 firewall regions, 32 + 32 tracker entries, full slices), measured
with ``make synth-unit SYN_TOP=hk_sub_node SYN_CFG=smartnic_main SYN_PARAMS="FID_W 9 MGR_IDX_W 4
NUM_MGR 9 RID_W 4 MGR_ID_W 8 ADDR_W 40 DATA_W 256 USER_W 8 SLICE 31 NATIVE_EXCL 0 NATIVE_ATOMIC 0
EXCL_MONITORS 8 FW_REGIONS 16 OUT_MAX 258 TRK_RD 32 TRK_WR 32 TRK_TAG_W 12 ATOMIC_SLOTS 4
EXCL_NONE 0 FW_MGR_OUT_MAX 32 FW_W_DEPTH 8 FW_RESET_ALLOW 1"`` (ASAP7, WC corner, 2.0 ns clock,
600 ps input and output delays and 100 ps uncertainty of the unit constraints, static timing
before placement). Paths inside the node by class: the ``HK_STA`` lines of the target; by the
units they cross: the worst path to each named group of register D pins (or output ports), from
an OpenROAD ``find_timing_paths -to`` query on the same netlist and constraints (the query's
script is not part of the repository).

==========================================================  =========================================
Figure                                                      smartnic-main
==========================================================  =========================================
cells                                                       78,512 (budget 70,000: over by 8,512)
area (um2)                                                  10,945
flops                                                       11,465
worst slack, register to register                           +177.7 ps: an atomic slot's read request
                                                            (its AX register) through the engine's
                                                            ``m_ar`` choice, the monitor's park
                                                            decision and the tracker's same-ID read
                                                            query into a park entry's count
worst slack, input to register                              +160.3 ps: ``r_ready_i`` through the R
                                                            handshake into a park entry's count
worst slack, register to output                             +421.8 ps (``b_id_o``, the firewall's
                                                            B merge)
input to output                                             none
failing endpoints                                           0
request path into the tracker's read full flag              +405.8 ps (the firewall's AW register
                                                            through the engine's AW lock compare
                                                            and the monitor's decision into the
                                                            withheld exclusive forward)
request path into the tracker's write full flag             +586.6 ps
request path into the tracker's read entries                +312.6 ps (a slot's AX register into an
                                                            entry's line range)
request path into the tracker's write entries               +466.5 ps
request path into the atomic slots' snapshots               +472.9 ps
request path into the monitor's event registers             +426.7 ps
request path into ``hk_sub_port``'s AR slice                +379.2 ps
R path, ``hk_sub_port``'s R slice to ``r_payload_o``        +583.6 ps
``axi_rvalid_i`` into ``hk_sub_port``'s R slice             +1,021.9 ps
==========================================================  =========================================

The request handshake at the tracker point is the latest signal of the node's request path
(the firewall's register, the engine's lock compare, the monitor's pass-or-park choice and its
exclusive write's decision). It reaches the tracker's valid and pending flags and the last
select of its full flags, the monitor's park and arm state, and one move flag per atomic slot;
no entry field, snapshot bit or payload select waits for it (section "Tracker
implementation"; atomic engine page, "Read-modify-write sequence"; exclusive monitor page,
"Timing").

The R path meets 500 MHz with the R register where it is (``hk_sub_port``'s R slice): from the
slice register through the monitor, the engine and the firewall to the node's output it leaves
the response crossbar's 9:1 select and the reorder buffer's input slice the 600 ps of the unit
constraints plus 583.6 ps of slack; no register is moved. The node has no path from an input to
an output.

Bringup-min (``make synth-unit SYN_TOP=hk_sub_node SYN_CFG=bringup_min SYN_PARAMS="FID_W 5
MGR_IDX_W 2 NUM_MGR 3 RID_W 2 MGR_ID_W 4 ADDR_W 32 DATA_W 64 USER_W 2 SLICE 31 NATIVE_EXCL 0
NATIVE_ATOMIC 0 EXCL_MONITORS 2 FW_REGIONS 4 OUT_MAX 10 TRK_RD 8 TRK_WR 8 TRK_TAG_W 20
ATOMIC_SLOTS 2 EXCL_NONE 0 FW_MGR_OUT_MAX 4 FW_W_DEPTH 4 FW_RESET_ALLOW 1"``): 32,115 cells,
4,448 um2, 4,681 flops per node; the three nodes of bringup-min (identical parameters: every
subordinate gets the engine and the monitor, the fabric width is 64 bits at each) 96,345 cells
against the budget of 30,000 for the three; worst slack register to register +466.8 ps (into a
park entry's count), input to register +461.6 ps, register to output +713.1 ps, no failing
endpoint, no input-to-output path; the request path into the tracker's read full flag +571.1 ps,
write full flag +634.4 ps, the slots' snapshots +607.6 ps; R path +752.3 ps. The laid-out
figures of the three nodes are in the README ("Layout").

``hk_sub_track`` alone (all 12 query vectors built), measured with ``make synth-unit
SYN_TOP=hk_sub_track SYN_CFG=smartnic_main SYN_PARAMS="FID_W 9 ADDR_W 40 TRK_RD 32 TRK_WR 32
TAG_W 12 NUM_Q 3"`` (ASAP7, WC corner, 2.0 ns clock; the unit constraints put 30% of the period
on every input and output, so a path from a query input to a query output has 0.8 ns; timing
before placement): 22,677 cells, 3,228 um2, 2,644 flops; worst slack register to register
+670.0 ps (the pending ID's compare and count into ``qpos``), input to register +200.1 ps,
register to output +530.8 ps, input to output (query) -286.3 ps at 228 endpoints. The unit alone
with the node's masks (section "Tracker implementation") was not measured. Bringup-min
(``FID_W 5 ADDR_W 32 TRK_RD 8 TRK_WR 8 TAG_W 20 NUM_Q 3``) was measured only on an earlier
structure (before the count change): 6,376 cells, query input to output +79 ps.

Budget: 12,000 cells at smartnic-main. **The measured 22,677 cells miss it by 10,677.** The
query compares dominate: 3 ports, 2 directions and 32 entries make 192 sets of a 12-bit tag
equality, two 6-bit line compares and a 9-bit ID equality, beside the flops and the buffers of
the query inputs' fanout. The node reads 5 of the 12 vectors.

Timing: the one failing group at smartnic-main is input to output, the query outputs against
the unit constraint's 0.8 ns: the query range (shift and 16-bit add), the fanout of the query's
lines to 64 entries, a 6-bit compare and the final AND. In the node the query inputs leave a
register (the firewall's input register, or the engine's output) and the outputs end in the
users' snapshot registers within the 2.0 ns cycle; the node's own figures above decide it.

