Address firewall and fault log
==============================

This page specifies the address firewall (``rtl/fw``: ``hk_fw``, ``hk_fw_check``,
``hk_fw_resp``, ``hk_fw_regs``, ``hk_fw_shadow``) and the fault log (``rtl/regs``:
``hk_fault_log``, ``hk_fault_log_regs``). The registers are in the register map, sections
"Fault log and firewall global registers" and "Firewall registers"; field names are in
``rtl/include/hk_fw.vh``.

Every statement of the form "judged", "in force", "takes effect" names a cycle, so that a
reference model that sees the firewall's input handshakes and the commit pulse predicts every
verdict exactly (section "Points in time").

Placement
---------

One firewall per subordinate port, first in ``hk_sub_node``, on the fabric clock and at the
fabric width: request crossbar -> ``hk_fw`` -> atomic engine -> exclusive monitor ->
``hk_sub_port``. It has an input register on AW and one on AR (``hk_reg_slice``, full mode), the
node's only AW / AR register above ``hk_sub_port`` (subordinate node page, "Latency budget"):
the arbiter's grant path ends at it. One checker per channel (``hk_fw_check``) judges the
request at the register's output, so the verdict is not in series with the arbiter's grant,
and the comparators scale with subordinates x regions x 2, not with managers. The manager
index of a request is the manager-index field of its fabric ID; the manager ID is the AX
payload's ``HK_AX_MID`` field.

A denied request never goes further: the firewall answers it, and it holds only its own
manager at this subordinate (section "Denial, hold and ordering"). An allowed request leaves
the register towards the atomic engine in the cycle it is judged.

Regions
-------

Each subordinate has ``FW_REGIONS`` regions (``HK_FW_REGIONS``: 16 in smartnic-main, 4 in
bringup-min) and a default action. Region r has:

===============  ==============================================================================
Field            Meaning
===============  ==============================================================================
EN               1: the region takes part in the check; 0: it is ignored
BASE             first 4 KB page of the region: the address bits [43:12] of its first byte
LIMIT            last 4 KB page of the region (inclusive): address bits [43:12] of its last byte
RD_MASK          bit m: fabric manager m may read (NUM_MGR bits; REGION_PERM [NUM_MGR-1:0])
WR_MASK          bit m: fabric manager m may write (NUM_MGR bits; REGION_PERM [16 +: NUM_MGR])
ADM_SECURE       admits AxPROT[1] = 0 (secure)
ADM_NONSECURE    admits AxPROT[1] = 1 (non-secure)
ADM_PRIV         admits AxPROT[0] = 1 (privileged)
ADM_UNPRIV       admits AxPROT[0] = 0 (unprivileged)
ADM_DATA         admits AxPROT[2] = 0 (data)
ADM_INSTR        admits AxPROT[2] = 1 (instruction)
===============  ==============================================================================

