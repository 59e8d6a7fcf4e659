// Hickory-AXI QoS test base: shared stimulus, programming and measurement of the QoS regulator
// tests (QoS regulator page; registers chapter, "QoS regulator registers").
// - Managers under test are the direct ports (synchronous, at the fabric width: smartnic-main
//   managers 0 to 3, bringup-min 0 and 1), whose manager port is the regulator's interface, so
//   that hk_qos_model (in the reference model) sees the regulator's admissions and
//   completions exactly; the others stay idle unless a test says otherwise.
// - Target: a subordinate at the fabric width and clock (smartnic-main 4, bringup-min 0;
//   +HK_QOS_SUB=<s>), zero latency and no backpressure unless a test sets them, so that the
//   regulator, not the crossbar, is what holds a request.
// - Feeders keep a number of reads and writes of each fed manager queued at its agent; every
//   burst is an INCR of beats full-width beats (cost (AxLEN + 1) << AxSIZE bytes).
// - Programming through hk_qos_regs' registers, each access checked against the register
//   model; the rate-limit sequence of the registers chapter (depth, rate, then the enable).
// - Measurements come from the model's admission log (port handshakes), never from the design.
virtual class hk_test_qos_base extends hk_test_base;
  localparam int unsigned MAX_MGR = 8;
  localparam int unsigned RD = hk_qos_reg_model::RD;
  localparam int unsigned WR = hk_qos_reg_model::WR;

  int unsigned target;
  int unsigned n_direct;  // managers 0 .. n_direct-1 are direct ports
  bit [31:0] ctrl_sh[MAX_MGR];  // QOS_CTRL as written
  // Feeders.
  int unsigned feed_rd[MAX_MGR];  // reads kept queued or outstanding at the agent (0: none)
  int unsigned feed_wr[MAX_MGR];
  int unsigned feed_beats[MAX_MGR];
  int unsigned feed_size[MAX_MGR];  // AxSIZE; default the port width
  bit [3:0] feed_qos[MAX_MGR];
  bit feed_rand_qos[MAX_MGR];
  bit feeding;
  longint unsigned n_fed_rd[MAX_MGR];
  longint unsigned n_fed_wr[MAX_MGR];
  longint unsigned next_ofs[MAX_MGR];
  bit [15:0] next_id[MAX_MGR];
  hk_arb_counter cnt;  // AxQOS and grant order at the target port

  function new(string test_name);
    super.new(test_name);
    target = (hk_dv_cfg::num_mgr > 2) ? 4 : 0;
    void'($value$plusargs("HK_QOS_SUB=%d", target));
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      ctrl_sh[m] = '0;
      feed_rd[m] = 0;
      feed_wr[m] = 0;
      feed_beats[m] = 8;
      feed_size[m] = 99;
      feed_qos[m] = 4'd0;
      feed_rand_qos[m] = 1'b0;
    end
  endfunction

  virtual function void configure();
    n_direct = 0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      if (is_direct(m) && n_direct == m) n_direct++;
    end
    if (n_direct < 2) error($sformatf("only %0d direct manager ports", n_direct));
    if (hk_dv_cfg::sub_port_data_w[target] != hk_dv_cfg::data_w ||
        hk_dv_cfg::sub_port_async[target])
      error($sformatf("target subordinate %0d is not at the fabric width and clock", target));
    env.profile_quiet();
  endfunction

  static function bit is_direct(int unsigned m);
    return !hk_dv_cfg::mgr_port_async[m] && hk_dv_cfg::mgr_port_data_w[m] == hk_dv_cfg::data_w;
  endfunction

  virtual task run();
    $display("HK_INFO %s: start", name);
    env = new();
    configure();
    env.build();
    env.start();
    cnt = new(target);
    fork
      cnt.run();
    join_none
    reset_dut(reset_cycles);
    body();
    stop_feeding();
    env.wait_idle(drain_cycles);
    env.end_checks();
    env.report_perf();
    report();
  endtask

  function int unsigned fab_bytes();
    return hk_dv_cfg::data_w / 8;
  endfunction

  function hk_qos_model qm(int unsigned m);
    return env.model.qos[m];
  endfunction

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  task qwr(int unsigned m, bit [6:0] ofs, bit [31:0] d, bit [3:0] strb = 4'hF);
    env.reg_write(hk_qos_reg_model::reg_addr(m, ofs), d, strb);
  endtask

  task qrd(int unsigned m, bit [6:0] ofs, output bit [31:0] d, output bit slverr);
    env.reg_read(hk_qos_reg_model::reg_addr(m, ofs), d, slverr);
  endtask

  // A read whose only purpose is the register model's comparison.
  task qchk(int unsigned m, bit [6:0] ofs);
    bit [31:0] d;
    bit e;
    qrd(m, ofs, d, e);
  endtask

  task set_ctrl(int unsigned m, bit [31:0] v);
    ctrl_sh[m] = v;
    qwr(m, hk_qos_reg_model::OFS_CTRL, v);
  endtask

  function bit [31:0] ctrl_bit(int unsigned d, int unsigned b);
    return 32'(1) << (hk_qos_reg_model::CTRL_WR * d + b);
  endfunction

  // The registers chapter's sequence for a rate limit: depth, rate, then the enable bit.
  task program_bucket(int unsigned m, int unsigned d, bit bytes, bit [23:0] rate,
                      int unsigned depth);
    bit [6:0] ofs;
    ofs = (d == RD) ? hk_qos_reg_model::OFS_RD_BYTES_RATE : hk_qos_reg_model::OFS_WR_BYTES_RATE;
    if (!bytes) ofs += 7'h08;
    qwr(m, ofs + 7'h04, 32'(depth));
    qwr(m, ofs, 32'(rate));
    set_ctrl(m, ctrl_sh[m] | ctrl_bit(
             d, bytes ? hk_qos_reg_model::CTRL_BYTES_EN : hk_qos_reg_model::CTRL_TXNS_EN));
  endtask

  // Every enable of manager m off (the reset state of the regulator's behaviour).
  task regulator_off(int unsigned m);
    set_ctrl(m, '0);
  endtask

  task set_limits(int unsigned m, int unsigned rd_lim, int unsigned wr_lim);
    qwr(m, hk_qos_reg_model::OFS_OUT_LIMIT, {8'd0, 8'(wr_lim), 8'd0, 8'(rd_lim)});
  endtask

  static function real rate_of(bit [23:0] r);
    return real'(r[23:16]) + real'(r[15:0]) / 65536.0;
  endfunction

  // The 8.16 fixed-point rate nearest to x tokens per cycle.
  static function bit [23:0] rate_fix(real x);
    return 24'($rtoi(x * 65536.0 + 0.5));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------------------------------
  function int unsigned size_of(int unsigned m);
    return (feed_size[m] > max_size(m)) ? max_size(m) : feed_size[m];
  endfunction

  // Bytes a burst of manager m costs at its byte bucket.
  function int unsigned burst_cost(int unsigned m);
    return feed_beats[m] << size_of(m);
  endfunction

  function hk_axi_txn qos_txn(int unsigned m, bit is_write);
    int unsigned bytes;
    int k;
    bit [63:0] addr;
    hk_axi_txn t;
    bytes = burst_cost(m);
    k = hk_dv_cfg::rule_of_sub(target);
    addr = hk_dv_cfg::rule_base[k] + 64'(m) * 64'h10_0000 + (next_ofs[m] % 64'h10_0000);
    addr = (addr / 64'(bytes)) * 64'(bytes);
    next_ofs[m] += 64'(bytes);
    t = new_txn(m, is_write, addr, 2'b01, 8'(feed_beats[m] - 1), 3'(size_of(m)), next_id[m]);
    next_id[m] = 16'((int'(next_id[m]) + 1) % (1 << hk_dv_cfg::mgr_id_w));
    t.qos = feed_rand_qos[m] ? 4'($urandom) : feed_qos[m];
    return t;
  endfunction

  task feeder();
    feeding = 1'b1;
    while (feeding) begin
      for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
        while (feed_rd[m] != 0 && n_fed_rd[m] - env.n_rd[m] < 64'(feed_rd[m])) begin
          env.send(qos_txn(m, 1'b0));
          n_fed_rd[m]++;
        end
        while (feed_wr[m] != 0 && n_fed_wr[m] - env.n_wr[m] < 64'(feed_wr[m])) begin
          env.send(qos_txn(m, 1'b1));
          n_fed_wr[m]++;
        end
      end
      wait_cycles(2);
    end
  endtask

  task start_feeding();
    fork
      feeder();
    join_none
  endtask

  function void stop_feeding();
    feeding = 1'b0;
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      feed_rd[m] = 0;
      feed_wr[m] = 0;
    end
  endfunction

  // Waits until manager m has nothing queued or outstanding (or fails after max cycles).
  task wait_mgr_idle(int unsigned m, int unsigned max = 20000);
    int unsigned n;
    n = 0;
    while (!(env.mgr[m].idle() && env.mgr[m].mon.outstanding() == 0 && env.n_done[m] +
             env.n_aborted[m] == env.n_sent[m])) begin
      wait_cycles(1);
      if (++n > max) begin
        error($sformatf("manager %0d not idle after %0d cycles", m, max));
        return;
      end
    end
    wait_cycles(4);
  endtask

  // ------------------------------------------------------------------------------------------
  // Measurement
  // ------------------------------------------------------------------------------------------
  // Admissions of manager m, direction d, in cycles [c0, c1): their number and their byte cost.
  function void admitted(int unsigned m, int unsigned d, longint unsigned c0, longint unsigned c1,
                         output longint unsigned n, output longint unsigned bytes);
    hk_qos_model q;
    q = qm(m);
    n = 0;
    bytes = 0;
    foreach (q.log_c[d][i]) begin
      if (q.log_c[d][i] >= c0 && q.log_c[d][i] < c1) begin
        n++;
        bytes += 64'(q.log_b[d][i]);
      end
    end
  endfunction

  // The page's bounds ("Admitted rate") for a bucket of rate r and depth dp with requests of
  // cost cmax, over the n-cycle window [c0, c0 + n) and every window of 1/4, 1/2 and 3/4 of it
  // sliding by a tenth: |A(N) - R N| <= D + cost_max + 2 over the saturated window, and
  // A(N) <= D + cost_max + R N + 1 in every window. Returns the measured tokens per cycle.
  function real check_rate(string tag, int unsigned m, int unsigned d, bit bytes, bit [23:0] r,
                           longint dp, longint cmax, longint unsigned c0, int unsigned n);
    longint unsigned na;
    longint unsigned nb;
    real a;
    real rn;
    real tol;
    real meas;
    admitted(m, d, c0, c0 + 64'(n), na, nb);
    a = bytes ? real'(nb) : real'(na);
    rn = rate_of(r) * real'(n);
    tol = real'(dp + cmax + 2);
    meas = a / real'(n);
    $display("%s", $sformatf({"HK_PERF %s mgr%0d %s %s: %0.0f admitted in %0d cycles, %0.4f per ",
                              "cycle, programmed %0.4f (0x%06h), bound +-%0.0f (%0.2f %%)"}, tag,
                               m, (d == RD) ? "read" : "write", bytes ? "bytes" : "transactions",
                               a, n, meas, rate_of(r), r, tol, 100.0 * tol / rn));
    if (a > rn + tol || a < rn - tol)
      error($sformatf(
            {
              "%s: manager %0d %s %s: %0.0f admitted in %0d cycles, the programmed rate ",
              "gives %0.1f +- %0.0f"
            },
            tag,
            m,
            (d == RD) ? "read" : "write",
            bytes ? "bytes" : "transactions",
            a,
            n,
            rn,
            tol
            ));
    for (int unsigned q = 1; q <= 3; q++) begin
      int unsigned w;
      w = n * q / 4;
      for (longint unsigned s = c0; s + 64'(w) <= c0 + 64'(n); s += 64'(n / 10)) begin
        admitted(m, d, s, s + 64'(w), na, nb);
        a = bytes ? real'(nb) : real'(na);
        if (a > real'(dp + cmax) + rate_of(r) * real'(w) + 1.0)
          error($sformatf(
                "%s: manager %0d: %0.0f admitted in the %0d cycles from %0d, above the bound %0.1f",
                tag,
                m,
                a,
                w,
                s,
                real'(dp + cmax) + rate_of(
                    r
                ) * real'(w) + 1.0
                ));
      end
    end
    return meas;
  endfunction

  // The regulator's side of "the node accepts at once": per manager and direction, the cycles
  // in which the regulator presented a request towards the node (hk_obs_if q_*: m_axvalid_o)
  // and the node did not take it. Observed at the regulator-to-node handshake itself, because
  // the model's gate is not exact there under a fractional rate (the phase of the fraction,
  // set by the enable write's cycle inside its APB access, is not visible at the ports).
  longint unsigned node_held[MAX_MGR][2];

  task node_watch();
    virtual hk_obs_if vif;
    vif = hk_dv_cfg::obs_vif;
    forever begin
      @(vif.mon_cb);
      if (!vif.mon_cb.aresetn) continue;
      for (int unsigned m = 0; m < n_direct; m++) begin
        if (vif.mon_cb.q_arvalid[m] && !vif.mon_cb.q_arready[m]) node_held[m][RD]++;
        if (vif.mon_cb.q_awvalid[m] && !vif.mon_cb.q_awready[m]) node_held[m][WR]++;
      end
    end
  endtask

  // The window premise: a request of m, direction d, waited in every cycle of [c0, c1) without
  // an admission (the feeder kept it queued): cycles with nothing waiting and no admission.
  function longint unsigned starved_cycles(int unsigned m, int unsigned d, longint unsigned w0,
                                           longint unsigned a0, longint unsigned n);
    hk_qos_model q;
    q = qm(m);
    // wait cycles + admissions cover the window when a request was always there.
    return (n > (q.wait_cycles[d] - w0) + (q.adm_n[d] - a0)) ?
        n - ((q.wait_cycles[d] - w0) + (q.adm_n[d] - a0)) : 0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // W at a manager port (the regulator never holds W)
  // ------------------------------------------------------------------------------------------
  // Per watched manager: W beats of admitted AWs not yet taken, the cycles in which such a beat
  // waited (WVALID, no WREADY) while the regulator held the next AW, and the longest wait of
  // one beat of an admitted AW.
  longint unsigned w_owed[MAX_MGR];
  longint unsigned w_blocked[MAX_MGR];
  int unsigned w_wait_max[MAX_MGR];

  task w_watch(int unsigned m);
    virtual hk_axi_if vif;
    int unsigned run;
    longint unsigned pre;  // W beats taken before their AW
    vif = hk_dv_cfg::mgr_vif[m];
    run = 0;
    pre = 0;
    forever begin
      @(vif.mon_cb);
      if (!vif.mon_cb.aresetn) continue;
      if (vif.mon_cb.awvalid && vif.mon_cb.awready) begin
        longint unsigned nb;
        nb = 64'(vif.mon_cb.awlen) + 1;
        if (pre >= nb) pre -= nb;
        else begin
          w_owed[m] += nb - pre;
          pre = 0;
        end
      end
      if (vif.mon_cb.wvalid && vif.mon_cb.wready) begin
        if (w_owed[m] > 0) w_owed[m]--;
        else pre++;
        run = 0;
      end else if (vif.mon_cb.wvalid && w_owed[m] > 0) begin
        run++;
        if (run > w_wait_max[m]) w_wait_max[m] = run;
        if (vif.mon_cb.awvalid && !vif.mon_cb.awready) w_blocked[m]++;
      end
    end
  endtask
endclass
