// Hickory-AXI test trace_burst: loss and markers under bursts of events (trace page, "Queues,
// merge and loss"), against the trace model:
// - one source at up to one event per cycle (manager 0's read responses only, single-beat
//   reads to zero-latency subordinates): every stage moves one packet per cycle, so nothing may
//   be lost (TRACE_LOST = 0, every admitted event in the ring);
// - every source of every manager busy (single-beat reads and writes from every manager at full
//   rate, every event admitted): more events per cycle than the ring takes, so packets are
//   dropped: the decoder checks that every dropped event is counted once in TRACE_LOST, that
//   the markers' counts add up to TRACE_LOST, each marker's count against the drops before it,
//   and every written packet against its event. The test fails when the burst drops nothing.
// Each phase stays below the ring's size, so nothing is overwritten.
class hk_test_trace_burst extends hk_test_mon_base;
  function new();
    super.new("trace_burst");
    max_cycles = 400_000;
    // Minima from the body: 3/4 ENTRIES single reads of manager 0, all of them kept (its read
    // responses only); then 9/20 ENTRIES single transactions over the managers, half of them
    // reads (some packets dropped by the burst).
    min_rd = 64'(hk_perf_map::trace_entries() * 3 / 4);
    min_wr = 64'(hk_perf_map::trace_entries() * 9 / 20 / 4);
    min_beats = min_rd + min_wr;
    min_trace_pkts = 64'(hk_perf_map::trace_entries() * 3 / 4);
    min_trace_routed = 64'(hk_perf_map::trace_entries() / 20);
  endfunction

  task single_reads(int unsigned m, int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      hk_axi_txn t;
      t = incr_txn(m, 1'b0, rand_addr_in_sub($urandom % hk_dv_cfg::num_sub), 1, 16'(i % 4));
      t.addr = (t.addr >> t.size) << t.size;
      env.send(t);
    end
  endtask

  task single_mixed(int unsigned m, int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      hk_axi_txn t;
      t = incr_txn(m, chance(50), rand_addr_in_sub($urandom % hk_dv_cfg::num_sub), 1, 16'(i % 4));
      t.addr = (t.addr >> t.size) << t.size;
      if (t.is_write) fill_wdata(t, 100);
      env.send(t);
    end
  endtask

  task phase_start(bit [5:0] ctrl, bit [7:0] mgr_mask);
    pe.trace_cmd(hk_perf_map::TCMD_STOP);
    pe.trace_wait_idle();
    pe.trace_cmd(hk_perf_map::TCMD_CLEAR);
    pe.wr_ok(hk_perf_map::TRACE_CTRL, 32'd0);
    pe.trace_filter(ctrl, mgr_mask, 9'h1FF, 8'd0, 8'd0);
    pe.trace_cmd(hk_perf_map::TCMD_START);
  endtask

  virtual task body();
    int unsigned n;
    env.profile_quiet();
    // One source: manager 0's read responses.
    phase_start(6'b00_1010, 8'h01);
    single_reads(0, hk_perf_map::trace_entries() * 3 / 4);
    env.wait_idle(drain_cycles);
    pe.trace_cmd(hk_perf_map::TCMD_STOP);
    dec.read_ring();
    dec.check();
    if (dec.lost != 0)
      error($sformatf("one source at one event per cycle lost %0d packets", dec.lost));
    // Every source.
    phase_start(6'h0F, 8'hFF);
    n = hk_perf_map::trace_entries() * 9 / 20 / hk_dv_cfg::num_mgr;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) single_mixed(m, n);
    env.wait_idle(drain_cycles);
    pe.trace_cmd(hk_perf_map::TCMD_STOP);
    dec.read_ring();
    dec.check();
    if (dec.lost == 0) error("the burst of every source dropped no packet");
    if (dec.wrapped) error("the burst wrapped the ring; the loss checks need it unwrapped");
  endtask
endclass