Granule and alignment: regions are whole 4 KB pages. Region r covers the bytes
``[BASE * 4096, LIMIT * 4096 + 4095]``. A request is checked on the page of its start address
``AxADDR[ADDR_W-1:12]``. An AXI burst does not cross a 4 KB boundary (AMBA AXI protocol
specification, "Address structure"); the firewall does not trust the manager on it. A burst
that crosses one is denied with its own cause, CAUSE 3 (protocol fault), PROTO 3
(``HK_FLT_PROTO_FW_4K``), whatever the table (also under the reset table that allows
everything): an INCR burst crosses when ``(AxADDR[11:0] with the bits below AxSIZE cleared) +
((AxLEN + 1) << AxSIZE) > 4096``; a WRAP burst (a container of at most 16 x 128 bytes, aligned
to its size) and a FIXED burst never cross. So every allowed burst lies in its start page, and
judging that page judges every page the burst touches; a page is either wholly inside a region
or wholly outside it. (The manager ports reject such bursts too, manager port page; the
firewall's check covers every fabric manager, the debug manager included.)

The default action (``FW_CTRL.DEFAULT_ALLOW``, one per subordinate) applies to an address that
no enabled region covers: 1 = allow, 0 = deny.

Verdict
-------

Inputs: the page ``P = AxADDR[ADDR_W-1:12]``, the manager index ``m``, AxPROT, and the
request's kind, which sets the permissions it needs:

=================================================  ============================================
Request                                            Needs
=================================================  ============================================
AR (normal or exclusive, ARLOCK = 1)               read
AW, AWATOP = 0 (normal or exclusive, AWLOCK = 1)   write
AtomicStore (AWATOP[5:4] = 01)                     write
AtomicLoad (AWATOP[5:4] = 10)                      read and write
AtomicSwap, AtomicCompare (AWATOP[5:4] = 11)       read and write
=================================================  ============================================

An atomic that returns data (AWATOP[5] = 1) needs both because it reads the location and
writes it; an AtomicStore returns no data and needs write permission only. An exclusive access
needs the permission of its direction; a denied exclusive read arms no monitor and a denied
exclusive write clears none (neither reaches the exclusive monitor).

For each region r:

* ``hit[r] = EN[r] && BASE[r] <= P && P <= LIMIT[r]`` (unsigned page numbers);
* ``prot_ok[r] = (AxPROT[1] ? ADM_NONSECURE : ADM_SECURE) && (AxPROT[0] ? ADM_PRIV :
  ADM_UNPRIV) && (AxPROT[2] ? ADM_INSTR : ADM_DATA)`` (of region r);
* ``perm[r] = prot_ok[r] && (!need_read || RD_MASK[r][m]) && (!need_write || WR_MASK[r][m])``;
* ``deny[r] = hit[r] && !perm[r]``.

The request is **allowed** when no region denies it and either some region hits or the
default action is allow:

``allow = !(|deny) && ((|hit) || DEFAULT_ALLOW)``

Overlapping regions: the most restrictive wins. A page covered by several enabled regions is
allowed only if every one of them permits the request. (This rule needs no priority logic in
the verdict path; the index of the first denying region is computed for the log only.)

With the 4 KB check (``cross``, section "Regions"): ``allow = !cross && !(|deny) && ((|hit) ||
DEFAULT_ALLOW)``.

Cause of a denial, recorded in the fault log (record fields in section "Record" of the fault
log):

* ``cross``: CAUSE 3 (PROTO), PROTO 3 (FW_4K), REGION 0, PERM 0;
* otherwise ``|deny``: CAUSE 1 (FW_REGION), REGION = the lowest r with ``deny[r]``, PERM = the
  first check of region r that fails, in this order: 1 (MASK) the manager's read mask bit
  (``need_read``) or write mask bit (``need_write``) is 0; 2 (SECURE) the AxPROT[1]
  admission; 3 (PRIV) the AxPROT[0] admission; 4 (INSTR) the AxPROT[2] admission;
* otherwise (no region hit and DEFAULT_ALLOW = 0): CAUSE 2 (FW_NO_REGION), REGION 0, PERM 0.

Every firewall record also carries the request's AxLOCK and AWATOP (0 for a read).

Overlap status: at each commit the table being committed is checked for overlaps (section
"Configuration check"). An overlap is legal; it is reported so that software can see that a
page is governed by more than one region.

Bad input
---------

=====================================  =========================================================
Input                                  What it gets
=====================================  =========================================================
EN = 1 and LIMIT < BASE                the region covers no page (the hit condition is never
                                       true); reported in FW_BAD_MAP and FW_STATUS.BAD
EN = 1 and BASE has a bit set at or    the region covers no page (it is loaded as disabled:
above page bit ADDR_W - 12 (the        no address of the fabric lies there); reported in
region starts past the address space)  FW_BAD_MAP and FW_STATUS.BAD
EN = 1, BASE inside, LIMIT has a bit   the region extends to the last page of the address
set at or above page bit ADDR_W - 12   space (LIMIT is loaded as all ones over ADDR_W - 12
(the region ends past the address      bits); reported in FW_BAD_MAP and FW_STATUS.BAD
space)
EN = 0                                 never hits, never reported, whatever its other fields
RD_MASK / WR_MASK bits >= NUM_MGR      not stored, read 0
=====================================  =========================================================

Page bits above ADDR_W - 12 are stored as written (the BASE and LIMIT registers hold all 32
bits and read back as written); only the loaded table is reduced as above. ADDR_W is 40 in
smartnic-main (28 page bits) and 32 in bringup-min (20 page bits). ``hk_fw`` supports ADDR_W
16..44 (the page number fits one 32-bit register).

Shadow table, commit and configuration check
--------------------------------------------

Software writes the *shadow* table (FW_CTRL and the region registers) of a subordinate through
the register bus. The *active* table, the one the checkers use, changes only by a commit, for
the whole table of that subordinate at once (both channels, all regions and the default
action in the same cycle).

1. A write of 1 to ``FW_COMMIT`` bit 0 sets ``FW_STATUS.PENDING``. From then until the commit
   point, writes to the shadow table and to FW_COMMIT are refused (PSLVERR, no effect), so the
   committed table is the one written before the commit.
2. Configuration check: in the ``FW_REGIONS * FW_REGIONS + 1`` cycles after the write's access
   cycle the shadow table is checked (section "Configuration check"; cycle numbers in section
   "Register-bus timing"). Its results are held until the commit point.
3. Then the register block requests the load (``commit_req``, a level until the
   acknowledge). The cycle after the first cycle with ``commit_req`` high is the **commit
   point**: in it the firewall judges no request (section "Points in time": neither input
   register releases a request that was not already presented at ``m_`` before), the table is
   loaded at its end, and ``hk_fw`` pulses ``commit_ack_o``. A pending commit therefore stops
   new requests at the checkers for that one cycle and cannot be starved: the commit point
   follows the request by one cycle whatever the traffic.
4. In the cycle after the commit point the new table is in force. FW_STATUS: PENDING falls,
   COMMIT_DONE is set (W1C), OVERLAP, BAD, FW_OVERLAP_MAP and FW_BAD_MAP show the check of the
   committed table. If OVERLAP or BAD is 1, the subordinate's configuration event pulses once,
   which sets IRQ_STATUS[HK_IRQ_FW] (interrupt bit 3).

Why a request waiting at ``m_`` keeps its verdict: an allowed request presented at ``m_`` and
not taken must keep its valid (AXI). The firewall notes it in a flag (``presented``) and keeps
presenting it whatever the table does; its verdict was made in the cycle it was first
presented, with the table then in force. So the load needs no cycle without a waiting request,
and a subordinate that stops taking requests does not hold a commit back.

Why the commit point is a registered cycle: the load enable drives the whole active table and,
through the node, the register block's status and the firewall interrupt event; the flop cuts
that path from ``commit_req``, and the one cycle without judgments keeps every verdict on one
table.

Reset: the active table has every region disabled (EN = 0, other region fields 0), and its
DEFAULT_ALLOW is the parameter ``RESET_ALLOW`` (``hk_fw``, ``hk_fw_regs``; the node's
``FW_RESET_ALLOW`` from ``HK_FW_RESET_ALLOW``, 1 in both shipped configurations, so bring-up
needs no firewall programming). 1: every request is allowed after reset (4 KB-crossing bursts
aside), as without a firewall; 0: every request is denied (CAUSE 2) until the first commit. The
shadow FW_CTRL.DEFAULT_ALLOW resets to the same value, so a commit of an untouched shadow
table keeps the reset behaviour.

Configuration check
~~~~~~~~~~~~~~~~~~~

A sequencer in the register block steps through the ``FW_REGIONS * FW_REGIONS`` ordered pairs
(i, j), one per cycle, on two registered multiplexers and four page comparators (no parallel
all-pairs compare, which would cost 240 comparators per subordinate in smartnic-main). With
the loaded forms of the fields (bad-input rules above: effective enable, effective limit):

* region i is *bad* when EN[i] = 1 and (LIMIT < BASE, or BASE past the address space, or
  LIMIT past the address space), compared on the 32-bit register values;
* regions i and j (i != j) *overlap* when both are enabled and not bad-empty (effective enable,
  BASE <= effective LIMIT) and ``BASE[i] <= LIMIT[j] && BASE[j] <= LIMIT[i]``.

FW_BAD_MAP bit i = region i is bad; FW_OVERLAP_MAP bit i = region i overlaps some other region;
FW_STATUS.BAD = ``|FW_BAD_MAP``, FW_STATUS.OVERLAP = ``|FW_OVERLAP_MAP``. A region whose LIMIT
is past the address space and whose effective range overlaps another is both bad and
overlapping.

Lock and PPROT rule
-------------------

``FW_GLOBAL`` (in the fault log's range) has two set-only bits, cleared only by reset:

* ``LOCK``: once set, every write to the firewall configuration is refused with PSLVERR and
  has no effect: FW_CTRL, FW_COMMIT, every region register of every subordinate, and FW_GLOBAL
  itself. Reads still work; FW_STATUS.COMMIT_DONE can still be cleared (status, not
  configuration). A commit that is pending when LOCK is set completes.
* ``SECURE_CFG``: once set, a write to the firewall configuration (the registers above and
  FW_STATUS) or to FW_GLOBAL is accepted only from a secure privileged APB access, PPROT[1] = 0
  and PPROT[0] = 1 (AMBA APB protocol specification, "Protection unit support"); any other
  write is refused with PSLVERR and has no effect. Reads are not restricted.

Writing 0 to a set bit has no effect. A write of FW_GLOBAL that sets SECURE_CFG is itself
judged by the rule in force before it (so a non-secure write may set it while it is 0).

SECURE_CFG also governs the registers through which software could hide or discard the
firewall's reports: FLOG_POP and FLOG_CLEAR (fault log) and IRQ_STATUS and IRQ_ENABLE (register
block, "Interrupts"). Once SECURE_CFG is set, a write to one of them that is not a secure
privileged access (PPROT[1:0] = 2'b01) is refused with PSLVERR and has no effect, so a
non-secure agent can neither pop or clear the denial records nor mask or acknowledge the
fault and firewall interrupts. LOCK does not apply to them: after lock, secure software still
drains the log and handles interrupts. Reads are not restricted.

Denial, hold and ordering
-------------------------

Judgment. The request at the output of an input register is judged when the channel may take
it: not at the commit point, and on AW only with room in the firewall's W-order FIFO (below).
An allowed request is presented at ``m_`` (``m_aw_valid = valid && (presented || (allow &&
go))``) and leaves the register with the ``m_`` handshake; a denied request leaves the register
in the cycle it is judged and is answered by the firewall. The ready of the register towards
the arbiter is the register's own (registered): the verdict does not reach the arbiter.

In-flight counts, per fabric manager m (``MGR_OUT_MAX`` transactions of one direction of one
fabric manager in flight: the node passes the larger of the per-manager outstanding reads and
writes, 32 in smartnic-main, 4 in bringup-min):

* ``rd_out[m]``: reads of m forwarded, minus RLAST handshakes at ``m_r`` with write-table bit 0
  and manager field m;
* ``wr_out[m]``: writes of m forwarded (atomics included), minus B handshakes at ``m_b`` of m;
  an atomic with read data (AWATOP[5] = 1) is counted as a write twice, once to its B and once
  to its RLAST at ``m_r`` (an atomic's R beats carry the write table's ID, write-table bit 1).

So ``wr_out[m] = 0`` means that every write of m forwarded earlier has its B and every atomic
of m with read data its last R beat.

Hold. ``hold_aw_o[m]`` / ``hold_ar_o[m]`` (registered, one bit per fabric manager) go to this
subordinate's AW / AR arbiter in the request crossbar, which starts no grant to a manager whose
bit is set (a grant already presented is held until taken; arbiter page, "Hold mask"). The bit
of m is high in cycle t + 1 when, at the end of cycle t, a denial of m on that channel is in
service: a denied read until its RLAST is taken; a denied write until its B is taken and, for
an atomic with read data, its RLAST.

A request of m that the arbiter granted in the denial's judgment cycle (before the hold rose)
reaches the input register while the denial is in service; it waits at the register output,
unjudged, until the denial's last response has been taken, so it cannot pass the DECERR
response, and the requests behind it in that channel wait with it. This is the only request of
m that can be there (the hold keeps the others away), and it waits only after a denial: the
cost of a fault, bounded by the denial's wait for m's older transactions and its own
response. Without a denial every manager's requests are judged and forwarded at one per cycle
per channel, a manager's back-to-back requests included (so the arbiter's slot shares are not
touched). No queue is kept behind a denial: it would not serve the write channel, because the
W beats of a queued write precede those of younger writes of other managers in the
subordinate's W order (the request crossbar's W-order FIFO is written at the grant), so younger
writes could not be forwarded ahead of it without reordering W data.

