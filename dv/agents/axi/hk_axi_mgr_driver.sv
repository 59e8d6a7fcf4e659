// Hickory-AXI testbench: manager driver. Takes transactions from its agent's req_q in order,
// sorts them by direction, and runs the five channels from one step that its agent calls once
// per cycle, after the clocking event of the port's clock:
// - Writes are admitted in queue order while fewer than max_out_wr writes are outstanding. Each
//   admitted write presents its AW in admission order and its W beats in the same order (AXI4
//   has no WID), before, with or after its AW as the configuration draws. With aw_at_last_w
//   an AW also waits until the earlier writes' W beats are sent or the last one is presented
//   (the W channel is then stepped before the AW channel, so a W "with" its AW starts one
//   cycle after the AW is presented).
// - Reads present their AR in queue order while fewer than max_out_rd reads are outstanding.
// - B and R are matched by ID to the oldest outstanding transaction of that ID and direction
//   (AXI per-ID order); a transaction completes at its B or at its RLAST beat, gets its
//   response fields and cycle stamps filled in, and is reported to the agent's done_mbx. An
//   atomic that returns data (AtomicLoad, AtomicSwap, AtomicCompare) gets its R beats with its
//   AWID (AXI: its ID is unique among outstanding transactions) and completes at the later of
//   its B and its RLAST beat.
// At each edge the handshakes of that edge are taken from the sampled readies and the outputs
// this driver drove, then the next outputs are set in out, which the port's interface drives
// right after the step; they reach the design at the next edge. Between edges (reset, flush)
// the valids and readies are also written to the port at once.
// While aresetn is low (at the edge, or now) every valid is low and no handshake is counted;
// nothing queued or outstanding is dropped until flush().
typedef class hk_axi_mgr_agent;

