Hickory-AXI test plan
=====================

This chapter lists the checks and cover points of the top-level testbench as they exist today:
what each test drives, what it checks and which requirement it covers, the scoreboard's checks,
the bound checkers, the coverage points and what is not covered yet. The testbench is written
from the specification (the architecture chapter, the registers chapter and the requirements),
not from the RTL: every expected value comes from the reference model and the scoreboard, or
from a figure of the requirements.

Running
-------

``make test`` runs ``dv/run_tests.sh``, which builds the testbench once per configuration with
Verilator (``--binary --timing --assert``, ``--x-assign unique --x-initial unique``) into
``build/test/<config>/``, runs every test of its list on fixed seeds in both configurations (in
parallel, up to one run per core) and closes with ``N passed, N failed``. Each run is started
with ``+HK_TEST=<name> +HK_SEED=<n> +verilator+seed+<n> +verilator+rand+reset+2``: the seed
drives ``$urandom`` of the whole testbench and the random initial state of every register.
Logs are ``build/test/<config>/<test>.log`` (``<test>.seed<n>.log`` where a test runs on
several seeds); the runner prints one line per run with its cycles and cycles per second.

A run passes only with exit code 0, its ``HK_TEST <name> PASSED`` line and no ``%Error`` or
``%Fatal`` line in its log (a failed bound assertion prints ``%Error``). A build warning fails
the build. A run listed in ``dv/known_failures.txt`` (configuration, test, optional seed,
reason) is reported as a known failure and does not fail the target; a listed run that passes
is reported too.

Variables: ``CONFIGS`` (``bringup_min smartnic_main``), ``TESTS`` (names), ``JOBS`` (default:
the number of cores), ``COVERAGE=1`` (builds with ``--coverage-line --coverage-user`` into
``obj_cov`` and merges the runs' data into ``build/test/<config>/coverage.dat``). An entry of the
runner's test list may name the configurations it applies to (``name:seeds:config``); the others
do not run it. Plusargs of a run: ``+HK_MAX_CYCLES=<n>`` overrides the test's watchdog limit,
``+HK_TRACE`` prints every handshake on every port, ``+HK_MGR_CLK_MHZ_<k>=<f>``,
``+HK_SUB_CLK_MHZ_<s>=<f>`` and ``+HK_PCLK_MHZ=<f>`` set the frequency of an asynchronous
port's clock or of ``pclk``, ``+HK_PCLK_SYNC`` drives ``pclk`` from ``aclk``, and
``+HK_FABRIC_CLK`` clocks every port and ``pclk`` by ``aclk`` itself (the benchmarks below), and
``+HK_SB_BYTES`` makes the scoreboard check every path at byte level (a self-check of the
byte-level checks on paths without a converter, where they must pass as well).

Testbench structure
-------------------

* ``hk_tb_top``: the crossbar ``hk_xbar``; ``aclk`` with a 2 ns period (500 MHz); the clock plan
  ``hk_dv_clk``: a port that the configuration marks asynchronous (``HK_MGR_PORT_ASYNC``,
  ``HK_SUB_PORT_ASYNC``) gets its own clock at the reference flow's frequency of that port
  (smartnic-main manager 4 and subordinate 6 at 625 MHz, subordinates 0 to 3 at 250 MHz;
  bringup-min subordinate 1 at 625 MHz), each generated clock with its own start offset (0.13 ns
  plus 0.29 ns per port index, 0.07 ns more on subordinates), so no edges are aligned; ``pclk``
  runs at 125 MHz in a build with ``HK_TB_PCLK_ASYNC`` (for the top level with the APB clock
  converter), else it is ``aclk`` itself, as the top level without that converter requires;
  a synchronous port is clocked by ``aclk``. Each port's interface, and so
  its agent, monitor and bound protocol checker, runs on the port's own clock, the APB agent on
  ``pclk``. One reset controller for ``aresetn``, ``presetn`` and the per-port resets, which
  tests pulse under traffic (assertion and release at a falling edge of ``aclk``); one
  ``hk_axi_if`` per port, connected to the flattened port vectors (data at the per-port offsets
  of ``HK_MGR_PORT_DATA_W`` / ``HK_SUB_PORT_DATA_W``); ``hk_apb_if``; the cycle counter behind
  ``hk_dv_cfg::cycle()``; a cycle watchdog that fails a hung test; the closing summary line.
* ``hk_dv_cfg``: the configuration (numbers of ports, widths, limits, the address map) filled in
  from ``rtl/include/hk_cfg.vh``, and the virtual interfaces. Every agent runs at its port's
  width (``HK_MGR_PORT_DATA_W`` / ``HK_SUB_PORT_DATA_W``) and the manager agents' bursts are
  legal on their own bus (sizes up to the port width).
* Cycle stamps of every monitor count ``aclk`` cycles. A subordinate on a clock faster than
  ``aclk`` can take an AR and a W beat in one ``aclk`` cycle in either order, so its memory
  image accepts both orders for events stamped with the same cycle (a write seen or not seen
  by such a read); at the other ports the stamps order the events exactly.
* ``hk_env``: a manager agent per manager port and a subordinate agent per subordinate port,
  each with its own configuration; the APB requester; the reference model, the scoreboard and
  the coverage. It offers traffic profiles (quiet: no gaps, no backpressure, zero-latency
  subordinates; random: gaps, backpressure, latency, reordering and interleaving drawn per
  port), waiting for idle (a hang is a given number of cycles without any handshake on any port
  while something is pending), reset under traffic with flushing, APB accesses checked
  against the register model, beat counters at every subordinate port, and the end-of-test
  checks: the scoreboard's end checks, nothing outstanding in any agent or monitor, at least
  one scoreboard check made, every transaction a test sent completed (or was aborted by a
  reset).
* Processes: no agent, monitor, counter or coverage watcher has a process of its own. Each
  ``hk_axi_if`` calls its clients from two static blocks of the interface, one on the
  clocking event of the port's own clock (the clocking blocks have sampled, the design's
  nonblocking updates of the edge are done) and one on the falling edge of the port's reset:
  first the port's agent (driver, then monitor), then the environment's port client (beat and
  handshake counters, backpressure coverage). A monitor reports each assembled transaction at
  once to a sink that hands it to the scoreboard in the same step (no mailbox and no reader
  process); a manager driver reports a completed transaction the same way, an aborted one is
  noted after the scoreboard's flush. The drivers keep their outputs in a packed structure
  that the interface's block drives after each step (the clocking blocks have inputs only; a
  clocking-block output or a write through a virtual interface costs a change trigger per
  field, evaluated at every iteration of every time step); only the valids and readies are
  written directly, between edges (start, reset, flush). Payloads are filled with
  ``$urandom``. What runs as a process is the test's own flow, the APB requester during a
  transfer, the clock generators and the reset controller. The simulator schedules the
  interface blocks from the clock nets; a class process waiting on a virtual interface would
  be resumed at every evaluation of every time step, which with the asynchronous port clocks
  of smartnic-main is several times per fabric cycle.