Denied responses, due per manager:

* Denied write (AW): its W beats are accepted and dropped (drained). Its B (DECERR, the
  request's fabric ID) is due once its WLAST is drained and ``wr_out[m] = 0``. An atomic with
  read data also gets R beats with its fabric ID (write-table bit 1), zero data and DECERR,
  RLAST on the last: AtomicLoad and AtomicSwap AWLEN + 1 beats, AtomicCompare max(1, (AWLEN + 1)
  / 2) beats, as the manager node's decode-error responder gives them; due once its WLAST is
  drained and ``wr_out[m] = 0``.
* Denied read (AR): AxLEN + 1 R beats with DECERR, zero data, the request's fabric ID, RLAST on
  the last; due once ``rd_out[m] = 0``.

Order per fabric ID: a denial's responses follow every older transaction of its manager at
this subordinate (the counts are zero) and precede every younger one (none is granted until
they are taken). The order of other managers' transactions does not depend on the denial.

W beats: the W beats at ``s_w`` arrive in the order of the AW grants at this subordinate,
which is the order of the AWs in the input register. The firewall writes, for every AW that
leaves the register, an entry (drain or pass, the manager index) into its W-order FIFO
(``hk_fifo_sync``, ``W_DEPTH`` = ``HK_W_ORDER_DEPTH`` entries, as the request crossbar's, which
holds an entry for every such AW whose WLAST has not passed). The head entry owns the beats at
``s_w``: a pass entry's beats go to ``m_w`` (wires), a drain entry's are taken and dropped;
WLAST pops the entry. A W beat whose AW has not left the register waits (no head entry), so
the units below never see W before its AW: W moves at the earliest in the cycle after its AW
was forwarded.

B merge: the downstream B and the due DECERR B's share ``s_b``. The source alternates between
the downstream B and the DECERR B's when both are waiting; among the due DECERR B's of several
managers a round-robin pick chooses. A B presented and not taken keeps its source until taken
(AXI stability); the downstream B is not taken while a DECERR B is presented.

R merge: a DECERR burst (of a denied read or of a denied atomic with read data, round-robin
over the 2 NUM_MGR sources) starts only in a cycle after which no downstream R beat is left
presented but not taken, so the R stream towards the crossbar keeps the AXI stability rule;
during the burst the downstream R is not taken; between two DECERR bursts the downstream R has
at least one cycle. DECERR bursts and downstream beats of other IDs interleave at the DECERR
bursts' boundaries (the AXI protocol allows R interleaving between IDs; the response crossbar
routes by ID); the beats of one DECERR burst are contiguous.

