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
  by the error responder with DECERR and a record, never forwarded (manager port page).
- Reorder buffers: a read reorder buffer per manager (one 1R1W RAM of 256 or 32 fabric beats
  behind the RAM wrapper, 20 `fakeregfile_64x64` tiles on ASAP7 in smartnic-main), space
  allocated at AR issue for the whole burst, data that arrives in order past the RAM, one write
  and one read per cycle; a write-response reorder table. A reused ID aimed at another
  subordinate waits only for reorder space.
- Subordinate node without port-wide stalls (subordinate node page): one in-flight tracker per
  subordinate (32 reads and 32 writes, 8 and 8 in bringup-min) records every transaction below
  the node's units with its fabric ID and 64-byte-line range, and the atomic engine and the
  exclusive monitor wait only for the older transactions that overlap a request; the
  firewall's only register is the node's one AW/AR register.
- Atomics: AtomicStore, AtomicLoad (all eight operations, both endiannesses), AtomicSwap and
  AtomicCompare, accounted in the read and write paths (fabric ID write-table bit); executed by
  the atomic engine at subordinates without native atomics (4 atomics in flight in
  smartnic-main, 2 in bringup-min, each with its own address-range lock and tracker snapshot,
  one pipelined ALU; a read held by a lock is parked so that later reads pass it), passed
  through at the one with (smartnic-main S6).
- Exclusive accesses: an exclusive monitor at every subordinate with exclusive support (8 or 2
  monitors): an exclusive read waits in a park buffer only for the older writes that overlap
  it, no AW waits for it; EXOKAY on success; a failing exclusive write is not forwarded (W
  drained, OKAY answered by the monitor in per-ID order); monitors cleared by overlapping
  writes, including each piece of a split write and the atomic engine's writes; replacement
  protection and a liveness rule among competing pairs; a monitor-cleared event per manager
  (``top_excl_evt_o``). smartnic-main S6 (PCIe outbound) has no exclusive support: exclusives
  there get OKAY.
- Width converters (upsizer and downsizer, ratios 2 to 16): INCR, WRAP, FIXED, narrow and
  unaligned transfers, packing where modifiable, burst splitting and response merging, several
  transactions in flight, one narrow beat per cycle. Behind the upsizer of a manager port
  narrower than the fabric, a write-burst gate passes an AW on only with its burst's W data
  collected (or its 8-beat buffer full), so a granted narrow manager never stalls a
  subordinate's W channel.
- Clock converters on every asynchronous port: gray-coded asynchronous FIFOs on all five
  channels, and one-sided port reset (the transactions in flight complete on the fabric side
  with error responses; the port resumes after its reset). The APB4 register port crosses from
  `pclk` to the fabric clock through `hk_apb_cdc`.
- Request crossbar with per-subordinate AW and AR two-level arbitration with grant hold: TDMA
  slot tables (64 slots in smartnic-main, 16 in bringup-min) charged in data beats, swapped in
  from shadow registers at a frame boundary without draining traffic; AxQOS priority,
  round-robin within a priority and a send limit per manager; programmed through the register
  block (reset: TDMA off, AxQOS priority off, plain round-robin). W data follows AW grant order
  through a W-order FIFO per subordinate. Response crossbar with per-manager B/R arbitration,
  R interleaved by ID.
- QoS regulator per manager (`rtl/qos`, between the port conversion and the manager node, no
  added cycle): token buckets on bytes and on transactions for reads and for writes (8.16
  fixed-point rates, depths up to 1 MiB and 255 transactions, a request dearer than the depth
  goes from a full bucket and leaves a debt), run-time outstanding limits for reads and
  writes, a latency target per direction measured by Little's law over windows of 2^4 to 2^16
  cycles with a moving average, AxQOS elevation between programmed minimum and maximum levels
  with release, an AxQOS override, stall-cause and elevation events and the HK_IRQ_QOS
  interrupt event; programmed through its register-bus block at 0x0800 (reset: no regulation).
