// Hickory-AXI testbench: AXI port monitor. Observes one port through mon_cb and assembles
// transactions; hk_axi_sub_monitor is the same monitor with a subordinate agent's widths. Its
// agent steps it once per edge (no process of its own); it reports each transaction at once to
// a sink (hk_axi_sink: the environment forwards it to the scoreboard in the same step):
// - req_mbx: a read at its AR handshake (no data); a write with all its W beats and strobes at
//   the handshake of its last W beat or at its AW handshake, whichever is later (W beats are
//   paired with AWs in order: AXI4 has no WID).
// - rsp_mbx: a write at its B handshake with bresp; a read at its RLAST handshake with every
//   beat, rresp and rlast_seen. B and R are paired with the oldest observed request of their ID
//   and direction. An atomic that returns data takes the R beats with its AWID (rdata, rresp,
//   rlast_seen) and is posted at the later of its B and its RLAST beat.
// Stamps: t_req = address handshake, t_data = first data beat, t_rsp = B or RLAST handshake,
// t_beat = every data beat, all from hk_dv_cfg::cycle() read at the sampling edge. Values are
// cut to the port's widths. The monitor checks nothing beyond what it needs to assemble; an
// unexpected B or R beat is reported with $error and dropped.
class hk_axi_mgr_monitor;
  string name;
  virtual hk_axi_if vif;
  int unsigned port;
  // Receivers of the requests and responses; the base sinks only count until the environment
  // sets its own.
  hk_axi_sink req_mbx;
  hk_axi_sink rsp_mbx;
  bit post_req = 1'b1;
  bit post_rsp = 1'b1;
  // Ends a write burst whose AW it has seen after AWLEN + 1 beats instead of at WLAST (a port
  // whose manager injects WLAST faults on purpose; off by default).
  bit count_w = 1'b0;
  // Counts of posted items.
  int unsigned n_req;
  int unsigned n_rsp;

  protected bit [15:0] id_mask;
  protected bit [63:0] addr_mask;
  protected bit [15:0] user_mask;
  protected bit [511:0] data_mask;
  protected bit [63:0] strb_mask;
  // AWs seen whose W burst is not complete, oldest first; aw_wait[0] takes the next W beats.
  protected hk_axi_txn aw_wait[$];
  // W bursts seen before their AW, oldest first; the last one is open while w_open is set.
  protected hk_axi_txn w_early[$];
  protected bit w_open;
  // Requests awaiting their response, per ID.
  protected hk_axi_txn wr_by_id[bit [15:0]][$];
  protected hk_axi_txn rd_by_id[bit [15:0]][$];
  // Atomics that return data, from their AW until their RLAST beat, per ID.
  protected hk_axi_txn atom_by_id[bit [15:0]][$];

  function new(string inst_name, virtual hk_axi_if port_vif, int unsigned port_index,
               int unsigned data_w, int unsigned id_w, int unsigned addr_w, int unsigned user_w);
    name = inst_name;
    vif = port_vif;
    port = port_index;
    req_mbx = new();
    rsp_mbx = new();
    id_mask = 16'((32'd1 << id_w) - 1);
    addr_mask = (addr_w >= 64) ? '1 : ((64'd1 << addr_w) - 64'd1);
    user_mask = 16'((32'd1 << user_w) - 1);
    data_mask = (data_w >= 512) ? '1 : ((512'd1 << data_w) - 512'd1);
    strb_mask = (data_w >= 512) ? '1 : ((64'd1 << (data_w / 8)) - 64'd1);
  endfunction

  // Drops every partly observed transaction (after a reset of the port).
  function void flush();
    aw_wait.delete();
    w_early.delete();
    w_open = 1'b0;
    wr_by_id.delete();
    rd_by_id.delete();
    atom_by_id.delete();
  endfunction

  // Requests observed whose response has not been seen.
  function int unsigned outstanding();
    int unsigned n;
    n = 0;
    foreach (wr_by_id[k]) n += wr_by_id[k].size();
    foreach (rd_by_id[k]) n += rd_by_id[k].size();
    foreach (atom_by_id[k]) foreach (atom_by_id[k][i]) if (atom_by_id[k][i].b_seen) n++;
    return n;
  endfunction

  // One cycle: call once per rising edge of aclk, after the clocking event.
  function void step();
    if (vif.mon_cb.aresetn) sample ();
  endfunction

  protected function void sample ();
    longint unsigned cyc;
    cyc = hk_dv_cfg::cycle();
    if (vif.mon_cb.awvalid && vif.mon_cb.awready) on_aw(cyc);
    if (vif.mon_cb.wvalid && vif.mon_cb.wready) on_w(cyc);
    if (vif.mon_cb.arvalid && vif.mon_cb.arready) on_ar(cyc);
    if (vif.mon_cb.bvalid && vif.mon_cb.bready) on_b(cyc);
    if (vif.mon_cb.rvalid && vif.mon_cb.rready) on_r(cyc);
  endfunction

  protected function void post_write(hk_axi_txn t);
    n_req++;
    if (post_req) void'(req_mbx.try_put(t.copy()));
  endfunction

  protected function void on_aw(longint unsigned cyc);
    hk_axi_txn t;
    hk_axi_txn w;
    t = new();
    t.is_write = 1'b1;
    t.port = port;
    t.id = vif.mon_cb.awid & id_mask;
    t.addr = vif.mon_cb.awaddr & addr_mask;
    t.len = vif.mon_cb.awlen;
    t.size = vif.mon_cb.awsize;
    t.burst = vif.mon_cb.awburst;
    t.lock = vif.mon_cb.awlock;
    t.cache = vif.mon_cb.awcache;
    t.prot = vif.mon_cb.awprot;
    t.qos = vif.mon_cb.awqos;
    t.region = vif.mon_cb.awregion;
    t.user = vif.mon_cb.awuser & user_mask;
    t.atop = vif.mon_cb.awatop;
    t.t_req = cyc;
    wr_by_id[t.id].push_back(t);
    if (t.atomic_rdata()) atom_by_id[t.id].push_back(t);
    if (w_early.size() == 0) begin
      aw_wait.push_back(t);
      return;
    end
    // This AW owns the oldest W burst that came before it.
    w = w_early.pop_front();
    t.data = w.data;
    t.strb = w.strb;
    t.t_beat = w.t_beat;
    t.t_data = w.t_data;
    if (w_early.size() == 0 && w_open) begin
      w_open = 1'b0;
      aw_wait.push_back(t);
    end else begin
      post_write(t);
    end
  endfunction

  protected function void on_w(longint unsigned cyc);
    hk_axi_txn t;
    bit last;
    last = vif.mon_cb.wlast;
    if (aw_wait.size() > 0) begin
      t = aw_wait[0];
      // A manager that injects WLAST faults: its bursts end after AWLEN + 1 beats.
      if (count_w) begin
        last = t.t_beat.size() + 1 == t.num_beats();
        if (vif.mon_cb.wlast != last && t.wlast_fault_c == 0) t.wlast_fault_c = cyc;
      end
    end else begin
      if (!w_open) begin
        t = new();
        t.is_write = 1'b1;
        t.port = port;
        w_early.push_back(t);
        w_open = 1'b1;
      end
      t = w_early[w_early.size()-1];
    end
    if (t.t_beat.size() == 0) t.t_data = cyc;
    t.data.push_back(vif.mon_cb.wdata & data_mask);
    t.strb.push_back(vif.mon_cb.wstrb & strb_mask);
    t.t_beat.push_back(cyc);
    if (!last) return;
    if (aw_wait.size() > 0) begin
      void'(aw_wait.pop_front());
      post_write(t);
    end else begin
      w_open = 1'b0;
    end
  endfunction

  protected function void on_ar(longint unsigned cyc);
    hk_axi_txn t;
    t = new();
    t.is_write = 1'b0;
    t.port = port;
    t.id = vif.mon_cb.arid & id_mask;
    t.addr = vif.mon_cb.araddr & addr_mask;
    t.len = vif.mon_cb.arlen;
    t.size = vif.mon_cb.arsize;
    t.burst = vif.mon_cb.arburst;
    t.lock = vif.mon_cb.arlock;
    t.cache = vif.mon_cb.arcache;
    t.prot = vif.mon_cb.arprot;
    t.qos = vif.mon_cb.arqos;
    t.region = vif.mon_cb.arregion;
    t.user = vif.mon_cb.aruser & user_mask;
    t.t_req = cyc;
    rd_by_id[t.id].push_back(t);
    n_req++;
    if (post_req) void'(req_mbx.try_put(t.copy()));
  endfunction

  protected function void on_b(longint unsigned cyc);
    bit [15:0] id;
    hk_axi_txn t;
    id = vif.mon_cb.bid & id_mask;
    if (!wr_by_id.exists(id)) begin
      $error("%s: B with ID 0x%0h at cycle %0d and no observed write of that ID", name, id, cyc);
      return;
    end
    t = wr_by_id[id].pop_front();
    if (wr_by_id[id].size() == 0) wr_by_id.delete(id);
    t.bresp  = vif.mon_cb.bresp;
    t.t_rsp  = cyc;
    t.b_seen = 1'b1;
    if (t.atomic_rdata() && atom_by_id.exists(
            id
        ) && atom_by_id[id].size() > 0 && atom_by_id[id][0] == t)
      return;
    n_rsp++;
    if (post_rsp) void'(rsp_mbx.try_put(t));
  endfunction

  // R beat of an atomic that returns data.
  protected function void on_atomic_r(bit [15:0] id, longint unsigned cyc);
    hk_axi_txn t;
    t = atom_by_id[id][0];
    t.rdata.push_back(vif.mon_cb.rdata & data_mask);
    t.rresp.push_back(vif.mon_cb.rresp);
    t.rlast_seen.push_back(vif.mon_cb.rlast);
    if (!vif.mon_cb.rlast) return;
    void'(atom_by_id[id].pop_front());
    if (atom_by_id[id].size() == 0) atom_by_id.delete(id);
    if (!t.b_seen) return;
    if (cyc > t.t_rsp) t.t_rsp = cyc;
    n_rsp++;
    if (post_rsp) void'(rsp_mbx.try_put(t));
  endfunction

  protected function void on_r(longint unsigned cyc);
    bit [15:0] id;
    hk_axi_txn t;
    id = vif.mon_cb.rid & id_mask;
    if (!rd_by_id.exists(id) && atom_by_id.exists(id)) begin
      on_atomic_r(id, cyc);
      return;
    end
    if (!rd_by_id.exists(id)) begin
      $error("%s: R beat with ID 0x%0h at cycle %0d and no observed read of that ID", name, id,
             cyc);
      return;
    end
    t = rd_by_id[id][0];
    if (t.data.size() == 0) t.t_data = cyc;
    t.data.push_back(vif.mon_cb.rdata & data_mask);
    t.rresp.push_back(vif.mon_cb.rresp);
    t.rlast_seen.push_back(vif.mon_cb.rlast);
    t.t_beat.push_back(cyc);
    if (!vif.mon_cb.rlast) return;
    void'(rd_by_id[id].pop_front());
    if (rd_by_id[id].size() == 0) rd_by_id.delete(id);
    t.t_rsp = cyc;
    n_rsp++;
    if (post_rsp) void'(rsp_mbx.try_put(t));
  endfunction
endclass
