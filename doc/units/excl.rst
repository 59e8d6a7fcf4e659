Exclusive monitor (hk_excl_mon)
===============================

Function
--------

``hk_excl_mon`` (``rtl/excl``: ``hk_excl_mon``, ``hk_excl_mons``, ``hk_excl_clr``,
``hk_excl_wrec``) gives
exclusive-access support to a subordinate that has no exclusive monitor of its own
(``HK_SUB_NATIVE_EXCL[s] = 0``) and that supports exclusives (``HK_SUB_EXCL_NONE[s] = 0``;
where it is 1 the node has no monitor, subordinate node page). It sits in the subordinate node
on the fabric clock and at the fabric width, between the atomic engine (or the firewall, where
the subordinate has native atomics) and the tracker point above ``hk_sub_port`` (subordinate
node page, "Function"). It sees every write to the subordinate, including each piece of a write
that a width converter on a manager port has split and the atomic engine's read-modify-write
writes.

Modules:

==================  ==========================================================================
Module              Job
==================  ==========================================================================
``hk_excl_mon``     the unit: AR park or pass, the park's forward and next state, the R beats'
                    EXOKAY, the exclusive write's decision register and act, the W drop, the
                    park state shown to the atomic engine
``hk_excl_mons``    the monitors: availability per park entry, the exclusive write's check
                    (pair, start, span, liveness rule), arming and replacement, ages, failed
                    flags and join order, claims, the monitors' events
``hk_excl_clr``     the clear pipeline of forwarded writes (below)
``hk_excl_wrec``    the exclusive-write records, the hold of a failing write's B and the B
                    merge (below)
==================  ==========================================================================

It follows the AMBA AXI protocol specification, "Exclusive accesses":

* A legal exclusive read (ARLOCK = 1) arms the monitor of its ``{manager index, manager ID}``
  with its address and size and gets EXOKAY in place of OKAY on its R beats.
* An exclusive write (AWLOCK = 1) is performed, and gets EXOKAY, only if the monitor of its
  ``{manager index, manager ID}`` is still armed with the same start address and number of
  bytes (and the liveness rule below does not make it fail). Otherwise it is not performed: it
  is not forwarded, its W beats are drained, and the unit answers its B with OKAY.
* Every forwarded write clears each monitor whose byte range it overlaps; a successful exclusive
  write clears its own monitor too. A monitor may also be lost by replacement (the AXI
  specification lets a monitor be lost at any time; the manager retries its sequence).

Every AW and AR leaves with AxLOCK = 0: the subordinate sees normal accesses.

The node's design rule holds here: a local hazard never stalls the port. An exclusive read waits
only for the older writes that overlap it (in a park buffer, while later reads pass it); no AW
waits for it. An exclusive write waits only for the clears of the writes forwarded in the two
cycles before it. Per-ID order holds the later reads of an exclusive read's fabric ID behind it.

Ports
-----

