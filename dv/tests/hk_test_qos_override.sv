// Hickory-AXI test qos_override: the per-direction AxQOS override (QoS regulator page,
// "Presented AxQOS"; registers chapter, QOS_CTRL.RD_OVR_EN / WR_OVR_EN, QOS_OVR). Managers 0 and
// 1 stream reads and writes with a random AxQOS per request to the target subordinate.
//   ovr:    manager 0 with RD_OVR = 7 and WR_OVR = 1 (one raised, one lowered below most
//           requests: the override replaces AxQOS, it is the base of the elevation), manager 1
//           without;
//   elev:   manager 0 with RD_OVR = 3 and a read elevation from 6 (slow subordinate, target 20
//           cycles): reads carry max(3, level), i.e. 6 and above while elevated, 3 otherwise;
//   off:    both overrides off again: every request keeps its own AxQOS.
// Checks: every AxQOS at the subordinate port against hk_qos_model (the scoreboard); per phase
// at the port: every AR of manager 0 carries the override (ovr: exactly 7; AW exactly 1; elev:
// 3 or at least 6), manager 1's AxQOS values vary (its requests are not overridden); in off,
// manager 0's values vary again.
class hk_test_qos_override extends hk_test_qos_base;
  function new();
    super.new("qos_override");
    max_cycles = 300_000;
  endfunction

  // Distinct AxQOS values of manager m's grants on channel c from grant g0, and whether all
  // of them are in the allowed set.
  function int unsigned qos_values(int c, int unsigned m, int unsigned g0, bit [15:0] allowed,
                                   output bit all_in, output int unsigned n);
    bit [15:0] seen;
    seen = '0;
    n = 0;
    for (int unsigned g = g0; g < cnt.grants[c].size(); g++) begin
      if (cnt.grants[c][g].mgr != m) continue;
      seen[cnt.grants[c][g].qos] = 1'b1;
      n++;
    end
    all_in = (seen & ~allowed) == 0;
    return $countones(seen);
  endfunction

  task check_phase(string tag, int unsigned g0[2], bit [15:0] rd_ok, bit [15:0] wr_ok,
                   int unsigned rd_min_vals, int unsigned wr_min_vals);
    for (int c = 0; c < 2; c++) begin
      bit all_in;
      int unsigned n;
      int unsigned v;
      bit [15:0] ok;
      int unsigned min_vals;
      ok = (c == hk_arb_counter::CH_R) ? rd_ok : wr_ok;
      min_vals = (c == hk_arb_counter::CH_R) ? rd_min_vals : wr_min_vals;
      v = qos_values(c, 0, g0[c], ok, all_in, n);
      $display("HK_PERF qos_override %s mgr0 %s: %0d requests, %0d distinct AxQOS values", tag,
               (c == hk_arb_counter::CH_R) ? "AR" : "AW", n, v);
      if (n == 0) error($sformatf("%s: no request of manager 0 at the subordinate", tag));
      if (!all_in)
        error($sformatf(
              "%s: manager 0 %s carried AxQOS outside 0x%04h",
              tag,
              (c == hk_arb_counter::CH_R) ? "AR" : "AW",
              ok
              ));
      if (v < min_vals)
        error($sformatf(
              "%s: manager 0 %s showed %0d AxQOS values, expected at least %0d",
              tag,
              (c == hk_arb_counter::CH_R) ? "AR" : "AW",
              v,
              min_vals
              ));
      v = qos_values(c, 1, g0[c], '1, all_in, n);
      if (v < 4)
        error($sformatf("%s: manager 1 (no override) showed only %0d AxQOS values", tag, v));
    end
  endtask

  virtual task body();
    int unsigned g0[2];
    bit [31:0] ovr_en;
    ovr_en = ctrl_bit(RD, hk_qos_reg_model::CTRL_OVR_EN) |
        ctrl_bit(WR, hk_qos_reg_model::CTRL_OVR_EN);
    for (int unsigned m = 0; m < 2; m++) feed_rand_qos[m] = 1'b1;
    // ---- ovr
    qwr(0, hk_qos_reg_model::OFS_OVR, {24'd0, 4'd1, 4'd7});
    set_ctrl(0, ovr_en);
    qchk(0, hk_qos_reg_model::OFS_CTRL);
    for (int c = 0; c < 2; c++) g0[c] = cnt.n_grants(c);
    for (int unsigned m = 0; m < 2; m++) begin
      feed_rd[m] = 4;
      feed_wr[m] = 4;
    end
    start_feeding();
    wait_cycles(2000);
    stop_feeding();
    wait_mgr_idle(0);
    wait_mgr_idle(1);
    check_phase("ovr", g0, 16'h0080, 16'h0002, 1, 1);
    // ---- elev: read override 3, elevation from 6 while the subordinate is slow.
    env.sub_cfg[target].r_lat_min = 50;
    env.sub_cfg[target].r_lat_max = 70;
    qwr(0, hk_qos_reg_model::OFS_OVR, {24'd0, 4'd1, 4'd3});
    qwr(0, hk_qos_reg_model::OFS_LAT_TARGET, {16'd0, 16'd20});
    qwr(0, hk_qos_reg_model::OFS_LAT_CFG, {21'd0, 3'd0, 3'd0, 5'd6});
    qwr(0, hk_qos_reg_model::OFS_ELEV, {16'd0, 4'd0, 4'd0, 4'd8, 4'd6});
    set_ctrl(0, ovr_en | ctrl_bit(RD, hk_qos_reg_model::CTRL_LAT_EN));
    for (int c = 0; c < 2; c++) g0[c] = cnt.n_grants(c);
    for (int unsigned m = 0; m < 2; m++) begin
      feed_rd[m] = 4;
      feed_wr[m] = 4;
    end
    start_feeding();
    wait_cycles(3000);
    env.sub_cfg[target].r_lat_min = 0;
    env.sub_cfg[target].r_lat_max = 0;
    wait_cycles(2000);
    stop_feeding();
    wait_mgr_idle(0);
    wait_mgr_idle(1);
    check_phase("elev", g0, 16'h01C8, 16'h0002, 2, 1);
    qchk(0, hk_qos_reg_model::OFS_STATUS);
    // ---- off
    set_ctrl(0, '0);
    for (int c = 0; c < 2; c++) g0[c] = cnt.n_grants(c);
    for (int unsigned m = 0; m < 2; m++) begin
      feed_rd[m] = 4;
      feed_wr[m] = 4;
    end
    start_feeding();
    wait_cycles(2000);
    stop_feeding();
    wait_mgr_idle(0);
    wait_mgr_idle(1);
    check_phase("off", g0, '1, '1, 4, 4);
  endtask
endclass