Throughput under a flood of denials: a manager that issues only denied requests costs the
other managers its arbitration share (one request per grant), its W beats in the W order at
one per cycle like any write's, one cycle per DECERR B or R beat in the merge, and, per
denial, the wait of the one request of it that may have been granted in the judgment cycle
(until that denial's response is taken; the channel waits with it).

Deadlock freedom: a denial waits only for older transactions of its own manager below the
firewall, whose W beats are ahead in the W order and whose responses drain into space the
manager nodes reserved at issue (architecture specification, "Ordering rules"); the hold only
delays the held manager's later grants at this subordinate, which any arbitration may do.

Register-bus timing
-------------------

Both register-bus blocks (``hk_fw_regs`` for 0x1000-0x1FFF, ``hk_fault_log_regs`` for
0x0C00-0x0FFF) handle a request in three cycles. With ``rb_req`` in cycle t:

* cycle t: the block registers the request;
* cycle t + 1 (the *access cycle*): a write acts at the end of this cycle (shadow registers,
  FW_COMMIT, FW_STATUS W1C, FW_GLOBAL, FLOG_POP, FLOG_CLEAR); a read returns the state of this
  cycle (the values the registers hold during t + 1);
* cycle t + 2: ``rb_ack`` with ``rb_rdata`` and ``rb_err``.

"The same cycle" in the fault log's rules is the access cycle of the pop or clear. A FW_COMMIT
write with its access cycle w sets PENDING at the end of w; the check runs in cycles w + 1 to
w + FW_REGIONS^2 + 1; ``commit_req`` is high from cycle w + FW_REGIONS^2 + 2 until the commit
point, which is the cycle after, w + FW_REGIONS^2 + 3.

Points in time
--------------

====================================  =========================================================
Event                                 Cycle
====================================  =========================================================
Judgment cycle of a request           the first cycle in which it is at the output of the
                                      firewall's input register (``s_`` handshake + 1 at the
                                      earliest) and the channel may take it: not the commit
                                      point; on AW, with room in the W-order FIFO. Its verdict
                                      uses the table in force in that cycle; an allowed
                                      request not taken by ``m_`` in it stays presented with
                                      that verdict.
