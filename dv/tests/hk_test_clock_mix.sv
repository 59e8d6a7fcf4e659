// Hickory-AXI test clock_mix: random traffic across the port clocks. Every port that the
// configuration marks asynchronous runs on its own clock (hk_dv_clk: 625 or 250 MHz against the
// 500 MHz fabric clock, phases not aligned); every manager sends random legal traffic, most of it
// to the asynchronous subordinates and, from a synchronous manager, some to the synchronous
// ones, while the asynchronous managers send to every subordinate; random backpressure, latency,
// reordering and interleaving on every port, each agent sampling on its own port clock. The
// scoreboard checks every path (headers unchanged through a clock converter; byte level where a
// width converter is on the path too). Variant clock_mix_alt swaps the frequencies (bringup-min's
// subordinate 1 at 250 MHz, smartnic-main's 625 MHz ports at 250 MHz and its 250 MHz ports at
// 625 MHz) and detunes every generated clock by 0.3 percent, so that the edges of the port
// clocks and aclk slide through every relative phase. The test fails when no port is
// asynchronous (there is nothing to check).
class hk_test_clock_mix extends hk_test_base;
  int unsigned n_per_mgr;
  int unsigned n_rounds;
  bit alt;

  // test_name: "clock_mix", or "clock_mix_alt" for the variant.
  function new(string test_name = "clock_mix");
    super.new(test_name);
    alt        = (test_name == "clock_mix_alt");
    n_rounds   = 4;
    n_per_mgr  = (hk_dv_cfg::num_mgr > 2) ? 120 : 700;
    // About half of what the body completes in each direction, at least.
    min_rd     = hk_dv_cfg::num_mgr * n_per_mgr / 4;
    min_wr     = min_rd;
    min_beats  = min_rd + min_wr;
    max_cycles = 600_000;
    if (alt) swap_clocks();
  endfunction

  // 625 MHz becomes 250 MHz and back, each detuned by 0.3 percent (runs at time 0, before the
  // first edge of any generated clock).
  function void swap_clocks();
    for (int unsigned k = 0; k < hk_dv_cfg::MAX_PORTS; k++) begin
      if (hk_dv_clk::mgr_ps[k] != 0) hk_dv_clk::mgr_ps[k] = swapped(hk_dv_clk::mgr_ps[k]);
      if (hk_dv_clk::sub_ps[k] != 0) hk_dv_clk::sub_ps[k] = swapped(hk_dv_clk::sub_ps[k]);
    end
    hk_dv_clk::pclk_ps = 8024;
  endfunction

  static function int unsigned swapped(int unsigned ps);
    return (ps < hk_dv_clk::aclk_ps) ? 3988 : 1605;
  endfunction

  function int unsigned pick_sub(int unsigned m);
    int unsigned c[$];
    if (hk_dv_cfg::mgr_port_async[m]) return $urandom % hk_dv_cfg::num_sub;
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++)
    if (hk_dv_cfg::sub_port_async[s]) c.push_back(s);
    if (c.size() > 0 && chance(75)) return c[$urandom%c.size()];
    return $urandom % hk_dv_cfg::num_sub;
  endfunction

  virtual task body();
    int unsigned n_async;
    n_async = 0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) n_async += hk_dv_cfg::mgr_port_async[m];
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) n_async += hk_dv_cfg::sub_port_async[s];
    if (n_async == 0) begin
      error("no port of this configuration is asynchronous: no clock crossing to check");
      return;
    end
    $display("HK_INFO %s: %s", name, hk_dv_clk::sprint());
    for (int unsigned r = 0; r < n_rounds; r++) begin
      env.profile_random(urange(10, 80));
      env.sub_errors(urange(0, 4), urange(0, 2));
      env.b_codes(20, 40);
      for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
        for (int unsigned i = 0; i < n_per_mgr / n_rounds; i++) begin
          if (chance(2)) env.send(rand_txn_at(m, chance(50), rand_unmapped_addr()));
          else env.send(rand_txn_to(m, chance(50), pick_sub(m)));
        end
      end
      env.wait_idle(drain_cycles);
    end
  endtask
endclass
