# Hickory-AXI

Hickory-AXI is a configurable AMBA AXI4 crossbar interconnect with AXI5 atomics (AWATOP) for up
to 8 manager ports and 8 subordinate ports, written in Verilog-2005 for a 500 MHz fabric clock on
ASAP7. It targets SmartNIC and switch ASICs, whose managers are packet DMA engines, a host PCIe
bridge and a CPU cluster, and whose subordinates are DDR ports, packet-buffer SRAM, PCIe outbound
and a peripheral segment.

The specification is in `doc/` (reStructuredText): `architecture.rst` (the block, its fabric
channels, IDs, ordering and error rules, clocks and resets, unit placement, configurations),
`units/*.rst` (one page per unit), `registers.rst`, `integration.rst` and `test_plan.rst`.

## Block diagram

```
 manager ports                                                          subordinate ports
 M0..M7 ==> hk_mgr_conv ==> hk_mgr_node ==> hk_xbar_req ==> hk_sub_node ==> hk_sub_conv ==> S0..S7
            clock conv.     slices          AW/AR arbiter   firewall        width conv.
                                                            atomic engine
            (async ports)   decoder         per subord.,    excl. monitor   clock conv.
            width conv.     ID remapper     W-order FIFO    slices          (async ports)
            (other width)   reorder buffer
                            W routing, DECERR responder
        <==             <== ID restore  <== hk_xbar_resp <==             <==
                                            B/R arbiter per manager
 APB4 (pclk) ==> hk_apb_cdc ==> hk_regs (aclk) ==> irq
                                 | register bus to the units' register blocks:
                                 +--> hk_qos_regs (QoS regulators, between hk_mgr_conv and
                                 |    hk_mgr_node), hk_fw_regs (firewall shadow tables),
                                 |    hk_fault_log_regs (decode errors, firewall denials),
                                 +--> hk_perf (counter groups), hk_trace (trace RAM ring):
                                 |    observe the manager ports, arbiters and subordinate
                                 |    nodes; hk_perf_lat per manager; never stall traffic
                                 +--> hk_dbg_mgr (debug AXI manager): fabric manager NUM_MGR
                                 |    through its own hk_mgr_node into hk_xbar_req
                                 +--> hk_snap (outstanding-transaction snapshot of every
                                      manager node)
```

## What works today

- Both configurations elaborate, lint clean and run end to end at the top level
  (`rtl/top/hk_xbar.v`) with their specified ports: widths from 32 to 512 bits, asynchronous
  ports, native atomics per subordinate (architecture specification, "Configurations").
- Manager node: register slices on all five channels, address decode with AxREGION, ID remapping
  (16 or 4 entries per direction, one rid per {manager ID, destination}), 32 or 4 reads and
  writes in flight per manager, decode-error responder (W drained, B after the counted last
  beat, AxLEN+1 R beats; atomics get their R beats too). The manager's protocol is not
  trusted: W beats are counted against AWLEN and the counted last beat ends the burst whatever
  WLAST says (a mismatch is a fault-log record), and an INCR burst that crosses 4 KB is answered
  by the error responder with DECERR and a record, never forwarded (manager port page). A W
  buffer of 4 fabric beats behind the W slice holds the beats that arrive before their AW's
  firewall verdict, so a manager whose AW leads its first W beat by zero or more cycles keeps
  WREADY high in the steady state (manager port page, "W buffer").
- Reorder buffers: a read reorder buffer per manager (one 1R1W RAM of 256 or 32 fabric beats
  behind the RAM wrapper, a RAM in both configurations: 16 `fakeregfile_64x64` tiles on ASAP7
  in smartnic-main, one in bringup-min; the word is the fabric width, RRESP kept beside it), space
  allocated at AR issue for the whole burst, data that arrives in order past the RAM, one write
  and one read per cycle; a write-response reorder table. A reused ID aimed at another
  subordinate waits only for reorder space. Each remapper output is a two-entry skid buffer,
  so the arbiter's grant does not reach the remapper's counters combinationally.
- Subordinate node without port-wide stalls (subordinate node page): one in-flight tracker per
  subordinate (32 reads and 32 writes, 8 and 8 in bringup-min) records every transaction below
  the node's units with its fabric ID and 64-byte-line range, and the atomic engine and the
  exclusive monitor wait only for the older transactions that overlap a request; the
  firewall's only register is the node's one AW/AR register.
- Atomics: AtomicStore, AtomicLoad (all eight operations, both endiannesses), AtomicSwap and
  AtomicCompare, accounted in the read and write paths (fabric ID write-table bit); executed by
  the atomic engine at subordinates without native atomics (4 atomics in flight in
  smartnic-main, 2 in bringup-min, each with its own address-range lock and tracker snapshot,
  one pipelined ALU; a read held by a lock is parked so that later reads pass it; an atomic
  also waits for the overlapping reads parked in the exclusive monitor below, test
  atomic_park_move in both configurations), passed through
  at the one with (smartnic-main S6).
