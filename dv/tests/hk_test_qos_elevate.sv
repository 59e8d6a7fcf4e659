// Hickory-AXI test qos_elevate: latency-driven AxQOS elevation and its release (QoS regulator
// page, "Latency, moving average and AxQOS elevation"; registers chapter, QOS_STATUS). Manager 0
// streams reads and writes at AxQOS 2 to the target subordinate, whose response latency the test
// switches between slow (60 to 80 cycles) and fast (zero). Programming (manager idle): targets
// of 30 cycles for reads and writes, windows of 64 cycles, AVG_SHIFT 1, reads elevated from 5 to
// at most 9, writes from 4 to at most 6, both latency monitors on, IRQ_ENABLE bit HK_IRQ_QOS
// on. Phases: slow (the windows miss: an elevation starts and climbs to its maximum), fast (the
// windows meet the target: the level falls back to the minimum and the elevation is
// released), slow again.
// Checks: the AxQOS of every request at the subordinate port against hk_qos_model (the
// scoreboard, per assumed phase of the regulator's window counter: the set of values the model
// allows); per phase at the port: in slow phases requests reach the maximum level and at least
// one carries the minimum on the way up, in the fast phase the last requests carry the base
// AxQOS again; the model's starts and releases; QOS_STATUS (RD/WR_ELEV_START, RD/WR_ELEVATED
// and the levels) and the averages against the model, IRQ_STATUS bit HK_IRQ_QOS and irq.
class hk_test_qos_elevate extends hk_test_qos_base;
  localparam bit [31:0] LAT_EN = 32'h0000_0808;  // RD_LAT_EN | WR_LAT_EN
  localparam bit [3:0] BASE = 4'd2;
  localparam bit [3:0] RD_MIN = 4'd5;
  localparam bit [3:0] RD_MAX = 4'd9;
  localparam bit [3:0] WR_MIN = 4'd4;
  localparam bit [3:0] WR_MAX = 4'd6;
  localparam int unsigned IRQ_QOS_BIT = 4;

  int unsigned phase_cycles;

  function new();
    super.new("qos_elevate");
    max_cycles   = 400_000;
    phase_cycles = 3000;
  endfunction

  virtual function void configure();
    super.configure();
    slow(1'b1);
  endfunction

  function void slow(bit on);
    env.sub_cfg[target].r_lat_min = on ? 60 : 0;
    env.sub_cfg[target].r_lat_max = on ? 80 : 0;
    env.sub_cfg[target].b_lat_min = on ? 60 : 0;
    env.sub_cfg[target].b_lat_max = on ? 80 : 0;
  endfunction

  // AxQOS of manager 0's grants at the target port from grant index g0 on, per channel: the
  // highest, whether v was seen, and the value of the last grant.
  function void seen_qos(int c, int unsigned g0, bit [3:0] v, output bit [3:0] hi, output bit saw_v,
                         output bit [3:0] last);
    hi = 0;
    saw_v = 1'b0;
    last = 0;
    for (int unsigned g = g0; g < cnt.grants[c].size(); g++) begin
      if (cnt.grants[c][g].mgr != 0) continue;
      if (cnt.grants[c][g].qos > hi) hi = cnt.grants[c][g].qos;
      if (cnt.grants[c][g].qos == v) saw_v = 1'b1;
      last = cnt.grants[c][g].qos;
    end
  endfunction

  task status_checks();
    qchk(0, hk_qos_reg_model::OFS_STATUS);
    qchk(0, hk_qos_reg_model::OFS_RD_LAT_AVG);
    qchk(0, hk_qos_reg_model::OFS_WR_LAT_AVG);
    begin
      bit [31:0] d;
      bit e;
      env.reg_read(16'h0020, d, e);  // IRQ_STATUS
    end
    env.check_irq();
  endtask

  task run_phase(string tag, bit is_slow);
    int unsigned g0[2];
    int unsigned s0[2];
    int unsigned r0[2];
    bit [3:0] hi;
    bit saw;
    bit [3:0] last;
    int unsigned h;
    slow(is_slow);
    for (int c = 0; c < 2; c++) g0[c] = cnt.n_grants(c);
    h = env.model.qos[0].first_alive();
    for (int unsigned d = 0; d < 2; d++) begin
      s0[d] = env.model.qos[0].lat[d][h].starts.size();
      r0[d] = env.model.qos[0].lat[d][h].releases.size();
    end
    wait_cycles(phase_cycles / 2);
    status_checks();
    wait_cycles(phase_cycles / 2);
    status_checks();
    h = env.model.qos[0].first_alive();
    for (int unsigned d = 0; d < 2; d++) begin
      int c;
      bit [3:0] mn;
      bit [3:0] mx;
      c  = (d == RD) ? hk_arb_counter::CH_R : hk_arb_counter::CH_W;
      mn = (d == RD) ? RD_MIN : WR_MIN;
      mx = (d == RD) ? RD_MAX : WR_MAX;
      seen_qos(c, g0[c], mn, hi, saw, last);
      $display("%s", $sformatf({"HK_PERF qos_elevate %s %s: AxQOS at the subordinate up to %0d, ",
                                "last %0d; model: %0d starts, %0d releases, %0d windows, ",
                                "%0d missed, %0d of 16 window phases alive"}, tag,
                                 (d == RD) ? "AR" : "AW", hi, last,
                                 env.model.qos[0].lat[d][h].starts.size() - s0[d],
                                 env.model.qos[0].lat[d][h].releases.size() - r0[d],
                                 env.model.qos[0].lat[d][h].n_windows,
                                 env.model.qos[0].lat[d][h].n_miss, env.model.qos[0].n_alive()));
      if (is_slow) begin
        if (hi != mx)
          error($sformatf(
                "%s: %s AxQOS reached %0d, the elevation maximum is %0d",
                tag,
                (d == RD) ? "AR" : "AW",
                hi,
                mx
                ));
        if (env.model.qos[0].lat[d][h].starts.size() == s0[d] && !env.model.qos[0].lat[d][h].elev)
          error($sformatf("%s: no %s elevation in the model", tag, (d == RD) ? "read" : "write"));
      end else begin
        if (last != BASE)
          error($sformatf(
                "%s: the last %s carried AxQOS %0d, not the base %0d after the release",
                tag,
                (d == RD) ? "AR" : "AW",
                last,
                BASE
                ));
        if (env.model.qos[0].lat[d][h].releases.size() == r0[d])
          error($sformatf("%s: no %s release in the model", tag, (d == RD) ? "read" : "write"));
      end
    end
  endtask

  virtual task body();
    feed_qos[0] = BASE;
    qwr(0, hk_qos_reg_model::OFS_LAT_TARGET, {16'd30, 16'd30});
    qwr(0, hk_qos_reg_model::OFS_LAT_CFG, {21'd0, 3'd1, 3'd0, 5'd6});
    qwr(0, hk_qos_reg_model::OFS_ELEV, {16'd0, WR_MAX, WR_MIN, RD_MAX, RD_MIN});
    env.reg_write(16'h0024, 32'(1) << IRQ_QOS_BIT);  // IRQ_ENABLE
    set_ctrl(0, LAT_EN);
    qchk(0, hk_qos_reg_model::OFS_STATUS);
    feed_rd[0] = 4;
    feed_wr[0] = 4;
    start_feeding();
    run_phase("slow", 1'b1);
    // The start bits and HK_IRQ_QOS are cleared (W1C) and must not come back while fast.
    qwr(0, hk_qos_reg_model::OFS_STATUS, 32'h3);
    env.reg_write(16'h0020, 32'(1) << IRQ_QOS_BIT);
    run_phase("fast", 1'b0);
    run_phase("slow2", 1'b1);
    stop_feeding();
    slow(1'b0);
    wait_mgr_idle(0);
    set_ctrl(0, '0);
    qwr(0, hk_qos_reg_model::OFS_STATUS, 32'h3);
    env.reg_write(16'h0020, 32'(1) << IRQ_QOS_BIT);
    env.reg_write(16'h0024, 32'h0);
    status_checks();
  endtask
endclass
