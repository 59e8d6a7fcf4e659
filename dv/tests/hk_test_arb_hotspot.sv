// Hickory-AXI test arb_hotspot: the requirements' hotspot figure with the two-level arbiter in
// use: every manager streams reads and writes of burst_beats full-width beats (INCR8 at the
// fabric width) to the target port, a zero-wait subordinate without backpressure and without an
// outstanding limit; the arbiter runs a frame of 2 x NUM_MGR slots of which one per manager is
// reserved and the rest unreserved, with AxQOS priority on and a distinct AxQOS per manager,
// highest for manager 0 (the unreserved slots go by strict priority). After a warm-up the test counts R and W beats
// per cycle at the port over a window (+HK_ARB_WINDOW=<cycles>, default 2,000) and prints them,
// after the same figures with the reset settings (plain round-robin) as a baseline.
// Check: in smartnic-main each of R and W carries at least 0.92 beats per cycle (requirements,
// "Performance targets": all 8 managers on one subordinate); bringup-min prints its figures
// only (the target is stated for smartnic-main).
// Where the W cycles of each window go: per manager, the W beats of its grants and the cycles
// without a W beat while its AW was the oldest open one at the port (WVALID low: its data was
// not there; WVALID high: the subordinate held WREADY low), and the cycles with no AW open
// (hk_arb_counter, from the port's signals).
// Diagnostics (not for CI): +HK_ARB_HOT_MASK=<hex> feeds only the managers of the mask.
// Does not measure: the 8-subordinate benchmark, the target with trace and counters enabled.
class hk_test_arb_hotspot extends hk_test_arb_base;
  localparam real REQ_ONE_SUB = 0.92;

  int unsigned window;
  int unsigned warmup;
  real r_rate;
  real w_rate;
  real r_base;  // the same traffic with the reset settings (plain round-robin)
  real w_base;
  bit measured;
  int unsigned hot_mask;
  // W accounting of the two windows (index 0: baseline, 1: TDMA and AxQOS).
  longint unsigned win_w_beats[2][MAX_MGR];
  longint unsigned win_w_novalid[2][MAX_MGR];
  longint unsigned win_w_noready[2][MAX_MGR];
  longint unsigned win_w_noaw[2];

  function new();
    super.new("arb_hotspot");
    max_cycles = 1_000_000;
    window = 2000;
    warmup = 300;
    sat_out = 256;
    void'($value$plusargs("HK_ARB_WINDOW=%d", window));
    hot_mask = '1;
    void'($value$plusargs("HK_ARB_HOT_MASK=%h", hot_mask));
  endfunction

  // W accounting of one window: snapshot at its start (start = 1), difference at its end.
  function void w_window(int unsigned k, bit start);
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      if (start) begin
        win_w_beats[k][m]   = cnt.data_beats[CH_W][m];
        win_w_novalid[k][m] = cnt.w_idle_novalid[m];
        win_w_noready[k][m] = cnt.w_idle_noready[m];
      end else begin
        win_w_beats[k][m]   = cnt.data_beats[CH_W][m] - win_w_beats[k][m];
        win_w_novalid[k][m] = cnt.w_idle_novalid[m] - win_w_novalid[k][m];
        win_w_noready[k][m] = cnt.w_idle_noready[m] - win_w_noready[k][m];
      end
    end
    win_w_noaw[k] = start ? cnt.w_idle_noaw : cnt.w_idle_noaw - win_w_noaw[k];
  endfunction

  function void w_report(int unsigned k, string tag);
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      $display("%s", $sformatf({"HK_PERF arb_hotspot %s mgr%0d (%0d-bit port): %0d W beats, ",
                                "%0d cycles without W data while its AW was the oldest open, ",
                                "%0d with W data held by the subordinate"}, tag, m,
                                 hk_dv_cfg::mgr_port_data_w[m], win_w_beats[k][m],
                                 win_w_novalid[k][m], win_w_noready[k][m]));
    end
    $display("HK_PERF arb_hotspot %s: %0d cycles without W beat and with no AW open", tag,
             win_w_noaw[k]);
  endfunction

  virtual task body();
    hk_arb_table t;
    int unsigned n_of[MAX_MGR];
    longint unsigned t_done;
    longint unsigned r0;
    longint unsigned w0;
    n_of = '{default: 1};
    t = new();
    t.set_split(n_of, hk_dv_cfg::num_mgr, hk_dv_cfg::num_mgr, burst_beats);
    t.qos_en = 1'b1;
    // AxQOS falls with the manager index: manager 0 (a full-width packet DMA engine) takes the
    // unreserved slots. With the 64-bit manager 7 on top instead, its port rate (a quarter of
    // the fabric's) bounds W at the subordinate: 0.385 W beats per cycle measured.
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) qos[m] = 4'(hk_dv_cfg::num_mgr - m);
    // Baseline: reset settings (TDMA off, QoS off).
    feed_all(1'b1, 1'b1);
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      feed_rd[m] = hot_mask[m];
      feed_wr[m] = hot_mask[m];
    end
    start_feeding();
    wait_cycles(warmup);
    r0 = env.sub_r_beats[target];
    w0 = env.sub_w_beats[target];
    w_window(0, 1'b1);
    wait_cycles(window);
    w_window(0, 1'b0);
    r_base = real'(env.sub_r_beats[target] - r0) / real'(window);
    w_base = real'(env.sub_w_beats[target] - w0) / real'(window);
    // TDMA and AxQOS priority on, under the same traffic.
    program_table(t, 50000, t_done);
    wait_cycles(warmup);
    r0 = env.sub_r_beats[target];
    w0 = env.sub_w_beats[target];
    w_window(1, 1'b1);
    wait_cycles(window);
    w_window(1, 1'b0);
    r_rate   = real'(env.sub_r_beats[target] - r0) / real'(window);
    w_rate   = real'(env.sub_w_beats[target] - w0) / real'(window);
    measured = 1'b1;
    stop_feeding();
  endtask

  virtual function void report();
    if (!measured) begin
      error("no measurement window");
      return;
    end
    $display("%s", $sformatf({"HK_PERF arb_hotspot at subordinate %0d, %0d managers, TDMA and ",
                              "AxQOS priority on, window %0d cycles: R %0.3f, W %0.3f ",
                              "beats/cycle (requirement %0.2f in smartnic-main)"}, target,
                               hk_dv_cfg::num_mgr, window, r_rate, w_rate, REQ_ONE_SUB));
    $display("%s", $sformatf({"HK_PERF arb_hotspot baseline, reset settings (round-robin): R ",
                              "%0.3f, W %0.3f beats/cycle"}, r_base, w_base));
    w_report(0, "baseline");
    w_report(1, "TDMA and AxQOS");
    if (hot_mask != '1) $display("HK_INFO arb_hotspot: managers fed: mask 0x%0h", hot_mask);
    if (hk_dv_cfg::num_mgr == 8) begin
      if (r_rate < REQ_ONE_SUB)
        error($sformatf("R carries %0.3f beats/cycle, below %0.2f", r_rate, REQ_ONE_SUB));
      if (w_rate < REQ_ONE_SUB)
        error($sformatf("W carries %0.3f beats/cycle, below %0.2f", w_rate, REQ_ONE_SUB));
    end
  endfunction
endclass
