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
``hk_sub_port``. It has one checker on AW and one on AR (``hk_fw_check``), behind the
subordinate's arbiters, so the comparators scale with subordinates x regions x 2 and not with
managers. The manager index of a request is the manager-index field of its fabric ID; the
manager ID is the AX payload's ``HK_AX_MID`` field.

A denied request never goes further: it is answered by the firewall itself. Requests that are
allowed pass with no added cycle.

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
``AxADDR[ADDR_W-1:12]``: an AXI burst does not cross a 4 KB boundary (AMBA AXI protocol
specification, "Address structure"), so all of its bytes lie in that page, and a page is either
wholly inside a region or wholly outside it. A burst that crosses a 4 KB boundary is illegal
AXI; the firewall checks its start page only (known limitation: the manager port does not
reject such bursts).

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

Cause of a denial, recorded in the fault log:

* ``|deny``: cause FW_REGION, region index = the lowest r with ``deny[r]``;
* otherwise (no region hit and DEFAULT_ALLOW = 0): cause FW_NO_REGION, region index 0.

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
3. Then the register block requests the load (``commit_req``). The firewall registers the
   decision in the first cycle in which the request is high and neither checker has a request
   waiting at its input (``s_aw_valid && !s_aw_ready`` or ``s_ar_valid && !s_ar_ready``), the
   *decision cycle*. In the next cycle neither checker takes a request (both ``s_`` readies and
   ``m_`` valids are low), and the table is loaded at the end of that cycle. That cycle is the
   **commit point**; ``hk_fw`` pulses ``commit_ack_o`` in it.
4. In the cycle after the commit point the new table is in force. FW_STATUS: PENDING falls,
   COMMIT_DONE is set (W1C), OVERLAP, BAD, FW_OVERLAP_MAP and FW_BAD_MAP show the check of the
   committed table. If OVERLAP or BAD is 1, the subordinate's configuration event pulses once,
   which sets IRQ_STATUS[HK_IRQ_FW] (interrupt bit 3).

Why the load waits for a cycle without a waiting request: a request presented to the checker
and not yet taken must keep its verdict (its ``m_`` valid must not fall), so the table never
changes under a waiting request. The wait ends at the latest when the subordinate takes the
waiting request, or when a denial's hold ends (section "Denial, drain and ordering"); it does
not depend on the register bus.

Why the decision is registered: the waiting flags come from the arbiter's granted valid and the
downstream slice's ready, and the load enable drives the whole active table and, through the
node, the register block's status and the firewall interrupt event. The flop cuts that path in
the firewall; the one cycle in which the checkers take nothing keeps every verdict on one table.

Reset: the active and shadow tables have every region disabled (EN = 0, all other region
fields 0) and DEFAULT_ALLOW = 1, so after reset every request is allowed, as without a
firewall.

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
FW_STATUS.BAD = |FW_BAD_MAP, FW_STATUS.OVERLAP = |FW_OVERLAP_MAP. A region whose LIMIT is past
the address space and whose effective range overlaps another is both bad and overlapping.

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
judged by the rule in force before it (so a non-secure write may set it while it is 0). The
fault log's own registers (pop, clear) are not restricted by LOCK or SECURE_CFG.

Denial, drain and ordering
--------------------------

Allowed requests: ``m_aw_valid = s_aw_valid && allow && go_aw``, ``s_aw_ready = m_aw_ready &&
go_aw`` (AR the same). ``go`` is a registered condition (no denial being served on the
channel, the in-flight counter below its limit). The ready towards the arbiter does not depend
on the verdict: a denied request is taken when the next unit could have taken it, which keeps
the comparators off the arbiter's acknowledge path.

A denied request is taken from the arbiter (its handshake at the firewall input) and then
answered by the firewall:

* Denied write (AW): its W beats are accepted and dropped (drained); after the drained WLAST,
  and once every write that the firewall forwarded earlier has returned its B, one B with
  DECERR and the request's fabric ID. An atomic that returns data (AWATOP[5] = 1) also gets R
  beats with its fabric ID (write-table bit 1), zero data and DECERR, RLAST on the last:
  AtomicLoad and AtomicSwap AWLEN + 1 beats, AtomicCompare (AWLEN + 1) / 2 beats (at least 1),
  as the manager node's decode-error responder gives them. Those R beats start only after the
  drained WLAST and once every atomic with data forwarded earlier has returned its RLAST.
* Denied read (AR): AxLEN + 1 R beats with DECERR, zero data, the request's fabric ID, RLAST on
  the last, once every read forwarded earlier has returned its RLAST.

