Performance monitor and transaction latency (``rtl/perf``)
==========================================================

The performance monitor counts, per *counter group*, what happens at one port of the crossbar
in one direction: data beats, the cycle accounting of idle, arbitration and transfer time,
stall cycles by cause, TDMA slot use, transactions that pass a filter, and a latency histogram
with minimum, maximum, sum and count. The per-transaction latency unit measures, per manager,
the cycles from each request to its completion; the monitor's histograms and the trace unit
use it. Both only observe: no signal of the monitor or of the latency unit reaches a ready,
a valid or a payload of the fabric, so nothing in the counter path can stall traffic.

Register reads return the live counters; the global ``FREEZE`` stops every group at one cycle
boundary and so gives the consistent read (section "Control"). The wide part of every event
counter sits in one two-port RAM behind the RAM wrapper (section "Counter storage").

Files and modules
-----------------

==================  ===========================================================================
Module              Function
==================  ===========================================================================
``hk_perf``         The monitor: the shared observation registers (stage 0), ``HK_PERF_GROUPS``
                    groups, the counter RAM, the global control and the register block on the
                    ``rb_`` bus; the threshold trigger's overflow select.
``hk_perf_src``     Stage 0: forms the condition bits of every source once (section
                    "Observation points") and registers them.
``hk_perf_grp``     One counter group: its configuration registers, overflow flags and read
                    data; instantiates ``hk_perf_sel``, ``hk_perf_bank``, ``hk_perf_acc``
                    (``TXN_BEATS``) and ``hk_perf_lstat``.
``hk_perf_sel``     The group's source selects, filter, classification and histogram bin
                    (stages 1 and 2, section "Source binding").
``hk_perf_acc``     A 32-bit flop counter with load, clear, wrap or saturate and overflow:
                    ``TXN_BEATS`` of each group and ``ELAPSED``.
``hk_perf_bank``    The low bits and flags of the RAM-backed counters of one group (section
                    "Counter storage"): increment, overflow, saturation, clear and load.
``hk_perf_store``   The counter RAM (``hk_ram_2p``), its flush pointer and commit stage, and
                    the counter reads and loads of the register block.
``hk_perf_lstat``   The latency statistics of one group: the 48-bit sum (pipelined), minimum
                    and maximum.
``hk_perf_regs``    The register block: ``rb_`` decode, global control and status, ``ELAPSED``,
                    command pipeline, read-data collection, the interrupt pulse, the trigger's
                    status.
``hk_perf_lat``     Per-transaction latency of one manager (section "Transaction latency"), two
                    ``hk_perf_lat_dir`` (read, write).
==================  ===========================================================================

Shared definitions: ``rtl/include/hk_perf.vh`` (register offsets, field positions, counter
indices and their RAM slots, condition-bit layout, widths, reset values).

Reference: the cycle accounting follows Lahtinen, "Design and Analysis of Interconnection
Architectures for On-Chip Digital Systems", section 8.2 "Performance of HIBI", which measures a
bus by its clock cycles, its reserved clock cycles and its clock cycles transmitting data
(bus efficiency and throughput, equations 8.1 and 8.2); the TDMA slot terms follow its section
6.3 "Arbitration of HIBI" (time frame, reserved timeslots, competition for the cycles that a
slot owner does not use). The overflow-after-preload threshold follows the event counters of
the Arm Architecture Reference Manual for A-profile architecture, "The Performance Monitors
Extension": software writes a counter with ``2**32 - N`` and is signalled by its overflow after
N events.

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
LOST      OR over s of (``req[s][m]`` and             OR over m of ``take[s][m]``, and some
          ``take[s][k]`` for some k != m)             other manager has ``req[s][k]`` without
                                                      ``take[s][k]``
WORDER    write: OR over s of ``wow[s][m]``;          write: OR over m of ``wow[s][m]``; read: 0
          read: 0
REMAP     read: ``rd_stall_full_o`` of node m;        0
          write: ``wr_stall_full_o``
ROB       read: ``rd_stall_dest_o`` or                0
          ``rd_stall_space_o`` of node m; write: 0
QOS       read: the regulator's ``evt_rd_stall_o``    0
          (OR of ``evt_rd_stall_bytes_o``,
          ``_txns_o``, ``_out_o``); write:
          ``evt_wr_stall_o``
FW        0                                           read: the firewall's ``evt_ar_drain_o``;
                                                      write: ``evt_aw_drain_o``
OWN_USED  OR over s of (``take[s][m]`` and            ``lvl1[s]`` and a grant taken at s
          ``lvl1[s]``)                                (``evt_own_used_o``)
OWN_UNU   OR over s of (``owner[s][m]`` and not       the slot is reserved and its owner does
          ``req[s][m]``)                              not request (``evt_own_unused_o``)
