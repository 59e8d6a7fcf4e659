// Hickory-AXI testbench: the observer of the fabric-internal points (hk_obs_if) that the
// performance monitor and the trace observe (their unit pages, "Observation points", "Events
// and observation points"). Once per aclk cycle it copies the sampled signals, forms the
// per-transaction latency events from the manager nodes' fabric-side AXI itself, checks the
// shared time base and the register bus acknowledges of the two units, and calls its listeners
// (the performance and trace models).
// Latency (performance monitor page, "Transaction latency"): per manager, direction and ID the
// responses at the fabric-side AXI come in request order (architecture, "Ordering rules" 2), so
// each RLAST or B handshake completes the oldest open request of its ID; the latency is the
// cycles from that request's address handshake, saturated at 65535. R beats of an atomic with
// read data carry the AW's ID, which no other transaction of the manager has outstanding (AXI
// rule for atomics): they complete no read.
// Time base: top_time counts one per cycle from 0 after the fabric reset (architecture
// specification, "Time base"); the observer checks that it does and keeps the offset, so that a cycle
// of the testbench's counter converts to the time-base value that a packet or SNAP_TIME shows.
class hk_fab_obs extends hk_axi_client_pkg::hk_axi_client;
  localparam int unsigned NM = 8;
  localparam int unsigned NS = 8;
  localparam int unsigned NFM = NM + 1;  // fabric managers: the ports and the debug manager
  localparam longint unsigned LAT_MAX = 65535;

  virtual hk_obs_if vif;
  hk_obs_listener listeners[$];
  int unsigned n_errors;

  // The sampled cycle.
  longint unsigned cyc;
  bit in_reset;
  bit [NM-1:0] m_awvalid, m_awready, m_wvalid, m_wready, m_bvalid, m_bready;
  bit [NM-1:0] m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;
  bit [NM-1:0][15:0] m_awid, m_arid, m_bid, m_rid;
  bit [NM-1:0][63:0] m_awaddr, m_araddr;
  bit [NM-1:0][7:0] m_awlen, m_arlen;
  bit [NM-1:0][3:0] m_awqos, m_arqos;
  bit [NM-1:0][5:0] m_awatop;
  bit [NM-1:0][1:0] m_bresp, m_rresp;
  bit [NM-1:0] x_awvalid, x_awready, x_arvalid, x_arready;
  bit [NM-1:0][3:0] x_awsub, x_arsub;
  bit [NM-1:0][63:0] x_awaddr, x_araddr;
  bit [NM-1:0][7:0] x_awlen, x_arlen;
  bit [NM-1:0][2:0] x_awsize, x_arsize;
  bit [NM-1:0][1:0] x_awburst, x_arburst;
  bit [NM-1:0][15:0] x_awmid, x_armid;
  bit [NM-1:0] d_awvalid, d_arvalid;
  bit [NM-1:0][63:0] d_awaddr, d_araddr;
  bit [NM-1:0][15:0] d_awid, d_arid;
  bit [NM-1:0] rd_stall_full, rd_stall_dest, rd_stall_space, wr_stall_full;
  bit [NS-1:0] s_awvalid, s_awready, s_wvalid, s_wready, s_arvalid, s_arready;
  bit [NS-1:0] s_rvalid, s_rready;
  bit [NS-1:0][15:0] s_awid, s_arid;
  bit [NS-1:0][63:0] s_awaddr, s_araddr;
  bit [NS-1:0][7:0] s_awlen, s_arlen;
  bit [NS-1:0][3:0] s_awqos, s_arqos;
  bit [2*NS-1:0][NFM-1:0] arb_req, arb_take, arb_owner;
  bit [2*NS-1:0] arb_lvl1, arb_reserved;
  bit [NS-1:0][NFM-1:0] wow;
  bit [NFM-1:0] f_awvalid, f_awready, f_arvalid, f_arready;
  bit [NFM-1:0][3:0] f_awsub, f_arsub;
  bit [31:0] time_base;
  bit rb_req, rb_write;
  bit [15:0] rb_addr;
  bit [31:0] rb_wdata;
  bit [3:0] rb_strb;
  bit rb_ack_perf, rb_err_perf, rb_ack_trace, rb_err_trace, irq_perf, irq_trace;
  bit trig_fault, trig_perf;

  // Latency events of the cycle, per manager (formed here, not read from the design).
  bit [NM-1:0] lat_rd_valid, lat_wr_valid;
  int unsigned lat_rd_cycles[NM];
  int unsigned lat_wr_cycles[NM];
  bit [15:0] lat_rd_id[NM];
  bit [15:0] lat_wr_id[NM];
  // Open requests per {manager, ID}: their address handshake cycles, oldest first.
  protected longint unsigned rd_open[int][$];
  protected longint unsigned wr_open[int][$];
  // Atomics with read data outstanding per {manager, ID}.
  protected bit atomic_open[int];
  // Latency events formed since the start, for reports, and their sums per manager.
  longint unsigned n_lat_rd;
  longint unsigned n_lat_wr;
  longint unsigned lat_rd_n[NM];
  longint unsigned lat_wr_n[NM];
  longint unsigned lat_rd_sum[NM];
  longint unsigned lat_wr_sum[NM];
  // With keep_lat: every latency event (cycle and value) per manager and direction.
  bit keep_lat;
  longint unsigned lat_list_cyc[NM][2][$];
  int unsigned lat_list_val[NM][2][$];

  // Time base.
  bit time_ok;
  longint unsigned time_off;  // cycle - top_time
  bit time_err_seen;

  // Register-bus acknowledges expected per unit: the cycle each is due.
  protected longint unsigned perf_ack_due[$];
  protected longint unsigned trace_ack_due[$];
  longint unsigned n_rb_perf;
  longint unsigned n_rb_trace;

  function new(virtual hk_obs_if obs_vif);
    vif = obs_vif;
    if (vif == null) $fatal(1, "hk_fab_obs: no observation interface");
  endfunction

  function void add_listener(hk_obs_listener l);
    listeners.push_back(l);
  endfunction

  function void start();
    vif.clients.push_back(this);
  endfunction

  function void error(string msg);
    n_errors++;
    $error("hk_fab_obs: %s", msg);
  endfunction

  // top_time of cycle c (valid once time_ok).
  function bit [31:0] time_of(longint unsigned c);
    return 32'(c - time_off);
  endfunction

  virtual function void on_reset();
    rd_open.delete();
    wr_open.delete();
    atomic_open.delete();
    perf_ack_due.delete();
    trace_ack_due.delete();
    time_ok = 1'b0;
    foreach (listeners[i]) listeners[i].obs_reset();
  endfunction

  virtual function void on_edge();
    sample ();
    if (in_reset) return;
    check_time();
    form_latency();
    check_acks();
    foreach (listeners[i]) listeners[i].obs_cycle(this);
  endfunction

  protected function void sample ();
    cyc = hk_dv_cfg::cycle();
    in_reset = !vif.mon_cb.aresetn;
    m_awvalid = vif.mon_cb.m_awvalid;
    m_awready = vif.mon_cb.m_awready;
    m_awid = vif.mon_cb.m_awid;
    m_awaddr = vif.mon_cb.m_awaddr;
    m_awlen = vif.mon_cb.m_awlen;
    m_awqos = vif.mon_cb.m_awqos;
    m_awatop = vif.mon_cb.m_awatop;
    m_wvalid = vif.mon_cb.m_wvalid;
    m_wready = vif.mon_cb.m_wready;
    m_bvalid = vif.mon_cb.m_bvalid;
    m_bready = vif.mon_cb.m_bready;
    m_bid = vif.mon_cb.m_bid;
    m_bresp = vif.mon_cb.m_bresp;
    m_arvalid = vif.mon_cb.m_arvalid;
    m_arready = vif.mon_cb.m_arready;
    m_arid = vif.mon_cb.m_arid;
    m_araddr = vif.mon_cb.m_araddr;
    m_arlen = vif.mon_cb.m_arlen;
    m_arqos = vif.mon_cb.m_arqos;
    m_rvalid = vif.mon_cb.m_rvalid;
    m_rready = vif.mon_cb.m_rready;
    m_rid = vif.mon_cb.m_rid;
    m_rresp = vif.mon_cb.m_rresp;
    m_rlast = vif.mon_cb.m_rlast;
    x_awvalid = vif.mon_cb.x_awvalid;
    x_awready = vif.mon_cb.x_awready;
    x_awsub = vif.mon_cb.x_awsub;
    x_awaddr = vif.mon_cb.x_awaddr;
    x_awlen = vif.mon_cb.x_awlen;
    x_awsize = vif.mon_cb.x_awsize;
    x_awburst = vif.mon_cb.x_awburst;
    x_awmid = vif.mon_cb.x_awmid;
    x_arvalid = vif.mon_cb.x_arvalid;
    x_arready = vif.mon_cb.x_arready;
    x_arsub = vif.mon_cb.x_arsub;
    x_araddr = vif.mon_cb.x_araddr;
    x_arlen = vif.mon_cb.x_arlen;
    x_arsize = vif.mon_cb.x_arsize;
    x_arburst = vif.mon_cb.x_arburst;
    x_armid = vif.mon_cb.x_armid;
    d_awvalid = vif.mon_cb.d_awvalid;
    d_awaddr = vif.mon_cb.d_awaddr;
    d_awid = vif.mon_cb.d_awid;
    d_arvalid = vif.mon_cb.d_arvalid;
    d_araddr = vif.mon_cb.d_araddr;
    d_arid = vif.mon_cb.d_arid;
    rd_stall_full = vif.mon_cb.rd_stall_full;
    rd_stall_dest = vif.mon_cb.rd_stall_dest;
    rd_stall_space = vif.mon_cb.rd_stall_space;
    wr_stall_full = vif.mon_cb.wr_stall_full;
    s_awvalid = vif.mon_cb.s_awvalid;
    s_awready = vif.mon_cb.s_awready;
    s_awid = vif.mon_cb.s_awid;
    s_awaddr = vif.mon_cb.s_awaddr;
    s_awlen = vif.mon_cb.s_awlen;
    s_awqos = vif.mon_cb.s_awqos;
    s_wvalid = vif.mon_cb.s_wvalid;
    s_wready = vif.mon_cb.s_wready;
    s_arvalid = vif.mon_cb.s_arvalid;
    s_arready = vif.mon_cb.s_arready;
    s_arid = vif.mon_cb.s_arid;
    s_araddr = vif.mon_cb.s_araddr;
    s_arlen = vif.mon_cb.s_arlen;
    s_arqos = vif.mon_cb.s_arqos;
    s_rvalid = vif.mon_cb.s_rvalid;
    s_rready = vif.mon_cb.s_rready;
    arb_req = vif.mon_cb.arb_req;
    arb_take = vif.mon_cb.arb_take;
    arb_lvl1 = vif.mon_cb.arb_lvl1;
    arb_owner = vif.mon_cb.arb_owner;
    arb_reserved = vif.mon_cb.arb_reserved;
    wow = vif.mon_cb.wow;
    f_awvalid = vif.mon_cb.f_awvalid;
    f_awready = vif.mon_cb.f_awready;
    f_awsub = vif.mon_cb.f_awsub;
    f_arvalid = vif.mon_cb.f_arvalid;
    f_arready = vif.mon_cb.f_arready;
    f_arsub = vif.mon_cb.f_arsub;
    time_base = vif.mon_cb.time_base;
    rb_req = vif.mon_cb.rb_req;
    rb_write = vif.mon_cb.rb_write;
    rb_addr = vif.mon_cb.rb_addr;
    rb_wdata = vif.mon_cb.rb_wdata;
    rb_strb = vif.mon_cb.rb_strb;
    rb_ack_perf = vif.mon_cb.rb_ack_perf;
    rb_err_perf = vif.mon_cb.rb_err_perf;
    rb_ack_trace = vif.mon_cb.rb_ack_trace;
    rb_err_trace = vif.mon_cb.rb_err_trace;
    irq_perf = vif.mon_cb.irq_perf;
    irq_trace = vif.mon_cb.irq_trace;
    trig_fault = vif.mon_cb.trig_fault;
    trig_perf = vif.mon_cb.trig_perf;
  endfunction

  protected function void check_time();
    // The time base leaves its reset (0) a few cycles after the testbench's reset release,
    // behind the fabric's reset synchronizer: the offset is taken at its first nonzero value.
    if (!time_ok) begin
      if (time_base != 0) begin
        time_off = cyc - 64'(time_base);
        time_ok  = 1'b1;
      end
    end else if (time_of(cyc) != time_base && !time_err_seen) begin
      time_err_seen = 1'b1;
      error($sformatf(
            "the shared time base reads %0d in cycle %0d, expected %0d (one per cycle)",
            time_base,
            cyc,
            time_of(
                cyc
            )
            ));
    end
  endfunction

  static function int key(int unsigned m, bit [15:0] id);
    return int'(m) * 65536 + int'(id);
  endfunction

  // Latency events from the fabric-side handshakes of this cycle.
  protected function void form_latency();
    lat_rd_valid = '0;
    lat_wr_valid = '0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      int k;
      // Completions first: a request's handshake in this cycle cannot complete in it.
      if (m_rvalid[m] && m_rready[m] && m_rlast[m]) begin
        k = key(m, m_rid[m]);
        if (atomic_open.exists(k)) begin
          // An atomic's read data: completes no read.
        end else if (!rd_open.exists(k) || rd_open[k].size() == 0) begin
          error($sformatf(
                "manager %0d: RLAST of ID 0x%0h with no read open at the fabric side", m, m_rid[m]
                ));
        end else begin
          longint unsigned d;
          d = cyc - rd_open[k].pop_front();
          lat_rd_valid[m] = 1'b1;
          lat_rd_cycles[m] = int'((d > LAT_MAX) ? LAT_MAX : d);
          lat_rd_id[m] = m_rid[m];
          n_lat_rd++;
          lat_rd_n[m]++;
          lat_rd_sum[m] += d;
          if (keep_lat) begin
            lat_list_cyc[m][0].push_back(cyc);
            lat_list_val[m][0].push_back(lat_rd_cycles[m]);
          end
        end
      end
      if (m_bvalid[m] && m_bready[m]) begin
        k = key(m, m_bid[m]);
        if (!wr_open.exists(k) || wr_open[k].size() == 0) begin
          error($sformatf(
                "manager %0d: B of ID 0x%0h with no write open at the fabric side", m, m_bid[m]));
        end else begin
          longint unsigned d;
          d = cyc - wr_open[k].pop_front();
          lat_wr_valid[m] = 1'b1;
          lat_wr_cycles[m] = int'((d > LAT_MAX) ? LAT_MAX : d);
          lat_wr_id[m] = m_bid[m];
          n_lat_wr++;
          lat_wr_n[m]++;
          lat_wr_sum[m] += d;
          if (keep_lat) begin
            lat_list_cyc[m][1].push_back(cyc);
            lat_list_val[m][1].push_back(lat_wr_cycles[m]);
          end
          if (wr_open[k].size() == 0 && atomic_open.exists(k)) atomic_open.delete(k);
        end
      end
      if (m_arvalid[m] && m_arready[m]) rd_open[key(m, m_arid[m])].push_back(cyc);
      if (m_awvalid[m] && m_awready[m]) begin
        k = key(m, m_awid[m]);
        wr_open[k].push_back(cyc);
        if (m_awatop[m][5]) atomic_open[k] = 1'b1;
      end
    end
  endfunction

  // Register-bus acknowledges of the performance monitor (3 cycles after the request) and the
  // trace (2, or 4 for TRACE_DATA0) (their register access sections).
  protected function void check_acks();
    if (rb_ack_perf) begin
      if (perf_ack_due.size() == 0 || perf_ack_due[0] != cyc)
        error($sformatf(
              "performance monitor rb_ack in cycle %0d, expected %s",
              cyc,
              (perf_ack_due.size() == 0) ? "none" : $sformatf(
                  "cycle %0d", perf_ack_due[0]
              )
              ));
      if (perf_ack_due.size() != 0) void'(perf_ack_due.pop_front());
    end else if (perf_ack_due.size() != 0 && perf_ack_due[0] <= cyc) begin
      error($sformatf(
            "performance monitor: no rb_ack in cycle %0d (3 cycles after rb_req)", perf_ack_due[0]
            ));
      void'(perf_ack_due.pop_front());
    end
    if (rb_ack_trace) begin
      if (trace_ack_due.size() == 0 || trace_ack_due[0] != cyc)
        error($sformatf(
              "trace rb_ack in cycle %0d, expected %s",
              cyc,
              (trace_ack_due.size() == 0) ? "none" : $sformatf(
                  "cycle %0d", trace_ack_due[0]
              )
              ));
      if (trace_ack_due.size() != 0) void'(trace_ack_due.pop_front());
    end else if (trace_ack_due.size() != 0 && trace_ack_due[0] <= cyc) begin
      error($sformatf("trace: no rb_ack in cycle %0d", trace_ack_due[0]));
      void'(trace_ack_due.pop_front());
    end
    if (rb_req) begin
      if (rb_addr >= hk_perf_map::PERF_FIRST && rb_addr <= hk_perf_map::PERF_LAST) begin
        perf_ack_due.push_back(cyc + 64'(hk_perf_map::PERF_ACK_DELAY));
        n_rb_perf++;
      end
      if (rb_addr >= hk_perf_map::TRACE_FIRST && rb_addr <= hk_perf_map::TRACE_LAST) begin
        trace_ack_due.push_back(
            cyc + 64'((!rb_write && rb_addr == hk_perf_map::TRACE_DATA0) ?
                                           hk_perf_map::TRACE_DATA0_ACK_DELAY :
                                           hk_perf_map::TRACE_ACK_DELAY));
        n_rb_trace++;
      end
    end
  endfunction
endclass
