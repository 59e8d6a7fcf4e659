// Hickory-AXI test drv_snap: the C driver's snapshot functions (hk_snap_capture, hk_snap_read)
// against the RTL through the DPI-C bridge (snapshot unit page, "Captured state", "Reading the
// copy"). Expected values from the testbench's own knowledge of what is in flight, never from
// the design:
// - idle fabric: HK_OK, SNAP_STATUS.VALID, SNAP_TIME between the time base before and after the
//   step, and for every fabric manager (the debug manager last) no transaction in flight, no
//   reorder occupancy, ages 0 and every remapper entry invalid;
// - held reads: subordinate 0 answers reads only after 4,000 cycles; manager 0 sends
//   single-beat reads with distinct IDs to it (at most MAX_OUT_RD, 3), the capture follows 300
//   cycles later: manager 0 has that many reads in flight and none written, one valid read
//   entry per ID with COUNT 1, its MID and DEST 0, no valid write entry, at most that many
//   reorder beats, and a read age of SNAP_TIME minus the time base of the oldest read's port
//   handshake, less the node's input cycles (0 to 6 allowed); every other fabric manager is
//   idle. Then the reads complete.
class hk_test_drv_snap extends hk_test_drv_smoke;
  localparam int unsigned STEP_SNAP = 4;
  localparam int unsigned HOLD = 4000;
  localparam int unsigned AGE_SLACK = 6;

  function new();
    super.new("drv_snap");
    max_cycles = 1_000_000;
    // Its manager-port traffic is the reads that the snapshot observes in flight; no writes.
    min_rd = 1;
    min_wr = 0;
    min_beats = 1;
  endfunction

  // One capture; checks it against n_rd held reads of manager 0 (0: idle) whose oldest port
  // handshake was at time base t_old, with IDs ids.
  task capture_check(string what, int unsigned n_rd, bit [31:0] t_old, bit [15:0] ids[$]);
    int rc;
    bit [31:0] tb0;
    bit [31:0] tb1;
    bit [31:0] t;
    int unsigned n_ent;
    tb0 = hk_dv_cfg::obs_vif.time_base;
    drv.run_step(STEP_SNAP, rc);
    tb1 = hk_dv_cfg::obs_vif.time_base;
    expect_rc(rc, {what, ": the SNAP step"});
    expect_rc(int'(drv.take()), {what, ": hk_snap_capture"});
    t = drv.take();
    if (t < tb0 || t > tb1)
      error($sformatf("%s: SNAP_TIME %0d outside the step's time base %0d..%0d", what, t, tb0, tb1
            ));
    n_ent = 1 << hk_dv_cfg::rid_w;
    for (int unsigned m = 0; m <= hk_dv_cfg::num_mgr; m++) begin
      bit [31:0] out_rd;
      bit [31:0] out_wr;
      bit [31:0] rob_rd;
      bit [31:0] rob_wr;
      bit [31:0] age_rd;
      bit [31:0] age_wr;
      int unsigned exp_rd;
      bit [15:0] seen[$];
      exp_rd = (m == 0) ? n_rd : 0;
      out_rd = drv.take();
      out_wr = drv.take();
      rob_rd = drv.take();
      rob_wr = drv.take();
      age_rd = drv.take();
      age_wr = drv.take();
      if (out_rd != exp_rd || out_wr != 0 || rob_wr != 0 || age_wr != 0 || rob_rd > exp_rd)
        error($sformatf(
              {
                "%s: fabric manager %0d: SNAP_OUT RD %0d WR %0d, SNAP_ROB RD_BEATS %0d ",
                "WR_HELD %0d, AGE_WR %0d; expected %0d reads, nothing else"
              },
              what,
              m,
              out_rd,
              out_wr,
              rob_rd,
              rob_wr,
              age_wr,
              exp_rd
              ));
      if (exp_rd == 0 && age_rd != 0)
        error($sformatf("%s: fabric manager %0d: AGE_RD %0d with nothing in flight", what, m, age_rd
              ));
      if (exp_rd != 0 && (age_rd > t - t_old + 1 || age_rd + AGE_SLACK < t - t_old))
        error($sformatf(
              {
                "%s: manager 0: AGE_RD %0d; the oldest read's port handshake was %0d ",
                "cycles before the capture (%0d to %0d allowed)"
              },
              what,
              age_rd,
              t - t_old,
              t - t_old - AGE_SLACK,
              t - t_old
              ));
      for (int unsigned e = 0; e < n_ent; e++) begin
        bit [31:0] rd_e;
        bit [31:0] wr_e;
        rd_e = drv.take();
        wr_e = drv.take();
        if (wr_e[31])
          error($sformatf("%s: fabric manager %0d: write entry %0d valid (0x%08h)", what, m, e, wr_e
                ));
        if (rd_e[31]) begin
          if (m != 0 || rd_e[7:0] != 1 || rd_e[19:16] != 0 || rd_e[20] ||
              !(16'(rd_e[15:8]) inside {ids}))
            error($sformatf(
                  {
                    "%s: fabric manager %0d: read entry %0d 0x%08h (COUNT, MID, DEST, ",
                    "DEST_ERR) is none of the held reads"
                  },
                  what,
                  m,
                  e,
                  rd_e
                  ));
          else seen.push_back(16'(rd_e[15:8]));
        end
      end
      if (m == 0 && seen.size() != n_rd)
        error($sformatf(
              "%s: manager 0: %0d valid read entries, %0d reads held", what, seen.size(), n_rd));
    end
    if (drv.res_pos != drv.n_results())
      error($sformatf("%s: SNAP returned %0d words, %0d read", what, drv.n_results(), drv.res_pos));
  endtask

  virtual task body();
    int rc;
    int unsigned n;
    bit [15:0] ids[$];
    hk_axi_txn t[$];
    bit [31:0] t_old;
    drv = new(env, pe);
    do_init();
    wait_cycles(50);
    capture_check("idle", 0, 0, ids);
    // Held reads of manager 0 at subordinate 0.
    env.sub_cfg[0].r_lat_min = HOLD;
    env.sub_cfg[0].r_lat_max = HOLD;
    n = (hk_dv_cfg::max_out_rd < 3) ? hk_dv_cfg::max_out_rd : 3;
    for (int unsigned i = 0; i < n; i++) begin
      hk_axi_txn x;
      x = incr_txn(0, 1'b0, rand_addr_in_sub(0) & ~64'hFF, 1, 16'(i));
      ids.push_back(16'(i));
      t.push_back(x);
      env.send(x);
    end
    wait_cycles(300);
    // The time base of the oldest read's port handshake (cycle numbers of hk_dv_cfg::cycle).
    t_old = 32'(t[0].t_req - pe.obs.time_off);
    foreach (t[i])
      if (32'(t[i].t_req - pe.obs.time_off) < t_old) t_old = 32'(t[i].t_req - pe.obs.time_off);
    capture_check("held reads", n, t_old, ids);
    env.wait_idle(drain_cycles);
    env.sub_cfg[0].r_lat_min = 0;
    env.sub_cfg[0].r_lat_max = 0;
  endtask
endclass
