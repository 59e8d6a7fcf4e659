// Hickory-AXI test perf_causes: the regulator-stall and firewall-drain counters with regulation
// and denials on, every other counter against the model as in perf_count (performance monitor
// page, "Stall causes"; QoS regulator page, "Token buckets"; firewall page, "Events").
// - QoS: manager 0's byte buckets for reads and writes at an integral rate of 2 bytes per cycle
//   and a depth of 128 bytes, so that most of its bursts wait at the regulator;
// - firewall: a subordinate at the fabric width and clock (the target) gets one region over its
//   first two pages that manager 1 may neither read nor write (default action allow): its
//   requests there are denied (DECERR, W beats drained), manager 0's pass;
// - the groups are bound to manager 0's and the target's read and write sources (no filter),
//   cleared and started; both managers send random bursts to the target's first four pages
//   with random backpressure; after the drain the monitor is stopped and read.
// Checks, on the design's values (hk_perf_env::check_design): STALL_QOS of manager 0 equals the
// QoS model's held cycles (exact gate closed) over the window, STALL_FW of the target lies
// within the bounds of the firewall scoreboard's denials and is not 0, the other sources' are
// 0; identity, TXNS, TXN_BEATS and CYC_XFER against the port count; every other counter
// against the model.
class hk_test_perf_causes extends hk_test_mon_base;
  localparam bit [23:0] RATE = 24'h02_0000;  // 2.0 bytes per cycle, 8.16 fixed point
  localparam int unsigned DEPTH = 128;
  int unsigned tgt;
  int unsigned n_per_mgr;
  hk_fw_prog   prog;

  function new();
    super.new("perf_causes");
    n_per_mgr = (hk_dv_cfg::num_mgr > 2) ? 40 : 150;
    max_cycles = 600_000;
    decerr_pct = 0;
    // Minima from the body: n_per_mgr bursts per manager of managers 0 and 1, half of them
    // reads; one snapshot after the drain reading every counter of the four groups (28 of
    // their 30 words exact), each enabled from the clear; every group's causes checked and
    // every group's transactions and beats counted (no filter).
    min_rd = 64'(2 * n_per_mgr / 4);
    min_wr = min_rd;
    min_beats = 64'(2 * n_per_mgr);
    min_perf_words = 64'(4 * 28);
    min_dsn_identity = 4;
    min_dsn_counts = 4;
  endfunction

  virtual function void configure();
    env.profile_random(40);
  endfunction

  function void pick_target();
    tgt = 0;
    for (int s = int'(hk_dv_cfg::num_sub) - 1; s >= 0; s--) begin
      if (!hk_dv_cfg::sub_port_async[s] && hk_dv_cfg::sub_port_data_w[s] == hk_dv_cfg::data_w)
        tgt = s;
    end
  endfunction

  function bit [63:0] tgt_base();
    return hk_dv_cfg::rule_base[hk_dv_cfg::rule_of_sub(tgt)];
  endfunction

  task program_qos(int unsigned m);
    for (int unsigned d = 0; d < 2; d++) begin
      bit [6:0] ofs;
      ofs = (d == 0) ? hk_qos_reg_model::OFS_RD_BYTES_RATE : hk_qos_reg_model::OFS_WR_BYTES_RATE;
      env.reg_write(hk_qos_reg_model::reg_addr(m, ofs + 7'h04), 32'(DEPTH));
      env.reg_write(hk_qos_reg_model::reg_addr(m, ofs), 32'(RATE));
    end
    env.reg_write(hk_qos_reg_model::reg_addr(m, hk_qos_reg_model::OFS_CTRL),
                  (32'd1 << hk_qos_reg_model::CTRL_BYTES_EN) |
                  (32'd1 << (hk_qos_reg_model::CTRL_WR + hk_qos_reg_model::CTRL_BYTES_EN)));
  endtask

  task program_fw();
    hk_fw_table t;
    bit ok;
    bit [15:0] allow;
    bit [31:0] p0;
    t = new(hk_dv_cfg::fw_regions, hk_dv_cfg::num_fmgr, hk_dv_cfg::addr_w);
    t.default_allow = 1'b1;
    allow = 16'((32'd1 << hk_dv_cfg::num_fmgr) - 32'd1) & ~16'd2;
    p0 = 32'(tgt_base() >> 12);
    t.en[0] = 1'b1;
    t.base[0] = p0;
    t.limit[0] = p0 + 1;
    t.rd_mask[0] = allow;
    t.wr_mask[0] = allow;
    t.adm[0] = 6'b111111;
    prog.load_table(tgt, t, 4 * hk_dv_cfg::fw_regions * hk_dv_cfg::fw_regions + 2000, ok);
    if (!ok) error($sformatf("subordinate %0d: the firewall commit did not complete", tgt));
  endtask

  virtual task body();
    if (!hk_dv_cfg::has_fw) begin
      error("the design has no firewall");
      return;
    end
    prog = new(env);
    pick_target();
    hot_pages = 4;
    hot_pct   = 100;
    program_qos(0);
    program_fw();
    pe.perf_ctrl(1'b0);
    pe.grp_wr(0, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(1'b1, 1'b0, 0, 1'b0));
    pe.grp_wr(1, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(1'b1, 1'b0, 0, 1'b1));
    pe.grp_wr(2, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(1'b1, 1'b1, tgt, 1'b0));
    pe.grp_wr(3, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(1'b1, 1'b1, tgt, 1'b1));
    for (int unsigned g = 4; g < pe.pm.n_grp; g++)
      pe.grp_wr(g, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(1'b0, 1'b0, 0, 1'b0));
    pe.perf_cmd(1'b0, 1'b1);
    pe.perf_ctrl(1'b1);
    for (int unsigned i = 0; i < n_per_mgr; i++) begin
      for (int unsigned m = 0; m < 2; m++) env.send(rand_txn_to(m, chance(50), tgt));
    end
    env.wait_idle(drain_cycles);
    pe.perf_ctrl(1'b0);
    freeze_and_check("after the drain", 1'b1);
    report_causes();
  endtask

  // The figures behind the checks, and the directed expectations: the regulator held manager
  // 0 and the firewall denied manager 1 (else the counters were checked against nothing).
  function void report_causes();
    longint unsigned q [2];
    longint unsigned lo[2];
    longint unsigned hi[2];
    for (int d = 0; d < 2; d++) begin
      q[d] = pe.pm.qos_held_snap[0][d] - pe.pm.qos_held_clr[0][d];
      pe.stall_fw_bounds(tgt, d[0], lo[d], hi[d]);
      $display("%s", $sformatf({"HK_INFO %s: %s: regulator held manager 0 in %0d cycles, ",
                                "STALL_QOS %0d; denials at subordinate %0d bound STALL_FW to ",
                                "%0d..%0d, read %0d"}, name, (d == 0) ? "reads" : "writes", q[d],
                                 pe.dsn[hk_perf_map::cnt_addr(d, hk_perf_map::C_STALL_QOS)], tgt,
                                 lo[d], hi[d], pe.dsn[hk_perf_map::cnt_addr(
                                 2+d, hk_perf_map::C_STALL_FW)]));
      if (q[d] == 0)
        error($sformatf("the regulator never held manager 0's %s", (d == 0) ? "reads" : "writes"));
      if (lo[d] == 0)
        error($sformatf("the firewall denied none of manager 1's %s", (d == 0) ? "reads" : "writes"
              ));
    end
  endfunction
endclass
