// Hickory-AXI reference model: the performance monitor as its unit page specifies it, driven
// by the testbench's observation of the fabric (hk_fab_obs), never by the design's counters.
// Requests at an arbiter, grants taken and lost arbitration come from the request crossbar's
// input handshakes; the slot terms (first-level grant, slot owner, reserved slot) and the
// W-order wait from the arbiters' exports, and the remapper and reorder stalls from the manager
// nodes' stall outputs; the regulator stall and the firewall drain are not formed (hk_perf_env
// checks the design's counts against the QoS model and the firewall scoreboard).
// Arbiter terms one cycle late (unit page, "Observation points"): REQ of a subordinate source,
// LOST, OWN_USED, OWN_UNU and OTHER counted in cycle t describe the arbitration of cycle t - 1,
// the exports as they arrive (the arbiters register them) and the handshake terms from the
// previous cycle's observation. +HK_ARB_EVT_LAG=0 takes the handshake terms of the same cycle,
// for a tree whose arbiter does not yet register its event outputs (the arbiter's own page
// then gives them in the cycle of the arbitration).
// Per cycle it forms every source's conditions, applies the register writes that the register
// bus carries in that cycle (the write of a request in cycle T acts on the events of cycles T
// on; a clear restarts at 0 and counts T; a load is the written value plus the events of T:
// "Control: start, stop, freeze, clear"), then counts the cycle in every enabled group when it
// is counted (RUN = 1, FREEZE = 0). An overflow with FREEZE_ON_OVF = 1 sets FREEZE four cycles
// after the overflowing event ("Counters, width and overflow").
// Reads (unit page, "Registers"): there is no snapshot copy; a read whose request is in cycle
// T returns the live counters with the events of the counted cycles up to T - 1. The model
// takes the expected value of every read of the range at its request cycle, before that
// cycle's events (read_capture), and read_expect() returns it; CYC_IDLE is ELAPSED - CYC_ARB -
// CYC_XFER of the same state.
// Group configuration is taken as written at its register-bus cycle; the page gives it effect
// from T + 2, so the tests program groups while no cycle is counted.
// The counter threshold trigger is modelled by hk_perf_thr_model (thr): the overflows of the
// selected counter, each due as one trigger pulse four cycles after its event.
// The interrupt event ("Counters, width and overflow": a one-cycle pulse in a cycle after any
// overflow flag of the monitor went from 0 to 1): every cycle in which a flag rises must give
// its own irq_evt pulse of the unit within IRQ_WINDOW cycles, pulses and rise cycles pair one to
// one in order, and no pulse comes without an unpaired rise before it.
class hk_perf_model extends hk_obs_listener;
  localparam int unsigned MAX_GRP = 16;
  localparam int unsigned N_SRC = 32;
  localparam int unsigned FREEZE_DELAY = 4;
  localparam int unsigned IRQ_WINDOW = 8;
  localparam longint unsigned MAX32 = 64'hFFFF_FFFF;

  int unsigned n_grp;
  hk_perf_grp_model grp[MAX_GRP];
  hk_perf_cond cond[N_SRC];
  hk_perf_thr_model thr;
  bit src_exists[N_SRC];

  // Global state.
  bit [3:0] ctrl;  // PERF_CTRL [3:0]
  bit ovf_frozen;
  bit elapsed_ovf;
  longint unsigned elapsed;
  // Expected reads taken at their request cycle: per address the last one.
  bit [31:0] cap_data[bit [15:0]];
  bit [31:0] cap_care[bit [15:0]];
  bit cap_err[bit [15:0]];
  // Arbiter terms of the previous cycle (req[s][k], take[s][k] per subordinate and direction).
  bit [hk_fab_obs::NFM-1:0] prev_req[2*hk_fab_obs::NS];
  bit [hk_fab_obs::NFM-1:0] prev_take[2*hk_fab_obs::NS];
  longint unsigned freeze_at;  // cycle from which FREEZE is set by an overflow (0: none)
  bit freeze_pending;
  // Cycles with an overflow flag rise waiting for their interrupt pulse (each cycle once), and
  // pulses seen.
  longint unsigned irq_due[$];
  longint unsigned n_irq_pulses;
  longint unsigned n_ovf_rises;
  // Register-bus cycle of the last write that stopped counting (RUN to 0 or FREEZE to 1: the
  // counters then hold the events before it) and of the last clear.
  longint unsigned t_halt;
  longint unsigned t_clear;
  longint unsigned n_counted;  // counted cycles seen
  longint unsigned n_counted_clr;  // counted cycles since the last clear
  bit elapsed_loaded;  // ELAPSED was written since the last clear
  int unsigned n_errors;
  hk_fab_obs obs;
  // The reference model (set by hk_perf_env): its QoS regulator models' held cycles per
  // manager and direction (read 0, write 1), taken at the last clear and the last halt.
  hk_ref_model ref_m;
  longint unsigned qos_held_clr[hk_fab_obs::NM][2];
  longint unsigned qos_held_snap[hk_fab_obs::NM][2];
  bit debug;  // +HK_MON_DEBUG: every register write, flag rise and interrupt pulse
  int unsigned arb_lag;  // cycles from an arbitration to its terms at the monitor (1, or 0)

  function new(hk_fab_obs o);
    obs = o;
    n_grp = hk_perf_map::perf_groups();
    debug = $test$plusargs("HK_MON_DEBUG");
    arb_lag = 1;
    void'($value$plusargs("HK_ARB_EVT_LAG=%d", arb_lag));
    for (int unsigned g = 0; g < MAX_GRP; g++) grp[g] = new(g);
    thr = new();
    for (int unsigned i = 0; i < N_SRC; i++) begin
      cond[i] = new();
      src_exists[i] = (i < 16) ? (i / 2 < hk_dv_cfg::num_mgr) : ((i - 16) / 2 < hk_dv_cfg::num_sub);
    end
    reset_state();
  endfunction

  function void error(string msg);
    n_errors++;
    $error("hk_perf_model: %s", msg);
  endfunction

  function void reset_state();
    ctrl = '0;
    n_counted_clr = 0;
    elapsed_loaded = 1'b0;
    ovf_frozen = 0;
    elapsed_ovf = 0;
    elapsed = 0;
    cap_data.delete();
    cap_care.delete();
    cap_err.delete();
    foreach (prev_req[i]) begin
      prev_req[i]  = '0;
      prev_take[i] = '0;
    end
    freeze_pending = 0;
    irq_due.delete();
    for (int unsigned g = 0; g < MAX_GRP; g++) grp[g].reset();
    thr.reset();
  endfunction

  virtual function void obs_reset();
    reset_state();
  endfunction

  function bit run();
    return ctrl[hk_perf_map::CTRL_RUN];
  endfunction
  function bit frozen();
    return ctrl[hk_perf_map::CTRL_FREEZE];
  endfunction
  function bit sat();
    return ctrl[hk_perf_map::CTRL_SAT];
  endfunction

  // ------------------------------------------------------------------------------------------
  // Per cycle
  // ------------------------------------------------------------------------------------------
  static function bit in_range(bit [15:0] a);
    return a >= hk_perf_map::PERF_FIRST && a <= hk_perf_map::PERF_LAST;
  endfunction

  virtual function void obs_cycle(hk_fab_obs o);
    bit counted;
    bit any_ovf;
    bit [hk_fab_obs::NFM-1:0] cur_req[2*hk_fab_obs::NS];
    bit [hk_fab_obs::NFM-1:0] cur_take[2*hk_fab_obs::NS];
    if (o.rb_req && o.rb_write && in_range(o.rb_addr))
      apply_write(o.rb_addr, o.rb_wdata, o.rb_strb, o.cyc);
    if (freeze_pending && o.cyc >= freeze_at) begin
      ctrl[hk_perf_map::CTRL_FREEZE] = 1'b1;
      ovf_frozen = 1'b1;
      freeze_pending = 1'b0;
    end
    // A read requested now returns the state with the events up to the previous cycle.
    if (o.rb_req && !o.rb_write && in_range(o.rb_addr)) read_capture(o.rb_addr, o.cyc);
    check_irq(o);
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      for (int d = 0; d < 2; d++) req_take(o, s, d[0], cur_req[2*s+d], cur_take[2*s+d]);
    end
    if (arb_lag == 0) begin
      prev_req  = cur_req;
      prev_take = cur_take;
    end
    counted = run() && !frozen();
    if (counted) begin
      n_counted++;
      n_counted_clr++;
      form_conditions(o);
      any_ovf = 1'b0;
      if (hk_perf_grp_model::update(elapsed, 1, MAX32, sat())) begin
        if (!elapsed_ovf) note_rise(o.cyc);
        elapsed_ovf = 1'b1;
        any_ovf = 1'b1;
      end
      for (int unsigned g = 0; g < n_grp; g++) begin
        bit [31:0] ovf_prev;
        grp[g].ovf_now = '0;
        if (!grp[g].en()) continue;
        ovf_prev = grp[g].ovf;
        if (grp[g].count(grp[g].bad_port() ? null : cond[grp[g].src()], sat())) begin
          any_ovf = 1'b1;
          if ((grp[g].ovf & ~ovf_prev) != 0) note_rise(o.cyc);
        end
      end
      if (any_ovf && ctrl[hk_perf_map::CTRL_FREEZE_ON_OVF] && !freeze_pending) begin
        freeze_pending = 1'b1;
        freeze_at = o.cyc + 64'(FREEZE_DELAY);
      end
    end
    thr_cycle(o, counted);
    prev_req  = cur_req;
    prev_take = cur_take;
  endfunction

  // The threshold trigger: the overflows of the selected counter in this cycle (none when not
  // counted) and the observed trigger pulse.
  protected function void thr_cycle(hk_fab_obs o, bit counted);
    bit ovf;
    ovf = 1'b0;
    if (counted && thr.valid(n_grp)) ovf = grp[thr.grp()].ovf_now[thr.cnt()];
    thr.overflow(o.cyc, ovf);
    thr.observe(o.cyc, o.trig_perf);
  endfunction

  protected function void note_rise(longint unsigned c);
    if (debug) $display("HK_DEBUG perf %0d: overflow flag rise", c);
    n_ovf_rises++;
    // Flags rising in one cycle (several counters, groups or ELAPSED) give one pulse.
    if (irq_due.size() != 0 && irq_due[$] == c) return;
    irq_due.push_back(c);
  endfunction

  // Interrupt pulses: the flag rises of cycle t give one pulse within t + 1 .. t + IRQ_WINDOW.
  // A pulse pairs with the oldest rise cycle not yet paired; rises in different cycles each
  // have their own pulse, also when they are a few cycles apart.
  protected function void check_irq(hk_fab_obs o);
    if (o.irq_perf) begin
      if (debug) $display("HK_DEBUG perf %0d: interrupt pulse", o.cyc);
      n_irq_pulses++;
      if (irq_due.size() == 0 || irq_due[0] >= o.cyc)
        error($sformatf("interrupt pulse in cycle %0d without an overflow", o.cyc));
      else void'(irq_due.pop_front());
    end
    if (irq_due.size() != 0 && o.cyc > irq_due[0] + 64'(IRQ_WINDOW)) begin
      error($sformatf(
            "no interrupt pulse within %0d cycles of the overflow in cycle %0d",
            IRQ_WINDOW,
            irq_due[0]
            ));
      void'(irq_due.pop_front());
    end
  endfunction

  // The conditions of every source in this cycle (unit page, table of "Observation points").
  protected function void form_conditions(hk_fab_obs o);
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      mgr_cond(o, m, 1'b0, cond[2*m]);
      mgr_cond(o, m, 1'b1, cond[2*m+1]);
    end
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      sub_cond(o, s, 1'b0, cond[16+2*s]);
      sub_cond(o, s, 1'b1, cond[16+2*s+1]);
    end
  endfunction

  // Arbiter index of subordinate s for a direction: 2s for AW, 2s + 1 for AR.
  static function int unsigned arb_of(int unsigned s, bit wr);
    return 2 * s + (wr ? 0 : 1);
  endfunction

  // req[s][k] and take[s][k] of the page's "Observation points" over the fabric managers k, from
  // the request crossbar's input handshakes (valid with the decoded subordinate s; taken in the
  // cycle of the handshake), not from the arbiter's exports.
  static function void req_take(hk_fab_obs o, int unsigned s, bit wr,
                                output bit [hk_fab_obs::NFM-1:0] req,
                                output bit [hk_fab_obs::NFM-1:0] take);
    req  = '0;
    take = '0;
    for (int unsigned k = 0; k < hk_dv_cfg::num_fmgr; k++) begin
      if (wr) begin
        req[k]  = o.f_awvalid[k] && 32'(o.f_awsub[k]) == s;
        take[k] = req[k] && o.f_awready[k];
      end else begin
        req[k]  = o.f_arvalid[k] && 32'(o.f_arsub[k]) == s;
        take[k] = req[k] && o.f_arready[k];
      end
    end
  endfunction

  protected function void mgr_cond(hk_fab_obs o, int unsigned m, bit wr, hk_perf_cond c);
    bit [hk_fab_obs::NFM-1:0] others;  // every fabric manager but m, the debug manager included
    c.clear();
    others = ~(hk_fab_obs::NFM'(1) << m);
    if (!wr) begin
      c.beat = o.m_rvalid[m] && o.m_rready[m];
      c.req = o.x_arvalid[m];
      c.addr_v = o.m_arvalid[m] && !o.m_arready[m];
      c.data_v = o.m_rvalid[m] && !o.m_rready[m];
      c.remap = o.rd_stall_full[m];
      c.rob = o.rd_stall_dest[m] || o.rd_stall_space[m];
      c.txn = o.m_arvalid[m] && o.m_arready[m];
      c.txn_id = o.m_arid[m];
      c.txn_qos = o.m_arqos[m];
      c.txn_addr = o.m_araddr[m];
      c.txn_beats = int'(o.m_arlen[m]) + 1;
      c.lat = o.lat_rd_valid[m];
      c.lat_cycles = o.lat_rd_cycles[m];
      c.lat_id = o.lat_rd_id[m];
    end else begin
      c.beat = o.m_wvalid[m] && o.m_wready[m];
      c.req = o.x_awvalid[m];
      c.addr_v = o.m_awvalid[m] && !o.m_awready[m];
      c.data_v = o.m_wvalid[m] && !o.m_wready[m];
      c.remap = o.wr_stall_full[m];
      c.txn = o.m_awvalid[m] && o.m_awready[m];
      c.txn_id = o.m_awid[m];
      c.txn_qos = o.m_awqos[m];
      c.txn_addr = o.m_awaddr[m];
      c.txn_beats = int'(o.m_awlen[m]) + 1;
      c.lat = o.lat_wr_valid[m];
      c.lat_cycles = o.lat_wr_cycles[m];
      c.lat_id = o.lat_wr_id[m];
    end
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      int unsigned a;
      bit taken;
      bit [hk_fab_obs::NFM-1:0] req;
      bit [hk_fab_obs::NFM-1:0] take;
      a = arb_of(s, wr);
      req = prev_req[2*s+(wr?1 : 0)];
      take = prev_take[2*s+(wr?1 : 0)];
      taken = take != '0;
      if (req[m] && (take & others) != '0) c.lost = 1'b1;
      if (take[m] && o.arb_lvl1[a]) c.own_used = 1'b1;
      if (o.arb_owner[a][m] && !req[m]) c.own_unu = 1'b1;
      if (o.arb_owner[a][m] && taken && !o.arb_lvl1[a]) c.other = 1'b1;
      if (wr && o.wow[s][m]) c.worder = 1'b1;
    end
  endfunction

  protected function void sub_cond(hk_fab_obs o, int unsigned s, bit wr, hk_perf_cond c);
    int unsigned a;
    bit taken;
    bit [hk_fab_obs::NFM-1:0] req;
    bit [hk_fab_obs::NFM-1:0] take;
    c.clear();
    a = arb_of(s, wr);
    req = prev_req[2*s+(wr?1 : 0)];
    take = prev_take[2*s+(wr?1 : 0)];
    taken = take != '0;
    if (!wr) begin
      c.beat = o.s_rvalid[s] && o.s_rready[s];
      c.addr_v = o.s_arvalid[s] && !o.s_arready[s];
      c.data_v = o.s_rvalid[s] && !o.s_rready[s];
      c.txn = o.s_arvalid[s] && o.s_arready[s];
      c.txn_id = o.s_arid[s];
      c.txn_qos = o.s_arqos[s];
      c.txn_addr = o.s_araddr[s];
      c.txn_beats = int'(o.s_arlen[s]) + 1;
    end else begin
      c.beat = o.s_wvalid[s] && o.s_wready[s];
      c.addr_v = o.s_awvalid[s] && !o.s_awready[s];
      c.data_v = o.s_wvalid[s] && !o.s_wready[s];
      c.txn = o.s_awvalid[s] && o.s_awready[s];
      c.txn_id = o.s_awid[s];
      c.txn_qos = o.s_awqos[s];
      c.txn_addr = o.s_awaddr[s];
      c.txn_beats = int'(o.s_awlen[s]) + 1;
      c.worder = o.wow[s] != '0;
    end
    c.req = req != '0;
    c.lost = taken && (req & ~take) != '0;
    c.own_used = o.arb_lvl1[a] && taken;
    c.own_unu = o.arb_reserved[a] && (o.arb_owner[a] & req) == '0;
    c.other = taken && !o.arb_lvl1[a] && o.arb_reserved[a];
  endfunction

  // ------------------------------------------------------------------------------------------
  // Register writes (at their register-bus cycle t)
  // ------------------------------------------------------------------------------------------
  protected function void apply_write(bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                                      longint unsigned t);
    if (debug)
      $display("HK_DEBUG perf %0d: write 0x%04h = 0x%08h strobes %b", t, addr, wdata, strb);
    if (addr >= hk_perf_map::PERF_GLB) begin
      case (addr)
        hk_perf_map::PERF_CTRL: begin
          bit was;
          was  = run() && !frozen();
          ctrl = 4'(hk_perf_grp_model::merge({28'd0, ctrl}, wdata, strb));
          if (was && !(run() && !frozen())) halt(t);
        end
        hk_perf_map::PERF_CMD: begin
          // Bit 0 (formerly SNAPSHOT) is reserved: no effect.
          if (strb[0] && wdata[hk_perf_map::CMD_CLEAR]) clear(t);
        end
        hk_perf_map::PERF_STATUS: begin
          bit [31:0] m;
          m = hk_perf_grp_model::merge(32'd0, wdata, strb);
          if (m[hk_perf_map::STATUS_OVF_FROZEN]) ovf_frozen = 1'b0;
          if (m[hk_perf_map::STATUS_ELAPSED_OVF]) elapsed_ovf = 1'b0;
        end
        hk_perf_map::PERF_ELAPSED: begin
          // A load needs all four strobes.
          if (strb == 4'hF) begin
            elapsed = 64'(wdata);
            elapsed_loaded = 1'b1;
          end
        end
        hk_perf_map::PERF_THR_SEL, hk_perf_map::PERF_THR_STATUS: thr.write(addr, wdata, strb, t);
        default: ;
      endcase
    end else begin
      int unsigned g;
      bit [7:0] ofs;
      g   = int'(32'(addr) - 32'(hk_perf_map::PERF_GRP_BASE)) / 256;
      ofs = addr[7:0];
      if (g < n_grp && hk_perf_grp_model::mapped(ofs)) grp[g].write(ofs, wdata, strb);
    end
  endfunction

  // Counting stopped by a write of cycle t (RUN to 0 or FREEZE to 1): the counters hold the
  // events before t.
  protected function void halt(longint unsigned t);
    t_halt = t;
    qos_held(qos_held_snap);
  endfunction

  protected function void qos_held(output longint unsigned h[hk_fab_obs::NM][2]);
    for (int unsigned m = 0; m < hk_fab_obs::NM; m++) begin
      for (int d = 0; d < 2; d++) begin
        h[m][d] = 0;
        if (ref_m != null && m < hk_dv_cfg::num_mgr && ref_m.qos[m] != null)
          h[m][d] = ref_m.qos[m].held_cycles[d];
      end
    end
  endfunction

  protected function void clear(longint unsigned t);
    for (int unsigned g = 0; g < n_grp; g++) grp[g].clear();
    elapsed = 0;
    elapsed_ovf = 1'b0;
    ovf_frozen = 1'b0;
    n_counted_clr = 0;
    elapsed_loaded = 1'b0;
    t_clear = t;
    qos_held(qos_held_clr);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Reads
  // ------------------------------------------------------------------------------------------
  // The expected value of a read of addr requested in cycle t, taken before the events of t.
  // The bits that the page lets move around t are left undefined: FREEZE, OVF_FROZEN and
  // COUNTING while an overflow's freeze is due within a few cycles, HIT while a trigger pulse
  // is due or has just come.
  protected function void read_capture(bit [15:0] addr, longint unsigned t);
    bit [31:0] d;
    bit [31:0] c;
    bit e;
    read_expect(addr, d, c, e);
    if (freeze_pending && freeze_at <= t + 3) begin
      if (addr == hk_perf_map::PERF_CTRL) c[hk_perf_map::CTRL_FREEZE] = 1'b0;
      if (addr == hk_perf_map::PERF_STATUS) c = c & ~32'h3;
    end
    if (addr == hk_perf_map::PERF_THR_STATUS && thr.hit_unsure(t)) c[0] = 1'b0;
    cap_data[addr] = d;
    cap_care[addr] = c;
    cap_err[addr]  = e;
  endfunction

  // The expected value of the last read of addr (taken at its request cycle); returns 0 when
  // no request of a read of addr was seen.
  function bit read_captured(bit [15:0] addr, output bit [31:0] data, output bit [31:0] care,
                             output bit err);
    if (!cap_data.exists(addr)) begin
      read_expect(addr, data, care, err);
      return 1'b0;
    end
    data = cap_data[addr];
    care = cap_care[addr];
    err  = cap_err[addr];
    cap_data.delete(addr);
    cap_care.delete(addr);
    cap_err.delete(addr);
    return 1'b1;
  endfunction

  // Expected read of addr in the monitor's range from the model's state now: data, defined
  // bits and PSLVERR.
  function void read_expect(bit [15:0] addr, output bit [31:0] data, output bit [31:0] care,
                            output bit err);
    data = '0;
    care = '1;
    err  = 1'b0;
    if (addr >= hk_perf_map::PERF_GLB) begin
      case (addr)
        hk_perf_map::PERF_CTRL: begin
          data = {28'd0, ctrl};
          care = 32'h0000_000F;
        end
        hk_perf_map::PERF_CMD: data = '0;
        hk_perf_map::PERF_STATUS: begin
          data = {29'd0, elapsed_ovf, ovf_frozen, run() && !frozen()};
          care = 32'h0000_0007;
        end
        hk_perf_map::PERF_OVF: begin
          for (int unsigned g = 0; g < n_grp; g++)
          data[g] = (grp[g].ovf & hk_perf_map::GRP_OVF_MASK) != '0;
        end
        hk_perf_map::PERF_INFO: data = {8'(hk_perf_map::perf_bind()), 8'd32, 8'd8, 8'(n_grp)};
        hk_perf_map::PERF_ELAPSED: data = 32'(elapsed);
        hk_perf_map::PERF_THR_SEL, hk_perf_map::PERF_THR_STATUS: thr.read(addr, data, care);
        default: err = 1'b1;
      endcase
    end else begin
      int unsigned g;
      bit [7:0] ofs;
      g   = int'(32'(addr) - 32'(hk_perf_map::PERF_GRP_BASE)) / 256;
      ofs = addr[7:0];
      if (g >= n_grp || !hk_perf_grp_model::mapped(ofs)) err = 1'b1;
      else grp[g].read(ofs, 32'(elapsed), data, care);
    end
    if (err) data = '0;
  endfunction

  // Open interrupt and trigger expectations at the end of a test.
  function void end_check();
    thr.end_check();
    if (irq_due.size() != 0)
      error($sformatf("%0d overflow(s) without their interrupt pulse", irq_due.size()));
  endfunction
endclass
