// Hickory-AXI testbench environment: one manager agent per manager port, one subordinate agent
// per subordinate port (each with its own configuration), the APB requester, the reference
// model, the scoreboard and the functional coverage.
// Tests set the agent configurations between new() and build(), or later (the agents read
// their configuration every cycle). Besides building and starting, the environment gives tests:
// - send(): a transaction to a manager agent, counted so that the end checks know what is owed;
// - wait_idle(): waits until nothing is queued or outstanding anywhere, or fails the test;
// - reset_pulse(): reset under traffic, with the agents and the scoreboard flushed;
// - reg_read() / reg_write() / check_irq(): APB accesses checked by the scoreboard against the
//   register model;
// - per-port beat counters on every subordinate port (throughput), AW and W counters at every
//   manager port (W stalls), and a latency and throughput report for every test;
// - end_checks(): scoreboard end-of-test checks, nothing outstanding, something was checked,
//   every sent transaction completed.
// No process per port or stream: the agents are clients of their port interfaces (stepped at
// every edge of the port's clock), each monitor reports through an hk_env_sink straight into
// the scoreboard, and an hk_env_port client per port updates the counters and the stall
// coverage at the same edges, after the port's agent. A completed transaction is counted when
// its driver reports it; an aborted one (reported by a flush) waits in abort_q until
// drain_done(), which the flush paths call after the scoreboard's own flush.
class hk_env;
  localparam int unsigned MAX_PORTS = hk_dv_cfg::MAX_PORTS;

  hk_axi_mgr_cfg mgr_cfg[MAX_PORTS];
  hk_axi_sub_cfg sub_cfg[MAX_PORTS];
  hk_axi_mgr_agent mgr[MAX_PORTS];
  hk_axi_sub_agent sub[MAX_PORTS];
  hk_apb_master apb;
  hk_ref_model model;
  hk_scoreboard sb;
  hk_coverage cov;

  int unsigned n_errors;
  bit built;

  // Transactions sent through send() and completed or aborted, per manager.
  longint unsigned n_sent[MAX_PORTS];
  longint unsigned n_done[MAX_PORTS];
  longint unsigned n_aborted[MAX_PORTS];
  // Completed transactions: count, sum and maximum of address handshake to last response.
  longint unsigned n_rd[MAX_PORTS];
  longint unsigned n_wr[MAX_PORTS];
  longint unsigned n_beats[MAX_PORTS];  // data beats (W and R) of the completed ones
  longint unsigned lat_rd_sum[MAX_PORTS];
  longint unsigned lat_wr_sum[MAX_PORTS];
  longint unsigned lat_rd_max[MAX_PORTS];
  longint unsigned lat_wr_max[MAX_PORTS];

  // Data beats (handshakes) per subordinate port since the last perf_clear(), and the cycles
  // of the first and last beat of any kind.
  longint unsigned sub_r_beats[MAX_PORTS];
  longint unsigned sub_w_beats[MAX_PORTS];
  longint unsigned sub_first[MAX_PORTS];
  longint unsigned sub_last[MAX_PORTS];
  bit sub_seen[MAX_PORTS];
  // AW and W channels per manager port since the last perf_clear(): cycles with WVALID, cycles
  // with WVALID and not WREADY, W beats, AW handshakes, and AW handshakes in the cycle of a
  // WLAST handshake.
  longint unsigned mgr_w_valid[MAX_PORTS];
  longint unsigned mgr_w_stall[MAX_PORTS];
  longint unsigned mgr_w_beats[MAX_PORTS];
  longint unsigned mgr_aw_hs[MAX_PORTS];
  longint unsigned mgr_aw_at_wlast[MAX_PORTS];
  // Totals since the start (not cleared by perf_clear).
  longint unsigned tot_r_beats;
  longint unsigned tot_w_beats;
  // Handshakes on any channel of any port since the start (progress, for hang detection).
  longint unsigned n_handshakes;

  // Port clients (counters, stall coverage) and aborted transactions not yet noted, per manager.
  hk_env_port mgr_port[MAX_PORTS];
  hk_env_port sub_port[MAX_PORTS];
  // Passive monitor of the debug manager (fabric manager NUM_MGR) at its dbm_* wires.
  hk_dbm_mon dbm;
  protected hk_axi_txn abort_q[MAX_PORTS][$];
  // Listeners of the monitor reports (after the scoreboard).
  hk_env_tap taps[$];

  function new();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      mgr_cfg[m] = new(m);
      mgr_cfg[m].data_w = hk_dv_cfg::mgr_port_data_w[m];
      mgr_cfg[m].id_w = hk_dv_cfg::mgr_id_w;
      mgr_cfg[m].addr_w = hk_dv_cfg::addr_w;
      mgr_cfg[m].user_w = hk_dv_cfg::user_w;
      // Twice the crossbar's limits, so that the crossbar's own limits are reached.
      mgr_cfg[m].max_out_wr = 2 * hk_dv_cfg::max_out_wr;
      mgr_cfg[m].max_out_rd = 2 * hk_dv_cfg::max_out_rd;
      mgr_cfg[m].post_done = 1'b1;
    end
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      sub_cfg[s] = new(s);
      sub_cfg[s].data_w = hk_dv_cfg::sub_port_data_w[s];
      sub_cfg[s].id_w = hk_dv_cfg::fid_w;
      sub_cfg[s].addr_w = hk_dv_cfg::addr_w;
      sub_cfg[s].user_w = hk_dv_cfg::user_w;
      sub_cfg[s].native_excl = hk_dv_cfg::sub_native_excl[s];
      sub_cfg[s].native_atomic = hk_dv_cfg::sub_native_atomic[s];
      sub_cfg[s].no_excl = hk_dv_cfg::fabric_exatom && !hk_dv_cfg::sub_native_excl[s];
      sub_cfg[s].no_atomic = hk_dv_cfg::fabric_exatom && !hk_dv_cfg::sub_native_atomic[s];
    end
    profile_quiet();
  endfunction

  // ------------------------------------------------------------------------------------------
  // Agent profiles
  // ------------------------------------------------------------------------------------------
  // No valid gaps, no backpressure, zero-latency subordinates in order, no error injection.
  function void profile_quiet();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      mgr_cfg[m].aw_gap_pct = 0;
      mgr_cfg[m].w_gap_pct = 0;
      mgr_cfg[m].ar_gap_pct = 0;
      mgr_cfg[m].bready_pct = 100;
      mgr_cfg[m].rready_pct = 100;
      mgr_cfg[m].w_before_pct = 0;
      mgr_cfg[m].w_with_pct = 100;
    end
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      sub_cfg[s].awready_pct = 100;
      sub_cfg[s].wready_pct = 100;
      sub_cfg[s].arready_pct = 100;
      sub_cfg[s].w_wait_aw = 1'b0;
      sub_cfg[s].b_lat_min = 0;
      sub_cfg[s].b_lat_max = 0;
      sub_cfg[s].r_lat_min = 0;
      sub_cfg[s].r_lat_max = 0;
      sub_cfg[s].b_gap_pct = 0;
      sub_cfg[s].r_gap_pct = 0;
      sub_cfg[s].reorder = 1'b0;
      sub_cfg[s].r_interleave_pct = 0;
      sub_cfg[s].slverr_pct = 0;
      sub_cfg[s].decerr_pct = 0;
    end
  endfunction

  static function int unsigned rnd(int unsigned lo, int unsigned hi);
    return (hi <= lo) ? lo : lo + ($urandom % (hi - lo + 1));
  endfunction

  // Random valid gaps and ready backpressure on every channel of every port, random response
  // latency, out-of-order and interleaved responses; each port draws its own figures. stress
  // (0 to 100) scales the gaps, the backpressure and the latency.
  function void profile_random(int unsigned stress = 50);
    int unsigned g;
    g = (stress > 100) ? 100 : stress;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      mgr_cfg[m].aw_gap_pct = rnd(0, g * 4 / 10);
      mgr_cfg[m].w_gap_pct = rnd(0, g * 3 / 10);
      mgr_cfg[m].ar_gap_pct = rnd(0, g * 4 / 10);
      mgr_cfg[m].bready_pct = 100 - rnd(0, g * 6 / 10);
      mgr_cfg[m].rready_pct = 100 - rnd(0, g * 6 / 10);
      mgr_cfg[m].w_before_pct = rnd(0, 40);
      mgr_cfg[m].w_with_pct = rnd(0, 100 - mgr_cfg[m].w_before_pct);
    end
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      sub_cfg[s].awready_pct = 100 - rnd(0, g * 6 / 10);
      sub_cfg[s].wready_pct = 100 - rnd(0, g * 6 / 10);
      sub_cfg[s].arready_pct = 100 - rnd(0, g * 6 / 10);
      sub_cfg[s].w_wait_aw = ($urandom % 2) != 0;
      sub_cfg[s].b_lat_min = rnd(0, g / 10);
      sub_cfg[s].b_lat_max = sub_cfg[s].b_lat_min + rnd(0, g * 4 / 10);
      sub_cfg[s].r_lat_min = rnd(0, g / 10);
      sub_cfg[s].r_lat_max = sub_cfg[s].r_lat_min + rnd(0, g * 4 / 10);
      sub_cfg[s].b_gap_pct = rnd(0, g * 3 / 10);
      sub_cfg[s].r_gap_pct = rnd(0, g * 3 / 10);
      sub_cfg[s].reorder = 1'b1;
      sub_cfg[s].r_interleave_pct = rnd(0, 60);
    end
  endfunction

  // Error injection at every subordinate (percent per transaction).
  function void sub_errors(int unsigned slverr_pct, int unsigned decerr_pct);
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      sub_cfg[s].slverr_pct = slverr_pct;
      sub_cfg[s].decerr_pct = decerr_pct;
    end
  endfunction

  // B codes drawn per write at every subordinate: SLVERR with lo to hi percent (each port its
  // own figure), OKAY otherwise, so that two B responses exchanged between writes (of one ID or
  // of two) differ often enough for the scoreboard, which matches every B to the oldest
  // outstanding write of its ID at its subordinate and compares the code at the manager.
  function void b_codes(int unsigned lo, int unsigned hi);
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) sub_cfg[s].slverr_wr_pct = rnd(lo, hi);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Build and start
  // ------------------------------------------------------------------------------------------
  function void build();
    if (hk_dv_cfg::apb_vif == null) $fatal(1, "hk_env: the APB interface was not set");
    model = new();
    // A subordinate on a clock faster than aclk may take an AR and a W beat in one aclk cycle,
    // in either order: its monitor's cycle stamps do not order them, the image accepts both.
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      if (hk_dv_clk::sub_faster(s)) model.mem[s].same_cycle = hk_mem_image::SAME_CYCLE_EITHER;
    end
    cov = new();
    sb  = new(model, cov);
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      hk_env_sink req;
      hk_env_sink rsp;
      hk_env_sink done;
      mgr[m] = new($sformatf("mgr%0d", m), mgr_cfg[m], hk_dv_cfg::mgr_vif[m]);
      req = new(this, hk_env_sink::MGR_REQ, m);
      rsp = new(this, hk_env_sink::MGR_RSP, m);
      done = new(this, hk_env_sink::DONE, m);
      mgr[m].connect(req, rsp, done);
      mgr_port[m] = new(this, 1'b0, m, hk_dv_cfg::mgr_vif[m]);
    end
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      hk_env_sink req;
      hk_env_sink rsp;
      sub[s] = new($sformatf("sub%0d", s), sub_cfg[s], hk_dv_cfg::sub_vif[s]);
      req = new(this, hk_env_sink::SUB_REQ, s);
      rsp = new(this, hk_env_sink::SUB_RSP, s);
      sub[s].connect(req, rsp);
      sub_port[s] = new(this, 1'b1, s, hk_dv_cfg::sub_vif[s]);
    end
    if (hk_dv_cfg::dbm_vif != null) dbm = new(this, hk_dv_cfg::dbm_vif, model.dbg);
    apb = new("apb", hk_dv_cfg::apb_vif);
    apb.prot = 3'($urandom);
    built = 1'b1;
  endfunction

  // Registers every agent, then every port client, with its port's interface; returns at once.
  task start();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) mgr[m].start();
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) sub[s].start();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++)
      mgr_port[m].vif.clients.push_back(mgr_port[m]);
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++)
      sub_port[s].vif.clients.push_back(sub_port[s]);
    if (dbm != null) dbm.start();
    if ($test$plusargs("HK_TRACE")) begin
      for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
        automatic int unsigned mm = m;
        fork
          trace_port($sformatf("mgr%0d", mm), hk_dv_cfg::mgr_vif[mm]);
        join_none
      end
      for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
        automatic int unsigned ss = s;
        fork
          trace_port($sformatf("sub%0d", ss), hk_dv_cfg::sub_vif[ss]);
        join_none
      end
      fork
        trace_apb();
      join_none
    end
  endtask

  // +HK_TRACE: one line per APB cycle with PSEL high.
  task trace_apb();
    virtual hk_apb_if vif;
    vif = hk_dv_cfg::apb_vif;
    forever begin
      @(vif.mon_cb);
      if (vif.mon_cb.psel)
        $display(
            "HK_TRACE %0d apb penable %0d pwrite %0d paddr 0x%03h pwdata 0x%08h pstrb 0x%0h %s",
            hk_dv_cfg::cycle(),
            vif.mon_cb.penable,
            vif.mon_cb.pwrite,
            vif.mon_cb.paddr,
            vif.mon_cb.pwdata,
            vif.mon_cb.pstrb,
            vif.mon_cb.pready ? $sformatf(
                "pready prdata 0x%08h pslverr %0d", vif.mon_cb.prdata, vif.mon_cb.pslverr
            ) : ""
        );
    end
  endtask

  // +HK_TRACE: one line per handshake on every port, for debugging.
  task trace_port(string name, virtual hk_axi_if vif);
    longint unsigned c;
    forever begin
      @(vif.mon_cb);
      c = hk_dv_cfg::cycle();
      if (!vif.mon_cb.aresetn) continue;
      if (vif.mon_cb.awvalid && vif.mon_cb.awready)
        $display(
            "HK_TRACE %0d %s AW id 0x%0h addr 0x%0h len %0d size %0d burst %0d lock %0d atop 0x%0h",
            c,
            name,
            vif.mon_cb.awid,
            vif.mon_cb.awaddr,
            vif.mon_cb.awlen,
            vif.mon_cb.awsize,
            vif.mon_cb.awburst,
            vif.mon_cb.awlock,
            vif.mon_cb.awatop
        );
      if (vif.mon_cb.wvalid && vif.mon_cb.wready)
        $display(
            "HK_TRACE %0d %s W strb 0x%0h last %0d data 0x%0h",
            c,
            name,
            vif.mon_cb.wstrb,
            vif.mon_cb.wlast,
            vif.mon_cb.wdata[63:0]
        );
      if (vif.mon_cb.bvalid && vif.mon_cb.bready)
        $display("HK_TRACE %0d %s B id 0x%0h resp %0d", c, name, vif.mon_cb.bid, vif.mon_cb.bresp);
      if (vif.mon_cb.arvalid && vif.mon_cb.arready)
        $display(
            "HK_TRACE %0d %s AR id 0x%0h addr 0x%0h len %0d size %0d burst %0d",
            c,
            name,
            vif.mon_cb.arid,
            vif.mon_cb.araddr,
            vif.mon_cb.arlen,
            vif.mon_cb.arsize,
            vif.mon_cb.arburst
        );
      if (vif.mon_cb.rvalid && vif.mon_cb.rready)
        $display(
            "HK_TRACE %0d %s R id 0x%0h resp %0d last %0d data 0x%0h",
            c,
            name,
            vif.mon_cb.rid,
            vif.mon_cb.rresp,
            vif.mon_cb.rlast,
            vif.mon_cb.rdata[63:0]
        );
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------------------------------
  function void send(hk_axi_txn t);
    string why;
    if (t.port >= hk_dv_cfg::num_mgr) begin
      error($sformatf("send: manager port %0d does not exist", t.port));
      return;
    end
    if (!t.legal(why, hk_dv_cfg::mgr_bytes(t.port))) begin
      error($sformatf("send: the test built an illegal transaction (%s): %s", why, t.sprint()));
    end
    n_sent[t.port]++;
    mgr[t.port].push(t);
  endfunction

  // A report of an agent (hk_env_sink): monitor requests and responses go to the scoreboard
  // at once; a manager driver's completed transaction is counted at once, an aborted one waits
  // for drain_done().
  function void observed(int unsigned kind, int unsigned port, hk_axi_txn t);
    if (kind != hk_env_sink::DONE) begin
      sb.dispatch(kind, port, t);
      foreach (taps[i]) taps[i].observed(kind, port, t);
    end else if (t.aborted) begin
      abort_q[port].push_back(t);
    end else begin
      note_done(port, t);
    end
  endfunction

  function void note_done(int unsigned m, hk_axi_txn t);
    longint unsigned d;
    if (t.aborted) begin
      n_aborted[m]++;
      // A write that a reset interrupted may have changed some of its bytes.
      if (t.is_write) sb.forget_write(m, t);
      sb.prst.aborted(m, t);
      return;
    end
    n_done[m]++;
    n_beats[m] += 64'(t.data.size() + t.rdata.size());
    d = (t.t_rsp >= t.t_req) ? t.t_rsp - t.t_req : 0;
    if (t.is_write) begin
      n_wr[m]++;
      lat_wr_sum[m] += d;
      if (d > lat_wr_max[m]) lat_wr_max[m] = d;
    end else begin
      n_rd[m]++;
      lat_rd_sum[m] += d;
      if (d > lat_rd_max[m]) lat_rd_max[m] = d;
    end
  endfunction

  function void drain_done();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      while (abort_q[m].size() > 0) note_done(m, abort_q[m].pop_front());
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Beat counters at the subordinate ports
  // ------------------------------------------------------------------------------------------
  // One edge of a port's clock (its hk_env_port client, after its agent): the stall coverage
  // from the sampled valids and readies, then, out of reset, the handshake count and at a
  // subordinate port the data beats.
  function void port_edge(hk_env_port pc);
    virtual hk_axi_if vif;
    bit [4:0] v;
    bit [4:0] r;
    bit [4:0] hs;
    int unsigned s;
    vif = pc.vif;
    if (!pc.sub_side) qos_edge(pc.port, vif);
    v = {
      vif.mon_cb.rvalid,
      vif.mon_cb.arvalid,
      vif.mon_cb.bvalid,
      vif.mon_cb.wvalid,
      vif.mon_cb.awvalid
    };
    r = {
      vif.mon_cb.rready,
      vif.mon_cb.arready,
      vif.mon_cb.bready,
      vif.mon_cb.wready,
      vif.mon_cb.awready
    };
    cov.stall_cycle(pc.sub_side, pc.port, !vif.aresetn, v, r);
    if (!vif.mon_cb.aresetn) return;
    hs = v & r;
    if (hs != '0) n_handshakes++;
    if (!pc.sub_side) begin
      mgr_w_edge(pc.port, v, hs, vif.mon_cb.wlast);
      return;
    end
    if (!(hs[hk_coverage::CH_R] || hs[hk_coverage::CH_W])) return;
    s = pc.port;
    if (hs[hk_coverage::CH_R]) begin
      sub_r_beats[s]++;
      tot_r_beats++;
    end
    if (hs[hk_coverage::CH_W]) begin
      sub_w_beats[s]++;
      tot_w_beats++;
    end
    if (!sub_seen[s]) sub_first[s] = hk_dv_cfg::cycle();
    sub_seen[s] = 1'b1;
    sub_last[s] = hk_dv_cfg::cycle();
  endfunction

  // The AW and W counters of manager port m at one edge out of reset: valids v, handshakes hs.
  function void mgr_w_edge(int unsigned m, bit [4:0] v, bit [4:0] hs, bit wlast);
    if (v[hk_coverage::CH_W]) mgr_w_valid[m]++;
    if (v[hk_coverage::CH_W] && !hs[hk_coverage::CH_W]) mgr_w_stall[m]++;
    if (hs[hk_coverage::CH_W]) mgr_w_beats[m]++;
    if (hs[hk_coverage::CH_AW]) mgr_aw_hs[m]++;
    if (hs[hk_coverage::CH_AW] && hs[hk_coverage::CH_W] && wlast) mgr_aw_at_wlast[m]++;
  endfunction

  // One edge of manager port m's clock: its QoS regulator model (exact for a direct port).
  function void qos_edge(int unsigned m, virtual hk_axi_if vif);
    if (model.qos[m] == null) return;
    model.qos[m].step(hk_dv_cfg::cycle(), vif.mon_cb.aresetn, vif.mon_cb.arvalid,
                      vif.mon_cb.arready, vif.mon_cb.arlen, vif.mon_cb.arsize, vif.mon_cb.arqos,
                      vif.mon_cb.awvalid, vif.mon_cb.awready, vif.mon_cb.awlen, vif.mon_cb.awsize,
                      vif.mon_cb.awqos, vif.mon_cb.awatop, vif.mon_cb.bvalid, vif.mon_cb.bready,
                      vif.mon_cb.rvalid, vif.mon_cb.rready, vif.mon_cb.rlast);
  endfunction

  function void perf_clear();
    for (int unsigned s = 0; s < MAX_PORTS; s++) begin
      sub_r_beats[s] = 0;
      sub_w_beats[s] = 0;
      mgr_w_valid[s] = 0;
      mgr_w_stall[s] = 0;
      mgr_w_beats[s] = 0;
      mgr_aw_hs[s] = 0;
      mgr_aw_at_wlast[s] = 0;
      sub_seen[s] = 1'b0;
      sub_first[s] = 0;
      sub_last[s] = 0;
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Waiting, reset
  // ------------------------------------------------------------------------------------------
  task wait_cycles(int unsigned n);
    repeat (n) @(posedge hk_dv_cfg::mgr_vif[0].aclk);
  endtask

  function bit all_idle();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      if (!mgr[m].idle() || mgr[m].mon.outstanding() != 0) return 1'b0;
    end
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      if (!sub[s].idle() || sub[s].mon.outstanding() != 0) return 1'b0;
    end
    // A debug-manager transfer that was started and has not completed.
    if (dbm != null && (dbm.mon.outstanding() != 0 || model.dbg.busy)) return 1'b0;
    return 1'b1;
  endfunction

  // Waits until every agent is idle and every monitor has nothing outstanding for 4
  // consecutive cycles. A hang is max_cycles consecutive cycles without any handshake on any
  // port while something is pending: it fails the test and returns ok = 0. Slow traffic that
  // keeps moving is not a hang (the watchdog bounds the whole test).
  task wait_idle_ok(int unsigned max_cycles, output bit ok);
    int unsigned still;
    int unsigned quiet;
    longint unsigned last;
    still = 0;
    quiet = 0;
    ok = 1'b0;
    last = n_handshakes;
    forever begin
      wait_cycles(1);
      if (all_idle()) quiet++;
      else quiet = 0;
      if (quiet >= 4) begin
        ok = 1'b1;
        drain_done();
        return;
      end
      if (n_handshakes != last) begin
        last  = n_handshakes;
        still = 0;
      end else begin
        still++;
      end
      if (still >= max_cycles) break;
    end
    error($sformatf(
          "no handshake on any port for %0d cycles with traffic pending (hang or deadlock)",
          max_cycles
          ));
    report_hang();
  endtask

  task wait_idle(int unsigned max_cycles);
    bit ok;
    wait_idle_ok(max_cycles, ok);
  endtask

  // Reset under traffic: asserts every reset (at a falling edge of aclk), flushes the agents
  // (queued transactions dropped) and the scoreboard while the reset is low, holds it for hold
  // cycles and releases it.
  task reset_pulse(int unsigned hold);
    hk_dv_cfg::reset_req = 1'b1;
    wait (!hk_dv_cfg::reset_done_q);
    wait_cycles(1);
    flush();
    wait_cycles(hold);
    hk_dv_cfg::reset_req = 1'b0;
    wait (hk_dv_cfg::reset_done_q);
    wait_cycles(4);
  endtask

  // Drops every queued and in-flight transaction in the agents, monitors and scoreboard.
  function void flush();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) mgr[m].flush(1'b1);
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) sub[s].flush();
    if (dbm != null) dbm.mon.flush();
    sb.flush();
    model.dbg.reset();
    drain_done();
  endfunction

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  // The register block sees an access at some cycle between the start of the APB transfer and
  // its completion (the APB clock converter); the scoreboard gets both.
  task reg_read(bit [15:0] addr, output bit [31:0] data, output bit slverr);
    longint unsigned c0;
    c0 = hk_dv_cfg::cycle();
    apb.read(addr, data, slverr);
    sb.check_apb_read(addr, data, slverr, c0, hk_dv_cfg::cycle(), apb.prot);
  endtask

  task reg_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    longint unsigned c0;
    int unsigned qm;
    bit [6:0] qofs;
    c0 = hk_dv_cfg::cycle();
    // A write to a QoS regulator block: its model knows that new values are on their way.
    if (hk_qos_reg_model::in_range(addr) && model.qos_regs.decode(addr, qm, qofs))
      model.qos[qm].cfg_begin();
    apb.write(addr, data, strb);
    sb.check_apb_write(addr, data, strb, apb.last_slverr, c0, hk_dv_cfg::cycle(), apb.prot);
  endtask

  // irq against the register model, after settle cycles without register accesses.
  task check_irq(int unsigned settle = 3);
    wait_cycles(settle);
    sb.check_irq(hk_dv_cfg::irq(), hk_dv_cfg::cycle());
  endtask

  // ------------------------------------------------------------------------------------------
  // Checks and reports
  // ------------------------------------------------------------------------------------------
  function void error(string msg);
    n_errors++;
    $error("hk_env: %s", msg);
  endfunction

  function int unsigned errors();
    int unsigned n;
    n = 0;
    if (model != null) begin
      for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
        if (model.qos[m] != null) n += model.qos[m].n_errors;
      end
    end
    return n_errors + n + ((sb != null) ? sb.errors() : 0);
  endfunction

  // End of test: the scoreboard's own checks (nothing lost, duplicated or outstanding), no
  // agent with anything outstanding, at least one check made, every sent transaction answered.
  // min_rd, min_wr, min_beats: the completed reads, writes and data beats (all managers) that
  // the test must reach; the scoreboard must have made at least one data or field comparison.
  function void end_checks(longint unsigned min_rd = 0, longint unsigned min_wr = 0,
                           longint unsigned min_beats = 0);
    longint unsigned t_rd;
    longint unsigned t_wr;
    longint unsigned t_beats;
    drain_done();
    sb.report();
    if (sb.data_checks() == 0) error("the scoreboard made no data or field comparison");
    $display("HK_INFO end of test: %s", model.out_report());
    t_rd = 0;
    t_wr = 0;
    t_beats = 0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      t_rd += n_rd[m];
      t_wr += n_wr[m];
      t_beats += n_beats[m];
    end
    $display(
        "HK_INFO end of test: %0d reads, %0d writes, %0d data beats completed (minimum %0d, %0d, %0d), %0d data and field comparisons",
        t_rd, t_wr, t_beats, min_rd, min_wr, min_beats, sb.data_checks());
    if (t_rd < min_rd || t_wr < min_wr || t_beats < min_beats)
      error($sformatf(
            "%0d reads, %0d writes and %0d data beats completed, below the test's minimum of %0d, %0d, %0d",
            t_rd,
            t_wr,
            t_beats,
            min_rd,
            min_wr,
            min_beats
            ));
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      if (!mgr[m].idle() || mgr[m].mon.outstanding() != 0)
        error($sformatf("manager agent %0d is not idle at the end", m));
      if (n_done[m] + n_aborted[m] != n_sent[m])
        error($sformatf(
              "manager %0d: %0d transactions sent, %0d completed, %0d aborted",
              m,
              n_sent[m],
              n_done[m],
              n_aborted[m]
              ));
    end
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      if (!sub[s].idle() || sub[s].mon.outstanding() != 0)
        error($sformatf("subordinate agent %0d is not idle at the end", s));
    end
    if (dbm != null && (dbm.mon.outstanding() != 0 || model.dbg.busy))
      error($sformatf(
            "the debug manager's transfer (%s) has not completed at the end", model.dbg.xfer_str()
            ));
  endfunction

  static function string stage_of(hk_model_txn r);
    if (r.to_err) return " (error responder)";
    if (r.sreq == null) return " (not at the subordinate)";
    if (r.srsp == null) return " (no subordinate response)";
    return " (response not at the manager)";
  endfunction

  // What is still pending, for a hang.
  function void report_hang();
    if (!built) return;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      $display("%s", $sformatf({"HK_HANG mgr%0d: queued %0d, idle %0d, driver outstanding ",
                                "wr %0d rd %0d, monitor outstanding %0d"}, m, mgr[m].req_q.size(),
                                 mgr[m].idle(), mgr[m].drv.outstanding_wr(),
                                 mgr[m].drv.outstanding_rd(), mgr[m].mon.outstanding()));
    end
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      $display("HK_HANG sub%0d: idle %0d, outstanding wr %0d rd %0d, monitor outstanding %0d", s,
               sub[s].idle(), sub[s].drv.outstanding_wr(), sub[s].drv.outstanding_rd(),
               sub[s].mon.outstanding());
    end
    if (dbm != null)
      $display(
          "HK_HANG debug manager: busy %0d (%s), monitor outstanding %0d",
          model.dbg.busy,
          model.dbg.xfer_str(),
          dbm.mon.outstanding()
      );
    begin
      hk_model_txn q[$];
      model.outstanding(q);
      $display("HK_HANG model: %0d transactions outstanding at the managers", q.size());
      foreach (q[i]) begin
        if (i >= 10) break;
        $display("HK_HANG   %s%s", q[i].where_str(), stage_of(q[i]));
      end
    end
  endfunction

  // Latency (cycles) per manager and throughput (beats per cycle) per subordinate since the
  // last perf_clear(), and the scoreboard's path latencies.
  function void report_perf();
    longint unsigned span;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      $display("%s", $sformatf({"HK_PERF mgr%0d: %0d reads, AR to RLAST mean %0.1f max %0d ",
                                "cycles; %0d writes, AW to B mean %0.1f max %0d cycles"}, m,
                                 n_rd[m],
                                 (n_rd[m] == 0) ? 0.0 : real'(lat_rd_sum[m]) / real'(n_rd[m]),
                                 lat_rd_max[m], n_wr[m],
                                 (n_wr[m] == 0) ? 0.0 : real'(lat_wr_sum[m]) / real'(n_wr[m]),
                                 lat_wr_max[m]));
    end
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      span = sub_seen[s] ? sub_last[s] - sub_first[s] + 1 : 0;
      $display("%s", $sformatf({"HK_PERF sub%0d: %0d R and %0d W beats in %0d cycles (first ",
                                "to last beat): R %0.3f, W %0.3f beats/cycle"}, s, sub_r_beats[s],
                                 sub_w_beats[s], span,
                                 (span == 0) ? 0.0 : real'(sub_r_beats[s]) / real'(span),
                                 (span == 0) ? 0.0 : real'(sub_w_beats[s]) / real'(span)));
    end
    sb.report_latency();
  endfunction
endclass