* The debug manager (fabric manager ``NUM_MGR``): ``hk_tb_top`` connects one more
  ``hk_axi_if`` to the ``dbm_*`` wires of ``hk_xbar`` (the debug manager towards its manager
  node), every field driven from the design. ``hk_dbm_mon``, a client of that interface like
  the agents (no process of its own), steps an ``hk_axi_mgr_monitor`` on it: its requests and
  responses reach the scoreboard as fabric manager ``NUM_MGR``'s (routing, header fields, W
  data, read data against the memory image, responses; the subordinate side accepts fabric IDs
  naming ``NUM_MGR``), and the debug manager's register-level model ``hk_dbg_model``, which the
  scoreboard also gives every APB access of 0x3400-0x3FFF: registers with strobes and reset
  values, PSLVERR on the range's holes and on the writes refused while BUSY, START refused while
  BUSY (REFUSED) or with illegal attributes (BAD_PROG, nothing issued), the header and every W
  beat of the transaction a START issues (WDATA from ``DBG_WBUF``, WSTRB from the beat address
  of ``hk_burst_addr`` and the model's own lane computation), AR or AW presented within 3 cycles
  of the START access, W not before AW, BREADY and RREADY high, and at completion BUSY, DONE,
  RESP (first RRESP that is not OKAY), RESP_ERR, RBEATS, ``DBG_RBUF``, and the DBG_DONE and
  DBG_ERR events into the register model's IRQ_STATUS bits 7 and 8 and ``irq``. A register
  access in whose window a completion falls does not check the bits the completion changes.
* The snapshot tests read the copy with ``hk_snap_copy`` (every register of 0x4000-0x7FFF that
  the configuration has, fields unpacked, reserved bits and PSLVERR noted) and bound it with
  ``hk_snap_log``, a listener of the environment's reports that keeps the manager-side cycles
  of every transaction (request, first R beat, response). The capture cycle is SNAP_TIME on the
  testbench's cycle count (the time base counts fabric cycles since reset).
* The subordinate agent's ``hold_rsp`` stops every B and R (requests are still accepted) until
  it is cleared: a subordinate that never answers.
* Every test prints, besides its own figures, the latency per manager (address handshake to
  last response, mean and maximum in cycles), the data beats per cycle at every subordinate
  port, and the scoreboard's path latencies (AR, AW, first W beat, first R beat, B).

Tests
-----

All tests run in both configurations, on fixed seeds, with every bound checker on.

smoke
  Purpose: the basic paths end to end. Stimulus: from every manager, one at a time, to every
  subordinate: an INCR4 write of the full width, a narrow unaligned INCR5, a WRAP4 starting in
  the middle of its container, a FIXED2 and an INCR16, each read back with the same shape; one
  decode-error read and write per manager. Checks: the test compares the strobed bytes read
  back with what it wrote (per lane, for FIXED the last beat that wrote the lane); the
  scoreboard checks everything (routing, fields, IDs, data, responses, DECERR). Covers:
  architecture "Transaction path", "Error behaviour".

regs
  Purpose: the register block. Stimulus: reads of every register at reset; ``paddr[1:0]`` ignored;
  writes to read-only registers; reads and writes of unmapped offsets; IRQ_ENABLE with byte strobes;
  a decode error, IRQ_STATUS and irq with the enable off and on, writing 0 and 1 to IRQ_STATUS;
  FLOG_POP on an empty and on a non-empty fault log, each followed by reads of FLOG_STATUS and
  FLOG_HEAD_INFO, and the head record's FLOG_HEAD_INFO, FLOG_HEAD_ADDR_LO and FLOG_HEAD_ADDR_HI read
  after the decode error; 400 random accesses of mapped and unmapped offsets and of random offsets
  in the register block's own range with random data, strobes and PPROT, with decode errors and irq
  checks interleaved. pclk runs at 125 MHz, so every access crosses the APB clock converter with
  wait states. Checks: every access (data and PSLVERR) and irq against the register model (accesses
  and decode-error events as windows of cycles, see decerr_mix); ID, VERSION and CFG0 to CFG3 also
  field by field against the configuration. Does not check: the number of wait states, or an access
  whose window overlaps a decode-error event (the test waits for each decode error's response
  first). Covers: registers chapter, "Register map", "Interrupts" and "Fault log and firewall global
  registers"; requirements, "Register block".

regs_presetn
  Purpose: presetn alone (integration guide, "Resets": the register block is reset by aresetn
  only). Stimulus: IRQ_ENABLE written 0x10; 12 rounds: a read of ID, CFG0 or IRQ_ENABLE with
  presetn held low for 2 pclk cycles from the 0th to the 3rd cycle of its access phase, then
  reads of ID and IRQ_ENABLE. Checks: ID 0x484B4158 and IRQ_ENABLE 0x10 (test and register
  model).

regs_aresetn
  Purpose: the fabric reset alone during an APB access (clock-conversion page, "Argument, fabric
  reset alone"). Stimulus: 26 rounds: a read of CFG0 with aresetn held low for 2 aclk cycles, 0
  to 12 cycles after its first access phase, presetn high; then a new read of CFG0. Checks: the
  cut read ends with CFG0's value or with PSLVERR and PRDATA 0; the next read returns CFG0's
  value without PSLVERR.

rand_traffic (3 seeds)
  Purpose: model-checked random traffic with backpressure. Stimulus: every manager at once, in 8
  rounds with new per-port profiles and a random stress level: INCR (1 to 256 beats, drawn by
  the coverage's length classes 1, 2-4, 5-8, 9-16, 17-64, 65-128 and 129-256 with weights 15,
  20, 20, 20, 17, 4 and 4 %; a long burst gets a narrow size and a start near its page's base
  so that it keeps the 4 KB rule), WRAP (2, 4, 8, 16 beats, aligned) and FIXED (1 to 16 beats) bursts,
  narrow sizes, unaligned INCR and FIXED start addresses, IDs drawn mostly from a pool of three
  so that an ID is reused towards the same and a different subordinate while outstanding,
  random cache, prot, qos and user; W beats before, with or after their AW; random valid gaps
  on AW, W, AR and random BREADY/RREADY at the managers; random AWREADY, WREADY, ARREADY,
  response latency and B/R valid gaps at the subordinates, responses out of order across IDs
  and R bursts interleaved between IDs; SLVERR and DECERR injected by the subordinates, and B
  codes drawn per write (SLVERR on 20 to 40 % of the writes, per port and round) so that two
  B responses exchanged between writes differ in most cases; 2 % of the requests to unmapped
  addresses. The last two rounds hold every ready low 75 to 95 % of
  the cycles (backpressure of 16 cycles and more on every channel) with a quarter of the
  transactions. Most addresses fall in a few pages per subordinate so that reads meet earlier
  writes of every manager. Up to 4000 transactions per manager in bringup-min, 640 in
  smartnic-main. Checks: the
  scoreboard, end to end; every INCR length class is hit (the coverage class counts them
  itself); at least a quarter of the planned transactions complete per direction. Covers: requirements, "Verification and sign-off" (random traffic
  with backpressure and errors); architecture "Ordering rules" 1, 2, 3 and 5.

decerr_mix (2 seeds)
  Purpose: decode errors among other traffic and their records in the fault log. Stimulus: every
  manager keeps six random legal transactions in flight with random profiles and injected
  subordinate errors; the test issues rounds (8 in smartnic-main, 16 in bringup-min) of one to
  FAULT_LOG_DEPTH + 2 decode errors one after the other from random managers and directions, the
  first round FAULT_LOG_DEPTH + 2 so that the log overflows, under a random IRQ_ENABLE of the FAULT
  and FAULT_OVF bits; after each round it checks irq, reads FLOG_STATUS and FLOG_LOST, clears the
  lost count (FLOG_CLEAR.LOST), reads every record at the head (FLOG_HEAD_INFO, FLOG_HEAD_ADDR_LO,
  FLOG_HEAD_ADDR_HI, then FLOG_POP) until FLOG_HEAD_INFO reads VALID 0, reads FLOG_STATUS and
  IRQ_STATUS, checks irq, clears IRQ_STATUS and checks irq again. A last phase without other traffic
  sends a decode-error read and write from every manager in the same cycle, three times, so that
  events coincide (the logging rules' loss of coinciding events, FLOG_LOST and FAULT_OVF). Checks:
  every DECERR response (scoreboard), every register read and irq against the register model, which
  receives the decode-error events from the scoreboard; over the run at least one record logged and
  at least one event lost. Event timing in the model: the model predicts one event per request that
  the error responder accepts (one per piece where manager 6's downsizer splits a wide burst, with
  the piece's address; an upsizer's packed WRAP with the container's base), with a window of
  acceptance cycles: the architecture's fixed latency after the manager-port handshake on a
  synchronous port at the fabric width; on a port with a width or clock converter (smartnic-main
  managers 4 to 7) from that cycle to the response at the manager port, because the converter's
  delay is not visible at the ports. An APB access is a window too (the APB clock converter runs it
  on ``aclk`` somewhere between the start and the end of the APB transfer; pclk at 125 MHz). Events
  of one manager and direction keep their order. Where events of different managers or directions
  with uncertain windows overlap (the coinciding phase in smartnic-main), the model knows how many
  there are and how much room the log has, and takes from the reads what the ports do not show:
  FLOG_STATUS.COUNT gives the number logged (FLOG_LOST must count the rest), IRQ_STATUS.FAULT_OVF
  and irq whether any was dropped, each head record read is identified with the first open event of
  its manager, direction and ID (or address) that its window allows, the earlier ones of that
  channel counting as dropped. Does not check: which of several overlapping converted events
  coincide in a cycle (only that the logged and dropped counts add up and that the logged ones are
  events of the group in a possible order); the exact cycle of a converted event; register accesses
  while a decode error is in flight (the model reports such an access as beyond it; the tests make
  none). Covers: architecture "Error behaviour"; registers chapter, "Fault log and firewall global
  registers"; firewall and fault log page, "Fault log".

w_order_deadlock (2 seeds)
  Purpose: the provocation of the W-ordering deadlock rule (architecture, "Ordering rules" 4).
  Stimulus: two random managers send one to three pairs of writes to two random subordinates in
  opposite orders (manager a: x then y; manager b: y then x, after a random offset), with W
  withheld (W after the AW handshake with long valid gaps, or W offered before the AW) and
  released in each manager's AW order; random AWREADY and WREADY backpressure at the
  subordinates, random WREADY policy (wait for AW or not), random burst lengths; 400 rounds in
  bringup-min, 110 in smartnic-main, where a ring of all managers follows (manager i writes to
  subordinate i, then i + 1). Checks: every round drains (a round with no handshake on any
  port for 20,000 cycles is reported as a deadlock); the scoreboard checks the data.

w_order_full
  Purpose: the request crossbar's W-order FIFO of a subordinate full (8 entries in
  smartnic-main, 4 in bringup-min) while another granted AW waits for it (architecture,
  "Ordering rules" 4). Stimulus: per subordinate (all three in bringup-min; S4, synchronous at
  the fabric width, and S0, behind a width and a clock converter, in smartnic-main), two
  rounds: every manager sends up to six writes of 4 to 16 beats there, W right behind AW, while
  the subordinate takes W beats on 5 % of the cycles, until the W-order observer
  (``dv/tb/hk_w_order_obs.sv``, bound to ``hk_xbar_req``) has seen the state; then WREADY
  returns to 100 % and the writes drain. Checks: per subordinate the observer saw the FIFO at
  its configured depth and at least one cycle full with an AW waiting; every round drains
  within 50,000 cycles; the scoreboard checks the data.

addr_map
  Purpose: the address map at its edges, and the configuration include against the
  specification. Stimulus and checks: the reference model's map (``hk_addr_map``, typed from the
  architecture specification, section "Address map") is compared rule by rule (base, mask,
  subordinate, region, and the address width) with the RTL's configuration include as the
  testbench top reads it; then every manager reads and writes one byte at the first and the last
  byte of every rule's region and at the first byte past it (the next region's base or an
  unmapped address, which gets DECERR), and the scoreboard checks each destination, AxREGION
  and response against the model's map. Covers: architecture "Address map"; every rule of both
  configurations.

reset_under_traffic (2 seeds)
  Purpose: reset under traffic and recovery. Stimulus: six times: random traffic with decode
  errors and backpressure on every manager, then every reset asserted at a random moment, held
  2 to 40 cycles and released, with agents and scoreboard flushed while it is low (the bytes
  of interrupted writes become unknown to the model). Then random traffic with full checking;
  then every manager sends, for each ID of a sweep (all IDs in bringup-min, 32 in
  smartnic-main), a read and a write to each subordinate in turn and to the error responder;
  then, behind subordinates with a 300-cycle response latency, each manager in turn offers twice
  its outstanding limit of reads, then of writes. Checks: the scoreboard after the reset; every
  phase drains (a count left at another destination would stall a reused ID: no handshake for
  50,000 cycles is a hang);
  exactly the configuration's outstanding limit of reads and of writes reaches the subordinate
  before its first response (a count left over from before the reset would lower it). The
  status idle signals are not ports, so these checks go through behaviour. Covers:
  requirements, "Verification and sign-off" (reset under traffic).

id_reuse
  Purpose: the requirements' directed corner case "an ID reused toward a second subordinate
  while responses are outstanding". Stimulus: per round and manager, a transaction with ID n to
  a subordinate with a 60-cycle response latency (or to the error responder), then one with
  the same ID to another subordinate; reads or writes; then reads and writes of one ID mixed
  across two subordinates. Checks: the second request reaches its subordinate only after the
  first one's response left the first subordinate (architecture, "Ordering rules" 2); the
  manager receives the responses in issue order; the scoreboard checks the rest.

latency
  Purpose: the latency targets. Stimulus: one transaction at a time (no contention) from every
  manager to every subordinate, reads and writes of 1 and 4 beats, quiet profile (zero-latency,
  always-ready subordinates, no backpressure). Measures, in ``aclk`` cycles, the requirements'
  definition: AR from its handshake at the manager port to the first cycle of ARVALID at the
  subordinate port ("presented"), and the first R beat from the first cycle of RVALID at the
  subordinate port to its handshake at the manager port (RREADY is high there, so that is the
  cycle it arrives); AW, the first W beat and B the same way, for information. Results are kept
  per path class, named by the converters on the path (width converter at the manager port,
  clock converter at the manager port, width converter at the subordinate port, clock converter
  at the subordinate port, or none): minimum, mean and maximum per class and channel, the
  largest value per subordinate port and class, and a line per class that says whether its AR
  maximum meets 4 and its first-R maximum meets 3. Checks: the requirements ("Performance
  targets") state the limits for synchronous ports with no contention; they are judged on the
  class without any converter (synchronous ports at the fabric width), which fails the test
  when it misses either limit. A class with a width or clock converter on the path is reported
  with the same figures and the same meets/misses statement but not judged: the requirements'
  limit is for synchronous ports, and the width and clock conversion pages give those units'
  own latency. Also checks exactly one stamp of each kind per transaction and a sample of every
  kind. Does not check: latency under contention, with backpressure or with subordinate wait
  states; the converter classes against any limit; the subordinate-side units' latency one by
  one (only the sum along a path).

throughput
  Purpose: the data rate of one subordinate shared by all managers. Stimulus: every manager
  streams INCR8 reads and writes of the full width to subordinate 0, zero-wait, no gaps and no
  backpressure. Measures at subordinate 0, over 2,000 cycles after a 200-cycle warm-up: R and W
  beats per cycle, idle cycles, and idle cycles between the last beat of a burst and the next
  beat (the bringup-min aim: none at burst boundaries). Prints the requirements' 0.92 beats per
  cycle (all eight managers on one subordinate, smartnic-main) beside them for reference; the
  benchmark target itself is measured by ``make perf`` (Benchmarks). Checks (clear bugs only): beats in
  the window on R and on W; the R and W beat totals at the subordinate equal what the managers
  requested and sent, counted on the subordinate's bus (a width converter on the path packs or
  splits the beats); the window counts cycles of the subordinate's own clock.

width_mix (2 seeds)
  Purpose: random traffic over the paths that cross a width converter: bringup-min's
  subordinate 2 (32 bits behind the 64-bit fabric), smartnic-main's 64-, 128- and 512-bit
  managers and 512- and 64-bit subordinates. Stimulus: 4 rounds with new random profiles, every
  manager at once, 75 % of the requests to subordinates whose path from that manager is
  converted; the random bursts of rand_traffic (every size up to the manager's width, INCR up to
  256 beats, WRAP, FIXED, narrow and unaligned starts, Modifiable and Non-modifiable AxCACHE, so
  the upsizer packs and passes), 12 % long full-width INCR bursts to the end of a 4 KB page (a
  downsizer splits those past 256 narrow beats), 2 % decode errors; SLVERR and DECERR injected;
  700 transactions per manager in bringup-min, 120 in smartnic-main. Checks: the scoreboard's
  byte-level checks on the converted paths and the field checks on the others; the test fails
  when no path of the configuration is converted, when no transaction crossed a converter, and
  when a downsizer is on some path but no transaction was split. Does not check: how the
  converters choose sizes and lengths beyond legality and the byte rules, their latency and
  throughput. Covers: requirements, "Width converter" (upsizing and downsizing, INCR, WRAP and
  FIXED, narrow transfers, strobe packing, burst splitting and response merging); width
  converter page, "Upsizer rules", "Downsizer rules".

clock_mix, clock_mix_alt
  Purpose: random traffic across the 625, 500 and 250 MHz clocks. Stimulus: 4 rounds of random
  traffic with random profiles; synchronous managers send 75 % of their requests to the
  asynchronous subordinates, the asynchronous manager to every subordinate; 700 transactions per
  manager in bringup-min, 120 in smartnic-main. clock_mix runs the reference flow's clocks;
  clock_mix_alt swaps them (bringup-min's subordinate 1 at 250 MHz; in smartnic-main the 625 MHz
  ports at 250 MHz and the 250 MHz ports at 625 MHz) and detunes each generated clock by 0.3 %
  (1605 ps, 3988 ps, ``pclk`` 8024 ps) so that the edges slide through every relative phase
  instead of repeating a few. Checks: the scoreboard (headers unchanged through a clock
  converter, only the latency differs; byte level where a width converter is on the path too),
  every agent sampling on its own clock; the bound FIFO and converter checkers. The test fails
  when no port is asynchronous. Does not check: the latency figures of the clock conversion page
  (printed only), metastability (a two-valued simulator resolves every sample).

port_reset_sub (3 seeds in bringup-min, 1 in smartnic-main), port_reset_mgr (smartnic-main)
  Purpose: the requirements' directed corner case "reset of one asynchronous port while the
  other side carries traffic" (clock conversion page, "One-sided reset"): port_reset_sub resets
  an asynchronous subordinate port (bringup-min's subordinate 1; in smartnic-main a random DDR
  port, subordinates 0 to 3, which also have an upsizer), port_reset_mgr smartnic-main's
  manager 4 (bringup-min has no asynchronous manager). Stimulus: 5 rounds: every manager sends
  random traffic, half of it through the port under test (except, for a subordinate port, a
  manager wider than the fabric: smartnic-main's manager 6, whose downsizer issues the pieces of
  one transaction into the fabric as transactions of their own, which a reset can split between
  the converter's error answer and the subordinate; the model does not predict that mix, so
  that manager sends only to the other subordinates until the capacity check); after 100 to 900 cycles the port's
  reset alone is asserted (at a falling edge of ``aclk``), its agent flushed while it is low
  (a subordinate's memory kept; a manager's unissued requests kept and sent after the restart),
  held 1 port cycle in the first round and 2 to 60 after, released; more traffic follows while
  the port restarts, then the round drains. Then random traffic with full checking, and the
  capacity check. Checks: the model predicts (``hk_sb_port_reset``) which transactions must get
  the converter's error answer (SLVERR B; the remaining R beats with SLVERR, zero data, RLAST
  last), which may (not at the subordinate yet, or answered there shortly before the reset),
  and, for a manager port reset, that none of its old transactions is answered at the manager,
  that each may vanish or complete at its subordinate, and that an abandoned write's W burst
  carries the manager's beats unchanged up to those it sent, then only beats without strobes;
  the scoreboard checks everything else as usual (per-ID order, RLAST and beat counts on the
  surviving side, nothing duplicated, nothing lost: every transaction gets exactly one response,
  every sent transaction completes or was aborted by the reset); every round drains (nothing
  hangs: no handshake for 50,000 cycles is a hang); the resets hit transactions in flight
  (the test fails otherwise); a read that reaches the subordinate while a write is in progress
  there, when the reset then cuts that write short, is checked with the write's bytes unknown
  (the memory image, ``hk_mem_image``; bringup-min seeds 2 and 3 have such a read); after the
  last reset, behind subordinates with a 300-cycle latency,
  exactly as many reads (then writes) reach the subordinate before its first response as the
  limits allow (through a subordinate port: the converter's MAX_OUT of 8 or 32, or all managers'
  limits together if lower; through a manager port: its limit of 32), so the outstanding counts
  of the converter and the node returned to zero. Does not check: the restart's cycle counts,
  the status outputs of the converter (not top-level ports), which of the "may" transactions
  got the error answer, the data of the beats before the error beats on a path that also has a
  width converter, a reset pulse shorter than one port cycle, a reset of the fabric side
  alone (not supported by the design), and a subordinate port reset under traffic of a manager
  wider than the fabric (see the stimulus). Matching after a manager port reset: the writes
  whose W burst the manager had not finished join the routing queues in AW order (handshake
  cycle, then the order in which the test created them: the 625 MHz port can hand over two AWs
  in one ``aclk`` cycle); a request that the reset lets vanish is passed over at the subordinate
  when the request there does not match it (address, length, size, burst; on a converted path
  the bytes it moves and the header fields the converters keep), so an abandoned request and a
  new one to the same bytes with other header fields are told apart. Two such requests with
  identical headers would be matched in queue order (not distinguishable at the ports).

exatom_rand (2 seeds)
  Purpose: exclusive accesses and atomics mixed into random traffic. Stimulus: 4 rounds with
  new random profiles and SLVERR/DECERR injection (none on exclusives or atomics at a
  subordinate that serves them natively); per manager one process sends random legal traffic
  (IDs below the upper quarter of the ID space, which is kept for atomics) with atomics mixed
  in at 25 %: AtomicStore and AtomicLoad with each of the eight operations in little- and
  big-endian, AtomicSwap (1, 2, 4, 8 bytes), AtomicCompare (2 to 32 bytes, as many beats as
  the port needs, the compare value at an address aligned to the outbound size), every byte
  strobed, each ID used by one atomic at a time; a second process per manager runs exclusive
  pairs (read of 1 to 16 beats, a power of two up to 128 bytes, aligned; then the write of the
  same address, size, length and ID) into the subordinates' hot windows, where every manager's
  writes land too. Before the rounds, a self-check compares the testbench's two atomic
  implementations (the subordinate agent's executor and the model's) on 400 random cases and
  a few values worked out by hand. Up to 250 transactions and 25 pairs per manager and round in
  bringup-min, 60 and 8 in smartnic-main. Checks: the scoreboard with the exclusive and atomic
  model (below). Covers: requirements, "Verification and sign-off" (exclusives and atomics in
  random traffic).

excl_fail_intervening
  Purpose: an exclusive write fails after an intervening write. Stimulus: per subordinate, 4
  rounds: an exclusive read of one bus word; a full-width write of the word by the other
  manager (odd rounds: by the same manager with another ID); the exclusive write. Where the
  crossbar's monitor serves the subordinate, a control pair without an intervening write
  follows. Checks (besides the scoreboard): the exclusive write after the intervening write
  gets OKAY and a read-back shows the intervening bytes (not performed); the control pair gets
  EXOKAY on its read and write and the read-back shows its bytes. At a subordinate with native
  exclusives the control pair is left to the model, because that subordinate matches on the
  AXI ID at its port and the crossbar gives a read and a write of one manager ID different
  fabric IDs. Does not check: exclusives of more than one beat (exatom_rand has them).

excl_monitor_replace
  Purpose: monitor replacement with more exclusive readers than monitors. Stimulus: per
  subordinate without native exclusives, HK_EXCL_MONITORS + 2 keys {manager, ID} read
  exclusively one after the other, one 8-byte location each, then write exclusively in the same
  order; then 60 random steps over those keys (exclusive reads, exclusive writes of the key's
  last read, plain writes into the locations). Checks: in the first phase the first two keys
  fail (OKAY), the others succeed (EXOKAY), as the exclusive monitor's unit page gives it (the
  valid monitor of the key, else the lowest free one, else round robin); in the second phase
  every response and memory effect against the model's monitor slots. Does not check: the
  pointer's value directly (not a port).

excl_split_race
  Purpose: the requirements' directed corner case "an exclusive store racing a normal write
  that a downsizer has split", with the write really split. Stimulus: 40 rounds on the first
  subordinate with the crossbar's exclusive monitor behind a narrower port (bringup-min:
  subordinate 2, 32 bits against the 64-bit fabric; its port's downsizer splits a burst of more
  than 256 narrow beats into pieces): manager 0 reads 8 bytes at X exclusively (X in the last
  quarter of a burst of 512 narrow beats, within one 4 KB page); a second manager at the fabric
  width writes the burst and manager 0 sends the exclusive write, in a random order with 0 to
  700 cycles between them; a read-back of X follows. Every eighth round the burst ends one byte
  before X. Checks: the scoreboard's converter pieces show the burst as two pieces or more at
  the subordinate; the outcome and the data against the model (a failing exclusive write is
  answered by the monitor and never reaches the subordinate); the control rounds succeed; the
  test fails unless both outcomes are seen: a failed exclusive write with a piece of the burst
  at the subordinate after the exclusive read and before the write's answer, and a successful
  one with the burst racing it. Does not check: which outcome a given delay gives (arbitration).

atomic_read_overlap
  Purpose: the requirements' directed corner case "an atomic overlapping an in-flight read to
  the same bytes", with the race created in both orders. Stimulus: 32 rounds on a subordinate
  whose atomics the engine executes (else one with native atomics), reads answered after 60 to
  120 cycles: a known pattern written into a 4-beat block; an atomic of a random kind and size
  inside the block (an AtomicCompare matching the pattern in half of the rounds). Even rounds:
  a 4-beat read of the block and, while the subordinate holds it, the atomic. Odd rounds: the
  atomic and, while it has no response, the read and a write of the block's first beat right
  behind it. A read-back after each round. Checks: in even rounds the read returns the pattern
  (the pre-atomic data), in both orders the atomic's original value is the pattern, both against
  what the test wrote (engine subordinates); the overlap was in flight (read held at the
  subordinate, or atomic without its response) in at least three quarters of the rounds of each
  order; the read's data against the memory at its request, the atomic's result and responses,
  the hazard lock (no overlapping request at the subordinate between the engine's read and the
  end of its write), all against the model. (It replaces two tests of the same case.)

