// Hickory-AXI testbench: the environment of the performance-monitor and trace tests, beside
// hk_env: the fabric observer (hk_fab_obs), the performance and trace models it drives, the
// trace link to the scoreboard's transactions, and register access to the two units over APB
// with every performance-monitor read checked against the model. The two units' registers are
// accessed through the APB requester directly: the register model of hk_regs answers for
// hk_regs' own range only.
class hk_perf_env;
  hk_env env;
  hk_fab_obs obs;
  hk_perf_model pm;
  hk_trace_model tm;
  hk_trace_link link;
  int unsigned n_errors;
  longint unsigned n_perf_reads;  // performance-monitor reads checked against the model
  longint unsigned n_perf_words;  // of them counter words compared exactly
  // The testbench's own count of the groups' transactions and beats, the design's last read
  // value of every monitor register, and the checks made on the design's counters against it.
  hk_perf_src_count cnt;
  bit [31:0] dsn[bit [15:0]];
  longint unsigned n_dsn_identity;  // groups whose idle + arbitration + transfer was checked
  longint unsigned n_dsn_counts;  // groups whose TXNS, TXN_BEATS, CYC_XFER were checked
  longint unsigned n_dsn_causes;  // groups whose STALL_QOS and STALL_FW were checked

  function new(hk_env e);
    env = e;
    obs = new(hk_dv_cfg::obs_vif);
    pm = new(obs);
    tm = new(obs);
    link = new();
    cnt = new(e);
    pm.ref_m = e.model;
    e.sb.keep_denied = 1'b1;
    obs.add_listener(pm);
    obs.add_listener(tm);
    env.taps.push_back(link);
    env.taps.push_back(cnt);
  endfunction

  // After env.start(): the observer joins the observation interface's clients.
  function void start();
    obs.start();
  endfunction

  function void error(string msg);
    n_errors++;
    $error("hk_perf_env: %s", msg);
  endfunction

  function int unsigned errors();
    return n_errors + obs.n_errors + pm.n_errors + pm.thr.n_errors + tm.n_errors;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Raw register access
  // ------------------------------------------------------------------------------------------
  task rd(bit [15:0] addr, output bit [31:0] data, output bit err);
    env.apb.read(addr, data, err);
  endtask

  task wr(bit [15:0] addr, bit [31:0] data, output bit err, input bit [3:0] strb = 4'hF);
    env.apb.write(addr, data, strb);
    err = env.apb.last_slverr;
  endtask

  // A write that must not be refused.
  task wr_ok(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    wr(addr, data, err, strb);
    if (err) error($sformatf("write 0x%08h to 0x%04h: PSLVERR", data, addr));
  endtask

  // ------------------------------------------------------------------------------------------
  // Performance monitor
  // ------------------------------------------------------------------------------------------
  static function bit in_perf(bit [15:0] addr);
    return addr >= hk_perf_map::PERF_FIRST && addr <= hk_perf_map::PERF_LAST;
  endfunction

  // A read checked against the model (data on the defined bits, PSLVERR); returns the data.
  task perf_rd(bit [15:0] addr, output bit [31:0] data, input string what = "");
    bit err;
    bit [31:0] x;
    bit [31:0] care;
    bit x_err;
    rd(addr, data, err);
    dsn[addr] = data;
    // The model took the expectation at the read's request cycle (the read returns the live
    // counters of that cycle).
    if (!pm.read_captured(addr, x, care, x_err))
      error($sformatf("read 0x%04h: the model saw no request of it on the register bus", addr));
    n_perf_reads++;
    if (care == '1 && !x_err) n_perf_words++;
    if (err != x_err || ((data ^ x) & care) != 0)
      error($sformatf(
            "read 0x%04h%s: 0x%08h%s, expected 0x%08h%s (defined bits 0x%08h)",
            addr,
            (what == "") ? "" : {" (", what, ")"},
            data,
            err ? " PSLVERR" : "",
            x,
            x_err ? " PSLVERR" : "",
            care
            ));
  endtask

  task perf_check(bit [15:0] addr, input string what = "");
    bit [31:0] d;
    perf_rd(addr, d, what);
  endtask

  // A write whose PSLVERR is checked: only offsets without a register are refused.
  task perf_wr(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    bit [31:0] x;
    bit [31:0] care;
    bit x_err;
    pm.read_expect(addr, x, care, x_err);
    wr(addr, data, err, strb);
    if (err != x_err)
      error($sformatf("write 0x%08h to 0x%04h: PSLVERR %0d, expected %0d", data, addr, err, x_err));
  endtask

  task perf_ctrl(bit run, bit freeze = 1'b0, bit sat = 1'b0, bit freeze_on_ovf = 1'b0);
    bit [31:0] v;
    v = '0;
    v[hk_perf_map::CTRL_RUN] = run;
    v[hk_perf_map::CTRL_FREEZE] = freeze;
    v[hk_perf_map::CTRL_SAT] = sat;
    v[hk_perf_map::CTRL_FREEZE_ON_OVF] = freeze_on_ovf;
    perf_wr(hk_perf_map::PERF_CTRL, v);
  endtask

  // PERF_CMD: CLEAR, and bit 0 (reserved, formerly SNAPSHOT: no effect) when reserved0.
  task perf_cmd(bit reserved0, bit clear);
    bit [31:0] v;
    v = '0;
    v[hk_perf_map::CMD_RESERVED0] = reserved0;
    v[hk_perf_map::CMD_CLEAR] = clear;
    perf_wr(hk_perf_map::PERF_CMD, v);
  endtask

  // GRP_CTRL value of a binding.
  static function bit [31:0] grp_ctrl_val(bit en, bit sub, int unsigned port, bit wr,
                                          int unsigned flt = 0);
    bit [31:0] v;
    v = '0;
    v[hk_perf_map::GC_EN] = en;
    v[hk_perf_map::GC_DIR] = wr;
    v[hk_perf_map::GC_SUB] = sub;
    v[hk_perf_map::GC_PORT_LSB+:3] = 3'(port);
    v[hk_perf_map::GC_FLT_LSB+:2] = 2'(flt);
    return v;
  endfunction

  task grp_wr(int unsigned g, bit [7:0] ofs, bit [31:0] v);
    perf_wr(hk_perf_map::grp_addr(g, ofs), v);
  endtask

  // Every register of group g against the model: control, status, overflow flags and every
  // counter (live: each read at its own sampling cycle; consistent under FREEZE or RUN = 0).
  task grp_check(int unsigned g);
    string b;
    b = $sformatf("group %0d, %s", g, pm.grp[g].src_str());
    perf_check(hk_perf_map::grp_addr(g, hk_perf_map::GRP_CTRL), {b, " GRP_CTRL"});
    perf_check(hk_perf_map::grp_addr(g, hk_perf_map::GRP_STATUS), {b, " GRP_STATUS"});
    perf_check(hk_perf_map::grp_addr(g, hk_perf_map::GRP_OVF), {b, " GRP_OVF"});
    for (int unsigned k = 0; k < hk_perf_map::N_CNT; k++)
      perf_check(hk_perf_map::cnt_addr(g, k), {b, " ", hk_perf_map::cnt_name(k)});
  endtask

  // The global block and every group.
  task perf_check_all();
    perf_check(hk_perf_map::PERF_CTRL, "PERF_CTRL");
    perf_check(hk_perf_map::PERF_STATUS, "PERF_STATUS");
    perf_check(hk_perf_map::PERF_OVF, "PERF_OVF");
    perf_check(hk_perf_map::PERF_INFO, "PERF_INFO");
    perf_check(hk_perf_map::PERF_ELAPSED, "ELAPSED");
    for (int unsigned g = 0; g < pm.n_grp; g++) grp_check(g);
  endtask

  // The design's counters of group g as last read (grp_check under FREEZE or with RUN = 0, so
  // that every read shows one cycle), checked against the testbench's own view rather than the
  // model's sums:
  // - CYC_IDLE as read equals the idle cycles the model counted from the observed signals (no
  //   data beat, no request at an arbiter), and CYC_IDLE + CYC_ARB + CYC_XFER = ELAPSED as read
  //   (unit page, "Cycle accounting"), for a group enabled through the whole counting window
  //   since the clear, nothing loaded, nothing saturated;
  // - drained: every request of the window (the clear to the halt) has completed: TXNS and
  //   TXN_BEATS against the requests the manager monitors reported through the group's filter,
  //   and CYC_XFER against their data beats (hk_perf_src_count, the scoreboard's routing);
  //   STALL_QOS of a manager port without a converter against the cycles in which the QoS
  //   model held the port's request (exact gate closed), 0 elsewhere; STALL_FW of a
  //   subordinate between the bounds of the firewall scoreboard's denials (stall_fw_bounds),
  //   0 elsewhere.
  function void check_design(int unsigned g, bit drained);
    hk_perf_grp_model gm;
    bit [31:0] idle;
    bit [31:0] arb;
    bit [31:0] xfer;
    bit [31:0] el;
    string b;
    gm = pm.grp[g];
    b  = $sformatf("group %0d (%s)", g, gm.src_str());
    if (!dsn.exists(
            hk_perf_map::PERF_ELAPSED
        ) || !dsn.exists(
            hk_perf_map::cnt_addr(g, hk_perf_map::C_XFER)
        )) begin
      error($sformatf("%s: the design's counters were not read before the check", b));
      return;
    end
    idle = dsn[hk_perf_map::cnt_addr(g, hk_perf_map::C_IDLE)];
    arb  = dsn[hk_perf_map::cnt_addr(g, hk_perf_map::C_ARB)];
    xfer = dsn[hk_perf_map::cnt_addr(g, hk_perf_map::C_XFER)];
    el   = dsn[hk_perf_map::PERF_ELAPSED];
    if (gm.en() && !gm.loaded && !pm.elapsed_loaded && gm.n_cycles == pm.n_counted_clr &&
        el != '1 && arb != '1 && xfer != '1) begin
      n_dsn_identity++;
      if (idle != 32'(gm.n_idle))
        error($sformatf(
              "%s as read: CYC_IDLE %0d; the observed cycles without a data beat or a request number %0d",
              b,
              idle,
              gm.n_idle
              ));
      if (32'(idle + arb + xfer) != el)
        error($sformatf(
              "%s as read: CYC_IDLE %0d + CYC_ARB %0d + CYC_XFER %0d = %0d, ELAPSED reads %0d",
              b,
              idle,
              arb,
              xfer,
              32'(idle + arb + xfer),
              el
              ));
    end
    if (drained && gm.en() && !gm.loaded && !gm.bad_port()) check_causes(g, b);
    if (drained && gm.en() && !gm.loaded && !gm.bad_port() && hk_perf_src_count::filter_known(
            gm
        )) begin
      longint unsigned n_txn;
      longint unsigned n_txn_beats;
      longint unsigned n_beats;
      bit [31:0] d_txn;
      bit [31:0] d_tb;
      if (!cnt.count(gm, pm.t_clear, pm.t_halt, n_txn, n_txn_beats, n_beats)) return;
      n_dsn_counts++;
      d_txn = dsn[hk_perf_map::cnt_addr(g, hk_perf_map::C_TXNS)];
      d_tb  = dsn[hk_perf_map::cnt_addr(g, hk_perf_map::C_TXN_BEATS)];
      if (d_txn != 32'(n_txn) || d_tb != 32'(n_txn_beats) || xfer != 32'(n_beats))
        error($sformatf(
              {
                "%s as read: TXNS %0d, TXN_BEATS %0d, CYC_XFER %0d; the port monitors and the ",
                "scoreboard's routing give %0d, %0d, %0d for cycles %0d..%0d"
              },
              b,
              d_txn,
              d_tb,
              xfer,
              n_txn,
              n_txn_beats,
              n_beats,
              pm.t_clear + 1,
              pm.t_halt
              ));
    end
  endfunction

  // STALL_QOS and STALL_FW of group g (drained window, see check_design).
  function void check_causes(int unsigned g, string b);
    hk_perf_grp_model gm;
    bit [31:0] d_qos;
    bit [31:0] d_fw;
    longint unsigned x_qos;
    longint unsigned lo;
    longint unsigned hi;
    int unsigned d;
    gm = pm.grp[g];
    d = gm.dir_wr() ? 1 : 0;
    d_qos = dsn[hk_perf_map::cnt_addr(g, hk_perf_map::C_STALL_QOS)];
    d_fw = dsn[hk_perf_map::cnt_addr(g, hk_perf_map::C_STALL_FW)];
    x_qos = 0;
    if (!gm.sub_side()) begin
      if (!hk_trace_link::direct(gm.port())) return;  // the QoS model bounds AxQOS only there
      x_qos = pm.qos_held_snap[gm.port()][d] - pm.qos_held_clr[gm.port()][d];
    end
    n_dsn_causes++;
    if (64'(d_qos) != x_qos)
      error($sformatf(
            "%s as read: STALL_QOS %0d, the QoS model held the request in %0d cycles of the window",
            b,
            d_qos,
            x_qos
            ));
    lo = 0;
    hi = 0;
    if (gm.sub_side()) stall_fw_bounds(gm.port(), gm.dir_wr(), lo, hi);
    if (64'(d_fw) < lo || 64'(d_fw) > hi)
      error($sformatf(
            "%s as read: STALL_FW %0d, the firewall scoreboard's denials of the window give %0d..%0d",
            b,
            d_fw,
            lo,
            hi
            ));
  endfunction

  // Bounds of STALL_FW at subordinate s for one direction over the window from the firewall
  // scoreboard's denials (firewall page, "Events": the drain event is high from the cycle after
  // a denial's judgment until its last response is taken): a denial of AxLEN + 1 beats drains
  // at least that many cycles (its W beats, or its R beats answered), and every denial's drain
  // lies between its request handshake and its response handshake at the manager port; with
  // no denial, 0.
  function void stall_fw_bounds(int unsigned s, bit wr, output longint unsigned lo,
                                output longint unsigned hi);
    lo = 0;
    hi = 0;
    foreach (env.sb.denied_log[i]) begin
      hk_model_txn r;
      longint unsigned t0;
      longint unsigned t1;
      r = env.sb.denied_log[i];
      if (r.sub != s || r.is_write != wr || r.mreq == null) continue;
      t0 = r.mreq.t_req;
      if (t0 <= pm.t_clear || t0 > pm.t_halt) continue;
      t1 = (r.mrsp != null) ? r.mrsp.t_rsp : r.mreq.t_rsp;
      if (t1 < t0) t1 = pm.t_halt;
      if (64'(r.mreq.len) + 1 > lo) lo = 64'(r.mreq.len) + 1;
      hi += t1 - t0 + 1;
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Trace
  // ------------------------------------------------------------------------------------------
  task trace_cmd(int unsigned bit_idx, bit expect_err = 1'b0);
    bit err;
    wr(hk_perf_map::TRACE_CMD, 32'd1 << bit_idx, err);
    if (err != expect_err)
      error($sformatf("TRACE_CMD bit %0d: PSLVERR %0d, expected %0d", bit_idx, err, expect_err));
  endtask

  task trace_status(output bit [31:0] st);
    bit err;
    rd(hk_perf_map::TRACE_STATUS, st, err);
    if (err) error("TRACE_STATUS read: PSLVERR");
  endtask

  // Polls TRACE_STATUS until ACTIVE = 0 and BUSY = 0 (the page's programming sequence).
  task trace_wait_idle(int unsigned max_polls = 200);
    bit [31:0] st;
    for (int unsigned i = 0; i < max_polls; i++) begin
      trace_status(st);
      if (!st[hk_perf_map::TS_ACTIVE] && !st[hk_perf_map::TS_BUSY]) return;
    end
    error($sformatf("trace not idle after %0d polls (TRACE_STATUS 0x%08h)", max_polls, st));
  endtask

  // The filter registers: FILT_CTRL, manager and subordinate masks, ID match and mask, window.
  task trace_filter(bit [5:0] ctrl, bit [7:0] mgr_mask, bit [8:0] sub_mask, bit [7:0] id_match,
                    bit [7:0] id_mask, bit [63:0] lo = 0, bit [63:0] hi = '1);
    wr_ok(hk_perf_map::FILT_CTRL, {26'd0, ctrl});
    wr_ok(hk_perf_map::FILT_MGR, {24'd0, mgr_mask});
    wr_ok(hk_perf_map::FILT_SUB, {23'd0, sub_mask});
    wr_ok(hk_perf_map::FILT_ID, {8'd0, id_mask, 8'd0, id_match});
    wr_ok(hk_perf_map::FILT_ADDR_LO, lo[31:0]);
    wr_ok(hk_perf_map::FILT_ADDR_LO_HI, lo[63:32]);
    wr_ok(hk_perf_map::FILT_ADDR_HI, hi[31:0]);
    wr_ok(hk_perf_map::FILT_ADDR_HI_HI, hi[63:32]);
  endtask

  function void end_check();
    pm.end_check();
  endfunction
endclass