- Exclusive accesses: an exclusive monitor at every subordinate with exclusive support (8 or 2
  monitors): an exclusive read waits in a park buffer only for the older writes that overlap
  it, no AW waits for it; EXOKAY on success; a failing exclusive write is not forwarded (W
  drained, OKAY answered by the monitor in per-ID order); monitors cleared by overlapping
  writes, including each piece of a split write and the atomic engine's writes; replacement
  protection and a liveness rule among competing pairs (failed pairs go in the order of their
  first failure; a pair that polls with exclusive reads without writing, or writes another
  range than it read, leaves them; a failing write's B is held while a pair ahead claims, up to
  a cap of fewer than 3 x HOLD + 192 cycles, and never stops the Bs of other IDs for more than
  two cycles: with k spinners on one word, k at most the monitors, no pair fails more than k
  times in a row; tests excl_spin_fair and excl_spin_tight at a synchronous and an asynchronous
  subordinate of both configurations, excl_poll_hang, excl_bhold_stream,
  excl_leave_mismatch and excl_arm_decide_race in both, excl_bhold_cap in smartnic-main);
  a monitor-cleared event per manager
  (``top_excl_evt_o``). smartnic-main S6 (PCIe outbound) has no exclusive support: exclusives
  there get OKAY.
- Width converters (upsizer and downsizer, ratios 2 to 16): INCR, WRAP, FIXED, narrow and
  unaligned transfers, packing where modifiable, burst splitting and response merging, several
  transactions in flight, one narrow beat per cycle; strobe-low lanes leave the upsizer as
  zeros; the converters' slices are merged with the port slices (masks per port). Behind the
  upsizer of a manager port narrower than the fabric, a write-burst gate passes an AW on only
  with its burst's W data collected (a burst longer than its 16-beat buffer passes when the
  buffer is full), so a granted narrow manager does not stall a subordinate's W channel. The
  downsizer keeps its read slots' collected lanes in RAM.
- Resets: every valid and ready output at the AXI pins is low during reset and in the cycle
  after it, behind the converters' bypassed slices too, so a manager may present a request
  from the first edge after the aresetn pin's release (tests first_edge, both configurations,
  and first_edge_conv).
- Clock converters on every asynchronous port: gray-coded asynchronous FIFOs on all five
  channels, and one-sided port reset (the transactions in flight complete on the fabric side
  with error responses; the port resumes after its reset). The APB4 register port crosses from
  `pclk` to the fabric clock through `hk_apb_cdc`, which is safe against a reset of either side
  alone (no access lost, answered by another's acknowledge, or run twice; clock-conversion
  page). Tests `regs_presetn` and `regs_aresetn` reset one side during a register read; the
  page's slow-access case and the access counts at `hk_regs` are not tested.
- Request crossbar with per-subordinate AW and AR two-level arbitration with grant hold: a TDMA
  frame counted in fabric cycles per subordinate, shared by its AW and AR arbiters (slot tables
  of 64 slots in smartnic-main, 16 in bringup-min, slots of 1 to 256 cycles), swapped in from
  shadow registers for both channels at one frame boundary without draining traffic; AxQOS priority,
  round-robin within a priority and a send limit per manager; programmed through the register
  block (reset: TDMA off, AxQOS priority off, plain round-robin); the arbiters' event outputs
  are registers. W data follows AW grant order
  through a W-order FIFO per subordinate. Response crossbar with per-manager B/R arbitration,
  R interleaved by ID.
- QoS regulator per manager (`rtl/qos`, between the port conversion and the manager node, no
  added cycle): token buckets on bytes and on transactions for reads and for writes (8.16
  fixed-point rates, depths up to 1 MiB and 255 transactions, a request dearer than the depth
  goes from a full bucket and leaves a debt), run-time outstanding limits for reads and
  writes, a latency target per direction measured by Little's law over windows of 2^4 to 2^16
  cycles with a moving average, AxQOS elevation between programmed minimum and maximum levels
  with a step proportional to the miss and release after 4 met windows, an AxQOS override, stall-cause and elevation events and the HK_IRQ_QOS
  interrupt event (once per re-arm); programmed through its register-bus block at 0x0800
  (reset: no regulation). Its gate decides from registers only: no path from a port's AxLEN or
  AxSIZE to its ready.
- Performance monitor (`rtl/perf`, doc/units/perf.rst): 16 counter groups in smartnic-main, 4 in
  bringup-min, each bound at run time to a manager or subordinate port and a direction, with an
  ID, AxQOS or address filter; per group the cycle accounting of idle, arbitration and transfer
  time (they add up to the counted cycles), transactions and their beats, stall cycles by cause
  (valid without ready on the address and the data channel, lost arbitration, W-order wait,
  ID-remapper stall, reorder-space stall, regulator stall, firewall drain), TDMA slot use, and
  a latency histogram of power-of-two bins (one shift per group), minimum, maximum, 48-bit sum
  and count; global run, stop and freeze (the consistent read of live counters), idle time
  derived from elapsed, arbitration and transfer time, clear, counter loads, wrap or saturate
  with overflow flags, a threshold trigger on a preloaded counter's overflow and the
  HK_IRQ_PERF interrupt; counters' upper bits in a two-port RAM; on the register bus at
  0x2000-0x30FF. In smartnic-main a group observes the ports of its index modulo 8 (PERF_INFO
  states the rule). Observation only: no signal of it reaches the fabric.
- Per-transaction latency per manager (`hk_perf_lat`): cycles from each AR / AW handshake to its
  RLAST / B handshake at the manager's fabric-side AXI, exact (issue times kept per reorder
  tag), exported as `top_lat_*` for the trace and the monitor's histograms.