atomic_error
  Purpose: error responses through the atomic engine. Stimulus: per subordinate without native
  atomics and per AWATOP kind: a known pattern written; an atomic (AtomicCompare matching the
  pattern) while the subordinate answers every read with SLVERR; the same while it answers
  every write with SLVERR; a read-back after each. Checks (engine's unit page, "Responses,
  exactly"): read error: B SLVERR, R beats SLVERR, no write at the subordinate; write error: B
  SLVERR, R OKAY with the original value, the write performed; memory against the model. Does
  not check: DECERR from the subordinate, illegal atomics (the engine's SLVERR without a
  request), a partial error on one of two read beats.

lock_edges
  Purpose: the first and the last byte of an atomic's lock and of a monitor's range, and one
  byte outside each. Stimulus: 16 atomic rounds (reads answered after 150 to 200 cycles, so
  that the lock lasts) with a one-byte write of the other manager to the container's first
  byte, last byte, the byte before or the byte after, while the engine's read is at the
  subordinate; 16 monitor rounds: an exclusive read of 2, 4 or 8 bytes, a one-byte write to its
  first byte, last byte, the byte before or after, the exclusive write. Checks: the writes on
  the lock's edges are held (the model's hazard-lock check); a write one byte outside completes
  while the atomic is in flight; the exclusive write fails (OKAY) after a write on the monitor's
  first or last byte and succeeds (EXOKAY) after one outside.

excl_slverr
  Purpose: error responses around exclusives at a subordinate with the crossbar's monitor.
  Stimulus: 24 rounds, in turn: a passing exclusive write answered SLVERR by the subordinate; a
  failing exclusive write (its monitor cleared by another manager's write) while every write is
  answered SLVERR; an exclusive read answered SLVERR, then its exclusive write; a plain pair.
  Checks: B SLVERR (passed unchanged, the write performed), OKAY (answered by the monitor, never
  at the subordinate), OKAY (the read armed nothing), EXOKAY; memory against the model.

excl_spin_fair
  Purpose: the exclusive monitor's liveness rule. Stimulus: k = min(managers, monitors) managers
  spin on one 8-byte word (exclusive read, exclusive write of the value plus one) until each has
  12 successes; reads answered within 40 cycles (within the monitor's HOLD). Checks: no manager
  fails more than k times in a row (the monitor page's bound for k spinners); every manager
  succeeds; the word ends at its start value plus the number of successes.

excl_spin_tight
  Purpose: the liveness rule with the tightest spin, at both kinds of subordinate port.
  Stimulus: k = min(managers, monitors) managers, one ID each, spin on one 4-byte word: an
  exclusive read and, as soon as its data is back, the exclusive write of the same address and
  size (the value plus one), without pauses, until each has 12 successes; once at the first
  synchronous fabric-width subordinate with the crossbar's monitor and once at the first
  asynchronous one (smartnic-main S4 and S0, bringup-min S0 and S1); reads answered within 40
  cycles. Checks per subordinate: no manager fails more than k times in a row; every manager
  succeeds; the word ends at its start value plus the successes; every response against the
  model.

excl_poll_hang
  Purpose: an exclusive write is answered within a bound that no other manager's requests
  extend, while a failed pair polls with exclusive reads (exclusive monitor page, "Liveness
  rule", "Hazards and deadlock"). Stimulus: at the first synchronous fabric-width subordinate
  with the monitor and the atomic engine (smartnic-main S4, bringup-min S0), zero-wait, one
  4-byte word at base + 0x6C00, ID 1: M0 and M1 read it exclusively, M0's exclusive write passes
  and M1's fails; M1 then polls the word with an exclusive read every 60 cycles and never
  writes; 100 cycles later M0 runs exclusive pairs until one passes, while M1 polls on for at
  least 3,000 cycles. Checks: each of M0's exclusive writes gets its B within 1,760 cycles of
  its AW (the page's cap of 3 x HOLD + 192 cycles plus 32 for the path) while M1 polls; M0
  passes within 3 attempts while M1 polls; M1's polls return the written values and the word
  ends at M0's last passing write.

excl_bhold_stream
  Purpose: a failing exclusive write's held B holds back only the later Bs of its own ID
  (exclusive monitor page, "Exclusive write", "Hazards and deadlock"). Stimulus: at the same
  subordinate, zero-wait, words A, B, C at base + 0x6000, 0x6400, 0x6800, 4-byte accesses: M0
  and M1 read A exclusively (ID 1), M0's exclusive write passes and M1's fails; M1 reads A
  exclusively again (its failed pair claims) and writes it exclusively 400 cycles later;
  throughout, a stream of single-beat writes to the lines at C, one every 4 cycles, at most 4 in
  flight (M2 with ID 0; bringup-min: M1 with ID 7); 100 cycles after M1's second read M0 reads A
  exclusively, writes it exclusively (failing behind M1's claim) and at once writes B normally
  with ID 1. Checks: at the subordinate port BVALID is never high with BREADY low for more than
  4 cycles in a row (the page's two cycles, one for the port slice's registered ready, one for
  a made B ahead in the unit's B register); the stream's longest B wait after M0's step does
  not exceed its longest before it by more than those 4 cycles; M0's normal write gets its B
  after its failing exclusive write's, and both arrive.

excl_leave_mismatch
  Purpose: a failed pair whose exclusive writes its armed monitor does not match leaves the failed
  pairs and holds no other pair back (exclusive monitor page, "Exclusive write", "Fail"; "Liveness
  rule"). Stimulus: at the same subordinate, zero-wait, the 4-byte word A at base + 0x7000 (16
  bytes written first), ID 1: M0 and M1 read A exclusively, M0's exclusive write passes and M1's
  fails; then M1 repeats an exclusive read of A and an exclusive write that does not match it, of
  five kinds in turn (8 bytes at A in one beat or two, 2 bytes at A, 4 bytes at A + 4, and the
  illegal FIXED 2 x 2 bytes at A; the testbench refuses the other illegal forms, which break AXI's
  rules for a manager), never a matching one, while M0 runs exclusive pairs on A: first five
  lockstep rounds, one per kind (M1 re-reads and claims, M0's write fails behind the claim, M1's
  write of the kind makes its pair leave, M0's next pair passes, M1's write of the kind with its
  monitor cleared makes it join again), then free running with random pauses until M0 has 24 more
  passes. Checks: M0 never fails twice in a row (the page's rule gives at most 2 attempts per
  pass); each held B of M0 comes within 32 cycles of the AW of M1's next non-matching write (the
  leave) and within 1,760 cycles of its AW; in the lockstep rounds M0's write during the claim
  fails and is answered only after that AW, the next passes, and the reference monitor counts a
  failed pair leaving at a write (n_leave_wr) at each round's first write of M1; the data is exact
  (M0's reads return its last passing value, the 16 bytes end as written, M1's writes changing
  nothing).

excl_bhold_cap
  Purpose: a failing exclusive write whose hold keeps a claim that never ends gets its B at its
  cap (exclusive monitor page, "Exclusive write": the third hold-epoch boundary after the
  acceptance, at least 2 x HOLD + 64 and fewer than 3 x HOLD + 192 cycles after it). smartnic-main
  only (it needs three monitors and four managers). Stimulus: at the same subordinate, zero-wait,
  the 8 bytes at Y = base + 0x7400, ID 1: M1's pair F1 fails first on 8 bytes at Y (M3's normal
  write to Y + 4 clears its monitor before its exclusive write), M2's pair F2 fails on the 4 bytes
  at Y behind F1's claim; then, in rounds 150 cycles apart, M3 writes Y + 4 again (F1's claim
  ends), M1 writes Y exclusively (fails, not armed) and re-reads it (F1 claims again), and M2
  re-reads Y and writes it exclusively (fails behind F1's claim): F2's claim is renewed without a
  gap; after two such rounds M0 reads the 4 bytes at Y exclusively and writes them exclusively,
  failing behind F2's claim, and the rounds go on past M0's B. Checks: M0's B comes at least 1,088
  and at most 1,760 cycles after its AW (the cap plus 32 for the path); the reference monitor's
  claim of F2 lasts without a gap from M0's AW to its B; every exclusive write fails; each held B
  of F2 comes within 32 cycles after M3's next write's AW; F2 re-arms within HOLD; the data is
  exact.

excl_arm_decide_race
  Purpose: an exclusive read's forward, which arms a monitor, racing an exclusive write's
  decision cycle by cycle (exclusive monitor page, "Exclusive read", "Exclusive write": the
  decision is registered and no exclusive read is forwarded until the act; "Ordering of
  events"; "Observable properties"). Stimulus: at the first synchronous fabric-width subordinate
  with the monitor and the atomic engine (smartnic-main S4, bringup-min S0), reads answered at
  once, writes after a fixed B latency LB of 28 or 45 cycles, 8-byte exclusives. Re-arm: pair P
  (M0, ID 1) reads A exclusively; M1 writes B (another line) normally, and once that write is at
  the subordinate P reads B exclusively, which parks until the write's B and then re-arms P's
  monitor at B; d cycles after M1's write P writes A exclusively, with a normal write of M0 to
  a third line right behind it; d sweeps LB - 8 to LB + 10. Replacement: HK_EXCL_MONITORS + 1
  pairs; all but one (R) arm a monitor each and wait 592 cycles (past PROT + 64), so every
  monitor is unprotected; R's exclusive read parks behind a normal write to its line and its
  forward replaces the monitor at the replacement pointer, whose pair writes exclusively d
  cycles after that write; 12 values of d around the first failing one of the re-arm sweep.
  Checks: every exclusive write's outcome against the reference monitor, which counts exactly
  one act per round; the read was parked; at the subordinate port (the read's AR against the
  exclusive write's AW, or for a failing write the AW of the normal write behind it, whose
  distance is measured in the passing rounds and must not vary) a passing write's read is
  forwarded at least 1 cycle after its act and a failing write's at least 2 before it (none in
  the decision's or the act's cycle); in the replacement rounds the read's arm is a
  replacement exactly when it comes at most 2 cycles after the act (before the passing write's
  clear applies); at least 4 re-arm rounds and 2 replacement rounds have the forward within 2
  cycles of the act, each with a pass and a failure among them; the data is exact (each read
  returns the last value written to its line, the lines end at their last values). Does not
  check: the decision's waits for pending clears and for a read with ARLOCK = 1 at s_ar (the
  race has no write forwarded in the two cycles before the decision and no such read waiting).

exatom_pairs
  Purpose: random exclusives and atomics with more {manager, ID} pairs than monitors. Stimulus:
  every manager runs two or more exclusive pairs (more pairs than monitors) that increment random
  words of four (two per 64-byte line), 6 times each, retrying until they succeed, and one
  process of AtomicStore / AtomicLoad ADD of random amounts on the same words. Checks: some
  exclusive write succeeds at least every 2,048 cycles (2 x (PROT + HOLD): replacement
  protection rules out a livelock by replacement) and every pair reaches its count; each word
  ends at its start value plus the increments and the atomics' operands; every response and
  the atomics' original values against the model.

atomic_after_write
  Purpose: an atomic that waits for an older overlapping write (atomic engine page, "Older
  traffic"; subordinate node page, "Retirement"). Stimulus: 34 rounds on subordinate 0:
  manager 0 writes 256 bytes INCR at 0x3000; 0 to 16 cycles later the last manager sends an
  AtomicCompare of 2 to 32 bytes on a container inside it (matching compare value in every
  other round); a read-back. Checks: responses, the atomic's original value and memory against
  the model; the write still without its B when the atomic was sent in 3/4 of the rounds.

atomic_illegal
  Purpose: atomics the engine does not take. Stimulus: 12 rounds on a subordinate whose atomics
  the engine executes, from a manager at the fabric width: an AtomicCompare of 16 or 32 bytes in
  4-byte beats (AWSIZE narrower than the fabric beat), or one of 16 bytes at an address aligned
  to 8 but not 16 sent as INCR; then a legal AtomicCompare on the same bytes and a read-back.
  Checks: B SLVERR and max(1, (AWLEN + 1) / 2) R beats of zero data with SLVERR, nothing of the
  atomic at the subordinate (model); the legal compare succeeds; memory against the model.

atomic_upper_compare
  Purpose: AtomicCompare with AWADDR at the upper half of its data (AMBA AXI, "AtomicCompare":
  WRAP, a single transfer permitted with AWADDR aligned to half the outbound size, not to
  AWSIZE). Stimulus: manager 0, 2 bytes (AWSIZE 1, AWLEN 0) at 0x2081 of subordinate 0's region;
  then 2 to 32 bytes from every manager to every subordinate (one transfer where the data fits
  the manager's bus, otherwise full-width WRAP beats), the whole container strobed, equal and
  different compare values, each between a write and a read of its container. Checks: R data, B
  and memory against the model; every checker on.

atomic_park_move
  Purpose: an atomic whose snapshot holds an exclusive read parked in the exclusive monitor waits,
  after that read's forward, for its last R beat (atomic engine page, "Read-modify-write
  sequence", step 2, and "Address-range hazard lock", older traffic; exclusive monitor page,
  "Exclusive read"; subordinate node page, "Ordering rules of the node"). Stimulus: 24 rounds at
  the first synchronous fabric-width subordinate with the monitor and the engine (smartnic-main
  S4, bringup-min S0), each on a 128-byte block: M0 writes a pattern; with writes answered after
  150 to 250 cycles and reads after 100 to 200, M0 writes the block again (W, every byte
  changed); once W's AW is at the subordinate, M1 reads 1 to 128 bytes inside it exclusively
  (XR), which waits in the park behind W; once the reference monitor shows XR parked, M2
  (bringup-min: M0 with an atomic ID) sends an atomic whose read bytes overlap XR's (AtomicLoad
  ADD or another operation, AtomicSwap, AtomicCompare matching in half of its rounds,
  AtomicStore; 1 to 8 bytes); a read-back. In every third round W writes only one line of the
  block, XR the whole block and the atomic the other line, so that XR's park entry is the
  atomic's only older overlapping transaction. Checks: at the subordinate port (by fabric ID)
  XR's AR after W's B and the atomic's AR after XR's last R beat; XR's data and the atomic's
  original value are the bytes that W and the pattern left, and the read-back's bytes outside
  the atomic too, all against what the test wrote; a race (XR still parked at the atomic's AW
  handshake, at the subordinate at least 16 cycles after it and before the atomic's read) in at
  least three quarters of the rounds; the atomic's result, responses and memory against the
  model. Does not check: the snapshot's registers (not ports); with the subordinate agent
  reading memory at the AR handshake, an atomic read that overtook XR's data would not change
  XR's data, so the port order is the check for that.

decerr_atomic
  Purpose: atomics with read data at an unmapped address. Stimulus: manager 0 sends AtomicLoad
  (three operations), AtomicSwap and AtomicCompare of 4 and 8 bytes (AtomicCompare also 16 and
  32), two rounds. Checks: DECERR B and AWLEN + 1 R beats (AtomicCompare max(1, (AWLEN + 1) / 2))
  of zero data with DECERR (scoreboard, architecture "Error behaviour"); the manager node's
  checker counts those R beats.

first_edge
  Purpose: traffic at the first edge that AXI allows after reset (AMBA AXI, "Reset"). Stimulus:
  the transactions are queued while every reset is held; every manager port presents a write
  and a read of two full-width beats right after E1, the first edge that samples aresetn high,
  then reads the written bytes back. Checks: AWVALID, WVALID and ARVALID high at E2 (the
  stimulus); every transaction completes within 3,000 cycles, data against the model; every
  ready output at the pins (mgr_awready, mgr_wready, mgr_arready, sub_bready, sub_rready) low
  at every edge in reset, at E1 and at E2 (integration guide, "Resets").

first_edge_conv (smartnic-main)
  Purpose: the converters' bound protocol checkers with valids from E1. Stimulus: as first_edge
  from the manager ports narrower than the fabric (M5, M7, behind an upsizer). Checks: as
  first_edge without the ready rule; the converters' checkers judge the valids against the
  reset pin. bringup-min has no such port.

Arbitration tests
~~~~~~~~~~~~~~~~~

The arbitration tests share ``hk_test_arb_base``: a target subordinate port at the fabric width
and clock (smartnic-main subordinate 4, bringup-min subordinate 0; ``+HK_ARB_SUB=<s>``), bursts
that move 8 full-width beats at that port from every manager (narrower managers send more beats
of their own width, the 512-bit manager 4, all Modifiable so that the width converters pack them
into the same fabric beats), and a saturated port: the subordinate takes at most 2 reads and 2
writes at a time (1 in bringup-min, whose managers have 4 outstanding transactions each, so that
every manager's next request still waits at the arbiter), zero latency, no backpressure.
``hk_arb_counter`` observes the port itself, never the design's internal signals: every AR and
AW handshake in order (manager from the fabric ID's top field, AxLEN, AxQOS), R beats by RID and
in AR order, W beats in AW order (AXI4 has no WID; a W beat taken before its AW is attributed
when the AW arrives); each grant's data beats are counted. Shares are taken over whole frames of
grants (frame length times the grants of one slot) and compared with ``hk_arb_model``, the
transaction-level model of the arbiter page (levels, beat-charged slots, round-robin pointer,
grant sequences, shadow swap, load rules); 2 percentage points of tolerance, the requirement's.
The model's premise is that every manager requests at every arbitration. It holds for reads and
for every manager without a write-burst gate. On W it does not hold for a manager behind a
gate (width conversion page, "Write-burst gate": smartnic-main M5 and M7): its AW is presented
only once the burst's W data is collected, at its port's bytes per cycle, into a FIFO of one
INCR8 at the fabric width, and the arbiter page gives the beats of its slot in which it does
not request to the second level. Its W share is therefore checked, 2 points of tolerance on
each side, between two model figures: the share with continuous requests (the most it can
receive) and the least share the specification allows, from ``hk_arb_model``'s supply-limited
prediction: the gated manager starts its slot with a full FIFO, collects its port's bytes per
fabric cycle while the FIFO has room, requests only while it holds a collected burst, and the
port moves one beat per cycle (the fastest, so the least collection time between grants).
Where its collection keeps up with its grants (short slots, slots spread over the frame,
TDMA off) the two figures are equal and the check is the one of a continuous manager; the log
marks a bounded check "(gated)". The managers without a gate keep the model's share +- 2 points.
The arbiter is programmed over APB through ``hk_arb_prog`` (the registers chapter's programming
sequence), every access checked against the register model (``hk_arb_reg_model`` under
``hk_reg_model``). The register model does not know the cycle of a swap under traffic: from the
commit until a read of ARB_STATUS or a locked write settles it, PENDING, SWAP_DONE, the
blocks' contribution to irq and the PSLVERR of locked writes are open, and an observation that
no timing explains (PENDING cleared without SWAP_DONE) is an error; with the port idle the swap
is taken as done at the commit.

tdma_share
  Purpose: the requirements' slot-share target (25 % +- 2 % in smartnic-main and in
  bringup-min) and the model's shares for other tables, with the frame counted in fabric cycles.
  Stimulus: every manager streams reads and writes of 8-beat bursts to the saturated target; a
  sequence of tables (slots of 8 cycles, or multiples, so that every slot decides a whole number
  of grants whatever the phase of the port's admissions), each committed under that traffic:
  quarter (smartnic-main: manager 0 holds 7 of 28 slots, the others 3 each; bringup-min:
  manager 0 holds 1 of 4, manager 1 the other 3), owner (one manager holds part of the frame,
  the rest unreserved), equal (one slot each), noslot (the last manager has no slot, unreserved
  slots), long (slots of four bursts), qos (QoS on, unreserved slots, manager 1 at AxQOS 5, the
  others 0). Checks: per table, after the swap and 64 grants of warm-up, the R and W beats of
  every manager over the grants decided in 50 frames (quarter) or 10 frames (the others;
  ``+HK_ARB_FRAMES=<n>`` sets every case) within 2 points of the model (hk_arb_model: the frame
  advances one position per cycle, a grant of B beats is decided every B cycles), always: no
  case turns its check off, and a window whose shares depend on the admission phase by more
  than 0.1 points fails; the swap seen within one frame of the active table plus the APB
  accesses. In bringup-min (4 outstanding transactions per manager) a run of more than two
  bursts of one manager can exceed its outstanding limit (arbiter page, "Share under
  saturation"); a miss there is listed in the known failures with its figure. Covers:
  requirements, "Performance targets", "Two-level arbiter"; arbiter page, "Share under
  saturation". Does not check: the grant order inside a frame, shares with bursts of mixed
  lengths.


tdma_swap
  Purpose: the requirements' directed corner case "a slot-table swap while bursts are
  mid-flight", and the one swap per port for AW and AR. Stimulus: phase 1, saturated traffic
  under a fully reserved table A (manager 0 at 25 % in smartnic-main, 1 of 3 slots in
  bringup-min); SWAP_DONE's interrupt enabled; table B (fully reserved, other owners in another
  order, slots of 16 cycles, two bursts) written and committed; a locked register written at
  once; ARB_STATUS polled until PENDING clears; SWAP_DONE cleared. Phase 2: random bursts (all
  lengths, sizes and burst types) from every manager to the target with random backpressure and
  latency, and six commits of random tables (TDMA off, random frames, slot lengths, owners, QoS
  and send limits) at random moments, each swap waited for. Checks: phase 1, from the port's
  grant order, per channel, in both configurations: before the swap the grants follow table A's
  slot order, from one grant on table B's from its slot 0, and that grant is at a frame boundary
  of A, not before the grant count seen at the port when the commit's APB access completed and
  no later than three grants after the swap was seen done; AR and AW at the same boundary (the
  last grant under A on either channel precedes the first under B on the other by at most the
  16 + 4 cycles a decided grant can wait for its handshake, where separate swaps would be a
  frame apart); the shares of A and of B against the model (as tdma_share); irq with SWAP_DONE
  set and after its clear; both phases: the scoreboard, every register access against the model
  (PENDING unknown from a commit under TDMA until a read settles it, and still set more than one
  frame of the active table after the commit is an error). Does not check: the shares of phase
  2, the swap's exact cycle (the frame checker hk_arb_slot_chk does, once bound to the frame
  unit).

swap_fw_rewrite
  Purpose: the requirements' directed corner case "a slot-table swap and a firewall rewrite
  while bursts are mid-flight", both in one test, with the manager of the widest port (M6 in
  smartnic-main) in flight. Stimulus: every manager streams reads and writes to the saturated
  target under table A (one slot of 16 cycles per manager); with bursts of every manager in
  flight, table B (one slot of 8 cycles per manager, owners reversed) is written and committed
  and, at the same time, a firewall table for the target that denies the wide manager's writes
  in its feeder window; after two frames of B the reset firewall table is committed again; then
  B's shares over 10 frames. Checks: every request judged by the firewall scoreboard in its
  judgment cycle with the table then in force (before the commit point the old table, after it
  the new one; a denied write DECERR, never at the subordinate), both commit points and the
  swap against the register models, the scoreboard's data and ordering for every burst, at
  least one request denied by the rewritten table and writes of the wide manager completed, the
  swap seen within one frame of A plus the APB accesses, B's shares within 2 points of the model.

tdma_wait
  Purpose: the slot owner's worst-case wait in cycles (arbiter page, "Slot owner's worst-case
  wait"). Stimulus: a frame of one slot of 16 cycles per manager port, manager 0 owning slot 0,
  every other manager streaming reads and writes to the saturated target; manager 0 sends 40
  single 8-beat requests, alternately reads and writes, each after the previous one completed
  and a random delay of up to two frames. Checks: every probe's handshake at the target port
  follows its handshake at manager 0's port by at most 3 + G + 4 x P cycles (G = F - L, the
  frame outside the slot; P the longest interval between two handshakes of that channel at the
  port: a decided grant waits at most P cycles for the subordinate-port slice, which bounds the
  page's H - 1, and at most P more in the slice); at least one probe per channel waited more
  than half a frame (the request arrived outside its slot). Does not check: the bound at the
  arbiter's own handshake (not visible at the ports; the frame checker covers the owner of
  every cycle).


arb_prio
  Purpose: the second level grant by grant: AxQOS priority, round-robin within a priority, the
  send limit, starvation as the arbiter page specifies it. Stimulus: per phase the settings are
  programmed with the port idle, the target's AWREADY and ARREADY are held low while every
  manager queues 6 reads and 6 writes, then released. Phases: rr (reset
  settings, random AxQOS: plain round-robin), qos (distinct AxQOS: strict priority), qos_rr (two
  groups of equal AxQOS), limit (send limits of three 8-beat bursts, of 10 beats with 4-beat
  bursts, of 1 and 0), starve (manager 0 at AxQOS 0 under the others at 7: no grant while they
  request), slot (the same with one reserved slot for manager 0 in a frame of 4: a grant in every
  frame). Checks: every AR and AW grant at the port, replayed through the model with the requests
  still queued per manager, is the model's choice, except the first three of a phase (decided
  while the requests arrive) and those within 40 cycles of the phase's last address handshake
  at a manager port (a request may still be on its way to the arbiter: some managers' ports
  take only part of their queued requests until the subordinate opens, so in bringup-min whole
  phases go unchecked on AR); grant counts; at least one grant checked per channel over the
  test; in the slot phase at most 3 grants
  to others between two grants to manager 0. bringup-min queues 4 (its outstanding limit) per
  manager and direction. Does not check: grant timing in cycles, setting changes under traffic.

arb_badprog
  Purpose: the arbiter page's "Bad programming" under saturated traffic. Stimulus and checks
  per case (the shares of the table that the swap loads, against the model within 2 points;
  ARB_STATUS and irq against the register model, BAD_FRAME and BAD_SLOT interrupts enabled):
  ARB_FRAME_LEN = 0 with reserved slots (TDMA off, no error bit); ARB_SLOTS + 1 and 127
  (BAD_FRAME, TDMA off loaded); a reserved slot naming a manager that does not exist (bringup-min
  only, BAD_SLOT, loaded as unreserved; smartnic-main's 3-bit owner field names only existing
  managers); a slot of the debug manager; ARB_SLOT_LEN = 0 (1-cycle slots with 8-beat bursts, in
  a frame of an odd number of slots over a multiple of 8 frames, so that every slot decides the
  same number of grants whatever the admission phase) and 255 (one 256-cycle slot per manager,
  2 frames); a second programming right after a commit under a frame of 1,024 cycles (while
  pending: PSLVERR, no effect; the shares follow the table that took effect). Nothing hangs: the
  drain completes with reset settings restored. slot256: in smartnic-main the gated managers M5
  and M7 cannot supply 32 bursts within their slot (a 64-bit port collects one 8-beat fabric
  burst in 32 cycles, a 128-bit one in 16, and the gate holds one burst), so the other managers
  take part of their slots at the second level, as the arbiter page specifies; every share is
  checked against the model's (continuous requests) +- 2 points, the gated managers' too, and
  their miss is a listed known failure with the measured figure; the least share their
  collection allows (hk_arb_model::predict_shares_supply) is printed beside it. Does not check:
  send limits near 4,095 beats (legal; not exercised).

arb_hotspot
  Purpose: the requirements' hotspot figure with the arbiter's levels in use. Stimulus: every
  manager streams reads and writes to the target, a zero-wait subordinate with no outstanding
  limit; first with the reset settings (round-robin, the baseline), then with a frame of
  2 x NUM_MGR slots, one reserved per manager, the rest unreserved, QoS on, a distinct AxQOS per
  manager, highest for manager 0. Measures R and W beats per cycle at the port over 2,000
  cycles (``+HK_ARB_WINDOW=<n>``) after 300 cycles of warm-up, for both settings. Measured in
  smartnic-main with the write-burst gate behind the narrow managers' upsizers (width
  conversion page, "Write-burst gate"): baseline R 0.942, W 1.000; TDMA and AxQOS R 0.942,
  W 1.000 (without the gate W was 0.843 and 0.910: a granted 64- or 128-bit manager's W data
  was not there yet). Per manager the test also prints the cycles without W data while its AW
  was the oldest open one at the port (0 for every manager with the gate). Checks:
  smartnic-main, each of R and W of the TDMA and AxQOS window at least 0.92 (requirements,
  "Performance targets", all 8 managers on one subordinate); bringup-min prints only. Does not measure: the benchmark
  with 8 subordinates, trace and counters enabled.


Periphery and review tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

Written from the unit pages (QoS regulator, firewall and fault log, performance monitor,
trace) and the registers chapter; each file's header states its stimulus and checks. The
expected values come from the reference model's extensions (``dv/model/hk_qos_*``,
``hk_fw_*``, ``hk_flog_model``, ``hk_perf_*``, ``hk_trace_*``) and the generated register
table. Status at the first run on the merged tree is in ``dv/known_failures.txt``; the long
ones run in bringup-min only in CI (README, known issues).

reg_map
  every register of the SystemRDL description (the generated table hk_reg_table of the
  configuration) at its address, with its reset value and access type: after reset each register
  reads its reset value with reserved bits 0 and no PSLVERR; then RW bits take a written pattern
  and keep it, RO bits ignore writes, W1C bits stay 0 when 1 is written with nothing to clear, WO
  registers read 0; each register is restored to its reset value before the next. Accesses are
  secure and privileged (PPROT = 3'b000 is secure data unprivileged, so PPROT[0] = 1 is set) so
  that no block refuses them, and no AXI traffic runs.

addr_map
  the address map at its edges. - The reference model's address map (hk_addr_map, typed from the
  architecture specification, section "Address map") is compared rule by rule with the RTL's
  configuration include as the testbench top read it (hk_dv_cfg): number of rules, address width,
  base, mask, subordinate and region.

w_order_full
  the request crossbar's W-order FIFO of a subordinate filled to its depth (HK_W_ORDER_DEPTH: 8
  in smartnic-main, 4 in bringup-min) while another granted AW waits for it, the state the
  architecture's W-ordering rule must survive without deadlock. For each subordinate of the test,
  every manager sends writes of 4 to 16 beats there with its W beats right behind its AWs, while
  the subordinate takes W beats rarely (WREADY 5%), so that granted AWs pile up in the FIFO
  faster than their WLASTs leave it; once the W-order observer (hk_w_order_obs) has seen the FIFO
  full with an AW waiting, WREADY returns to 100% and the writes drain.

