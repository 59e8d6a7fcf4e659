Performance monitor and transaction latency (``rtl/perf``)
==========================================================

The performance monitor counts, per *counter group*, what happens at one port of the crossbar
in one direction: data beats, the cycle accounting of idle, arbitration and transfer time,
stall cycles by cause, TDMA slot use, transactions that pass a filter, and a latency histogram
with minimum, maximum, sum and count. The per-transaction latency unit measures, per manager,
the cycles from each request to its completion; the monitor's histograms and the trace unit
use it. Both only observe: no signal of the monitor or of the latency unit reaches a ready,
a valid or a payload of the fabric, so nothing in the counter path can stall traffic.

Files and modules
-----------------

==================  ===========================================================================
Module              Function
==================  ===========================================================================
``hk_perf``         The monitor: the shared observation registers (stage 0), ``HK_PERF_GROUPS``
                    groups, the global control and the register block on the ``rb_`` bus.
``hk_perf_src``     Stage 0: forms and registers one observation bundle per port and direction
                    from the observed signals (section "Observation points").
``hk_perf_grp``     One counter group: source select, filter, classification, histogram bin
                    (stages 1 and 2), its counters and snapshot copies (stage 3), its
                    registers.
``hk_perf_bank``    The RAM-backed counters of one group (section "Counter storage"): per
                    counter the low 10 bits, the pending carry and the flags, live and
                    snapshot, in flops.
``hk_perf_store``   The counter RAM (``hk_ram_2p``) with the upper 22 bits of every RAM-backed
                    counter, live and snapshot; its round-robin flush, the side reads of the
                    register block and the threshold trigger's upper bits.
``hk_perf_cnt``     One 32-bit event counter with load, clear, wrap or saturate, overflow
                    pulse and snapshot copy: ``TXN_BEATS`` of each group and ``ELAPSED``.
``hk_perf_lstat``   The latency statistics of one group: the 48-bit sum (pipelined), minimum
                    and maximum, with their snapshot copies.
``hk_perf_regs``    The register block: ``rb_`` decode, global control and status, command
                    pipeline, read-data collection, the interrupt pulse.
``hk_perf_lat``     Per-transaction latency of one manager (section "Transaction latency"), two
                    ``hk_perf_lat_dir`` (read, write).
==================  ===========================================================================

Shared definitions: ``rtl/include/hk_perf.vh`` (register offsets, field positions, counter
indices, bundle layout, widths, reset values).

Reference: the cycle accounting follows Lahtinen, "Design and Analysis of Interconnection
Architectures for On-Chip Digital Systems", section 8.2 "Performance of HIBI", which measures a
bus by its clock cycles, its reserved clock cycles and its clock cycles transmitting data
(bus efficiency and throughput, equations 8.1 and 8.2); the TDMA slot terms follow its section
6.3 "Arbitration of HIBI" (time frame, reserved timeslots, competition for the cycles that a
slot owner does not use).

Observation points
------------------

Every observed signal is on the fabric clock ``aclk`` at the fabric width. A *source* is one
port and one direction (read or write). ``NM`` = ``HK_NUM_MGR``, ``NS`` = ``HK_NUM_SUB``.
Signal names are those of ``hk_xbar`` (``g_mgr[m].mgc_*`` are the wires of manager m's
generate block, ``top_*`` the top-level wires).

==================  ===============================================================================
Port                Observation point
==================  ===============================================================================
Manager port m      The fabric-side AXI ``mgc_*`` between the port conversion (``hk_mgr_conv``) and
                    the manager node (the regulator's input side once the QoS regulator sits
                    there): AR/AW, R/W, B at the fabric width. The request towards the request
                    crossbar (``top_ar_valid[m]``, ``top_aw_valid[m]``), the node's stall outputs,
                    and the arbiters' exports for manager m.
Subordinate port s  The subordinate node's fabric-side streams (``top_sub_ar_*``, ``top_sub_aw_*``,
                    ``top_sub_r_*``, ``top_sub_w_*``), between the request/response crossbars and
                    ``hk_sub_node``; the AR and AW arbiters of s in ``hk_xbar_req``.
==================  ===============================================================================

A *data beat* is one handshake (valid and ready high in the same cycle) on the data channel of
the direction at the observation point: an R beat for reads, a W beat for writes, each of the
fabric width (``HK_DATA_W`` bits), whatever the port's own width. A port narrower or wider than
the fabric is therefore counted in fabric beats (a 64-bit manager's INCR8 burst that its
upsizer packs into 2 fabric beats counts 2).

Per source and cycle the following conditions are formed (all of the same cycle; "handshake"
is valid and ready high together). ``req[s][m]`` is "manager m requests the arbiter of s for
this direction" (``mgr_*_valid_i[m]`` with ``mgr_*_sub_i[m] == s`` in ``hk_xbar_req``),
``take[s][m]`` "manager m's request is taken there in this cycle" (the arbiter's
``req_ready_o[m]``), ``lvl1[s]`` "the grant of this cycle is a first-level (slot-owner) grant",
``owner[s][m]`` "the current TDMA slot of that arbiter is reserved for m" and ``wow[s][m]``
"manager m presents a W beat for s that waits because another manager heads the W-order FIFO of
s" (``mgr_w_valid_i[m]``, ``mgr_w_sub_i[m] == s``, the FIFO holds an entry and its head is not
m). Each of them is an output of ``hk_xbar_req`` (section "Exports").

