// Hickory-AXI benchmark base: what the benchmark tests of `make perf` share. The requirements'
// performance targets hold "at smartnic-main, fabric clock throughout": a benchmark runs only
// with +HK_FABRIC_CLK, which clocks every port (and pclk) by aclk itself, and fails otherwise.
// The traffic profile is quiet: zero-wait subordinates that answer in order, no valid gaps and
// no backpressure at the managers. Figures come from the testbench's own beat counters at the
// subordinate ports (hk_env), over a window of aclk cycles after a warm-up.
// Beats per cycle at a port: data handshakes on one channel (R or W) at that port, in beats of
// the port's own width, divided by the cycles of the window.
// Each figure is printed as "HK_PERF <name> <value> target <t> PASS|FAIL" (a miss fails the test)
// or, without a target, "HK_PERF <name> <value> reference <r> REPORT".
virtual class hk_perf_base extends hk_test_base;
  localparam int unsigned MAX_PORTS = hk_dv_cfg::MAX_PORTS;
  localparam int unsigned BEATS = 8;  // INCR8
  // AxCACHE of Normal Non-cacheable Bufferable memory (AMBA AXI protocol specification, "Memory
  // types").
  localparam bit [3:0] CACHE_NORMAL_BUF = 4'b0011;
  localparam int unsigned AW_LEAD_OUT = 8;  // writes in flight of a manager in aw_lead_profile

  int unsigned warmup;  // cycles before the window
  int unsigned window;  // cycles of the window
  // Beats per subordinate port during the window, and the window's length in aclk cycles.
  longint unsigned win_r[MAX_PORTS];
  longint unsigned win_w[MAX_PORTS];
  longint unsigned win_cycles;
  // Per manager port during the window: W cycles with WVALID and not WREADY, W beats, AW
  // handshakes, and AW handshakes in the cycle of a WLAST handshake.
  longint unsigned win_mw_stall[MAX_PORTS];
  longint unsigned win_mw_beats[MAX_PORTS];
  longint unsigned win_maw[MAX_PORTS];
  longint unsigned win_maw_wlast[MAX_PORTS];
  bit measured;

  function new(string test_name);
    super.new(test_name);
    warmup = 300;
    window = 3000;
    void'($value$plusargs("HK_PERF_WARMUP=%d", warmup));
    void'($value$plusargs("HK_PERF_WINDOW=%d", window));
    max_cycles = 400_000;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  // Every port on aclk (+HK_FABRIC_CLK), else the test fails: the targets do not apply.
  function bit fabric_clock_ok();
    bit ok;
    ok = hk_dv_clk::fabric_clk && !hk_dv_clk::pclk_async;
    for (int unsigned k = 0; k < MAX_PORTS; k++) begin
      if (hk_dv_clk::mgr_ps[k] != 0 || hk_dv_clk::sub_ps[k] != 0) ok = 1'b0;
    end
    if (!ok)
      error({
            "the benchmark needs every port on the fabric clock (+HK_FABRIC_CLK): the ",
            "requirements' targets hold with the fabric clock throughout"
            });
    else
      $display(
          "HK_PERF clock: every port on the fabric clock aclk, %0d ps (fabric clock %s",
          hk_dv_clk::aclk_ps,
          "throughout); converters in place, clock converters on aclk"
      );
    return ok;
  endfunction

  // Bytes at a subordinate port of one full-width INCR8 burst of manager m, aligned to its
  // size, in beats of subordinate s's width (a width converter packs or splits them).
  function int unsigned sub_beats(int unsigned m, int unsigned s);
    int unsigned bytes;
    bytes = BEATS * hk_dv_cfg::mgr_bytes(m);
    if (bytes <= hk_dv_cfg::sub_bytes(s)) return 1;
    return bytes / hk_dv_cfg::sub_bytes(s);
  endfunction

  // The same burst in fabric beats.
  function int unsigned fabric_beats(int unsigned m);
    int unsigned bytes;
    bytes = BEATS * hk_dv_cfg::mgr_bytes(m);
    if (bytes <= hk_dv_cfg::data_w / 8) return 1;
    return bytes / (hk_dv_cfg::data_w / 8);
  endfunction

  // A full-width INCR burst (INCR8 unless told) of manager m at byte offset off (a multiple of
  // 8 beats, so it never crosses 4 KB) of subordinate s's region, to Normal Non-cacheable
  // Bufferable memory (AxCACHE 0011, Modifiable), so that a width converter on the path packs
  // it into full beats of the wider bus.
  function hk_axi_txn burst_to(int unsigned m, bit is_write, int unsigned s, bit [63:0] off,
                               bit [15:0] id, int unsigned beats = BEATS);
    int k;
    hk_axi_txn t;
    k = hk_dv_cfg::rule_of_sub(s);
    if (k < 0) begin
      error($sformatf("no address rule names subordinate %0d", s));
      k = 0;
    end
    t = incr_txn(m, is_write, hk_dv_cfg::rule_base[k] + off, beats, id);
    t.cache = CACHE_NORMAL_BUF;
    return t;
  endfunction

  // Manager m writes as a bridge that forwards posted writes: each write's AW is presented with
  // the previous burst's last W beat and the burst's first W beat one cycle after its AW
  // handshake (the agent's aw_at_last_w, every W after its AW), WVALID high throughout, at most
  // AW_LEAD_OUT writes in flight. Call from configure().
  function void aw_lead_profile(int unsigned m);
    env.mgr_cfg[m].aw_at_last_w = 1'b1;
    env.mgr_cfg[m].w_before_pct = 0;
    env.mgr_cfg[m].w_with_pct   = 0;
    env.mgr_cfg[m].max_out_wr   = AW_LEAD_OUT;
  endfunction

  // Full-width INCR8 writes of manager m through 64 KB of subordinate s's region, enough to
  // keep the path busy past the window at one burst per BEATS cycles, and a few more; returns
  // how many were sent.
  function int unsigned stream_writes(int unsigned m, int unsigned s);
    int unsigned n;
    bit [63:0] off;
    n = (warmup + window) / BEATS + 24;
    for (int unsigned i = 0; i < n; i++) begin
      off = 64'((i * BEATS * hk_dv_cfg::mgr_bytes(m)) % 'h1_0000);
      env.send(burst_to(m, 1'b1, s, off, 16'(i % 8)));
    end
    return n;
  endfunction

  // Cycles of the window in which manager m presented a W beat that was not taken, as a
  // fraction of the window.
  function real w_stall_frac(int unsigned m);
    return per_cycle(win_mw_stall[m]);
  endfunction

  // Waits for the warm-up, then counts beats at every subordinate port for the window.
  task measure_window();
    longint unsigned c0;
    wait_cycles(warmup);
    env.perf_clear();
    c0 = hk_dv_cfg::cycle();
    wait_cycles(window);
    for (int unsigned s = 0; s < MAX_PORTS; s++) begin
      win_r[s] = env.sub_r_beats[s];
      win_w[s] = env.sub_w_beats[s];
      win_mw_stall[s] = env.mgr_w_stall[s];
      win_mw_beats[s] = env.mgr_w_beats[s];
      win_maw[s] = env.mgr_aw_hs[s];
      win_maw_wlast[s] = env.mgr_aw_at_wlast[s];
    end
    win_cycles = hk_dv_cfg::cycle() - c0;
    measured   = 1'b1;
  endtask

  function real per_cycle(longint unsigned beats);
    return (win_cycles == 0) ? 0.0 : real'(beats) / real'(win_cycles);
  endfunction

  // A figure with a lower bound (at_least) or an upper bound; a miss fails the test.
  function void figure(string fig_name, real value, real target, bit at_least = 1'b1);
    bit pass;
    pass = at_least ? (value >= target) : (value <= target);
    $display("HK_PERF %s %0.3f target %0.2f %s", fig_name, value, target, pass ? "PASS" : "FAIL");
    if (!pass)
      error($sformatf(
            "%s = %0.3f misses the target %s %0.2f",
            fig_name,
            value,
            at_least ? "of at least" : "of at most",
            target
            ));
  endfunction

  // A figure without a target, beside a reference value.
  function void figure_ref(string fig_name, real value, real ref_value);
    $display("HK_PERF %s %0.3f reference %0.2f REPORT", fig_name, value, ref_value);
  endfunction
endclass