- Performance monitor (`rtl/perf`, doc/units/perf.rst): 16 counter groups in smartnic-main, 4 in
  bringup-min, each bound at run time to a manager or subordinate port and a direction, with an
  ID, AxQOS or address filter; per group the cycle accounting of idle, arbitration and transfer
  time (they add up to the counted cycles), transactions and their beats, stall cycles by cause
  (valid without ready on the address and the data channel, lost arbitration, W-order wait,
  ID-remapper stall, reorder-space stall, regulator stall, firewall drain), TDMA slot use, and
  a latency histogram of 8 bins with underflow and overflow bins, minimum, maximum, 48-bit sum
  and count; global run, stop and freeze, a snapshot of all groups at one cycle, clear,
  counter loads, wrap or saturate with overflow flags and the HK_IRQ_PERF interrupt; on the
  register bus at 0x2000-0x30FF. Observation only: no signal of it reaches the fabric.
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
  `doc/units/snapshot.rst`): a register command copies, in one cycle, every fabric manager's
  read and write ID-remapper tables (entry valid, manager ID, destination, count), the
  remappers' totals, the read reorder buffer's allocated beats and the write-response table's
  held B count, and the age of the oldest outstanding read and write per manager (exact ages
  from per-tag acceptance times and a pipelined tree, at most 4 cycles of lag); software reads
  the copy at 0x4000-0x7FFF while traffic goes on. Tests `snap_hung` (a subordinate that holds
  its responses) and `snap_live`, and `drv_snap` through the driver.
- Transaction trace (`rtl/trace`, `doc/units/trace.rst`): a filter (manager mask, subordinate
  mask and decode errors, direction, request/response classes, address window, ID match and
  mask, error responses only) selects requests at the request crossbar's inputs, decode-error
  requests and B / last-R handshakes at the manager nodes; each becomes a 128-bit packet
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
  regulators, counter binding, snapshot and read, trace filter, start, stop and dump,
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
make lint elab test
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
- `make coverage`: the same tests with line, branch and covergroup coverage.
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

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, OpenROAD flow scripts.

## Measured figures

Every figure below names the target that measured it. `.ci/run` (make lint elab test) on a
fresh clone of main with an empty HOME, on 6 cores (`taskset -c 2-7`, while a 2-core run used
the other two): "101 passed, 0 failed" (97 top-level runs and 4 unit testbenches), 0 known
failures, "CI: passed in 1021 s" (build 447 s, the runs 790 s). On 2 cores (`taskset -c 0,1`):
"101 passed, 0 failed", "CI: passed in 2177 s" (build 1006 s). `make test-full` (CI's list plus the smartnic-main runs of the other
tests) on the tree before its last fixes, 7 jobs: 129 passed, 3 failed: arb_badprog in smartnic-main
(fixed afterwards: the share model and the write-burst gate, passing in its own run) and the
two time-outs listed in `dv/known_failures.txt` (dbg_rw, snap_live in smartnic-main).