The stream ports of the subordinate-side units (architecture specification, "Unit
interfaces"), packed as in ``rtl/include/hk_fabric.vh``, and the tracker's query results and
free vectors (subordinate node page, "In-flight tracker"):

======================  ===========================================================================
Group                   Ports
======================  ===========================================================================
Clock, reset            ``clk_i``, ``rst_ni``
Upstream AW             ``s_aw_valid_i, s_aw_ready_o, s_aw_id_i[FID_W], s_aw_payload_i[HK_AX_W]``
Upstream W              ``s_w_valid_i, s_w_ready_o, s_w_payload_i[HK_W_W]``
Upstream B              ``s_b_valid_o, s_b_ready_i, s_b_id_o[FID_W], s_b_resp_o[2]``
Upstream AR             ``s_ar_valid_i, s_ar_ready_o, s_ar_id_i[FID_W], s_ar_payload_i[HK_AX_W]``
Upstream R              ``s_r_valid_o, s_r_ready_i, s_r_id_o[FID_W], s_r_payload_o[HK_R_W]``
Downstream AW, W, B,    ``m_*``, as upstream with the directions reversed (towards the tracker
AR, R                   point and ``hk_sub_port``)
Tracker                 ``trk_ar_wr_ovl_i[TRK_WR]``: valid write entries overlapping the read at
                        ``s_ar`` (query ``HK_TRK_Q_EXCL_AR``); ``trk_ar_rd_fid_i[TRK_RD]``: valid
                        read entries with its fabric ID (same query);
                        ``trk_aw_wr_fid_i[TRK_WR]``: valid write entries with the fabric ID of the
                        write at ``s_aw`` (query ``HK_TRK_Q_EXCL_AW``); ``trk_wr_free_i[TRK_WR]``:
                        the write entries retiring in this cycle
Park (to the atomic     ``pk_wait_o[PARK]``: park entries holding a read not yet forwarded
engine)                 (registers); ``pk_fwd_o[PARK]``: the entry forwarded in this cycle (its
                        ``m_ar`` handshake); per entry its read's page ``pk_page_o``
                        (``ADDR_W - 12`` bits), first and last byte offsets in the page
                        ``pk_lo_o``, ``pk_hi_o`` (12 bits each) and ``pk_wild_o`` (the range
                        leaves the page), registered when the read is parked (atomic engine
                        page, "Address-range hazard lock": the engine orders an atomic after
                        the overlapping reads parked here)
Event                   ``clr_evt_o[NUM_MGR]``: one-cycle pulse per fabric manager (below)
======================  ===========================================================================

The node wires the tracker ports; until the tracker is connected they are tied to zero, and then
the waits that depend on it (older overlapping writes, same-ID responses) are not made.

IDs: the fabric ID is ``{manager index (MGR_IDX_W), write-table bit, rid (RID_W)}``; the manager
ID is the AX payload's ``HK_AX_MID`` field. A read and a write of one manager ID carry different
rids, so monitors are matched on ``{manager index, manager ID}`` (a *pair*), never on the fabric
ID.

Parameters
----------

=================  ===========================================  ==============  ============
Parameter          Meaning                                      smartnic-main   bringup-min
=================  ===========================================  ==============  ============
``FID_W``          fabric ID width, ``MGR_IDX_W + 1 + RID_W``   9               5
``MGR_IDX_W``      manager index width                          4               2
``RID_W``          remapped ID width                            4               2
``MGR_ID_W``       manager ID width                             8               4
``NUM_MGR``        fabric managers (``clr_evt_o`` width)        9               3
``ADDR_W``         address width                                40              32
``DATA_W``         fabric data width                            256             64
``USER_W``         AxUSER width                                 8               2
``NUM_MON``        monitors (``HK_EXCL_MONITORS``)              8               2
``TRK_RD``,        tracker entries (``HK_SUB_TRK_RD``,          32, 32          8, 8
``TRK_WR``         ``HK_SUB_TRK_WR``)
``PARK``           park buffer entries (AR side)                4               4
``XW_MAX``         exclusive writes awaiting their B            8               4
``WQ_DEPTH``       W-order FIFO entries                         8               8
``PROT``           replacement protection, cycles               512             512
``HOLD``           liveness priority hold, cycles               512             512
``R_REG``          1 = R output register (``hk_reg_slice``      0 (node)        0 (node)
                   full), 0 = wires
=================  ===========================================  ==============  ============

The ID widths in the table are those of the configurations' fabric (``HK_FID_W``,
``HK_MGR_IDX_W``, ``HK_RID_W``, ``HK_MGR_ID_W``). Defaults: ``NUM_MON`` 2, ``TRK_RD`` and
``TRK_WR`` 8, ``PARK`` 4, ``XW_MAX`` 4, ``WQ_DEPTH`` 8, ``PROT`` and ``HOLD`` 512, ``R_REG`` 0.
The node sets ``XW_MAX`` to ``NUM_MON``, at least 4 and at most 16: a record for each pair that
the monitors hold, so that the liveness rule's hold of failing writes' Bs never runs out of
records while the competing pairs fit in the monitors.
``PROT`` and ``HOLD`` are chosen above the time from an exclusive read's forward to its pair's
exclusive write at a subordinate that answers reads 200 cycles after AR (requirements,
"Sizing").

Checks at elaboration (``ERROR: hk_excl_mon: ...`` and ``$finish``): ``FID_W = MGR_IDX_W + 1 +
RID_W``; ``MGR_IDX_W``, ``RID_W`` at least 1; ``MGR_ID_W`` 1..32; ``ADDR_W`` 16..64; ``DATA_W``
a power of two, 32..1024; ``USER_W`` 1..64; ``NUM_MGR`` 1..``2^MGR_IDX_W``; ``NUM_MON`` 1..64;
``TRK_RD``, ``TRK_WR`` 1..64; ``PARK``, ``XW_MAX`` 1..16; ``WQ_DEPTH`` at least 1; ``PROT`` and
``HOLD`` 1..65535; ``R_REG`` 0 or 1.

Monitor state
-------------

``NUM_MON`` monitors, registers compared in parallel:

==========  ===========  ========================================================================
Field       Bits         Meaning
==========  ===========  ========================================================================
valid       1            armed; reset to 0
rec         1            holds a pair's record (set at the first arm, kept when the monitor is
                         cleared); reset to 0
mgr, mid    MGR_IDX_W,   the pair
            MGR_ID_W
