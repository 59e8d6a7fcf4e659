Known issues
============

Each line is a feature not built, a target missed, a limitation or a check not run, with its
reason. Failing tests are also listed, with their reasons, in ``dv/known_failures.txt``, which
``make test`` reports without failing.

Failing tests
-------------

All in ``dv/known_failures.txt``, each with the signature its failure shows; any other failure
of a listed run fails ``make test``. ``.ci/run`` on a fresh clone of this state (8 cores):
"135 passed, 0 failed", 9 known failures, 0 listed runs passing, "CI: passed in 1234 s". The
list, by group:

- Arbitration on the cycle-clocked frame (checked against the model +- 2 points, the
  requirement's band): tdma_share, tdma_swap and arb_badprog in bringup-min (manager 0 with 1 of
  4 slots gets 43.50 % of the R beats; the page's "share under saturation" needs every manager
  to keep a request at the arbiter, which 4 outstanding reads per manager do not), tdma_share in
  smartnic-main (equal bursts of 8 fabric beats; the 25 % case is met: manager 0 with 7 of 28
  slots gets 23.43 % of the R beats and 26.21 % of the W beats; the managers with 3 slots get
  4.64 % to 13.93 % of R and 7.14 % to 11.93 % of W against 10.71 %), swap_fw_rewrite in
  smartnic-main (new test: shares of 8.75 % to 15.00 % against 12.50 % after the swap), and
  arb_hotspot in smartnic-main, a regression of this release: 0.910 R beats per cycle against
  the requirement's 0.92 (0.942 before the cycle-clocked frame and the registered QoS gate).
- Performance monitor: perf_count (bringup-min seeds 1 and 2): the new check of the design's
  TXNS, TXN_BEATS and CYC_XFER against the port monitors' own counts over a drained window
  reads far fewer (for example 3 against 13 transactions); not analysed whether the window
  bounds of the check or the monitor are wrong. The monitor's unit testbench (``dv/unit/perf``)
  predates the redesign and does not build.
- From earlier states: perf_one_to_one_mon (a target missed, ``make perf``), and dbg_rw and
  snap_live in smartnic-main (time-outs, ``make test-full`` only).

