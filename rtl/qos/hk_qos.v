// hk_qos: QoS regulator of one manager port, between the port conversion's fabric-side AXI and
// the manager node (QoS regulator page). Gates AW and AR by a byte and a transaction token
// bucket per direction and by the outstanding-count limits, presents an AxQOS that an override
// replaces and a latency-driven elevation raises, and observes the B and R handshakes.
// Latency: none. m_axvalid_o / s_axready_o are the input valid / ready ANDed with the gate, a
// function of registers only: the request-dependent terms (a byte bucket holds the request's
// cost, an atomic's read slot) are precomputed into registers for a request that waits at the
// gate, so no path runs from AxLEN, AxSIZE, AWATOP or the other channel's valid to a ready or
// valid output. A request that only these terms let go waits one cycle. W, B, R untouched.
// Handshakes: AXI valid/ready. A request presented and not taken is held presented
// (ax_held_q) with its AxQOS (ax_qos_q) until its handshake, whatever the gate does.
// Counts: reads = ARs + AWs with AWATOP[5] (their R beats end with RLAST) - RLAST handshakes;
// writes = AWs - B handshakes. Events: one-cycle stall causes, their OR per direction, the
// elevation levels. irq_o: one-cycle pulse in the first elevated cycle of either direction.
// Reset state: every limit off, AxQOS unchanged: valid, ready and AxQOS pass through.
// Parameters: DATA_W (fabric width, 32 .. 1024, a power of two); QOS_CFG_W and QOS_ST_W must
// equal HK_QOS_CFG_W and HK_QOS_ST_W.
`default_nettype none

module hk_qos #(
    parameter integer DATA_W    = 64,
    parameter integer QOS_CFG_W = 269,
    parameter integer QOS_ST_W  = 160
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // AW from the port conversion and to the manager node
    s_awvalid_i,
    s_awready_o,
    s_awlen_i,
    s_awsize_i,
    s_awqos_i,
    s_awatop_i,
    m_awvalid_o,
    m_awready_i,
    m_awqos_o,
    // AR from the port conversion and to the manager node
    s_arvalid_i,
    s_arready_o,
    s_arlen_i,
    s_arsize_i,
    s_arqos_i,
    m_arvalid_o,
    m_arready_i,
    m_arqos_o,
    // B and R handshakes, observed
    b_valid_i,
    b_ready_i,
    r_valid_i,
    r_ready_i,
    r_last_i,
    // Configuration and status
    cfg_i,
    status_o,
    irq_o,
    // Events for the performance monitor
    evt_rd_stall_bytes_o,
    evt_rd_stall_txns_o,
    evt_rd_stall_out_o,
    evt_wr_stall_bytes_o,
    evt_wr_stall_txns_o,
    evt_wr_stall_out_o,
    evt_rd_stall_o,
    evt_wr_stall_o,
    evt_rd_elevated_o,
    evt_wr_elevated_o
);

  `include "hk_axi_defs.vh"
  `include "hk_qos.vh"

  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  input wire s_awvalid_i;  // AW from the port conversion
  output wire s_awready_o;
  input wire [HK_LEN_W-1:0] s_awlen_i;
  input wire [HK_SIZE_W-1:0] s_awsize_i;
  input wire [HK_QOS_W-1:0] s_awqos_i;
  input wire [HK_ATOP_W-1:0] s_awatop_i;
  output wire m_awvalid_o;  // AW to the manager node (other fields by wire)
  input wire m_awready_i;
  output wire [HK_QOS_W-1:0] m_awqos_o;
  input wire s_arvalid_i;  // AR from the port conversion
  output wire s_arready_o;
  input wire [HK_LEN_W-1:0] s_arlen_i;
  input wire [HK_SIZE_W-1:0] s_arsize_i;
  input wire [HK_QOS_W-1:0] s_arqos_i;
  output wire m_arvalid_o;  // AR to the manager node (other fields by wire)
  input wire m_arready_i;
  output wire [HK_QOS_W-1:0] m_arqos_o;
  input wire b_valid_i;  // B between the node and the port conversion
  input wire b_ready_i;
  input wire r_valid_i;  // R between the node and the port conversion
  input wire r_ready_i;
  input wire r_last_i;
  input wire [QOS_CFG_W-1:0] cfg_i;  // configuration bus (hk_qos.vh)
  output wire [QOS_ST_W-1:0] status_o;  // status bus (hk_qos.vh)
  output wire irq_o;  // elevation started (one-cycle pulse)
  output wire evt_rd_stall_bytes_o;  // an AR is held by the read byte bucket
  output wire evt_rd_stall_txns_o;  // an AR is held by the read transaction bucket
  output wire evt_rd_stall_out_o;  // an AR is held by the read outstanding limit
  output wire evt_wr_stall_bytes_o;  // an AW is held by the write byte bucket
  output wire evt_wr_stall_txns_o;  // an AW is held by the write transaction bucket
  output wire evt_wr_stall_out_o;  // an AW is held by an outstanding limit
  output wire evt_rd_stall_o;  // an AR is held (OR of the three read causes)
  output wire evt_wr_stall_o;  // an AW is held (OR of the three write causes)
  output wire evt_rd_elevated_o;  // read AxQOS elevation on (level)
  output wire evt_wr_elevated_o;  // write AxQOS elevation on (level)

  localparam [HK_QOS_OUT_W-1:0] OUT_ZERO = {HK_QOS_OUT_W{1'b0}};
  localparam [HK_QOS_OUT_W-1:0] OUT_ONE = {{(HK_QOS_OUT_W - 1) {1'b0}}, 1'b1};
  localparam [HK_QOS_WC_W-1:0] WC_ONE = {{(HK_QOS_WC_W - 1) {1'b0}}, 1'b1};
  localparam integer RD = HK_QOS_CFG_RD_LSB;
  localparam integer WR = HK_QOS_CFG_WR_LSB;

  // Parameter checks.
  generate
    if ((DATA_W < 32) || (DATA_W > 1024) || ((DATA_W & (DATA_W - 1)) != 0)) begin : g_err_data_w
      initial begin
        $display("ERROR: hk_qos: DATA_W = %0d must be a power of two, 32..1024", DATA_W);
        $finish;
      end
    end
    if (QOS_CFG_W != HK_QOS_CFG_W) begin : g_err_cfg_w
      initial begin
        $display("ERROR: hk_qos: QOS_CFG_W = %0d must be %0d", QOS_CFG_W, HK_QOS_CFG_W);
        $finish;
      end
    end
    if (QOS_ST_W != HK_QOS_ST_W) begin : g_err_st_w
      initial begin
        $display("ERROR: hk_qos: QOS_ST_W = %0d must be %0d", QOS_ST_W, HK_QOS_ST_W);
        $finish;
      end
    end
  endgenerate

  // Configuration fields.
  wire                          qos_rd_out_en = cfg_i[RD+HK_QOS_D_OUT_EN];
  wire [      HK_QOS_OUT_W-1:0] qos_rd_lim = cfg_i[RD+HK_QOS_D_OUT_LIM+:HK_QOS_OUT_W];
  wire [      HK_QOS_OUT_W-1:0] qos_rd_lim_m1 = cfg_i[RD+HK_QOS_D_OUT_LIM_M1+:HK_QOS_OUT_W];
  wire                          qos_wr_out_en = cfg_i[WR+HK_QOS_D_OUT_EN];
  wire [      HK_QOS_OUT_W-1:0] qos_wr_lim = cfg_i[WR+HK_QOS_D_OUT_LIM+:HK_QOS_OUT_W];
  wire [       HK_QOS_WC_W-1:0] qos_win_mask = cfg_i[HK_QOS_CFG_WIN_MASK+:HK_QOS_WC_W];

  // Control state.
  reg  [      HK_QOS_OUT_W-1:0] qos_rd_cnt_d;  // reads outstanding at this interface
  reg  [      HK_QOS_OUT_W-1:0] qos_rd_cnt_q;
  reg  [      HK_QOS_OUT_W-1:0] qos_wr_cnt_d;  // writes outstanding at this interface
  reg  [      HK_QOS_OUT_W-1:0] qos_wr_cnt_q;
  reg                           qos_ar_held_q;  // AR presented and not yet taken
  reg                           qos_aw_held_q;  // AW presented and not yet taken
  reg  [       HK_QOS_WC_W-1:0] qos_wc_q;  // window counter
  // Datapath: the AxQOS of a held request.
  reg  [          HK_QOS_W-1:0] qos_ar_qos_q;
  reg  [          HK_QOS_W-1:0] qos_aw_qos_q;

  // Bucket covers, admissions and the elevation.
  wire                          qos_rb_cover;  // read bytes
  wire                          qos_rt_cover;  // read transactions
  wire                          qos_wb_cover;  // write bytes
  wire                          qos_wt_cover;  // write transactions
  wire [HK_QOS_BYTES_LVL_W-1:0] qos_rb_level;
  wire [ HK_QOS_TXNS_LVL_W-1:0] qos_rt_level;
  wire [HK_QOS_BYTES_LVL_W-1:0] qos_wb_level;
  wire [ HK_QOS_TXNS_LVL_W-1:0] qos_wt_level;
  wire                          qos_ar_hs;
  wire                          qos_aw_hs;
  wire                          qos_r_cpl;
  wire                          qos_b_cpl;
  wire                          qos_aw_rdata;  // the AW is an atomic with read data
  wire                          qos_win_end;
  wire                          qos_rd_elev;
  wire                          qos_wr_elev;
  wire [    HK_QOS_LEVEL_W-1:0] qos_rd_level;
  wire [    HK_QOS_LEVEL_W-1:0] qos_wr_level;
  wire                          qos_rd_start;
  wire                          qos_wr_start;
  wire [      HK_QOS_AVG_W-1:0] qos_rd_avg;
  wire [      HK_QOS_AVG_W-1:0] qos_wr_avg;

  assign qos_r_cpl    = r_valid_i && r_ready_i && r_last_i;
  assign qos_b_cpl    = b_valid_i && b_ready_i;
  assign qos_aw_rdata = s_awatop_i[HK_QOS_ATOP_RDATA_BIT];

  // ---------------------------------------------------------------------------------------
  // Waiting requests: a request at the input that is not admitted in a cycle is still there,
  // unchanged (AXI), in the next; the gate's request-dependent terms are computed for it in
  // that cycle into registers.
  reg qos_ar_wait_q;  // the AR at the input waited there in the previous cycle
  reg qos_aw_wait_q;  // the AW at the input waited there in the previous cycle
  reg qos_aw_claim_q;  // ... and is an atomic with read data: it has the last read slot

  // ---------------------------------------------------------------------------------------
  // Outstanding terms, from registers. The last read slot (count = limit - 1) goes to an atomic
  // with read data that waits at the gate (qos_aw_claim_q) before an AR; a new AW, whose AWATOP
  // is not yet known to the gate, goes at once only while two read slots are free, and
  // otherwise from its second cycle on with its own term. So the read count never passes the
  // limit when both channels are admitted in one cycle.
  wire qos_rd_below = (qos_rd_cnt_q < qos_rd_lim);
  wire qos_rd_one_left = (qos_rd_cnt_q == qos_rd_lim_m1);
  wire qos_rd_two_left = (qos_rd_cnt_q < qos_rd_lim_m1);
  wire qos_wr_below = (qos_wr_cnt_q < qos_wr_lim);
  wire qos_ar_out_ok = !qos_rd_out_en || (qos_rd_below && !(qos_aw_claim_q && qos_rd_one_left));
  wire qos_aw_rd_ok = !qos_rd_out_en || qos_rd_two_left ||
      (qos_aw_wait_q && (!qos_aw_claim_q || qos_rd_below));
  wire qos_aw_out_ok = (!qos_wr_out_en || qos_wr_below) && qos_aw_rd_ok;

  // Gates, presentation and handshakes.
  wire qos_ar_gate = qos_rb_cover && qos_rt_cover && qos_ar_out_ok;
  wire qos_aw_gate = qos_wb_cover && qos_wt_cover && qos_aw_out_ok;
  wire qos_ar_pass = qos_ar_gate || qos_ar_held_q;
  wire qos_aw_pass = qos_aw_gate || qos_aw_held_q;

  assign m_arvalid_o = s_arvalid_i && qos_ar_pass;
  assign s_arready_o = m_arready_i && qos_ar_pass;
  assign m_awvalid_o = s_awvalid_i && qos_aw_pass;
  assign s_awready_o = m_awready_i && qos_aw_pass;
  assign qos_ar_hs   = m_arvalid_o && m_arready_i;
  assign qos_aw_hs   = m_awvalid_o && m_awready_i;

  // ---------------------------------------------------------------------------------------
  // AxQOS: the override replaces the manager's value; the elevation raises it to its level.
  function automatic [HK_QOS_W-1:0] qos_value;
    input [HK_QOS_W-1:0] req_qos;
    input ovr_en;
    input [HK_QOS_W-1:0] ovr;
    input elev;
    input [HK_QOS_W-1:0] level;
    reg [HK_QOS_W-1:0] base;
    begin
      base = ovr_en ? ovr : req_qos;
      qos_value = (elev && (level > base)) ? level : base;
    end
  endfunction

  wire [HK_QOS_W-1:0] qos_ar_qos_now = qos_value(
      s_arqos_i,
      cfg_i[RD+HK_QOS_D_OVR_EN],
      cfg_i[RD+HK_QOS_D_OVR+:HK_QOS_W],
      qos_rd_elev,
      qos_rd_level
  );
  wire [HK_QOS_W-1:0] qos_aw_qos_now = qos_value(
      s_awqos_i,
      cfg_i[WR+HK_QOS_D_OVR_EN],
      cfg_i[WR+HK_QOS_D_OVR+:HK_QOS_W],
      qos_wr_elev,
      qos_wr_level
  );

  assign m_arqos_o = qos_ar_held_q ? qos_ar_qos_q : qos_ar_qos_now;
  assign m_awqos_o = qos_aw_held_q ? qos_aw_qos_q : qos_aw_qos_now;

  always @(posedge clk_i) begin
    if (!qos_ar_held_q) begin
      qos_ar_qos_q <= qos_ar_qos_now;
    end
  end

  always @(posedge clk_i) begin
    if (!qos_aw_held_q) begin
      qos_aw_qos_q <= qos_aw_qos_now;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outstanding counters: at most two admissions (an AR and an atomic AW) and one completion
  // per cycle for reads; never below 0.
  always @(*) begin : p_rd_cnt_next
    reg [HK_QOS_OUT_W-1:0] up;
    up = qos_rd_cnt_q + (qos_ar_hs ? OUT_ONE : OUT_ZERO) +
        ((qos_aw_hs && qos_aw_rdata) ? OUT_ONE : OUT_ZERO);
    qos_rd_cnt_d = (qos_r_cpl && (up != OUT_ZERO)) ? up - OUT_ONE : up;
  end

  always @(*) begin : p_wr_cnt_next
    reg [HK_QOS_OUT_W-1:0] up;
    up = qos_wr_cnt_q + (qos_aw_hs ? OUT_ONE : OUT_ZERO);
    qos_wr_cnt_d = (qos_b_cpl && (up != OUT_ZERO)) ? up - OUT_ONE : up;
  end

  // Window end: the low WIN_LOG2 bits of the window counter are all ones.
  assign qos_win_end = ((qos_wc_q & qos_win_mask) == qos_win_mask);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qos_rd_cnt_q   <= OUT_ZERO;
      qos_wr_cnt_q   <= OUT_ZERO;
      qos_ar_held_q  <= 1'b0;
      qos_aw_held_q  <= 1'b0;
      qos_ar_wait_q  <= 1'b0;
      qos_aw_wait_q  <= 1'b0;
      qos_aw_claim_q <= 1'b0;
      qos_wc_q       <= {HK_QOS_WC_W{1'b0}};
    end else begin
      qos_rd_cnt_q   <= qos_rd_cnt_d;
      qos_wr_cnt_q   <= qos_wr_cnt_d;
      qos_ar_held_q  <= m_arvalid_o && !m_arready_i;
      qos_aw_held_q  <= m_awvalid_o && !m_awready_i;
      qos_ar_wait_q  <= s_arvalid_i && !qos_ar_hs;
      qos_aw_wait_q  <= s_awvalid_i && !qos_aw_hs;
      qos_aw_claim_q <= s_awvalid_i && !qos_aw_hs && qos_aw_rdata;
      qos_wc_q       <= qos_wc_q + WC_ONE;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Token buckets.
  hk_qos_bucket #(
      .BYTES  (1),
      .DEPTH_W(HK_QOS_BYTES_DEPTH_W),
      .LVL_W  (HK_QOS_BYTES_LVL_W)
  ) u_rd_bytes (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .active_i(cfg_i[RD+HK_QOS_D_BYTES_ACT]),
      .rate_i  (cfg_i[RD+HK_QOS_D_BYTES_RATE+:HK_QOS_RATE_W]),
      .depth_i (cfg_i[RD+HK_QOS_D_BYTES_DEPTH+:HK_QOS_BYTES_DEPTH_W]),
      .len_i   (s_arlen_i),
      .size_i  (s_arsize_i),
      .wait_i  (qos_ar_wait_q),
      .cover_o (qos_rb_cover),
      .adm_i   (qos_ar_hs),
      .level_o (qos_rb_level)
  );

  hk_qos_bucket #(
      .BYTES  (0),
      .DEPTH_W(HK_QOS_TXNS_DEPTH_W),
      .LVL_W  (HK_QOS_TXNS_LVL_W)
  ) u_rd_txns (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .active_i(cfg_i[RD+HK_QOS_D_TXNS_ACT]),
      .rate_i  (cfg_i[RD+HK_QOS_D_TXNS_RATE+:HK_QOS_RATE_W]),
      .depth_i (cfg_i[RD+HK_QOS_D_TXNS_DEPTH+:HK_QOS_TXNS_DEPTH_W]),
      .len_i   (s_arlen_i),
      .size_i  (s_arsize_i),
      .wait_i  (qos_ar_wait_q),
      .cover_o (qos_rt_cover),
      .adm_i   (qos_ar_hs),
      .level_o (qos_rt_level)
  );

  hk_qos_bucket #(
      .BYTES  (1),
      .DEPTH_W(HK_QOS_BYTES_DEPTH_W),
      .LVL_W  (HK_QOS_BYTES_LVL_W)
  ) u_wr_bytes (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .active_i(cfg_i[WR+HK_QOS_D_BYTES_ACT]),
      .rate_i  (cfg_i[WR+HK_QOS_D_BYTES_RATE+:HK_QOS_RATE_W]),
      .depth_i (cfg_i[WR+HK_QOS_D_BYTES_DEPTH+:HK_QOS_BYTES_DEPTH_W]),
      .len_i   (s_awlen_i),
      .size_i  (s_awsize_i),
      .wait_i  (qos_aw_wait_q),
      .cover_o (qos_wb_cover),
      .adm_i   (qos_aw_hs),
      .level_o (qos_wb_level)
  );

  hk_qos_bucket #(
      .BYTES  (0),
      .DEPTH_W(HK_QOS_TXNS_DEPTH_W),
      .LVL_W  (HK_QOS_TXNS_LVL_W)
  ) u_wr_txns (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .active_i(cfg_i[WR+HK_QOS_D_TXNS_ACT]),
      .rate_i  (cfg_i[WR+HK_QOS_D_TXNS_RATE+:HK_QOS_RATE_W]),
      .depth_i (cfg_i[WR+HK_QOS_D_TXNS_DEPTH+:HK_QOS_TXNS_DEPTH_W]),
      .len_i   (s_awlen_i),
      .size_i  (s_awsize_i),
      .wait_i  (qos_aw_wait_q),
      .cover_o (qos_wt_cover),
      .adm_i   (qos_aw_hs),
      .level_o (qos_wt_level)
  );

  // ---------------------------------------------------------------------------------------
  // Latency monitors and elevation.
  hk_qos_lat u_rd_lat (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (cfg_i[RD+HK_QOS_D_LAT_EN]),
      .target_i  (cfg_i[RD+HK_QOS_D_TARGET+:HK_QOS_TARGET_W]),
      .elev_min_i(cfg_i[RD+HK_QOS_D_ELEV_MIN+:HK_QOS_LEVEL_W]),
      .elev_max_i(cfg_i[RD+HK_QOS_D_ELEV_MAX+:HK_QOS_LEVEL_W]),
      .shift_i   (cfg_i[HK_QOS_CFG_SHIFT+:HK_QOS_SHIFT_W]),
      .win_end_i (qos_win_end),
      .count_i   (qos_rd_cnt_q),
      .cpl_i     (qos_r_cpl),
      .elev_o    (qos_rd_elev),
      .level_o   (qos_rd_level),
      .start_o   (qos_rd_start),
      .avg_o     (qos_rd_avg)
  );

  hk_qos_lat u_wr_lat (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (cfg_i[WR+HK_QOS_D_LAT_EN]),
      .target_i  (cfg_i[WR+HK_QOS_D_TARGET+:HK_QOS_TARGET_W]),
      .elev_min_i(cfg_i[WR+HK_QOS_D_ELEV_MIN+:HK_QOS_LEVEL_W]),
      .elev_max_i(cfg_i[WR+HK_QOS_D_ELEV_MAX+:HK_QOS_LEVEL_W]),
      .shift_i   (cfg_i[HK_QOS_CFG_SHIFT+:HK_QOS_SHIFT_W]),
      .win_end_i (qos_win_end),
      .count_i   (qos_wr_cnt_q),
      .cpl_i     (qos_b_cpl),
      .elev_o    (qos_wr_elev),
      .level_o   (qos_wr_level),
      .start_o   (qos_wr_start),
      .avg_o     (qos_wr_avg)
  );

  // ---------------------------------------------------------------------------------------
  // Events: a request waiting at the input (not held) and the cause holding it.
  wire qos_ar_wait = s_arvalid_i && !qos_ar_held_q;
  wire qos_aw_wait = s_awvalid_i && !qos_aw_held_q;

  assign evt_rd_stall_bytes_o = qos_ar_wait && !qos_rb_cover;
  assign evt_rd_stall_txns_o = qos_ar_wait && !qos_rt_cover;
  assign evt_rd_stall_out_o = qos_ar_wait && !qos_ar_out_ok;
  assign evt_wr_stall_bytes_o = qos_aw_wait && !qos_wb_cover;
  assign evt_wr_stall_txns_o = qos_aw_wait && !qos_wt_cover;
  assign evt_wr_stall_out_o = qos_aw_wait && !qos_aw_out_ok;
  assign evt_rd_stall_o = evt_rd_stall_bytes_o || evt_rd_stall_txns_o || evt_rd_stall_out_o;
  assign evt_wr_stall_o = evt_wr_stall_bytes_o || evt_wr_stall_txns_o || evt_wr_stall_out_o;
  assign evt_rd_elevated_o = qos_rd_elev;
  assign evt_wr_elevated_o = qos_wr_elev;
  assign irq_o = qos_rd_start || qos_wr_start;

  // Status bus.
  assign status_o = {
    qos_wr_avg,
    qos_rd_avg,
    qos_wr_start,
    qos_rd_start,
    qos_wr_level,
    qos_rd_level,
    qos_wr_elev,
    qos_rd_elev,
    qos_wt_level,
    qos_wb_level,
    qos_rt_level,
    qos_rb_level,
    qos_wr_cnt_q,
    qos_rd_cnt_q
  };

endmodule

`default_nettype wire