========  ==========================================  ==========================================
Name      Manager port m                              Subordinate port s
========  ==========================================  ==========================================
BEAT      R (read) / W (write) handshake at ``mgc``   R / W handshake on ``top_sub_r`` /
                                                      ``top_sub_w``
REQ       ``top_ar_valid[m]`` / ``top_aw_valid[m]``   OR over m of ``req[s][m]``
          (a request waits at an arbiter or is
          taken there)
ADDR_V    ``mgc_arvalid && !mgc_arready`` /           ``top_sub_ar_valid && !ready`` / AW alike
          AW alike
DATA_V    ``mgc_rvalid && !mgc_rready`` /             ``top_sub_r_valid && !ready`` / W alike
          ``mgc_wvalid && !mgc_wready``
LOST      OR over s of (``req[s][m]`` and           OR over m of ``take[s][m]``, and some
          ``take[s][k]`` for some k != m)             other manager has ``req[s][k]`` without
                                                      ``take[s][k]``
WORDER    write: OR over s of ``wow[s][m]``;          write: OR over m of ``wow[s][m]``; read: 0
          read: 0
REMAP     read: ``rd_stall_full_o`` of node m;        0
          write: ``wr_stall_full_o``
ROB       read: ``rd_stall_dest_o`` or                0
          ``rd_stall_space_o`` of node m; write: 0
QOS       read: OR of the regulator's                 0
          ``evt_rd_stall_bytes_o``, ``_txns_o``,
          ``_out_o``; write: the ``evt_wr_*`` three
FW        0                                           read: the firewall's ``evt_ar_drain_o``;
                                                      write: ``evt_aw_drain_o``
OWN_USED  OR over s of (``take[s][m]`` and            ``lvl1[s]`` and a grant taken at s
          ``lvl1[s]``)                                (``evt_own_used_o``)
OWN_UNU   OR over s of (``owner[s][m]`` and not       the slot is reserved and its owner does
          ``req[s][m]``)                              not request (``evt_own_unused_o``)
OTHER     OR over s of (``owner[s][m]``,            a grant taken at s that is not a
          ``take[s][k]`` for some k != m, not         first-level grant while the slot is
          ``lvl1[s]``)                                reserved (``evt_other_used_o``)
TXN       AR / AW handshake at ``mgc``, with AxID,    AR / AW handshake on ``top_sub_ar`` /
          AxQOS, AxADDR, AxLEN of that interface      ``top_sub_aw``, with the fabric ID, AxQOS,
                                                      AxADDR, AxLEN of its payload
LAT       ``top_lat_rd_valid[m]`` /                   none
          ``top_lat_wr_valid[m]`` with the cycles
          and the ID of the completing beat
          (``mgc_rid`` / ``mgc_bid``)
========  ==========================================  ==========================================

At the manager port the arbiter terms use the arbiters of the direction (AR arbiters for the
read source, AW arbiters for the write source). A manager requests one subordinate per
direction at a time, so LOST and OWN_USED of a manager source come from one arbiter; OWN_UNU
and OTHER can hold at several subordinates at once and count the cycle once.

The QoS regulator's and the firewall's event outputs are connected at the top level (section
"Integration").

Cycle accounting
----------------

The reference document's accounting splits the clock cycles of a bus into cycles transmitting
data, reserved cycles that transmit nothing, and the rest. Applied to one source, every counted
cycle is exactly one of:

