// Hickory-AXI test rand_traffic: every manager at once sends random legal traffic (INCR, WRAP
// and FIXED bursts of all legal lengths, narrow sizes, unaligned INCR and FIXED addresses, the
// 4 KB rule kept, IDs drawn mostly from a small pool so that an ID is reused towards the same
// and towards a different subordinate while outstanding) to random subordinates, with random
// valid gaps and ready backpressure on every channel, random response latency, out-of-order
// and interleaved read data at the subordinates and SLVERR/DECERR injection there. Several
// rounds, each with new agent profiles; the scoreboard checks everything against the model.
class hk_test_rand_traffic extends hk_test_base;
  int unsigned n_per_mgr;
  int unsigned n_rounds;
  int unsigned decerr_pct;  // share of requests to unmapped addresses

  function new();
    super.new("rand_traffic");
    n_rounds   = 8;
    decerr_pct = 2;
    // Fewer transactions per manager where there are more managers and wider ports.
    n_per_mgr  = (hk_dv_cfg::num_mgr > 2) ? 640 : 4000;
    // About half of what the body completes in each direction, at least.
    min_rd     = hk_dv_cfg::num_mgr * n_per_mgr / 4;
    min_wr     = min_rd;
    min_beats  = min_rd + min_wr;
    max_cycles = 1_000_000;
  endfunction

  function void hard_backpressure();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      env.mgr_cfg[m].bready_pct = urange(5, 25);
      env.mgr_cfg[m].rready_pct = urange(5, 25);
    end
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      env.sub_cfg[s].awready_pct = urange(5, 25);
      env.sub_cfg[s].wready_pct  = urange(5, 25);
      env.sub_cfg[s].arready_pct = urange(5, 25);
    end
  endfunction

  virtual task body();
    int unsigned stress;
    for (int unsigned r = 0; r < n_rounds; r++) begin
      stress = urange(10, 90);
      env.profile_random(stress);
      env.sub_errors(urange(0, 5), urange(0, 3));
      env.b_codes(20, 40);
      // The last two rounds hold the readies low most of the time, so that backpressure of 16
      // cycles and more reaches every channel on both sides.
      if (r + 2 >= n_rounds) hard_backpressure();
      $display("HK_INFO %s: round %0d, stress %0d", name, r, stress);
      for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
        // The slow rounds carry a quarter of the transactions.
        for (
            int unsigned i = 0; i < n_per_mgr / n_rounds / ((r + 2 >= n_rounds) ? 4 : 1); i++
        ) begin
          env.send(rand_txn(m, chance(50), decerr_pct));
        end
      end
      env.wait_idle(drain_cycles);
    end
    // Every INCR length class of the coverage bins is hit in every seed.
    if (env.cov.missing_incr_lengths() != "")
      error($sformatf("INCR length classes not hit: %s", env.cov.missing_incr_lengths()));
  endtask
endclass
