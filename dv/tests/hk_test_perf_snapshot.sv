// Hickory-AXI test perf_snapshot: snapshot consistency and the control timing (performance
// monitor page, "Control: start, stop, freeze, snapshot, clear"). Under random traffic with
// backpressure, with every group enabled: snapshots taken while counting, each read back whole
// (every group, ELAPSED, SNAP_TIME) while the live counters go on, and compared with the model,
// which copies all groups at the register-bus cycle of the command: so every group's copy must
// come from the same cycle; a second snapshot later must show every counter grown by exactly
// the model's count; SNAPSHOT with CLEAR in one write (the copy before the clear); FREEZE and
// RUN = 0 under traffic (nothing counted while frozen or stopped; ELAPSED stands); a group's EN
// turned off and on while counting (exact from the write's cycle); counter loads of random
// values in every group while stopped, counting on top of the loaded values.
class hk_test_perf_snapshot extends hk_test_mon_base;
  int unsigned n_per_mgr;

  function new();
    super.new("perf_snapshot");
    n_per_mgr  = (hk_dv_cfg::num_mgr > 2) ? 50 : 400;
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
    snapshot_and_check("first snapshot under traffic");
    pe.rd(hk_perf_map::PERF_ELAPSED, e0, err);
    wait_cycles(urange(100, 300));
    snapshot_and_check("second snapshot under traffic");
    pe.rd(hk_perf_map::PERF_ELAPSED, e1, err);
    if (e1 <= e0) error($sformatf("ELAPSED did not grow between snapshots: %0d then %0d", e0, e1));
    // Snapshot and clear in one write.
    pe.perf_cmd(1'b1, 1'b1);
    pe.perf_check_all();
    wait_cycles(200);
    snapshot_and_check("after a snapshot with clear");
    // Freeze: nothing counted; the snapshot after the freeze equals the one before resuming.
    pe.perf_ctrl(1'b1, 1'b1);
    wait_cycles(150);
    snapshot_and_check("frozen");
    pe.perf_ctrl(1'b1, 1'b0);
    wait_cycles(150);
    snapshot_and_check("after the freeze");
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
    snapshot_and_check("after EN off and on");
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
    snapshot_and_check("after counter loads");
  endtask
endclass
