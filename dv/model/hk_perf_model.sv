// Hickory-AXI reference model: the performance monitor as its unit page specifies it, driven
// by the testbench's observation of the fabric (hk_fab_obs), never by the design's counters.
// Per cycle it forms every source's conditions from the observed signals (unit page,
// "Observation points"), applies the register writes that the register bus carries in that
// cycle (the write of a request in cycle T acts on the events of cycles T on; a snapshot takes
// the counts up to T - 1, a clear restarts at 0 and counts T; a load is the written value plus
// the events of T: "Control: start, stop, freeze, snapshot, clear"), then counts the cycle in
// every enabled group when it is counted (RUN = 1, FREEZE = 0). An overflow with
// FREEZE_ON_OVF = 1 sets FREEZE four cycles after the overflowing event ("Counters, width and
// overflow"). The expected value of every register read comes from read_expect().
// Group configuration is taken as written at its register-bus cycle; the page leaves its effect
// open by a cycle while counting, so the tests program groups while no cycle is counted.
// The counter threshold trigger is modelled by hk_perf_thr_model (thr): its registers are
// written here, and it compares the selected counter's model value every cycle, counted or not.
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
  bit elapsed_sat;  // saturated (saturate mode): no count, no overflow until a clear or load
  bit [31:0] snap_elapsed;
  bit [31:0] snap_time;
  bit snap_valid;
  longint unsigned freeze_at;  // cycle from which FREEZE is set by an overflow (0: none)
  bit freeze_pending;
  // Cycles with an overflow flag rise waiting for their interrupt pulse (each cycle once), and
  // pulses seen.
  longint unsigned irq_due[$];
  longint unsigned n_irq_pulses;
  longint unsigned n_ovf_rises;
  // Cycle of the last snapshot and clear commands (register-bus cycle T).
  longint unsigned t_snapshot;
  longint unsigned t_clear;
  longint unsigned n_counted;  // counted cycles seen
  int unsigned n_errors;
  hk_fab_obs obs;
  bit debug;  // +HK_MON_DEBUG: every register write, flag rise and interrupt pulse

  function new(hk_fab_obs o);
    obs   = o;
    n_grp = hk_perf_map::perf_groups();
    debug = $test$plusargs("HK_MON_DEBUG");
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
    ovf_frozen = 0;
    elapsed_ovf = 0;
    elapsed = 0;
    elapsed_sat = 0;
    // Snapshot copies reset to the clear values.
    snap_valid = 1;
    snap_elapsed = 0;
    snap_time = 0;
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
  virtual function void obs_cycle(hk_fab_obs o);
    bit counted;
    bit any_ovf;
    if (o.rb_req && o.rb_write && o.rb_addr >= hk_perf_map::PERF_FIRST &&
        o.rb_addr <= hk_perf_map::PERF_LAST)
      apply_write(o.rb_addr, o.rb_wdata, o.rb_strb, o.cyc);
    if (freeze_pending && o.cyc >= freeze_at) begin
      ctrl[hk_perf_map::CTRL_FREEZE] = 1'b1;
      ovf_frozen = 1'b1;
      freeze_pending = 1'b0;
    end
    check_irq(o);
    counted = run() && !frozen();
    if (!counted) begin
      thr_cycle(o);
      return;
    end
    n_counted++;
    form_conditions(o);
    any_ovf = 1'b0;
    if (elapsed_sat) begin
      // Saturated: ELAPSED stays at all ones without a further overflow.
    end else if (elapsed + 1 > MAX32) begin
      elapsed = sat() ? MAX32 : 0;
      elapsed_sat = sat();
      if (!elapsed_ovf) note_rise(o.cyc);
      elapsed_ovf = 1'b1;
      any_ovf = 1'b1;
    end else begin
      elapsed++;
    end
    for (int unsigned g = 0; g < n_grp; g++) begin
      bit [31:0] ovf_prev;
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
    thr_cycle(o);
  endfunction

  // The threshold comparison of this cycle (after its events) and the observed trigger pulse.
  protected function void thr_cycle(hk_fab_obs o);
    bit ok;
    bit [31:0] v;
    ok = thr.valid(n_grp);
    v  = ok ? grp[thr.grp()].live_word(thr.cnt()) : 32'd0;
    thr.compare(o.cyc, ok, v);
    thr.observe(o.cyc, o.trig_perf);
  endfunction

  // The selected counter's model value now (0 when the selection names no counter).
  function bit [31:0] thr_value();
    if (!thr.valid(n_grp)) return 32'd0;
    return grp[thr.grp()].live_word(thr.cnt());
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
      a = arb_of(s, wr);
      taken = o.arb_take[a] != '0;
      if (o.arb_req[a][m] && (o.arb_take[a] & others) != '0) c.lost = 1'b1;
      if (o.arb_take[a][m] && o.arb_lvl1[a]) c.own_used = 1'b1;
      if (o.arb_owner[a][m] && !o.arb_req[a][m]) c.own_unu = 1'b1;
      if (o.arb_owner[a][m] && taken && !o.arb_lvl1[a]) c.other = 1'b1;
      if (wr && o.wow[s][m]) c.worder = 1'b1;
    end
  endfunction

  protected function void sub_cond(hk_fab_obs o, int unsigned s, bit wr, hk_perf_cond c);
    int unsigned a;
    bit taken;
    c.clear();
    a = arb_of(s, wr);
    taken = o.arb_take[a] != '0;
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
    c.req = o.arb_req[a] != '0;
    c.lost = taken && (o.arb_req[a] & ~o.arb_take[a]) != '0;
    c.own_used = o.arb_lvl1[a] && taken;
    c.own_unu = o.arb_reserved[a] && (o.arb_owner[a] & o.arb_req[a]) == '0;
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
        hk_perf_map::PERF_CTRL: ctrl = 4'(hk_perf_grp_model::merge({28'd0, ctrl}, wdata, strb));
        hk_perf_map::PERF_CMD: begin
          if (strb[0] && wdata[hk_perf_map::CMD_SNAPSHOT]) snapshot(t);
          if (strb[0] && wdata[hk_perf_map::CMD_CLEAR]) clear(t);
        end
        hk_perf_map::PERF_STATUS: begin
          bit [31:0] m;
          m = hk_perf_grp_model::merge(32'd0, wdata, strb);
          if (m[hk_perf_map::STATUS_OVF_FROZEN]) ovf_frozen = 1'b0;
          if (m[hk_perf_map::STATUS_ELAPSED_OVF]) elapsed_ovf = 1'b0;
        end
        hk_perf_map::PERF_ELAPSED: begin
          elapsed = 64'(hk_perf_grp_model::merge(32'(elapsed), wdata, strb));
          elapsed_sat = 1'b0;
        end
        hk_perf_map::PERF_THR_SEL, hk_perf_map::PERF_THR_VAL, hk_perf_map::PERF_THR_STATUS:
        thr.write(addr, wdata, strb, t);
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

  protected function void snapshot(longint unsigned t);
    for (int unsigned g = 0; g < n_grp; g++) grp[g].snapshot();
    snap_elapsed = 32'(elapsed);
    snap_time = obs.time_of(t);
    snap_valid = 1'b1;
    t_snapshot = t;
  endfunction

  protected function void clear(longint unsigned t);
    for (int unsigned g = 0; g < n_grp; g++) grp[g].clear();
    elapsed = 0;
    elapsed_sat = 1'b0;
    elapsed_ovf = 1'b0;
    ovf_frozen = 1'b0;
    t_clear = t;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Reads
  // ------------------------------------------------------------------------------------------
  // Expected read of addr in the monitor's range: data, defined bits and PSLVERR.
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
          for (int unsigned g = 0; g < n_grp; g++) data[g] = grp[g].ovf != '0;
        end
        hk_perf_map::PERF_INFO: data = {8'd0, 8'd32, 8'd8, 8'(n_grp)};
        hk_perf_map::PERF_ELAPSED: begin
          data = snap_elapsed;
          if (!snap_valid) care = '0;
        end
        hk_perf_map::PERF_SNAP_TIME: begin
          data = snap_time;
          if (!snap_valid) care = '0;
        end
        hk_perf_map::PERF_THR_SEL, hk_perf_map::PERF_THR_VAL, hk_perf_map::PERF_THR_STATUS:
        thr.read(addr, data, care);
        default: err = 1'b1;
      endcase
    end else begin
      int unsigned g;
      bit [7:0] ofs;
      g   = int'(32'(addr) - 32'(hk_perf_map::PERF_GRP_BASE)) / 256;
      ofs = addr[7:0];
      if (g >= n_grp || !hk_perf_grp_model::mapped(ofs)) err = 1'b1;
      else grp[g].read(ofs, data, care);
    end
    if (err) data = '0;
  endfunction

  // Open interrupt expectations at the end of a test.
  function void end_check();
    thr.end_check();
    if (irq_due.size() != 0)
      error($sformatf("%0d overflow(s) without their interrupt pulse", irq_due.size()));
  endfunction
endclass