start       ADDR_W       first byte address (aligned to the number of bytes)
span        7            number of bytes minus 1 (0..127)
age         AGE_W        32-cycle ticks since the last arm (a free-running prescaler), saturating
                         at ``max(PROT_T, HOLD_T)``, ``PROT_T = ceil(PROT / 32) + 1``,
                         ``HOLD_T = ceil(HOLD / 32) + 1``: 5 bits at the defaults
failed      1            the pair has failed an exclusive write since its last successful one
                         and has not left the failed pairs (liveness rule); reset to 0
tried       1            an exclusive write of the pair has acted since the monitor's last arm;
                         reset to 0
==========  ===========  ========================================================================

Beside the monitors, the *join order* of the failed pairs: one bit for each two monitors ``i <
j`` (``NUM_MON * (NUM_MON - 1) / 2`` bits), set when the pair of ``i`` joined the failed pairs
before the pair of ``j`` (liveness rule); reset to 0.

The monitored byte range is ``[start, start | span]``. No two monitors with rec = 1 hold the
same pair. A monitor is *protected* while its age is below ``PROT_T`` and *young* while its age
is below ``HOLD_T``: from its arm, at least ``PROT`` (``HOLD``) cycles and fewer than ``PROT +
64`` (``HOLD + 64``) cycles.

Rules for an exclusive access
-----------------------------