=============  ================================================================================
Class          Cycle condition
=============  ================================================================================
transfer       BEAT: a data beat moves (the reference's clock cycles transmitting data)
arbitration    not BEAT, and REQ: a request of the source is at an arbiter, waiting for its grant
               or taken in this cycle (the reference's reserved cycles without data: the channel
               is contended for, but no data moves)
idle           neither: no data beat and no request at an arbiter
=============  ================================================================================

Hence ``CYC_IDLE + CYC_ARB + CYC_XFER`` equals the counted cycles (``ELAPSED``) for every group
that was enabled through the whole counting window, and ``CYC_XFER`` equals the data beats of
the source (one data channel per direction, at most one beat per cycle). Bus efficiency in the
reference's sense is ``CYC_XFER / (CYC_XFER + CYC_ARB)``, throughput ``CYC_XFER / ELAPSED``
beats per cycle. A read waiting for its subordinate's data, with no request at an arbiter, is
idle time of the channel, as in the reference (the bus is not reserved while a functional unit
works).

Stall causes
------------

Each stall counter counts the cycles in which its condition of the table above holds. They are
independent of the cycle classes and of each other (one cycle can count in several):

================  ==============================================================================
Counter           Cause
================  ==============================================================================
STALL_ADDR        valid without ready at the port, address channel (ADDR_V)
STALL_DATA        valid without ready at the port, data channel (DATA_V): at a manager port the
                  manager holds RREADY low, or its W beat is not taken; at a subordinate port the
                  R beat is not taken by the response crossbar, or the W beat by the node
STALL_ARB         lost arbitration (LOST)
STALL_WORDER      W-order wait (WORDER), writes only
STALL_REMAP       ID-remapper stall (REMAP), manager ports only: no free entry or the outstanding
                  limit is reached
STALL_ROB         reorder-space stall (ROB), manager reads only: the AR needs reorder space that
                  is not free
STALL_QOS         regulator stall (QOS), manager ports only: the QoS regulator holds the request
                  (byte bucket, transaction bucket or outstanding limit)
STALL_FW          firewall drain (FW), subordinate ports only: the firewall holds the channel for
                  a denied request's ordering or W drain
================  ==============================================================================

TDMA slot use
-------------

Slots are those of the two-level arbiter (``doc/units/arbiter.rst``): each subordinate's AW and
AR channel runs its own frame. Per cycle:

=================  ==============================================================================
Counter            Manager source m / subordinate source s
=================  ==============================================================================
SLOT_OWN_USED      m: a grant to m in m's own slot is taken at some subordinate (OWN_USED);
                   s: a grant to the slot owner is taken at s
SLOT_OWN_UNUSED    m: some subordinate's current slot is reserved for m and m does not request
                   it (OWN_UNU); s: the current slot of s is reserved and its owner does not
                   request
SLOT_OTHER_USED    m: a grant to another manager is taken in a slot reserved for m (OTHER);
                   s: a grant to a manager other than the owner is taken in a reserved slot
=================  ==============================================================================

With TDMA off (frame length 0, the reset state) no slot is reserved and the three counters stay
at 0.

Filter
------

Each group has one filter, chosen by ``GRP_CTRL.FLT_MODE``:

=====  ====================  ==================================================================
Mode   Name                  A transaction matches when
=====  ====================  ==================================================================
0      none                  always
1      ID range              ``ID_LO <= ID <= ID_HI`` (unsigned). ID: the AxID at a manager port
                             (``HK_MGR_ID_W`` bits), the fabric ID ``{manager index, write-table
                             bit, rid}`` at a subordinate port (``HK_FID_W`` bits: 9 in
                             smartnic-main, 5 in bringup-min, with the manager index of the
                             fabric managers, the debug manager's included); zero-extended
                             to 16 bits
2      AxQOS range           ``QOS_LO <= AxQOS <= QOS_HI``. At a manager port the AxQOS at
                             ``mgc`` (the manager's value, before any elevation by the regulator);
                             at a subordinate port the payload's AxQOS
3      address window        ``ADDR_BASE <= AxADDR <= ADDR_LIMIT`` (64-bit bounds, both
                             inclusive; AxADDR of ``HK_ADDR_W`` bits zero-extended)
=====  ====================  ==================================================================

What the filter applies to:

* ``TXNS`` (address handshakes, TXN) and ``TXN_BEATS`` (the sum of AxLEN + 1 of those
  handshakes): only matching transactions count, in every mode.
* Latency statistics (``LAT_COUNT``, ``LAT_SUM``, ``LAT_MIN``, ``LAT_MAX``, the histogram): mode 1
  counts the completions whose ID (``mgc_rid`` / ``mgc_bid`` of the completing beat, which is the
  AxID of the transaction) is in the range; modes 0, 2 and 3 count every completion. A
  completion carries no AxQOS or address, and keeping them per transaction would cost
  ``4 + HK_ADDR_W`` bits per outstanding transaction and manager.
* Every other counter (cycle classes, stalls, slot use) describes the channel as a whole and is
  never filtered: ``CYC_IDLE + CYC_ARB + CYC_XFER`` stays equal to the counted cycles.

Transaction latency
-------------------

Definition (per manager m, at the observation point ``mgc`` of manager m): a read's latency is
the number of cycles from its AR handshake to the handshake of its R beat with RLAST; a write's
latency the number of cycles from its AW handshake to its B handshake. An AR handshake in cycle
10 whose RLAST beat is taken in cycle 14 has latency 4. The R beats of an atomic with read data
(they carry the AW's ID) are not a read: they give no read latency; the atomic's latency is its
write latency, at its B (which the node releases after the last R beat).

Outputs of ``hk_perf_lat`` (``hk_xbar`` names them ``top_lat_rd_valid[m]``,
``top_lat_rd_cycles[16*m+:16]``, ``top_lat_wr_valid[m]``, ``top_lat_wr_cycles[16*m+:16]``):

* ``lat_rd_valid_o``: high in the cycle of the RLAST handshake of a read at ``mgc``, one cycle
  per read; ``lat_rd_cycles_o[15:0]``: its latency, saturated at 65535, valid with it.
* ``lat_wr_valid_o``: high in the cycle of the B handshake at ``mgc``; ``lat_wr_cycles_o``
  alike.

``lat_*_valid_o`` is combinational from the ``mgc`` handshake; ``lat_*_cycles_o`` is a
subtraction of two registers (the time base and a stored issue time), computed in every cycle,
independent of the handshake. A consumer registers both.

Method (exact, no sampling): the unit keeps the issue time (``top_time`` of the handshake cycle)
of every transaction in flight, indexed by the reorder unit's tag of that transaction
(``doc/units/rob.rst``, "Order table"), which is allocated when the remapper accepts the request
and freed when its last response is delivered into the manager-port slice:

1. An AR handshake at ``mgc`` pushes its time into the read issue FIFO (``hk_fifo_sync``, 2
   entries: the manager-port AR slice holds at most 2 requests, and requests leave it in order).
2. When the read remapper accepts the request (node export ``lat_rd_alloc_o`` with the tag
   ``lat_rd_alloc_tag_o``), the FIFO head moves into the tag's entry of the read time table.
3. When a read's RLAST beat enters the manager-port R slice (``lat_r_last_o`` with
   ``lat_r_read_o`` = 1 and the tag ``lat_r_tag_o``), its time is read from the table and pushed
   into the read completion FIFO (2 entries, the R slice's depth) with a read flag; an atomic's
   RLAST beat (``lat_r_read_o`` = 0) pushes an entry with the flag clear.
4. At the RLAST handshake at ``mgc`` the completion FIFO's head is popped: the beat leaves the
   slice in entry order. ``lat_rd_valid_o`` = the handshake and the head's read flag;
   ``lat_rd_cycles_o`` = ``top_time - head time``, saturated.

Writes alike: the AW handshake pushes the write issue FIFO, the write remapper's accept
(``lat_wr_alloc_o``, ``lat_wr_alloc_tag_o``) moves it into the write time table, every B
delivered into the B slice (``lat_b_dlv_o``, ``lat_b_tag_o``) pushes the completion FIFO, the
B handshake at ``mgc`` pops it.

Exactness: the tags name each transaction uniquely from acceptance to delivery, and the slices
keep order, so every completion is paired with its own request. The times are 32 bits (the
shared time base, architecture specification "Shared time base"), so a latency is exact up to
``2**32 - 1`` cycles (8.6 s at 500 MHz); a transaction outstanding longer reports its latency
modulo ``2**32``, saturated. The unit requires full slices on AR, R, AW and B of the manager
port (``HK_MGR_SLICE`` bits 0, 2, 3, 4; both configurations have them); other values stop
elaboration with ``ERROR: hk_perf_lat: ...``.

Storage per manager: ``(HK_MAX_OUT_RD + HK_MAX_OUT_WR) x 32`` bits of time tables (2,048 in
smartnic-main, 256 in bringup-min) and four FIFOs of 2 entries.

Latency histogram and statistics
--------------------------------

For every latency event of its source that passes the filter, a group of a manager port
updates: ``LAT_COUNT += 1``, ``LAT_SUM += cycles`` (48 bits), ``LAT_MIN = min(LAT_MIN,
cycles)``, ``LAT_MAX = max(LAT_MAX, cycles)`` and one of 10 histogram counters. With ``HIST_CFG``
fields ``BIN_W`` (bin width in cycles) and ``BIN_BASE`` (lower bound of bin 0), thresholds
``T_k = BIN_BASE + k x BIN_W`` for k = 0 .. 8 (exact, 20 bits):

==============  ======================================
Counter         Latency L counts here when
==============  ======================================
HIST_UNDER      L < T_0
HIST_k, k=0..7  T_k <= L < T_(k+1)
HIST_OVER       L >= T_8
==============  ======================================

The average latency is ``LAT_SUM / LAT_COUNT`` (software divides). After a clear ``LAT_MIN`` is
0xFFFF and ``LAT_MAX`` 0. Groups of subordinate ports have no latency events: their latency
registers keep their clear values. The thresholds are products of a register with the constants
0 to 8, computed from ``HIST_CFG`` in two register stages of one adder each: ``k x BIN_W`` (a
shift, or one add or subtract of two shifted copies: 3 = 2 + 1, 5 = 4 + 1, 6 = 4 + 2, 7 = 8 - 1),
then ``BIN_BASE + k x BIN_W``; no divide. A ``HIST_CFG`` write whose ``rb_req`` is in cycle T
applies to the latency events of cycles T+1 on.

Counters, width and overflow
----------------------------

Every counter is 32 bits, ``LAT_SUM`` 48 bits (two registers), ``LAT_MIN`` and ``LAT_MAX`` 16
bits. ``PERF_CTRL.SAT`` selects the overflow behaviour of all counters: 0 = wrap (modulo 2**32,
or 2**48 for the sum), 1 = saturate (the counter stays at all ones). In both modes the counter's
bit in ``GRP_OVF`` (``PERF_STATUS.ELAPSED_OVF`` for ``ELAPSED``) is set by an increment that
passes all ones (sticky, write 1 to clear), and ``HK_IRQ_PERF`` gets a one-cycle pulse in a
cycle after any overflow flag of the monitor went from 0 to 1 (``irq_o`` of ``hk_perf``, a
register). ``PERF_CTRL.FREEZE_ON_OVF`` = 1 makes an overflow also set ``PERF_CTRL.FREEZE`` and
``PERF_STATUS.OVF_FROZEN``: counting then stops four cycles after the overflowing event (for
an overflow by an event of cycle t, the events of cycles t to t+3 are counted, those of t+4 and
later are not), so that all groups stop at one cycle and the set stays consistent.

One event per overflow: with ``SAT`` = 1 a counter that an increment took past all ones is
*saturated* (a sticky flag per counter, as for the sum) until a clear or a load of that counter;
its further increments change nothing and are no overflow. So a ``GRP_OVF`` bit cleared by
software stays 0 while its counter stays saturated, no further ``HK_IRQ_PERF`` pulse comes from
it, and after ``FREEZE_ON_OVF`` software can clear ``FREEZE`` and count on with the saturated
counter at all ones. ``SAT`` = 0 does not end a saturation.

Control: start, stop, freeze, snapshot, clear
----------------------------------------------

Counting state: a cycle is *counted* when ``PERF_CTRL.RUN`` = 1 and ``PERF_CTRL.FREEZE`` = 0 for
it. A group counts the events of counted cycles while its ``GRP_CTRL.EN`` = 1. ``ELAPSED``
counts the counted cycles. ``RUN`` is start (1) and stop (0); ``FREEZE`` suspends counting
without changing ``RUN`` (for example while a debugger halts software, or after an overflow).

Timing (exact): for a register write whose ``rb_req`` pulse is in cycle T, the new value of
``RUN``, ``FREEZE`` or ``GRP_CTRL.EN`` applies to the events of cycles T, T+1, ...; the commands
of ``PERF_CMD`` and the counter loads act at the boundary between cycles T-1 and T:

* ``SNAPSHOT``: every group's snapshot copies, ``ELAPSED`` and ``SNAP_TIME`` take the values that
  include the events of the counted cycles up to T-1 and none of cycle T or later, all at the
  same boundary. ``SNAP_TIME`` is ``top_time`` of cycle T. Software then reads the copies at
  leisure; the live counters go on counting.
* ``CLEAR``: every live counter restarts at 0 (``LAT_MIN`` at 0xFFFF, ``LAT_MAX`` at 0) and
  counts the events of cycle T on; the overflow flags and ``OVF_FROZEN`` are cleared. A write
  with both bits takes the snapshot before the clear.
* Counter load: a write to a counter's offset loads the live counter with the written bytes
  (byte strobes honoured); the counter counts the events of cycle T on top of the loaded value.
  This serves overflow tests and software that accumulates over several windows.

Group configuration (``GRP_CTRL`` other than EN, filter registers, ``HIST_CFG``) written while no
cycle is counted (``RUN`` = 0 or ``FREEZE`` = 1) applies to every event counted after it; written
while counting, it applies from an event cycle between T-1 and T+1. Software programs groups
while stopped.

Reads of counter offsets return the snapshot copies, never the live counters, so that one
snapshot gives a consistent set of all groups. The live counters and the snapshot copies are
reset to the clear values (0; ``LAT_MINMAX`` 0x0000_FFFF; ``SNAP_TIME`` 0), so before the first
``SNAPSHOT`` the copies read as a snapshot taken at reset. In the register description the
counter registers are read-only (what a read returns does not change by a write); the load
that a write performs acts on the live counter and shows only in the next snapshot.

Counter threshold trigger
-------------------------

One comparator watches one live counter and gives the trace its second trigger input
(``doc/units/trace.rst``, "Start, stop and triggers"). Registers in the global block
(``doc/registers.rst``, "Performance monitor registers"): ``PERF_THR_SEL`` (0x3020: ``GRP``
[3:0], ``CNT`` [12:8], ``EN`` [31]), ``PERF_THR_VAL`` (0x3024: the threshold ``T``),
``PERF_THR_STATUS`` (0x3028: ``HIT``, W1C). Reset: all 0.

* ``CNT`` selects the live counter of group ``GRP`` whose register is at group offset
  ``0x40 + 4 CNT`` (``CYC_IDLE`` is 0, ``HIST_OVER`` 29). ``CNT`` 18 (``LAT_SUM_HI``) and 19
  (``LAT_MINMAX``), ``CNT`` above 29 and ``GRP`` at or above the configuration's group count name
  no counter: the trigger never pulses; the fields are stored as written.
* With ``EN = 1`` the trigger pulses for one cycle when the selected live counter's value
  crosses upward: it is ``>= T`` and was ``< T`` at the previous comparison. A write to
  ``PERF_THR_SEL`` or ``PERF_THR_VAL`` re-arms it (the previous comparison counts as "below"), so
  a counter that is already ``>= T`` pulses once at the first comparison after the write; a
  counter cleared or loaded below ``T`` re-arms it too. The comparison is unsigned on the 32-bit
  value; it runs whether or not the monitor is counting.
* The pulse follows the counter's value with a fixed lag of 3 cycles (a registered select over
  the counters of each group, a registered select over the groups, then the compare into the
  pulse register): it is high in cycle t+3 when the selected live counter first holds a value
  ``>= T`` in cycle t, so cycle e+7 for an event of cycle e (stated in ``hk_perf``'s header). It
  sets ``HIT`` and drives the trace's ``trig_perf`` input. It raises no interrupt of its own.
  After a write to ``PERF_THR_SEL`` or ``PERF_THR_VAL`` in cycle T, the first comparison is of
  the value the new selection shows in cycle T+1 (pulse at the earliest in cycle T+4); the
  values in the pipeline at the write are not compared. A set of ``HIT`` wins over a W1C of the
  same cycle; ``PERF_CMD.CLEAR`` does not clear it.

Bad programming
---------------

* Bin width 0: every threshold equals ``BIN_BASE``; a latency below it counts in ``HIST_UNDER``,
  every other one in ``HIST_OVER``. ``GRP_STATUS.BAD_BIN`` reads 1 while ``BIN_W`` = 0. The
  other statistics are unaffected.
* A group bound to a port that does not exist (manager index >= ``HK_NUM_MGR`` or subordinate
  index >= ``HK_NUM_SUB``; the field has 3 bits): the group observes no source. All its
  conditions are 0, so it counts every counted cycle as idle and nothing else (the sum identity
  holds). ``GRP_STATUS.BAD_PORT`` reads 1 while so bound.
* Filter ranges with LO > HI, or BASE > LIMIT, match nothing (not an error).
* Offsets in the monitor's range that name no register, and every offset of a group at or above
  ``HK_PERF_GROUPS``, answer with ``rb_err`` = 1 (PSLVERR) and read data 0; a write to a
  read-only register is ignored without error. ``rb_prot`` is not checked: every PPROT is
  accepted.

Registers
---------

The map is in ``doc/registers.rst``, section "Performance monitor registers". The block decodes
0x2000 - 0x30FF: group g at 0x2000 + 0x100 x g, the global block at 0x3000. Every access is
acknowledged (``rb_ack``) in cycle T+3 for a request in cycle T; writes act as "Timing" states,
before the acknowledge.

Number of groups
----------------

``HK_PERF_GROUPS`` is 16 in smartnic-main (the requirements' figure) and 4 in bringup-min.
bringup-min has 2 managers and 3 subordinates, 10 sources; 4 groups observe one complete
transaction path in both directions at once (a manager's read and write source and its
subordinate's read and write source), which is what its bring-up needs, and software rebinds
them between measurements. Each group costs a source select over all sources, 26 counters'
low bits and flags in flops, two words of 32 bits per flop counter (``TXN_BEATS`` and the
latency statistics, live and snapshot) and 32 words of the counter RAM (section "Counter
storage"); 4 groups keep the monitor small beside the 2-manager fabric.

Pipeline and timing
-------------------

::

   cycle t      observed signals (combinational at hk_xbar)
   stage 0      hk_perf_src: one register per source bundle (shared by all groups)
   stage 1      hk_perf_grp: source select (a binary mux tree over the sources by the
                registered source index), gated by EN and the counting state -> register
   stage 2      filter compares, threshold compares, cycle class -> one increment bit per
                counter, the bin one-hot, the latency value -> register
   stage 3      counters: 10-bit increment of the low bits of a RAM-backed counter (+1),
                32-bit increment of TXN_BEATS (+AxLEN+1), load / clear / saturate select;
                LAT_SUM as a 32-bit lower part whose carry is registered into a 16-bit upper
                part; min/max compare; snapshot copy (the low bits and flags; the upper bits
                reach the counter RAM by the flush, section "Counter storage")

The commands travel through stages 0 to 2 beside the events, so that each acts on exactly the
events of cycle T on. Every stage is one level of selects or one compare or one 32-bit
increment between registers: at 500 MHz on ASAP7 (slow corner) a 32-bit add takes about 1.1 ns
of the 2 ns cycle. The 48-bit sum is split so that no adder exceeds 32 bits; its snapshot copy
takes the upper part plus the pending carry, so it is exact at the snapshot boundary. With
``SAT`` = 1 a sum that overflowed reads all ones from a sticky flag (cleared by a clear or a load
of the sum). The source select over 32 sources (smartnic-main) is a 5-level tree of 2:1
selects of registered inputs.

Hazards:

* The latency event enters stage 0 in the cycle of its handshake, so the latency statistics and
  the cycle counters see the same cycle numbering.
* A counter load and the events of the same cycle T add (load value plus the events of T).
* The overflow flag is set at the end of the cycle of the update that overflowed; the flags of
  all groups are ORed in a register stage before they set ``FREEZE``, which gates stage 1:
  hence the 4 cycles stated above.

Counter storage
---------------

Of the 30 register slots of a group, 26 are event counters that add at most 1 per cycle:
``CYC_*``, ``TXNS``, the stall and slot counters, ``LAT_COUNT`` and the ten histogram bins
(``HK_PERF_RAM_CNT`` in ``hk_perf.vh``). Each of them keeps its value in two parts, so that the
wide state sits in one RAM behind the RAM wrapper and only narrow state sits in flops:

* in flops (``hk_perf_bank``, per counter): the low 10 bits ``lo``, a pending carry ``cp``, ``z``
  (the RAM word reads as zero: after a clear or reset), ``f1`` (the upper bits in the RAM are
  all ones) and the saturation flag; for the snapshot its low 10 bits and the ``cp``, ``z`` and
  saturation flags at the snapshot, and ``sp`` (its upper bits are not yet in the RAM);
* in the counter RAM (``hk_perf_store``, one ``hk_ram_2p`` of ``32 x GROUPS`` words of 44 bits,
  word ``{group, counter index}``): the upper 22 bits of the live value and of the snapshot.

The live value is ``{hi, lo}`` with ``hi`` = all ones when saturated, ``cp`` when ``z``, else the
RAM's upper bits plus ``cp``; the snapshot alike from its own flags. Every counter update of
stage 3 (increment, clear, load, saturate, overflow, snapshot) acts on the flops in the same
cycle as ``hk_perf_cnt`` would: an increment that carries out of ``lo`` sets ``cp``, and it is an
overflow when the upper bits are all ones (``f1``). So the overflow flags, ``FREEZE_ON_OVF``,
the interrupt and every read keep the cycle rules of the sections above.

Flush: a pointer walks all words in turn; the read word (F0), its value plus one and its
compares with all ones (F1) meet the group's flags in F2, which writes back
``live + cp`` (or ``cp`` when ``z``) and, while ``sp``, the snapshot's upper bits from the same
old word, then clears ``cp``, ``z`` and ``sp``: one read-modify-write per cycle, pipelined in
three stages (F1 is one 22-bit increment from the RAM output, F2 selects and an OR of the
groups' words into the write port).

Why ``cp`` never has to hold two carries: a second carry needs 2**10 = 1,024 increments after
the first, at most one per cycle. The pointer visits each of the ``32 x GROUPS`` words (512 in
smartnic-main, 128 in bringup-min) once per round; a register access takes at most one read
slot of the pointer (below), and the register bus holds one request at a time, at least four
cycles apart (``hk_regs`` starts the next after the acknowledge), so at least three of four
cycles read for the flush: a round takes at most 512 x 4 / 3 = 683 cycles, and the commits of
one word are at most 684 cycles apart (one cycle of hold, below), fewer than 1,024. A load of
the counter replaces a commit (it writes the word itself). ``TXN_BEATS`` (up to 256 per cycle)
and the latency sum, minimum and maximum stay in flops (``hk_perf_cnt``, ``hk_perf_lstat``).

Accesses of the register block (each in a cycle without a flush read, with the word written
in the cycle before forwarded, since the RAM returns the old word then):

* a read of a counter offset (request cycle T) reads its word in T; in T+1 the group forms the
  snapshot value (the RAM's snapshot bits, or while ``sp`` the live bits with the snapshot's
  flags) with the snapshot's low bits and registers it as before: the acknowledge stays at T+3;
* a counter load reads its word in the cycle before its stage-3 cycle; in the stage-3 cycle
  the unwritten bytes come from the live value and the load writes the new word (live bits,
  and the snapshot bits if ``sp``); a flush entry of that word in F2 is dropped;
* in the stage-3 cycle of a command (``SNAPSHOT``, ``CLEAR``) or a load F2 holds (it commits
  one cycle later, with the flags the command has set), and the pointer does not read in the
  cycle before;
* a write to ``PERF_THR_SEL`` in cycle T reads the newly selected word in T; from T+1 the store
  keeps that word's live bits, updated by every write of it, as the trigger's stage A (the
  group gives the low bits and flags), so the trigger keeps its lag of 3 cycles.

Reset: ``z`` and ``sp`` are set with the snapshot's ``z``, so live counters and snapshot copies
read 0 before the RAM has been written (it has no reset); the first round writes every word.

Exports added to other units
----------------------------

Output ports only, without a change of behaviour:

* ``hk_sub_arb``: ``evt_req_o[NUM_MGR]`` (the request vector), ``evt_take_o[NUM_MGR]`` (the
  request taken this cycle, one-hot or zero: ``req_ready_o``), ``evt_lvl1_o`` (the grant is a
  first-level grant), ``evt_owner_o[NUM_MGR]`` (owner of the current slot, one-hot or zero),
  ``evt_reserved_o``.
* ``hk_xbar_req``: the same per subordinate and channel, ``arb_evt_req_o[2*NUM_SUB][NUM_MGR]``,
  ``arb_evt_take_o``, ``arb_evt_lvl1_o[2*NUM_SUB]``, ``arb_evt_owner_o``,
  ``arb_evt_reserved_o`` (bit order of the other ``arb_evt_*``: index 2s for AW of s, 2s+1 for AR),
  and ``w_order_wait_o[NUM_SUB][NUM_MGR]`` (bit s*NUM_MGR+m: ``wow[s][m]``). The request
  crossbar's ``NUM_MGR`` is the fabric managers' count (``NUM_FMGR``, the debug manager last), so
  ``hk_perf`` takes these vectors with its parameter ``NUM_FMGR`` (= ``NUM_MGR + 1``, checked):
  the manager-port sources read bits m < ``NUM_MGR`` (a grant to any other fabric manager, the
  debug manager's too, counts as lost arbitration for manager m), the subordinate sources OR
  over all ``NUM_FMGR`` bits, so the debug manager's arbitration is seen at the subordinate
  ports only.
* ``hk_rob_rd`` / ``hk_rob_wr``: the allocated tag ``alloc_tag_o`` and the delivered tag
  ``dlv_valid_o``, ``dlv_tag_o`` (and a ``TAG_W`` parameter, checked); through ``hk_mgr_rd_path`` / ``hk_mgr_wr_path`` to
  ``hk_mgr_node``: ``lat_rd_alloc_o``, ``lat_rd_alloc_tag_o``, ``lat_r_last_o``,
  ``lat_r_read_o``, ``lat_r_tag_o``, ``lat_wr_alloc_o``, ``lat_wr_alloc_tag_o``,
  ``lat_b_dlv_o``, ``lat_b_tag_o``.

Integration
-----------

``hk_xbar`` instantiates one ``hk_perf_lat`` per manager and one ``hk_perf``, both on ``aclk``
with the fabric reset and the shared time base ``top_time``, and connects the monitor to the
register bus (``top_rb_*_perf``; ``rb_prot`` is not connected, the monitor does not check it) and
``irq_o`` to ``irq_evt_i[HK_IRQ_PERF]`` of ``hk_regs``. The QOS input of a manager source is
the OR of that manager's regulator outputs ``evt_*_stall_*_o`` of the direction; the FW input
of a subordinate source is the firewall's ``evt_ar_drain_o`` / ``evt_aw_drain_o``.

Implementation and area
-----------------------

Measured with the parameter sets of the two configurations' ``hk_perf`` instance (all scalar,
so no wrapper is needed): bringup-min ``make synth-unit SYN_TOP=hk_perf SYN_CFG=bringup_min
SYN_PARAMS="NUM_MGR 2 NUM_FMGR 3 NUM_SUB 3 GROUPS 4 ADDR_W 32 MGR_ID_W 4 FID_W 5"``, smartnic-main
the same with ``SYN_CFG=smartnic_main SYN_PARAMS="NUM_MGR 8 NUM_FMGR 9 NUM_SUB 8 GROUPS 16 ADDR_W
40 MGR_ID_W 8 FID_W 9"`` (ASAP7, slow corner, 500 MHz, before placement; cells are mapped cells,
the RAM tiles counted apart):

=====================================  ==================  ===================  ============
Design                                 Cells (macros)      Worst reg-to-reg     Measured by
                                                           slack
=====================================  ==================  ===================  ============
bringup-min, before (flop counters)    70,920 (0)          +834.5 ps            synth-unit
bringup-min, after (counter RAM)       55,706 (2)          +737.2 ps            synth-unit
smartnic-main, before                  not finished        stopped for time     (breakdown)
smartnic-main, after                   not run             (breakdown below)    (breakdown)
=====================================  ==================  ===================  ============

Breakdown by module (Yosys ``read_slang`` of ``rtl/perf``, then ``synth -top <module> -noabc``
and ``stat`` per module with that module's parameters; generic cells, flops in brackets; the
RAM tiles as black boxes, ``fakeregfile_64x64``: 2 in bringup-min, 8 in smartnic-main):

===========================  ===================  ===================  ===================
Module                       bringup-min before   smartnic-main        after (bringup-min /
                                                  before               smartnic-main)
===========================  ===================  ===================  ===================
``hk_perf_grp``, per group   17,870 (2,600)       22,788 (2,616)       13,482 (1,651) /
                                                                       15,736 (1,667)
  with the mux-tree source   17,158               19,412               (included above)
  select and the ADDR_W
  compare only
  of which counters          8,868: 27 x          8,868                ``hk_perf_bank`` 4,863
                             ``hk_perf_cnt``                           (741), ``TXN_BEATS``
                             (291 each, 329 for                        329, ``hk_perf_lstat``
                             TXN_BEATS) and                            973
                             ``hk_perf_lstat``
                             (973)
``hk_perf_store``            (none)               (none)               838 (188) / 2,054
                                                                       (196)
``hk_perf_src``              1,017 (681)          5,864 (2,696)        unchanged
``hk_perf_regs``             1,366 (382)          1,912 (381)          1,387 / 1,933
``hk_perf_thr``              425 (40)             740 (40)             653 / 1,098
whole ``hk_perf``            71,791 (11,499)      about 373,000        about 57,800 /
                                                  (sum of the above)   262,700 (sums)
===========================  ===================  ===================  ===================

The mux-tree source select and the address compare at ``ADDR_W`` took ``hk_perf_grp`` from
22,788 to 19,412 cells per group in smartnic-main (17,870 to 17,158 in bringup-min), the
counter storage from 19,412 to 15,736 per group (flops 2,616 to 1,667; the counters themselves
from 8,868 to 6,165) plus one ``hk_perf_store``. The budget
of about 40,000 cells for 16 groups in smartnic-main is not met by the behaviour-preserving
remedies: the 16 source selects alone (a 32:1 select of the 101-bit bundle per group, about
3,100 cells each) take more than it, and the stage registers, filters and histogram thresholds
of a group stay. Of the 15,736 cells per group in smartnic-main, the bank has 4,863 (741
flops), ``TXN_BEATS`` and the latency statistics 1,302, the histogram thresholds about 2,100,
and the source select, stage registers, filters and configuration registers the rest.

Not built, because each changes what software sees on the register page:

* ``CYC_IDLE`` derived as ``ELAPSED - CYC_ARB - CYC_XFER``: the identity holds only for a group
  enabled through the whole window; with ``EN`` changed while counting, a load of ``CYC_ARB``,
  ``CYC_XFER`` or ``ELAPSED``, a saturated ``CYC_ARB`` or ``CYC_XFER``, and for ``CYC_IDLE``'s own
  overflow flag and its ``FREEZE_ON_OVF`` cycle, the derived value differs, and an offset that
  repairs it is itself a counter of the group's counted cycles. In the counter RAM ``CYC_IDLE``
  costs one bank counter (10 low bits, 4 flags, the snapshot's 10 bits and 4 flags and their
  increment and selects, about 1/26 of the bank), so deriving it would save little.
* No snapshot copy (the freeze as the consistent read): saves per group the snapshot copies of
  ``TXN_BEATS`` and the latency statistics (520 cells in smartnic-main, measured with the
  snapshot command tied off) and the bank's snapshot state (26 x 14 flops with their selects,
  not measured apart), and half of each RAM word (the same number of 64-bit tiles).
* Histogram bins as powers of two: saves the threshold registers, the products and their
  adders and compares against registered thresholds: 2,100 cells per group in smartnic-main
  (15,736 to 13,636, measured with constant power-of-two thresholds in place of the computed
  ones).
* The threshold trigger as the selected counter's overflow after a software preload: saves
  ``hk_perf_thr`` (1,098 cells in smartnic-main), the group's stage-A selects and registers
  (459 cells per group, measured with them tied off) and the store's shadow of the selected
  word; an overflow select of one bit per group would replace them.

Verification notes
------------------

The top-level tests reconcile every counter against the testbench's own count of the
conditions above, from the named signals and the scoreboard, over a counting window that the
testbench delimits by the cycles T of its own ``rb_req`` pulses. The unit's own smoke checks are
not the unit's verification: ``dv/unit/perf`` drives ``hk_perf`` alone (bringup-min sizes, three
seeds) with random per-cycle conditions and compares every counter of four groups with its own
count of the tables above; the manager-node unit testbench (``dv/unit/node``) runs
``hk_perf_lat`` beside the node and compares every latency with a per-ID model of its own.
