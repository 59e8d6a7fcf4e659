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
  // End-of-test minima of the monitor's checkers, stated by each test from what its body does
  // (besides hk_test_base's completed reads, writes and beats): monitor reads compared with
  // the model, of them counter words compared exactly, groups whose design counters were
  // checked against the testbench's own count (identity; transactions and beats), trace
  // packets matched to admitted events and request packets checked against the routing; and
  // the share of the sent transactions that must complete (percent).
  longint unsigned min_perf_reads;
  longint unsigned min_perf_words;
  longint unsigned min_dsn_identity;
  longint unsigned min_dsn_counts;
  longint unsigned min_trace_pkts;
  longint unsigned min_trace_routed;
  int unsigned min_done_pct;

  function new(string test_name);
    super.new(test_name);
    decerr_pct = 2;
    min_perf_reads = 0;
    min_perf_words = 0;
    min_dsn_identity = 0;
    min_dsn_counts = 0;
    min_trace_pkts = 0;
    min_trace_routed = 0;
    min_done_pct = 100;
  endfunction

  // The monitor's checkers against their minima, and the completed share of what was sent.
  function void mon_end_checks();
    longint unsigned sent;
    longint unsigned done;
    sent = 0;
    done = 0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      sent += env.n_sent[m];
      done += env.n_done[m];
    end
    $display("%s", $sformatf({"HK_INFO %s: checkers: %0d monitor reads (minimum %0d), %0d counter ",
                              "words exact (%0d), %0d design identities (%0d), %0d design counts ",
                              "(%0d), %0d trace packets matched (%0d), %0d routed (%0d); %0d of ",
                              "%0d sent transactions completed (minimum %0d%%)"}, name,
                               pe.n_perf_reads, min_perf_reads, pe.n_perf_words, min_perf_words,
                               pe.n_dsn_identity, min_dsn_identity, pe.n_dsn_counts,
                               min_dsn_counts, dec.tot_matched, min_trace_pkts, dec.tot_routed,
                               min_trace_routed, done, sent, min_done_pct));
    if (pe.n_perf_reads < min_perf_reads)
      error($sformatf("%0d monitor reads checked, minimum %0d", pe.n_perf_reads, min_perf_reads));
    if (pe.n_perf_words < min_perf_words)
      error($sformatf(
            "%0d counter words compared exactly, minimum %0d", pe.n_perf_words, min_perf_words));
    if (pe.n_dsn_identity < min_dsn_identity)
      error(
          $sformatf(
          "%0d groups' design identities checked, minimum %0d", pe.n_dsn_identity, min_dsn_identity
          ));
    if (pe.n_dsn_counts < min_dsn_counts)
      error($sformatf(
            "%0d groups' design counts checked against the port count, minimum %0d",
            pe.n_dsn_counts,
            min_dsn_counts
            ));
    if (dec.tot_matched < min_trace_pkts)
      error($sformatf("%0d trace packets matched, minimum %0d", dec.tot_matched, min_trace_pkts));
    if (dec.tot_routed < min_trace_routed)
      error($sformatf(
            "%0d request packets checked against the routing, minimum %0d",
            dec.tot_routed,
            min_trace_routed
            ));
    if (done * 100 < sent * 64'(min_done_pct))
      error($sformatf(
            "%0d of %0d sent transactions completed, minimum %0d%%", done, sent, min_done_pct));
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
    env.end_checks(min_rd, min_wr, min_beats);
    pe.end_check();
    mon_end_checks();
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
    // The binding rule (BIND > 1): port g mod BIND, when that port exists.
    if (hk_perf_map::perf_bind() > 1) port = g % hk_perf_map::perf_bind();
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

  // A random histogram SHIFT (bin 1 from 2**SHIFT cycles): 0 to 7 mostly, any value at times.
  task hist_random(int unsigned g);
    pe.grp_wr(g, hk_perf_map::HIST_CFG, 32'(chance(85) ? urange(0, 7) : urange(0, 15)));
  endtask

  // Every group bound to a distinct source where there are enough groups: the manager sources
  // first, then the subordinate sources, then random ones; with BIND > 1 (smartnic-main) group
  // g takes port g mod BIND, its kind and direction rotating with first.
  task bind_spread(int unsigned first = 0);
    int unsigned n_src;
    n_src = 2 * (hk_dv_cfg::num_mgr + hk_dv_cfg::num_sub);
    for (int unsigned g = 0; g < pe.pm.n_grp; g++) begin
      int unsigned k;
      bit sub;
      bit wr;
      int unsigned port;
      if (hk_perf_map::perf_bind() > 1) begin
        k = (first + g / hk_perf_map::perf_bind()) % 4;
        port = g % hk_perf_map::perf_bind();
        sub = k[1];
        wr = k[0];
      end else begin
        k = (first + g) % n_src;
        sub = k >= 2 * hk_dv_cfg::num_mgr;
        port = sub ? (k - 2 * hk_dv_cfg::num_mgr) / 2 : k / 2;
        wr = k[0];
      end
      pe.grp_wr(g, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(
                1'b1, sub, port, wr, $urandom % 4));
      filter_random(g, sub);
      hist_random(g);
    end
  endtask

  // The consistent read of the performance monitor page ("Control"): FREEZE = 1 while counting
  // (nothing to do with RUN = 0), every register read and compared with the model (each read's
  // expectation is taken at its request cycle), FREEZE = 0 again; then the design's counters as
  // read against the testbench's own view (hk_perf_env::check_design; drained: every request
  // since the clear has completed and RUN = 0).
  task freeze_and_check(string what, bit drained = 1'b0);
    bit counting;
    bit sat;
    bit foo;
    counting = pe.pm.run() && !pe.pm.frozen();
    sat = pe.pm.sat();
    foo = pe.pm.ctrl[hk_perf_map::CTRL_FREEZE_ON_OVF];
    if (counting) pe.perf_ctrl(1'b1, 1'b1, sat, foo);
    pe.perf_check_all();
    for (int unsigned g = 0; g < pe.pm.n_grp; g++) pe.check_design(g, drained);
    if (counting) pe.perf_ctrl(1'b1, 1'b0, sat, foo);
    $display("HK_INFO %s: %s: read%s checked, ELAPSED %0d", name, what,
             counting ? " under FREEZE" : "", pe.dsn[hk_perf_map::PERF_ELAPSED]);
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