- Debug AXI manager (`rtl/dbg`, `doc/units/dbg.rst`): one read or write of up to 16 beats at
  the fabric width driven from registers at 0x3400-0x3FFF (address, attributes, a 16-beat write
  buffer and read buffer), issued as fabric manager NUM_MGR through a manager node of its own;
  START refused while busy or with illegal attributes, W strobes by the AXI address rules,
  completion and error interrupts (IRQ_STATUS bits 7 and 8), ABORT, a programmable time-out,
  and AxPROT's secure bit forced non-secure when the START write was non-secure (PPROT). The
  firewall masks, the slot
  tables, the send limits and the fault log name it by its index like any manager. Tests
  `dbg_rw`, `dbg_err` and `drv_dbg`; a passive monitor of its AXI feeds the scoreboard.
- Outstanding-transaction snapshot (`rtl/regs/hk_snap.v`, `hk_snap_age.v`,
  `doc/units/snapshot.rst`): every fabric manager's read and write ID-remapper entries (valid,
  manager ID, destination, count) read live through a registered multiplexer; a capture
  command takes the remappers' totals, the read reorder buffer's allocated beats, the
  write-response table's held B count and the age of the oldest outstanding read and write per
  manager (acceptance times per tag in a register file, the oldest found by a scan after the
  capture, SNAP_STATUS.SCAN while it runs); at 0x4000-0x7FFF while traffic goes on. Tests
  `snap_hung` (a subordinate that holds its responses) and `snap_live`, and `drv_snap` through
  the driver.
- Transaction trace (`rtl/trace`, `doc/units/trace.rst`): a filter (manager mask, subordinate
  mask and decode errors, direction, request/response classes, address window, ID match and
  mask, error responses only) selects requests at the request crossbar's inputs, decode-error
  requests and B / last-R handshakes at the manager nodes in the cycle it observes them (a
  compact record with a 10-bit time in the per-source queues); the ring writer forms a 128-bit packet
  (timestamp from the shared time base, manager, subordinate, ID, address, length, size,
  burst, response, latency) in a ring in a one-port trace RAM (512 entries, 8 KB, as 8
  `fakeram7_128x64` tiles on ASAP7 in smartnic-main; 256 entries in bringup-min). Wrap and
  stop-when-full modes, start and stop by register or by a trigger input, per-source queues
  with a lost-packet counter and marker packets, a read pointer and data window on the
  register bus, and the TRACE interrupt pulse. It observes only and never stalls traffic.
- APB4 register block: identification, configuration, interrupt status (latched events of
  every unit), enable and pending view, one arbiter block per subordinate (shadow slot table,
  commit, swap status and interrupt), and the register bus to the units' register blocks (one
  registered request, one registered answer from the owning block, PSLVERR on a timeout); a
  16-bit APB address map.
- Register description: the whole map in SystemRDL (`rtl/regs/hk_regs.rdl`); `make regs`
  generates the C header `sw/hk_regs.h`, the IP-XACT description `sw/hk_regs.xml`, a register
  chapter per configuration (`doc/registers_<cfg>.rst`) and the testbench's register tables
  with PeakRDL (PyPI, pinned in `sw/gen/requirements.txt`); `make lint` fails when a generated
  file is stale and compiles the C driver (`sw/hk_driver.c`) with `-Wall -Wextra -Werror`; the
  test `reg_map` checks every register's address, reset value and access type against the
  table.
- C driver (`sw/hk_driver.h`): register access through two functions the integrator supplies
  (or plain memory-mapped access), initialisation with a configuration check, interrupts, the
  fault-log drain, firewall tables with commit and lock, slot tables with commit and swap,
  regulators, counter binding, freeze and read, trace filter, start, stop and dump,
  debug-manager transfers and the snapshot read, every wait bounded. The tests `drv_smoke`,
  `drv_regs`, `drv_dbg` and `drv_snap` run the driver itself against the RTL: a DPI-C bridge
  (`dv/dpi`) hands its register accesses to the testbench's APB requester, and the models check
  them and what the driver returns (all four pass in bringup-min; not run in smartnic-main).
- Integration guide (`doc/integration.rst`) and a FuseSoC core file (`hickory_axi.core`: RTL,
  testbench and driver file sets; lint, test and elaboration targets per configuration).
- Address firewall at every subordinate (`rtl/fw`, `doc/units/firewall.rst`): 16 regions of 4 KB
  pages per subordinate in smartnic-main (4 in bringup-min), each with enable, per-manager read
  and write masks and AxPROT admission; a default action per subordinate; overlapping regions:
  the most restrictive wins. The verdict is judged on the firewall's input register. A denial
  holds only its own manager at that subordinate (a hold mask into the arbiter): W drained,
  DECERR B after the last beat, AxLEN+1 DECERR R beats, an atomic's R beats too, due once that
  manager's older transactions there have responded and merged into B and R while other
  managers' traffic flows. A burst crossing 4 KB is denied. Shadow tables committed per
  subordinate one cycle after the commit request, after an overlap and bad-region check; a
  set-only lock bit and a secure-configuration rule (also for the fault log's pop and clear and
  the interrupt registers); the reset table (allow or deny) is a parameter, allow in both
  configurations.