Latency at the fabric clock, no contention, zero-latency subordinates, full slices
(`make test`, test `latency`, which keeps the figures per path class and judges only the
synchronous paths without a converter; the requirements' limits are for synchronous ports):

| Path class | AR (limit 4) | First R beat (limit 3) | AW | First W beat | B | Measured by |
|---|---|---|---|---|---|---|
| Synchronous, fabric width (smartnic-main M0-M3 to S4, S5; bringup-min to S0) | 4 | 3 | 5 | 6 | 4 | `make test` (latency) |
| smartnic-main, width converter at the manager port (M5, M6, M7 to S4, S5; AW and W include the write-burst gate's collection of the burst at M5 and M7) | 6 to 8 | 6 to 7 | 9 to 13 | 10 to 14 | | `make test` (latency) |
| smartnic-main, width converter at the subordinate port (S7) | 8 | 9 | | | | `make test` (latency) |
| smartnic-main, paths with a clock converter (S0-S3, S6, M4) | 6 to 22 | 6 to 16 | | | | `make test` (latency) |
| bringup-min, width converter at S2 (downsizer) | 8 | 7 | | | | `make test` (latency) |
| bringup-min, clock converter at S1 (625 MHz) | 7 | 6 to 7 | 8 | 9 | 7 to 8 | `make test` (latency) |

At the fabric width the path is: manager-port slice, remapper output register, arbiter into the
atomic engine's AR register (the exclusive monitor behind it adds none), subordinate-port slice;
R: subordinate-port slice, the engine's response select and the crossbar into the reorder unit's
input slice, the manager-port slice.

Benchmarks at smartnic-main (`make perf`; every port clocked by `aclk`, the requirements'
"fabric clock throughout", converters in place, zero-wait subordinates, no backpressure,
Modifiable full-width INCR8 bursts; beats per cycle are data handshakes at a subordinate port
in beats of that port's own width; doc/test_plan.rst, "Benchmarks"). Measured with
the PERF list of `dv/run_tests.sh` (`PERF=1 CONFIGS=smartnic_main dv/run_tests.sh`, what
`make perf` runs) on the final tree; the figures other than the uniform ones were the same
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
| No contention, synchronous fabric-width paths (8), AR / first R cycles, maximum (perf_latency) | at most 4 / 3 | 4 / 3 | PASS |
| Uniform random INCR8, 16 reads and 16 writes in flight per manager, R / W utilisation (mean of seeds 1-3) | (none; 0.6 for reference) | 0.267 / 0.250 (0.282 / 0.249 without the write-burst gate) | report |
| The same over S0-S6 only, R / W utilisation in fabric beats | (none; 0.6 for reference) | 0.492 / 0.374 (0.482 / 0.358 without the gate) | report |

Arbitration at one saturated subordinate of smartnic-main (`make test`, tests tdma_share and
arb_hotspot; the model predicts each share from the slot table):

| Figure | Target | Measured | Result |
|---|---|---|---|
| Share of the beats of a manager holding 25% of the frame's slots, over 50 frames | 25% +- 2% | 25.00% | PASS |
| Other tables (one owner, equal split, a manager without a slot) | the model's shares | equal to the model's | PASS |
| All 8 managers on one subordinate with TDMA and AxQOS priority on, R / W beats per cycle | at least 0.92 | 0.942 / 1.000 | PASS |
| The same traffic with the reset settings (plain round-robin), R / W | (none) | 0.942 / 1.000 | report |

Unit testbenches (`make test`): the width converters move one narrow beat per cycle on W and R
at every ratio (upsizer 64, 128, 256 and 32 to wider; downsizer 512, 256, 64 to narrower); the
read reorder buffer drains stored reads at 1.000 beat per cycle with one RAM write and one RAM
read in every cycle of the drain window, in both configurations.

Synthesis on ASAP7 before placement, slow corner (WC), 500 MHz, data pins only, input and
output delays of 30% of the period:

| Design | Cells | Worst reg-to-reg slack | Failing endpoints | Measured by |
|---|---|---|---|---|
| bringup-min, whole (both corners) | 131,157 | +1204 ps | 0 | `make synth SYN_CFG=bringup_min` |
| hk_mgr_node, smartnic-main (20 fakeregfile_64x64) | 36,530 | +529 ps | 0 | `make synth-unit` |
| hk_axi_downsizer 512 to 256, 32 in flight | 105,804 | +1069 ps | 0 | `make synth-unit` |
| hk_axi_upsizer 256 to 512, 32 in flight | 34,125 | +1183 ps | 0 | `make synth-unit` |
| hk_atomic_eng, smartnic-main | 58,464 | +833 ps | 0 | `make synth-unit` |
| hk_excl_mon, 8 monitors, smartnic-main | 12,800 | +1298 ps | 0 | `make synth-unit` |
| hk_qos (one manager's regulator), smartnic-main | 6,686 | +681 ps | 0 | `make synth-unit` |
| hk_trace, smartnic-main (8 fakeram7_128x64, 512 x 128) | 60,613 | +1212 ps | 0 | `make synth-unit` |
| hk_dbg_mgr, smartnic-main (`ADDR_W` 40, `DATA_W` 256) | 54,621 | +1271 ps | 0 | `make synth-unit` |
| hk_fw, 16 regions, smartnic-main (in to out +155 ps: 645 ps from the request to `m_ar_valid_o`) | 13,847 | +1119 ps | 0 | `make synth-unit` |
| hk_snap_age, 32 tags (one per manager node and direction: 18 in smartnic-main) | 12,193 | +943 ps | 0 | `make synth-unit` |
| hk_snap, smartnic-main (9 fabric managers, 18 hk_snap_age) | 217,216 | +757 ps | 0 | the flow of `make synth-unit` on a wrapper that sets its vector parameters (not in the repository) |

The `make synth-unit` parameter sets are those of the smartnic-main instances (the unit pages
name them); `make synth` of the whole smartnic-main did not complete (see the known issues).

## Known issues

Each line is a feature not built, a target missed, a limitation or a check not run, with its
reason. Failing tests are also listed, with their reasons, in `dv/known_failures.txt`, which
`make test` reports without failing.

Failing tests (all in `dv/known_failures.txt`): the missed benchmark figure perf_one_to_one_mon
(below, "Targets missed"), and in `make test-full` only, dbg_rw and snap_live in smartnic-main:
their length (every subordinate and burst case with background traffic, up to 3,000,000
cycles) runs past the runner's 900 s time-out at smartnic-main's simulation speed, with 3.5 to
3.7 GB of memory when stopped (not analysed; both pass in bringup-min, seeds 1 and 2).
The failures of the last release's merged tree were analysed and fixed, each in the testbench (the design was right by its specification):
exatom_rand (the hazard-lock rule judged a subordinate-side upsized piece instead of the fabric
request), port_reset_mgr (the firewall scoreboard did not know the requests a manager-port reset
answers inside the clock converter), perf_overflow (the model paired one interrupt pulse with
several flag rises; the freeze phases' counter loads), qos_rate (the premise check's view of the
fractional refill start), qos_elevate (the register model's QOS bit with the fault log present)
and trace_stop (the model's stop-when-full fill, the decoder's marker bound).

Features not built yet:
- Status outputs without a reader: the clock converters' port-down and outstanding counts, the
  manager nodes' idle flags, the arbiters' slot events (read by the performance monitor through
  its own exports), the regulators' elevation levels.

Targets missed (the requirements' figures; best figures measured):
- Slot share of the narrow, write-gated managers M5 and M7 on W with slots longer than they
  can collect in (`make test-full`, arb_badprog slot256 in smartnic-main: 9.38 % and 8.79 %
  against 12.5 % +- 2 %; the cause is under "Limitations", write-burst gate). The share of a
  manager holding 25 % of the slots is met (`make test`, tdma_share: 25.00 %).
- CI's ten minutes: `.ci/run` 1021 s on 6 cores, 2177 s on 2 cores (see "Measured figures" and
  the suite-time line under "Checks not run").
- 8 managers to 8 distinct subordinates, at least 0.95 beats per cycle at each subordinate
  port (`make perf`), also with trace and all counters enabled (perf_one_to_one_mon, the same
  figures): met at S4, S6 and S7 (1.000). At S0-S3 (512-bit, fed by 256-bit managers) and S5
  (256-bit, fed by the 128-bit M5) every path runs at its narrowest bus, 0.500 beats of the
  subordinate's width per cycle, with all ports on the fabric clock as the benchmark runs
  them.
- Latency on synchronous ports with a width converter (`make test`, latency): AR 6 to 8 and
  the first R beat 6 to 9 cycles (limits 4 and 3; best figures AR 6, R 6 through a manager-side
  upsizer). The converters' registered stages (2 to 4
  cycles per direction) and, on the subordinate side, the atomic engine add up; synchronous
  ports at the fabric width meet both limits (AR 4, R 3).
- The whole smartnic-main design was not synthesized: `make synth` was killed for lack of
  memory twice on the shared machine (peak 5.5 GB the first time; the second run reached ABC's
  technology mapping after 73 minutes, with a peak of 6.1 GB for Yosys and 1.5 GB for ABC,
  while parallel testbench builds filled the machine's 23 GB). Its units
  were timed alone (`make synth-unit`, table above); the combined paths between units, and the
  arbiter's request-to-grant path inside the request crossbar (about 860 ps, 57 ps over the
  unit budget of `make synth-unit` on `hk_sub_arb`), are not timed end to end. `make pnr` does
  not exist yet; bringup-min has 131,157 cells, past the 40,000 at which the layout must go
  unit by unit.

Limitations:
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
- Firewall: a request is judged on the 4 KB page of its start address; a burst that crosses a
  4 KB boundary (illegal AXI, not rejected at the manager port) is judged by its first page.
  After a denial the channel at that subordinate takes no request until the older transactions
  of its kind there have responded and the denial has been answered (a throughput cost after a
  fault only). A commit takes effect in a cycle without a request waiting at either checker
  input, so a subordinate that stops taking requests also holds a commit back. The checker's
  comparators are in series with the arbiter's grant in one cycle; `make synth-unit` timed the
  checker alone (645 ps from its input to `m_ar_valid_o`), the path from the remapper's register
  through the arbiter and the checker into the next unit's register is not timed end to end. The
  drain events feed the performance monitor; the deny pulses have no reader (the fault log
  takes the denials' records).
- Fault log: one record per cycle; of simultaneous events all but the lowest-indexed are
  counted as lost (FLOG_LOST), not logged.
- Atomic engine: one atomic at a time; an atomic waits until every older transaction through
  the engine has completed, not only the overlapping ones; a request held by the hazard lock
  also holds the later non-overlapping requests of its channel. 58,464 cells per instance in
  smartnic-main (seven instances), most of them in per-fabric-ID counters.
- Exclusive monitor: an exclusive read waits until no read or write is in flight below the
  monitor and holds the AW channel meanwhile; one exclusive read and one exclusive write are
  tracked at a time. Every subordinate gets the fabric's monitor, also those with a monitor of
  their own: the remapper gives the read and the write of an exclusive pair different fabric
  IDs, which a subordinate's own monitor would pair by ID (architecture specification,
  "Configurations"); accesses that reach a subordinate by another path are not seen.
- Clock converter: the outstanding tables free an entry only when the oldest entry passes it,
  so an out-of-order subordinate can hold new requests back with fewer than 32 in flight;
  requests still in the FIFOs when a port resets are answered with SLVERR even if the
  subordinate had completed them; WLAST towards the fabric comes from the beat count.
- Write-burst gate (behind the upsizers of M5 and M7 in smartnic-main): a write's AW reaches
  the fabric only after its burst's W data is collected (up to 32 cycles for 8 fabric beats
  from the 64-bit port); a burst of more than 8 fabric beats passes on a full buffer and can
  still make a subordinate's W channel wait for the rest of its data. Slot shares: a gated
  manager requests only while it holds a collected burst, and the arbiter gives the beats of
  its slot that it does not request to the second level, so the requirements' slot-share
  target (25 % of the slots, 25 % +- 2 % of the beats) is missed on W by a gated manager whose
  slot is longer than it can collect while the slot lasts: `arb_badprog` slot256 (one 256-beat
  slot per manager, 12.5 % each) measured M5 9.38 % and M7 8.79 % of the W beats (the test
  checks them between the supply-limited least share and 12.5 %, see the test plan); with the
  slots of one or two bursts of `tdma_share` and `tdma_swap` their shares are exact.
- Width converters: unpacked traffic (non-modifiable, FIXED, exclusive) uses 1/RATIO of the
  wide bus; the upsizer's packed write register carries earlier data on strobe-low lanes; the
  downsizer keeps one wide beat register per slot (16 Kbit of flops on manager 6).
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
- Native exclusives of a subordinate are never used (see the exclusive monitor line).

Checks not run or not complete:
- FuseSoC (2.4.7, with edalize 0.6.8, from PyPI into a virtual environment; not used by CI):
  `fusesoc core-info` reads `hickory_axi.core`; the targets `lint_bringup_min`,
  `elab_bringup_min` and `test_bringup_min` (tests smoke and drv_snap, seed 1, one run each)
  ran and passed; the smartnic-main targets were not run. The core file repeats the file
  lists of `rtl/hk_rtl.f` and `dv/tb/hk_tb_<cfg>.f`, and no check keeps them in step.
- The units of this release were tested on their own branches, then together on the merged
  tree (`make test-full` equivalent, both configurations, and `.ci/run` on a fresh clone); the
  share tests were rerun after the last arbitration-model fix in smartnic-main only, by their
  own run, not in a full run of the final tree. No new unit was synthesized with the rest.
- CI (`make test`) runs the periphery's directed tests, the corner cases and the driver tests
  in bringup-min only; their smartnic-main runs are in `make test-full` (run for this state
  before landing, see "Measured figures"). The long periphery tests (reg_map, perf_count,
  perf_snapshot, perf_overflow, trace_wrap, trace_stop, trace_burst, trace_trigger, fw_rand,
  fw_default, perf_thr) run in bringup-min only, also in `make test-full`: in smartnic-main they
  take minutes each, so smartnic-main's own register map (its arrays of 8 subordinates and 16
  groups) is checked by reg_map only when run by hand (`TESTS=reg_map CONFIGS=smartnic_main`).
- `make perf` ran on the tree with the monitor, trace, regulators and firewall in, as the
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
- `make synth-unit` of hk_perf at smartnic-main parameters was not run (bringup-min
  parameters: 59,110 cells, +555 ps); the firewall's comparators, the trace's capture enables
  and the monitor's first stage all load the arbiter's grant path, which is not timed end to
  end (see the synthesis line under "Targets missed").
- Coverage thresholds, formal proofs and the mutant table are not run (they join CI once every
  unit runs at the top level); `make coverage` was not rerun for this state, so no coverage
  figure is quoted.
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
  (`dv/tb/hk_w_order_obs.sv`). None of these checks has been shown failing on a planted fault
  yet: the faults (an empty test body, a decoder mask error, a remapper limit one too high, B
  codes shifted by one response, unweighted lengths, a W-order FIFO full one entry early, a
  wrong rule in the configuration include) were not run.
- Suite time: the aim of ten minutes is missed. `.ci/run` took 1021 s on 6 cores and 2177 s
  on 2 cores (see "Measured figures"), although CI's list now runs the periphery's directed
  tests in bringup-min only (`make test-full` has the rest). The two Verilator builds take about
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
  clocking block (`dv/agents/apb/hk_apb_master.sv`).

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
