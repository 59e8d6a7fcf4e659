// Hickory-AXI benchmark perf_aw_lead_one_to_one: the requirements' first performance target,
// "with 8 managers to 8 distinct zero-wait subordinates, INCR8 reads and writes, each
// subordinate port carries at least 0.95 data beats per cycle", for writes whose AW leads their
// data by one cycle (hk_perf_base::aw_lead_profile: each burst's AW with the previous burst's
// last W beat, its first W beat one cycle after the AW handshake, WVALID high, at most 8 in
// flight). Manager m streams full-width INCR8 writes to subordinate m, every port on the fabric
// clock, zero-wait always-ready subordinates. Figures: W beats per cycle at each of those
// subordinate ports, in beats of the port's own width, against 0.95 (a miss fails the test, as
// in perf_one_to_one); for reference each manager's fraction of window cycles with WVALID and
// not WREADY, and each port's bytes per cycle as a fraction of the narrowest bus on its path.
class hk_perf_aw_lead_one_to_one extends hk_perf_base;
  localparam real REQ_BEATS = 0.95;  // requirements, performance targets

  int unsigned n_pairs;

  function new();
    super.new("perf_aw_lead_one_to_one");
    min_rd = 0;
  endfunction

  virtual function void configure();
    super.configure();
    n_pairs = (hk_dv_cfg::num_mgr < hk_dv_cfg::num_sub) ? hk_dv_cfg::num_mgr : hk_dv_cfg::num_sub;
    for (int unsigned m = 0; m < n_pairs; m++) aw_lead_profile(m);
  endfunction

  virtual task body();
    int unsigned n;
    if (!fabric_clock_ok()) return;
    n = 0;
    for (int unsigned m = 0; m < n_pairs; m++) n += stream_writes(m, m);
    min_wr = 64'(n);
    min_beats = 64'(n * BEATS);
    measure_window();
  endtask

  virtual function void report();
    real path_bytes;
    if (!measured) begin
      error("no measurement window");
      return;
    end
    $display({"HK_PERF perf_aw_lead_one_to_one: manager m to subordinate m, INCR8 writes, AW",
              " with the previous burst's last W beat, window %0d cycles after %0d warm-up"},
               win_cycles, warmup);
    for (int unsigned s = 0; s < n_pairs; s++)
    figure($sformatf("aw_lead_one_to_one_s%0d_w_beats_per_cycle", s), per_cycle(win_w[s]),
           REQ_BEATS);
    for (int unsigned m = 0; m < n_pairs; m++)
    figure_ref($sformatf("aw_lead_one_to_one_m%0d_w_stall_fraction", m), w_stall_frac(m),
               1.0 - REQ_BEATS);
    for (int unsigned s = 0; s < n_pairs; s++) begin
      // The most bytes per cycle the path m -> s can move at one clock: its narrowest bus.
      path_bytes = real'(hk_dv_cfg::mgr_bytes(s));
      if (real'(hk_dv_cfg::data_w / 8) < path_bytes) path_bytes = real'(hk_dv_cfg::data_w / 8);
      if (real'(hk_dv_cfg::sub_bytes(s)) < path_bytes) path_bytes = real'(hk_dv_cfg::sub_bytes(s));
      $display("HK_PERF aw_lead_one_to_one path m%0d (%0d bits) -> s%0d (%0d bits): %s", s,
               hk_dv_cfg::mgr_port_data_w[s], s, hk_dv_cfg::sub_port_data_w[s],
               $sformatf("W %0.3f of the narrowest bus on the path (%0d bytes per cycle)",
                         per_cycle(win_w[s]) * real'(hk_dv_cfg::sub_bytes(s)) / path_bytes,
                         int'(path_bytes)));
    end
  endfunction
endclass