OTHER     OR over s of (``owner[s][m]``,              a grant taken at s that is not a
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

Arbiter terms arrive one cycle late: the arbiters register their event outputs (arbiter
specification, "Events"), so ``req[s][m]``, ``take[s][m]``, ``lvl1[s]``, ``owner[s][m]`` and
"slot reserved" that reach the monitor in cycle t describe the arbitration of cycle t-1. The
monitor counts every condition in the cycle it arrives at stage 0 and never realigns them:
REQ of a subordinate source, LOST, OWN_USED, OWN_UNU and OTHER of every source therefore
describe the cycle before the BEAT, ADDR_V and DATA_V of the same counted cycle. Every class
and counter below is defined on the bits as they arrive, so the identities of the next section
hold exactly on any counting window; a window shifts the arbiter terms by one cycle against
the data beats (a request taken in the last cycle before ``FREEZE`` is counted in the next
window).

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
               or taken (the reference's reserved cycles without data: the channel is contended
               for, but no data moves)
idle           neither: no data beat and no request at an arbiter
=============  ================================================================================

``CYC_ARB`` and ``CYC_XFER`` are counters. ``CYC_IDLE`` is not: it has no state of its own and
a read returns

``CYC_IDLE = (ELAPSED - CYC_ARB - CYC_XFER) mod 2**32``

from the values of the three in the same cycle (the read's sampling cycle, section
"Registers"). It equals the group's idle cycles when, since ``ELAPSED``, ``CYC_ARB`` and
``CYC_XFER`` were last cleared together (``PERF_CMD.CLEAR`` or reset):

* the group's ``GRP_CTRL.EN`` was 1 in every counted cycle (a cycle counted by ``ELAPSED``
  while the group is disabled reads as idle);
* none of the three was loaded (a load shifts ``CYC_IDLE`` by the difference);
* none of the three saturated (``PERF_CTRL.SAT`` = 1; a saturated term enters the formula at
  all ones).

Outside these conditions ``CYC_IDLE`` is the formula above, nothing else. ``CYC_IDLE`` cannot
overflow (``GRP_OVF`` bit 0 reads 0), a write to its offset is ignored without error, and the
threshold trigger cannot select it. ``CYC_XFER`` equals the data beats of the source (one data
channel per direction, at most one beat per cycle). Bus efficiency in the reference's sense is
``CYC_XFER / (CYC_XFER + CYC_ARB)``, throughput ``CYC_XFER / ELAPSED`` beats per cycle. A read
waiting for its subordinate's data, with no request at an arbiter, is idle time of the channel,
as in the reference (the bus is not reserved while a functional unit works).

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

Slots are those of the two-level arbiter (arbiter specification, "Frame and slots (first level)"): each subordinate's AW and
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

Source binding
--------------

A group observes one source, chosen by ``GRP_CTRL.SUB`` (0 manager port, 1 subordinate port),
``GRP_CTRL.PORT`` and ``GRP_CTRL.DIR`` (0 read, 1 write). Which ports a group can observe is
set by the parameter ``BIND`` of ``hk_perf`` (``PERF_INFO.BIND``): group g can observe port p
(of either kind) when ``p mod BIND = g mod BIND``.