Table in force                        the reset table until the first commit point; the table
                                      committed at commit point t from cycle t + 1
Commit point                          the cycle after the first cycle with ``commit_req_i``
                                      high (``hk_fw.commit_ack_o``); the access cycle of the
                                      FW_COMMIT write + ``FW_REGIONS^2 + 3``; no request is
                                      judged in it
FW_STATUS after a commit              updated in the cycle after the commit point
Denial event (to the log, to the      two cycles after the denied request's judgment cycle
performance monitor)
Hold bit of manager m                 high from the cycle after m's request enters the input
                                      register; low from the cycle after it left allowed, or
                                      after the last response of its denial was taken
====================================  =========================================================

A request that enters a firewall input register at or after the commit point is judged by the
new table; a request judged before the commit point completes under the old one; a request in
the register at the commit point and not yet presented is judged after it, by the new table.
For the rewrite-under-traffic test: a request whose manager-port handshake follows the commit
point is judged by the new table. A write that a converter splits (a manager-port downsizer) is
judged per piece; across a commit some pieces may be performed, and the merged B is the worst
response (DECERR when a piece is denied).

Latency and throughput
----------------------

========================================  ======  ==============================================
Path                                      Cycles  Stage
========================================  ======  ==============================================
AW, AR allowed: ``s_`` to ``m_``          1       input register; the verdict on its output
W allowed: ``s_w`` to ``m_w``             0       wires, once its AW has been forwarded (the
                                                  W-order FIFO entry shows one cycle after)
B, R downstream: ``m_`` to ``s_``         0       a 2:1 multiplexer on a registered select
Denied AR judgment to its first DECERR R  2       at the earliest (``rd_out[m] = 0``)
Denied AW: drained WLAST handshake to B   1       at the earliest (``wr_out[m] = 0``)
Denied request to its log event           2       record with its cause, record register
========================================  ======  ==============================================

The AR latency of the architecture specification (4 cycles at the synchronous fabric-width
ports) holds: the firewall's register replaces the atomic engine's input register (the AR path
is the manager-port slice, the remapper's output register, the firewall's input register and
the subordinate-port slice). Throughput: one request per cycle per channel at the subordinate
(section "Denial, hold and ordering" for the wait after a denial), one W,
B and R beat per cycle.

