// Hickory-AXI test qos_outstanding: the QoS regulator's outstanding-count limits (QoS regulator
// page, "Outstanding limits"). Two direct managers stream reads and writes to a subordinate that
// answers after 30 to 60 cycles, so that their outstanding counts build up.
//   limit:   manager 0 read limit 3, write limit 2; manager 1 read limit 1, write limit 2;
//   lower:   both limits of manager 0 at 12, traffic until at least 8 reads and 8 writes are
//            outstanding, then lowered at run time to 2 (reads) and 1 (writes): new requests
//            stall until the counts fall below the new limits, nothing is lost;
//   raise:   the limits raised to 6 under traffic; then disabled: the counts pass them.
// Checks: hk_qos_model counts every admission and completion at the ports and reports a count
// above its limit in any cycle (after a lowering: above the count then plus the held requests,
// until it has fallen to the limit), and an admission while its gate was closed;
// hk_qos_chk asserts the same at the regulator's ports; per phase the highest count seen equals
// the limit (the limit is reached, so it is what holds the requests); after the lowering the
// counts reach the new limits and no read or write is admitted until they do, except a held
// one; QOS_OUT_COUNT read against the model where the count was stable; the scoreboard (nothing
// lost or duplicated); the drain completes.
class hk_test_qos_outstanding extends hk_test_qos_base;
  localparam bit [31:0] OUT_EN = 32'h0000_0404;  // RD_OUT_EN | WR_OUT_EN

  function new();
    super.new("qos_outstanding");
    max_cycles = 400_000;
  endfunction

  virtual function void configure();
    super.configure();
    env.sub_cfg[target].r_lat_min = 30;
    env.sub_cfg[target].r_lat_max = 60;
    env.sub_cfg[target].b_lat_min = 30;
    env.sub_cfg[target].b_lat_max = 60;
    // In order: hk_arb_counter pairs R beats with ARs in order.
    env.sub_cfg[target].reorder   = 1'b0;
  endfunction

  task expect_max(string tag, int unsigned m, int unsigned d, int unsigned lim);
    longint unsigned mx;
    mx = env.model.qos[m].max_cnt[d];
    $display("HK_PERF qos_outstanding %s mgr%0d: highest %s count %0d, limit %0d", tag, m,
             (d == RD) ? "read" : "write", mx, lim);
    if (mx != 64'(lim))
      error($sformatf(
            "%s: manager %0d's highest %s count %0d, the limit %0d",
            tag,
            m,
            (d == RD) ? "read" : "write",
            mx,
            lim
            ));
  endtask

  virtual task body();
    int unsigned hi;
    longint unsigned c_low;
    longint unsigned n_adm[2];
    int unsigned at_low[2];
    hi = (hk_dv_cfg::max_out_rd >= 16) ? 12 : 3;
    // ---- limit: programmed with the managers idle.
    set_limits(0, 3, 2);
    set_ctrl(0, OUT_EN);
    set_limits(1, 1, 2);
    set_ctrl(1, OUT_EN);
    for (int unsigned m = 0; m < 2; m++) begin
      env.model.qos[m].clear_stats();
      feed_rd[m] = 10;
      feed_wr[m] = 10;
    end
    start_feeding();
    wait_cycles(3000);
    qchk(0, hk_qos_reg_model::OFS_OUT_COUNT);
    qchk(0, hk_qos_reg_model::OFS_STATUS);
    expect_max("limit", 0, RD, 3);
    expect_max("limit", 0, WR, 2);
    expect_max("limit", 1, RD, 1);
    expect_max("limit", 1, WR, 2);
    stop_feeding();
    wait_mgr_idle(0);
    wait_mgr_idle(1);
    qchk(0, hk_qos_reg_model::OFS_OUT_COUNT);
    // ---- lower: limits of manager 0 at hi, lowered under traffic.
    set_ctrl(1, '0);
    set_limits(0, hi, hi);
    env.model.qos[0].clear_stats();
    feed_rd[0] = 16;
    feed_wr[0] = 16;
    start_feeding();
    begin
      int unsigned n;
      n = 0;
      while ((env.model.qos[0].cnt[RD] < hi - hi / 4 || env.model.qos[0].cnt[WR] < hi - hi / 4) && n < 5000) begin
        wait_cycles(1);
        n++;
      end
      if (n >= 5000)
        error($sformatf(
              "the outstanding counts reached only %0d / %0d (limits %0d)",
              env.model.qos[0].cnt[RD],
              env.model.qos[0].cnt[WR],
              hi
              ));
    end
    at_low[RD] = env.model.qos[0].cnt[RD];
    at_low[WR] = env.model.qos[0].cnt[WR];
    set_limits(0, 2, 1);
    c_low = hk_dv_cfg::cycle();
    env.model.qos[0].log_on = 1'b1;
    env.model.qos[0].clear_stats();
    // Until each count has fallen below its new limit, at most one held request is admitted.
    begin
      longint unsigned t_rd;
      longint unsigned t_wr;
      longint unsigned nb;
      t_rd = 0;
      t_wr = 0;
      for (int unsigned n = 0; n < 20000 && (t_rd == 0 || t_wr == 0); n++) begin
        wait_cycles(1);
        if (t_rd == 0 && env.model.qos[0].cnt[RD] < 2) t_rd = hk_dv_cfg::cycle();
        if (t_wr == 0 && env.model.qos[0].cnt[WR] < 1) t_wr = hk_dv_cfg::cycle();
      end
      if (t_rd == 0 || t_wr == 0) error("the counts did not fall below the lowered limits");
      admitted(0, RD, c_low, t_rd, n_adm[RD], nb);
      admitted(0, WR, c_low, t_wr, n_adm[WR], nb);
      $display("%s", $sformatf({"HK_PERF qos_outstanding lower: counts %0d / %0d at the lowering ",
                                "to 2 / 1; %0d reads and %0d writes admitted until they fell ",
                                "below (%0d and %0d cycles)"}, at_low[RD], at_low[WR], n_adm[RD],
                                 n_adm[WR], t_rd - c_low, t_wr - c_low));
      if (n_adm[RD] > 2 || n_adm[WR] > 1)
        error($sformatf(
              "%0d reads and %0d writes admitted after the limits were lowered below the counts",
              n_adm[RD],
              n_adm[WR]
              ));
    end
    // From here on the counts stay within the lowered limits.
    env.model.qos[0].clear_stats();
    wait_cycles(2000);
    expect_max("lower", 0, RD, 2);
    expect_max("lower", 0, WR, 1);
    // ---- raise, then disable, under traffic.
    env.model.qos[0].clear_stats();
    set_limits(0, 6, 6);
    wait_cycles(2000);
    if (hk_dv_cfg::max_out_rd > 6) expect_max("raise", 0, RD, 6);
    env.model.qos[0].clear_stats();
    set_ctrl(0, '0);
    wait_cycles(2000);
    $display("HK_PERF qos_outstanding off: highest counts %0d / %0d with the limits disabled",
             env.model.qos[0].max_cnt[RD], env.model.qos[0].max_cnt[WR]);
    if (hk_dv_cfg::max_out_rd > 6 && env.model.qos[0].max_cnt[RD] <= 6)
      error("with the read limit disabled the read count never passed 6");
    env.model.qos[0].log_on = 1'b0;
    stop_feeding();
    wait_mgr_idle(0);
    qchk(0, hk_qos_reg_model::OFS_OUT_COUNT);
  endtask
endclass