- Fault log (`rtl/regs/hk_fault_log.v`): one FIFO (16 / 4 records) for the decode errors, the
  4 KB crossings and WLAST faults of every manager node and the denials of every firewall,
  sources served round-robin, with address, direction, manager, manager ID, AxLEN, AxSIZE,
  AxLOCK, AxPROT, AWATOP, cause, the failed permission, the protocol fault, region, subordinate
  and a timestamp; a first-fault register; a saturating lost counter, flag and per-source
  lost-event bitmap; interrupts FAULT and FAULT_OVF.
- The reset net reaches flop reset pins and reset synchronizers only; `make elab` checks it.
- Class-based SystemVerilog testbench in Verilator: AXI manager and subordinate agents on each
  port's own clock and width (random backpressure, latency, out-of-order and interleaved
  responses, error injection, native atomics), an APB agent, a transaction-level reference
  model (memory, per-ID order, exclusives, atomics, register block), a scoreboard with strict
  header checks on unconverted paths and byte-level checks on converted ones, covergroups, and
  bound checkers on every port and unit. Unit testbenches of their own for the width
  converters (`dv/unit/wconv`) and the manager node with its reorder units (`dv/unit/node`).

## Configurations

| | smartnic-main | bringup-min |
|---|---|---|
| Managers / subordinates | 8 / 8 | 2 / 3 |
| Fabric data width | 256 | 64 |
| Address width | 40 | 32 |
| Manager ID width / remap entries | 8 / 16 | 4 / 4 |
| Fabric managers (ports and the debug manager) / fabric ID width at the subordinates | 9 / 9 | 3 / 5 |
| Outstanding reads / writes per manager | 32 / 32 | 4 / 4 |
| Read reorder buffer per manager | 256 beats | 32 beats |
| Manager port widths | M0-M4 256, M5 128, M6 512, M7 64 | 64, 64 |
| Subordinate port widths | S0-S3 512, S4-S6 256, S7 64 | 64, 64, 32 |
| Asynchronous ports | M4 and S6 (625 MHz), S0-S3 (250 MHz) | S1 (625 MHz; tests also 250 MHz) |
| Atomic engine | all but S6 | all |
| Exclusive monitors | 8 at every subordinate | 2 at every subordinate |
| Transactions in flight through a converter | 32 per direction | 8 per direction |

Configuration files: `rtl/include/hk_cfg_smartnic_main.vh`, `rtl/include/hk_cfg_bringup_min.vh`;
file lists `rtl/hk_smartnic_main.f`, `rtl/hk_bringup_min.f`.

## Build and test

The test command (what CI runs, through `.ci/run`):

```
make lint elab formal test
```

- `make lint`: Verilator `-Wall` and slang `-Weverything` on each configuration, Verible lint on
  the RTL and Verible's format check on RTL and testbench. Waivers with reasons in `lint/`.
- `make elab`: Yosys (`read_slang`) reads each configuration and fails on a latch, a
  combinational loop, an undriven or multiply driven net, or a reset net that reaches logic.
- `make test`: the unit testbenches of `dv/unit/` and the top-level tests on fixed seeds, with
  all checkers on, from Verilator's random initial state; closes with "N passed, N failed".
  Tests in `dv/known_failures.txt` are reported and do not fail the target. This is CI's list:
  every test in bringup-min; in smartnic-main (about ten times slower to simulate) the random
  core tests, the targets (latency, throughput, TDMA share, hotspot) and the tests of what only
  smartnic-main has (the asynchronous manager port, its converters, the debug manager and
  snapshot at its widths).
- `make test-full`: the same plus the smartnic-main runs of every other test (the periphery's
  directed tests, the corner cases and the driver tests; `FULL_LIST` in `dv/run_tests.sh`).
- `make coverage` (not part of CI): the same tests with line, branch and covergroup coverage;
  fails below 90 % of the RTL's lines or branches. The requirements' mutant table is not built
  (known issues).
- `make formal`: SymbiYosys proofs (abc pdr) of the round-robin arbiter (3, 4 and 9
  requesters), the AxQOS priority mask, the round-robin pick, the synchronous FIFO (depths 3
  and 4) and the register slice, each with its bound checker read with `-D FORMAL` (the same
  properties the Verilator tests run as concurrent assertions) and a harness that states the
  inputs' contract (`dv/formal`); fails unless every proof passes.
- `make perf` (a benchmark, not part of CI): the requirements' throughput and latency figures
  in smartnic-main, each printed beside its target; fails on a missed target.
- `make synth`: synthesis and static timing before placement of a whole configuration on
  ASAP7 (OpenROAD flow scripts). `make synth-unit SYN_TOP=<module> SYN_PARAMS="..."`: one unit
  alone at 500 MHz.
- `make pnr` (a release check, not part of CI): the stock OpenROAD flow on bringup-min, unit by
  unit from one hierarchical synthesis (`syn/hk_pnr.sh`; `PNR_UNITS` selects units,
  `PNR_JOBS` runs several at once), with the requirements' clocks; the top-level glue (reset
  synchronizers, time counter, register-bus OR) is laid out as one more unit. Each unit's port
  delays are boundary budgets from the whole configuration's timing: the two sides of every
  unit boundary add up to one period, each side counted with a wire allowance, a pin on a
  top-level port takes the port's own delay, hold at a boundary is the receiving side's. Per
  unit the cells, area, routed nets, DRC count, worst setup and hold slack per clock at the slow
  and fast corners and the fabric clock's frequency; then the assembled design is timed
  (`syn/hk_pnr_top.tcl`: every unit's routed netlist and parasitics, the top-level clock tree
  modelled as one that balances the units, the wires between units without delay). Fails on a
  unit that does not finish, a DRC violation, negative slack, a clock without a figure or a
  missing report.
