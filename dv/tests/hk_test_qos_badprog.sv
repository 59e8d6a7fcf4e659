// Hickory-AXI test qos_badprog: the QoS regulator page's "Bad programming" cases, each with
// traffic through the regulator, and the register block's errors. Manager 0 streams reads and
// writes of INCR8 bursts to the target subordinate; every phase is programmed with the manager
// idle unless said, and ends with the manager idle and the regulator off.
//   rate0:   both byte and transaction buckets enabled with rate 0 (depth 100): inactive, no
//            request held by the regulator; QOS_STATUS RATE0 bits;
//   limit0:  both outstanding limits enabled with 0 (subordinate latency 20 cycles): they act
//            as 1, the counts never pass 1 and reach it; QOS_STATUS OUT_LIMIT0 bits;
//   depth0:  read byte bucket 0.2 F bytes/cycle with depth 0, write transaction bucket 0.05 per
//            cycle with depth 0: a pure rate limit;
//   shallow: read byte bucket with a depth of half a burst ("a burst smaller than one request"),
//            write byte bucket with depth 1: the rate holds between R x C / (C + RATE_INT + 1)
//            and R (the page, "Admitted rate", requests dearer than D - RATE_INT);
//   clamp:   ELEV_MAX below ELEV_MIN (6 and 2: acts as 6) and WIN_LOG2 = 0 (acts as 4), slow
//            subordinate: reads carry the base AxQOS or exactly 6;
//   live:    under traffic, a transaction bucket enabled, a depth lowered below the level, the
//            limits lowered to 1 and disabled again;
//   regs:    a block of a manager that does not exist (bringup-min) and unmapped offsets give
//            PSLVERR; writes to read-only registers are ignored.
// Checks: the model and checkers as in the other regulator tests (no admission while the gate is
// closed, counts within their limits, AxQOS at the subordinate), the rate windows against the
// page's bounds, every register access against the register model, nothing lost and no hang
// (each phase drains, the test ends idle).
class hk_test_qos_badprog extends hk_test_qos_base;
  int unsigned window;

  function new();
    super.new("qos_badprog");
    max_cycles = 400_000;
    window = 3000;
  endfunction

  task run_traffic(int unsigned cycles);
    feed_rd[0] = 6;
    feed_wr[0] = 6;
    start_feeding();
    wait_cycles(cycles);
    stop_feeding();
    wait_mgr_idle(0);
  endtask

  // Rate window of a bucket whose depth is below its request cost: between
  // R x C / (C + RATE_INT + 1) and R over the window (with the page's window terms).
  task shallow_window(string tag, int unsigned d, bit bytes, bit [23:0] r, longint dp,
                      longint cost);
    longint unsigned c0;
    longint unsigned na;
    longint unsigned nb;
    real a;
    real lo;
    real hi;
    env.model.qos[0].log_on = 1'b1;
    feed_rd[0] = (d == RD) ? 24 : 0;
    feed_wr[0] = (d == WR) ? 24 : 0;
    start_feeding();
    wait_cycles(300);
    c0 = hk_dv_cfg::cycle() + 1;
    wait_cycles(window + 2);
    stop_feeding();
    admitted(0, d, c0, c0 + 64'(window), na, nb);
    a = bytes ? real'(nb) : real'(na);
    hi = rate_of(r) * real'(window) + real'(dp + cost) + 1.0;
    lo = rate_of(r) * real'(cost) / real'(cost + longint'(r[23:16]) + 1) * real'(window) -
        real'(cost + 2);
    $display(
        "HK_PERF qos_badprog %s %s %s: %0.0f in %0d cycles (%0.4f per cycle), programmed %0.4f, depth %0d, allowed %0.1f .. %0.1f",
        tag, (d == RD) ? "read" : "write", bytes ? "bytes" : "transactions", a, window,
        a / real'(window), rate_of(r), dp, lo, hi);
    if (a < lo || a > hi)
      error($sformatf("%s: %0.0f admitted, outside %0.1f .. %0.1f", tag, a, lo, hi));
    wait_mgr_idle(0);
    env.model.qos[0].log_on = 1'b0;
  endtask

  virtual task body();
    real f;
    bit [31:0] en_all;
    f = real'(fab_bytes());
    en_all = 32'h0000_0303;  // byte and transaction buckets of both directions
    // ---- rate0
    for (int unsigned d = 0; d < 2; d++) begin
      qwr(0,
          (d == RD) ? hk_qos_reg_model::OFS_RD_BYTES_DEPTH : hk_qos_reg_model::OFS_WR_BYTES_DEPTH,
          32'd100);
      qwr(0, (d == RD) ? hk_qos_reg_model::OFS_RD_TXNS_DEPTH : hk_qos_reg_model::OFS_WR_TXNS_DEPTH,
          32'd1);
    end
    set_ctrl(0, en_all);
    qchk(0, hk_qos_reg_model::OFS_STATUS);
    env.model.qos[0].clear_stats();
    run_traffic(1500);
    $display(
        "HK_PERF qos_badprog rate0: %0d reads and %0d writes admitted, %0d / %0d cycles held by the regulator",
        env.model.qos[0].adm_n[RD], env.model.qos[0].adm_n[WR], env.model.qos[0].held_cycles[RD],
        env.model.qos[0].held_cycles[WR]);
    if (env.model.qos[0].held_cycles[RD] != 0 || env.model.qos[0].held_cycles[WR] != 0)
      error("rate 0: the regulator held requests although a rate of 0 does not limit");
    if (env.model.qos[0].adm_n[RD] == 0 || env.model.qos[0].adm_n[WR] == 0)
      error("rate 0: no traffic");
    qchk(0, hk_qos_reg_model::OFS_RD_BYTES_LEVEL);
    regulator_off(0);
    // ---- limit0
    env.sub_cfg[target].r_lat_min = 20;
    env.sub_cfg[target].r_lat_max = 20;
    env.sub_cfg[target].b_lat_min = 20;
    env.sub_cfg[target].b_lat_max = 20;
    set_limits(0, 0, 0);
    set_ctrl(0, 32'h0000_0404);
    qchk(0, hk_qos_reg_model::OFS_STATUS);
    env.model.qos[0].clear_stats();
    run_traffic(1500);
    $display("HK_PERF qos_badprog limit0: highest counts %0d / %0d", env.model.qos[0].max_cnt[RD],
             env.model.qos[0].max_cnt[WR]);
    if (env.model.qos[0].max_cnt[RD] != 1 || env.model.qos[0].max_cnt[WR] != 1)
      error($sformatf(
            "limit 0: highest counts %0d / %0d, expected 1 / 1 (a limit of 0 acts as 1)",
            env.model.qos[0].max_cnt[RD],
            env.model.qos[0].max_cnt[WR]
            ));
    regulator_off(0);
    env.sub_cfg[target].r_lat_min = 0;
    env.sub_cfg[target].r_lat_max = 0;
    env.sub_cfg[target].b_lat_min = 0;
    env.sub_cfg[target].b_lat_max = 0;
    // ---- depth0
    program_bucket(0, RD, 1'b1, rate_fix(0.2 * f), 0);
    program_bucket(0, WR, 1'b0, rate_fix(0.05), 0);
    shallow_window("depth0", RD, 1'b1, rate_fix(0.2 * f), 0, longint'(burst_cost(0)));
    shallow_window("depth0", WR, 1'b0, rate_fix(0.05), 0, 1);
    regulator_off(0);
    // ---- shallow
    program_bucket(0, RD, 1'b1, rate_fix(0.3 * f), burst_cost(0) / 2);
    program_bucket(0, WR, 1'b1, rate_fix(0.15 * f), 1);
    shallow_window("shallow", RD, 1'b1, rate_fix(0.3 * f), longint'(burst_cost(0)) / 2,
                   longint'(burst_cost(0)));
    shallow_window("shallow", WR, 1'b1, rate_fix(0.15 * f), 1, longint'(burst_cost(0)));
    regulator_off(0);
    // ---- clamp
    env.sub_cfg[target].r_lat_min = 50;
    env.sub_cfg[target].r_lat_max = 50;
    feed_qos[0] = 4'd1;
    qwr(0, hk_qos_reg_model::OFS_LAT_TARGET, {16'd0, 16'd10});
    qwr(0, hk_qos_reg_model::OFS_LAT_CFG, {21'd0, 3'd2, 3'd0, 5'd0});
    qwr(0, hk_qos_reg_model::OFS_ELEV, {16'd0, 4'd0, 4'd0, 4'd2, 4'd6});
    set_ctrl(0, ctrl_bit(RD, hk_qos_reg_model::CTRL_LAT_EN));
    begin
      int unsigned g0;
      bit [15:0] seen;
      g0 = cnt.n_grants(hk_arb_counter::CH_R);
      run_traffic(2000);
      seen = '0;
      for (int unsigned g = g0; g < cnt.grants[hk_arb_counter::CH_R].size(); g++)
      if (cnt.grants[hk_arb_counter::CH_R][g].mgr == 0)
        seen[cnt.grants[hk_arb_counter::CH_R][g].qos] = 1'b1;
      $display("HK_PERF qos_badprog clamp: AxQOS values of manager 0's reads 0x%04h", seen);
      if ((seen & ~16'h0042) != 0 || !seen[6])
        error($sformatf(
              "clamp: reads carried AxQOS 0x%04h, expected 1 and 6 only (6 at least once)", seen));
    end
    qchk(0, hk_qos_reg_model::OFS_LAT_CFG);
    qchk(0, hk_qos_reg_model::OFS_STATUS);
    regulator_off(0);
    env.sub_cfg[target].r_lat_min = 0;
    env.sub_cfg[target].r_lat_max = 0;
    qwr(0, hk_qos_reg_model::OFS_LAT_CFG, {21'd0, 3'd0, 3'd0, 5'd31});
    qchk(0, hk_qos_reg_model::OFS_LAT_CFG);
    qwr(0, hk_qos_reg_model::OFS_STATUS, 32'h3);
    // ---- live
    qwr(0, hk_qos_reg_model::OFS_RD_BYTES_DEPTH, 32'(4 * burst_cost(0)));
    qwr(0, hk_qos_reg_model::OFS_RD_BYTES_RATE, 32'(rate_fix(0.4 * f)));
    qwr(0, hk_qos_reg_model::OFS_WR_TXNS_DEPTH, 32'd4);
    qwr(0, hk_qos_reg_model::OFS_WR_TXNS_RATE, 32'(rate_fix(0.03)));
    set_limits(0, 8, 8);
    set_ctrl(0, ctrl_bit(RD, hk_qos_reg_model::CTRL_BYTES_EN));
    feed_rd[0] = 6;
    feed_wr[0] = 6;
    start_feeding();
    wait_cycles(500);
    set_ctrl(0, ctrl_sh[0] | ctrl_bit(WR, hk_qos_reg_model::CTRL_TXNS_EN));
    wait_cycles(300);
    qwr(0, hk_qos_reg_model::OFS_RD_BYTES_DEPTH, 32'd0);
    wait_cycles(300);
    set_ctrl(0, ctrl_sh[0] | 32'h0000_0404);
    set_limits(0, 1, 1);
    wait_cycles(300);
    set_limits(0, 0, 0);
    wait_cycles(300);
    set_ctrl(0, ctrl_sh[0] & ~32'h0000_0404);
    wait_cycles(300);
    stop_feeding();
    wait_mgr_idle(0);
    regulator_off(0);
    // ---- regs
    begin
      bit [31:0] d;
      bit e;
      if (hk_dv_cfg::num_mgr < 8) begin
        qrd(hk_dv_cfg::num_mgr, hk_qos_reg_model::OFS_CTRL, d, e);
        if (!e) error("a read of a block of a manager that does not exist gave no PSLVERR");
        qwr(hk_dv_cfg::num_mgr, hk_qos_reg_model::OFS_CTRL, 32'h1F1F);
      end
      qrd(0, 7'h58, d, e);
      if (!e) error("a read of unmapped offset 0x58 gave no PSLVERR");
      qwr(0, 7'h7C, 32'hFFFF_FFFF);
      qwr(0, hk_qos_reg_model::OFS_OUT_COUNT, 32'hFFFF_FFFF);
      qwr(0, hk_qos_reg_model::OFS_RD_BYTES_LEVEL, 32'h1234);
      qchk(0, hk_qos_reg_model::OFS_OUT_COUNT);
      qchk(0, hk_qos_reg_model::OFS_CTRL);
    end
    // Nothing hangs: a last burst of traffic with the regulator off.
    run_traffic(500);
  endtask
endclass
