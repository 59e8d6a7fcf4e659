// Hickory-AXI testbench: subordinate driver (responder) serving a port from an hk_mem_model,
// from one step that its agent calls once per cycle, after the clocking event of the port's clock.
// Memory semantics (the reference model relies on them):
// - A write is applied to memory beat by beat, strobe by strobe, when its W beat is accepted
//   and its AW is known; W beats accepted before their AW are held and applied, in order, when
//   the AW is accepted. Only the byte lanes that the beat's address and size select are
//   written (narrow transfers, AMBA AXI protocol specification).
// - A read takes its data from memory at its AR handshake, all beats at once: each beat carries
//   the whole bus-aligned word of memory that contains the beat's address.
// - Within one edge the order is AW, W (memory written), then AR (memory read): a read whose AR
//   handshake is at the same edge as a W beat sees that beat.
// - An injected SLVERR or DECERR changes only the response code.
// - While cfg.hold_rsp is set no new B or R beat is presented (requests are still accepted).
// Responses: B becomes ready a drawn latency after the later of the AW and the last W beat, R
// a drawn latency after the AR. Per ID and direction responses stay in acceptance order; only
// the oldest response of an ID is eligible. Among eligible responses a random one goes first
// (out of order across IDs), and each R beat may switch to another eligible burst (interleaving
// between IDs at beat granularity), never within an ID. Eligible responses sit in a pool;
// pending ones in a table indexed by their due cycle, so per-cycle work does not grow with the
// number of outstanding transactions.
// While aresetn is low every valid and ready is low and no handshake is counted; nothing
// accepted is dropped until flush().
// Exclusives and atomics follow hk_axi_sub_exatom (native monitor, native atomics, and the
// check that a port behind the crossbar's exclusive monitor and atomic engine gets neither).
class hk_axi_sub_driver;
  string name;
  virtual hk_axi_if vif;
  hk_axi_sub_cfg cfg;
  hk_mem_model mem;
  hk_axi_sub_exatom xa;

  // The outputs as driven; the agent hands them to the interface after every step (between
  // edges the valids and readies are also written to the port at once).
  hk_axi_client_pkg::hk_axi_sub_out_t out;

  // Answered transactions since the start.
  int unsigned n_wr;
  int unsigned n_rd;

  protected longint unsigned cyc;  // cycles of this loop
  protected int unsigned bus_bytes;
  protected bit [15:0] id_mask;
  protected bit [63:0] addr_mask;
  protected bit [15:0] user_mask;
  protected bit [511:0] data_mask;
  protected bit [63:0] strb_mask;
  // Accepted AWs whose W beats are not complete, oldest first; data.size() counts applied beats.
  protected hk_axi_txn w_need[$];
  // W beats accepted before their AW.
  protected bit [511:0] wh_data[$];
  protected bit [63:0] wh_strb[$];
  protected bit wh_last[$];
  // Unanswered transactions per ID in acceptance order, with their due cycles.
  protected hk_axi_txn b_id_q[bit [15:0]][$];
  protected longint unsigned b_due_q[bit [15:0]][$];
  protected hk_axi_txn r_id_q[bit [15:0]][$];
  protected longint unsigned r_due_q[bit [15:0]][$];
  // Transactions by due cycle.
  protected hk_axi_txn due_tab[longint unsigned][$];
  protected longint unsigned last_due_b;
  protected longint unsigned last_due_r;
  // Eligible responses: oldest of their ID and due.
  protected hk_axi_txn b_pool[$];
  protected hk_axi_txn r_pool[$];
  // On the channel; an R burst stays in r_pool until its last beat, at index r_cur_idx.
  // rlast_seen.size() counts a read's sent beats.
  protected hk_axi_txn b_cur;
  protected hk_axi_txn r_cur;
  protected int unsigned r_cur_idx;
  protected bit b_v;
  protected bit b_wire;
  protected bit r_v;
  protected bit r_wire;
  protected bit aw_rdy;
  protected bit w_rdy;
  protected bit ar_rdy;
  protected int unsigned wr_out;
  protected int unsigned rd_out;
  protected bit rst_pending;

  function new(string inst_name, hk_axi_sub_cfg port_cfg, virtual hk_axi_if port_vif,
               hk_mem_model memory);
    name = inst_name;
    cfg = port_cfg;
    vif = port_vif;
    mem = memory;
    xa = new({inst_name, ".exatom"}, port_cfg, memory);
    bus_bytes = cfg.data_w / 8;
    id_mask = 16'((32'd1 << cfg.id_w) - 1);
    addr_mask = (cfg.addr_w >= 64) ? '1 : ((64'd1 << cfg.addr_w) - 64'd1);
    user_mask = 16'((32'd1 << cfg.user_w) - 1);
    data_mask = (cfg.data_w >= 512) ? '1 : ((512'd1 << cfg.data_w) - 512'd1);
    strb_mask = (bus_bytes >= 64) ? '1 : ((64'd1 << bus_bytes) - 64'd1);
  endfunction

  // Nothing accepted is unanswered and no W beat is held.
  function bit idle();
    return wr_out == 0 && rd_out == 0 && wh_data.size() == 0;
  endfunction

  function int unsigned outstanding_wr();
    return wr_out;
  endfunction

  function int unsigned outstanding_rd();
    return rd_out;
  endfunction

  // Drops every accepted, unanswered transaction and every held W beat (after a reset of the
  // port); memory keeps its content. Valids and readies go low at once.
  function void flush();
    w_need.delete();
    wh_data.delete();
    wh_strb.delete();
    wh_last.delete();
    b_id_q.delete();
    b_due_q.delete();
    r_id_q.delete();
    r_due_q.delete();
    due_tab.delete();
    b_pool.delete();
    r_pool.delete();
    b_cur = null;
    r_cur = null;
    b_v = 1'b0;
    r_v = 1'b0;
    wr_out = 0;
    rd_out = 0;
    last_due_b = 0;
    last_due_r = 0;
    xa.flush();
    valids_low_now();
    readies_low_now();
  endfunction

  // Drives the valids low at once.
  protected function void valids_low_now();
    vif.bvalid = 1'b0;
    out.bvalid = 1'b0;
    vif.rvalid = 1'b0;
    out.rvalid = 1'b0;
    b_wire = 1'b0;
    r_wire = 1'b0;
  endfunction

  protected function void readies_low_now();
    vif.awready = 1'b0;
    out.awready = 1'b0;
    vif.wready = 1'b0;
    out.wready = 1'b0;
    vif.arready = 1'b0;
    out.arready = 1'b0;
    aw_rdy = 1'b0;
    w_rdy = 1'b0;
    ar_rdy = 1'b0;
  endfunction

  // Drives every output of this side low (valids and readies) at once.
  function void init_outputs();
    valids_low_now();
    readies_low_now();
  endfunction

  // Reset asserted between edges: the valids drop at once; the next edge is treated as reset.
  function void async_reset();
    valids_low_now();
    rst_pending = 1'b1;
  endfunction

  // One cycle: call once per rising edge of aclk, after the clocking event.
  function void step();
    bit in_reset;
    cyc++;
    in_reset = rst_pending || !vif.aresetn || !vif.sub_cb.aresetn;
    if (vif.sub_cb.aresetn && !rst_pending) begin
      if (b_v && vif.sub_cb.bready) b_sent();
      if (r_v && vif.sub_cb.rready) r_sent();
      if (aw_rdy && vif.sub_cb.awvalid) aw_accept();
      if (w_rdy && vif.sub_cb.wvalid) w_accept();
      if (ar_rdy && vif.sub_cb.arvalid) ar_accept();
    end
    rst_pending = 1'b0;
    fire_due();
    if (in_reset) begin
      drive_reset();
      return;
    end
    next_b();
    next_r();
    drive_valids();
    next_ready();
  endfunction

  protected function bit [1:0] pick_resp(bit is_write);
    int unsigned r;
    int unsigned slv;
    slv = cfg.slverr_pct + (is_write ? cfg.slverr_wr_pct : cfg.slverr_rd_pct);
    if (slv == 0 && cfg.decerr_pct == 0) return hk_axi_txn::RESP_OKAY;
    r = $urandom_range(99);
    if (r < slv) return hk_axi_txn::RESP_SLVERR;
    if (r < slv + cfg.decerr_pct) return hk_axi_txn::RESP_DECERR;
    return hk_axi_txn::RESP_OKAY;
  endfunction

  // Queues t for its response after a drawn latency. With reorder = 0 due cycles never
  // decrease, so responses become eligible in acceptance order.
  protected function void schedule(hk_axi_txn t);
    longint unsigned due;
    if (t.is_write) begin
      due = cyc + longint'($urandom_range(cfg.b_lat_max, cfg.b_lat_min));
      if (!cfg.reorder && due < last_due_b) due = last_due_b;
      last_due_b = due;
      b_id_q[t.id].push_back(t);
      b_due_q[t.id].push_back(due);
    end else begin
      due = cyc + longint'($urandom_range(cfg.r_lat_max, cfg.r_lat_min));
      if (!cfg.reorder && due < last_due_r) due = last_due_r;
      last_due_r = due;
      r_id_q[t.id].push_back(t);
      r_due_q[t.id].push_back(due);
    end
    due_tab[due].push_back(t);
  endfunction

  // Responses due this cycle become eligible if they are the oldest of their ID; a younger one
  // becomes eligible when the older one completes (b_sent, r_sent). Runs after this edge's
  // completions, so a response is put in a pool exactly once.
  protected function void fire_due();
    hk_axi_txn t;
    if (!due_tab.exists(cyc)) return;
    foreach (due_tab[cyc][i]) begin
      t = due_tab[cyc][i];
      if (t.is_write) begin
        if (b_id_q[t.id][0] == t) b_pool.push_back(t);
      end else begin
        if (r_id_q[t.id][0] == t) r_pool.push_back(t);
      end
    end
    due_tab.delete(cyc);
  endfunction

  protected function void aw_accept();
    hk_axi_txn t;
    t = new();
    t.is_write = 1'b1;
    t.port = cfg.port;
    t.id = vif.sub_cb.awid & id_mask;
    t.addr = vif.sub_cb.awaddr & addr_mask;
    t.len = vif.sub_cb.awlen;
    t.size = vif.sub_cb.awsize;
    t.burst = vif.sub_cb.awburst;
    t.lock = vif.sub_cb.awlock;
    t.cache = vif.sub_cb.awcache;
    t.prot = vif.sub_cb.awprot;
    t.qos = vif.sub_cb.awqos;
    t.region = vif.sub_cb.awregion;
    t.user = vif.sub_cb.awuser & user_mask;
    t.atop = vif.sub_cb.awatop;
    t.bresp = (t.lock || t.atop != 6'd0) ? hk_axi_txn::RESP_OKAY : pick_resp(1'b1);
    t.bresp = xa.aw_accept(t, t.bresp);
    t.t_req = cyc;
    wr_out++;
    w_need.push_back(t);
    while (wh_data.size() > 0 && w_need.size() > 0)
    apply_w(w_need[0], wh_data.pop_front(), wh_strb.pop_front(), wh_last.pop_front());
  endfunction

  protected function void w_accept();
    bit [511:0] d;
    bit [ 63:0] s;
    d = vif.sub_cb.wdata & data_mask;
    s = vif.sub_cb.wstrb & strb_mask;
    if (w_need.size() > 0) begin
      apply_w(w_need[0], d, s, vif.sub_cb.wlast);
    end else begin
      wh_data.push_back(d);
      wh_strb.push_back(s);
      wh_last.push_back(vif.sub_cb.wlast);
    end
  endfunction

  // Writes beat data.size() of t to memory on the lanes its address and size select.
  protected function void apply_w(hk_axi_txn t, bit [511:0] d, bit [63:0] s, bit last);
    int unsigned n;
    bit [63:0] base;
    bit fin;
    hk_axi_txn r_atom;
    n = t.data.size();
    base = t.beat_addr(n) & ~(64'(bus_bytes) - 64'd1);
    if (!xa.drops(t)) mem.write_word(base, d, s & t.lane_mask(n, bus_bytes), bus_bytes);
    t.data.push_back(d);
    t.strb.push_back(s);
    fin = (n + 1 == t.num_beats());
    if (last != fin)
      $error(
          "%s: WLAST %0d on beat %0d of %0d (write ID 0x%0h addr 0x%0h)",
          name,
          last,
          n,
          t.num_beats(),
          t.id,
          t.addr
      );
    if (!(fin || last)) return;
    void'(w_need.pop_front());
    r_atom = xa.w_done(t);
    schedule(t);
    if (r_atom != null) begin
      rd_out++;
      schedule(r_atom);
    end
  endfunction

  protected function void ar_accept();
    hk_axi_txn t;
    bit [1:0] resp;
    bit [63:0] bus_lo;
    t = new();
    t.is_write = 1'b0;
    t.port = cfg.port;
    t.id = vif.sub_cb.arid & id_mask;
    t.addr = vif.sub_cb.araddr & addr_mask;
    t.len = vif.sub_cb.arlen;
    t.size = vif.sub_cb.arsize;
    t.burst = vif.sub_cb.arburst;
    t.lock = vif.sub_cb.arlock;
    t.cache = vif.sub_cb.arcache;
    t.prot = vif.sub_cb.arprot;
    t.qos = vif.sub_cb.arqos;
    t.region = vif.sub_cb.arregion;
    t.user = vif.sub_cb.aruser & user_mask;
    t.t_req = cyc;
    resp = t.lock ? hk_axi_txn::RESP_OKAY : pick_resp(1'b0);
    resp = xa.ar_accept(t, resp);
    bus_lo = ~(64'(bus_bytes) - 64'd1);
    for (int unsigned n = 0; n < t.num_beats(); n++) begin
      t.data.push_back(mem.read_word(t.beat_addr(n) & bus_lo, bus_bytes));
      t.rresp.push_back(resp);
    end
    rd_out++;
    schedule(t);
  endfunction

  protected function void b_sent();
    hk_axi_txn t;
    bit [15:0] id;
    t = b_cur;
    id = t.id;
    b_v = 1'b0;
    b_cur = null;
    void'(b_id_q[id].pop_front());
    void'(b_due_q[id].pop_front());
    if (b_id_q[id].size() == 0) begin
      b_id_q.delete(id);
      b_due_q.delete(id);
    end else if (b_due_q[id][0] < cyc) begin
      b_pool.push_back(b_id_q[id][0]);
    end
    wr_out--;
    n_wr++;
  endfunction

  protected function void r_sent();
    hk_axi_txn t;
    bit [15:0] id;
    int unsigned beat;
    t = r_cur;
    id = t.id;
    r_v = 1'b0;
    beat = t.rlast_seen.size();
    t.rlast_seen.push_back(beat + 1 == t.num_beats());
    if (beat + 1 < t.num_beats()) return;
    // Last beat: the burst leaves the pool and the next read of its ID may become eligible.
    if (cfg.reorder) begin
      r_pool[r_cur_idx] = r_pool[r_pool.size()-1];
      void'(r_pool.pop_back());
    end else begin
      r_pool.delete(r_cur_idx);
    end
    r_cur = null;
    void'(r_id_q[id].pop_front());
    void'(r_due_q[id].pop_front());
    if (r_id_q[id].size() == 0) begin
      r_id_q.delete(id);
      r_due_q.delete(id);
    end else if (r_due_q[id][0] < cyc) begin
      r_pool.push_back(r_id_q[id][0]);
    end
    rd_out--;
    n_rd++;
  endfunction

  // Withdraws every valid and ready; a B on the channel goes back to the pool.
  protected function void drive_reset();
    if (b_v) b_pool.push_back(b_cur);
    b_cur = null;
    b_v   = 1'b0;
    r_v   = 1'b0;
    drive_valids();
    if (aw_rdy) out.awready = 1'b0;
    if (w_rdy) out.wready = 1'b0;
    if (ar_rdy) out.arready = 1'b0;
    aw_rdy = 1'b0;
    w_rdy  = 1'b0;
    ar_rdy = 1'b0;
  endfunction

  protected function void drive_valids();
    if (b_v != b_wire) out.bvalid = b_v;
    if (r_v != r_wire) out.rvalid = r_v;
    b_wire = b_v;
    r_wire = r_v;
  endfunction

  protected function void next_b();
    int unsigned idx;
    if (b_v || b_pool.size() == 0 || cfg.hold_rsp) return;
    if (cfg.b_gap_pct != 0 && $urandom_range(99) < cfg.b_gap_pct) return;
    if (cfg.reorder) begin
      idx = $urandom_range(b_pool.size() - 1);
      b_cur = b_pool[idx];
      b_pool[idx] = b_pool[b_pool.size()-1];
      void'(b_pool.pop_back());
    end else begin
      b_cur = b_pool.pop_front();
    end
    b_v = 1'b1;
    out.bid = b_cur.id;
    out.bresp = b_cur.bresp;
  endfunction

  protected function void next_r();
    int unsigned beat;
    bit stay;
    if (r_v || r_pool.size() == 0 || cfg.hold_rsp) return;
    if (cfg.r_gap_pct != 0 && $urandom_range(99) < cfg.r_gap_pct) return;
    stay = (r_cur != null) &&
        (!cfg.reorder || cfg.r_interleave_pct == 0 || $urandom_range(99) >= cfg.r_interleave_pct);
    if (!stay) begin
      r_cur_idx = cfg.reorder ? $urandom_range(r_pool.size() - 1) : 0;
      r_cur = r_pool[r_cur_idx];
    end
    beat = r_cur.rlast_seen.size();
    r_v = 1'b1;
    out.rid = r_cur.id;
    out.rdata = r_cur.data[beat];
    out.rresp = r_cur.rresp[beat];
    out.rlast = (beat + 1 == r_cur.num_beats());
  endfunction

  protected function void next_ready();
    bit a;
    bit w;
    bit r;
    a = wr_out < cfg.max_out_wr && (cfg.awready_pct >= 100 || $urandom_range(99) < cfg.awready_pct);
    w = (w_need.size() > 0 || (!cfg.w_wait_aw && wh_data.size() < cfg.w_hold_max)) &&
        (cfg.wready_pct >= 100 || $urandom_range(99) < cfg.wready_pct);
    r = rd_out < cfg.max_out_rd && (cfg.arready_pct >= 100 || $urandom_range(99) < cfg.arready_pct);
    if (a != aw_rdy) out.awready = a;
    if (w != w_rdy) out.wready = w;
    if (r != ar_rdy) out.arready = r;
    aw_rdy = a;
    w_rdy  = w;
    ar_rdy = r;
  endfunction
endclass