Ordering mechanism: *hold and drain*. From the handshake of a denied request until its last
response has been taken, the firewall takes no further request on that channel (``go`` is
low): the AW channel is held until the denied write's B (and, for an atomic with data, its last
R beat) has been taken, the AR channel until the denied read's RLAST has been taken. The
denial's responses wait for every older response of the channel's kind below the firewall:
writes forwarded without their B (counter ``wr_out``); reads forwarded without their RLAST
(``rd_out``); atomics with data forwarded without their RLAST (``atr_out``). So a denial's
response follows every older transaction at this subordinate, in particular every older one
with the same fabric ID, and no younger one can overtake it (none is taken). This costs
throughput only after a denial, which is a fault event; when nothing is denied, every channel
moves one request or beat per cycle and the counters only count.

W beats: the W beats of the denied write are the last of the W stream at that moment (no AW
is taken after it). The firewall counts the allowed AWs whose WLAST has not passed
(``w_alw``); while that count is 0 and a denied write's beats are owed, W beats are drained
(``s_w_ready = 1``, nothing on ``m_w``); otherwise W is wires to the next unit.

B and R merge: the denial's B is presented only when ``wr_out = 0``, so no downstream B can be
waiting; while it is presented the downstream B is not taken. The R generator starts a DECERR
burst only in a cycle after which no downstream R beat is left presented but not taken, so the
R stream towards the crossbar keeps the AXI stability rule; during the burst the downstream R is
not taken. DECERR beats of the firewall and downstream beats of other IDs may interleave at
burst boundaries of the DECERR burst (the AXI protocol allows R interleaving between IDs); the
beats of one DECERR burst are contiguous. A read denial and an atomic denial pending together
are served read first.

Deadlock freedom: the hold only delays later grants at this subordinate, which any arbitration
may do; the transactions the denial waits for were granted before it, so their W beats are
ahead in the subordinate's W-order FIFO and their responses drain into space the manager nodes
reserved at issue (architecture specification, "Ordering rules").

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
point, which is one cycle after the decision cycle, itself that cycle or a later one.

Points in time
--------------

====================================  =========================================================
Event                                 Cycle
====================================  =========================================================
Verdict of a request                  the cycle of its handshake at the firewall input
                                      (``s_aw`` / ``s_ar`` of ``hk_fw``, the fabric-side AW /
                                      AR handshake of ``hk_sub_node``), with the table in force
                                      in that cycle
Table in force                        the reset table until the first commit point; the table
                                      committed at commit point t from cycle t + 1
Commit point                          the cycle in which ``hk_fw.commit_ack_o`` is high: the
                                      cycle after the decision cycle, which is the first cycle,
                                      at or after the access cycle of the FW_COMMIT write +
                                      ``FW_REGIONS^2 + 2``, with no request waiting at either
                                      checker input; no request is taken at the commit point
FW_STATUS after a commit              updated in the cycle after the commit point
Denial event (to the log, to the      two cycles after the denied request's handshake
performance monitor)
====================================  =========================================================

A request that is still in the manager node or the request crossbar at the commit point is
judged by the new table; a request that was taken before it completes under the old one. For
the rewrite-under-traffic test: a request whose manager-port handshake follows the commit point
is judged by the new table.

Latency and throughput
----------------------

========================================  ======  ==============================================
Path                                      Cycles  Stage
========================================  ======  ==============================================
AW, AR, W allowed: ``s_`` to ``m_``       0       AND gates on valid, the verdict, a mux on ready
B, R downstream: ``m_`` to ``s_``         0       a 2:1 multiplexer on a registered select
Denied AR handshake to the first DECERR   2       at the earliest (``rd_out = 0``)
R beat
Denied AW: drained WLAST handshake to B   1       at the earliest (``wr_out = 0``)
Denied request to its log event           2       deny vector register, record register
========================================  ======  ==============================================