- `make netlist-test` (a release check, not part of CI): bringup-min synthesized, then the
  smoke test `dv/netlist/hk_nl_tb.v` in Icarus from X on the RTL and on the netlist with the
  ASAP7 cell models (traffic through every port, every control output known after reset).

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, OpenROAD flow scripts.

## Measured figures

Every figure below names the target that measured it. `.ci/run` (make lint elab formal test)
on a fresh clone of this state (only documents changed after it) with an empty HOME, 8 cores:
lint, elab and formal passed; "135 passed, 0 failed", 9 known failures, 0 listed runs passing,
"CI: passed in 1234 s". `make test-full` (`FULL=1`, both configurations, 8 jobs, on this
state): 184 runs and 4 unit testbenches, 171 passed, 0 failed, 17 known failures (smartnic-main
77 runs, 66 passed, 11 known, dbg_rw and snap_live their listed time-outs). smartnic-main simulated at 160 to 770 fabric cycles per second,
bringup-min at 460 to 3,600 in the previous state's runs, far below the testbench-speed goal.
`make formal`: 8 proved, 0 not proved, about 20 s (part of CI). The latency and arbitration
tables below are from the previous state's `make test` run (this state adds no register on
those paths, and its `make test` latency run, which judges the synchronous limits, passed); the benchmark table (`make
perf`) is from the previous release; three of its runs and the subordinate node's four were
rerun on the previous state (below). `make netlist-test` on this state's hierarchical netlist of
`make pnr` (`NETLIST=...`, the run of the subordinate nodes): the RTL and the netlist both passed
from X (384 bytes compared, 369 cycles each).