qos_rate
  the QoS regulator's token buckets (QoS regulator page, "Token buckets", "Admitted rate"). Two
  direct managers stream reads and writes of INCR bursts to a zero-wait subordinate; each phase
  programs, with the managers idle, the byte buckets of manager 0 and the transaction buckets of
  manager 1 for reads and for writes (depth, rate, enable: the registers chapter's sequence),
  with depths of at least cost_max + RATE_INT (the page's depth for an exact rate), then
  measures, after a warm-up, the admitted bytes and transactions over a window of cycles at the
  manager ports (the regulator's interface).

qos_outstanding
  the QoS regulator's outstanding-count limits (QoS regulator page, "Outstanding limits"). Two
  direct managers stream reads and writes to a subordinate that answers after 30 to 60 cycles, so
  that their outstanding counts build up.

qos_out_disable
  an outstanding limit lowered below the count, then disabled, holds nothing (QoS regulator page,
  "Outstanding limits"). For reads, then writes, of manager 0 at a subordinate answering after
  600 to 700 cycles: the limit at 2 with two requests in flight, written to 1, QOS_CTRL written
  0; then two reads and an AtomicLoad (one write and an AtomicStore). The count reaches 5 (4)
  with the first two still in flight; responses against the model.

qos_elevate
  latency-driven AxQOS elevation and its release (QoS regulator page, "Latency, moving average
  and AxQOS elevation"; registers chapter, QOS_STATUS). Manager 0 streams reads and writes at
  AxQOS 2 to the target subordinate, whose response latency the test switches between slow (60 to
  80 cycles) and fast (zero).

qos_override
  the per-direction AxQOS override (QoS regulator page, "Presented AxQOS"; registers chapter,
  QOS_CTRL.RD_OVR_EN / WR_OVR_EN, QOS_OVR). Managers 0 and 1 stream reads and writes with a
  random AxQOS per request to the target subordinate.

qos_badprog
  the QoS regulator page's "Bad programming" cases, each with traffic through the regulator, and
  the register block's errors. Manager 0 streams reads and writes of INCR8 bursts to the target
  subordinate; every phase is programmed with the manager idle unless said, and ends with the
  manager idle and the regulator off.

fw_perm
  the firewall's permissions bit by bit (firewall and fault log page, "Regions", "Verdict"). On a
  target subordinate at the fabric width and clock, and on one with a width or clock converter: -
  masks: region k covers one page and clears one bit of RD_MASK or WR_MASK (manager k's read, or
  manager k's write); every manager reads and writes every such page: exactly the cleared bit's
  manager and direction get DECERR; - AxPROT: region k covers one page and clears one admission
  bit (ADM_SECURE, ADM_NONSECURE, ADM_PRIV, ADM_UNPRIV, ADM_DATA, ADM_INSTR; as many at a time as
  there are regions); a read and a write with each of the eight AxPROT values to each page:
  DECERR exactly where AxPROT needs the cleared bit; - kinds: a write-only, a read-only and a
  read-write region; AtomicStore needs write, AtomicLoad, AtomicSwap and AtomicCompare need read
  and write, an exclusive read needs read and an exclusive write needs write.

fw_rand
  random firewall tables with random traffic; the model decides every request (firewall and fault
  log page, "Verdict", "Points in time"; requirements, "Address decoder and firewall"). Per
  round: every subordinate gets a random table (random default action; regions over the first
  pages of its range, some overlapping, some with LIMIT below BASE, random read and write masks
  and admission bits, mostly admitting), committed with the traffic idle; then every manager
  sends random traffic (all burst kinds, random AxPROT, IDs reused) into those pages with random
  backpressure and latency at every port; then the fault log is drained and every firewall's
  status read.

fw_overlap
  overlapping regions (firewall and fault log page, "Verdict": the most restrictive wins;
  "Configuration check": FW_OVERLAP_MAP, FW_STATUS.OVERLAP, the configuration event and
  IRQ_STATUS[HK_IRQ_FW]). On one subordinate: - region 0 admits everything on pages 0..3; region
  1 (pages 2..5) lets only manager 0 read and nobody write; with more regions, region 2 equal to
  region 0 (identical ranges overlap) and region 3 on pages 6..7, adjacent to region 1 (no
  overlap); - per page and manager a read and a write: allowed only where every covering region
  permits; the log names the lowest denying region; - FW_STATUS.OVERLAP = 1 and FW_OVERLAP_MAP
  exactly the overlapping regions (model); the configuration event sets IRQ_STATUS[3]; with
  IRQ_ENABLE[3] irq rises, the W1C clear lowers it; a table without overlap then clears OVERLAP
  and the map, and raises no event.

fw_default
  the default action (firewall and fault log page, "Regions": FW_CTRL.DEFAULT_ALLOW; "Verdict":
  cause FW_NO_REGION). On every subordinate in turn: - the reset table (every region disabled,
  DEFAULT_ALLOW = 1): everything allowed, FW_CTRL reads 1; - DEFAULT_ALLOW = 0 and no region:
  every read and write denied, logged with cause 2; - DEFAULT_ALLOW = 0 with one region admitting
  pages 2..3: those pages allowed, the others denied; a disabled region (EN = 0) with the same
  fields as an admitting one changes nothing; - DEFAULT_ALLOW = 1 with a region that denies page
  3: only page 3 denied (cause 1).

fw_lock
  the lock and PPROT rules (firewall and fault log page, "Lock and PPROT rule"; register map,
  FW_GLOBAL and "Firewall registers", rules). Steps, each access checked against the model and
  the PSLVERR of each also against the test's own expectation: - SECURE_CFG = 0: a non-secure
  unprivileged write of a region word is accepted; - a commit while reads wait at the checker
  input (the subordinate takes no read): the commit point follows the FW_COMMIT write's access
  cycle by FW_REGIONS^2 + 3 cycles whatever the traffic, so PENDING falls while the reads still
  wait; writes to the shadow table and a second FW_COMMIT whose access lands before the commit
  point get PSLVERR and change nothing, those after it are accepted (the test's expectation from
  its cycle bounds of the accesses; an access straddling the bound is left to the model, which
  knows the access cycle); FW_STATUS stays writable. An APB write takes longer than bringup-min's
  window of 19 cycles, so there no later write lands in it and the test writes the values the
  registers hold; the refusal is exercised in smartnic-main (259 cycles). - SECURE_CFG set by a
  non-secure write (judged by the rule before it); then non-secure or unprivileged writes of
  FW_CTRL, a region word, FW_COMMIT, FW_STATUS, a read-only firewall register and FW_GLOBAL get
  PSLVERR and have no effect; secure privileged ones are accepted; FLOG_POP, FLOG_CLEAR,
  IRQ_STATUS and IRQ_ENABLE get PSLVERR from a non-secure or unprivileged write and accept a
  secure privileged one; reads are never refused; - LOCK set right after a FW_COMMIT (while it
  is pending where the window is longer than an APB access): the commit completes while reads
  wait; then FW_CTRL, region words, FW_COMMIT and FW_GLOBAL get PSLVERR even from a secure
  privileged access, COMMIT_DONE can still be cleared, reads work, and the traffic follows the
  table committed last.


fw_irq
  the interrupt bits of the fault log and the firewall (registers chapter, "Interrupts": IRQ_STATUS
  W1C latches the units' pulses, IRQ_ENABLE RW, IRQ_PENDING = STATUS & ENABLE, irq =
  ``|IRQ_PENDING``; HK_IRQ_FAULT = 0, HK_IRQ_FAULT_OVF = 1, HK_IRQ_FW = 3). Steps, every read and
  irq sample against the model and the key bits also against the test's expectation: - reset values
  0, irq low; IRQ_ENABLE written all ones reads only the implemented bits; - a denial with the
  enables off: STATUS[0] set, PENDING 0, irq low; enable bit 0: PENDING[0] and irq; W1C clears it (a
  write of 0 does not); a decode error sets it again; - an overflowing log: STATUS[1]; enable bit 1:
  irq; clear; - a commit with a bad region: STATUS[3]; enable bit 3: irq; clear; a clean commit: no
  event.

fw_rewrite
  the requirements' directed corner case "a firewall rewrite while bursts are mid-flight"
  (firewall and fault log page, "Shadow table, commit and configuration check", "Points in
  time"). Every manager whose port is not wider than the fabric (a wider port's downsizer issues
  pieces that a commit point may separate) keeps up to eight random bursts (every length, size
  and burst type, random AxPROT) in flight to eight pages of one subordinate at the fabric width,
  with random backpressure and latency; the other managers send to the other subordinates.

fw_reset
  reset with faults pending (firewall and fault log page, "Buffers": reset empties the FIFO,
  clears the first-fault register, FLOG_LOST and OVF, discards the events in the pipeline;
  "Shadow table, commit and configuration check": after reset every region is disabled and
  DEFAULT_ALLOW = 1; "Lock and PPROT rule": LOCK and SECURE_CFG are cleared only by reset).
  Twice: tables that deny on two subordinates, a full log with lost events and a first fault,
  SECURE_CFG and LOCK set, a commit pending on one subordinate; then random traffic from every
  manager with denials and decode errors in flight, and the fabric reset at a random moment under
  it.

fw_badinput
  bad region programming (firewall and fault log page, "Bad input", "Configuration check"). On
  one subordinate, one commit of: - region 0 with LIMIT below BASE (pages 3 down to 1), denying
  everybody: covers no page; - region 1 with BASE past the address space (the first page above
  ADDR_W), denying everybody: loaded disabled, covers no page; - region 2 from page 10 with LIMIT
  past the address space (all ones), denying everybody: extends to the last page, so pages 10 and
  above of the subordinate are denied, page 9 not; - region 3 (with four regions or more)
  admitting pages 1..3, the nominal range of region 0: no overlap with an empty region.

flog_ovf
  fault-log overflow, FLOG_LOST, OVF and the first-fault register (firewall and fault log page,
  "Logging rules"; register map, "Fault log and firewall global registers"). With one subordinate
  denying everything (default deny, no region): - FAULT_LOG_DEPTH + 3 denials one after the
  other: COUNT = DEPTH, FULL, OVF, FLOG_LOST = 3, FIRST_VALID and the first-fault words name the
  first denial (the test's own checks, beside the model's); - one pop, one more denial: logged
  (COUNT back to DEPTH, LOST unchanged); a FLOG_POP write without strobe lane 0 pops nothing;
  - FLOG_CLEAR.FIRST: FIRST_VALID 0 and the words 0; the
  next denial is the new first fault; - FLOG_CLEAR.LOST: FLOG_LOST 0 and OVF 0; - denials and
  decode errors from every manager at once (events in the same cycle: the lowest index is logged,
  the others counted lost), the log drained; - the count saturates nowhere near here; FLOG_CFG
  reads the depth, regions and sources.

flog_pop_same
  a pop in the same cycle as a new event (firewall and fault log page, "Logging rules": the
  selected record enters a full FIFO when it is popped in the same cycle, "the same cycle" being
  the L3 cycle of the event and the access cycle of the pop; "Register-bus timing"). Repeatedly:
  the log is filled to FAULT_LOG_DEPTH records with denials; then a denied read and a write of
  FLOG_POP are started with a relative delay that sweeps over the range in which the pop's access
  cycle and the denial's L3 cycle meet (the APB clock converter adds its own phase).

perf_count
  counter reconciliation. Every counter of every group against the testbench's own count
  (hk_perf_model, from the observed fabric signals and the testbench's own latency list),
  exactly, over random traffic with backpressure: per round the groups are bound to distinct
  sources (rounds shift the binding, so every source of the configuration is observed) with
  random filters and histogram bins, cleared and started; random traffic with random valid gaps,
  ready backpressure, latency, reordering, error responses and decode errors runs on every
  manager; a snapshot is taken and every register read back while the traffic runs (the live
  counters go on) and again after it has drained and the monitor is stopped. On every snapshot
  the design's counters as read are also checked against the testbench's own view rather than
  the model's sums: CYC_IDLE + CYC_ARB + CYC_XFER equals the ELAPSED read back, for every group
  enabled since the clear. After the drain: TXNS and TXN_BEATS equal the requests that the
  manager monitors reported through the group's filter (at a subordinate source, the requests
  that the scoreboard's routing sends there; the fabric-ID and AxQOS filters of a subordinate
  source are not applied, the port does not show them), CYC_XFER their data beats, STALL_QOS
  the cycles in which the QoS model held the request (0 here: no regulation), STALL_FW 0 (no
  denial). These counts are made for manager ports without a converter (hk_perf_src_count);
  the regulator stall and the firewall drain are not formed per cycle by the model. Minima:
  a quarter of the sent transactions completed as reads and as writes, 20 exact words per group
  and snapshot, every group's identity on every snapshot, one count check per round.

perf_causes
  the regulator-stall and firewall-drain counters with regulation and denials on (performance
  monitor page, "Stall causes"; QoS regulator page; firewall page, "Events"). Manager 0's byte
  buckets at 2 bytes per cycle and a depth of 128 bytes; a region over the first two pages of a
  subordinate at the fabric width and clock that manager 1 may neither read nor write; four
  groups on manager 0's and that subordinate's read and write sources; random bursts of both
  managers to its first four pages with backpressure. After the drain: STALL_QOS of manager 0
  equals the QoS model's held cycles (the exact gate closed) over the window; STALL_FW of the
  subordinate lies between the longest denied burst's beats and the sum of the denied
  requests' port-level request-to-response spans (the firewall scoreboard's denials), and is 0
  at the other sources; the regulator must have held and the firewall denied in both
  directions; every other counter against the model, the identity and the port counts as in
  perf_count.

perf_hist
  the latency histogram and statistics (performance monitor page, "Latency histogram and
  statistics", "Transaction latency"). Every manager source, read and write, is observed by a
  group (as many as there are groups and the binding rule allows), each with its own
  power-of-two bins: SHIFT 0 or 1, 2 to 4, 5 to 7 (most latencies in HIST_0), 0, and the ID-range
  filter (only the latencies of completions whose ID is in the range count). The model bins by
  comparison with the bin edges; the test recomputes LAT_COUNT, LAT_SUM, LAT_MINMAX and every bin
  from the observer's latency list with the page's leading-one rule and compares them with the
  registers.

perf_snapshot
  consistent reads and the control timing (performance monitor page, "Control: start, stop,
  freeze, clear", "Registers"; the monitor has no snapshot copy). Under random traffic with
  backpressure, with every group enabled: FREEZE reads (FREEZE = 1, every register read back and
  compared with the model, FREEZE = 0), which must show every group at the cycle of the FREEZE
  write; every register read while counting, each exact at its own request cycle (the model takes
  each read's expectation at its register-bus request: the events of the counted cycles before
  it); ELAPSED growing between reads; PERF_CMD with the reserved bit 0 (formerly SNAPSHOT) and
  CLEAR in one write (the clear only); FREEZE and RUN = 0 under traffic (nothing counted while
  frozen or stopped; ELAPSED stands); a group's EN turned off and on while counting (exact from
  the write's cycle); counter loads of random values in every group while stopped, with all
  strobes (loaded) or some strobe low (ignored), counting on top. The design's CYC_IDLE against
  the model's own idle count and the identity with ELAPSED on every FREEZE read (perf_count).

perf_overflow
  counter width, overflow flags and the interrupt (performance monitor page, "Counters, width and
  overflow"). Every counter of one group per phase, and ELAPSED, are loaded a little below all
  ones (LAT_SUM below 2**48; the write to the derived CYC_IDLE is ignored) and counting runs under
  traffic, so that they pass all ones: - wrap mode: the counters wrap modulo 2**32 (2**48), the
  GRP_OVF bits of the counters that passed are set, PERF_OVF shows the group,
  PERF_STATUS.ELAPSED_OVF is set; the unit's interrupt event pulses after each rising flag (the
  model checks every pulse and every missing one); IRQ_STATUS bit HK_IRQ_PERF is set, and with
  IRQ_ENABLE's bit the irq output is high; GRP_OVF, ELAPSED_OVF and IRQ_STATUS are cleared by
  writing 1; - saturate mode: the same loads reach all ones and stay there, one overflow each; -
  FREEZE_ON_OVF (the group's counters 0 to 3 below all ones, ELAPSED thousands of cycles below, so
  that the group overflows first): counting stops four cycles after the overflowing event, FREEZE
  and OVF_FROZEN read 1, every group stops at one cycle; CLEAR clears the flags and OVF_FROZEN.

perf_badprog
  the performance monitor page's "Bad programming" and the register map's access rules, each
  checked against the model: - HIST_CFG.SHIFT 15 (valid: every latency in HIST_0), GRP_STATUS bit 1
  (formerly BAD_BIN) reads 0; - a group bound to a port that does not exist (bringup-min: managers
  2 to 7, subordinates 3 to 7) or, in smartnic-main (BIND = 8), to a port outside the binding rule:
  BAD_PORT reads 1 and every counted cycle is idle (CYC_IDLE follows ELAPSED), nothing else counts;
  - filter ranges with LO > HI and BASE > LIMIT match nothing; - every offset of the monitor's
  range without a register, among them 0x3018 and 0x3024 (formerly SNAP_TIME and PERF_THR_VAL),
  and every group block at or above HK_PERF_GROUPS answer PSLVERR and read 0 (sampled: every word
  of the unused group offsets, of the global block and of one absent group, and random offsets);
  writes to read-only registers, to CYC_IDLE and to a counter with a strobe low are ignored
  without error; byte strobes on RW registers; GRP_CTRL written with ones reads its fields only
  (bits 3 and 7 read 0).

trace_wrap
  the trace in wrap mode, decoded back to the scoreboard's transactions (trace page, "Filter",
  "Packet format", "Ring, modes, start and stop", "Reading the ring"). Per round: STOP, wait for
  ACTIVE = 0 and BUSY = 0, CLEAR, a filter (round 0 the reset filter, which admits every event;
  later rounds random masks, directions, classes, ID match, address window, errors only), START,
  random traffic with backpressure, error responses and decode errors, STOP; then the decoder
  reads the ring over APB and matches every packet to an admitted event of the trace model, in
  order per source, with every field and the timestamp, and on the ports without a converter to
  the port's transaction (hk_trace_decoder): a request packet's DERR and SUB against the
  scoreboard's routing of that request (the reference model's address decode, a 4 KB crossing
  to the error responder), its time at least two cycles after the port's address handshake and
  before the port's response. Minima: ENTRIES packets matched, ENTRIES / 10 request packets
  checked against the routing.

trace_stop
  stop mode and the trace interrupt (trace page, "Ring, modes, start and stop", "Interrupt", "Bad
  programming"). MODE = 1, START, random traffic until the ring is full: then FULL, STOP_FULL and
  WRAPPED are set (the filling write into the last entry moves WR_PTR to 0), ACTIVE falls,
  IRQ_STATUS bit HK_IRQ_TRACE is set; the decoder matches the ENTRIES packets and explains
  TRACE_LOST by the events observed up to the filling write; START with FULL = 1 is refused
  (PSLVERR); STOP_FULL is cleared by writing 1; CLEAR and START again trace; a STOP by command
  raises no interrupt.

trace_burst
  loss and markers under bursts of events (trace page, "Queues, merge and loss"), against the
  trace model: - one source at up to one event per cycle (manager 0's read responses only,
  single-beat reads to zero-latency subordinates): every stage moves one packet per cycle, so
  nothing may be lost (TRACE_LOST = 0, every admitted event in the ring); - every source of every
  manager busy (single-beat reads and writes from every manager at full rate, every event
  admitted): more events per cycle than the ring takes, so packets are dropped: the decoder
  checks that every dropped event is counted once in TRACE_LOST, that the markers' counts add up
  to TRACE_LOST, each marker's count against the drops before it, and every written packet
  against its event. The test fails when the burst drops nothing.

trace_trigger
  start and stop by trigger (trace page, "Ring, modes, start and stop": triggers, interrupt). The
  trace's trigger inputs come from the fault log and from a threshold of the performance monitor;
  the testbench top drives a one-cycle pulse on an input in their place
  (hk_dv_cfg::trig_pulse_req), observed by the trace model like any event.

perf_thr
  the counter threshold trigger, an overflow after a software preload (performance monitor page,
  "Counter threshold trigger"; trace page: the trigger input trig_perf), every expectation from
  the model, which requires exactly one pulse on the trace's trig_perf input four cycles after
  every overflow of the selected counter and none otherwise: - reset values and read-back of
  PERF_THR_SEL and PERF_THR_STATUS (byte strobes, HIT written with ones while 0), 0x3024 answers
  PSLVERR; - two rounds (TXN_BEATS in wrap mode, CYC_XFER in saturate mode) of a group bound to a
  manager port and direction that the binding rule allows: with the monitor stopped the counter
  preloaded N below its overflow (2**32 - N, or 2**32 - 1 - N), the trace armed to start on the
  threshold trigger, traffic until the model's counter overflows: one pulse, HIT set, the trace
  started (START_TRIG), HIT cleared by writing 1, no second pulse while counting goes on; the
  trace armed to stop on the trigger and the counter preloaded again: one pulse at its overflow,
  the trace stopped (STOP_TRIG, the trace interrupt), the ring decoded against the events between
  the two pulses; - EN = 0 with an overflow: no pulse; - CNT 0, 18, 19, 30, 31 and a GRP at or
  above the group count, with the group's counter preloaded to overflow: no pulse, the fields read
  back as written; then a counter that exists: one pulse.

trace_badprog
  the trace page's "Bad programming" and the register map (trace page, "Register access";
  registers chapter, "Trace registers"): reset values of every register; TRACE_INFO; TRACE_RD_PTR
  written with ENTRIES, ENTRIES + 5 and 0xFFFF is refused with PSLVERR and keeps its value;
  TRACE_CMD with several command bits is refused and has no effect; CLEAR and a TRACE_CTRL write
  while ACTIVE are refused (MODE unchanged); TRACE_TRIG takes every value of its four bits (no
  code is refused); offsets of the range without a register read 0 with PSLVERR and ignore
  writes; byte strobes on the filter registers; after all of it the trace still records and
  decodes.

Protection tests (firewall hold, fault log, manager port, debug manager)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Written from the firewall and fault log page ("Denial, hold and ordering", "Shadow table,
commit and configuration check", "Logging rules"), the manager port page ("Manager protocol
faults") and the debug manager page ("Abort", "Time-out", "Security"); each file's header
states its stimulus and checks. The reference model checks every response, record and
register word (``hk_fw_model``, ``hk_flog_model``, ``hk_dbg_model``, ``hk_sb_fw``); the
directed checks named here are the tests' own. The firewall scoreboard (``hk_sb_fw``) follows
each firewall input register from the firewall's own handshakes (``hk_fw_tap``: s_aw / s_ar,
m_aw / m_ar, s_w WLAST, s_b, s_r RLAST, the commit point) and judges the register's head in its
judgment cycle as the page's "Points in time" and "Denial, hold and ordering" give it: the
first cycle at the register's output (the cycle after its handshake, or after the request
ahead of it left: a denied one in its judgment cycle, an allowed one at its ``m_`` handshake) that
is not a commit point, in which its manager has no denial of that channel in service (from the
denial's judgment to the handshake of its last response, counted from the responses its
manager owes at that firewall) and, on AW, in which the firewall's W-order FIFO has room; an
allowed request forwarded before that cycle, or another request than the register's head, is
an error, and every denial event is predicted two cycles after that judgment cycle. The
firewall checker (``hk_fw_chk``) allows at most one request of a held manager taken at ``s_`` in
one interval of its hold bit (the grant the arbiter presented before the hold rose, which the
request crossbar may offer at ``s_`` only later, once its W-order FIFO has room). A manager that
breaks the protocol on purpose
(WLAST, 4 KB) is driven by the manager agent's fault injection (``hk_axi_txn.wlast_early`` /
``wlast_late``, off by default), and its port checker waives that manager's own faults only
(``hk_chk_waive_pkg``). Status on the tree they were written for: ``dv/known_failures.txt``.

fw_deny_hold
  A denial holds only its own manager. Subordinate 0 answers reads after 200 cycles; its
  firewall denies manager 0 one page. Manager 1 streams INCR8 reads and writes there; manager 0
  sends, with one ID, allowed, denied, allowed (reads, then writes). Checks: the three responses
  of the ID in issue order, the denied one DECERR; at least 16 beats of manager 1 at its port
  while manager 0's denial is pending.
flog_rr
  Round-robin logging and the lost-event bitmap. Manager 0 floods decode errors (single-beat
  reads and writes to unmapped addresses, 8 in flight), manager 1 keeps denied requests in
  flight at the last subordinate (its denial sources in another group of 8 than manager 0's
  decode errors); the log is drained over APB with a random pause of 0 to 15 cycles before each
  access (the log is full most of the time, so a record enters only where a pop freed an entry;
  the pauses keep those cycles from locking to the phase of the two managers' periodic
  traffic), FLOG_LOST, FLOG_LOST_MAP0/1 and FLOG_STATUS read in every round. Checks: the model's
  record-by-record prediction (round-robin pointers with their register delays); at least one
  decode-error record of manager 0 and one denial record of manager 1.
fw_commit_starve
  A commit under continuous traffic. Both managers keep subordinate 0's AW and AR busy while it
  takes a request in one cycle of five; four commits alternate two tables. Checks: the model's
  commit point (FW_REGIONS^2 + 3 cycles after the FW_COMMIT write's access cycle); PENDING 0
  within FW_REGIONS^2 + 3 + 400 cycles of the write, seen by polling.
mgr_cross4k, fw_cross4k
  An INCR read and write of manager 0 that cross 4 KB, with manager 1's traffic to the same
  subordinate. Checks: AxLEN + 1 R beats with DECERR, a DECERR B after the drained W beats;
  each record CAUSE 3, PROTO 1; manager 1's traffic and a later legal read of manager 0
  complete. fw_cross4k adds a firewall region over both pages that denies manager 0 (the record
  stays CAUSE 3, PROTO 1: the manager port rejects the burst before the firewall) and a
  crossing INCR programmed into the debug manager (refused at START with BAD_PROG). Not
  covered: the firewall's own PROTO 3 rule, which no fabric manager can reach once the manager
  ports and the debug manager reject crossings (it needs a firewall unit testbench).
wlast_fault
  Manager 0 writes bursts with WLAST on an early beat, without WLAST on the last beat (also a
  single beat), and both, each followed by a correct write, then reads every address back;
  manager 1 streams to the same subordinate. Checks: no hang; each write's B is the
  subordinate's OKAY; the memory holds the beats as sent (the scoreboard's reads); one record
  per faulty burst, CAUSE 3, PROTO 2, LEN = AWLEN, a write, its event at least one cycle after
  the first mismatching beat's handshake at the manager port (the node takes the beat once the
  burst's AW is granted, a wait the port does not show) and, where the write has reached the
  subordinate port when the event is matched, no later than that beat's handshake there.
dbg_abort
  The debug manager's ABORT (ignored while idle; a read in flight completes with ABORTED, not
  DONE), time-out (DBG_TIMEOUT 100 with the subordinate holding its responses: BUSY falls with
  TIMEOUT and DRAIN; START refused and DBG_CFG held while DRAIN; DRAIN falls at the abandoned
  read's last beat; the next transfer completes with DONE), time-out after ABORT (TIMEOUT and
  ABORTED), and the secure bit (a START written with PPROT[1] = 1 issues AxPROT[1] = 1 and
  NONSEC reads 1; a secure START issues the programmed bit).

Debug manager and snapshot tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Written from the debug manager's and the snapshot's unit pages and the registers chapter
("Debug manager registers", "Snapshot registers", "Interrupts"), not from their RTL. The debug
manager's transfers are programmed through its registers (``hk_test_dbg_base``), so every
access is checked by ``hk_dbg_model`` and every transaction by the scoreboard; each test adds
its own directed expectations. The snapshot tests compare captures with the reference model's
outstanding list and with ``hk_snap_log`` (``hk_test_snap_base``). Bound checkers:
``hk_dbg_mgr_chk`` (AXI manager rules on the debug manager's outputs: valid held until ready,
stable payload, one transaction in flight, no AW and AR together, W not before its AW, WLAST on
beat AWLEN, ID, lock, user and atop 0, BREADY and RREADY high; its register-bus answers) and
``hk_snap_chk`` (register-bus answer exactly once within 8 cycles, read data and error 0
outside the acknowledge).

dbg_rw
  the debug manager reaches every subordinate: per subordinate, burst type (FIXED, INCR, WRAP)
  and case, a write of the full width or a narrower size (FIXED and INCR writes take the
  lengths 1 to 16 in turn, WRAP 2, 4, 8, 16), aligned or, on every other write, as drawn (INCR
  and FIXED unaligned; an INCR moved back in its page so that it keeps the 4 KB rule), then a
  read of the same bytes with other attributes and a read elsewhere, under random back-pressure
  and latency at every subordinate port while every manager port sends random traffic; RESP
  OKAY expected for each; the test fails when a length, an unaligned or a narrow write is
  missing.

dbg_err
  errors, refusals and interrupts: a firewall region that denies fabric manager NUM_MGR only
  (DECERR for a debug read and write, the fault log's head record with manager index NUM_MGR,
  the subordinate and cause "region"; a manager port allowed in the same page); SLVERR from
  every subordinate (the agents' error injection); DECERR at an unmapped address (zero read
  buffer, the fault log's record with manager NUM_MGR, cause "decode error"); START while BUSY
  with a subordinate holding its responses (REFUSED, IRQ_STATUS bit 8, the held read completes
  unchanged after the release with RBEATS = LEN + 1); writes to DBG_ADDR_LO, DBG_ADDR_HI,
  DBG_CFG and DBG_WBUF while BUSY (PSLVERR, values unchanged); illegal attributes (SIZE above
  the bus, BURST = 3, WRAP of LEN 2, an unaligned WRAP, an INCR across 4 KB: BAD_PROG, bit 8,
  nothing issued); IRQ_ENABLE bits 7 and 8 with ``irq`` rising and falling with the W1C clears;
  reset values and holes of the range.

snap_hung
  per target subordinate (one at the fabric width, one with a converter) that holds every
  response while each manager port issues up to its outstanding limits of reads and writes to
  it (IDs reused) and the debug manager a read or write: with the traffic static, each fabric
  manager's read and write entries as a set of {MID, DEST, COUNT} (the entry index is the
  implementation's), SNAP_OUT and the ages against the model's outstanding list (the age from
  the oldest request's port cycle, accepted at most a few cycles later), WR_HELD 0, RD_BEATS at
  most the reads' beats; the copy unchanged when read again; a second capture with the same
  entries and every age grown by exactly the SNAP_TIME difference; after the release every
  field 0. Before any capture every register reads 0 and VALID is 0. Every copy is read after
  SNAP_STATUS shows SCAN = 0, which must be the first SNAP_STATUS read after the capture in
  bringup-min and the second at the latest in smartnic-main (the snapshot page, "The age scan and
  SNAP_STATUS.SCAN"); an entry with VALID = 0 must read 0. With the traffic static the live
  entries show the capture's state, so their counts must add up to the captured totals.

snap_live
  captures at random times under random traffic with decode errors and SLVERR, random
  subordinate back-pressure and latency (the managers' readies high, so a response leaves the
  node within a bounded time) and debug transfers now and then. Per copy: no PSLVERR, fields
  within their widths (an invalid entry reads 0), VALID, SCAN = 0 by the read the page names
  (as snap_hung), SNAP_TIME inside the capture's APB access and growing from capture to capture
  (the entries are read live, one cycle each, so under traffic their counts are not compared
  with the captured totals); once the responses are known,
  per fabric manager and direction the total between the transactions surely and possibly in
  flight at the remapper in the capture cycle (surely: the request had reached its subordinate,
  noted from the model's outstanding list at the capture, and its response came at the port
  more than 8 cycles later), the age between the capture cycle less the subordinate arrival of
  the oldest transaction surely in flight until the age scan has passed every tag (its response
  at the port more than NMAX + 8 cycles after the capture: a transaction that completes before
  the scan reaches its tag is left out) and the capture cycle less the port request of the
  oldest possibly-in-flight one, RD_BEATS at most the possibly-in-flight reads' beats (no
  lower bound: only the reads that the remapper buffers take reorder space). At the end everything reads 0,
  and holes of the range (the global words, each manager block beyond its entries, blocks of
  managers that do not exist, the range's last word) answer PSLVERR to reads and writes.

Driver tests
~~~~~~~~~~~~

The C driver (``sw/hk_driver.c``) runs against the RTL: its register functions go through a
DPI-C bridge (``dv/dpi/hk_drv_bridge.cpp``, ``dv/env/hk_drv_bridge.sv``) to the testbench's APB
requester. A step of the driver test program (``dv/dpi/hk_drv_prog.c``, plain C on the driver's
interface) runs in a thread of its own; its accesses are posted one at a time and performed by
the test's process, which waits while the program computes, so only the testbench thread
touches the simulation and the accesses fall in the same cycles in every run. Every access is
checked where a model predicts it: the performance monitor's range against the performance
model, hk_regs' registers, the arbiters, regulators, firewalls, fault log and debug manager
against the register, arbiter, QoS, firewall, fault-log and debug-manager models; the trace and
snapshot ranges pass unchecked (a PSLVERR there fails the test) and the test checks what the
driver returns. The bridge and the program are compiled into both configurations' testbench; the
program also compiles as C11 in ``make lint`` (``lint-sw``).

drv_smoke
  the driver's bring-up and collection paths (integration guide, "Software bring-up"; registers
  chapter, the programming sequences). INIT: ``hk_init`` returns HK_OK and the configuration it
  read equals the testbench's (every CFG field, NUM_FMGR = NUM_MGR + 1, DBG_IDX = NUM_MGR, the
  firewall regions, fault-log depth, counter groups and trace entries). SETUP: a firewall table
  on subordinate 0 (region 0: pages 2-3, manager 0 may not write; region 1: page 0, manager 1
  may not read), committed and waited for; a send limit and a slot table of 8 slots (managers 0
  and 1, the debug manager, unreserved slots; the fabric-manager slot encoding) on subordinate
  1, committed and waited for; every counter group bound to a manager port and direction,
  cleared and started; the trace filter (every event) and start in wrap mode; the FAULT
  interrupt enabled; every return code HK_OK, no OVERLAP, BAD, BAD_FRAME or BAD_SLOT. Traffic:
  the two denied accesses (DECERR expected by the test) and two allowed ones, then random
  traffic with backpressure and decode errors (about a third of the ring in events). COLLECT:
  the monitor stopped, one snapshot, every group read by the driver and its copy compared word
  for word with the performance model's snapshot, the model's slot counters of managers 0 and 1
  not zero (the slot table is in force); the trace dumped by the driver and matched by the trace
  decoder against the trace model; the fault log drained by the driver, its decoded records
  compared with the test's own decoding of the raw head words (which the fault-log model
  checked), the first two records the directed denials; irq against the register model.

  Deliberate faults, each applied to a copy of the driver and run once in bringup-min (seed 1),
  not in the product: counter 3 (TXNS) read from counter 4's offset in ``hk_perf_read_group``,
  and the manager and subordinate fields of a record exchanged in ``hk_fault_drain``: drv_smoke
  failed on both (TXNS against the model in all four groups; the second record against its raw
  words and against the directed denial).

drv_regs
  the driver's other configuration calls (registers chapter, "QoS regulator registers",
  "Arbiter registers", "Interrupts", "Fault log and firewall global registers"): a regulator
  (read byte and transaction buckets, a write byte bucket, a read outstanding limit, a write
  latency target with its window, shift and elevation levels), an arbiter's AxQOS priority and a
  send limit of fabric manager 1, the interrupt enables (two set, one cleared), three calls the
  driver must refuse with HK_E_ARG (a frame longer than the slot table, a slot owner that is no
  fabric manager, a counter group that does not exist), the firewall lock and a table refused
  after it with HK_E_LOCKED. Every access is checked by the models; the words the program reads
  back are compared with the registers chapter's encodings of the values the test asked for,
  and every return code with the test's expectation.