The AR latency of the architecture specification (4 cycles at the synchronous fabric-width
ports) is unchanged: the firewall adds no register. Timing: the checker's inputs are the
arbiter's granted payload (the remapper's output registers through the arbiter's grant
multiplexer) and the active table (registers). Per region two PAGE_W-bit magnitude comparators
(a tree of about 7 gate levels for 28 bits) and the mask lookup (a NUM_MGR:1 multiplexer on the
fabric ID's manager field, in parallel), then ``|deny`` and ``|hit`` as OR trees of
FW_REGIONS inputs (4 levels), then the AND into ``m_aw_valid`` / ``m_ar_valid``, which ends at
the next unit's input register. The path into the arbiter (ready) does not pass the
comparators.

Events
------

Per subordinate (``hk_fw`` outputs, one-cycle, active high):

* ``evt_aw_deny_o``, ``evt_ar_deny_o``: a request was denied (two cycles after its handshake;
  the same pulse is the fault event to the log);
* ``evt_aw_drain_o``, ``evt_ar_drain_o``: high in every cycle in which the channel is held for
  a denial (from the cycle after the denied handshake until the cycle in which its last
  response is taken);
* ``commit_ack_o``: the commit point.

Per subordinate from the register block: the configuration event (OVERLAP or BAD at a
commit), ORed over the subordinates into IRQ_STATUS[HK_IRQ_FW]; FW_SUMMARY tells which
subordinates have OVERLAP or BAD set.

Ports and parameters
--------------------

``hk_fw``: the stream ports of the subordinate-side units (``s_*`` from the crossbars,
``m_*`` towards the atomic engine), as ``hk_excl_mon`` has them, plus:

=====================  =========================================================================
Port                   Meaning
=====================  =========================================================================
``cfg_i[HK_FW_CFG_W]`` the shadow table in its loaded form (``hk_fw.vh``), stable while
                       ``commit_req_i`` is high
``commit_req_i``       a commit is requested (level, until ``commit_ack_o``)
``commit_ack_o``       one-cycle: the table was loaded in this cycle (the commit point)
``flt_aw_valid_o``,    one-cycle fault events, with the source record ``flt_*_rec_o``
``flt_ar_valid_o``     ([HK_FLT_SRC_W], fields in ``hk_fw.vh``)
``evt_*_o``            the events above
=====================  =========================================================================

Parameters (checked at elaboration): ``FID_W = MGR_IDX_W + 1 + RID_W``, ``NUM_MGR`` 1..9 (the
fabric managers: the top level passes ``NUM_FMGR``, the manager ports and the debug manager),
``MGR_ID_W`` 1..16, ``ADDR_W`` 16..44, ``DATA_W`` a power of two 32..1024, ``USER_W`` 1..64,
``FW_REGIONS`` a power of two 2..16 (the region index is 4 bits in the log; the pair sequencer
splits its counter into two indices), ``OUT_MAX`` >= 1 (transactions of one direction in flight
below the firewall, as ``hk_sub_node``'s; reaching it stalls the channel).

Why bringup-min has 4 regions: bringup-min is the configuration that goes through layout, and
the comparators are the firewall's area (2 channels x regions x 2 comparators per subordinate).
Four regions per subordinate allow every case the tests need on one subordinate (an allowed
region, a denied region, an overlapping pair) at a quarter of the area. 16 is the
requirements' figure for smartnic-main.

Buffers and state
-----------------

* Active table: FW_REGIONS x (1 + 6 + 2 NUM_MGR + 2 PAGE_W) flops + DEFAULT_ALLOW: 16 x 81 + 1 in
  smartnic-main (NUM_MGR = 9 fabric managers), 4 x 53 + 1 in bringup-min (NUM_MGR = 3). EN and
  DEFAULT_ALLOW are reset; the other fields are loaded at a commit and need no reset (a disabled
  region's fields are not used).
* Shadow table in the register block: the register words as written (32-bit BASE and LIMIT).
* Denial state per channel: one denied request (fabric ID, length, atomic kind) and its
  pending flags; one is enough because the channel is held while it is served. Deny vector and
  fault record registers (two stages) for the log.
* Counters ``wr_out``, ``rd_out``, ``atr_out``, ``w_alw``: ``clog2(OUT_MAX + 1)`` bits each.

Hazards
-------

* Valid stability towards the next unit: the verdict of a waiting request cannot change (the
  table does not change under a waiting request; ``go`` can only rise while a request waits,
  because it falls only after a handshake or in the load cycle of a commit, which follows a
  cycle without a waiting request).
* A W beat before its AW: cannot reach the firewall (the request crossbar's W-order FIFO is
  written at the AW grant and its output is registered).
* Reset: all flags, counters and the enables of the active table are reset; after reset every
  request is allowed.

Implementation figures
----------------------

Standalone synthesis with the OpenROAD flow on ASAP7 (``make synth-unit``, slang front end,
``-noabc``), ``hk_fw`` at smartnic-main parameters (FW_REGIONS 16, NUM_MGR 8, ADDR_W 40,
OUT_MAX 256), static timing before placement at the slow corner, 2 ns clock, 600 ps input and
output delays: 13,847 cells, 1,842 um2; worst slack register to register +1,119 ps (an active
table register through a checker into the ``atr_out`` counter), input to register +621 ps,
register to output +687 ps, input to output +155 ps (``s_ar_payload_i`` through the AR
checker to ``m_ar_valid_o``: 645 ps of logic); no failing endpoint. In the node the checker's
input arrives through the arbiter's grant (about 860 ps from the remapper's register, the
arbiter page) and its output ends in the next unit's input register, so the whole path is
about 1.6 to 1.7 ns by these figures; it was not timed end to end. Not run: placement,
routing, the fast corner.

Fault log
=========

``hk_fault_log`` keeps a FIFO of fault records for the decode errors of every manager node and
the denials of every firewall. It replaces the register block's decode-error log.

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
            2 firewall no region (no enabled region, default deny); [7:4] REGION (CAUSE 1,
            else 0); [11:8] manager index; [15:12] subordinate index (CAUSE 1 and 2; 0 for a
            decode error); [31:16] manager ID (the AXI ID at the manager port, zero-extended)
ADDR_LO     AxADDR[31:0]
ADDR_HI     AxADDR[ADDR_W-1:32], zero-extended; 0 when ADDR_W <= 32
ATTR        [7:0] AxLEN, [10:8] AxSIZE, [14:12] AxPROT, others 0
TIME        ``top_time`` (the fabric-cycle counter) in the cycle the event reached the log:
            for a decode error the cycle its error responder took the request, for a denial
            two cycles after the firewall's handshake
==========  =================================================================================

Logging rules
-------------

* The log takes at most one record per cycle. Of the events of one cycle the one with the
  lowest index is *selected*; every other event of that cycle is *lost*.
* The selected record is written into the FIFO (``FAULT_LOG_DEPTH`` entries,
  ``HK_FAULT_LOG_DEPTH``: 16 in smartnic-main, 4 in bringup-min) if the FIFO holds fewer than
  FAULT_LOG_DEPTH records or is popped in the same cycle (the pop frees its entry for it);
  otherwise it is lost.
* Every lost event, for either reason, increments ``FLOG_LOST`` (32 bits, saturating at
  0xFFFF_FFFF) and sets ``FLOG_STATUS.OVF``. No event is lost without being counted.
* First fault: the selected record of the first cycle with an event after reset or after a
  write of 1 to ``FLOG_CLEAR.FIRST`` is also copied into the FIRST_* registers, whether or not
  it entered the FIFO; later events do not overwrite it until the next clear.
* Interrupts: IRQ_STATUS[HK_IRQ_FAULT] (bit 0) is set when a record enters the FIFO;
  IRQ_STATUS[HK_IRQ_FAULT_OVF] (bit 1) when at least one event is lost.
* Pop: a write to ``FLOG_POP`` with strobe lane 0 removes the head record (ignored when
  empty; the register map's strobe rule for the fault log's range). The head words
  read the record at the head of the FIFO; INFO.VALID = 0 when the FIFO is empty (then the
  other head words read 0).
* Clear: ``FLOG_CLEAR.LOST`` zeroes FLOG_LOST and OVF; events lost in the same cycle as the
  clear are counted after it (the counter holds their number). ``FLOG_CLEAR.FIRST`` empties the
  first-fault register; an event selected in the same cycle is captured as the new first
  fault.

Pipeline and timing
-------------------

=====  ==================================================================================
Stage  Work
=====  ==================================================================================
L1     per group of 8 sources: lowest valid event (priority one-hot, AND-OR multiplexer),
       the number of valid events of the group (a popcount tree of 8); registered, with
       ``top_time``
L2     lowest valid group (at most 8 groups), total count (adder tree of the group counts);
       registered: selected record, count
L3     FIFO write (one push), number lost = count - pushed, first-fault capture; registered:
       number lost, the interrupt pulses
L4     FLOG_LOST += number lost, saturating (one 32-bit add on registered operands)
=====  ==================================================================================

An event is written into the FIFO (and visible in FLOG_STATUS.COUNT and the head words) three
cycles after it reaches the log; FLOG_LOST counts it four cycles after; the interrupt status
bits are set four cycles after (one register in the log, one in IRQ_STATUS). "The same cycle"
in the logging rules means the cycle of stage L3 for the events of one input cycle, and the
cycle in which the register block's pop or clear takes effect. Each stage is at most one
8-input priority multiplexer, an 8-input adder tree, or one 32-bit add: within the 2 ns cycle;
the previous log's single-cycle count (about 42 gate levels) is gone.

Buffers
-------

* FIFO: ``hk_fifo_sync`` of FAULT_LOG_DEPTH + 1 entries, at most FAULT_LOG_DEPTH occupied (the
  spare entry lets a push and a pop of a full log happen in one cycle). Entry: the source
  record, direction, subordinate index and time: 109 bits in smartnic-main, 97 in bringup-min.
* Pipeline registers L1-L3 and the first-fault record; FLOG_LOST (32 bits), OVF.

Reset with faults pending: reset empties the FIFO, clears the first-fault register, FLOG_LOST
and OVF; events in the pipeline are discarded.

Parameters: ``NUM_MGR`` 1..9 (fabric managers), ``NUM_SUB`` 1..8, ``ADDR_W`` 16..64,
``MGR_ID_W`` 1..16, ``DEPTH`` 1..254.
