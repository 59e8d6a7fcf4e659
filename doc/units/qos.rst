QoS regulator (hk_qos)
======================

Function
--------

``hk_qos`` (``rtl/qos``) regulates the requests of one manager port. One instance per manager
sits on the fabric clock and at the fabric width between the port conversion ``hk_mgr_conv``
(its fabric-side AXI, the ``mgc_*`` wires of ``hk_xbar``) and the manager node ``hk_mgr_node``.
It

* gates AW and AR (valid and ready) by four token buckets (bytes and transactions, for reads
  and for writes) and by two outstanding-count limits (reads, writes);
* presents a possibly raised AxQOS to the node (and so to the arbiters of the request
  crossbar): a per-direction override, and an elevation while the measured latency misses a
  programmed target;
* observes the B and R handshakes at the same interface (outstanding counts, latency), without
  touching them;
* never touches W: W beats pass from the port conversion to the node by wire (W follows AW in
  order anyway, and an AW that is held keeps its W beats waiting in the node's W slice).

The regulator adds no register stage on any channel: AWVALID/ARVALID and AWREADY/ARREADY are
gated by flags that come from registers only (no path runs from a request's AxLEN, AxSIZE or
AWATOP, or from the other channel's valid, to a valid or ready output), and AxQOS is a 4-bit
select. A request that only a request-dependent term lets go (a byte bucket that holds its
cost but is not full, an atomic's read slot, section "Gate and admission") is presented from
its second cycle at the gate on. Every other AW
and AR field goes from the port conversion to the node by wire in ``hk_xbar``; the regulator
only sees the fields it needs (AxLEN, AxSIZE, AxQOS, AWATOP).

The register block of all regulators, ``hk_qos_regs`` (``rtl/qos``), is a block on the
register bus ``rb_*`` and owns the address range 0x0800 - 0x0BFF (``doc/registers.rst``,
"QoS regulator registers"). At reset every limit is off, no AxQOS is changed and no
elevation runs: the regulator is wires for valid, ready and AxQOS, and the crossbar behaves as
without it.

Files and modules
-----------------

===================  ===========================================================================
Module               Function
===================  ===========================================================================
``hk_qos``           One manager: the AW and AR gates, the presented-request hold, the AxQOS
                     select, the outstanding counters, the window counter, the events.
                     Instantiates four ``hk_qos_bucket`` and two ``hk_qos_lat``.
``hk_qos_bucket``    One token bucket: level, fraction accumulator, refill, the cover test.
``hk_qos_lat``       One direction's latency monitor: occupancy and target sums per window,
                     the moving average, the elevation state.
``hk_qos_regs``      Register-bus block of all managers: access capture, decode, acknowledge,
                     read multiplexer. Instantiates one ``hk_qos_regs_mgr`` per manager.
``hk_qos_regs_mgr``  One manager's registers, their derived configuration values and its status.
===================  ===========================================================================

Shared definitions: ``rtl/include/hk_qos.vh`` (field widths, configuration and status bus
fields, register offsets).

Parameters
----------

=============  =========================================  ===============  ============
Parameter      Meaning                                    smartnic-main    bringup-min
=============  =========================================  ===============  ============
``DATA_W``     fabric data width (checked: 32 .. 1024,    256              64
               a power of two)
``QOS_CFG_W``  configuration bus width, ``HK_QOS_CFG_W``  (checked)        (checked)
``QOS_ST_W``   status bus width, ``HK_QOS_ST_W``          (checked)        (checked)
``NUM_MGR``    managers (``hk_qos_regs`` only), 1 .. 8    8                2
=============  =========================================  ===============  ============

An illegal value prints ``ERROR: <module>: ...`` and stops elaboration. The configurations need
no QoS values of their own; the widths are localparams of ``hk_qos.vh`` (section "Widths").

Ports of hk_qos
---------------

==========================  ======================================================================
Port group                  Ports
==========================  ======================================================================
Clock, reset                ``clk_i`` (fabric clock), ``rst_ni``
AW from the port            ``s_awvalid_i``, ``s_awready_o``, ``s_awlen_i[8]``, ``s_awsize_i[3]``,
conversion                  ``s_awqos_i[4]``, ``s_awatop_i[6]``
AW to the manager node      ``m_awvalid_o``, ``m_awready_i``, ``m_awqos_o[4]``
AR from the port            ``s_arvalid_i``, ``s_arready_o``, ``s_arlen_i[8]``, ``s_arsize_i[3]``,
conversion                  ``s_arqos_i[4]``
AR to the manager node      ``m_arvalid_o``, ``m_arready_i``, ``m_arqos_o[4]``
B observed                  ``b_valid_i``, ``b_ready_i`` (the B handshake between node and port
                            conversion)
R observed                  ``r_valid_i``, ``r_ready_i``, ``r_last_i``
Configuration, status       ``cfg_i[QOS_CFG_W]`` (from ``hk_qos_regs``), ``status_o[QOS_ST_W]``
Interrupt event             ``irq_o``: one-cycle pulse in the first cycle of an elevation (read or
                            write); ``hk_qos_regs`` passes it on only when armed ("Interrupt")
Events                      ``evt_rd_stall_bytes_o``, ``evt_rd_stall_txns_o``,
                            ``evt_rd_stall_out_o``, ``evt_wr_stall_bytes_o``,
                            ``evt_wr_stall_txns_o``, ``evt_wr_stall_out_o``; ``evt_rd_stall_o``,
                            ``evt_wr_stall_o`` (the OR of the three causes of a direction, to
                            the performance monitor's QOS stall events); ``evt_rd_elevated_o``,
                            ``evt_wr_elevated_o`` (section "Events")
==========================  ======================================================================

``m_awvalid_o = s_awvalid_i && (aw_gate || aw_held_q)``, ``s_awready_o = m_awready_i && (aw_gate
|| aw_held_q)``; AR likewise. ``aw_held_q`` / ``ar_held_q`` (section "Handshakes") keep a
presented request presented until it is taken.

Ports of hk_qos_regs
--------------------

``clk_i``, ``rst_ni``; register bus in: ``rb_req_i``, ``rb_write_i``, ``rb_addr_i[16]``,
``rb_wdata_i[32]``, ``rb_strb_i[4]``, ``rb_prot_i[3]``; register bus out: ``rb_ack_o``,
``rb_rdata_o[32]``, ``rb_err_o``; ``cfg_o[NUM_MGR][QOS_CFG_W]``, ``status_i[NUM_MGR][QOS_ST_W]``.
The top level wires ``rb_ack_o``, ``rb_rdata_o`` and ``rb_err_o`` to ``top_rb_ack_qos``,
``top_rb_rdata_qos`` and ``top_rb_err_qos``, the regulators' ``irq_o`` to ``irq_i[NUM_MGR]``,
and ``irq_o`` (the OR of the armed starts, section "Interrupt") to the register block's
interrupt event ``HK_IRQ_QOS`` (bit 4 of IRQ_STATUS).

Cycle numbering
---------------

All counts are in fabric cycles. An *admission* of a request is its handshake at the
regulator (``m_axvalid_o && m_axready_i``, the same cycle as ``s_axvalid_i && s_axready_o``). A
*completion* is a B handshake (``b_valid_i && b_ready_i``, writes) or an R handshake with
``r_last_i`` (reads). A register written ``x_q`` below has in cycle n the value computed in
cycle n - 1; "in cycle n" means the value that the gate uses in that cycle.

Token buckets
-------------

There are four buckets per manager: read bytes, read transactions, write bytes, write
transactions. Each has an enable bit (QOS_CTRL), a rate and a depth.

Cost of a request (computed at this interface, the fabric side of the port conversion, so a
burst that a converter split is charged per piece):

* byte buckets: ``cost = (AxLEN + 1) << AxSIZE`` bytes, the bytes that the burst addresses
  (AxLEN and AxSIZE as presented to the regulator; not the beat count: a narrow burst costs its
  narrow bytes). At most 256 x DATA_W / 8 bytes (8,192 in smartnic-main, 2,048 in
  bringup-min); an AxSIZE above the fabric width is charged by the same formula (at most
  256 << 7 = 32,768).
* transaction buckets: ``cost = 1``.
* An AW is charged to the write buckets, an AR to the read buckets. An atomic is an AW (its
  read data costs no read tokens).

Rate: RATE[23:0] is unsigned fixed point, tokens (bytes or transactions) per fabric cycle:
``RATE_INT = RATE[23:16]`` (0 .. 255) and ``RATE_FRAC = RATE[15:0]`` (units of 1/65,536):
``R = RATE_INT + RATE_FRAC / 65536``. Example: 4 bytes per cycle at 500 MHz (2 GB/s) is
0x040000; 0.1 transactions per cycle is 0x00199A (0.100006).

Depth ``D``: bytes 0 .. 2^20 - 1 (QOS_x_BYTES_DEPTH[19:0]), transactions 0 .. 255
(QOS_x_TXNS_DEPTH[7:0]).

State per bucket (all reset): the level ``L`` (signed integer, ``HK_QOS_BYTES_LVL_W`` = 22 or
``HK_QOS_TXNS_LVL_W`` = 10 bits), the fraction ``F`` (16 bits) and the registered integer
refill ``K`` (9 bits).

A bucket is *active* when its enable bit is 1 and its RATE is not 0. An inactive bucket does
not limit (its cover is 1) and loads ``L = D``, ``F = 0``, ``K = 0`` in every cycle, so a
bucket that becomes active starts full.

Cover (the bucket's permission in cycle n, from registers only):

``cover = !active || (L >= D) || (L >= 2^15) || (wait && H)`` for a byte bucket, and ``cover =
!active || (L >= D) || (L >= 1)`` for a transaction bucket,

where ``wait`` (``x_wait_q``) says that the request at the gate in cycle n was at the gate in
cycle n - 1 and was not admitted there (by the AXI rule it is the same request, unchanged), and
``H`` (``bkt_holds_q``) is the register computed in cycle n - 1: ``L(n) >= cost`` of the request
then at the gate, with ``L(n)`` the level that cycle n - 1 computes without a debit (the clamp
selects ``D`` or ``L + K``; a request is at the gate in n only if it was not admitted in
n - 1). So ``wait && H`` is exactly ``L >= cost`` for a request that waits, and a new request
(the first cycle of its valid, or the cycle after an admission on the channel) is covered in
its first cycle only when the bucket is full or holds at least 2^15 bytes (more than the
largest cost, 256 << 7). A byte bucket that holds a new request's cost without being full
covers it from the request's second cycle on: a new request waits one cycle more than with a
combinational compare, and a byte bucket below full admits at most one request every two
cycles on its channel. A full bucket (the state of an idle or rarely used bucket) and a
transaction bucket add no cycle.

``L >= cost`` means the bucket holds the request's tokens. ``L >= D`` means the bucket is full:
a request that costs more than the depth (or any request when ``D = 0``) goes when the bucket is
full and takes the level below zero; the next requests wait until the refill has paid the debt
back. So no request waits forever, and the long-term rate is kept for every request size.

Update in every cycle of an active bucket (``adm`` = this bucket's channel admits a request in
this cycle):

::

  {c, F_next} = F + RATE_FRAC            (17-bit sum, c its carry)
  K_next      = RATE_INT + c
  L_next      = min(L + K - (adm ? cost : 0), D)

The refill of a cycle is therefore the ``K`` computed one cycle earlier; the fraction carries
into the integer level with a lag of one cycle. The debit comes before the clamp, so the
refill of the admission's cycle is kept (a full bucket admitting a request of cost C holds
``min(D + K - C, D)`` next). A debit in cycle n (the admission's cycle) is in ``L`` from cycle
n + 1 on, so the gate in cycle n + 1 already sees it: back-to-back requests are gated exactly.
``L`` never exceeds ``D`` after one cycle (lowering ``D`` below the level clamps it in the next
cycle) and never falls below ``-cost_max`` (a request is admitted only when ``L >= 0``, except a
held request, see "Handshakes", which was presented when ``L >= 0``; the level cannot have
fallen since, except by a clamp to ``D >= 0``).

Exact prediction: a model that replays the update above per cycle, from the admissions at this
interface and the register values, predicts ``L`` exactly, and with the request's first cycle
at the gate (``wait``) every gate decision of the bucket; the only inputs are the admission
cycles and costs and the cycles in which the input valid rises.

Admitted rate. Refill is lost only to the clamp, when ``L + K - debit > D``. While a request of
cost ``C <= D - RATE_INT`` waits, ``L <= C - 1``, so ``L + K <= C + RATE_INT <= D``: nothing is
lost. Take a
window of N consecutive cycles in which a request waits at the bucket in every cycle without an
admission, the bucket is the only limit that holds it (the other buckets and the outstanding
limit cover it, the node accepts at once), ``R`` is below the cost of every request (else the
channel's one handshake per cycle is the limit) and every request costs at most ``D -
RATE_INT``. Then the admitted cost ``A(N)`` satisfies

``|A(N) - R x N| <= D + cost_max + 2``

where ``cost_max`` is the largest request cost in the window. It follows from ``A(N) = L(start)
- L(end) + sum of K over the window``, ``-cost_max <= L <= D``, ``L(end) < cost_max`` and ``|sum
of K - R x N| <= 2`` (the fraction and the one-cycle lag). A request dearer than ``D - RATE_INT``
(in particular one dearer than ``D``) may lose up to ``RATE_INT`` tokens of refill at the
clamp in the cycle before it goes; with such requests only, the admitted rate is between ``R x
C / (C + RATE_INT + 1)`` and ``R`` for requests of cost C. The depth to program for an exact
rate is therefore at least ``cost_max + RATE_INT``.

Upper bound in any window, whatever the traffic: ``A(N) <= D + cost_max + R x N + 1``. A rate
at or above one request per cycle cannot be reached (one handshake per cycle per channel).

Outstanding limits
------------------

Counters (reset to 0, ``HK_QOS_OUT_W`` = 8 bits, never wrap: the node holds at most
``MAX_OUT_RD + MAX_OUT_WR`` plus its slice entries):

* read count ``OR`` = reads outstanding at this interface: +1 at an AR admission, +1 at the
  admission of an AW with AWATOP[5] = 1 (AtomicLoad, AtomicSwap, AtomicCompare: their R beats
  end with an RLAST on this interface), -1 at an R completion (RLAST handshake);
* write count ``OW``: +1 at an AW admission (atomics included), -1 at a B completion.

A counter is updated in the cycle after the event (``x_next = x + admissions - completions``);
it never goes below 0 (a completion at 0 leaves it at 0; it cannot happen with the node, which
has no response without a request).

Limits ``LR`` (QOS_OUT_LIMIT[7:0]) and ``LW`` ([23:16]) with enable bits RD_OUT_EN and
WR_OUT_EN. An enabled limit of 0 acts as 1 (QOS_STATUS.RD_OUT_LIMIT0 / WR_OUT_LIMIT0 say so):
a limit never stops a channel for good. With the limit disabled the count still runs.

The terms use registers only (``aw_wait_q``: the AW at the gate waited there in the previous
cycle; ``aw_claim_q``: and it is an atomic with read data, AWATOP[5] = 1, both registered from
the input in that cycle):

* AR gate term: ``!RD_OUT_EN || (OR < LR && !(aw_claim_q && OR == LR - 1))``: an atomic with
  read data that waits at the gate has the last read slot before an AR.
* AW gate term: ``(!WR_OUT_EN || OW < LW) && (!RD_OUT_EN || OR < LR - 1 || (aw_wait_q &&
  (!aw_claim_q || OR < LR)))``: an AW whose AWATOP the gate does not know yet (its first cycle
  at the gate) goes at once only while two read slots are free (one for it if it is an atomic
  with read data, one for an AR admitted in the same cycle); from its second cycle on, an AW
  without read data needs no read slot and an atomic with read data needs one.

So ``OR <= LR`` and ``OW <= LW`` at all times while the limits are not lowered. With the read
limit on and at most one read slot free, a new AW (also one without read data) waits one cycle
at the gate.

Lowering a limit below the count holds every new request of that direction until the count
has fallen below the new limit; a request already presented (held) is still admitted, so the
count can exceed a freshly lowered limit by at most the one held request per channel. Nothing
is lost: requests wait at the input with their valid high.

Known consequence: with the read limit on and the count one below it, a waiting atomic with read
data takes the last slot before an AR, also while the atomic itself still waits for its write
buckets (it gets them: buckets refill); the AR waits until then.

Gate and admission
------------------

In every cycle, per channel (x = ar or aw):

``x_gate = cover(bytes bucket) && cover(transactions bucket) && out term``, from registers
only (sections "Token buckets" and "Outstanding limits").

A request is presented downstream (``m_xvalid_o``) when ``s_xvalid_i`` is high and either
``x_gate`` is 1 or it was presented in an earlier cycle and not yet taken (``x_held_q``). It is
admitted in its handshake cycle; buckets and counters see the admission in that cycle and
their new values in the next. A request waits at the input, never dropped, while the gate is
0; W is never held by the regulator.

Latency, moving average and AxQOS elevation
-------------------------------------------

Latency of a transaction at this interface: from the cycle of its admission (AR or AW
handshake at the regulator) to the cycle of its completion (RLAST handshake, B handshake), in
cycles (>= 1). An atomic with read data has a write latency (AW to B) and a read latency (AW to
its RLAST).

Little's law without a divider. The count register ``OR`` (``OW``) in cycle c holds the
transactions admitted before cycle c and not completed before cycle c; a transaction admitted
in cycle a and completed in cycle r is therefore counted in cycles a + 1 .. r, exactly its
latency r - a. The sum of the count over cycles is the sum of the latencies; comparing it with
TARGET x completions needs only the addition of TARGET at each completion.

Window: a free-running 16-bit window counter ``WC`` (reset 0, +1 every cycle; 0 in the first
cycle after reset) with ``k = WIN_LOG2`` (QOS_LAT_CFG[4:0]; reads back as written; values below
4 act as 4, above 16 as 16). A window ends in every cycle in which ``WC[k-1:0]`` is all ones;
windows are 2^k cycles long and aligned to reset.

Per direction d (read, write), while LAT_EN_d is 1, in every cycle c:

::

  S = S + count_d(c)                      (occupancy sum, 24 bits)
  T = T + (cpl_d(c-1) ? TARGET_d : 0)     (target sum, 32 bits)

``cpl_d(c-1)`` is a completion in the previous cycle (a registered pulse). In the window's last
cycle e the sums including that cycle's terms are taken as ``S_n``, ``T_n`` and both restart
from 0 in cycle e + 1. So

``S_n - T_n = sum over completions i counted in window n of (lat_i - TARGET) + E_end - E_start``

where ``E_t`` is the sum of the ages of the transactions outstanding at a window boundary. The
boundary terms are at most ``count x 2^k`` and cancel between neighbouring windows.

Moving average (signed, ``HK_QOS_AVG_W`` = 34 bits, reset 0), with ``a = AVG_SHIFT``
(QOS_LAT_CFG[10:8], 0 .. 7) and ``>>>`` an arithmetic shift (rounds towards minus infinity):

::

  X_n   = (S_n - T_n) - AVG_{n-1}
  AVG_n = AVG_{n-1} + (X_n >>> a)

``a = 0`` makes ``AVG_n = S_n - T_n`` (the last window only); larger ``a`` averages over about
2^a windows. The window *misses* the target when ``AVG_n > 0``: the weighted mean latency of the
recent completions exceeds TARGET_d (within the boundary terms above).

Elevation state per direction: ``ELEV`` (1 bit), ``LEVEL`` (4 bits) and ``MET`` (3 bits, the
consecutive met windows while elevated), all reset 0. With ``MIN = ELEV_MIN_d`` and ``MAX' =
max(ELEV_MIN_d, ELEV_MAX_d)`` (an ELEV_MAX below ELEV_MIN acts as ELEV_MIN), ``N =
HK_QOS_RELEASE_WINDOWS`` = 4 (``hk_qos.vh``) and the step of a missed window

``STEP = 1 + [4 x AVG_n > T_n] + [4 x AVG_n > 2 x T_n] + [4 x AVG_n > 3 x T_n]`` (1 to 4),

that is ``ceil(4 x AVG_n / T_n)`` capped at 4, proportional to how far the average misses the
target in quarters of the window's target sum ``T_n`` (``T_n`` = 0, no completion in the
window: STEP = 4); compares only, no divide. After each window:

* miss and not ELEV: ELEV = 1, LEVEL = min(MIN + STEP - 1, MAX'), MET = 0 (the elevation
  *starts*: the start pulse, QOS_STATUS.RD_ELEV_START or WR_ELEV_START is set, and the QOS
  interrupt fires if that status bit was clear, see "Interrupt");
* miss and ELEV: LEVEL = min(LEVEL + STEP, MAX'), MET = 0;
* met and ELEV, MET < N - 1: MET = MET + 1, LEVEL unchanged (hysteresis);
* met and ELEV, MET = N - 1 (the N-th consecutive met window): MET = 0, and LEVEL = LEVEL - 1
  if LEVEL > MIN, else ELEV = 0 and LEVEL = 0 (*release*);
* met and not ELEV: MET = 0.

So a level, once raised, is held for at least N met windows, and a release from LEVEL takes at
least N x (LEVEL - MIN + 1) consecutive met windows: an average that hovers at the target
(windows alternating between miss and met) holds or raises the level instead of starting and
releasing the elevation every other window.

Interrupt. The regulator's start pulse (``irq_o`` of ``hk_qos``, one per elevation start) sets
the direction's QOS_STATUS start bit. ``hk_qos_regs`` raises the QOS interrupt event only for a
start whose status bit was clear in that cycle: the first elevation after reset or after
software cleared the bit (write 1, W1C) is signalled; later starts while the bit is still set
are not. Software re-arms the interrupt by clearing the bit.

Timing: window n ends in cycle e. ``S_n``, ``T_n`` are registered at the end of cycle e;
``S_n - T_n`` at the end of e + 1, ``X_n`` at the end of e + 2, ``AVG_n`` at the end of e + 3,
the elevation state at the end of e + 4 (``3 x T_n`` for the step thresholds is registered at
the end of e + 1). The new ELEV and LEVEL act on requests from cycle e + 5 on; ``irq_o`` is high
in cycle e + 5 and ``evt_*_elevated_o`` rises in cycle e + 5. The
pipeline finishes within the shortest window (16 cycles).

LAT_EN_d = 0 (reset): S, T, AVG, ELEV, LEVEL are held at 0 and no pipeline step runs. Setting
LAT_EN_d starts the sums in the next cycle; the first window is the rest of the current one.
TARGET_d = 0 with LAT_EN_d = 1 is legal: every window with an outstanding transaction misses.

Presented AxQOS (per channel): ``base = OVR_EN_d ? OVR_d : AxQOS of the request``; presented
``= ELEV ? max(base, LEVEL) : base``. The elevation never lowers an AxQOS. A held request keeps
the AxQOS of its first presented cycle (``x_qos_q``), so the payload is stable until its
handshake, whatever changes meanwhile. The arbiters use AxQOS only with ARB_CTRL.QOS_EN = 1
(``doc/units/arbiter.rst``).

Events
------

One-cycle signals, active high in every cycle in which the condition holds, combinational from
registers and the request valid (several may be high in one cycle):

========================  =======================================================================
Event                     Cycle in which
========================  =======================================================================
evt_rd_stall_bytes_o      an AR waits at the input (``s_arvalid_i``, not held) and the read byte
                          bucket does not cover it
evt_rd_stall_txns_o       the same for the read transaction bucket
evt_rd_stall_out_o        the same for the AR outstanding term
evt_wr_stall_bytes_o      an AW waits and the write byte bucket does not cover it
evt_wr_stall_txns_o       the same for the write transaction bucket
evt_wr_stall_out_o        the same for the AW outstanding term (write limit, or for an atomic
                          with read data the read limit)
evt_rd_stall_o            any of the three read causes (their OR): an AR waits at the input and
                          the gate holds it
evt_wr_stall_o            any of the three write causes (their OR)
evt_rd_elevated_o         the read elevation state ELEV is 1
evt_wr_elevated_o         the write elevation state ELEV is 1
========================  =======================================================================

A request that the node does not take (``m_axready_i`` low) while the gate is open raises no
regulator event: it is the node's stall (``rd_stall_*_o`` / ``wr_stall_full_o``).
The covers and terms are those of the gate (section "Gate and admission"): the first cycle of a
new request that a byte bucket holds but that is not full counts as a byte-bucket stall, and
the first cycle of a new AW while at most one read slot is free as an outstanding stall.

Handshakes
----------

* Towards the node: ``m_axvalid_o`` never falls before its handshake. ``x_held_q`` (reset 0) is
  set in a cycle with ``m_axvalid_o && !m_axready_i`` and cleared by the handshake; while it is
  set the gate is bypassed. Without a register write the gate of a presented request cannot
  close (its buckets only refill, and the other channel cannot take the last read slot under
  the rules of "Outstanding limits"); a register write (a lowered depth or limit, an enable)
  can close it, and the held flag keeps the request presented all the same.
* The other AW and AR fields pass by wire: the port conversion keeps them stable while its
  valid is high (AXI rule), so they are stable towards the node too. AxQOS is held by
  ``x_qos_q``.
* Towards the port conversion: ``s_axready_o = m_axready_i && (x_gate || x_held_q)``, so it
  can be high without a valid (as at reset, where it equals ``m_axready_i``), and a handshake at
  the input is always a handshake at the output in the same cycle. Ready does not depend on the
  payload (AxLEN, AxSIZE, AWATOP) or on the other channel's valid in the same cycle: those
  reach the gate through registers only.
* B, R and W: not touched.

Timing
------

The gate path: every term is a register or a compare of registers (``L >= D``, ``L >= 2^15``,
``L >= 1``, the counts against the limits; ``LR - 1`` is a register of the configuration). The
request-dependent compare, per byte bucket ``L >= cost`` as ``(L >> AxSIZE) > AxLEN`` for ``L >=
0`` (exact, because the cost is a multiple of 2^AxSIZE: an 8-way shift select and an 8-bit
compare), is made one cycle ahead on the next level without a debit (``D`` or ``L + K``, two
compares selected by the clamp flag) and registered (``bkt_holds_q``). The gate then ANDs the
terms with the valid and the held flag, so the only paths from the request interface to
``s_axready_o`` / ``m_axvalid_o`` are the valid and ready themselves; the former path from
AxSIZE through the byte bucket's compare to the ready is gone.

The update path of a bucket: ``Q = L + K - D`` is a three-operand sum of registers; the clamp
without a debit is ``Q >= 0`` (its sign), with a debit it is ``Q >= cost``, which is ``(Q >>
AxSIZE) > AxLEN`` as in the gate. ``L + K - cost`` uses ``-cost = {ones, ~AxLEN,
zeros(AxSIZE)}`` (no increment) in a three-operand sum; the admission and the two clamp flags
select among ``L + K``, ``L + K - cost`` and ``D``. The fraction accumulator and ``K`` are a
separate 16-bit stage. The latency sums are one adder each per cycle; the window pipeline
spreads subtract, subtract and add over three cycles. No divide, modulo or multiply. The
register block registers the derived values (bucket active, effective limit and limit minus
one, effective ELEV_MAX, window mask) when a register is written, so the regulator uses them
straight from flops.

Synthesis before the registered gate (``make synth-unit SYN_TOP=hk_qos SYN_PARAMS="DATA_W 256
QOS_CFG_W 269 QOS_ST_W 160"``, the smartnic-main instance; ASAP7, slow corner, before
placement, 500 MHz, 600 ps input and output delays on every port): 6,686 cells; worst slack
register to register +681 ps (the write byte bucket's level update), input to register +221 ps,
register to output +775 ps, input to output +177 ps (AxSIZE through the read byte bucket's
cover into ``m_arvalid_o``, the path that the registered gate removes). The figures of this
version are in "Measured" below when they have been run. ``hk_qos_regs`` was not synthesized
alone.

Buffers and state
-----------------

Per manager: 4 buckets (levels 22 + 10 + 22 + 10 bits, fractions 4 x 16, refills 4 x 9), 2
counters of 8 bits, the window counter (16), per direction the sums (24 + 32), four pipeline
registers (34 bits each, one of them the average), the step threshold 3 x T (34), the elevation
state (5), the met-window count (3) and the registered completion (1), per channel the held
flag and the held AxQOS (5) and the waiting flag (1, with the atomic claim on AW), and per byte
bucket the precomputed cover (1). About 500 flops, no RAM,
no buffer of requests: a request waits in the port conversion's output register.

Bad programming
---------------

Nothing hangs and every value has a defined meaning:

* Rate 0 with the bucket enabled: the bucket is inactive (it does not limit) and QOS_STATUS
  bit x_RATE0 is 1 while that holds.
* Depth 0: the bucket admits a request whenever it is full (``L >= 0``), then waits for the debt
  to be repaid: a pure rate limit. Any depth below a request's cost acts the same for that
  request.
* An outstanding limit of 0 with its enable: acts as 1 (status bit x_OUT_LIMIT0).
* ELEV_MAX < ELEV_MIN: acts as ELEV_MAX = ELEV_MIN. WIN_LOG2 outside 4 .. 16: reads back as
  written; values below 4 act as 4, above 16 as 16.
* A limit, depth or enable changed under traffic: acts from the cycle after the write (the
  register block registers the value at the end of the access cycle; its acknowledge follows),
  on new requests; a held request is admitted.
* An access to a manager's block that does not exist (manager index >= NUM_MGR) or to an
  unmapped offset: acknowledged with ``rb_err`` (PSLVERR), reads 0, writes nothing.

Reset values
------------

Every enable 0 (no bucket, limit, elevation or override active), rates 0, depths 0, limits 0,
targets 0, WIN_LOG2 = 10 (1,024-cycle windows), AVG_SHIFT = 0, ELEV_MIN = ELEV_MAX = 0, overrides
0. Levels, counts, sums, averages and elevation states 0; held flags 0. Then
``m_axvalid_o = s_axvalid_i``, ``s_axready_o = m_axready_i`` and ``m_axqos_o = s_axqos_i``.

Widths
------

``hk_qos.vh``: ``HK_QOS_RATE_W`` 24 (``HK_QOS_FRAC_W`` 16), ``HK_QOS_BYTES_DEPTH_W`` 20,
``HK_QOS_TXNS_DEPTH_W`` 8, ``HK_QOS_BYTES_LVL_W`` 22, ``HK_QOS_TXNS_LVL_W`` 10, ``HK_QOS_OUT_W``
8, ``HK_QOS_TARGET_W`` 16, ``HK_QOS_OCC_W`` 24, ``HK_QOS_TSUM_W`` 32, ``HK_QOS_AVG_W`` 34,
``HK_QOS_WC_W`` 16. The sums cannot overflow: the count is at most 255 and a window at most
2^16 cycles (S < 2^24); at most one completion per cycle (T < 2^16 x 2^16).

Verification hooks
------------------

The test plan's regulator items: admitted bytes and transactions per cycle over a window within
the bound of "Admitted rate"; the outstanding counts against the limits (an assertion on
``OR <= LR`` and ``OW <= LW`` while the limits are unchanged); elevation started and released
against a model of "Latency, moving average and AxQOS elevation" fed by the same handshakes;
AxQOS at the subordinate ports; the bad-programming cases above; the reset state (all existing
tests unchanged). QOS_STATUS, QOS_OUT_COUNT, the level and average registers expose the state for
the tests.

Measured
--------

``make synth-unit SYN_TOP=hk_qos SYN_PARAMS="DATA_W 256 QOS_CFG_W 269 QOS_ST_W 160"`` (ASAP7,
slow corner, before placement, 500 MHz, 600 ps input and output delays), on the registered gate
and hysteresis with the precomputed cover still formed through the clamp flag: 8,228 cells;
worst slack register to register +385.7 ps, input to register -68.5 ps (one failing endpoint:
a depth bit of the configuration bus through the three-operand clamp sum into the precomputed
cover register), register to output +690.9 ps, input to output +181.5 ps, from a configuration
bit (in the crossbar a flop of ``hk_qos_regs_mgr``) to ``m_awvalid_o``; no path from AxLEN,
AxSIZE or AWATOP to an output. The cover is now formed as ``D >= cost`` and ``L + K >= cost``
in parallel (the same value: ``min(L + K, D) >= cost``), which takes the clamp sum off that
path. That version, with the OR of the stall causes per direction as outputs, measures 8,527
cells, worst slack register to register +680.2 ps, input to register +244.5 ps, register to
output +606.8 ps, input to output +109.3 ps (``cfg_i`` to ``m_arvalid_o``), no failing endpoint
(the same command). This page sets no area budget for the regulator.

Tests (``CONFIGS=bringup_min``, the registered gate and the hysteresis): qos_rate,
qos_outstanding and qos_badprog pass; qos_elevate and qos_override fail on the AxQOS at the
subordinate port (8 where the reference model expects 5 to 7): the model still raises the level
by one per missed window, where this page's step is proportional to the miss.
