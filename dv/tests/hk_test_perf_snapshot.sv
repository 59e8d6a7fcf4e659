// Hickory-AXI test perf_snapshot: consistent reads and the control timing (performance monitor
// page, "Control: start, stop, freeze, clear", "Registers"). There is no snapshot copy: under
// random traffic with backpressure, with every group enabled: FREEZE reads (FREEZE = 1, every
// register read back and compared with the model, FREEZE = 0), which must show every group at
// the one cycle of the FREEZE write; every register read while counting, each exact at its own
// request cycle; ELAPSED growing between reads; PERF_CMD with the reserved bit 0 (formerly
// SNAPSHOT) and CLEAR in one write (the clear only); FREEZE and RUN = 0 under traffic (nothing
// counted while frozen or stopped; ELAPSED stands); a group's EN turned off and on while
// counting (exact from the write's cycle); counter loads of random values in every group while
// stopped, with all strobes (loaded) or some strobe low (ignored), counting on top.
class hk_test_perf_snapshot extends hk_test_mon_base;
  int unsigned n_per_mgr;

  function new();
    super.new("perf_snapshot");
    n_per_mgr = (hk_dv_cfg::num_mgr > 2) ? 50 : 400;
    // Minima from the body: n_per_mgr random transactions per manager, half of them reads;
    // six FREEZE reads and one live read of every counter of every group (20 of a group's 30
    // words exact at least), the identity on every group in each FREEZE read after the last
    // clear that no EN change or load disturbed (two of them).
    min_rd = 64'(n_per_mgr * hk_dv_cfg::num_mgr / 4);
    min_wr = min_rd;
    min_beats = 64'(n_per_mgr * hk_dv_cfg::num_mgr);
    min_perf_words = 64'(7 * hk_perf_map::perf_groups() * 20);
    min_dsn_identity = 64'(2 * hk_perf_map::perf_groups());
    max_cycles = 500_000;
  endfunction

  virtual task body();
    bit [31:0] e0;
    bit [31:0] e1;
    bit err;
    env.profile_random(50);
    pe.perf_ctrl(1'b0);
    bind_spread($urandom % 8);
    pe.perf_cmd(1'b0, 1'b1);
    pe.perf_ctrl(1'b1);
    send_random(n_per_mgr);
    wait_cycles(300);
    freeze_and_check("first read under traffic");
    pe.rd(hk_perf_map::PERF_ELAPSED, e0, err);
    wait_cycles(urange(100, 300));
    freeze_and_check("second read under traffic");
    pe.rd(hk_perf_map::PERF_ELAPSED, e1, err);
    if (e1 <= e0) error($sformatf("ELAPSED did not grow between reads: %0d then %0d", e0, e1));
    // Reads while counting: each at its own sampling cycle.
    pe.perf_check_all();
    // The reserved bit 0 and CLEAR in one write.
    pe.perf_cmd(1'b1, 1'b1);
    pe.perf_check_all();
    wait_cycles(200);
    freeze_and_check("after PERF_CMD with bit 0 and CLEAR");
    // Freeze: nothing counted while frozen.
    pe.perf_ctrl(1'b1, 1'b1);
    wait_cycles(150);
    freeze_and_check("frozen");
    pe.perf_ctrl(1'b1, 1'b0);
    wait_cycles(150);
    freeze_and_check("after the freeze");
    // Stop and restart.
    pe.perf_ctrl(1'b0);
    wait_cycles(100);
    pe.perf_ctrl(1'b1);
    // Groups disabled and enabled while counting.
    for (int unsigned g = 0; g < pe.pm.n_grp; g += 2)
      pe.grp_wr(g, hk_perf_map::GRP_CTRL, pe.pm.grp[g].grp_ctrl & ~32'h1);
    wait_cycles(urange(50, 150));
    for (int unsigned g = 0; g < pe.pm.n_grp; g += 2)
      pe.grp_wr(g, hk_perf_map::GRP_CTRL, pe.pm.grp[g].grp_ctrl | 32'h1);
    wait_cycles(100);
    freeze_and_check("after EN off and on");
    env.wait_idle(drain_cycles);
    // Loads while stopped, then counting on top.
    pe.perf_ctrl(1'b0);
    for (int unsigned g = 0; g < pe.pm.n_grp; g++) begin
      for (int unsigned k = 0; k < hk_perf_map::N_CNT; k++) begin
        if (chance(30))
          pe.perf_wr(hk_perf_map::cnt_addr(g, k), $urandom & 32'h0FFF_FFFF, 4'($urandom | 1));
      end
    end
    pe.perf_wr(hk_perf_map::PERF_ELAPSED, $urandom & 32'h0FFF_FFFF);
    pe.perf_ctrl(1'b1);
    send_random(n_per_mgr / 4);
    env.wait_idle(drain_cycles);
    pe.perf_ctrl(1'b0);
    freeze_and_check("after counter loads");
  endtask
endclass