An access with AxLOCK = 1 is *legal* when (AMBA AXI protocol specification, "Exclusive
accesses"): the number of bytes ``(AxLEN + 1) * 2^AxSIZE`` is a power of two up to 128, the
burst length ``AxLEN + 1`` is 1, 2, 4, 8 or 16, the address is aligned to the number of bytes,
and the burst is not FIXED with more than one beat. An exclusive read that is not legal is a
normal read (its R beats pass unchanged: OKAY tells the manager that the exclusive failed). An
exclusive write that is not legal fails.

Exclusive read
--------------

A legal exclusive read is taken from ``s_ar`` into a free park entry (``PARK`` entries) in the
cycle it is presented; with no free entry it waits at ``s_ar``. In that cycle (its *order
point*) the entry registers the snapshots ``trk_ar_wr_ovl_i`` (the older writes that overlap
it), whose bits are cleared when the tracker's free vector shows that entry retiring, and a
count of the read bursts of its fabric ID that return before its own: the read entries of its
fabric ID in the tracker (``trk_ar_rd_fid_i``) plus the parked, not yet forwarded entries with
its fabric ID (they are forwarded before it). The count decreases by one with each RLAST of its
fabric ID taken on ``m_r`` while it is not zero.

It is forwarded on ``m_ar`` (its *forward*) when all of these hold:

* its write snapshot is zero: every older overlapping write has had its B;
* no older park entry with its fabric ID is still parked (AXI per-ID order);
* a monitor can be armed for it (below);
* no exclusive write is being decided or presented (see "Exclusive write").

Parked entries that may be forwarded are chosen round-robin, and a parked entry is forwarded
before a read that arrives at ``s_ar`` in the same cycle. A presented request on ``m_ar`` stays
presented until taken.

Later reads pass a parked one, except those with the fabric ID of a parked, not yet forwarded
entry: such a read is parked too (with a zero write snapshot) and forwarded after it. Every
other read passes from ``s_ar`` to ``m_ar`` combinationally. No AW is held for an exclusive read.

At its forward the read arms a monitor, chosen in this order:

1. the monitor whose record holds the read's pair (re-arm);
2. otherwise the lowest-numbered monitor that is not armed and holds no record, else the
   lowest-numbered one that is not armed;
3. otherwise *replacement*: the first monitor at or after the replacement pointer (wrapping)
   that is not protected; the pointer then moves past it. A monitor armed less than ``PROT``
   cycles ago is never replaced. If every monitor is armed, protected and held by
   another pair, the read stays parked (at most ``PROT`` cycles after the youngest arm).

Arming sets start, span, the pair, age 0, rec, and tried to 0; failed is kept on a re-arm
whose monitor has tried = 1, and set to 0 otherwise (a pair that reads again without an
exclusive write in between leaves the failed pairs, liveness rule). The monitor is armed *unless a write ordered after the read's order point overlapped
it while it was parked*: then the monitor is set as not armed (its record is still written),
and the pair's exclusive write fails.

Replacement protection: because a monitor is protected for at least ``PROT`` cycles after its
arm, a pair
whose exclusive write reaches the unit within ``PROT`` cycles of its read's forward never loses
its monitor by replacement, however many pairs compete; more pairs than monitors therefore
cannot livelock each other by replacing each other's monitors; the excess reads wait in the park
(or at ``s_ar`` once the park is full).

Its R beats are recognized by the fabric ID and the per-ID order of responses: once it is
forwarded and its count is zero, the next burst of its fabric ID on ``m_r`` is its own.
On those beats:

* OKAY becomes EXOKAY; data, RLAST and ID pass unchanged;
* SLVERR and DECERR pass unchanged, and the monitor that the read armed is cleared (an error
  does not leave a monitor armed).

The park entry of an exclusive read is freed by its RLAST; an entry of a normal read at its
forward.

Exclusive write
---------------

An exclusive write (legal or not) at ``s_aw`` is decided in the first cycle in which no write's
clear is pending (none was forwarded in the two cycles before), no exclusive read is
presented on ``m_ar`` and not taken, and no read with ARLOCK = 1 at ``s_ar`` finds a free park
entry. The decision is registered; in
the next cycle the write acts on it, and until then no exclusive read is forwarded and no read
with ARLOCK = 1 is taken from ``s_ar`` (so a decision sees every exclusive read parked before the
write is ordered). No decision
is taken in the cycle after an exclusive write acted, so that a waiting exclusive read is
forwarded between back-to-back exclusive writes. Its *order
point* is its forward (pass) or its acceptance (fail), the cycle after the decision; between
them the monitor state does not change except by an error beat of an exclusive read.

* *Pass*: the write is legal, the monitor holding its pair is armed with its start address and
  its number of bytes minus 1 as span, and the liveness rule does not apply. The write is
  forwarded on ``m_aw`` (AWLOCK 0); its W beats pass unchanged; its clear (below) clears every
  monitor it overlaps, its own too; its pair is no longer failed. Its B: OKAY becomes EXOKAY;
  EXOKAY, SLVERR and DECERR pass unchanged. Its record counts the write entries of its fabric
  ID in the tracker at its forward (``trk_aw_wr_fid_i``); each B of that fabric ID from below
  decreases the count while it is not zero, and the first B of its fabric ID with the count at
  zero is its own.
* *Fail*: otherwise. The write is not forwarded: it is accepted on ``s_aw`` (no ``m_aw``), its W
  beats are accepted in W order and dropped, and it clears no monitor. If a monitor holds its
  pair and is armed, and the write is not legal or its start or span differs from the monitor's,
  the pair leaves the failed pairs (it is no longer failed; liveness rule). Otherwise, if a
  monitor holds its pair and the pair has not failed, the pair becomes failed and joins the
  failed pairs. Its record counts, like a passing
  one's, the write entries of its fabric ID in the tracker at its acceptance, and keeps the
  claims ahead of it at its decision (liveness rule). Its B is OKAY,
  made by the unit when all of these hold: its W beats have been drained (WLAST taken), its
  count is zero, every failing exclusive write of its fabric ID accepted before it has had
  its B, and its hold has ended. The hold ends when none of the claims it keeps still lasts (a
  claim drops out of the record in the first cycle it does not last), when its cap is reached
  (the third boundary of the hold epoch after its acceptance; the epoch is ``32 * HOLD_T``
  cycles, so the cap comes at least ``2 * HOLD + 64`` and fewer than ``3 * HOLD + 192`` cycles
  after the acceptance), when a B from below with its fabric ID waits for it (the record is
  *released*, registered), or while every record is in use. It is merged into the B stream in
  per-ID order: a B from below with that fabric ID passes while the failing write's count is
  not zero (it answers an older write) and waits once the count is zero and no older failing
  write of the ID awaits its B (it answers a younger write). Such a B waits two cycles at most:
  in its first cycle it releases the record, in the next the made B enters the B register, and
  then it passes. Bs of other IDs pass; the ones behind it in the subordinate's B stream wait
  those cycles with it. A made B enters the B register before a B from below.

An exclusive write waits at ``s_aw`` while ``XW_MAX`` exclusive writes await their B (pass or
fail). The wait for pending clears lasts at most two cycles after the last forwarded write,
because no other write is forwarded while the exclusive write is at ``s_aw``: an exclusive write
is decided at the earliest three cycles after the previous write's forward (two after the
previous exclusive write's act) and acts one cycle later.

Liveness rule
-------------

Definitions:

* A pair is *failed* from the act of an exclusive write of it that fails until it *leaves* the
  failed pairs: at the act of one that passes; when its monitor is armed for another pair; when
  its monitor is re-armed for it with no exclusive write of it acted since the previous arm (it
  read again without trying: it has given up its sequence, for example to poll the location);
  or at the act of an exclusive write of it that its armed monitor does not match (illegal, or
  another start address or number of bytes). Failed pairs are ordered by the
  act of their first failure: a pair joins behind every failed pair. One exclusive write acts per
  cycle, so no two pairs join together and the order is total (no ties, nothing saturates). A
  pair that has not failed is behind every failed pair. *Ahead of a write* means ahead of the
  write's pair.
* A failed pair *claims* while its monitor is young (armed less than ``HOLD`` cycles ago) and
  either armed, or its pair's exclusive read is parked (taken, not forwarded, not lost) and an
  exclusive write of the pair has acted since the monitor's last arm (tried). A claim's range
  is its monitor's.

Exclusive reads alone never renew a claim: a re-arm that keeps the pair failed needs an
exclusive write of the pair after the previous arm. While the monitor is armed and young, that
write passes, leaves (no match) or fails behind a claim ahead of it; one that acts while the
monitor is not armed comes after a cycle in which the pair did not claim (not armed, and a parked
read with tried = 0 does not claim). So the claim of the failed pair ahead of every other lasts,
without a pass of it, at most ``HOLD + 64`` cycles after one arm, and a pair behind it renews its
claim only while a claim ahead of it fails its writes.

The rule:

  An exclusive write that would pass fails if a claim ahead of it overlaps the write's bytes.
  A failing write's B is held while a claim that was ahead of it and overlapped it at its
  decision still lasts, up to its cap, unless a B from below of its fabric ID waits for it or
  every record is in use (see "Exclusive write").

Bound. With ``k`` pairs spinning on one address (each repeats: an exclusive read; after its data,
the exclusive write of the same address and size; after its B, the next read), no pair fails more
than ``k`` times in a row when: the monitors keep every spinning pair's record (``k <= NUM_MON``
and no other pair replaces one); ``k <= XW_MAX`` and no other exclusive write holds a record (no
held B is released for want of a record); no other write overlaps the address and no read gets
an error; no spinning pair leaves the failed pairs (each reads again only after its write, and
writes the start and size it read); no B from below answers another write of a spinning pair's
fabric ID (the pair's manager ID carries only its exclusive accesses); every exclusive write
reaches the unit within ``HOLD`` cycles of its read's forward, every exclusive read of a
spinning pair is taken within ``HOLD`` cycles of its pair's previous forward (claims stay
young) and is forwarded within 32 cycles of being taken. The testbench checks this for ``k`` up
to ``NUM_MON``; two spinners alternate their successes.