drv_dbg
  the driver's debug-manager transfers (debug manager page, "Transfer"; registers chapter,
  "Debug manager registers"). Three transfers, each written with ``hk_dbg_write`` and read back
  with ``hk_dbg_read`` with the same attributes: an INCR burst of 4 full-width beats to
  subordinate 0 (HK_OK, RESP OKAY, RBEATS 4, the read-back words equal to the reference model's
  memory image of those bytes after the write and to the words written); the same to an address
  that no rule maps (HK_E_RESP with RESP DECERR for both, no hang); a WRAP burst of 3 beats
  (HK_E_BAD_PROG for both, nothing issued).

drv_snap
  the driver's snapshot read (snapshot page, "Captured state", "Reading the copy"), expected
  values from what the test keeps in flight: on the idle fabric, VALID, SNAP_TIME between the
  time base before and after the step and every fabric manager empty (no transaction, no
  reorder occupancy, ages 0, every remapper entry invalid); then with up to 3 single-beat reads
  of manager 0 held at subordinate 0 (it answers after 4,000 cycles) and a capture 300 cycles
  later: manager 0's SNAP_OUT.RD equal to the reads held, one valid read entry per ID (COUNT 1,
  its MID, DEST 0), no write entry, reorder beats at most the reads held, AGE_RD the cycles
  since the oldest read's port handshake less 0 to 6 cycles of the node's input path; every
  other fabric manager empty.