Timing: the arbiter's grant (the remapper's output registers through the arbiter's grant
multiplexer) ends at the input register's data and valid flops. From the register: per region
two PAGE_W-bit magnitude comparators (a tree of about 7 gate levels for 28 bits) and the mask
lookup (a NUM_MGR:1 multiplexer on the fabric ID's manager field, in parallel), the 4 KB check
(a 16-bit add), then ``|deny`` and ``|hit`` as OR trees of FW_REGIONS inputs (4 levels), then
the AND into ``m_aw_valid`` / ``m_ar_valid`` and the register's own ready; ``m_`` valid goes on
through the atomic engine's and the exclusive monitor's decisions into ``hk_sub_port``'s slice
(subordinate node page, "Latency budget"). The hold bits are registers; the arbiter adds one
AND on each request (arbiter page).

Events
------

Per subordinate (``hk_fw`` outputs, one-cycle, active high):

* ``evt_aw_deny_o``, ``evt_ar_deny_o``: a request was denied (two cycles after its judgment
  cycle; the same pulse is the fault event to the log);
* ``evt_aw_drain_o``, ``evt_ar_drain_o``: high in every cycle in which at least one denial of
  that channel is in service (from the cycle after its judgment until the cycle in which its
  last response is taken);
* ``commit_ack_o``: the commit point.

Per subordinate from the register block: the configuration event (OVERLAP or BAD at a
commit), ORed over the subordinates into IRQ_STATUS[HK_IRQ_FW]; FW_SUMMARY tells which
subordinates have OVERLAP or BAD set.

Ports and parameters
--------------------

``hk_fw``: the stream ports of the subordinate-side units (``s_*`` from the crossbars,
``m_*`` towards the atomic engine), as ``hk_excl_mon`` has them, plus:

=======================  =======================================================================
Port                     Meaning
=======================  =======================================================================
``cfg_i[HK_FW_CFG_W]``   the shadow table in its loaded form (``hk_fw.vh``), stable while
                         ``commit_req_i`` is high
``commit_req_i``         a commit is requested (level, until ``commit_ack_o``)
``commit_ack_o``         one-cycle: the table is loaded at the end of this cycle (commit point)
``hold_aw_o[NUM_MGR]``,  registered hold bits per fabric manager, to this subordinate's AW / AR
``hold_ar_o[NUM_MGR]``   arbiter (``hk_sub_node``'s ``fw_hold_aw_o`` / ``fw_hold_ar_o``)
``flt_aw_valid_o``,      one-cycle fault events, with the source record ``flt_*_rec_o``
``flt_ar_valid_o``       ([HK_FLT_SRC_W], fields in ``hk_fw.vh``)
``evt_*_o``              the events above
=======================  =======================================================================

Parameters (checked at elaboration): ``FID_W = MGR_IDX_W + 1 + RID_W``, ``NUM_MGR`` 1..9 (the
fabric managers: the top level passes ``NUM_FMGR``, the manager ports and the debug manager),
``MGR_ID_W`` 1..16, ``ADDR_W`` 16..44, ``DATA_W`` a power of two 32..1024, ``USER_W`` 1..64,
``FW_REGIONS`` a power of two 2..16 (the region index is 4 bits in the log; the pair sequencer
splits its counter into two indices), ``MGR_OUT_MAX`` >= 1 (transactions of one direction that
one fabric manager can have in flight below the firewall), ``W_DEPTH`` >= 1 (the request
crossbar's ``W_ORDER_DEPTH``), ``RESET_ALLOW`` 0 or 1.

Why bringup-min has 4 regions: bringup-min is the configuration that goes through layout, and
the comparators are the firewall's area (2 channels x regions x 2 comparators per subordinate).
Four regions per subordinate allow every case the tests need on one subordinate (an allowed
region, a denied region, an overlapping pair) at a quarter of the area. 16 is the
requirements' figure for smartnic-main.

Buffers and state
-----------------

* Input registers: AW and AR, two entries each (``hk_reg_slice``) of the fabric ID and the AX
  payload.
* Active table: FW_REGIONS x (1 + 6 + 2 NUM_MGR + 2 PAGE_W) flops + DEFAULT_ALLOW: 16 x 81 + 1 in
  smartnic-main (NUM_MGR = 9 fabric managers), 4 x 53 + 1 in bringup-min (NUM_MGR = 3). EN and
  DEFAULT_ALLOW are reset; the other fields are loaded at a commit and need no reset (a disabled
  region's fields are not used).
* Shadow table in the register block: the register words as written (32-bit BASE and LIMIT).
* Per fabric manager: the counts ``rd_out``, ``wr_out`` (``clog2(2 MGR_OUT_MAX + 1)`` bits
  each: 7 in smartnic-main); a denied write (rid, R-beat count, W-drain, B and R flags) and a denied read
  (rid, beat count, flag); one of each is enough because the hold admits no second request of
  the manager while one is in service.
* W-order FIFO: ``W_DEPTH`` entries of a drain bit and a manager index.
* Merge state: the B source lock and alternation bit, the round-robin pointers, the R burst
  generator (source, ID, length, beat count). Fault record registers (two stages) for the log;
  the cause, region and failed check are encoded beside the verdict and registered with the
  record.

Hazards
-------

* Valid stability towards the next unit: once presented, an allowed request stays presented
  (``presented`` flag) whatever the table; the commit point judges no new request.
* A W beat before its AW leaves the register: waits at ``s_w`` (no W-order FIFO entry yet).
* Counter wrap: a response without a forwarded request of its kind and manager (a fault below)
  does not decrement a zero count.
* Reset: all flags, counters, the input registers' valids and the enables of the active table
  are reset; the reset table follows ``RESET_ALLOW``.

Implementation figures
----------------------

Standalone synthesis with the OpenROAD flow on ASAP7 (``make synth-unit SYN_TOP=hk_fw
SYN_CFG=smartnic_main``, slang front end, ``-noabc``), static timing before placement at the
slow corner, 2 ns clock, 600 ps input and output delays, parameters of the smartnic-main
instances: ``FID_W 9 MGR_IDX_W 4 RID_W 4 NUM_MGR 9 MGR_ID_W 8 ADDR_W 40 DATA_W 256 USER_W 8
FW_REGIONS 16 W_DEPTH 8 RESET_ALLOW 1``.

19,067 cells; worst slack register to register +875 ps, input to register +801 ps, register
to output +509 ps, input to output +434 ps; no failing endpoint. (An earlier revision with 9-bit
counts, a third count per manager and registered per-region failure vectors had 20,108.)

Against the budget of 15,000 cells (subordinate node page, "Area budgets per unit") the unit is
over. Where the cells go, from the widths (not from a per-module report): the active table
(16 x 81 flops with load enables) and the 2 x 16 x 2 page comparators, as before; the two input
registers (4 entries of 100 bits with their multiplexers); per fabric manager the two counts,
the denial state and the merge multiplexers (9 managers); the fault-record registers. Not run:
placement, routing, the fast corner, the path from the arbiter through the register in the
whole design.

Fault log
=========

``hk_fault_log`` keeps a FIFO of fault records for the decode errors of every manager node and
the denials of every firewall.

Event sources
-------------

``NUM_EVT = 3 NUM_MGR + 2 NUM_SUB`` one-cycle event inputs, with ``NUM_MGR`` the fabric managers
(``NUM_FMGR`` at the top level: 43 events in smartnic-main, 15 in bringup-min), indexed:

* ``2m``: decode error of a read of fabric manager m, ``2m + 1``: of a write; the debug manager's
  node is fabric manager ``HK_NUM_MGR`` and has its own pair (the manager node's
  ``derr_ar_*`` / ``derr_aw_*`` ports: pulse when its error responder takes the request, with
  the address, manager ID, AxPROT, AxLEN and AxSIZE);
* ``2 NUM_MGR + 2s``: firewall denial of a read at subordinate s, ``2 NUM_MGR + 2s + 1``: of a
  write;
* ``2 NUM_MGR + 2 NUM_SUB + m``: WLAST fault of fabric manager m (the manager node's
  ``wflt_*`` ports: one pulse per W burst whose WLAST differs from its AWLEN + 1 count, the
  manager port page, "Manager protocol faults"); logged as a write with subordinate index 0. It
  has a source of its own because it can coincide with a decode error of the same node. The
  decode-error pair of a manager node also carries its 4 KB crossings (CAUSE 3, PROTO 1), with
  AxLOCK and AWATOP in the record. The first two groups keep their indices, so the lowest-index
  selection still prefers decode errors and denials to WLAST faults.

Record
------

Software sees a record as five words (register map, "Fault log and firewall global
registers"):

==========  =================================================================================
Word        Fields
==========  =================================================================================
INFO        [0] VALID (a record is present); [1] WRITE (1) or read (0); [3:2] CAUSE: 0 decode
            error (no subordinate's address range), 1 firewall region (REGION denied it),
            2 firewall no region (no enabled region, default deny), 3 protocol fault (PROTO
            says which); [7:4] REGION (CAUSE 1, else 0); [11:8] manager index; [15:12]
            subordinate index (firewall records; 0 for a decode error); [31:16] manager ID
            (the AXI ID at the manager port, zero-extended)
ADDR_LO     AxADDR[31:0]
ADDR_HI     AxADDR[ADDR_W-1:32], zero-extended; 0 when ADDR_W <= 32
ATTR        [7:0] AxLEN, [10:8] AxSIZE, [11] AxLOCK, [14:12] AxPROT, [21:16] AWATOP (0 for
            a read), [26:24] PERM (CAUSE 1: the failed check of the lowest denying region, 1
            manager mask, 2 AxPROT[1], 3 AxPROT[0], 4 AxPROT[2] admission; else 0), [30:28]
            PROTO (CAUSE 3: 1 4 KB crossing at a manager port, 2 W beats not AWLEN + 1, 3 4 KB
            crossing at a firewall; else 0), others 0. A firewall record fills LOCK, ATOP,
            PERM and PROTO. A manager node's record fills LOCK, ATOP and PROTO (CAUSE 3);
            PERM is 0 (a WLAST-fault record has LOCK and ATOP 0 too).
TIME        ``top_time`` (the fabric-cycle counter) in the cycle the event reached the log:
            for a decode error the cycle its error responder took the request, for a denial
            two cycles after its judgment cycle
==========  =================================================================================

Logging rules
-------------

* The log takes at most one record per cycle. Of the events of one cycle one is *selected*,
  round-robin over the sources (two levels, section "Pipeline and timing"); every other event
  of that cycle is *lost*. So a source that raises an event in every cycle (a flood of decode
  errors) does not hide the events of others: with every source of that set raising one in
  every cycle, each is selected at least once in every 8 x max(2, NUM_GRP) cycles (NUM_GRP =
  ceil(NUM_EVT / 8): 40 cycles in smartnic-main, 16 in bringup-min), and a source of another
  group of 8 sources than the flooding one is selected in the first cycle its group's turn
  comes.
* The selected record is written into the FIFO (``FAULT_LOG_DEPTH`` entries,
  ``HK_FAULT_LOG_DEPTH``: 16 in smartnic-main, 4 in bringup-min) if the FIFO holds fewer than
  FAULT_LOG_DEPTH records or is popped in the same cycle (the pop frees its entry for it);
  otherwise it is lost.
* Every lost event, for either reason, increments ``FLOG_LOST`` (32 bits, saturating at
  0xFFFF_FFFF), sets ``FLOG_STATUS.OVF`` and sets its source's bit in the lost-event bitmap
  ``FLOG_LOST_MAP0`` (sources 0-31) / ``FLOG_LOST_MAP1`` (sources 32 and up; source numbering
  of section "Event sources"). No event is lost without being counted and its source marked.
* First fault: the selected record of the first cycle with an event after reset or after a
  write of 1 to ``FLOG_CLEAR.FIRST`` is also copied into the FIRST_* registers, whether or not
  it entered the FIFO; later events do not overwrite it until the next clear.
* Interrupts: IRQ_STATUS[HK_IRQ_FAULT] (bit 0) is set when a record enters the FIFO;
  IRQ_STATUS[HK_IRQ_FAULT_OVF] (bit 1) when at least one event is lost.
* Pop: a write to ``FLOG_POP`` with strobe lane 0 removes the head record (ignored when
  empty; the register map's strobe rule for the fault log's range). The head words
  read the record at the head of the FIFO; INFO.VALID = 0 when the FIFO is empty (then the
  other head words read 0).
* Clear: ``FLOG_CLEAR.LOST`` zeroes FLOG_LOST, OVF and both lost-event bitmaps; events lost in
  the same cycle as the clear are counted and marked after it (the counter holds their number,
  the bitmaps their sources).
* Secure configuration: once FW_GLOBAL.SECURE_CFG is set, FLOG_POP and FLOG_CLEAR writes are
  accepted only from a secure privileged access (firewall section "Lock and PPROT rule");
  any other is refused with PSLVERR and pops or clears nothing. ``FLOG_CLEAR.FIRST`` empties the
  first-fault register; an event selected in the same cycle is captured as the new first
  fault.

Pipeline and timing
-------------------

=====  ==================================================================================
Stage  Work
=====  ==================================================================================
L1     per group of 8 sources: the first valid event at or after the group's pointer, else
       the lowest valid one (``hk_rr_pick``, AND-OR multiplexer), the number of valid events
       of the group (a popcount tree of 8); registered, with ``top_time`` and the event
       vector
L2     the first valid group at or after the group pointer, else the lowest (``hk_rr_pick``
       on at most 8 groups), total count (adder tree of the group counts); registered:
       selected record, count, the event vector and the selected source (one-hot). The group
       pointer moves past the selected group, and the selected group's pointer past its
       selected source
L3     FIFO write (one push), number lost = count - pushed, lost sources = the events of the
       cycle but the pushed one, first-fault capture; registered: number lost, lost sources,
       the interrupt pulses
L4     FLOG_LOST += number lost, saturating (one 32-bit add on registered operands); the
       bitmaps OR the lost sources in
=====  ==================================================================================

An event is written into the FIFO (and visible in FLOG_STATUS.COUNT and the head words) three
cycles after it reaches the log; FLOG_LOST and the bitmaps count it four cycles after; the
interrupt status bits are set four cycles after (one register in the log, one in IRQ_STATUS).
"The same cycle" in the logging rules means the cycle of stage L3 for the events of one input
cycle, and the cycle in which the register block's pop or clear takes effect. The pointers are
registers: a group's pointer moved by the selection in L2 of cycle t is used by L1 from cycle
t + 1, so a group that wins L2 in consecutive cycles may log one source twice before the next
(the bound above counts this). Each stage is at most one 8-input round-robin pick with its
multiplexer, an 8-input adder tree, or one 32-bit add: within the 2 ns cycle.

Buffers
-------

* FIFO: ``hk_fifo_sync`` of FAULT_LOG_DEPTH + 1 entries, at most FAULT_LOG_DEPTH occupied (the
  spare entry lets a push and a pop of a full log happen in one cycle). Entry: the source
  record, direction, subordinate index and time: 109 bits in smartnic-main, 97 in bringup-min.
* Pipeline registers L1-L3 (with the event vector of NUM_EVT bits in L1 and L2 and the lost
  sources in L3) and the first-fault record; FLOG_LOST (32 bits), OVF; the lost-event bitmap
  (NUM_EVT bits); the round-robin pointers (8 bits per group and NUM_GRP bits).

Reset with faults pending: reset empties the FIFO, clears the first-fault register, FLOG_LOST,
OVF and the bitmaps, and resets the pointers; events in the pipeline are discarded.

Parameters: ``NUM_MGR`` 1..9 (fabric managers), ``NUM_SUB`` 1..8, ``ADDR_W`` 16..64,
``MGR_ID_W`` 1..16, ``DEPTH`` 1..254.