Argument. Let pair P fail at its attempt 1 and join; let A be the failed pairs ahead of it then
(at most ``k - 1``). No pair joins ahead of P later; a member of A leaves A only by passing (it
joins again behind P). For P's attempt i let ``o_i`` be its read's order point and ``d_i`` its
write's decision.

1. From ``o_i`` (``i >= 2``) P claims, parked and then armed, until a pass is ordered after
   ``o_i``: the decision interlocks above make every decision ordered after ``o_i`` see the
   parked read. A pair behind P cannot pass while P claims. So a pass that clears P's monitor or
   loses its parked read in ``(o_i, d_i)`` is a pass of a member of A.
2. If attempt i fails with no pass in ``(o_i, d_i)``, the rule failed it: a claim of a member of
   A was ahead. That claim ends only by a pass (its own, or one that clears it, which is of a
   pair ahead of it, hence in A); under the conditions it does not end by age, error,
   replacement or leaving. P's B, and so ``o_{i+1}``, waits for it: a pass of a member of A lies
   in ``(d_i, o_{i+1})``. The hold's other ends do not come first: no B of P's fabric ID comes
   from below, the records suffice, and the cap (at least ``2 * HOLD + 64`` cycles after P's
   acceptance, which follows ``d_i``) comes after that pass. While the claim lasts, only pairs
   not behind its pair pass on the address, all in A. Let F be the failed pair ahead of every
   other at ``d_i``: unless another member of A passes first, F's monitor stays armed and F's
   first exclusive write decided after ``d_i`` passes. That write belongs to F's read forwarded
   last before ``d_i`` (it reaches the unit within ``HOLD`` cycles of that forward) or to F's
   next read (taken within ``HOLD`` cycles of that forward, forwarded within 32 more, its write
   within ``HOLD`` more); with its act and its clear (a few cycles) the pass ends every claim on
   the address before ``d_i + 2 * HOLD + 40``.

Each failure after the first is so matched with a pass of a member of A in its own interval; the
intervals are disjoint and each member passes at most once while in A. So P fails at most
``1 + (k - 1) = k`` times before it passes. Without the hold a pair behind a claim could fail
once per attempt while the claim lasts, and without the order (a saturating count) tied pairs
could fail one another. A failing pair that is not claiming holds no one back; a pair that stops
holds the others back for at most ``HOLD + 64`` cycles after its last arm, and a pair that polls
with exclusive reads (no write between them) leaves the failed pairs at its second read's arm.

Writes and overlap
------------------

Every forwarded write (normal, atomic, passing exclusive) clears each monitor whose byte range
overlaps the write's. The write's range is a superset of the bytes it can touch, computed from
AWADDR, AWLEN, AWSIZE and AWBURST (WSTRB is not looked at):

