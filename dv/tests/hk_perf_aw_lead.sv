// Hickory-AXI benchmark perf_aw_lead: writes whose AW leads their data by one cycle, as a bridge
// that forwards posted writes issues them (hk_perf_base::aw_lead_profile): each burst's AW is
// presented with the previous burst's last W beat, its first W beat follows one cycle after the
// AW handshake, WVALID stays high; full-width INCR8 writes, at most 8 in flight; zero-wait,
// always-ready subordinates; every port on the fabric clock. Two paths run at once, disjoint in
// managers and subordinates:
// - M1 -> S4, both at the fabric width, S4 synchronous (no converter on the path): W beats per
//   cycle at S4 against the requirements' 0.95 ("Performance targets", the 8-to-8 figure), and
//   at M1 the fraction of window cycles with WVALID and not WREADY against at most 0.05: with
//   WVALID high throughout, M1 moves one minus that fraction beats per cycle, so the same 0.95
//   bounds it (WREADY high in the steady state).
// - M0 -> S0, a fabric-width manager to a subordinate twice as wide: W beats of S0's width per
//   cycle against 0.50, the limit of the path, whose narrowest bus (M0's) fills half an S0 beat
//   per cycle.
// For reference: M0's stall fraction, each manager's W beats per cycle, and the AW handshakes
// in the cycle of a WLAST handshake (the shape as the port took it).
class hk_perf_aw_lead extends hk_perf_base;
  localparam real REQ_BEATS = 0.95;  // requirements, performance targets
  localparam real REQ_STALL = 1.0 - REQ_BEATS;
  localparam int unsigned M_SYNC = 1;
  localparam int unsigned S_SYNC = 4;
  localparam int unsigned M_WIDE = 0;
  localparam int unsigned S_WIDE = 0;

  real wide_limit;  // S0 beats per cycle that M0's bus can fill

  function new();
    super.new("perf_aw_lead");
    min_rd = 0;
  endfunction

  virtual function void configure();
    super.configure();
    aw_lead_profile(M_SYNC);
    aw_lead_profile(M_WIDE);
  endfunction

  // The configuration has the two paths as this test needs them (smartnic-main does).
  function bit paths_ok();
    bit ok;
    ok = hk_dv_cfg::num_mgr > M_SYNC && hk_dv_cfg::num_sub > S_SYNC;
    if (ok) begin
      ok = hk_dv_cfg::mgr_port_data_w[M_SYNC] == hk_dv_cfg::data_w &&
          hk_dv_cfg::sub_port_data_w[S_SYNC] == hk_dv_cfg::data_w &&
          !hk_dv_cfg::sub_port_async[S_SYNC] && !hk_dv_cfg::mgr_port_async[M_SYNC] &&
          hk_dv_cfg::mgr_port_data_w[M_WIDE] == hk_dv_cfg::data_w &&
          hk_dv_cfg::sub_port_data_w[S_WIDE] > hk_dv_cfg::data_w;
    end
    if (!ok)
      error($sformatf(
            "needs M%0d and S%0d synchronous at the fabric width and S%0d wider than M%0d",
            M_SYNC,
            S_SYNC,
            S_WIDE,
            M_WIDE
            ));
    return ok;
  endfunction

  virtual task body();
    int unsigned n;
    if (!fabric_clock_ok() || !paths_ok()) return;
    wide_limit = real'(hk_dv_cfg::mgr_bytes(M_WIDE)) / real'(hk_dv_cfg::sub_bytes(S_WIDE));
    n = stream_writes(M_SYNC, S_SYNC);
    n += stream_writes(M_WIDE, S_WIDE);
    min_wr = 64'(n);
    min_beats = 64'(n * BEATS);
    measure_window();
  endtask

  virtual function void report();
    if (!measured) begin
      error("no measurement window");
      return;
    end
    $display({"HK_PERF perf_aw_lead: M%0d -> S%0d and M%0d -> S%0d, INCR8 writes, AW with the",
              " previous burst's last W beat, %0d in flight, window %0d cycles after %0d"}, M_SYNC,
               S_SYNC, M_WIDE, S_WIDE, AW_LEAD_OUT, win_cycles, warmup);
    figure($sformatf("aw_lead_s%0d_w_beats_per_cycle", S_SYNC), per_cycle(win_w[S_SYNC]),
           REQ_BEATS);
    figure($sformatf("aw_lead_m%0d_w_stall_fraction", M_SYNC), w_stall_frac(M_SYNC), REQ_STALL,
           1'b0);
    figure($sformatf("aw_lead_s%0d_w_beats_per_cycle", S_WIDE), per_cycle(win_w[S_WIDE]),
           wide_limit);
    figure_ref($sformatf("aw_lead_m%0d_w_stall_fraction", M_WIDE), w_stall_frac(M_WIDE), REQ_STALL);
    foreach (win_maw[m]) begin
      if (m != M_SYNC && m != M_WIDE) continue;
      $display("HK_PERF aw_lead m%0d: %0.3f W beats per cycle, %0d AW handshakes, %0d of them %s",
               m, per_cycle(win_mw_beats[m]), win_maw[m], win_maw_wlast[m],
               "with a WLAST handshake");
    end
  endfunction
endclass