Benchmarks (``make perf``)
--------------------------

The requirements' performance targets hold "at smartnic-main, fabric clock throughout". ``make
perf`` is a benchmark target, not part of ``make test`` or CI: it runs ``dv/run_tests.sh`` with
``PERF=1``, which builds the smartnic-main testbench as the test target does (the same build
folder, ``build/test/smartnic_main/``) and runs the benchmark list instead of the test list, two
runs at a time, every run with ``+HK_FABRIC_CLK``. That plusarg clocks every manager and
subordinate port, and ``pclk``, by ``aclk`` itself (500 MHz): the ports that the configuration
marks asynchronous keep their clock converters, with both sides on ``aclk``, and their width
converters stay in place. A benchmark started without it fails. The profile is quiet:
zero-wait subordinates that answer in order, no valid gaps, no backpressure. Every benchmark
burst is a full-width INCR to Normal Non-cacheable Bufferable memory (AxCACHE 0011, Modifiable),
so a width converter packs it into full beats of the wider bus. Every run prints
that every port is on the fabric clock; the target prints the same line and every figure.

Beats per cycle at a port: the data handshakes on one channel (R or W) at that subordinate port,
in beats of the port's own width, divided by the number of ``aclk`` cycles of the measurement
window. They are counted by the testbench at the ports (``hk_env``'s per-port beat counters,
sampled on the port's clocking block), never read from the design. A window follows a warm-up
(``+HK_PERF_WARMUP=<n>``, ``+HK_PERF_WINDOW=<n>`` override the lengths). A manager's W stall
fraction: the window's cycles with WVALID and not WREADY at its port over the window's cycles,
counted in the same way.

Each figure is printed as ``HK_PERF <name> <value> target <t> PASS|FAIL`` (a lower bound for beat
rates, an upper bound for latencies; a miss fails the run and so the target) or, where the
requirements give no target, ``HK_PERF <name> <value> reference <r> REPORT``. The scoreboard
checks the benchmark traffic like any test's.

perf_one_to_one
  Requirement: "with 8 managers to 8 distinct zero-wait subordinates, INCR8 reads and writes,
  each subordinate port carries at least 0.95 data beats per cycle". Manager m streams
  full-width INCR8 reads and writes to subordinate m. Figures: R and W beats per cycle at each
  subordinate port, each against 0.95; for reference also each port's bytes per cycle as a
  fraction of the narrowest bus on its path (manager port, fabric, subordinate port).
perf_aw_lead
  Writes whose AW leads their data by one cycle, as a bridge that forwards posted writes issues
  them: each burst's AW presented with the previous burst's last W beat, its first W beat one
  cycle after the AW handshake, WVALID high throughout; full-width INCR8 writes, at most 8 in
  flight (the manager agent's ``aw_at_last_w`` with every W after its AW). M1 -> S4 and M0 ->
  S0 at once. Figures: W beats per cycle at S4 against 0.95 (the first target); at M1 the
  fraction of window cycles with WVALID and not WREADY against at most 0.05 (with WVALID held,
  M1 moves one minus it beats per cycle); S0's W beats per cycle against 0.50, the limit of
  that path (M0's 256-bit bus fills half a 512-bit beat per cycle). For reference: M0's stall
  fraction, each manager's W beats per cycle and its AW handshakes taken with a WLAST beat.
perf_aw_lead_one_to_one
  The first target with that write shape: manager m streams full-width INCR8 writes to
  subordinate m as in perf_aw_lead. Figures: W beats per cycle at each subordinate port against
  0.95; for reference each manager's stall fraction and each port's fraction of the narrowest
  bus on its path.
perf_all_to_one
  Requirement: "with all 8 managers on one subordinate, that port carries at least 0.92 beats
  per cycle". Every manager streams full-width INCR8 reads and writes to subordinate 4 (a
  synchronous 256-bit packet-buffer SRAM port; ``+HK_PERF_SUB=<s>`` picks another). Figures: R
  and W beats per cycle at that port, each against 0.92.
perf_latency
  Requirement: "with no contention on synchronous ports, AR is presented at the subordinate
  within 4 cycles of acceptance, and the first R beat reaches the manager within 3 cycles of the
  subordinate's". Paths: every pair of a manager port and a subordinate port that the
  configuration marks synchronous and that run at the fabric width (no converter on the path);
  one read at a time, 1, 4 and 8 beats, six per path. Figures: the maxima over all paths of AR
  (manager-port handshake to subordinate-port handshake) against 4, and of the first R beat
  (subordinate-port handshake to manager-port handshake) against 3.
perf_uniform (3 seeds)
  Uniform random traffic: every manager keeps up to 16 full-width INCR8 reads and 16 writes in
  flight, each to a subordinate drawn uniformly over the 8 subordinate ports; the ID of a
  transaction is its destination's index, so an ID is never in flight to two subordinates.
  Figures: read and write utilisation, the beats per cycle averaged over the subordinate ports,
  beside 0.6 (the saturation throughput of an input-queued crossbar of 8 ports under uniform
  traffic) for reference only, as the requirements give no target; the beats per cycle of every
  port, and the utilisation in fabric beats (a port's bytes per cycle over the fabric's 32 bytes
  per beat). The target also prints the mean of each utilisation over the seeds.
perf_uniform_wide (3 seeds)
  perf_uniform with the destinations drawn uniformly over the subordinate ports at least as wide
  as the fabric (smartnic-main: subordinates 0 to 6). Under perf_uniform the 64-bit subordinate
  7 saturates at one beat per cycle (a 256-bit manager's INCR8 takes 32 cycles there) and bounds
  every other port's rate, which hides the crossbar's own contention; without it every
  destination can move one fabric beat per cycle. Figures as perf_uniform, for reference only.

perf_atomics, perf_spinlock, perf_deny_flood
  The subordinate node's rule that a local hazard never stalls the port. Traffic: every
  manager streams full-width INCR8 reads and writes, 32 of each in flight, to its own 64 KB of
  subordinate 4 (``+HK_PERF_SUB=<s>``), which answers every read 200 cycles after its AR.
  One simulation runs a baseline phase and a disturbed phase on the same traffic, each 1,000
  warm-up and 4,000 window cycles. perf_atomics: manager 0 turns one request in ten into a
  one-beat atomic (AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare) to one of 64 lines of
  its own; in the baseline the same draws send a plain write of the same bytes.
  perf_spinlock: managers 0 and 1 do not stream; each spins on exclusive read/write pairs of
  one 8-byte word (the same for both), one pair at a time; in the baseline the same loop runs
  without AxLOCK. perf_deny_flood: a firewall region denies manager 0 64 KB of subordinate 4;
  in the disturbed phase manager 0 streams INCR8 reads and writes into it (every one denied),
  in the baseline it sends nothing. Figure: the other managers' data beats per cycle at their
  own ports, disturbed over baseline, against 0.95 (the review's "at most 5 %"); each phase's
  per-manager and subordinate figures for reference.
perf_atomic_tput
  Managers 0 to 3 keep 8 one-beat atomics each in flight, every one to a 64-byte line of its
  own, to subordinate 4 (reads after 200 cycles, no other traffic). The atomics in flight at
  the subordinate are counted at its port by the testbench: AR handshakes minus B handshakes,
  the engine's read-modify-write from its read to its write's response. Figure: the count the
  subordinate holds in at least half of the 4,000 window cycles, against 4; for reference the
  mean and the maximum of the count, the atomics completed per 1,000 cycles and the atomics
  accepted at the manager ports and not yet answered (mean).

Not measured by ``make perf``: the first two targets with trace and counters enabled (not
built); the slot-share target is measured by tdma_share (``make test``).

Scoreboard checks
-----------------

The scoreboard takes every monitor's transactions and predicts with the reference model. Its
check kinds, each counted and reported at the end: request fields at the subordinate (every
header field unchanged, AxREGION as the address map gives it), routing (the destination the
map gives; nothing the error responder answers reaches a subordinate), IDs (the fabric ID fits
FID_W bits and names the source manager, one rid per outstanding manager ID, the manager ID
restored), write data and strobes unchanged, read data at the manager equal to the
subordinate's and to the model's memory image at the subordinate's AR handshake, response codes
passed unchanged, beat count and RLAST position, decode errors (DECERR on B; AxLEN + 1 beats of
zero data with DECERR, RLAST last), per-ID order at each manager, end of test (nothing lost,
duplicated or outstanding), and the register block (every APB access and irq sample a test
reports).

End of test (``hk_env.end_checks``): the scoreboard must have made at least one data or field
comparison (header fields, data, response codes, beat counts, decode errors, registers; the
end-of-test check and the response bookkeeping do not count), and the completed reads, writes
and data beats of all managers must reach the test's minimum (by default one read, one write
and two beats; random tests set about half of what their body sends, w_order_deadlock and
w_order_full no reads), so that a body that sends nothing, or far less than planned, fails.
The register check counts only the reads that compared a value (some defined bit; writes are
counted apart). The performance-monitor and trace tests state their own minima besides
(hk_test_mon_base): their completed reads, writes and beats, the monitor reads compared with
the model and of them the counter words compared exactly, the groups whose design counters met
the identity and the port counts, the trace packets matched and the request packets checked
against the routing, and the completed share of what they sent (all of it: they reset nothing
under traffic).

Outstanding limits: the reference model counts per manager and direction the transactions
between their request at a subordinate and its answer there (each fabric transaction once: a
piece of a manager-port downsizer is one, a subordinate-port downsizer's pieces together are
one), which is a lower bound of what the manager's remapper holds in flight; above the
configured limit (MAX_OUT_RD, MAX_OUT_WR) it is an error in every test, and the end-of-test line
prints each manager's peak. ``hk_id_remap_chk`` checks the remapper's own limit from its ports.

B responses: at a subordinate each B is matched to the oldest outstanding write of its fabric
ID there, and at the manager to the oldest outstanding write of its ID, whose subordinate code
(or the model's substitution) the B must carry; the random tests draw the codes per write
(``hk_env.b_codes``), so that a B given to the wrong write shows as a wrong code.

Converted paths (``hk_sb_conv``). Between a manager port and a subordinate port of which at
least one differs from the fabric width a width converter sits on the path, and the subordinate
sees other sizes and lengths, possibly several pieces per transaction; these paths are checked
at byte level instead of field by field (the other paths keep the field checks):

* every piece is legal on the subordinate's bus (size within the bus, burst encoding and
  length, 4 KB rule, W beat count, strobes only on the beat's lanes) and moves only bytes in the
  transaction's range (its beats' containers, widened to whole blocks of the widest bus on the
  path, as a packed upsized burst moves whole wide blocks); cache, prot, qos, region, user and
  atop as the model expects; AxLOCK kept on a transaction of one piece, 0 on every piece of a
  split one; the fabric ID of the first piece on every piece;
* the pieces of one transaction arrive consecutively among its manager's requests at that
  subordinate and move every byte the transaction moves (as often as its beats do); a beat moves
  its byte lanes by the burst address equations, except the single transfer of an AtomicCompare
  whose address is the upper half of its data (AMBA AXI, "AtomicCompare": WRAP, AWLEN 0), which
  moves its whole container, at the manager and at the subordinate alike (the upsizer packs an
  AtomicCompare into such a transfer: width converters page, "Upsizer rules"); a path without a
  downsizer gives exactly one piece;
* writes: every byte a piece writes is the byte the manager wrote at that address (in order
  where an address repeats), and every byte the manager wrote is written exactly once; one B
  per manager write, after the subordinate answered every piece, with the worst code of the
  pieces (DECERR, SLVERR, OKAY, EXOKAY, worst first);
* reads: every byte lane of every beat at the manager equals the byte that a piece returned
  for that address, and every piece's data equals the memory image at that piece's AR handshake
  (so the manager's data equals the image); each beat's RRESP is the worst code of the
  subordinate beats that supplied its bytes; beat count and RLAST at the manager; per-ID order
  at the manager as on every path.

Not checked on converted paths: the converters' choice of sizes and lengths beyond the rules
above, and which further bytes inside the range a read fetches.

Port resets (``hk_sb_port_reset``): the expectations around the reset of one asynchronous port,
as the port_reset tests describe; requests that a reset made skip their subordinate (a younger
request of the same manager and direction arrived first) leave the routing queue.

Exclusives and atomics (``hk_exatom_model``, ``hk_excl_model``, ``hk_excl_ref``,
``hk_atomic_model``), written from the AMBA AXI protocol specification ("Exclusive accesses",
"Atomic transactions") and the unit pages of the exclusive monitor and the atomic engine:

* exclusives at a subordinate without native exclusives: a reference monitor per subordinate
  (``hk_excl_ref``) updated at the order points of the exclusive monitor page ("Ordering of
  events"), which a tap on the unit's ports gives cycle by cycle (``hk_excl_tap``: s_ar and
  s_aw with their fabric IDs and AX fields, the m_ar and m_aw handshakes, the request presented
  on m_ar, the R beats from below; ``hk_excl_probe``): a read's arrival in the park (a legal
  exclusive, or a read of a parked read's fabric ID), its forward, where it arms a monitor by
  the page's rules (its pair's record, else the lowest monitor not armed without a record,
  else the lowest not armed, else the first unprotected one at or after the replacement
  pointer; as not armed when a write forwarded from its arrival on overlapped it in the park);
  each forwarded write's clear two cycles after its m_aw handshake; ages on a 32-cycle
  prescaler from the end of the unit's reset (protection and the liveness rule's hold); the
  error beat of an exclusive read's own burst; each exclusive write decided in the first cycle
  the page lets it be decided (no write forwarded in the two cycles before, no exclusive read
  of the park presented and not taken in the cycle before, no read with ARLOCK = 1 at s_ar with
  a free park entry, no exclusive write acted in the cycle before), with the pair, start, span
  and the liveness rule's claims and join order. Checks: the unit's act of every exclusive
  write (forwarded or answered by the unit) equals the reference monitor's decision; no
  exclusive read is forwarded while no monitor can be armed for it; the request reaches the
  subordinate with AxLOCK = 0; a legal exclusive read's OKAY becomes EXOKAY; an exclusive write
  that reaches the subordinate is one the unit passed (W unchanged, EXOKAY for OKAY, errors
  unchanged); a failing one never reaches the subordinate and gets OKAY after its WLAST. The
  acts are kept per pair, in order, so that the scoreboard knows which of a manager's
  exclusive writes to pass over when it matches the subordinate's requests;
* exclusives at a subordinate without exclusive support (``HK_SUB_EXCL_NONE``): no monitor;
  the access reaches the subordinate with AxLOCK = 0, is performed and gets the subordinate's
  OKAY;
* atomics the engine does not take (its legality table, shape rules where the manager port is
  at the fabric width): B SLVERR, ``max(1, (AWLEN + 1) / 2)`` R beats for AtomicCompare and
  ``AWLEN + 1`` for AtomicLoad, AtomicSwap and the reserved codes, zero data with SLVERR,
  nothing at the subordinate; the R beat count of every atomic that returns data follows the
  same rule;
* exclusives at a subordinate with native exclusives: the subordinate agent's own monitor (one
  per AXI ID at the port, set at the AR, checked at the AW, cleared by any performed write at
  its AW) is predicted independently from the subordinate port; its answer, the memory effect
  of a refused write (none), and the response passed unchanged to the manager are checked;
* atomics at a subordinate with native atomics: the result written into the memory image is
  computed by the model from the image; the R data at the manager equals the subordinate's and
  the original value on the bytes of AWADDR;
* atomics through the engine: the engine's read (the atomic's fabric ID, ARADDR = AWADDR,
  INCR, size and length from the inbound bytes, lock 0, the other fields copied) is checked
  against the memory image like any read; its write must carry exactly the inbound bytes with
  the result the model computes from the read's data (or be absent after a read error or a
  failed compare); R at the manager carries the original value, B follows the engine's response
  table; no other request overlapping the atomic's container reaches the subordinate between
  the engine's read and the end of its write (hazard lock);
