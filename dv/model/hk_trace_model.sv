// Hickory-AXI reference model: the trace's event selection as its unit page specifies it
// ("Events and observation points", "Filter", "Ring, modes, start and stop"), driven by the
// testbench's observation (hk_fab_obs): every event of every source in every cycle, the
// filter registers and ACTIVE as the register writes set them, and the list of admitted events
// with the packet each must give (TIME = top_time of the observation cycle). The decoder
// (hk_trace_decoder) matches the ring against these lists.
// ACTIVE: a START or STOP command of a register-bus request in cycle T changes ACTIVE for the
// events of cycle T + 2 on (the edge that starts the acknowledge cycle); a CLEAR empties the
// lists. A stop by a full ring in stop mode happens at an internal cycle that the ports do not
// show: the model keeps admitting and the decoder bounds that cycle (see there); once the
// decoder has placed the filling write (ring_filled()), ACTIVE is 0 and FULL is 1 until a
// CLEAR, so that a START in stop mode or a start trigger is refused, as the page's "Bad
// programming" and "Triggers" say, and the CLEAR empties the lists. Triggers: a
// pulse in cycle t on a trigger input whose TRACE_TRIG action is start sets ACTIVE from cycle
// t + 1; one whose action is stop clears it from t + 1 when it is set, and the unit's
// interrupt event must pulse (within IRQ_WINDOW cycles); a stop wins over a start of the same
// cycle. Every interrupt pulse of the trace must be explained by such a stop or by a filling
// write in stop mode (whose cycle the ports do not show: then a pulse is allowed while the
// ring may have filled, flagged by the tests through fill_expected). TRACE_TRIG per trigger:
// bit 0 START, bit 1 STOP, both: a stop.
// Filter changes: a write to a filter register whose register-bus request is in cycle T acts
// on the events observed from T + 2 on (the edge that starts its acknowledge cycle), like a
// command; the filter decides in the observation cycle with the values of that cycle (the top
// level's LAT_DELAY is 0, so a response is decided in its handshake cycle).
class hk_trace_model extends hk_obs_listener;
  localparam int unsigned MAX_SRC = 32;

  hk_fab_obs obs;
  int unsigned entries;
  // Registers (reset values of the register map).
  bit mode_stop;
  bit [5:0] filt_ctrl;
  bit [7:0] filt_mgr;
  bit [8:0] filt_sub;
  bit [7:0] id_match;
  bit [7:0] id_mask;
  bit [63:0] addr_lo;
  bit [63:0] addr_hi;
  bit [5:0] trig;
  // ACTIVE and its scheduled changes (cycle, value).
  bit active;
  bit full;  // stop mode: the ring filled (known from ring_filled() on, until CLEAR)
  longint unsigned act_at[$];
  bit act_val[$];
  // Filter-register writes waiting for their acknowledge edge: cycle, address, data, strobes.
  longint unsigned flt_at[$];
  bit [15:0] flt_addr[$];
  bit [31:0] flt_data[$];
  bit [3:0] flt_strb[$];
  // Admitted events per source since the last CLEAR, in observation order.
  hk_trace_pkt adm[MAX_SRC][$];
  longint unsigned n_admitted;
  longint unsigned n_events;  // events observed (admitted or not)
  int unsigned ev_cnt[MAX_SRC];  // events per source since reset
  longint unsigned t_start;  // register-bus cycle of the last START
  longint unsigned t_stop;  // of the last STOP
  // Trigger actions seen, and interrupt expectations.
  longint unsigned n_trig_start;
  longint unsigned n_trig_stop;
  longint unsigned irq_due[$];
  longint unsigned n_irq;
  bit fill_expected;  // a stop-mode fill may raise the interrupt
  localparam int unsigned IRQ_WINDOW = 6;
  int unsigned n_errors;

  function new(hk_fab_obs o);
    obs = o;
    entries = hk_perf_map::trace_entries();
    reset_state();
  endfunction

  function void error(string msg);
    n_errors++;
    $error("hk_trace_model: %s", msg);
  endfunction

  function void reset_state();
    mode_stop = 0;
    filt_ctrl = 6'h0F;
    filt_mgr = 8'((1 << hk_dv_cfg::num_mgr) - 1);
    filt_sub = {1'b1, 8'((1 << hk_dv_cfg::num_sub) - 1)};
    id_match = 0;
    id_mask = 0;
    addr_lo = 0;
    addr_hi = 64'hFF_FFFF_FFFF;
    trig = 0;
    active = 0;
    full = 0;
    for (int unsigned i = 0; i < MAX_SRC; i++) ev_cnt[i] = 0;
    act_at.delete();
    act_val.delete();
    flt_at.delete();
    flt_addr.delete();
    flt_data.delete();
    flt_strb.delete();
    clear_lists();
  endfunction

  function void clear_lists();
    for (int unsigned i = 0; i < MAX_SRC; i++) adm[i].delete();
    n_admitted = 0;
  endfunction

  virtual function void obs_reset();
    reset_state();
  endfunction

  function bit [7:0] id_bits_mask();
    return 8'((1 << hk_dv_cfg::mgr_id_w) - 1);
  endfunction

  // A register write of the trace range at its register-bus cycle t (only the effects that
  // the selection depends on; PSLVERR cases change nothing).
  protected function void apply_write(bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                                      longint unsigned t);
    bit [31:0] w;
    case (addr)
      hk_perf_map::TRACE_CMD: begin
        bit [2:0] c;
        c = (strb[0]) ? wdata[2:0] : 3'd0;
        if ($countones(c) != 1) return;
        if (c[hk_perf_map::TCMD_START] && !(mode_stop && full)) begin
          schedule(t + 64'(hk_perf_map::TRACE_ACK_DELAY), 1'b1);
          t_start = t;
        end
        if (c[hk_perf_map::TCMD_STOP]) begin
          schedule(t + 64'(hk_perf_map::TRACE_ACK_DELAY), 1'b0);
          t_stop = t;
        end
        if (c[hk_perf_map::TCMD_CLEAR] && !active) begin
          clear_lists();
          full = 0;
        end
      end
      hk_perf_map::TRACE_CTRL: begin
        if (!active && strb[0]) mode_stop = wdata[0];
      end
      hk_perf_map::TRACE_TRIG: begin
        w = hk_perf_grp_model::merge({26'd0, trig}, wdata, strb);
        trig = {w[5:4], 2'b00, w[1:0]};
      end
      hk_perf_map::FILT_CTRL:
      filt_ctrl = 6'(hk_perf_grp_model::merge({26'd0, filt_ctrl}, wdata, strb));
      hk_perf_map::FILT_MGR:
      filt_mgr = 8'(hk_perf_grp_model::merge({24'd0, filt_mgr}, wdata, strb)) &
          8'((1 << hk_dv_cfg::num_mgr) - 1);
      hk_perf_map::FILT_SUB: begin
        w = hk_perf_grp_model::merge({23'd0, filt_sub}, wdata, strb);
        filt_sub = {w[8], w[7:0] & 8'((1 << hk_dv_cfg::num_sub) - 1)};
      end
      hk_perf_map::FILT_ID: begin
        w = hk_perf_grp_model::merge({8'd0, id_mask, 8'd0, id_match}, wdata, strb);
        id_match = w[7:0] & id_bits_mask();
        id_mask = w[23:16] & id_bits_mask();
      end
      hk_perf_map::FILT_ADDR_LO:
      addr_lo[31:0] = hk_perf_grp_model::merge(addr_lo[31:0], wdata, strb);
      hk_perf_map::FILT_ADDR_LO_HI:
      addr_lo[63:32] = hk_perf_grp_model::merge(addr_lo[63:32], wdata, strb) & addr_hi_mask();
      hk_perf_map::FILT_ADDR_HI:
      addr_hi[31:0] = hk_perf_grp_model::merge(addr_hi[31:0], wdata, strb);
      hk_perf_map::FILT_ADDR_HI_HI:
      addr_hi[63:32] = hk_perf_grp_model::merge(addr_hi[63:32], wdata, strb) & addr_hi_mask();
      default: ;
    endcase
  endfunction

  // The window bounds are 40 bits in every configuration.
  function bit [31:0] addr_hi_mask();
    return 32'h0000_00FF;
  endfunction

  protected function void schedule(longint unsigned at, bit v);
    act_at.push_back(at);
    act_val.push_back(v);
  endfunction

  // The filter registers' offsets (their writes act at the acknowledge edge).
  static function bit is_filter(bit [15:0] a);
    return a >= hk_perf_map::FILT_CTRL && a <= hk_perf_map::FILT_ADDR_HI_HI;
  endfunction

  virtual function void obs_cycle(hk_fab_obs o);
    if (o.rb_req && o.rb_write && o.rb_addr >= hk_perf_map::TRACE_FIRST &&
        o.rb_addr <= hk_perf_map::TRACE_LAST) begin
      if (is_filter(o.rb_addr)) begin
        flt_at.push_back(o.cyc + 64'(hk_perf_map::TRACE_ACK_DELAY));
        flt_addr.push_back(o.rb_addr);
        flt_data.push_back(o.rb_wdata);
        flt_strb.push_back(o.rb_strb);
      end else begin
        apply_write(o.rb_addr, o.rb_wdata, o.rb_strb, o.cyc);
      end
    end
    while (flt_at.size() != 0 && flt_at[0] <= o.cyc) begin
      apply_write(flt_addr.pop_front(), flt_data.pop_front(), flt_strb.pop_front(), o.cyc);
      void'(flt_at.pop_front());
    end
    while (act_at.size() != 0 && act_at[0] <= o.cyc) begin
      active = act_val.pop_front();
      void'(act_at.pop_front());
    end
    triggers(o);
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) events_of(o, m);
  endfunction

  // Trigger pulses of this cycle act from the next one (after this cycle's events).
  protected function void triggers(hk_fab_obs o);
    bit [1:0] act_fault;
    bit [1:0] act_perf;
    bit start;
    bit stop;
    // Per trigger [0] START, [1] STOP; both set: a stop.
    act_fault = trig[1:0];
    act_perf = trig[5:4];
    start = (o.trig_fault && act_fault == 2'b01) || (o.trig_perf && act_perf == 2'b01);
    stop = (o.trig_fault && act_fault[1]) || (o.trig_perf && act_perf[1]);
    if (stop && active) begin
      schedule(o.cyc + 1, 1'b0);
      n_trig_stop++;
      irq_due.push_back(o.cyc);
    end else if (start && !stop && !active && !full) begin
      schedule(o.cyc + 1, 1'b1);
      n_trig_start++;
    end
    if (o.irq_trace) begin
      n_irq++;
      if (irq_due.size() != 0) void'(irq_due.pop_front());
      else if (!fill_expected)
        error($sformatf("trace interrupt pulse in cycle %0d without a stop trigger or a fill", o.cyc
              ));
    end
    if (irq_due.size() != 0 && o.cyc > irq_due[0] + 64'(IRQ_WINDOW)) begin
      error($sformatf(
            "no trace interrupt pulse within %0d cycles of the stop trigger of cycle %0d",
            IRQ_WINDOW,
            irq_due[0]
            ));
      void'(irq_due.pop_front());
    end
  endfunction

  protected function void events_of(hk_fab_obs o, int unsigned m);
    if (o.x_awvalid[m] && o.x_awready[m])
      req_event(o, m, 1'b1, 1'b0, o.x_awsub[m], o.x_awaddr[m], o.x_awlen[m], o.x_awsize[m],
                o.x_awburst[m], o.x_awmid[m]);
    else if (o.d_awvalid[m]) req_event(o, m, 1'b1, 1'b1, 0, o.d_awaddr[m], 0, 0, 0, o.d_awid[m]);
    if (o.x_arvalid[m] && o.x_arready[m])
      req_event(o, m, 1'b0, 1'b0, o.x_arsub[m], o.x_araddr[m], o.x_arlen[m], o.x_arsize[m],
                o.x_arburst[m], o.x_armid[m]);
    else if (o.d_arvalid[m]) req_event(o, m, 1'b0, 1'b1, 0, o.d_araddr[m], 0, 0, 0, o.d_arid[m]);
    if (o.x_awvalid[m] && o.x_awready[m] && o.d_awvalid[m])
      error($sformatf("manager %0d: a crossbar AW and a decode-error AW in cycle %0d", m, o.cyc));
    if (o.x_arvalid[m] && o.x_arready[m] && o.d_arvalid[m])
      error($sformatf("manager %0d: a crossbar AR and a decode-error AR in cycle %0d", m, o.cyc));
    if (o.m_bvalid[m] && o.m_bready[m])
      rsp_event(o, m, 1'b1, o.m_bid[m], o.m_bresp[m], o.lat_wr_valid[m], o.lat_wr_cycles[m]);
    if (o.m_rvalid[m] && o.m_rready[m] && o.m_rlast[m])
      rsp_event(o, m, 1'b0, o.m_rid[m], o.m_rresp[m], o.lat_rd_valid[m], o.lat_rd_cycles[m]);
  endfunction

  protected function bit common_admit(int unsigned m, bit wr, bit is_req, bit [15:0] id);
    if (!active) return 1'b0;
    if (is_req && !filt_ctrl[hk_perf_map::FC_REQ_EN]) return 1'b0;
    if (!is_req && !filt_ctrl[hk_perf_map::FC_RSP_EN]) return 1'b0;
    if (wr && !filt_ctrl[hk_perf_map::FC_WR_EN]) return 1'b0;
    if (!wr && !filt_ctrl[hk_perf_map::FC_RD_EN]) return 1'b0;
    if (!filt_mgr[m]) return 1'b0;
    if ((id[7:0] & id_mask) != (id_match & id_mask)) return 1'b0;
    return 1'b1;
  endfunction

  protected function void req_event(hk_fab_obs o, int unsigned m, bit wr, bit derr, bit [3:0] sub,
                                    bit [63:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                                    bit [15:0] id);
    hk_trace_pkt p;
    int unsigned idx;
    n_events++;
    idx = ev_cnt[4*m+(wr?0 : 1)]++;
    if (!common_admit(m, wr, 1'b1, id)) return;
    if (derr ? !filt_sub[8] : !filt_sub[sub]) return;
    if (filt_ctrl[hk_perf_map::FC_ADDR_EN] && !(addr >= addr_lo && addr <= addr_hi)) return;
    p = new();
    p.time_v = o.time_of(o.cyc);
    p.typ = wr ? hk_perf_map::PKT_WR_REQ : hk_perf_map::PKT_RD_REQ;
    p.derr = derr;
    p.mgr = 3'(m);
    p.sub = derr ? 3'd0 : 3'(sub);
    p.burst = derr ? 2'd0 : burst;
    p.id = 8'(id);
    p.len = derr ? 8'd0 : len;
    p.addr = 40'(addr);
    p.size = derr ? 3'd0 : size;
    p.ev_idx = idx;
    admit(p, o.cyc, 4 * m + (wr ? 0 : 1));
  endfunction

  protected function void rsp_event(hk_fab_obs o, int unsigned m, bit wr, bit [15:0] id,
                                    bit [1:0] resp, bit lat_v, int unsigned lat);
    hk_trace_pkt p;
    int unsigned idx;
    n_events++;
    idx = ev_cnt[4*m+(wr?2 : 3)]++;
    if (!common_admit(m, wr, 1'b0, id)) return;
    if (filt_ctrl[hk_perf_map::FC_ERR_ONLY] && !resp[1]) return;
    p = new();
    p.time_v = o.time_of(o.cyc);
    p.typ = wr ? hk_perf_map::PKT_WR_RSP : hk_perf_map::PKT_RD_RSP;
    p.mgr = 3'(m);
    p.id = 8'(id);
    p.resp = resp;
    p.lat_valid = lat_v;
    p.latency = lat_v ? 16'(lat) : 16'd0;
    p.ev_idx = idx;
    admit(p, o.cyc, 4 * m + (wr ? 2 : 3));
  endfunction

  protected function void admit(hk_trace_pkt p, longint unsigned c, int unsigned src);
    p.cyc = c;
    p.src = src;
    p.seq = adm[src].size();
    adm[src].push_back(p);
    n_admitted++;
  endfunction

  // The decoder has found the ring filled in stop mode (the filling write lies before the
  // current cycle): the trace stopped there, and it stays full until CLEAR. The events the model
  // admitted after the fill stay in the lists for the decoder, which bounds them; CLEAR drops
  // them.
  function void ring_filled();
    full   = 1'b1;
    active = 1'b0;
  endfunction

  // Admitted events with cycle <= c.
  function longint unsigned admitted_until(longint unsigned c);
    longint unsigned n;
    n = 0;
    for (int unsigned s = 0; s < MAX_SRC; s++) foreach (adm[s][i]) if (adm[s][i].cyc <= c) n++;
    return n;
  endfunction
endclass