class hk_axi_mgr_driver;
  localparam int unsigned W_BEFORE = 0;
  localparam int unsigned W_WITH = 1;
  localparam int unsigned W_AFTER = 2;

  string name;
  virtual hk_axi_if vif;
  hk_axi_mgr_cfg cfg;
  hk_axi_mgr_agent agt;

  // The outputs as driven; the agent hands them to the interface after every step.
  hk_axi_client_pkg::hk_axi_mgr_out_t out;

  // Completed and aborted transactions since the start, per direction.
  int unsigned n_wr_done;
  int unsigned n_rd_done;
  int unsigned n_aborted;

  // Taken from req_q, not yet admitted.
  protected hk_axi_txn wr_pend[$];
  protected hk_axi_txn rd_pend[$];
  // Admitted writes whose AW has not had its handshake, in admission order; aw_q[0] is on the
  // channel when aw_v is set.
  protected hk_axi_txn aw_q[$];
  protected bit aw_v;
  protected bit aw_wire;  // AWVALID as driven; differs from aw_v after a handshake
  // Admitted writes whose W beats are not all sent, in admission order, with their admission
  // number and W position. w_q[0] owns the W channel; t_beat.size() counts its sent beats.
  protected hk_axi_txn w_q[$];
  protected longint unsigned w_adm_q[$];
  protected int unsigned w_pos_q[$];
  protected bit w_v;
  protected bit w_wire;
  protected bit w_started;
  protected longint unsigned n_admitted;  // writes admitted since the last flush
  protected longint unsigned n_aw_done;  // AW handshakes since the last flush
  // Read on the AR channel when ar_v is set.
  protected hk_axi_txn ar_cur;
  protected bit ar_v;
  protected bit ar_wire;
  // Outstanding counts and per-ID queues of transactions awaiting their response.
  protected int unsigned wr_out;
  protected int unsigned rd_out;
  protected hk_axi_txn wr_by_id[bit [15:0]][$];
  protected hk_axi_txn rd_by_id[bit [15:0]][$];
  // Atomics that return data, from their AW handshake until their RLAST beat, per ID.
  protected hk_axi_txn atom_by_id[bit [15:0]][$];
  protected bit b_rdy;
  protected bit r_rdy;
  protected bit rst_pending;
  // Port masks.
  protected bit [15:0] id_mask;
  protected bit [63:0] addr_mask;
  protected bit [15:0] user_mask;
  protected bit [511:0] data_mask;
  protected bit [63:0] strb_mask;

  function new(string inst_name, hk_axi_mgr_cfg port_cfg, virtual hk_axi_if port_vif,
               hk_axi_mgr_agent owner);
    int unsigned nbytes;
    name = inst_name;
    cfg = port_cfg;
    vif = port_vif;
    agt = owner;
    nbytes = cfg.data_w / 8;
    id_mask = 16'((32'd1 << cfg.id_w) - 1);
    addr_mask = (cfg.addr_w >= 64) ? '1 : ((64'd1 << cfg.addr_w) - 64'd1);
    user_mask = 16'((32'd1 << cfg.user_w) - 1);
    data_mask = (cfg.data_w >= 512) ? '1 : ((512'd1 << cfg.data_w) - 512'd1);
    strb_mask = (nbytes >= 64) ? '1 : ((64'd1 << nbytes) - 64'd1);
  endfunction

  // True when nothing is pending, presented or outstanding (req_q is the agent's).
  function bit idle();
    return wr_pend.size() == 0 && rd_pend.size() == 0 && wr_out == 0 && rd_out == 0;
  endfunction

  function int unsigned outstanding_wr();
    return wr_out;
  endfunction

  function int unsigned outstanding_rd();
    return rd_out;
  endfunction

  // Drops every transaction whose address was issued (marked aborted, reported to done_mbx) and
  // all W progress; writes and reads that were admitted but whose address had no handshake go
  // back, in order, to the front of the pending queues and are sent again whole. With
  // drop_queued the pending queues are dropped too (req_q is the agent's). Valids go low at
  // once: call it while aresetn is low or just after the reset.
  function void flush(bit drop_queued = 1'b0);
    for (int i = aw_q.size() - 1; i >= 0; i--) wr_pend.push_front(aw_q[i]);
    if (ar_cur != null) rd_pend.push_front(ar_cur);
    aw_q.delete();
    w_q.delete();
    w_adm_q.delete();
    w_pos_q.delete();
    ar_cur = null;
    foreach (wr_by_id[k]) foreach (wr_by_id[k][i]) abort(wr_by_id[k][i]);
    foreach (rd_by_id[k]) foreach (rd_by_id[k][i]) abort(rd_by_id[k][i]);
    foreach (atom_by_id[k])
    foreach (atom_by_id[k][i]) if (atom_by_id[k][i].b_seen) abort(atom_by_id[k][i]);
    wr_by_id.delete();
    rd_by_id.delete();
    atom_by_id.delete();
    foreach (wr_pend[i]) prepare(wr_pend[i]);
    foreach (rd_pend[i]) prepare(rd_pend[i]);
    if (drop_queued) begin
      foreach (wr_pend[i]) abort(wr_pend[i]);
      foreach (rd_pend[i]) abort(rd_pend[i]);
      wr_pend.delete();
      rd_pend.delete();
    end
    wr_out = 0;
    rd_out = 0;
    n_admitted = 0;
    n_aw_done = 0;
    aw_v = 1'b0;
    w_v = 1'b0;
    w_started = 1'b0;
    ar_v = 1'b0;
    valids_low_now();
  endfunction

  // Drives the valids low at once.
  protected function void valids_low_now();
    vif.awvalid = 1'b0;
    out.awvalid = 1'b0;
    vif.wvalid = 1'b0;
    out.wvalid = 1'b0;
    vif.arvalid = 1'b0;
    out.arvalid = 1'b0;
    aw_wire = 1'b0;
    w_wire = 1'b0;
    ar_wire = 1'b0;
  endfunction

  // Drives every output of this side low (valids and readies) at once.
  function void init_outputs();
    valids_low_now();
    vif.bready = 1'b0;
    out.bready = 1'b0;
    vif.rready = 1'b0;
    out.rready = 1'b0;
    b_rdy = 1'b0;
    r_rdy = 1'b0;
  endfunction

  // Reset asserted between edges: the valids drop at once; the next edge is treated as reset.
  function void async_reset();
    valids_low_now();
    rst_pending = 1'b1;
  endfunction

  // One cycle: call once per rising edge of aclk, after the clocking event.
  function void step();
    longint unsigned cyc;
    bit in_reset;
    cyc = hk_dv_cfg::cycle();
    in_reset = rst_pending || !vif.aresetn || !vif.mgr_cb.aresetn;
    if (vif.mgr_cb.aresetn && !rst_pending) begin
      if (aw_v && vif.mgr_cb.awready) aw_handshake(cyc);
      if (w_v && vif.mgr_cb.wready) w_handshake(cyc);
      if (ar_v && vif.mgr_cb.arready) ar_handshake(cyc);
      if (b_rdy && vif.mgr_cb.bvalid) b_handshake(cyc);
      if (r_rdy && vif.mgr_cb.rvalid) r_handshake(cyc);
    end
    rst_pending = 1'b0;
    take_requests();
    if (in_reset) begin
      drive_reset();
      return;
    end
    admit_writes();
    // An AW paced by the data looks at the W beat this cycle presents, so W goes first then.
    if (cfg.aw_at_last_w) begin
      next_w();
      next_aw();
    end else begin
      next_aw();
      next_w();
    end
    next_ar();
    drive_valids();
    next_ready();
  endfunction

  // Clears the response side of a transaction before it is sent (again).
  protected function void prepare(hk_axi_txn t);
    if (!t.is_write) t.data.delete();
    t.rdata.delete();
    t.b_seen = 1'b0;
    t.rresp.delete();
    t.rlast_seen.delete();
    t.t_beat.delete();
    t.bresp = 2'b00;
    t.t_req = 0;
    t.t_data = 0;
    t.t_rsp = 0;
    t.done = 1'b0;
    t.aborted = 1'b0;
  endfunction

  protected function void abort(hk_axi_txn t);
    t.aborted = 1'b1;
    n_aborted++;
    if (cfg.post_done) void'(agt.done_mbx.try_put(t));
  endfunction

  protected function void complete(hk_axi_txn t, longint unsigned cyc);
    t.t_rsp = cyc;
    t.done  = 1'b1;
    if (cfg.post_done) void'(agt.done_mbx.try_put(t));
  endfunction

  // Moves new requests from req_q to the pending queue of their direction, truncating fields
  // to the port's widths.
  protected function void take_requests();
    hk_axi_txn t;
    while (agt.req_q.size() > 0) begin
      t = agt.req_q.pop_front();
      t.port = cfg.port;
      t.id &= id_mask;
      t.addr &= addr_mask;
      t.user &= user_mask;
      prepare(t);
      if (t.is_write) begin
        if (t.data.size() != t.num_beats() || t.strb.size() != t.num_beats())
          $error(
              "%s: write #%0d has %0d data / %0d strobe beats for len %0d; padding with 0",
              name,
              t.uid,
              t.data.size(),
              t.strb.size(),
              t.len
          );
        while (t.data.size() < t.num_beats()) t.data.push_back('0);
        while (t.strb.size() < t.num_beats()) t.strb.push_back('0);
        foreach (t.data[b]) begin
          t.data[b] &= data_mask;
          t.strb[b] &= strb_mask;
        end
        wr_pend.push_back(t);
      end else begin
        rd_pend.push_back(t);
      end
    end
  endfunction

  protected function void admit_writes();
    hk_axi_txn   t;
    int unsigned r;
    while (wr_pend.size() > 0 && wr_out < cfg.max_out_wr) begin
      t = wr_pend.pop_front();
      wr_out++;
      aw_q.push_back(t);
      w_q.push_back(t);
      w_adm_q.push_back(n_admitted);
      n_admitted++;
      r = $urandom_range(99);
      if (r < cfg.w_before_pct) w_pos_q.push_back(W_BEFORE);
      else if (r < cfg.w_before_pct + cfg.w_with_pct) w_pos_q.push_back(W_WITH);
      else w_pos_q.push_back(W_AFTER);
    end
  endfunction

  protected function void aw_handshake(longint unsigned cyc);
    hk_axi_txn t;
    t = aw_q.pop_front();
    aw_v = 1'b0;
    t.t_req = cyc;
    n_aw_done++;
    wr_by_id[t.id].push_back(t);
    if (t.atomic_rdata()) atom_by_id[t.id].push_back(t);
  endfunction

  protected function void w_handshake(longint unsigned cyc);
    hk_axi_txn t;
    t   = w_q[0];
    w_v = 1'b0;
    if (t.t_beat.size() == 0) t.t_data = cyc;
    t.t_beat.push_back(cyc);
    if (t.t_beat.size() >= t.num_beats()) begin
      void'(w_q.pop_front());
      void'(w_adm_q.pop_front());
      void'(w_pos_q.pop_front());
      w_started = 1'b0;
    end
  endfunction

  protected function void ar_handshake(longint unsigned cyc);
    ar_v = 1'b0;
    ar_cur.t_req = cyc;
    rd_by_id[ar_cur.id].push_back(ar_cur);
    ar_cur = null;
  endfunction

  protected function void b_handshake(longint unsigned cyc);
    bit [15:0] id;
    hk_axi_txn t;
    id = vif.mgr_cb.bid & id_mask;
    if (!wr_by_id.exists(id)) begin
      $error("%s: B with ID 0x%0h and no outstanding write of that ID; dropped", name, id);
      return;
    end
    t = wr_by_id[id].pop_front();
    if (wr_by_id[id].size() == 0) wr_by_id.delete(id);
    if (t.t_beat.size() < t.num_beats())
      $error("%s: B for write #%0d before its last W beat", name, t.uid);
    t.bresp  = vif.mgr_cb.bresp;
    t.b_seen = 1'b1;
    // An atomic that returns data completes with its last R beat if that has not come yet.
    if (t.atomic_rdata() && atom_by_id.exists(
            id
        ) && atom_by_id[id].size() > 0 && atom_by_id[id][0] == t)
      return;
    wr_out--;
    n_wr_done++;
    complete(t, cyc);
  endfunction

  // R beat of an atomic that returns data (ID = its AWID).
  protected function void atomic_r(bit [15:0] id, longint unsigned cyc);
    hk_axi_txn t;
    bit last;
    t = atom_by_id[id][0];
    last = vif.mgr_cb.rlast;
    t.rdata.push_back(vif.mgr_cb.rdata & data_mask);
    t.rresp.push_back(vif.mgr_cb.rresp);
    t.rlast_seen.push_back(last);
    if (!last) return;
    if (t.rdata.size() != t.atomic_r_beats())
      $error(
          "%s: atomic #%0d got RLAST on R beat %0d of %0d",
          name,
          t.uid,
          t.rdata.size(),
          t.atomic_r_beats()
      );
    void'(atom_by_id[id].pop_front());
    if (atom_by_id[id].size() == 0) atom_by_id.delete(id);
    if (!t.b_seen) return;
    wr_out--;
    n_wr_done++;
    complete(t, cyc);
  endfunction

  protected function void r_handshake(longint unsigned cyc);
    bit [15:0] id;
    hk_axi_txn t;
    bit last;
    id = vif.mgr_cb.rid & id_mask;
    if (!rd_by_id.exists(id) && atom_by_id.exists(id)) begin
      atomic_r(id, cyc);
      return;
    end
    if (!rd_by_id.exists(id)) begin
      $error("%s: R beat with ID 0x%0h and no outstanding read of that ID; dropped", name, id);
      return;
    end
    t = rd_by_id[id][0];
    last = vif.mgr_cb.rlast;
    if (t.data.size() == 0) t.t_data = cyc;
    t.data.push_back(vif.mgr_cb.rdata & data_mask);
    t.rresp.push_back(vif.mgr_cb.rresp);
    t.rlast_seen.push_back(last);
    t.t_beat.push_back(cyc);
    if (!last) return;
    if (t.data.size() != t.num_beats())
      $error(
          "%s: read #%0d got RLAST on beat %0d of %0d", name, t.uid, t.data.size(), t.num_beats()
      );
    void'(rd_by_id[id].pop_front());
    if (rd_by_id[id].size() == 0) rd_by_id.delete(id);
    rd_out--;
    n_rd_done++;
    complete(t, cyc);
  endfunction

  // Withdraws every valid; a read on the AR channel goes back to the front of its queue.
  protected function void drive_reset();
    if (ar_v) begin
      rd_pend.push_front(ar_cur);
      ar_cur = null;
      rd_out--;
    end
    aw_v = 1'b0;
    w_v  = 1'b0;
    ar_v = 1'b0;
    drive_valids();
  endfunction

  // Drives the valids that changed since the last cycle.
  protected function void drive_valids();
    if (aw_v != aw_wire) out.awvalid = aw_v;
    if (w_v != w_wire) out.wvalid = w_v;
    if (ar_v != ar_wire) out.arvalid = ar_v;
    aw_wire = aw_v;
    w_wire  = w_v;
    ar_wire = ar_v;
  endfunction

  // With aw_at_last_w, the AW of aw_q[0] waits until every earlier write has sent its W beats
  // or presents its last one (called after next_w). W data follows admission order, so the
  // earlier writes with W beats left are those ahead of aw_q[0] in w_q; a write whose W beats
  // were all sent before its AW is no longer in w_q and waits for nothing.
  protected function bit aw_may_start();
    hk_axi_txn p;
    int pos;
    if (!cfg.aw_at_last_w) return 1'b1;
    pos = -1;
    foreach (w_q[i]) begin
      if (w_q[i] == aw_q[0]) begin
        pos = i;
        break;
      end
    end
    if (pos <= 0) return 1'b1;
    if (pos > 1) return 1'b0;
    p = w_q[0];
    return w_v && p.t_beat.size() + 1 == p.num_beats();
  endfunction

  protected function void next_aw();
    hk_axi_txn t;
    if (aw_v || aw_q.size() == 0) return;
    if (!aw_may_start()) return;
    if (cfg.aw_gap_pct != 0 && $urandom_range(99) < cfg.aw_gap_pct) return;
    t = aw_q[0];
    aw_v = 1'b1;
    out.awid = t.id;
    out.awaddr = t.addr;
    out.awlen = t.len;
    out.awsize = t.size;
    out.awburst = t.burst;
    out.awlock = t.lock;
    out.awcache = t.cache;
    out.awprot = t.prot;
    out.awqos = t.qos;
    out.awregion = t.region;
    out.awuser = t.user;
    out.awatop = t.atop;
  endfunction

  // A write's first W beat waits as its W position says; later beats only for gaps.
  protected function bit w_may_start();
    case (w_pos_q[0])
      W_BEFORE: return 1'b1;
      W_WITH:   return w_adm_q[0] < n_aw_done || (aw_v && aw_q[0] == w_q[0]);
      default:  return w_adm_q[0] < n_aw_done;
    endcase
  endfunction

  protected function void next_w();
    hk_axi_txn   t;
    int unsigned b;
    if (w_v || w_q.size() == 0) return;
    if (!w_started && !w_may_start()) return;
    if (cfg.w_gap_pct != 0 && $urandom_range(99) < cfg.w_gap_pct) return;
    t = w_q[0];
    b = t.t_beat.size();
    w_v = 1'b1;
    w_started = 1'b1;
    out.wdata = t.data[b];
    out.wstrb = t.strb[b];
    // WLAST on the last beat, unless the transaction injects a WLAST fault.
    out.wlast = (b + 1 == t.num_beats()) ? !t.wlast_late : (int'(b) == t.wlast_early);
  endfunction

  protected function void next_ar();
    hk_axi_txn t;
    if (ar_v || rd_pend.size() == 0 || rd_out >= cfg.max_out_rd) return;
    if (cfg.ar_gap_pct != 0 && $urandom_range(99) < cfg.ar_gap_pct) return;
    t = rd_pend.pop_front();
    ar_cur = t;
    ar_v = 1'b1;
    rd_out++;
    out.arid = t.id;
    out.araddr = t.addr;
    out.arlen = t.len;
    out.arsize = t.size;
    out.arburst = t.burst;
    out.arlock = t.lock;
    out.arcache = t.cache;
    out.arprot = t.prot;
    out.arqos = t.qos;
    out.arregion = t.region;
    out.aruser = t.user;
  endfunction

  protected function void next_ready();
    bit b;
    bit r;
    b = (cfg.bready_pct >= 100) || ($urandom_range(99) < cfg.bready_pct);
    r = (cfg.rready_pct >= 100) || ($urandom_range(99) < cfg.rready_pct);
    if (b != b_rdy) out.bready = b;
    if (r != r_rdy) out.rready = r;
    b_rdy = b;
    r_rdy = r;
  endfunction
endclass