* on converted paths the pieces are matched by the converted-path checks; the native monitor
  takes each piece, the crossbar monitor's outcome is matched to a transaction's first piece;
* reads that pass older reads of their manager parked in the node (an atomic's lock, the
  exclusive monitor's park: the atomic engine and exclusive monitor pages) are matched out of
  order, on converted paths too, when every older read passed has another ID and may have been
  parked; among reads of one address the one whose other header fields agree is taken first.

Not checked by the model: the engine's drain of older traffic (the checker below does it on
the unit's ports), an exclusive split by a converter into several pieces beyond "passes
nothing", the R data of a native atomic on a converted path (its bytes become unknown to the
memory image), and the exclusive monitor's park timing (when a parked read is forwarded: the
reference monitor takes the forward from the unit's m_ar and checks only that a monitor could
be armed for it).

Bound checkers
--------------

``dv/assertions/hk_bind.sv`` binds a checker to every instance of each module by module name
(ports only) and brings in the checker files; both configurations compile it, and a failed
assertion fails the run:

=====================  ==============================================================
Bound to               Checker and rules
=====================  ==============================================================
``hk_xbar``            ``hk_xbar_chk``: ``hk_axi_protocol_chk`` on every manager and
                       subordinate port (handshake rules, no X, valids low in and just
                       after reset, burst legality, 4 KB rule, WLAST and strobe lanes, B
                       only after AW and the last W beat, R only for an accepted AR, RLAST,
                       AWATOP rules), ``hk_apb_protocol_chk`` on APB (setup and access
                       phases, stable transfer, PSTRB low on reads, quiet in reset),
                       address-map routing and the register map at the ports