=======  ========================================================================================
Burst    Range
=======  ========================================================================================
INCR     ``[A, A + AWLEN * 2^AWSIZE + 2^AWSIZE - 1]``, ``A`` = AWADDR aligned down to 2^AWSIZE
WRAP     the wrap container ``[W, W + (AWLEN + 1) * 2^AWSIZE - 1]``, ``W`` = AWADDR aligned down to
         the container size
FIXED    ``[A, A + 2^AWSIZE - 1]``
=======  ========================================================================================

Ranges are compared at full address width. Reads never clear a monitor.

Clear pipeline (``hk_excl_clr``), beside the AW path (the AW is not delayed by it):

=====  ==========================================================================================
Stage  Work
=====  ==========================================================================================
c1     register of the forwarded AW (address, length, size, burst, manager index); span, start
c2     range end (one ADDR_W adder with a 15-bit operand) registered; then per monitor and per
       parked exclusive read: overlap ``start_w <= end_m && start_m <= end_w``; the clear is
       applied at the end of c2
=====  ==========================================================================================

A write forwarded in cycle ``t`` is in c1 in ``t+1`` and in c2 in ``t+2``; its clear is seen
from ``t+3``. A parked exclusive read ignores the clears of its first cycle in the park (those of
writes forwarded before its order point); every later clear that overlaps it marks it *lost*
(it will arm as not armed).

Ordering of events
------------------

The monitor state changes as if each event took effect at its order point, in order:

* A write is ordered at its ``m_aw`` handshake. Its clear takes effect two cycles later; nothing
  that reads the state in between is ordered after it except through the clear: an exclusive
  write is decided only when no clear is pending; an exclusive read ordered after it (taken in
  the same cycle or later) is either parked when the clear arrives (marked lost) or armed (its
  monitor cleared).
* An exclusive read is ordered at its order point (the cycle it is taken into the park). A write
  forwarded before it is ordered before it: if it overlaps, the read waits until it has had its
  B (so the read returns data that includes it) and its clear never touches the read's monitor.
  A write forwarded in that cycle or later is ordered after it: if it overlaps, it clears the
  read's monitor (or marks the parked read lost), so the pair's exclusive write fails, whether
  the subordinate performed the write before or after the read.
* An exclusive write is ordered at its forward or acceptance, with the decision taken on the
  state of the cycle before, in which no clear was pending and no exclusive read was forwarded.

Between writes the unit assumes what memories and memory controllers guarantee: overlapping
writes take effect at the subordinate in the order of their AWs there.

Event output
------------

``clr_evt_o[m]`` pulses for one cycle (registered, one cycle after the cause) when a monitor or a
parked exclusive read of fabric manager ``m`` loses its reservation because of another manager:

* its monitor was armed and a write of another manager overlapped it (clear), or it was parked
  and such a write marked it lost;
* its armed monitor was replaced by an exclusive read of another manager.

A manager index at or above ``NUM_MGR`` drives no bit. The node drives ``excl_clr_o`` with it;
the top level ORs the subordinates' vectors into ``top_excl_evt_o`` (integration guide, "Ports"),
for managers that wait for an event between exclusive sequences (a missed wake-up is avoided by
also reporting replacement and lost parked reads).

Latency and throughput
----------------------

=====================================  ======  =================================================
Path                                   Cycles  Stage
=====================================  ======  =================================================
AW, AR, W: ``s_`` to ``m_``            0       combinational (no input register; the
                                               firewall's register is the node's only one)
Exclusive read (parked)                >= 1    forwarded at the earliest in the cycle after it is
                                               taken
Exclusive write                        >= 1    decided in its first cycle at ``s_aw`` when no
                                               clear is pending, acts in the next
B: ``m_`` handshake to ``s_``          1       output register (``hk_reg_slice`` full) after
                                               the merge of the unit's own B
R: ``m_`` handshake to ``s_``          0       wires (``R_REG`` 0); 1 with ``R_REG`` 1
Write clear                            2       applied at the end of the write's c2
=====================================  ======  =================================================

Every channel moves one beat per cycle. A pass-through AR or AW loses its cycle only to a parked
read of its own fabric ID (AR), to a parked read being forwarded (AR, one cycle each), to a read
with ARLOCK = 1 ahead of it that waits from an exclusive write's decision to its act (AR), or to
an exclusive write at ``s_aw`` ahead of it (AW).

Buffers and state, and why
--------------------------

