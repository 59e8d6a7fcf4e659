// Hickory-AXI test base of the performance-monitor and trace tests: the common flow of
// hk_test_base plus the monitor environment (hk_perf_env: fabric observer, performance and
// trace models, register access), random group bindings and filters, a TDMA table for the slot
// counters, and random traffic with backpressure. Every expected counter value and packet comes
// from the models, which count from the observed signals themselves.
virtual class hk_test_mon_base extends hk_test_base;
  hk_perf_env pe;
  hk_trace_decoder dec;
  hk_arb_prog arb;
  int unsigned decerr_pct;

  function new(string test_name);
    super.new(test_name);
    decerr_pct = 2;
  endfunction

  virtual task run();
    $display("HK_INFO %s: start", name);
    env = new();
    configure();
    env.build();
    pe  = new(env);
    dec = new(pe);
    arb = new(env);
    env.start();
    pe.start();
    reset_dut(reset_cycles);
    body();
    env.wait_idle(drain_cycles);
    env.end_checks();
    pe.end_check();
    env.report_perf();
    report();
    $display("HK_INFO %s: %0d monitor reads checked (%0d counter words exact), %0d latency %s",
             name, pe.n_perf_reads, pe.n_perf_words, pe.obs.n_lat_rd + pe.obs.n_lat_wr,
             "events formed");
  endtask

  virtual function int unsigned errors();
    return n_errors + ((env != null) ? env.errors() : 0) + ((pe != null) ? pe.errors() : 0) +
        ((dec != null) ? dec.n_errors : 0);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Groups
  // ------------------------------------------------------------------------------------------
  // A random binding and filter for group g (an existing port unless bad_ok), written while the
  // monitor is stopped.
  task bind_random(int unsigned g, bit bad_ok = 1'b0);
    bit sub;
    int unsigned port;
    int unsigned flt;
    bit [31:0] v;
    sub  = chance(40);
    port = $urandom % (sub ? hk_dv_cfg::num_sub : hk_dv_cfg::num_mgr);
    if (bad_ok && chance(10)) port = $urandom % 8;
    flt = $urandom % 4;
    pe.grp_wr(g, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(1'b1, sub, port, chance(50), flt
              ));
    filter_random(g, sub);
    hist_random(g);
  endtask

  // Random filter registers: an ID range, an AxQOS range and an address window that cut the
  // traffic somewhere (the mode chooses which one applies).
  task filter_random(int unsigned g, bit sub);
    int unsigned idw;
    bit [15:0] lo;
    bit [15:0] hi;
    bit [3:0] qlo;
    bit [3:0] qhi;
    bit [63:0] base;
    bit [63:0] lim;
    int k;
    idw = sub ? hk_dv_cfg::fid_w : hk_dv_cfg::mgr_id_w;
    lo  = 16'($urandom % (1 << idw));
    hi  = 16'($urandom % (1 << idw));
    if (lo > hi && chance(85)) {lo, hi} = {hi, lo};
    qlo = 4'($urandom);
    qhi = 4'($urandom);
    if (qlo > qhi && chance(85)) {qlo, qhi} = {qhi, qlo};
    k = hk_dv_cfg::rule_of_sub($urandom % hk_dv_cfg::num_sub);
    base = hk_dv_cfg::rule_base[k] + 64'($urandom % (hot_pages * PAGE_BYTES));
    lim = base + 64'($urandom % (2 * PAGE_BYTES));
    if (chance(20)) begin
      base = 0;
      lim  = hk_dv_cfg::addr_mask();
    end
    pe.grp_wr(g, hk_perf_map::FLT_ID, {hi, lo});
    pe.grp_wr(g, hk_perf_map::FLT_QOS, {20'd0, qhi, 4'd0, qlo});
    pe.grp_wr(g, hk_perf_map::FLT_ADDR_BASE_LO, base[31:0]);
    pe.grp_wr(g, hk_perf_map::FLT_ADDR_BASE_HI, base[63:32]);
    pe.grp_wr(g, hk_perf_map::FLT_ADDR_LIMIT_LO, lim[31:0]);
    pe.grp_wr(g, hk_perf_map::FLT_ADDR_LIMIT_HI, lim[63:32]);
  endtask

  // Random histogram bins: width 1 to 64 cycles, base 0 to 40.
  task hist_random(int unsigned g);
    bit [15:0] w;
    bit [15:0] b;
    w = 16'(urange(1, 64));
    b = 16'(urange(0, 40));
    pe.grp_wr(g, hk_perf_map::HIST_CFG, {b, w});
  endtask

  // Every group bound to a distinct source where there are enough groups: the manager sources
  // first, then the subordinate sources, then random ones.
  task bind_spread(int unsigned first = 0);
    int unsigned n_src;
    n_src = 2 * (hk_dv_cfg::num_mgr + hk_dv_cfg::num_sub);
    for (int unsigned g = 0; g < pe.pm.n_grp; g++) begin
      int unsigned k;
      bit sub;
      int unsigned port;
      k = (first + g) % n_src;
      sub = k >= 2 * hk_dv_cfg::num_mgr;
      port = sub ? (k - 2 * hk_dv_cfg::num_mgr) / 2 : k / 2;
      pe.grp_wr(g, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(
                1'b1, sub, port, k[0], $urandom % 4));
      filter_random(g, sub);
      hist_random(g);
    end
  endtask

  // Reads every register of the monitor after a snapshot and compares with the model.
  task snapshot_and_check(string what);
    pe.perf_cmd(1'b1, 1'b0);
    pe.perf_check_all();
    for (int unsigned g = 0; g < pe.pm.n_grp; g++) pe.check_identity(g);
    $display("HK_INFO %s: %s: snapshot at cycle %0d checked, ELAPSED %0d", name, what,
             pe.pm.t_snapshot, pe.pm.snap_elapsed);
  endtask

  // ------------------------------------------------------------------------------------------
  // Traffic
  // ------------------------------------------------------------------------------------------
  // n random transactions per manager (random reads and writes, all subordinates, decode errors
  // at decerr_pct), no atomics and no exclusives.
  task send_random(int unsigned n);
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++)
      for (int unsigned i = 0; i < n; i++) env.send(rand_txn(m, chance(50), decerr_pct));
  endtask

  // A TDMA table on subordinate s: one slot per manager and two unreserved slots, slots of 8
  // beats; so the slot counters have something to count.
  task tdma_on(int unsigned s);
    hk_arb_table t;
    int unsigned n_of[hk_arb_table::MAX_MGR];
    bit ok;
    t = new();
    n_of = '{default: 1};
    t.set_split(n_of, hk_dv_cfg::num_mgr, 2, 8);
    arb.program_all(s, t, 20_000, ok);
    if (!ok) error($sformatf("the TDMA table of subordinate %0d did not swap in", s));
  endtask
endclass