``hk_mgr_node``        fabric-side streams, decode, issue order, W-route order, decode
                       errors and the error responder's B and R beats, those of atomics
                       with read data included; writes in flight (an atomic's until its B)
                       within MAX_OUT_WR, ARs in flight (until their last R beat with
                       write-table bit 0) within MAX_OUT_RD (``hk_mgr_node_chk``)
``hk_axi_upsizer``,    ``hk_axi_protocol_chk`` on both sides, valids judged against the
``hk_axi_downsizer``   block's reset pin; outstanding bounds, response counts, IDs kept
                       (``hk_axi_upsizer_chk``, ``hk_axi_downsizer_chk``)
``hk_id_remap``        order, rid ownership, one destination per ID in flight, counts,
                       stall rules (``hk_id_remap_chk``)
``hk_err_sub``         W only for an accepted AW, B after WLAST, R beat count and RLAST
                       (``hk_err_sub_chk``)
``hk_xbar_req``        grants pass requests unchanged, W follows AW grant order per
                       subordinate (``hk_xbar_req_chk``)
``hk_sub_arb``         one-hot ready, grant payload, grant hold; from the checker's own
                       copy of the active table (loaded from the configuration bus at
                       each swap acknowledge with the page's load rules, charged with
                       every grant's beats): the slot owner wins a fresh decision while
                       it requests, a second-level grant goes to the highest requesting
                       AxQOS (QoS on), an open grant sequence continues, one that reached
                       its send limit is not continued while another candidate requests,
                       no sequence exceeds the limit minus 1 plus 256 beats, a swap only
                       while requested and only after a frame boundary (TDMA off, idle,
                       the frame's last grant, or an empty frame), no starvation with TDMA
                       and QoS off (at most NUM_MGR - 1 sequences of others), the four
                       event outputs (``hk_sub_arb_chk``); QoS and send-limit rules wait
                       for the next grant after a change of those settings;
                       ``hk_rr_pick_chk`` and ``hk_arb_prio_chk`` bound in its scope to
                       u_rr_pick and u_prio on its clock: the pick is one-hot, the
                       first requester at or above the pointer else the lowest, and its
                       next mask; the priority mask is exactly the requesters at the
                       highest requesting AxQOS (all requesters with QoS off)
``hk_xbar_resp``       responses reach the manager their ID names, one source per cycle
                       (``hk_xbar_resp_chk``)
``hk_sub_port``        each channel through its slice with the AXI packing, in order
                       (``hk_sub_port_chk``)
``hk_fifo_async``      gray pointers change one bit per edge of their clock and count
                       committed pushes (a pending commit dropped by its reset never
                       counts) and pops; no push when full and no pop when empty as each
                       side sees it; occupancy within DEPTH; entries in order; read side
                       held until the pop (``hk_fifo_async_chk``; the pointer registers
                       and their synchronized copies are bound by name)
``hk_axi_cdc``         handshake rules on every channel of both sides (the fabric side
                       also across a port reset), the port side quiet during its reset,
                       fabric-side transactions in flight within 0..MAX_OUT per direction
                       (atomics with read data count as reads), a manager port's W bursts
                       only after their AW (``hk_axi_cdc_chk``)
``hk_excl_mon``        handshake rules on all ten streams (outputs quiet in reset);
                       no AxLOCK = 1 on m_aw/m_ar; requests unchanged and in order
                       (lock aside); W beats unchanged except the strobes of a whole
                       exclusive write cleared together; B and R unchanged and in order
                       except OKAY/EXOKAY on an exclusive's responses; one B per AW and
                       R beat counts with RLAST on each side; at most one exclusive read
                       and one exclusive write below the unit (``hk_excl_mon_chk``)
``hk_atomic_eng``      handshake rules on all ten streams; no AWATOP != 0 on m_aw; the
                       engine's read and write (the atomic's ID) at the atomic's address
                       with lock 0, the write after the read completed; one B per AW and
                       R beat counts (an atomic's R: AWLEN + 1 beats, AtomicCompare half)
                       on each side; the engine's read only after every request forwarded
                       before the atomic was accepted has completed; no overlapping
                       request on m_ar/m_aw between the engine's read and the end of the
                       atomic (``hk_atomic_eng_chk``)
``hk_reg_slice``,      the common cells: slice occupancy and stream rules, FIFO count and
``hk_fifo_sync``,      order, arbiter one-hot grant and grant hold (``hk_reg_slice_chk``,
``hk_rr_arb``          ``hk_fifo_sync_chk``, ``hk_rr_arb_chk``; internal streams with
                       ``hk_stream_chk``)
``hk_perf_acc``        every update of the monitor's flop counters (TXN_BEATS, ELAPSED)
                       against the page's rule, formed by the checker: wrap or saturate,
                       one overflow per saturation, load before clear (``hk_perf_cnt_chk``)
``hk_perf``            the register-bus acknowledge exactly 4 cycles after each request of
                       the range, read data and error 0 outside it, one request at a time
                       (``hk_perf_chk``)
=====================  ==============================================================

Coverage points
---------------

``hk_coverage`` samples the monitors' transactions through the scoreboard and, from the
environment's port client at every edge of each port's clock, the valids and readies of every
port: burst type and length class (1, 2-4, 5-8, 9-16, 17-64, 65-128, 129-256 beats; legal
pairs only: FIXED up to 16, WRAP 2, 4, 8, 16) crossed with the transfer size relative
to the port width and with the direction; ID reuse (fresh, outstanding to the same
destination, to a different one) per direction; response codes per direction and source
(subordinate or error responder); decode errors per manager and direction; backpressure per
side (manager or subordinate port), channel and wait length (0, 1, 2-3, 4-15, 16 or more
cycles). With ``COVERAGE=1`` the covergroups and the RTL's line and branch coverage go to the
coverage data files; Verilator does not report covergroups through ``get_coverage()``, so the
figures are read with ``verilator_coverage``.

Not covered yet
---------------

* DECERR on the atomic engine's own requests is not sent. (AtomicCompares at the upper half of
  their container: atomic_upper_compare; illegal atomics: atomic_illegal; an exclusive that a
  downsizer splits: excl_split_race; a firewall rewrite under traffic: swap_fw_rewrite.)
* Planted faults, each on a copy of the RTL in a build folder: the exclusive monitor forwarding
  AxLOCK = 1 (caught by ``hk_excl_mon_chk``, the subordinate agent and the scoreboard in
  excl_fail_intervening), the atomic engine not holding overlapping ARs (caught by
  ``hk_atomic_eng_chk`` and the scoreboard in atomic_read_overlap) or AWs (caught by both, once
  per run). The other rules of the two checkers have not been seen firing.
* Width and clock conversion run in both configurations since the converters are in the top
  level. The failures that remain are in ``dv/known_failures.txt`` with their reasons; among
  them the register model's decode-error events of managers behind a converter (a downsizer
  splits one decode error into several events, with the pieces' addresses, and a converter
  delays them by cycles the model does not add). The latency test reports every path class;
  the requirements' limits apply to synchronous ports without converters.
* The register model times the decode-error events in ``aclk`` cycles; with ``pclk`` at
  125 MHz (the default) behind the APB clock converter an access reaches the register block
  some ``aclk`` cycles after the APB agent starts it, which the model does not know yet.
* ``make formal`` (SymbiYosys, in CI) proves the round-robin arbiter, the AxQOS priority mask,
  the round-robin pick, the synchronous FIFO and the register slice; the asynchronous FIFO
  and the clock converter are not among them: their properties (``hk_fifo_async_chk``,
  ``hk_axi_cdc_chk``) run in simulation only, the occupancy rule across both clocks needing a
  multiclock setup.
* The throughput targets with eight subordinates are measured by ``make perf`` (Benchmarks),
  outside ``make test``; the throughput test prints its figures and fails only on a clear bug.
* Arbitration: shares are checked at one subordinate per configuration, with bursts of one
  length per case; the performance counters' reconciliation with the arbiter's cycle
  accounting (the events are checked by ``hk_sub_arb_chk`` only); an AxQOS or send-limit
  change under saturated traffic is exercised (tdma_swap, phase 2) but its effect is checked only
  by the checker, not against the model; the arbiters of the other subordinates run with reset
  settings in every test.
* Per-port resets: only the asynchronous ports are reset alone (port_reset_sub,
  port_reset_mgr); a synchronous port's reset is the fabric's.
* Functional coverage is collected, not yet compared with goals in the test target; the
  coverage target (line and branch figures of the RTL, exclusions with reasons) is separate.
* Rules of the bound checkers not seen firing in a planted-fault run: the X/Z rules (Verilator
  simulates two values; unknown values are checked by the netlist test in Icarus instead), and the rules that a subordinate-port fabric ID names an existing
  manager (they cannot fail while NUM_MGR is a power of two, as in both configurations).

Netlist test (``make netlist-test``)
------------------------------------

A release check outside CI. Icarus cannot run the class-based testbench, so
``dv/netlist/hk_nl_tb.v`` is a plain Verilog test of bringup-min with its own manager and
subordinate models (``hk_nl_mgr``, ``hk_nl_sub``), written from the architecture
specification's address map and port list. ``dv/netlist/run.sh`` synthesizes bringup-min as
``make synth`` does and runs the test twice in Icarus, every signal starting at X: on the RTL,
and on the netlist with the ASAP7 standard-cell models (timing checks off) and the RAM macro
models of ``dv/models/asap7``. The test:

* releases all resets together after 20 fabric cycles and from the 4th cycle after that checks
  at every fabric edge that each channel's VALID and READY on both sides, PREADY, IRQ and the
  monitor-cleared events are 0 or 1, and RLAST, WLAST and PSLVERR wherever RVALID, WVALID or
  PREADY qualifies them (the AXI and APB rules for unknown values);
* reads the ID register over APB (0x484B_4158, no PSLVERR);
* has each manager write an INCR4 burst of full-width beats to each subordinate (the
  asynchronous one at its 625 MHz clock, the 32-bit one behind the downsizer), read it back and
  read the other manager's burst; every byte is compared with the writer's data, every
  response must be OKAY with its ID, and the last beat must carry RLAST;
* passes with "HK_NL PASSED" and 384 bytes compared; a cycle watchdog (20,000 cycles) fails a
  hung run.

Run on this state (``NETLIST=<the netlist of make synth SYN_CFG=bringup_min> make
netlist-test``, the netlist of the synthesis quoted in the known-issues list): the RTL run and
the netlist run both passed, 384 bytes compared, 369 cycles each, no unknown control output
after reset. A deliberate test fault on a scratch copy of the RTL (a register slice's output
VALID without reset) was caught (unknown VALID, then the watchdog).

Manager-node unit testbench
---------------------------

``dv/unit/node/`` tests ``hk_mgr_node`` alone (manager index 0), written from the architecture
chapter ("IDs", "Ordering rules", "Error behaviour", "Manager node"), the manager-port, ID
remapper and reorder buffer pages and the requirements' ordering rule for reused IDs, never from
the RTL. ``dv/unit/node/run.sh`` builds ``hk_node_tb`` for bringup-min and smartnic-main
(parameters, address rules and limits of each configuration; read reorder buffer 32 and 256
beats) into ``build/unit/node/<config>/``, runs every test on its fixed seeds, two runs at a
time, from Verilator's random initial state with assertions on, and prints ``HK_UNIT node
PASSED`` or ``HK_UNIT node FAILED (<reason>)`` last. A run passes only with exit code 0, its
``HK_TEST <name> PASSED`` line and no ``%Error`` line; a build warning fails the build.

Structure (one class per file):

* ``hk_node_if``: every port at fixed maximum widths; the testbench top packs and unpacks the
  fabric payloads with its own copy of the packing of "Fabric channels" and the manager-ID field,
  so a packing error in the unit shows as a field mismatch.
* ``hk_node_mgr_drv``: AXI manager on the manager port: AWs, W beats (optionally before the AW
  handshake) and ARs in queue order with random gaps, random BREADY / RREADY; an atomic waits
  until its ID is free and holds it alone until it completes (AXI rule for atomics).
* ``hk_node_fabric``: the crossbars and subordinates: AW, W and AR taken with random ready; per
  subordinate a random latency; responses in order per ``{subordinate, fabric ID}``, any order
  otherwise; R beats of all sources interleaved at beat granularity as the response crossbar
  does; R data ``{hash, beat, address}`` per 64-bit lane and codes from an address hash, so every
  beat names its transaction and position; atomic R beats with write-table bit 1; the error
  responder's B and R passed on as one more source.
* ``hk_node_sb``: every AW and AR leaves the node once, in acceptance order, to the crossbar with
  every field unchanged, the rule's subordinate and region and the manager-ID field, or with a
  decode-error event to the error responder; W beats unchanged, in AW order, to their burst's
  subordinate, after its AW; per manager ID and direction a response is delivered only for the
  oldest outstanding transaction of the ID and only after the fabric returned it (order by
  causality, data and code); R data, codes, RLAST and beat counts (atomics: AxLEN+1, AtomicCompare
  half); B codes; IDs restored; nothing lost or duplicated; transactions in flight within
  MAX_OUT (plus the two responses the port's slice may hold); the node idle when everything has
  completed.
* Bound checkers (``dv/unit/node/hk_node_bind.sv``): ``hk_stream_chk`` on every output stream of
  the node (fabric AW, W, AR, error B and R, AXI B and R: valid held, payload stable, no X, low in
  reset) and on the streams the testbench drives; ``hk_rob_rd_chk`` (a buffered allocation only
  with space; free count within DEPTH and equal to DEPTH minus a shadow list of allocations that
  frees each allocation once, in allocation order; slot count equal to the list; deliveries and
  beats out never above allocations and beats in; everything delivered and the buffer empty while
  ``idle_o``, and ``idle_o`` with the whole buffer free within MAX_OUT + 4 quiet cycles after
  the last delivery (the ring frees one slot per cycle); the input always drains; output handshake) and ``hk_rob_wr_chk`` (deliveries never
  above allocations or Bs taken, at most MAX_OUT held, empty while ``idle_o`` and idle within 8
  quiet cycles after the last delivery, the input always drains, output handshake).
* Every run reports its reads by reorder class as seen from outside (direct, buffered,
  converted; the reorder buffer page's definitions, with delivery taken at the manager port) and
  the cycles in which the node's status outputs held a request, per cause.
* The environment's cycle watchdog fails a run with no handshake for 4,000 cycles while work is
  pending (a deadlock), never a wall-clock time-out.

Tests:

reuse (1 seed)
  The requirements' corner case "an ID reused toward a second subordinate while responses are
  outstanding": a slow first (200 cycles) and a fast second (2 cycles) subordinate, reads and
  writes, single beat and INCR8, the error responder as the second destination, and a chain over
  three destinations. Checks: the second transaction leaves before the first's response (no
  stall), the fabric answers it first, the manager receives it after the first (it was held in
  the node); a direct response takes 2 node cycles and a request 2 cycles from the port to the
  crossbar.
rand (6 seeds)
  Random reads and writes with one to three IDs over every subordinate and unmapped addresses,
  INCR, WRAP and FIXED, narrow sizes, a few bursts longer than half the read buffer, random ready
  on both sides, a different latency range per subordinate.
sat (3 seeds)
  More transactions queued than may be outstanding, two IDs, long bursts (up to twice the
  bringup-min buffer); phases with the manager's readies held low, the fabric's responses held
  back and rare readies. Checks, besides the scoreboard: no deadlock, and the stall outputs
  show reads held for reorder space and both remappers full.
rate (1 seed)
  Direct R stream (one beat per cycle required); reorder at full rate (one ID alternating between
  a slower and a faster subordinate: the port must keep up with the arriving beats); store and
  drain (stored reads of one ID behind a slow first read must leave at one beat per cycle; the
  same pattern for single-beat writes reports B per cycle).
reset (3 seeds)
  Reset asserted asynchronously while the fabric has returned data of a younger transaction that
  the manager has not received (data held in the node), three times; after each reset the node
  reports idle and clean random traffic completes.
atomic (3 seeds)
  AtomicLoad, AtomicSwap, AtomicCompare (single and multi-beat) and AtomicStore, to subordinates
  and to unmapped addresses, mixed with reads and writes reusing two IDs.

Not covered by the unit testbench: exclusive accesses, the outstanding-transaction snapshot,
subordinate faults (a response naming no outstanding transaction), slice modes other than full,
and a fabric that withholds W ready indefinitely. Atomic uniqueness is kept by the driver, not
tested for violations.