* Park buffer (``PARK`` entries, flops): valid, forwarded, exclusive, lost, first-cycle flag,
  fabric ID, AX payload, span, the read's range in its page for the atomic engine (two 12-bit
  offsets and a flag), write snapshot (``TRK_WR`` bits), same-ID order bits
  (``PARK``), the count of same-ID bursts ahead (``clog2(TRK_RD + PARK + 1)`` bits), and the
  monitor it armed. Four entries take four exclusive reads of different pairs waiting
  for their older writes, which covers the expected few spinning managers per subordinate.
* W-order FIFO (``hk_fifo_sync``, ``WQ_DEPTH`` entries of ``1 + clog2(XW_MAX)`` bits: drop, and
  the failing write's record), pushed at each ``s_aw`` handshake, popped with each WLAST taken
  at ``s_w``. Full stalls ``s_aw``.
* Exclusive-write records (``hk_excl_wrec``, ``XW_MAX`` entries): valid, pass, W drained,
  fabric ID, count of older writes of its ID (``clog2(TRK_WR + 1)`` bits), same-ID order bits,
  the claims it waits for (``NUM_MON`` bits), released, and the hold epochs seen (2 bits: the
  cap is the third).
* Exclusive-write decision register: decided, pass, leave (its pair's armed monitor does not
  match it), the record's monitor, the claims ahead of it (``NUM_MON`` bits).
* Clear pipeline c1, c2: about ``2 * ADDR_W + 30`` bits.
* Monitors: ``NUM_MON * (2 + MGR_IDX_W + MGR_ID_W + ADDR_W + 7 + AGE_W + 2)`` flops, the join
  order (``NUM_MON * (NUM_MON - 1) / 2``), the 5-bit age prescaler and the hold epoch's count of
  age ticks (``clog2(HOLD_T)`` bits, a pulse every ``HOLD_T`` ticks).
  Counts in place of bit snapshots for the same-ID responses (one
  population count of each query result at allocation) keep the records small; only the
  overlapping-write snapshot of a parked read is a bit vector, because overlapping writes of
  different IDs retire in any order.

Hazards and deadlock
--------------------

* Every wait is for something older and below the tracker point, or bounded in cycles: a parked
  read waits for older writes (they retire without depending on anything above the tracker
  point, subordinate node page, "Deadlock freedom"), for older parked reads of its ID, for a
  monitor (at most ``PROT`` cycles) and for an exclusive write's decision (one cycle, or while
  the passing exclusive write is presented, which the tracker point takes without depending on
  the park). An exclusive write waits at most two cycles for clears, while an exclusive read is
  presented on ``m_ar`` (taken without depending on the AW side), or for a free record (records
  are freed by B responses, which do not depend on the request side, and a held B is released
  when every record is in use). A read with ARLOCK = 1 waits at ``s_ar`` from a decision to its
  act (one cycle, or until the write's W-order entry and record are free, as above); a decision
  waits while such reads are taken, at most ``PARK`` cycles in a row.
* A failing write's hold lasts fewer than ``3 * HOLD + 192`` cycles after its acceptance (its
  cap, counted by the free-running hold epoch), whatever any manager requests later; it ends
  earlier when the claims it keeps end, when a B of its fabric ID from below waits for it, or
  while every record is in use. Its B is then due once its W beats are drained and the older
  writes of its fabric ID have had their Bs (each older failing one within its own cap).
* A B from below waits for a failing write only when that write is first in the B's fabric ID:
  the B then answers a younger write of that ID, whose W beats follow the failing write's in W
  order, so the failing write's W beats have been drained. In the B's first cycle the record
  is released; in the next its made B enters the B register; then the B from below passes. A
  held failing B never stops the subordinate's B channel for more than those two cycles.
* Valid stability: a request presented on ``m_aw`` or ``m_ar`` stays presented (with the same
  payload) until taken; ``m_w_valid_o`` is ``s_w_valid_i`` and the head of the W-order FIFO.
  With ``R_REG`` 0 the R output follows ``hk_sub_port``'s R slice, which holds a beat, and the
  EXOKAY substitution changes only at R handshakes.
* Reset: all valid flags, records, pointers, counters and FIFO state are reset.

Timing
------