Latency at the fabric clock, no contention, zero-latency subordinates, full slices
(`make test`, test `latency`, which keeps the figures per path class and judges only the
synchronous paths without a converter; the requirements' limits are for synchronous ports):

| Path class | AR (limit 4) | First R beat (limit 3) | AW | First W beat | B | Measured by |
|---|---|---|---|---|---|---|
| Synchronous, fabric width (smartnic-main M0-M3 to S4, S5; bringup-min to S0) | 4 | 3 | 4 | 5 | 4 | `make test` (latency) |
| smartnic-main, width converter at the manager port (M5, M6, M7 to S4, S5; AW and W include the write-burst gate's collection of the burst at M5 and M7) | 4 to 6 (mean 4.67) | 5 to 6 | 8 to 11 | 9 to 12 | 5 to 7 | `make test` (latency) |
| smartnic-main, width converter at the subordinate port (S7) | 6 | 7 | 8 | 10 | 7 | `make test` (latency) |
| smartnic-main, paths with a clock converter (S0-S3, S6, M4) | 7 to 22 | 6 to 13 | | | | `make test` (latency) |
| bringup-min, width converter at S2 (downsizer) | 6 | 5 | 8 | 10 | 7 | `make test` (latency) |
| bringup-min, clock converter at S1 (625 MHz) | 7 | 7 | 7 | 8 | 7 | `make test` (latency) |

At the fabric width the path is: manager-port slice, remapper output register, arbiter into the
firewall's AR register (the atomic engine and the exclusive monitor behind it add none),
subordinate-port slice;
R: subordinate-port slice, the engine's response select and the crossbar into the reorder unit's
input slice, the manager-port slice.

Benchmarks at smartnic-main (`make perf`; every port clocked by `aclk`, the requirements'
"fabric clock throughout", converters in place, zero-wait subordinates, no backpressure,
Modifiable full-width INCR8 bursts; beats per cycle are data handshakes at a subordinate port
in beats of that port's own width; doc/test_plan.rst, "Benchmarks"). Measured with
the PERF list of `dv/run_tests.sh` (`PERF=1 CONFIGS=smartnic_main dv/run_tests.sh`, what
`make perf` runs) on the previous release's tree; perf_one_to_one, perf_all_to_one and perf_latency were rerun on this state with the same figures (the other rows were not rerun); the figures other than the uniform ones were the same
before the write-burst gate went in:

| Figure | Target | Measured | Result |
|---|---|---|---|
| 8 managers to 8 subordinates (m to m), R / W beats per cycle at S0-S3 (512 bits, from 256-bit M0-M3) | at least 0.95 | 0.500 / 0.500 | FAIL |
| same at S4 (256 bits, from M4, through its clock converter) | at least 0.95 | 1.000 / 1.000 | PASS |
| same at S5 (256 bits, from 128-bit M5) | at least 0.95 | 0.500 / 0.500 | FAIL |
| same at S6 (256 bits, from 512-bit M6, through the clock converter of S6) | at least 0.95 | 1.000 / 1.000 | PASS |
| same at S7 (64 bits, from M7) | at least 0.95 | 1.000 / 1.000 | PASS |
| All 8 managers on S4, R / W beats per cycle | at least 0.92 | 1.000 / 1.000 | PASS |
| With trace and all counters enabled (perf_one_to_one_mon: 16 groups enabled, trace in wrap mode admitting every event, counters reconciled afterwards), 8 to 8 at S0-S3 / S4 / S5 / S6 / S7, R and W alike | at least 0.95 | 0.500 / 1.000 / 0.500 / 1.000 / 1.000 | FAIL at S0-S3 and S5, as without monitoring |
| With trace and all counters enabled (perf_all_to_one_mon), all 8 managers on S4, R / W | at least 0.92 | 1.000 / 1.000 | PASS |
| Writes whose AW comes one cycle before its data, the next AW with the previous burst's last W beat, M1 to S4 / M0 to S0 (of S0's beats), W beats per cycle (perf_aw_lead, rerun on this state) | at least 0.95 / 0.500 | 1.000 / 0.500 | PASS |
| The same, M1 cycles with WVALID and not WREADY (perf_aw_lead) | at most 0.05 | 0.000 | PASS |
| The same write shape, 8 managers to 8 subordinates, W at S0-S3 / S4 / S5 / S6 / S7 (perf_aw_lead_one_to_one, this state) | at least 0.95 | 0.500 / 1.000 / 0.500 / 1.000 / 1.000 | FAIL at S0-S3, S5 (listed, as perf_one_to_one) |
| No contention, synchronous fabric-width paths (8), AR / first R cycles, maximum (perf_latency) | at most 4 / 3 | 4 / 3 | PASS |
| Uniform random INCR8, 16 reads and 16 writes in flight per manager, R / W utilisation (mean of seeds 1-3) | (none; 0.6 for reference) | 0.267 / 0.250 (0.282 / 0.249 without the write-burst gate) | report |
| The same over S0-S6 only, R / W utilisation in fabric beats | (none; 0.6 for reference) | 0.492 / 0.374 (0.482 / 0.358 without the gate) | report |

The subordinate node's benchmarks, run on this state (the same PERF list with `TESTS="perf_atomics
perf_spinlock perf_deny_flood perf_atomic_tput"`; S4 answers reads 200 cycles after AR, the
other managers stream INCR8 reads and writes; the ratio is their beats per cycle against the
same run without the disturbing manager):

| Figure | Target | Measured | Result |
|---|---|---|---|
| One manager issuing atomics to its own lines (10% of its requests): the others' beats ratio | at least 0.95 | 0.997 | PASS |
| Two managers spinning on exclusive pairs to one line: the others' beats ratio | at least 0.95 | 1.000 | PASS |
| One manager issuing only denied requests: the others' beats ratio | at least 0.95 | 0.901 | FAIL (listed) |
| Atomics in flight at the subordinate under a stream of atomics to distinct lines | at least 4 | 18 (mean 17.8, max 30) | PASS |

Arbitration at one saturated subordinate of smartnic-main, S4 (`make test`, tests tdma_share and
arb_hotspot; the model predicts each share from the slot table; the W shares from a rerun of
tdma_share on the same state, `dv/run_tests.sh` with `CONFIGS=smartnic_main TESTS=tdma_share`).
Traffic of both tests: every manager streams reads and writes of equal bursts of 8 fabric beats
(beats of its own width, Modifiable, packed by its converter) to S4; in tdma_share S4 takes 2
reads and 2 writes at a time, in arb_hotspot it is a zero-wait subordinate without a limit.
Equal bursts are the arbiter page's condition (c); the requirement's traffic (INCR8 of each
manager's own width, 2 to 16 fabric beats) is not measured by a test, and the arbiter page
("Share under saturation") gives slots of at least 188 cycles for it.

| Figure | Target | Measured | Result |
|---|---|---|---|
| Share of the R / W beats of a manager holding 25% of the frame's slots (7 of 28 slots of 8 cycles, tdma_share) | 25% +- 2% | 23.43% / 26.21% | PASS |
| The other managers of that table (3 of 28 slots each), R / W | the model's 10.71% +- 2 | 4.64% to 13.93% / 7.14% to 11.93% | FAIL (listed) |
| All 8 managers on S4 with TDMA (one reserved slot of 8 cycles per manager, as many unreserved) and AxQOS priority on, R / W beats per cycle (arb_hotspot) | at least 0.92 | 0.910 / 1.000 | FAIL (listed; 0.942 before the cycle-clocked frame) |

Unit testbenches (`make test`): the width converters move one narrow beat per cycle on W and R
at every ratio (upsizer 64, 128, 256 and 32 to wider; downsizer 512, 256, 64 to narrower); the
read reorder buffer drains stored reads at 1.000 beat per cycle with one RAM write and one RAM
read in every cycle of the drain window, in both configurations.

Synthesis on ASAP7 before placement, slow corner (WC), 500 MHz, data pins only, maximum input
and output delays of 30% of the period, minimum 0:

| Design | Cells | Worst reg-to-reg slack | Failing endpoints | Measured by |
|---|---|---|---|---|
| bringup-min, whole, this state (worst over every path group with clock uncertainty; reg2reg from the time counter into the snapshot's epoch register, whose RTL is unchanged (the previous state's worst, +99.1 ps, was in the performance monitor); in2reg +158.4 ps, reg2out +439.7 ps, no input-to-output path; 38,175 um2; hold with minimum port delays of 0, before placement and hold buffers: reg2reg +10.8 ps, reg2out +18.5 ps, in2reg -21.2 ps at 1,367 endpoints, repaired by the layout) | 255,652 | +8.2 ps | 0 | `make synth SYN_CFG=bringup_min` |
| bringup-min, whole, the previous release (in2out -41.6 ps through the QoS gate) | 315,562 | +161.6 ps | 3 | `make synth SYN_CFG=bringup_min` |
| hk_sub_node, smartnic-main (budget 70,000; in2reg +160.3 ps, reg2out +421.8 ps, no input-to-output path; the tracker's read full flag +405.8 ps) | 78,512 | +177.7 ps | 0 | `make synth-unit` |
| hk_sub_node, bringup-min (budget 30,000 for the three nodes; in2reg +461.6 ps, reg2out +713.1 ps, no input-to-output path; the tracker's read full flag +571.1 ps) | 32,115 | +466.8 ps | 0 | `make synth-unit` |
| hk_mgr_node, bringup-min, 1 fakeregfile_64x64 (budget 8,000; 20,336 before the reorder buffer's RAM; the W buffer's share 1,721) | 11,038 | +889.7 ps | 0 | `make synth-unit` (rule tables as parameter defaults of a copy) |
| hk_mgr_node, smartnic-main M0, 16 fakeregfile_64x64 (budget 20,000; 41,472 and 20 tiles before the reorder buffer's RAM; the W buffer's share 5,510) | 50,633 | +71.6 ps (read reorder buffer path, manager port page, "W buffer") | 0 | `make synth-unit` (as above) |
| hk_perf, bringup-min, 2 fakeregfile_64x64 (budget 10,000; 55,706 before) | 22,400 | +714.5 ps | 0 | `make synth-unit` |
| hk_perf, smartnic-main, 4 fakeregfile_64x64 (budget about 40,000; state before the bank's saturation gate) | 88,699 | +563.9 ps | 0 | `make synth-unit` |
| hk_trace, bringup-min, 4 fakeram7_128x64, previous state (budget 8,000; 16,020 before) | 7,945 | +944.2 ps | 0 | `make synth-unit` |
| hk_trace, smartnic-main, 8 fakeram7_128x64, previous state (60,613 before) | 29,016 | +750.5 ps | 0 | `make synth-unit` |
| hk_snap, bringup-min (smartnic-main not measured: its 72-bit parameters do not pass through `SYN_PARAMS`) | 13,237 | +1037.4 ps | 0 | `make synth-unit` |
| hk_axi_downsizer 512 to 256, 32 in flight, 8 fakeregfile_64x64 (105,804 before), this state | 43,258 | +794.1 ps | 0 | `make synth-unit` |
| hk_axi_upsizer 256 to 512, 32 in flight, this state | 34,376 | +1038.2 ps | 0 | `make synth-unit` |
| hk_sub_arb, smartnic-main (in to out -125.3 ps under the unit SDC's port delays; met inside the whole bringup-min) | 2,530 | +862.7 ps | 104 | `make synth-unit` |
| hk_arb_slot, smartnic-main (the frame of one port) | 2,287 | +1282.4 ps | 0 | `make synth-unit` |
| hk_qos, smartnic-main (this state: in2reg +244.5 ps, in to out +109.3 ps) | 8,527 | +680.2 ps | 0 | `make synth-unit` |
| hk_trace, bringup-min (this state, 4 fakeram7_128x64; budget 8,000) | 8,048 | +974.7 ps | 0 | `make synth-unit` |
| hk_excl_mon, smartnic-main (budget 12,000; in2reg +385.7 ps, reg2out +364.9 ps, in to out +160.6 ps under the unit's own port delays) | 15,321 | +830.5 ps | 0 | `make synth-unit` |
| hk_atomic_eng, smartnic-main (budget 25,000; in2reg +210.0 ps, reg2out +418.3 ps, in to out -225.1 ps under the unit's own port delays: s_ar payload to s_ar_ready, met inside the node) | 24,759 | +714.1 ps | 4 | `make synth-unit` |
| hk_sub_track, smartnic-main, all 12 query vectors (budget 12,000; in2reg +200.1 ps, reg2out +530.8 ps, query in to out -286.3 ps under the unit's own port delays, met inside the node) | 22,677 | +670.0 ps | 228 | `make synth-unit` |
| Not remeasured in this state: hk_fw (19,067), hk_dbg_mgr smartnic-main (54,621) | | | | earlier `make synth-unit` |

The `make synth-unit` parameter sets are those of the smartnic-main instances (the unit pages
name them); `make synth` of the whole smartnic-main did not complete (see the known issues).

Layout, bringup-min unit by unit (`make pnr`, run as `PNR_UNITS=...` runs, stock OpenROAD
flow on ASAP7, boundary budgets from the whole configuration's timing; worst slack of the final
database with its parasitics; cells after layout, buffers included). The three subordinate
nodes, which contain the tracker, the atomic engine and the exclusive monitor, are of this
state: one `make pnr` run on a clean checkout of the committed RTL, from a new synthesis of the
whole configuration and its budgets, with `PNR_UNITS="hk_u_hk_sub_node_0 hk_u_hk_sub_node_2
hk_u_hk_sub_node_4"` one after another on 8 threads (61 to 72 minutes each, on cores shared with
other runs, and a peak of 12.9 GB each). The other
units' rows are the previous state's run (their RTL is unchanged since). `make pnr` as a whole
has not passed: 5 of its 26 units (25 and the glue) have not been laid out, so the assembled
design was not timed (see the known issues, which also say how these runs were made).

| Unit | Cells | DRC | Setup WC / BC | Hold WC / BC | Fabric clock | Result |
|---|---|---|---|---|---|---|
| APB converter (hk_apb_cdc) | 986 | 0 | +242.4, +5153.0 (pclk) / +295.6, +5346.5 (pclk) ps | +59.7 (pclk), +57.6 / +17.8 (pclk), +22.0 ps | 569 MHz | PASS |
| fault log (hk_fault_log_regs) | 7,234 | 0 | +353.3 / +449.3 ps | +31.7 / +18.8 ps | 607 MHz | PASS |
| M0/M1 converter (hk_mgr_conv, one unit for both) | 87 | 0 | +147.3 / +147.3 ps | +24.1 / +24.1 ps | 540 MHz | PASS |
| debug manager node (hk_mgr_node) | 9,233 | 0 | +64.8 / +198.7 ps | +48.5 / +14.9 ps | 517 MHz | PASS |
| M1 manager node (hk_mgr_node) | 12,134 | 0 | +40.0 / +178.5 ps | +48.4 / +16.7 ps | 510 MHz | PASS |
| M0 latency unit (hk_perf_lat) | 3,351 | 0 | +37.3 / +118.5 ps | +48.2 / +17.6 ps | 510 MHz | PASS |
| M1 latency unit (hk_perf_lat) | 3,362 | 0 | +33.9 / +100.6 ps | +56.0 / +19.7 ps | 509 MHz | PASS |
| M0 QoS regulator (hk_qos) | 8,943 | 0 | +66.1 / +175.6 ps | +39.6 / +20.4 ps | 517 MHz | PASS |
| M1 QoS regulator (hk_qos) | 9,105 | 0 | +23.1 / +83.0 ps | +35.7 / +20.5 ps | 506 MHz | PASS |
| QoS registers (hk_qos_regs) | 5,626 | 0 | +62.7 / +145.3 ps | +37.5 / +27.2 ps | 516 MHz | PASS |
| register block (hk_regs) | 4,042 | 0 | +71.0 / +156.1 ps | +36.8 / +20.3 ps | 518 MHz | PASS |
| S0 converter (hk_sub_conv, wires) | 9 | 0 | +654.9 / +654.9 ps | +15.0 / +15.0 ps | 743 MHz | PASS |
| S1 clock converter (hk_sub_conv, 625 MHz port) | 14,396 | 0 | +355.8 (port), +253.8 / +701.3 (port), +326.5 ps | +61.6 (port), +50.4 / +17.9 (port), +12.6 ps | 573 MHz | PASS |
| S2 downsizer (hk_sub_conv, synchronous) | 13,135 | 0 | +349.5 / +659.0 ps | +65.1 / +15.3 ps | 606 MHz | PASS |
| S0 subordinate node (hk_sub_node, this state) | 32,181 | 0 | +15.6 / +152.0 ps | +31.3 / +16.1 ps | 504 MHz | PASS |
| S1 subordinate node (hk_sub_node, this state) | 31,784 | 0 | +25.5 / +139.8 ps | +36.0 / +19.1 ps | 506 MHz | PASS |
| S2 subordinate node (hk_sub_node, this state) | 32,278 | 0 | +27.4 / +133.8 ps | +39.0 / +18.4 ps | 507 MHz | PASS |
| trace (hk_trace) | 9,164 | 0 | +12.4 / +268.9 ps | +34.0 / +13.3 ps | 503 MHz | PASS |
| request crossbar (hk_xbar_req) | 8,141 | 0 | +6.9 / +110.3 ps | +39.1 / +19.1 ps | 502 MHz | PASS |
| response crossbar (hk_xbar_resp) | 1,621 | 0 | +49.7 / +146.9 ps | +51.2 / +18.6 ps | 513 MHz | PASS |
| top-level glue (hk_u_glue) | 613 | 0 | +2.2, +7737.3 (pclk), +1341.0 (port) / +40.2, +7828.9 (pclk), +1430.3 (port) ps | +69.5, +73.6 (pclk), +70.3 (port) / +18.6, +23.2 (pclk), +22.0 (port) ps | 501 MHz | PASS |

## Known issues

The known-issues list is `doc/known_issues.rst`: every feature not built, target missed,
limitation and check not run, with its reason. Failing tests are listed, each with the
signature its failure must show, in `dv/known_failures.txt`, which `make test` reports without
failing.

## Repository layout

- `rtl/`: `include/` (AXI encodings, fabric payload packing, configurations), `common/` (register
  slice, FIFOs, arbiter, synchronizers, RAM wrappers and their ASAP7 mappings), `mgr/`,
  `decode/`, `remap/`, `rob/`, `arb/`, `xbar/`, `sub/`, `wconv/`, `cdc/`, `excl/`, `atomic/`,
  `regs/`, `dbg/`, `top/`; `.f` file lists.
- `dv/`: `agents/` (AXI, APB), `model/`, `sb/`, `cov/`, `env/`, `tests/`, `tb/`, `assertions/`,
  `unit/` (unit testbenches), `models/` (simulation models of the ASAP7 RAM macros),
  `run_tests.sh`, `known_failures.txt`.
- `doc/`: specification. `syn/`: flow settings and SDC. `lint/`: waivers and the elaboration
  checks. `sw/`: register header and driver.