``make test-full`` (``FULL=1``, both configurations) on this state: 184 runs and 4 unit
testbenches, 171 passed, 0 failed, 17 known failures; its smartnic-main runs: 77, 66 passed, 11
known failures; those listed ``make
test-full`` only are: exatom_pairs (no exclusive write succeeded for 2,096 cycles against the
test's livelock bound of 2,048, with 16 pairs on 8 monitors at S0; 1 of 57 exclusive writes
passed, and the reference monitor agrees with the unit on every one: the pairs' exclusive writes
wait at the atomic engine's AW head behind an atomic on their own word, 80 to 320 cycles at S0,
and that atomic's write clears their monitor; see "Limitations", exclusive monitor), arb_prio
(AxQOS-phase AW grants differ from the model's choice), tdma_swap and arb_badprog (shares on the
cycle-clocked frame, as tdma_share), drv_smoke (the driver test program's counter binding is
refused by smartnic-main's restricted binding), snap_hung (captured entries and SNAP_OUT against
the model's outstanding list with the in-flight tracker's limit of 32 at the held subordinate),
and the time-outs of dbg_rw and snap_live. ``make perf`` ran in part (below).

Features not built yet
----------------------

- Status outputs without a reader: the clock converters' port-down and outstanding counts, the
  manager nodes' idle flags, the arbiters' slot events (read by the performance monitor through
  its own exports), the regulators' elevation levels.

Targets missed
--------------

(the requirements' figures; best figures measured):

- Slot share of the narrow, write-gated managers M5 and M7 on W with slots longer than they
  can collect in (``make test-full``, arb_badprog slot256 in smartnic-main: 9.38 % and 8.79 %
  against 12.5 % +- 2 %; the cause is under "Limitations", write-burst gate). The share of a
  manager holding 25 % of the slots is met with equal bursts of 8 fabric beats (``make test``,
  tdma_share: 23.43 % of the R beats, 26.21 % of the W beats); under the requirement's traffic
  (INCR8 of each manager's own width, 2 to 16 fabric beats) no test measures it, and the
  arbiter page ("Share under saturation") gives slots of at least 188 cycles for it.
- CI's half hour: ``.ci/run`` took 1234 s for this state on 8 cores (2231 s with 3 jobs on
  cores that a layout was using); the 2-core time was not measured on this state (2177 s on 2
  cores for an earlier, shorter list), so whether it finishes well inside 2 hours on 2 cores is
  not shown.
- 8 managers to 8 distinct subordinates, at least 0.95 beats per cycle at each subordinate
  port (``make perf``), also with trace and all counters enabled (perf_one_to_one_mon, the same
  figures): met at S4, S6 and S7 (1.000). At S0-S3 (512-bit, fed by 256-bit managers) and S5
  (256-bit, fed by the 128-bit M5) every path runs at its narrowest bus, 0.500 beats of the
  subordinate's width per cycle, with all ports on the fabric clock as the benchmark runs
  them.
- Writes whose AW leads their data by one cycle, 8 managers to 8 subordinates (``make perf``,
  perf_aw_lead_one_to_one: each burst's AW presented with the previous burst's last W beat, its
  W one cycle after it, INCR8, at most 8 in flight): met at S4, S6 and S7 (1.000); S0-S3 and S5
  carry 0.500, each path at its narrowest bus as in perf_one_to_one. The single-path form
  (perf_aw_lead) meets its targets: M1 -> S4 1.000 W beats per cycle, no cycle of WVALID
  without WREADY at M1, M0 -> S0 0.500 of S0's beats.
- A denial flood (``make perf``, perf_deny_flood, smartnic-main S4 with 200 cycles of read
  latency): one manager issuing only denied requests costs the streaming managers 9.9 % of
  their beats (ratio 0.901, target at most 5 %, 0.95); the other three subordinate-node
  benchmarks pass (atomics 0.997, spinning exclusives 1.000, 18 atomics in flight against 4).
  The cause is the firewall's register output, which holds the denied manager's next granted
  request and the channel behind it while the denial's response is due (firewall page).
- Latency on synchronous ports with a width converter (``make test``, latency, smartnic-main;
  limits AR 4, first R beat 3): with the converters' slices merged into the port slices (width
  conversion page, "Pipeline and latency"), after two attempts, the best figures per path
  class are: width converter at the manager port AR 4 to 6 (4 through the upsizers of M5 and
  M7, 6 through the downsizer of M6), first R beat 6 (before: AR 6 to 8, R 6 to 7); width
  converter at the subordinate port (the downsizer of S7) AR 7 and R 7 with the first attempt
  (before: 8 and 9); the second attempt (the downsizer's AR output slice bypassed) gave AR 6
  and R 5 at the downsizer of bringup-min's S2 (before: 8 and 7) and was not yet measured at
  S7. What is left: the R lookup register of every converter (the unpack
  or assembly state is found by the R beat's ID; moving it into the reorder buffer's tag is not
  done), the R output slice of a manager-port converter, the downsizer's decode and piece
  generator registers on AR, and on R the collection of a wide beat from its narrow beats
  behind a downsizer (RATIO - 1 cycles, 3 at S7). Synchronous ports at the fabric width meet
  both limits (AR 4, R 3).
- Area and whole-design timing (the budgets of the unit pages and of the area review; cells are
  mapped ASAP7 cells before placement, RAM macros apart):

  * ``make synth SYN_CFG=bringup_min`` on this state: 255,652 cells and 38,175 um2 (315,562 and
    46,610 um2 before this release's area work; budget 80,000, goal 40,000). Timing at 500 MHz
    with the SDC's port delays and uncertainty: no failing setup endpoint, worst reg2reg
    +8.2 ps (from the time counter into the snapshot's epoch register: little margin; the
    snapshot's RTL is unchanged; the previous state's netlist had its worst path in the
    performance monitor, +99.1 ps, and this path's slack there was not recorded; the snapshot
    is not laid out), in2reg
    +158.4 ps, reg2out +439.7 ps, no input-to-output path. The recovery figure before placement
    (-55.1 ns on the unbuffered reset net) is left to the layout flow. Hold before placement
    (minimum port delays of 0, ideal clocks, worst of both corners): reg2reg +10.8 ps, reg2out
    +18.5 ps, in2reg -21.2 ps with 1,367 failing hold endpoints (inputs straight into port
    flops, no hold buffer yet); printed, not judged: the layout repairs hold.
  * By unit, bringup-min, from ``make pnr``'s hierarchical synthesis of the state before this
    release's area work (mapped cells per instance): subordinate node 30,935 / 30,653 / 30,549,
    performance monitor 55,435, manager node 20,673 / 20,566 and the debug manager's 19,582,
    debug manager 15,714, trace 15,909, subordinate converters 13,509 (asynchronous S1) and
    13,454 (downsizer S2), firewall registers 11,979, snapshot 10,973, request crossbar 8,255,
    QoS regulator 6,941 / 6,894, fault log 6,162, QoS registers 4,621, register block 3,323,
    latency units 3,276 / 3,343, response crossbar 940, APB converter 657.
  * Units of this state against their budgets (``make synth-unit``, the unit pages name the
    parameter sets): subordinate node, smartnic-main 78,512 against 70,000, bringup-min
    32,115 each, 96,345 for the three against 30,000 for the three; manager node, bringup-min 11,038 plus one register-file tile against 8,000,
    smartnic-main M0 50,633 plus 16 tiles against 20,000 (each with its W buffer: 1,721 and
    5,510 cells of it); the debug manager with its node,
    bringup-min 34,966 against 6,000 (not reworked: its one-transaction node is written but
    not landed, untested; one data buffer is not built because the register view keeps two);
    performance monitor, bringup-min 22,400 plus 2 tiles against 10,000, smartnic-main 88,699
    plus 4 tiles against about 40,000 (from about 262,700); trace, bringup-min 7,945 plus the
    ring RAM (met, 8,000), smartnic-main 29,016; snapshot, bringup-min 13,237, smartnic-main not
    measured (its 72-bit parameters do not pass through ``SYN_PARAMS``; a generic count of
    31,292 cells against 15,000); downsizer of M6 43,193 plus 8 tiles (was 105,804); the frame
    and both arbiters of a smartnic-main port 7,347; the exclusive monitor at smartnic-main
    15,321 against 12,000 (exclusive monitor page, "Implementation figures"); the in-flight
    tracker alone 22,677 against 12,000 (its query input-to-output path -286.3 ps at 228
    endpoints under the unit's own 600 ps port delays; met inside the node); the atomic engine
    24,759 against 25,000 (met; its ``s_ar`` payload-to-ready path -225.1 ps at 4 endpoints
    under the unit's own port delays, met inside the node). The firewall was not synthesized
    alone in this state (19,067 before it, against 15,000).
  * Units changed in this release without a ``make synth-unit`` figure of their final state on
    their page: ``hk_axi_wgate`` (zero lanes, W command bypass, the gate's new release rule and
    depth 16; the upsizer and downsizer that contain the converters' flags are measured on the
    width conversion page, 34,376 and 43,258 cells, which sets them no area budget),
    ``hk_apb_cdc``,
    ``hk_xbar_resp`` (R burst hold), ``hk_xbar_req``, ``hk_remap_skid`` (measured only inside
    the manager node), the split ``hk_atomic_eng`` and the tracker (measured only inside the
    node),
    ``hk_snap`` at smartnic-main, ``hk_perf`` at
    smartnic-main after the bank's saturation gate. Their cost is inside the whole-design figure
    of bringup-min above.
  * ``hk_sub_arb`` alone at smartnic-main parameters has input-to-output paths of -125.3 ps
    under the unit SDC's 30 % port delays (the request-to-grant payload path, about 825 ps of
    logic); inside the whole design of bringup-min that path meets timing (above).
  * smartnic-main was not synthesized whole: the unit figures above add up to well over a
    million cells (eight subordinate nodes alone about 620,000), past the 800,000 budget and
    past what this machine's synthesis fits (a 3-million-cell run was stopped at 14.7 GB).
  * ``make pnr`` (bringup-min, unit by unit) has not passed: of its 25 units and the glue, 21 passed
    their own checks (every net routed, 0 DRC, no negative setup or hold slack at WC and BC with
    their boundary budgets; README, "Layout"), and the assembled design was not timed, since
    ``syn/hk_pnr_top.tcl`` needs every unit laid out in one run. Not laid out: the M0 manager node
    (11,063 cells before layout), the firewall registers (11,916; stopped in detailed routing for
    time in the previous state's run, +147.8 ps after global routing), the snapshot (13,248), the
    debug manager (15,732) and the performance monitor (22,469). The three subordinate nodes
    (31,784 to 32,278 cells each after layout) were laid out in this state, one after another on
    8 threads: 61 to 72 minutes (on cores shared with other runs) and a peak of 12.9 GB each; two
    side by side do not fit this machine's 23 GB.
  * How the ``make pnr`` figures were made (``PNR_UNITS`` runs, not one run from scratch). The
    three subordinate nodes: this state's run on a clean checkout of the committed RTL, a new
    hierarchical synthesis of the whole configuration and its budgets with the final scripts.
    The other 18 units: the previous state's run, made while the scripts changed: its
    hierarchical netlist is the synthesis of the state before the trace and QoS change for
    every unit but ``hk_trace`` and the two ``hk_qos`` (the other units' RTL is the same in
    both; a second synthesis of unchanged units gives other cell counts, so the laid-out
    netlists were kept); the S1 and S2 converters were laid out with the earlier hold rule (a
    minimum delay of 0 at every pin, hold checked on both sides of a boundary) and before
    constant-driven pins were excluded, which is stricter than the final rule, their setup
    budgets within 3.5 ps of the final ones at a pin; units of fewer than 1,000 cells laid out
    before the 10 ps hold over-fix for them got 20 ps. The debug manager's node's last flow
    step, the GDS merge, failed on its fakeregfile macro (no GDS view) before ``syn/config.mk``
    allowed that; its figures are read from the final database that the flow had written, the
    merge was not rerun. The units of the two runs were not timed together.
  * ``make pnr``'s boundary budgets rest on the whole configuration's timing before placement
    (no wire delay; a wire allowance of 150 ps per side of a boundary); a thin middle segment
    (a unit that only passes a signal on) gets its own delay's share only. Hold is the
    receiving side's: an input's minimum delay credits 80 % of the earliest arrival at the
    boundary before placement, an output towards another unit has a hold-only false path; a
    pin driven by a constant in this configuration starts or ends no path. The assembled
    timing (not run on a full set of layouts) models the top-level clock tree as one that
    balances the units' reference registers and takes the top-level ports' delays relative to
    them; the wires between units have no delay there, and the nets from a unit's pins to its
    port buffers have no parasitics (this OpenROAD annotates only the nets inside an
    instance). Run on stand-ins (pre-layout netlists for the units not laid out at the time)
    it linked, balanced every clock to 0.0 ps of spread and reported per clock and corner.
  * ``make netlist-test`` on this state's hierarchical netlist of ``make pnr``
    (``NETLIST=...``, the synthesis described above): the RTL and the netlist passed from X (384
    bytes compared, 369 cycles each); not run on the routed netlists.

Limitations
-----------

- Performance monitor, simplified for area (performance monitor page): in smartnic-main a
  counter group observes only the ports whose index equals the group's index modulo 8
  (``BIND``, read in PERF_INFO), not any port; there is no snapshot copy of the counters (the
  freeze is the consistent read) and no SNAP_TIME or PERF_THR_VAL register; CYC_IDLE is derived
  at the read and differs from a counted idle time where EN changes, loads or saturation occur
  in the window (the page states the cases); the histogram's bins are powers of two only.
- Snapshot (snapshot page): remapper entries are read live, so entries read one after the other
  under traffic need not add up to the captured SNAP_OUT; age reads return 0 while
  SNAP_STATUS.SCAN is 1 (up to 34 cycles after a capture in smartnic-main), software polls SCAN.
- QoS gate (QoS page): a request that arrives while its byte bucket holds less than 2^15
  bytes and is not full waits one cycle for the registered "bucket covers the request" flag;
  a waiting atomic now takes the last read slot before an AR.
- Performance monitor: the filter applies to the transaction counters (TXNS, TXN_BEATS) in all
  modes and to the latency statistics in the ID mode only (a completion carries no AxQOS or
  address); subordinate-port groups have no latency statistics (the latency is defined at the
  manager ports). A latency longer than 2**32 - 1 cycles (8.6 s at 500 MHz) is reported modulo
  2**32, saturated at 65535. The latency unit requires full manager-port slices on AW, B, AR
  and R (both configurations have them). Group configuration written while counting applies
  from an event cycle between T-1 and T+1 of its request (RUN, FREEZE, EN and the commands are
  exact).
- Trace: a TRACE_DATA0 read of an entry not yet written is answered after the RAM read like
  every other TRACE_DATA0 read (four cycles, as its page states), with zeros; it was answered
  two cycles early, which the trace tests caught at their first run and which is fixed.
- Trace: its two trigger inputs are the fault log's "fault logged" pulse and the performance
  monitor's counter threshold trigger (PERF_THR_SEL, PERF_THR_VAL; no product test of the
  threshold trigger has run yet). The R beats of an atomic give a read-response packet without
  latency (LAT_VALID = 0).
  Decode-error request packets carry address and ID only (no length, size or burst); a read's
  response is the RRESP of its last beat; response packets carry no subordinate or address and
  are not selected by the subordinate mask or the address window. The ring takes one packet per
  cycle, against about 4 events per cycle under unfiltered full traffic of 8 managers (the rest
  are counted as lost, with markers).
- Firewall (firewall page): a denial holds its manager at that subordinate, not the channel;
  but a request of that manager granted in the denial's judgment cycle waits at the firewall's
  register output until the denial's response is taken, and the channel's later requests wait
  with it (a cost after a fault only; no queue is kept, for the W-order reason the page
  gives). A
  burst that crosses 4 KB is denied whole (CAUSE 3, PROTO 3) rather than judged page by page;
  the manager ports and the debug manager reject such bursts before, so no top-level test can
  reach that rule (a firewall unit testbench is not written). The deny pulses have no reader.
- Atomic engine (atomic engine page): several atomics in flight (4 or 2), but a write that
  overlaps a lock is held at the head of AW, with the AWs behind it: passing it would need a W
  buffer for a whole burst per held AW (not built). The engine's take costs one AW cycle per
  atomic (reserve, then take).
- Exclusive monitor (exclusive monitor page): with its park buffer full (4 entries), a read that
  needs a park entry (an exclusive read, or a read with a parked read's ID) waits at the head of
  AR with the reads behind it. An error beat of an exclusive read can clear a monitor between an
  exclusive write's decision and its forward. In the cycle of an exclusive write's decision,
  when the park's round-robin pick is an exclusive entry, ``m_ar`` presents nothing: neither
  another ready park entry nor the read at ``s_ar`` takes it in that cycle (one AR cycle per
  such decision; the m_ar source is chosen from registers so that the decision, which comes
  through the atomic engine's AW lock compare, reaches only that valid). Every subordinate with exclusive support gets the
  fabric's monitor, also those with a monitor of their own: the remapper gives the read and the
  write of an exclusive pair different fabric IDs, which a subordinate's own monitor would pair by
  ID (architecture specification, "Configurations"); accesses that reach a subordinate by another
  path are not seen. smartnic-main S6 (PCIe outbound) has no exclusive support
  (``HK_SUB_EXCL_NONE``): exclusives there get OKAY. The liveness rule holds a failing exclusive
  write's B while a claim ahead of it lasts, at most to its cap (fewer than ``3 * HOLD + 192``
  cycles after its acceptance); a B from below of its fabric ID that waits behind it ends the
  hold and waits two cycles, and the subordinate's later Bs of every ID wait those two cycles
  with it (the B channel is one stream). A held B or a claim can cost a waiting pair up to the
  cap per attempt; the page's bound counts failures, not cycles. While another manager's normal
  writes keep clearing the front failed pair's monitor, a failed pair behind it renews its claim
  without a gap, so a write behind both waits for its cap (excl_bhold_cap: its B 1,160 cycles
  after its AW). A read with ARLOCK = 1 waits at the head of AR from an
  exclusive write's decision to its act (usually one cycle). The page's bound of ``k`` failures in
  a row holds under the conditions it lists (among them ``k <= XW_MAX``, so the node sets
  ``XW_MAX`` to ``NUM_MON``); with more spinning pairs than monitors it is not claimed. Nor is any
  bound while other writes to a pair's bytes go on, atomics included: behind the atomic engine an
  exclusive write that overlaps an atomic's lock waits at the head of AW until that atomic's write
  has cleared its monitor (atomic engine page, "Later AWs"), so a stream of atomics on the words
  of spinning pairs fails their exclusive writes as long as it lasts (exatom_pairs in
  smartnic-main: at S0, an asynchronous port at half the fabric clock, each atomic holds its lock
  80 to 320 cycles and 1 of 57 exclusive writes passes in the first 4,387 cycles). No page gives a
  progress rule for exclusives against atomics on the same bytes; the test's 2,048-cycle bound
  assumes one.
- In-flight tracker (subordinate node page): the node accepts at most ``HK_SUB_TRK_RD`` reads and
  ``HK_SUB_TRK_WR`` writes in flight at one subordinate (32 and 32, 8 and 8); hazards are found at
  64-byte-line granularity with a folded page tag in smartnic-main, so a request may wait for a
  transaction that does not overlap its bytes (never the reverse).
- Manager node (manager port page): the WLAST fault's record carries AWLEN and the manager
  index only (address and manager ID are not kept per burst); the beats of a burst whose WLAST
  is wrong go to the burst's destination as counted, and its B is the subordinate's. The debug
  manager uses AXI ID 0 for every transfer, so after a time-out START is refused until the
  abandoned transaction drains (DRAIN).
- Clock converter: the outstanding tables free an entry only when the oldest entry passes it,
  so an out-of-order subordinate can hold new requests back with fewer than 32 in flight;
  requests still in the FIFOs when a port resets are answered with SLVERR even if the
  subordinate had completed them; WLAST towards the fabric comes from the beat count.
- Write-burst gate (behind the upsizers of M5 and M7 in smartnic-main): a write's AW reaches
  the fabric only after its burst's W data is collected (up to 32 cycles for 8 fabric beats
  from the 64-bit port): the cut-through release is not built (its rule changes the gate
  checker's, see the width conversion page); a burst of more than 16 fabric beats (the gate's
  depth) passes on a full buffer and can still make a subordinate's W channel wait for the
  rest of its data. The read-side gate (an AR of a narrow manager behind an upsizer issued
  only against buffer space for its whole burst) is not built: a narrow manager that takes its
  R beats slowly still holds the subordinate's R channel at 1/RATIO of its rate. Slot shares: a gated
  manager requests only while it holds a collected burst, and the arbiter gives the beats of
  its slot that it does not request to the second level, so the requirements' slot-share
  target (25 % of the slots, 25 % +- 2 % of the beats) is missed on W by a gated manager whose
  slot is longer than it can collect while the slot lasts: ``arb_badprog`` slot256 (one 256-beat
  slot per manager, 12.5 % each) measured M5 9.38 % and M7 8.79 % of the W beats before the
  frame was counted in cycles (the test now checks them against 12.5 % +- 2 % like every share,
  and the miss is a listed known failure with its figure); with the slots of one or two bursts
  of ``tdma_share`` and ``tdma_swap`` their shares are exact.
- Width converters: unpacked traffic (non-modifiable, FIXED, exclusive) uses 1/RATIO of the
  wide bus; WRAP line fills whose container is wider than the wide beat and whose start is not
  wide-aligned are sent unpacked (half bus for a 128-bit CPU's critical-word-first fills).
- Reorder buffer: a switch of an ID from direct to buffered reads costs 2 idle R cycles (1 on
  B); in one same-cycle case a read that could bypass the RAM is stored.
- QoS regulator: the latency is estimated per window by Little's law (the sum of the
  outstanding count over the window's cycles against TARGET per completion), so transactions
  that cross a window boundary are split between windows; a window should be much longer than
  the target. With the read limit on and the count one below it, an AR takes the last read slot
  before a waiting atomic with read data. A request dearer than its bucket's depth minus the
  integer rate loses up to RATE_INT tokens of refill per request (the rate is exact when the
  depth is at least the largest cost plus the integer rate; the QoS page, "Token buckets").
- Two-level arbiter: AxQOS priority is off at reset (plain round-robin until software enables
  it); with it on, a lower-AxQOS manager without a reserved slot can starve (as specified).

Checks not run or not complete
------------------------------

- The reference exclusive monitor (``hk_excl_ref``) takes an exclusive write's decision in the
  cycle it computes from the page's rule and does not check the page's "until then no
  exclusive read is forwarded": on a scratch copy of the monitor that forwards an exclusive
  read in the decision's cycle (a deliberate test bug) the scoreboard reported no error; only
  excl_arm_decide_race's own timing check at the subordinate port failed (3 errors, the write
  passed with the read forwarded one cycle before its act).
- atomic_park_move: the subordinate agent reads its memory at the AR handshake, so an atomic's
  read that overtakes an older exclusive read's data does not change that read's data; the
  test's port-order check (the atomic's AR after the read's last R beat) and the atomic engine's
  checker catch it (shown on two scratch copies with the slot's move broken), its data checks
  do not.

- FuseSoC (2.4.7, with edalize 0.6.8, from PyPI into a virtual environment; not used by CI):
  ``fusesoc core-info`` reads ``hickory_axi.core``; the targets ``lint_bringup_min``,
  ``elab_bringup_min`` and ``test_bringup_min`` (tests smoke and drv_snap, seed 1, one run each)
  ran and passed; the smartnic-main targets were not run. The core file repeats the file
  lists of ``rtl/hk_rtl.f`` and ``dv/tb/hk_tb_<cfg>.f``, and no check keeps them in step.
- The units of this release were tested on their own branches, then together on the merged
  tree (``make test-full`` equivalent, both configurations, and ``.ci/run`` on a fresh clone); the
  share tests were rerun after the last arbitration-model fix in smartnic-main only, by their
  own run, not in a full run of the final tree. No new unit was synthesized with the rest.
- CI (``make test``) runs the periphery's directed tests, the corner cases and the driver tests
  in bringup-min only; their smartnic-main runs are in ``make test-full`` (run for this state
  before landing, see "Measured figures"). The long periphery tests (reg_map, perf_count,
  perf_snapshot, perf_overflow, trace_wrap, trace_stop, trace_burst, trace_trigger, fw_rand,
  fw_default, perf_thr) run in bringup-min only, also in ``make test-full``: in smartnic-main they
  take minutes each, so smartnic-main's own register map (its arrays of 8 subordinates and 16
  groups) is checked by reg_map only when run by hand (``TESTS=reg_map CONFIGS=smartnic_main``).
- ``make perf`` ran on the tree with the monitor, trace, regulators and firewall in, as the
  table above gives; the periphery's features (TDMA, QoS, firewall) are in their reset state
  there, except in the _mon runs, which enable every counter group and the trace.
- Firewall: not covered by a test yet: a denied exclusive read arms no monitor and a denied
  exclusive write clears none; the drain events; the hold-and-drain ordering cases one by one
  (only DECERR burst contiguity and per-ID order are checked); FLOG_LOST saturation; FLOG_CLEAR
  in the cycle of a lost event; a burst crossing a 4 KB boundary. No planted-fault run.
- QoS regulator: the per-cycle gate check allows one token of slack with fractional rates (the
  ports do not show when the fraction started); atomics with read data are not exercised;
  behind a converter only an AxQOS bound is checked.
- Performance monitor and trace: where the specification's observation point is internal, the
  testbench counts from the same exported signals that the monitor counts (what is checked
  independently is the counting, filtering, pipeline timing and snapshots, not the exports);
  trace markers are checked within a slack of 3 to 12 cycles.
- ``make synth-unit`` of hk_perf at smartnic-main parameters was not run (bringup-min
  parameters: 59,110 cells, +555 ps); the firewall's comparators, the trace's capture enables
  and the monitor's first stage all load the arbiter's grant path, which is not timed end to
  end (see the synthesis line under "Targets missed").
- CI (``.ci/run``) runs ``make lint elab formal test``. Not in CI: ``make coverage`` with its
  90 % line and branch thresholds (not rerun for this state, so no coverage figure is quoted)
  and the requirements' table of 30 mutants, which is not built (no target, no table).
- The review's testbench items, as far as they go: the model's count of transactions in
  flight per manager (checked against the configured limits in every test) spans a
  transaction's request at the subordinate to its answer there, a lower bound of the
  remapper's count; writes are reported at their last W beat, so a write's span is short and
  only tests whose subordinates answer slowly reach the write limit (rand_traffic reaches 4 of
  4 in bringup-min), and decode errors are not counted. The B codes are drawn per write only
  in rand_traffic, width_mix and clock_mix (SLVERR on 20 to 40 % of the writes); the directed
  tests keep OKAY, where a B exchanged between two writes stays invisible. The address map of
  the reference model gives AxREGION 0 for every rule, as the specification's tables state no
  region. The W-order FIFO is observed through a bound observer of internal nets
  (``dv/tb/hk_w_order_obs.sv``). None of these checks has been shown failing on a planted fault
  yet: the faults (an empty test body, a decoder mask error, a remapper limit one too high, B
  codes shifted by one response, unweighted lengths, a W-order FIFO full one entry early, a
  wrong rule in the configuration include) were not run.
- Suite time: the aim of ten minutes is missed. ``.ci/run`` took 1021 s on 6 cores and 2177 s
  on 2 cores (see "Measured figures"), although CI's list now runs the periphery's directed
  tests in bringup-min only (``make test-full`` has the rest). The two Verilator builds take about
  450 s of it on 6 cores; smartnic-main simulates at 400 to 1,000 fabric cycles per second and
  bringup-min at 2,000 to 5,000 (the runner's figures), against the review's 10,000 and 50,000.
  A profile of a bringup-min run (perf) is flat: the scheduler, assertion control and class
  reference counting, no single hot spot; the testbench's process structure was cut in an
  earlier release (about 2.5 times fewer instructions per cycle), and no further attempt was
  made in this one. The random tests were not lengthened.
- The bound checkers of the clock converter bind to internal net names; some rules of the
  exclusive monitor's and atomic engine's checkers have never been seen firing.
- Verilator 5.052 drops a clocking-block output drive that equals a stale value of the block
  under random initial state; the APB requester therefore drives its outputs without the
  clocking block (``dv/agents/apb/hk_apb_master.sv``).

Found in the final review (not mended in this state)
----------------------------------------------------

- Area of the units this state changed (``make synth-unit``): the trace in bringup-min 8,048
  cells against its page's 8,000 (48 over, the handshake ANDs now inside it); the QoS regulator
  8,527 cells at smartnic-main parameters, with no area budget on its page.
- From this state's review of the layout scripts and the trace/QoS change (files read:
  ``syn/hk_pnr_top.tcl``, ``syn/hk_pnr_budget.py``, ``syn/hk_pnr_unit.sdc``,
  ``syn/hk_xbar.sdc``, ``rtl/trace/hk_trace_mgr.v`` and the ``hk_qos``/``hk_xbar`` diffs):
  the assembled timing's clock-tree model sets net delays through OpenSTA's internal calls
  (``sta::set_arc_delay``, since ``set_assigned_delay -net`` did not finish on the whole
  netlist), so it is tied to this OpenROAD's internals, and it has run on stand-ins only; the
  budget step takes a pin without an arrival in the whole design for one driven by a constant,
  which would also exclude a pin whose only start is a false-path start (none is known; not
  checked pin by pin); the trace unit
  testbench ties the new ready and RLAST inputs high, so the handshake formed in
  ``hk_trace_mgr`` is exercised only by the top-level trace tests; ``syn/hk_pnr_top.tcl``'s
  worst-slack loop repeats the one of ``syn/hk_pnr_report.tcl`` (about 6 lines); the glue
  script carries its own JSON reader in Tcl (about 600 lines in all), where Python beside
  ``syn/hk_pnr_budget.py`` would be shorter.
- Not built from the converter review: the write-burst gate's cut-through release, the read-side
  gate for narrow managers, the clock converters' out-of-order outstanding tables, the R unpack
  in the reorder buffer's output stage (so the first R beat behind a converter stays above 3
  cycles), packed WRAP fills wider than the wide beat. The APB converter's two reset races
  (clock-conversion page) are tested in part: regs_presetn (presetn during a read's access
  phase, then reads of other registers) and regs_aresetn (the fabric reset 0 to 12 cycles into
  a read); the page's slow access (PREADY held 40 cycles) and the count of accesses at
  ``hk_regs`` (at most once, a W1C write taking effect once) are not tested.
- Not built from the arbitration review: the regulator's limits and budgets counted per
  manager transaction rather than per converter piece (it needs a first-piece marker from the
  converters); the response crossbar's R burst hold is built as an option (off) but its
  utilisation against per-beat round-robin was not measured, so the shipped policy is
  unchanged.
- Not built from the area review: the debug manager's one-transaction node (written, not
  landed: its tests never got a build slot) and one data buffer; a shared acceptance-time store
  of the snapshot and the latency unit; the remedies past the performance monitor's budget
  that the monitor page lists (event-select counters, shared address windows).
- New checks not yet shown failing on a deliberate fault: the counter tests' design-count,
  identity, regulator-stall and firewall-drain checks, the trace's routing and time checks, the
  snapshot tests' scan rule (the faults are written but were not run); the regulator's release
  rule (a fault releasing after 2 windows passed qos_elevate); the exclusive monitor's
  protection (a fault halving it passed excl_monitor_replace with an earlier model). The frame
  checker ``hk_arb_slot_chk`` and the firewall checker's hold rule were shown firing. The
  arbiter's own checker ``hk_sub_arb_chk`` was cut to the new ports by the arbiter's designer
  (its beat-charged frame rules removed); the frame is now checked by ``hk_arb_slot_chk``,
  written from the page by another hand.
- Files past the coding standard's 600 lines of logic (non-blank, non-comment lines, ports and
  parameter checks included): hk_axi_downsizer.v 1,178, hk_axi_upsizer.v 945, hk_excl_mon.v 756,
  hk_sub_node.v 748, hk_mgr_conv.v 730, hk_atomic_eng.v 721, hk_sub_conv.v 659, hk_fw.v 656,
  hk_axi_cdc.v 624 (hk_xbar.v, the top level's wiring, 2,093).
- Ordering between the atomic engine and the exclusive monitor: an atomic now waits for the
  overlapping reads parked in the monitor (atomic engine page, "Address-range hazard lock").
  The split engine and monitor pass the exclusive and atomic tests of ``make test`` in both
  configurations, the exclusive monitor's decisions checked against the reference monitor at
  the unit's order points.
- hk_atomic_eng.v and hk_excl_mon.v were split by function (from 947 and 908 lines to the
  figures above) and are still past the limit.
- The firewall's figure (19,067 cells) was taken before its hold change and with its
  per-manager limit at 4 (the node uses 32).
- Checks not shown to fail: ``hk_mgr_node_chk``'s a_read_done_for_issued_ar (a last R beat of a
  read with no AR in flight) and perf_aw_lead's bound on the manager's WVALID-without-WREADY
  cycles have no planted-fault run; the out-of-reset flags of the width converters are checked
  only at the pins (first_edge, first_edge_conv), by no bound assertion.
- The upsizer's AR with both slices bypassed (M5, M7) has no out-of-reset flag of its own: its
  ARREADY is low in reset only because the manager node's is (``hk_mgr_port``'s run flag), as
  the width conversion page says; a converter placed elsewhere would need one.
- A manager that sends a burst's W beats before its AW now fills the W slice and the 4-beat W
  buffer (6 beats) before WREADY falls; legal, no target covers it.
- Test code written twice: excl_spin_tight repeats about 15 lines of excl_spin_fair and
  perf_aw_lead_one_to_one repeats perf_one_to_one's measurement loop; a shared base would serve
  both.