* ``s_ar`` to ``m_ar``: the legality of an exclusive read (a shift and compares on AxLEN and
  AxSIZE) and a fabric-ID compare with each park entry choose between passing and parking.
  Whether the park or the read at ``s_ar`` is ``m_ar``'s source, which entry, and so the
  ``m_ar`` ID and payload select, work from registers: an exclusive entry is not ready while a
  decision is registered, and the decision being made in this cycle (from ``s_aw``, which in
  the node comes through the atomic engine's AW lock compare) enters only the valid of a
  picked exclusive entry, which is not presented in that cycle; no read at ``s_ar`` takes
  ``m_ar`` in that cycle either.
* The exclusive write's decision (an exact compare of ``{mgr, mid, start, span}`` with each
  monitor, and per monitor an aligned-block overlap, its claim and a join-order bit picked by
  the write's pair for the liveness rule) works from the
  ``s_aw`` inputs and ends in the decision register.
* The arming choice (record compare, priority picks, rotating pick of an unprotected monitor)
  works from the park's registers and the monitor registers and ends in registers.
* Claims (the park entries' record compares, already made for the arming choice, and the age
  compare) work from registers; a record's B hold is an OR of its own registers, so the B
  merge's path is one gate longer. The decision's interlock with ``s_ar`` is the ARLOCK bit and
  the valid, at the depth of the ``s_aw`` valid it joins.
* Clear: c1 a shift and masks; c2 one ADDR_W adder into a register, then two ADDR_W magnitude
  comparators per monitor and per park entry into the monitor valid flags.

Implementation figures
----------------------

``make synth-unit SYN_TOP=hk_excl_mon SYN_PARAMS="FID_W 9 MGR_IDX_W 4 RID_W 4 MGR_ID_W 8
NUM_MGR 9 ADDR_W 40 DATA_W 256 USER_W 8 NUM_MON 8 TRK_RD 32 TRK_WR 32 XW_MAX 8"
SYN_CFG=smartnic_main`` (the node's smartnic-main values; flow as below): 15,321 cells,
2,079 um2, 1,861 flops; worst slack register to register +830.5 ps, input to register
+385.7 ps, register to output +364.9 ps, input to output +160.6 ps (``s_ar`` to
``m_ar_valid_o``, at the unit's own input and output delays of 600 ps each); no failing
endpoint. The ``s_aw`` inputs no longer reach the ``m_ar`` payload (section "Timing"). That is
over the budget of 12,000 cells; the records for ``XW_MAX`` 8 and their held-B claims are part
of it. Not run: placement, routing, the fast corner.

Figures of an older structure (before the park ranges below):
``make synth-unit SYN_TOP=hk_excl_mon SYN_PARAMS="FID_W 9 MGR_IDX_W 4 RID_W 4 MGR_ID_W 8
NUM_MGR 9 ADDR_W 40 DATA_W 256 USER_W 8 NUM_MON 8 TRK_RD 32 TRK_WR 32" SYN_CFG=smartnic_main``
(OpenROAD flow on ASAP7, slang front end, ``-noabc``; static timing of the synthesized netlist
before placement at the slow corner, 2 ns clock): 13,509 cells, 1,804 um2, 1,511 flops; worst
slack register to register +0.91 ns, input to register +0.49 ns, register to output +0.53 ns,
input to output +0.14 ns; no failing endpoint. That is over the budget of 12,000 cells
(subordinate node page, "Area budgets per unit"). The first version of this structure, with
bit snapshots for the same-ID responses and 10-bit cycle ages, measured 14,160 cells. The
largest parts are the four park entries (AX payload and write snapshot), the eight monitors'
registers and the clear comparators (two ADDR_W magnitude comparators for each monitor and each
park entry). Not run: placement, routing, the fast corner.

These figures are of the monitor before its park ranges for the atomic engine (two 12-bit offsets
and a flag per park entry, and one ``hk_atomic_rng`` on ``s_ar``) and before the split into
``hk_excl_mons``. The node's figures are in the subordinate node page, "Implementation
figures"; the node's worst path (+177.7 ps at smartnic-main) ends in a park entry's count of
same-ID bursts (the tracker's same-ID read query of the read at ``s_ar`` and its population
count).

Size after the split (non-blank, non-comment lines, port lists and parameter checks included):
``hk_excl_mon`` 770, ``hk_excl_mons`` 352.

Observable properties
---------------------

For checkers and tests:

* every ``m_aw`` request equals an ``s_aw`` request (ID, payload with AxLOCK cleared) in the same
  order, except that failing exclusive writes do not appear on ``m_aw``; their W beats do not
  appear on ``m_w``; every other W beat passes unchanged and in order;
* every ``m_ar`` request equals an ``s_ar`` request with AxLOCK cleared; per fabric ID they
  leave in their ``s_ar`` order; reads of different fabric IDs may leave out of order;
* B and R equal the subordinate's except the substitutions above; per fabric ID, the B responses
  on ``s_b`` (from below and made by the unit) are in the order of their AWs on ``s_aw``;
* an exclusive write passes if and only if a reference monitor, updated at the order points
  above with the same arming, replacement and liveness rules, passes it;
* no exclusive read is forwarded while an older overlapping write has not had its B;
* a failing exclusive write's B is given once its W beats are drained and the older writes of
  its fabric ID have had their Bs, at the latest fewer than ``3 * HOLD + 192`` cycles after
  its acceptance;
* a B from below waits at most two cycles for a failing exclusive write's B;
* after reset no monitor is armed.