* bringup-min: ``BIND`` = 1: every group can observe every one of the 10 sources.
* smartnic-main: ``BIND`` = 8: group g observes manager port ``g mod 8`` or subordinate port
  ``g mod 8``, either direction (4 sources); groups g and g + 8 share these 4 sources, so any
  two of them (for example both directions of one manager port, or a manager port's reads and
  its subordinate's reads at the same index) are observed at once, and every one of the 32
  sources is observable.

A binding outside this rule, or to a port that does not exist, is a bad binding (section "Bad
programming"). Why the rule: the group's source select carries the transaction and latency
fields (AxID, AxQOS, AxADDR, AxLEN, latency, completion ID: 86 bits in smartnic-main) beside
the 15 condition bits, and a select over all 32 sources costs about 31 two-input selects per
bit and group, more than the whole budget of the 16 groups; over 4 sources it costs 3.

Source-select structure: the condition bits of every source are formed once, in
``hk_perf_src`` (the OR over the arbiters and the channel handshakes of the table above), and
registered there (stage 0, ``15 x NSRC`` flops). Each group has two selects over its candidate
sources, both a balanced tree of two-input selects on the registered binding (``SUB``,
``PORT``, ``DIR``): the condition bits from the stage-0 registers (in cycle t + 1 for the
events of cycle t), and the transaction and latency fields straight from the observed signals
(in cycle t), which the group compares with its filter and registers (stage 1) beside its
selected condition bits. The fields are not registered per source: they matter only with their
TXN or LAT bit, and the group's stage-1 register holds them for one cycle.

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
                             fabric managers, the debug manager's included), zero-extended to
                             ``ID_W`` = max(``HK_MGR_ID_W``, ``HK_FID_W``) bits
2      AxQOS range           ``QOS_LO <= AxQOS <= QOS_HI``. At a manager port the AxQOS at
                             ``mgc`` (the manager's value, before any elevation by the regulator);
                             at a subordinate port the payload's AxQOS
3      address window        ``ADDR_BASE <= AxADDR <= ADDR_LIMIT``: bounds of ``BND_W`` =
                             max(``HK_ADDR_W``, 33) bits (40 in smartnic-main, 33 in
                             bringup-min), both inclusive, byte-exact, AxADDR zero-extended
=====  ====================  ==================================================================

``ID_LO`` and ``ID_HI`` hold ``ID_W`` bits (9 in smartnic-main, 5 in bringup-min), the address
bounds ``BND_W`` bits: the register bits above them read 0 and ignore writes, so a bound
written above the field's range keeps only its low bits. With ``HK_ADDR_W`` = 32 the _HI
registers hold one bit, so that a base at or above 2**32 matches nothing and the reset limit
(all ones, ``0x1_FFFF_FFFF``) covers every address.

What the filter applies to:

* ``TXNS`` (address handshakes, TXN) and ``TXN_BEATS`` (the sum of AxLEN + 1 of those
  handshakes): only matching transactions count, in every mode.
* Latency statistics (``LAT_COUNT``, ``LAT_SUM``, ``LAT_MIN``, ``LAT_MAX``, the histogram): mode 1
  counts the completions whose ID (``mgc_rid`` / ``mgc_bid`` of the completing beat, which is the
  AxID of the transaction) is in the range; modes 0, 2 and 3 count every completion. A
  completion carries no AxQOS or address, and keeping them per transaction would cost
  ``4 + HK_ADDR_W`` bits per outstanding transaction and manager.
* Every other counter (cycle classes, stalls, slot use) describes the channel as a whole and is
  never filtered.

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
(reorder buffer specification, "Order table"), which is allocated when the remapper accepts the request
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
updates: ``LAT_COUNT += 1``, ``LAT_SUM += L`` (48 bits), ``LAT_MIN = min(LAT_MIN, L)``,
``LAT_MAX = max(LAT_MAX, L)`` and exactly one of the 10 histogram counters ``HIST_0`` to
``HIST_9``, where L is the event's latency (16 bits, saturated at 65535).

The bins are powers of two. ``HIST_CFG.SHIFT`` (S, 4 bits, 0 to 15; reset 0) sets the lower
edge of bin 1 to ``2**S`` cycles:

==============  ==================================================
Counter         Latency L counts here when
==============  ==================================================
HIST_0          ``L < 2**S``
HIST_j, 1..8    ``2**(S+j-1) <= L < 2**(S+j)``
HIST_9          ``L >= 2**(S+8)``
==============  ==================================================

Bins whose lower edge is above 65535 never count (for S > 8, ``HIST_9`` and the bins j with
``S + j - 1 > 15``). Hardware: with p = the position of L's leading one plus 1 (p = 0 for
L = 0, 1 to 16 otherwise: one leading-one detect of 16 bits), the bin is 0 when ``p <= S``,
else ``min(p - S, 9)``: a 5-bit subtract and compare, no product and no threshold register.
Examples with S = 2: latencies 0 to 3 count in ``HIST_0``, 4 to 7 in ``HIST_1``, 512 to 1023
in ``HIST_8``, 1024 and more in ``HIST_9``.

``LAT_COUNT`` equals the sum of the ten histogram counters while none of them was loaded or
saturated. The average latency is ``LAT_SUM / LAT_COUNT`` (software divides). After a clear
``LAT_MIN`` is 0xFFFF and ``LAT_MAX`` 0. Groups of subordinate ports have no latency events:
their latency registers keep their clear values. A ``HIST_CFG`` write whose ``rb_req`` is in
cycle T applies to the latency events of cycles T on (the bin is computed in stage 2, in T+1
for the events of T, from the register written at the end of T).

Counters, width and overflow
----------------------------

Every counter is 32 bits, ``LAT_SUM`` 48 bits (two registers), ``LAT_MIN`` and ``LAT_MAX`` 16
bits. An *update* is the change of one counter in one cycle: the events of the cycle (at most
1 for a RAM-backed counter and ``ELAPSED``, AxLEN + 1 for ``TXN_BEATS``, L for ``LAT_SUM``),
added to its value V (after a load or a clear of the same cycle, to the loaded or cleared
value). ``PERF_CTRL.SAT`` selects for all counters:

* ``SAT`` = 0, wrap: the counter becomes ``(V + n) mod 2**32`` (``2**48`` for the sum). The
  update is an *overflow* when ``V + n`` exceeds all ones (it carries out).
* ``SAT`` = 1, saturate: the counter becomes ``min(V + n, all ones)``. The update is an
  overflow when V is below all ones and ``V + n`` reaches or exceeds all ones: the update that
  takes the counter to all ones. A counter at all ones keeps its value and has no further
  overflow, until a clear or a load takes it below all ones.

So each saturation gives exactly one overflow, without a sticky flag: a ``GRP_OVF`` bit cleared
by software stays 0 while its counter stays at all ones, and after ``FREEZE_ON_OVF`` software
can clear ``FREEZE`` and count on with the saturated counter. ``SAT`` applies to the update of
its cycle only: a counter that reached all ones in wrap mode and then sees ``SAT`` = 1 stays at
all ones without an overflow; one at all ones that sees ``SAT`` = 0 wraps at its next event and
that is an overflow.

Every overflow sets the counter's bit in ``GRP_OVF`` (``PERF_STATUS.ELAPSED_OVF`` for
``ELAPSED``; sticky, write 1 to clear; a set wins over a clear of the same cycle), and
``HK_IRQ_PERF`` gets a one-cycle pulse in a cycle after any overflow flag of the monitor went
from 0 to 1 (``irq_o`` of ``hk_perf``, a register). ``PERF_CTRL.FREEZE_ON_OVF`` = 1 makes an
overflow also set ``PERF_CTRL.FREEZE`` and ``PERF_STATUS.OVF_FROZEN``: for an overflow by an
event of cycle t, the events of cycles t to t+3 are counted, those of t+4 and later are not,
so that all groups stop at one cycle and the set stays consistent.

Control: start, stop, freeze, clear
-----------------------------------

Counting state: a cycle is *counted* when ``PERF_CTRL.RUN`` = 1 and ``PERF_CTRL.FREEZE`` = 0 for
it. A group counts the events of counted cycles while its ``GRP_CTRL.EN`` = 1. ``ELAPSED``
counts the counted cycles. ``RUN`` is start (1) and stop (0); ``FREEZE`` suspends counting
without changing ``RUN`` (for example while a debugger halts software, or after an overflow).

Timing (exact): for a register write whose ``rb_req`` pulse is in cycle T, the new value of
``RUN``, ``FREEZE`` or ``GRP_CTRL.EN`` applies to the events of cycles T, T+1, ...; the clear and
the counter loads act at the boundary between cycles T-1 and T:

* ``PERF_CMD.CLEAR``: every counter restarts at 0 (``LAT_MIN`` at 0xFFFF, ``LAT_MAX`` at 0),
  ``ELAPSED`` included, and counts the events of cycle T on; the overflow flags and
  ``OVF_FROZEN`` are cleared.
* Counter load: a write with all four byte strobes to a counter's offset (``ELAPSED``, or a
  group counter other than ``CYC_IDLE``) loads the counter with the written value; the counter
  counts the events of cycle T on top of the loaded value (one update, section "Counters,
  width and overflow"). A write to a counter offset with any strobe low is ignored without
  error. This serves overflow tests, the threshold trigger and software that accumulates over
  several windows.

There is no snapshot copy. ``PERF_CMD`` bit 0 (formerly ``SNAPSHOT``) is reserved: a write of 1
has no effect; the offset of ``SNAP_TIME`` (0x3018) names no register (``rb_err``, read data 0);
``ELAPSED`` reads the live counter like every other counter. Reads of counter offsets return the
live counters at the read's sampling cycle (section "Registers"). The consistent read of all
groups is: write ``PERF_CTRL`` with ``FREEZE`` = 1 (in cycle T), read the counters, write
``FREEZE`` = 0 (in cycle T'): every counter then holds exactly the events of the counted cycles
before T, and counting resumes with the events of T'. The pipeline drains before the first read
after the freeze can sample (the next request is at least 7 cycles after T, section
"Registers"). Reading while counting returns each counter at its own read's sampling cycle.

Group configuration (``GRP_CTRL`` other than EN, filter registers, ``HIST_CFG``) written in
cycle T applies to the events of cycles T+1 and later; the events of cycle T may see it in part
(their condition bits are selected in T+1 by the new binding, their fields were selected and
filtered in T by the old one; ``HIST_CFG`` applies to the latency events of T already).
Software programs groups while no cycle is counted (``RUN`` = 0 or ``FREEZE`` = 1), then every
counted event sees the new configuration.

Reset: every counter, ``ELAPSED`` and every flag resets to its clear value; the counter RAM has
no reset and is never read before it is written (section "Counter storage").

Counter threshold trigger
-------------------------

The trigger gives the trace its second trigger input (trace specification, "Start, stop and
triggers") when a chosen counter overflows; the threshold is set by preloading that counter.
Registers in the global block (register map, "Performance monitor registers"):
``PERF_THR_SEL`` (0x3020: ``GRP`` [3:0], ``CNT`` [12:8], ``EN`` [31]; other bits read 0) and
``PERF_THR_STATUS`` (0x3028: ``HIT`` [0], W1C). Reset: all 0. ``PERF_THR_VAL`` (0x3024) no
longer exists: its offset names no register.

* ``CNT`` selects the counter of group ``GRP`` whose register is at group offset
  ``0x40 + 4 CNT`` and whose overflow sets ``GRP_OVF`` bit ``CNT``. ``CNT`` 0 (``CYC_IDLE``,
  derived), 18 (``LAT_SUM_HI``: the sum's overflow is ``CNT`` 17), 19 (``LAT_MINMAX``), ``CNT``
  above 29 and ``GRP`` at or above the configuration's group count name no overflow: the trigger
  never pulses; the fields are stored as written.
* With ``EN`` = 1 the trigger pulses for one cycle for every overflow of the selected counter
  (section "Counters, width and overflow"): high in cycle t+4 for an overflow by an event of
  cycle t (the overflow is formed in the counter update of cycle t+2, registered in the group
  in t+3, selected by ``GRP`` and ``CNT`` into the pulse register). It sets ``HIT`` and drives
  the trace's ``trig_perf`` input; it raises no interrupt of its own (the overflow's
  ``HK_IRQ_PERF`` pulse is the counter's, as for every overflow). A set of ``HIT`` wins over a
  W1C of the same cycle; ``PERF_CMD.CLEAR`` does not clear it. A write to ``PERF_THR_SEL`` in
  cycle T applies to the overflows registered in cycle T+2 on.
* Usage, for a trigger after N events of a counter (1 <= N <= ``2**32 - 1``): with ``SAT`` =
  0, load the counter with ``2**32 - N``: the Nth event wraps it to 0 and is the overflow; with
  ``SAT`` = 1 load ``2**32 - 1 - N``: the Nth event takes it to all ones. ``TXN_BEATS`` and
  ``LAT_SUM`` overflow at the update that passes (or, saturating, reaches) the bound, so N counts
  beats or cycles there.

What it replaces: a threshold register and a 32-bit compare against a selected live counter,
which needed a 30:1 select of 32-bit values in every group and a 16:1 select over the groups;
the overflow select is one bit per counter.

Bad programming
---------------

* A group bound to a port that does not exist (manager index >= ``HK_NUM_MGR`` or subordinate
  index >= ``HK_NUM_SUB``; the field has 3 bits), or to a port p with ``p mod BIND`` different
  from ``g mod BIND`` (section "Source binding"): the group observes no source. All its
  conditions are 0, so it counts nothing but its derived ``CYC_IDLE``, which follows
  ``ELAPSED``. ``GRP_STATUS.BAD_PORT`` reads 1 while so bound.
* Any ``HIST_CFG.SHIFT`` is valid (section "Latency histogram and statistics");
  ``GRP_STATUS`` bit 1 (formerly ``BAD_BIN``) reads 0.
* Filter ranges with LO > HI, or BASE > LIMIT, match nothing (not an error).
* Offsets in the monitor's range that name no register (among them 0x3018 and 0x3024), and
  every offset of a group at or above ``HK_PERF_GROUPS``, answer with ``rb_err`` = 1 (PSLVERR)
  and read data 0; a write to a read-only register, to ``CYC_IDLE``, or to a counter with a
  strobe low is ignored without error. ``rb_prot`` is not checked: every PPROT is accepted.

Registers
---------

The block decodes 0x2000 - 0x30FF: group g at 0x2000 + 0x100 x g, the global block at 0x3000
(register map, "Performance monitor registers", which this section states in full for the
monitor). Every access whose ``rb_req`` is in cycle T is acknowledged (``rb_ack``) in cycle T+4
with its read data; writes act as section "Control" states, before the acknowledge. A read
*samples* in cycle T+2: every register it returns (counters, ``ELAPSED``, ``CYC_IDLE``'s three
terms, flags, configuration) is the value held in cycle T+2, which for a counter includes the
events of the counted cycles up to T-1 and none of cycle T or later. Reserved bits read 0 and
ignore writes. Byte strobes are honoured on RW configuration registers; counter loads need all
four (section "Control").

Global block (offsets from 0x3000):

========  ==================  ======  =========================================================
Offset    Name                Access  Fields
========  ==================  ======  =========================================================
+0x00     PERF_CTRL           RW      [0] RUN; [1] FREEZE (also set by hardware on an overflow
                                      when FREEZE_ON_OVF = 1); [2] SAT: 1 = saturate, 0 =
                                      wrap; [3] FREEZE_ON_OVF; reset 0
+0x04     PERF_CMD            WO      [1] CLEAR: clear all counters and overflow flags, on a
                                      write with strobe lane 0; [0] reserved (no effect);
                                      reads 0
+0x08     PERF_STATUS         mixed   [0] COUNTING (RO): RUN = 1 and FREEZE = 0; [1]
                                      OVF_FROZEN (W1C): FREEZE was set by an overflow; [2]
                                      ELAPSED_OVF (W1C): ELAPSED overflowed; reset 0
+0x0C     PERF_OVF            RO      bit g: GRP_OVF of group g is not zero
+0x10     PERF_INFO           RO      [7:0] HK_PERF_GROUPS; [15:8] histogram bins between
                                      HIST_0 and HIST_9 (8); [23:16] counter width (32);
                                      [31:24] BIND (section "Source binding")
+0x14     ELAPSED             RW      read: counted cycles (live); write with all strobes:
                                      loads it
+0x20     PERF_THR_SEL        RW      [3:0] GRP, [12:8] CNT, [31] EN; reset 0
+0x28     PERF_THR_STATUS     W1C     [0] HIT: the threshold trigger pulsed; reset 0
========  ==================  ======  =========================================================

0x3018 (formerly ``SNAP_TIME``) and 0x3024 (formerly ``PERF_THR_VAL``) name no register.

Group block (offsets from 0x2000 + 0x100 x g):

========  ==================  ======  =========================================================
Offset    Name                Access  Fields
========  ==================  ======  =========================================================
+0x00     GRP_CTRL            RW      [0] EN; [1] DIR: 0 = read, 1 = write; [2] SUB: 0 =
                                      manager port, 1 = subordinate port; [6:4] PORT; [9:8]
                                      FLT_MODE: 0 none, 1 ID range, 2 AxQOS range, 3 address
                                      window; reset 0
+0x04     GRP_STATUS          RO      [0] BAD_PORT (section "Bad programming")
+0x08     GRP_OVF             W1C     bit k: counter k (table below) overflowed, for k = 1 to
                                      17 and 20 to 29 (17: LAT_SUM); bits 0, 18, 19, 30, 31
                                      read 0; reset 0
+0x10     FLT_ID              RW      [ID_W-1:0] ID_LO, [16+ID_W-1:16] ID_HI; reset ID_LO = 0,
                                      ID_HI = all ones (0x01FF_0000 in smartnic-main,
                                      0x001F_0000 in bringup-min)
+0x14     FLT_QOS             RW      [3:0] QOS_LO, [11:8] QOS_HI; reset 0x0000_0F00
+0x18     FLT_ADDR_BASE_LO    RW      base [31:0]; reset 0
+0x1C     FLT_ADDR_BASE_HI    RW      base [BND_W-1:32] in bits [BND_W-33:0]
                                      (smartnic-main [7:0], bringup-min [0:0]); reset 0
+0x20     FLT_ADDR_LIMIT_LO   RW      limit [31:0], inclusive; reset 0xFFFF_FFFF
+0x24     FLT_ADDR_LIMIT_HI   RW      limit [BND_W-1:32] as for the base; reset all ones
                                      (0x0000_00FF in smartnic-main, 0x0000_0001 in
                                      bringup-min)
+0x28     HIST_CFG            RW      [3:0] SHIFT; reset 0
+0x40+4k  counter k           RW      read: the live counter; write with all strobes: loads
                                      it; k = 0 (CYC_IDLE) is RO, derived
========  ==================  ======  =========================================================

Counters of a group (k, offset 0x40 + 4k):

=====  ================  ==========================================================================
k      Name              Counts (sections "Cycle accounting", "Stall causes", "TDMA slot use")
=====  ================  ==========================================================================
0      CYC_IDLE          derived: ELAPSED - CYC_ARB - CYC_XFER (section "Cycle accounting")
1      CYC_ARB           counted cycles without a data beat with a request at an arbiter
2      CYC_XFER          counted cycles with a data beat (= the data beats, fabric width)
3      TXNS              address handshakes that pass the filter
4      TXN_BEATS         AxLEN + 1 of those handshakes
5      STALL_ADDR        address channel valid without ready at the observation point
6      STALL_DATA        data channel valid without ready at the observation point
7      STALL_ARB         lost arbitration
8      STALL_WORDER      W-order wait (write)
9      STALL_REMAP       ID-remapper stall (manager ports)
10     STALL_ROB         reorder-space stall (manager reads)
11     STALL_QOS         regulator stall (manager ports)
12     STALL_FW          firewall drain (subordinate ports)
13     SLOT_OWN_USED     own slot used
14     SLOT_OWN_UNUSED   own slot unused
15     SLOT_OTHER_USED   slot used by another manager
16     LAT_COUNT         latency events that pass the filter (manager ports)
17     LAT_SUM_LO        sum of their latencies [31:0]
18     LAT_SUM_HI        [15:0]: sum [47:32]; a load of it loads bits [47:32]
19     LAT_MINMAX        [15:0] minimum, [31:16] maximum latency (0xFFFF and 0 after a clear);
                         a load sets both
20-29  HIST_0 - HIST_9   latencies in bin k - 20 (section "Latency histogram and statistics")
=====  ================  ==========================================================================

Number of groups
----------------

``HK_PERF_GROUPS`` is 16 in smartnic-main (the requirements' figure) and 4 in bringup-min.
bringup-min has 2 managers and 3 subordinates, 10 sources, and ``BIND`` = 1; its 4 groups
observe one complete transaction path in both directions at once (a manager's read and write
source and its subordinate's read and write source), which is what its bring-up needs, and
software rebinds them between measurements. In smartnic-main each group reaches 4 sources and
each source 2 groups (section "Source binding"). Each group costs its two selects, its filter,
25 counters' low bits and flags in flops, ``TXN_BEATS`` and the latency statistics in flops, and
7 words of the counter RAM (section "Counter storage").

Pipeline and timing
-------------------

::

   cycle t      observed signals (combinational at hk_xbar)
                hk_perf_src: condition bits of every source -> stage-0 register
                hk_perf_grp: field select over the candidate sources, filter compares
                (ID range, AxQOS range, two BND_W-bit address compares) -> stage-1
                field register (match, AxLEN, latency, latency-ID match)
   cycle t+1    condition-bit select (from stage 0), EN and counting gate, cycle class,
                leading-one detect of the latency and the bin -> stage-2 event register
                (one increment bit per counter, the bin one-hot, AxLEN + 1, L)
   cycle t+2    counter update: bank low bits (+1, overflow and saturation), TXN_BEATS
                (+AxLEN+1, 32 bits), LAT_SUM low 32 bits, minimum and maximum, ELAPSED;
                clear and load; the overflows are formed
   cycle t+3    the new values are held; the overflow flags and events are registered
   cycle t+4    trigger pulse; the OR of all overflows registered (FREEZE_ON_OVF sets
                FREEZE at the end of t+4, so the events of t+4 on are not counted)

Every stage is one level of selects, one compare or one adder between registers: at 500 MHz
on ASAP7 (slow corner) a 32-bit add takes about 1.1 ns of the 2 ns cycle. Cycle t holds the
longest monitor-side logic after an observed signal: a select over at most 4 (smartnic-main)
or 10 (bringup-min) sources and a 40-bit (32-bit) magnitude compare; the condition bits,
whose handshake terms come late in the cycle, reach only a flop of stage 0. The 48-bit sum is
split so that no adder exceeds 32 bits: the low 32 bits add in t+2, their carry is registered
and added into the upper 16 bits in the next cycle; a read adds the pending carry, so the sum
is exact at every sampling cycle. ``RUN``, ``FREEZE`` and ``EN`` act on the counting gate of
stage 1 from a register loaded in the request cycle T (the register bus's request is a
register of ``hk_regs``); the clear and the loads reach the counter update in cycle T+2, with
the events of cycle T.

Counter storage
---------------

Of the 30 register slots of a group, 25 are counters that add at most 1 per cycle: ``CYC_ARB``,
``CYC_XFER``, ``TXNS``, the eight stall and three slot counters, ``LAT_COUNT`` and the ten
histogram bins. Each keeps its value ``V = {H, lo}`` in two parts, so that the wide state sits
in one RAM behind the RAM wrapper and only narrow state sits in flops:

* in flops (``hk_perf_bank``, per counter): the low ``LO_W`` bits ``lo``, a pending carry ``cp``
  and ``f1`` (the counter's upper bits in the RAM are all ones); per RAM word ``z`` (the word
  reads as zero: after a clear or reset);
* in the counter RAM (``hk_perf_store``, one ``hk_ram_2p``): the upper ``HI_W = 32 - LO_W``
  bits. A word holds 4 counters of one group (RAM slot j in word ``j / 4``, lane ``j mod 4``;
  slots in the order of the table above, so ``CYC_ARB`` and ``CYC_XFER`` share word 0), 7
  words per group at address ``8 g + w``. The depth is ``8 x GROUPS`` rounded up to the
  tile's 64 words (so that the array maps to the tiles), the width ``4 x HI_W``.

``H`` is ``(z ? 0 : RAM upper bits) + cp``. ``LO_W`` is 8 in smartnic-main (word 96 bits, 128
words: 4 tiles of ``fakeregfile_64x64``) and 6 in bringup-min (104 bits, 64 words: 2 tiles),
the smallest width with ``2**LO_W - 2`` above the longest time between two commits of one
word (below).

Flush: a pointer walks the ``7 x GROUPS`` words in turn and reads one per cycle; in the next
cycle (the commit cycle) the store writes the word back with each counter's upper bits
``(z ? 0 : old) + cp``, and the group clears ``cp`` and ``z`` of that word and sets ``f1``
from the written bits: one read-modify-write per cycle, one 24- or 26-bit increment per lane
between the RAM's output register and its write port.

Increment (stage t+2 of "Pipeline and timing"): ``lo + 1``; its carry sets ``cp``. Because
``lo`` reaches all ones (or all ones minus 1) only ``2**LO_W - 2`` increments or more after
its last carry, the word has been committed by then (below), ``cp`` is 0 and ``f1`` alone says
whether ``H`` is all ones. Hence, with an increment: ``SAT`` = 0: ``lo`` all ones and ``f1``:
an overflow (the counter wraps to 0 through ``cp``); ``SAT`` = 1: ``lo`` = all ones minus 1 and
``f1``: an overflow (the counter reaches all ones); ``lo`` all ones and ``f1``: the increment
is dropped. Overflows are therefore exact in the cycle of the update, with no wide compare.

Register accesses to a counter (request in cycle T, section "Registers"): the store reads the
counter's word in cycle T+1 in place of the pointer, and cycle T+2 is that word's commit
cycle. A read returns ``{H, lo}`` of cycle T+2 (the commit's written upper bits and the group's
``lo``). A load writes, in that commit, the loaded counter's upper bits from the written value
(the word's other lanes commit as above) and sets its ``lo`` to the written low bits plus the
events of cycle T, ``f1`` from the written upper bits, ``cp`` from the carry of that sum. A
word is never read in the cycle of its own commit (the RAM would return the old word): the
pointer does not read in cycle T (the cycle before the access's read), in T+1, nor when its
word is the one read in the cycle before. ``PERF_CMD.CLEAR`` sets every ``z`` and clears every
``lo``, ``cp`` and ``f1`` in its update cycle T+2; a commit of that cycle writes, but its word
stays marked zero.

Why ``cp`` never holds two carries: the pointer reads in every cycle but at most 3 per
register access, and the register bus holds one request at a time, the next at least 7 cycles
after the previous (``hk_regs`` starts it two cycles after the acknowledge at T+4). A round of
``7 x GROUPS`` words then takes at most ``7 x GROUPS x 7 / 4 + 3`` cycles: 199 in
smartnic-main, 52 in bringup-min, below ``2**LO_W - 2`` = 254 and 62. ``TXN_BEATS`` (up to 256
per cycle), the latency sum, minimum and maximum and ``ELAPSED`` stay in flops.

Reset: every ``z`` resets to 1 and ``lo``, ``cp``, ``f1`` to 0, so all counters read 0 before
the RAM has been written (it has no reset); the first round writes every word.

Exports added to other units
----------------------------

Output ports only, without a change of behaviour (the arbiter's ``evt_*`` outputs are registers,
one cycle after the arbitration they describe, section "Observation points"):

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
  ``dlv_valid_o``, ``dlv_tag_o`` (and a ``TAG_W`` parameter, checked); through
  ``hk_mgr_rd_path`` / ``hk_mgr_wr_path`` to
  ``hk_mgr_node``: ``lat_rd_alloc_o``, ``lat_rd_alloc_tag_o``, ``lat_r_last_o``,
  ``lat_r_read_o``, ``lat_r_tag_o``, ``lat_wr_alloc_o``, ``lat_wr_alloc_tag_o``,
  ``lat_b_dlv_o``, ``lat_b_tag_o``.

Integration
-----------

``hk_xbar`` instantiates one ``hk_perf_lat`` per manager and one ``hk_perf``, both on ``aclk``
with the fabric reset and the shared time base ``top_time``, and connects the monitor to the
register bus (``top_rb_*_perf``; ``rb_prot`` is not connected, the monitor does not check it) and
``irq_o`` to ``irq_evt_i[HK_IRQ_PERF]`` of ``hk_regs``. It sets ``BIND`` to 8 when the
configuration has more than 16 sources (smartnic-main) and to 1 otherwise (bringup-min). The
QOS input of a manager source is the OR of that manager's regulator outputs
``evt_*_stall_*_o`` of the direction; the FW input of a subordinate source is the firewall's
``evt_ar_drain_o`` / ``evt_aw_drain_o``. ``hk_perf`` no longer takes ``time_i`` (there is no
snapshot time).

Implementation and area
-----------------------

Budget (integration review): at most about 40,000 cells for 16 groups in smartnic-main and
10,000 for bringup-min's 4 groups, RAM tiles apart. Measured with the parameter sets of the two
configurations' ``hk_perf`` instance: bringup-min ``make synth-unit SYN_TOP=hk_perf
SYN_CFG=bringup_min SYN_PARAMS="NUM_MGR 2 NUM_FMGR 3 NUM_SUB 3 GROUPS 4 BIND 1 ADDR_W 32
MGR_ID_W 4 FID_W 5"``, smartnic-main the same with ``SYN_CFG=smartnic_main SYN_PARAMS="NUM_MGR 8
NUM_FMGR 9 NUM_SUB 8 GROUPS 16 BIND 8 ADDR_W 40 MGR_ID_W 8 FID_W 9"`` (ASAP7, slow corner, 500
MHz, before placement; cells are mapped cells, the RAM tiles counted apart):

=====================================  ==================  ===================  ============
Design                                 Cells (macros)      Worst reg-to-reg     Measured by
                                                           slack
=====================================  ==================  ===================  ============
bringup-min, flop counters, snapshot   70,920 (0)          +834.5 ps            synth-unit
bringup-min, counter RAM, snapshot     55,706 (2)          +737.2 ps            synth-unit
bringup-min, this design               22,400 (2)          +714.5 ps            synth-unit
smartnic-main, previous design         about 262,700       not run              (breakdown,
                                       (generic cells)                          summed)
smartnic-main, this design             88,699 (4)          +563.9 ps            synth-unit
=====================================  ==================  ===================  ============

bringup-min was measured on this state; smartnic-main on the state before the bank's
saturation gate (the change that gates a saturated counter's increment instead of selecting its
low bits), which makes each group about 140 cells smaller by the breakdown below. Both runs
have no failing endpoint; the worst register-to-register path is the commit (the store's
registered word index into the groups' f1 flags), the worst input path a field select and
address compare into the stage-1 match register (+496.5 ps in smartnic-main). smartnic-main
has 10,224 flops and 12,499 um2, of which 917 um2 are the 4 ``fakeregfile_64x64`` tiles;
bringup-min 2,547 flops and 3,399 um2, of which 459 um2 are its 2 tiles.

**The budget is not met**: smartnic-main is at 88,699 cells against about 40,000, bringup-min
at 22,400 against 10,000. Breakdown by module (not a make target: Yosys ``read_slang`` of
``rtl/perf``, ``synth -top <module> -flatten``, ``dfflibmap`` and ``abc`` on the ASAP7 slow
libraries with every cell size allowed, which maps about 15 % fewer cells than the flow; the
modules' parameters as in the configurations; flops in brackets):

=====================  ==================  ==================
Module                 bringup-min         smartnic-main
=====================  ==================  ==================
``hk_perf_grp``, each  3,877 (522)         4,108 (594)
  ``hk_perf_sel``      992 (76)            811 (76)
  ``hk_perf_bank``     1,381 (207)         1,728 (257)
  ``hk_perf_lstat``    689 (81)            689 (81)
  ``hk_perf_acc``      277 (32)            277 (32)
  configuration,       about 540           about 600
  flags, read data
``hk_perf_regs``       1,874 (329)         2,127 (328)
``hk_perf_src``        422 (150)           2,111 (480)
=====================  ==================  ==================

Per group, the 25 RAM-backed counters keep ``LO_W + 2`` flops each and an ``LO_W``-bit
increment with its clear, load and overflow logic (the bank, the largest part); the flop
counters (``TXN_BEATS``, the 48-bit sum, minimum and maximum) and the configuration registers
(about 150 flops in smartnic-main, 80 of them the address bounds) follow. What would still
shrink it, each a further register-visible change not made here: fewer counters per group (for
example an event select per counter over the group's 25 events, in the way of the Arm PMU's
event type registers, with 8 counters per group: about a third of the bank), ``LAT_COUNT`` left
to software as the sum of the histogram, address windows shared by the groups instead of one
pair of bounds per group, and 8 counters per RAM word (``LO_W`` 7 in smartnic-main, 4 tiles
wide).

What the design removed against the previous one, each by a register-visible change stated
above: the snapshot copies of every counter and of ``ELAPSED`` and ``SNAP_TIME`` (section
"Control"); the ``CYC_IDLE`` counter (section "Cycle accounting"); the histogram's threshold
registers, products and compares (section "Latency histogram and statistics"); the threshold
comparator with its 30:1 and 16:1 selects of 32-bit values (section "Counter threshold
trigger"); the 32:1 select of a 101-bit bundle per group and the 101-bit registers per source
(section "Source binding"); the 64-bit address bounds (section "Filter"). The selects are
AND-ORs of a one-hot decode, not trees of two-input selects: ASAP7 has no two-input select
cell, and a tree costs about two cells per level and bit.

Verification notes
------------------

The top-level tests reconcile every counter against the testbench's own count of the
conditions above, from the named signals and the scoreboard, over a counting window that the
testbench delimits by the cycles T of its own ``rb_req`` pulses. ``dv/unit/perf`` drives
``hk_perf`` alone with random per-cycle conditions and compares the counters with its own count
of the tables above; the manager-node unit testbench (``dv/unit/node``) runs ``hk_perf_lat``
beside the node and compares every latency with a per-ID model of its own. Which of these ran
on this design is stated in the known-issues list.
