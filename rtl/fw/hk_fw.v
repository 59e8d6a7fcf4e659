// hk_fw: address firewall of one subordinate port, first unit of hk_sub_node.
// Function: one checker per channel (hk_fw_check on AW, on AR) judges each request at its s_
// handshake against the active table (regions of 4 KB pages, per-manager read/write masks,
// AxPROT admission, default action; most restrictive wins). Allowed requests pass to m_;
// a denied one is taken, never forwarded, and answered here with DECERR (hk_fw_resp): a write
// after its W beats are drained, a read with AxLEN+1 beats, an atomic with data also its R
// beats. Ordering: the channel of a denial takes no further request until the denial's last
// response is taken, and the responses wait until every older transaction of their kind below
// has responded, so per fabric ID the order is the issue order. Commit: a flop notes the first
// cycle with commit_req_i high and no request waiting at either input; in the next cycle both
// inputs take nothing, cfg_i is loaded and commit_ack_o pulses, so no verdict sees the change.
// Latency: zero cycles on every channel for allowed traffic; fault events two cycles after the
// denied handshake. Throughput: one request and one beat per cycle per channel while nothing
// is denied (a commit's load cycle takes no request).
// Handshakes: valid/ready streams; s_aw_ready_o / s_ar_ready_o do not depend on the verdict;
// m_ valids are held until taken.
// Parameters: FID_W = MGR_IDX_W + 1 + RID_W; NUM_MGR 1..9 fabric managers; MGR_ID_W 1..16;
// ADDR_W 16..44; DATA_W a power of two 32..1024; USER_W 1..64; FW_REGIONS a power of two 2..16;
// OUT_MAX >= 1.
`default_nettype none

module hk_fw #(
    parameter integer FID_W      = 4,
    parameter integer MGR_IDX_W  = 1,
    parameter integer RID_W      = 2,
    parameter integer NUM_MGR    = 2,
    parameter integer MGR_ID_W   = 4,
    parameter integer ADDR_W     = 32,
    parameter integer DATA_W     = 64,
    parameter integer USER_W     = 2,
    parameter integer FW_REGIONS = 4,
    parameter integer OUT_MAX    = 8
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Configuration from the register block
    cfg_i,
    commit_req_i,
    commit_ack_o,
    // Upstream AW
    s_aw_valid_i,
    s_aw_ready_o,
    s_aw_id_i,
    s_aw_payload_i,
    // Upstream W
    s_w_valid_i,
    s_w_ready_o,
    s_w_payload_i,
    // Upstream B
    s_b_valid_o,
    s_b_ready_i,
    s_b_id_o,
    s_b_resp_o,
    // Upstream AR
    s_ar_valid_i,
    s_ar_ready_o,
    s_ar_id_i,
    s_ar_payload_i,
    // Upstream R
    s_r_valid_o,
    s_r_ready_i,
    s_r_id_o,
    s_r_payload_o,
    // Downstream AW
    m_aw_valid_o,
    m_aw_ready_i,
    m_aw_id_o,
    m_aw_payload_o,
    // Downstream W
    m_w_valid_o,
    m_w_ready_i,
    m_w_payload_o,
    // Downstream B
    m_b_valid_i,
    m_b_ready_o,
    m_b_id_i,
    m_b_resp_i,
    // Downstream AR
    m_ar_valid_o,
    m_ar_ready_i,
    m_ar_id_o,
    m_ar_payload_o,
    // Downstream R
    m_r_valid_i,
    m_r_ready_o,
    m_r_id_i,
    m_r_payload_i,
    // Fault events and performance events
    flt_aw_valid_o,
    flt_aw_rec_o,
    flt_ar_valid_o,
    flt_ar_rec_o,
    evt_aw_deny_o,
    evt_ar_deny_o,
    evt_aw_drain_o,
    evt_ar_drain_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"
  `include "hk_fw.vh"

  // Derived widths. Values from legal parameters, so that an illegal one reaches its check.
  localparam integer CNT_W = $clog2(((OUT_MAX > 1) ? OUT_MAX : 1) + 1);
  localparam [CNT_W-1:0] CNT_MAX = OUT_MAX[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam integer FID_TBIT = RID_W;  // write-table bit of the fabric ID
  localparam integer FID_MGR_LSB = RID_W + 1;  // manager index field of the fabric ID
  localparam integer REGION_IDX_W = (FW_REGIONS > 1) ? $clog2(FW_REGIONS) : 1;

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Configuration
  input wire [HK_FW_CFG_W-1:0] cfg_i;  // shadow table, loaded form; stable while requested
  input wire commit_req_i;  // load cfg_i (level, until commit_ack_o)
  output wire commit_ack_o;  // one cycle: cfg_i is loaded at the end of this cycle
  // Upstream AW
  input wire s_aw_valid_i;  // AW valid
  output wire s_aw_ready_o;  // AW taken
  input wire [FID_W-1:0] s_aw_id_i;  // fabric ID
  input wire [HK_AX_W-1:0] s_aw_payload_i;  // AX payload
  // Upstream W
  input wire s_w_valid_i;  // W beat valid
  output wire s_w_ready_o;  // W beat taken
  input wire [HK_W_W-1:0] s_w_payload_i;  // W payload
  // Upstream B
  output wire s_b_valid_o;  // B valid
  input wire s_b_ready_i;  // B taken
  output wire [FID_W-1:0] s_b_id_o;  // fabric ID
  output wire [HK_RESP_W-1:0] s_b_resp_o;  // BRESP
  // Upstream AR
  input wire s_ar_valid_i;  // AR valid
  output wire s_ar_ready_o;  // AR taken
  input wire [FID_W-1:0] s_ar_id_i;  // fabric ID
  input wire [HK_AX_W-1:0] s_ar_payload_i;  // AX payload
  // Upstream R
  output wire s_r_valid_o;  // R beat valid
  input wire s_r_ready_i;  // R beat taken
  output wire [FID_W-1:0] s_r_id_o;  // fabric ID
  output wire [HK_R_W-1:0] s_r_payload_o;  // R payload
  // Downstream AW
  output wire m_aw_valid_o;  // AW valid
  input wire m_aw_ready_i;  // AW taken
  output wire [FID_W-1:0] m_aw_id_o;  // fabric ID
  output wire [HK_AX_W-1:0] m_aw_payload_o;  // AX payload
  // Downstream W
  output wire m_w_valid_o;  // W beat valid
  input wire m_w_ready_i;  // W beat taken
  output wire [HK_W_W-1:0] m_w_payload_o;  // W payload
  // Downstream B
  input wire m_b_valid_i;  // B valid
  output wire m_b_ready_o;  // B taken
  input wire [FID_W-1:0] m_b_id_i;  // fabric ID
  input wire [HK_RESP_W-1:0] m_b_resp_i;  // BRESP
  // Downstream AR
  output wire m_ar_valid_o;  // AR valid
  input wire m_ar_ready_i;  // AR taken
  output wire [FID_W-1:0] m_ar_id_o;  // fabric ID
  output wire [HK_AX_W-1:0] m_ar_payload_o;  // AX payload
  // Downstream R
  input wire m_r_valid_i;  // R beat valid
  output wire m_r_ready_o;  // R beat taken
  input wire [FID_W-1:0] m_r_id_i;  // fabric ID
  input wire [HK_R_W-1:0] m_r_payload_i;  // R payload
  // Fault events (to the fault log) and performance events
  output wire flt_aw_valid_o;  // one cycle: a write was denied
  output wire [HK_FLT_SRC_W-1:0] flt_aw_rec_o;  // its source record
  output wire flt_ar_valid_o;  // one cycle: a read was denied
  output wire [HK_FLT_SRC_W-1:0] flt_ar_rec_o;  // its source record
  output wire evt_aw_deny_o;  // one cycle: a write was denied
  output wire evt_ar_deny_o;  // one cycle: a read was denied
  output wire evt_aw_drain_o;  // the AW channel is held for a denial
  output wire evt_ar_drain_o;  // the AR channel is held for a denial

  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  generate
    if ((MGR_IDX_W < 1) || (RID_W < 1) || (FID_W != MGR_IDX_W + 1 + RID_W)) begin : g_err_fid_w
      initial begin
        $display("ERROR: hk_fw: FID_W = %0d must be MGR_IDX_W + 1 + RID_W (%0d, %0d >= 1)", FID_W,
                 MGR_IDX_W, RID_W);
        $finish;
      end
    end
    if ((NUM_MGR < 1) || (NUM_MGR > 9) || (NUM_MGR > (1 << MGR_IDX_W)) || (MGR_IDX_W > 4))
    begin : g_err_num_mgr
      initial begin
        $display("ERROR: hk_fw: NUM_MGR = %0d must be 1..9 and fit MGR_IDX_W (<= 4)", NUM_MGR);
        $finish;
      end
    end
    if ((MGR_ID_W < 1) || (MGR_ID_W > 16)) begin : g_err_mgr_id_w
      initial begin
        $display("ERROR: hk_fw: MGR_ID_W = %0d must be 1..16", MGR_ID_W);
        $finish;
      end
    end
    if ((ADDR_W < 16) || (ADDR_W > 44)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_fw: ADDR_W = %0d must be 16..44", ADDR_W);
        $finish;
      end
    end
    if ((DATA_W < 32) || (DATA_W > 1024) || ((DATA_W & (DATA_W - 1)) != 0)) begin : g_err_data_w
      initial begin
        $display("ERROR: hk_fw: DATA_W = %0d must be a power of two, 32..1024", DATA_W);
        $finish;
      end
    end
    if ((USER_W < 1) || (USER_W > 64)) begin : g_err_user_w
      initial begin
        $display("ERROR: hk_fw: USER_W = %0d must be 1..64", USER_W);
        $finish;
      end
    end
    if ((FW_REGIONS < 2) || (FW_REGIONS > 16) || ((FW_REGIONS & (FW_REGIONS - 1)) != 0))
    begin : g_err_regions
      initial begin
        $display("ERROR: hk_fw: FW_REGIONS = %0d must be a power of two, 2..16", FW_REGIONS);
        $finish;
      end
    end
    if (OUT_MAX < 1) begin : g_err_out_max
      initial begin
        $display("ERROR: hk_fw: OUT_MAX = %0d must be >= 1", OUT_MAX);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Active table. The enables and the default action are reset (every region disabled, the
  // default allow); the other fields are loaded at a commit and unused while disabled.
  // ---------------------------------------------------------------------------------------
  localparam integer FLD_W = HK_FW_ENT_W - 1;  // region fields other than the enable
  localparam integer ELSB = HK_FW_CFG_REGION_LSB;  // first region entry in the table
  reg                         fw_def_q;
  reg  [      FW_REGIONS-1:0] fw_en_q;
  reg  [FW_REGIONS*FLD_W-1:0] fw_fld_q;
  reg  [     HK_FW_CFG_W-1:0] fw_tbl;
  wire                        fw_aw_wait;
  wire                        fw_ar_wait;
  wire                        fw_cmt_d;
  reg                         fw_cmt_q;  // the table is loaded at the end of this cycle

  // A request waiting at an input keeps the table it is being judged by. The decision is
  // registered: the waiting flags come through the arbiter's grant and the subordinate's ready,
  // and the load enable fans out to the whole table and to the register block's status. In
  // the load cycle both inputs take nothing.
  assign fw_cmt_d = commit_req_i && !fw_aw_wait && !fw_ar_wait && !fw_cmt_q;
  assign commit_ack_o = fw_cmt_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_cmt_q <= 1'b0;
    end else begin
      fw_cmt_q <= fw_cmt_d;
    end
  end

  reg [FW_REGIONS-1:0] fw_en_d;

  always @(*) begin : p_tbl_en
    integer r;
    for (r = 0; r < FW_REGIONS; r = r + 1) begin
      fw_en_d[r] = commit_ack_o ? cfg_i[ELSB+r*HK_FW_ENT_W+HK_FW_ENT_EN_BIT] : fw_en_q[r];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_def_q <= 1'b1;
      fw_en_q  <= {FW_REGIONS{1'b0}};
    end else begin
      fw_en_q <= fw_en_d;
      if (commit_ack_o) begin
        fw_def_q <= cfg_i[HK_FW_CFG_DEFAULT_BIT];
      end
    end
  end

  always @(posedge clk_i) begin : p_tbl_fld
    integer r;
    if (commit_ack_o) begin
      for (r = 0; r < FW_REGIONS; r = r + 1) begin
        fw_fld_q[r*FLD_W+:FLD_W] <= cfg_i[ELSB+r*HK_FW_ENT_W+HK_FW_ENT_ADM_LSB+:FLD_W];
      end
    end
  end

  always @(*) begin : p_tbl
    integer r;
    fw_tbl = {HK_FW_CFG_W{1'b0}};
    fw_tbl[HK_FW_CFG_DEFAULT_BIT] = fw_def_q;
    for (r = 0; r < FW_REGIONS; r = r + 1) begin
      fw_tbl[ELSB+r*HK_FW_ENT_W+HK_FW_ENT_EN_BIT] = fw_en_q[r];
      fw_tbl[ELSB+r*HK_FW_ENT_W+HK_FW_ENT_ADM_LSB+:FLD_W] = fw_fld_q[r*FLD_W+:FLD_W];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Checkers.
  // ---------------------------------------------------------------------------------------
  wire [ADDR_W-1:0] fw_aw_addr = s_aw_payload_i[HK_AX_ADDR_LSB+:ADDR_W];
  wire [HK_ATOP_W-1:0] fw_aw_atop = s_aw_payload_i[HK_AX_ATOP_LSB+:HK_ATOP_W];
  // An atomic that returns data (AtomicLoad, AtomicSwap, AtomicCompare) also reads.
  wire fw_aw_rdata = fw_aw_atop[HK_ATOP_W-1];
  wire [ADDR_W-1:0] fw_ar_addr = s_ar_payload_i[HK_AX_ADDR_LSB+:ADDR_W];
  wire fw_aw_allow;
  wire fw_ar_allow;
  wire [FW_REGIONS-1:0] fw_aw_deny_vec;
  wire [FW_REGIONS-1:0] fw_ar_deny_vec;

  hk_fw_check #(
      .NUM_MGR   (NUM_MGR),
      .MGR_IDX_W (MGR_IDX_W),
      .ADDR_W    (ADDR_W),
      .MGR_ID_W  (MGR_ID_W),
      .FW_REGIONS(FW_REGIONS)
  ) u_aw_check (
      .table_i  (fw_tbl),
      .page_i   (fw_aw_addr[ADDR_W-1:HK_FW_PAGE_LSB]),
      .mgr_i    (s_aw_id_i[FID_MGR_LSB+:MGR_IDX_W]),
      .prot_i   (s_aw_payload_i[HK_AX_PROT_LSB+:HK_PROT_W]),
      .need_rd_i(fw_aw_rdata),
      .need_wr_i(1'b1),
      .allow_o  (fw_aw_allow),
      .deny_o   (fw_aw_deny_vec)
  );

  hk_fw_check #(
      .NUM_MGR   (NUM_MGR),
      .MGR_IDX_W (MGR_IDX_W),
      .ADDR_W    (ADDR_W),
      .MGR_ID_W  (MGR_ID_W),
      .FW_REGIONS(FW_REGIONS)
  ) u_ar_check (
      .table_i  (fw_tbl),
      .page_i   (fw_ar_addr[ADDR_W-1:HK_FW_PAGE_LSB]),
      .mgr_i    (s_ar_id_i[FID_MGR_LSB+:MGR_IDX_W]),
      .prot_i   (s_ar_payload_i[HK_AX_PROT_LSB+:HK_PROT_W]),
      .need_rd_i(1'b1),
      .need_wr_i(1'b0),
      .allow_o  (fw_ar_allow),
      .deny_o   (fw_ar_deny_vec)
  );

  // ---------------------------------------------------------------------------------------
  // Counters of what is in flight below, and the denial state.
  // ---------------------------------------------------------------------------------------
  reg [CNT_W-1:0] fw_wr_out_d;  // writes forwarded, B not yet returned
  reg [CNT_W-1:0] fw_wr_out_q;
  reg [CNT_W-1:0] fw_rd_out_d;  // reads forwarded, RLAST not yet returned
  reg [CNT_W-1:0] fw_rd_out_q;
  reg [CNT_W-1:0] fw_atr_out_d;  // atomics with data forwarded, RLAST not yet returned
  reg [CNT_W-1:0] fw_atr_out_q;
  reg [CNT_W-1:0] fw_w_alw_d;  // forwarded AWs whose WLAST has not passed
  reg [CNT_W-1:0] fw_w_alw_q;
  reg fw_dw_w_pend_d;  // the denied write's W beats are still to be drained
  reg fw_dw_w_pend_q;
  reg fw_dw_b_pend_d;  // the denied write's B is still to be sent
  reg fw_dw_b_pend_q;
  reg fw_dw_r_pend_d;  // the denied atomic's R beats are still to be sent
  reg fw_dw_r_pend_q;
  reg fw_dr_pend_d;  // the denied read's R beats are still to be sent
  reg fw_dr_pend_q;
  reg [FID_W-1:0] fw_dw_fid_q;
  reg [HK_LEN_W-1:0] fw_dw_rlen_q;
  reg [FID_W-1:0] fw_dr_fid_q;
  reg [HK_LEN_W-1:0] fw_dr_len_q;

  wire fw_wr_zero = (fw_wr_out_q == {CNT_W{1'b0}});
  wire fw_rd_zero = (fw_rd_out_q == {CNT_W{1'b0}});
  wire fw_atr_zero = (fw_atr_out_q == {CNT_W{1'b0}});
  wire fw_w_alw_zero = (fw_w_alw_q == {CNT_W{1'b0}});
  wire fw_aw_hold = fw_dw_w_pend_q || fw_dw_b_pend_q || fw_dw_r_pend_q;

  // go: registered conditions only (no denial being served, room in the counters, no table
  // load in this cycle).
  wire fw_aw_go = !fw_aw_hold && (fw_wr_out_q != CNT_MAX) && (fw_atr_out_q != CNT_MAX) &&
      (fw_w_alw_q != CNT_MAX) && !fw_cmt_q;
  wire fw_ar_go = !fw_dr_pend_q && (fw_rd_out_q != CNT_MAX) && !fw_cmt_q;

  assign s_aw_ready_o = m_aw_ready_i && fw_aw_go;
  assign m_aw_valid_o = s_aw_valid_i && fw_aw_allow && fw_aw_go;
  assign m_aw_id_o = s_aw_id_i;
  assign m_aw_payload_o = s_aw_payload_i;
  assign s_ar_ready_o = m_ar_ready_i && fw_ar_go;
  assign m_ar_valid_o = s_ar_valid_i && fw_ar_allow && fw_ar_go;
  assign m_ar_id_o = s_ar_id_i;
  assign m_ar_payload_o = s_ar_payload_i;

  assign fw_aw_wait = s_aw_valid_i && !s_aw_ready_o;
  assign fw_ar_wait = s_ar_valid_i && !s_ar_ready_o;

  wire fw_aw_hs = s_aw_valid_i && s_aw_ready_o;
  wire fw_aw_fwd = fw_aw_hs && fw_aw_allow;
  wire fw_aw_deny = fw_aw_hs && !fw_aw_allow;
  wire fw_ar_hs = s_ar_valid_i && s_ar_ready_o;
  wire fw_ar_fwd = fw_ar_hs && fw_ar_allow;
  wire fw_ar_deny = fw_ar_hs && !fw_ar_allow;

  // W: beats belong to the denied write once every forwarded AW has had its WLAST (the denied
  // AW is the youngest one taken: the channel is held after it).
  wire fw_w_drain = fw_w_alw_zero && fw_dw_w_pend_q;
  wire fw_w_hs = s_w_valid_i && s_w_ready_o;
  wire fw_w_last = s_w_payload_i[HK_W_LAST_LSB];

  assign s_w_ready_o   = fw_w_drain ? 1'b1 : m_w_ready_i;
  assign m_w_valid_o   = s_w_valid_i && !fw_w_drain;
  assign m_w_payload_o = s_w_payload_i;

  // Response side (hk_fw_resp below).
  wire fw_b_req = fw_dw_b_pend_q && !fw_dw_w_pend_q && fw_wr_zero;
  wire fw_r_ar_req = fw_dr_pend_q && fw_rd_zero;
  wire fw_r_aw_req = fw_dw_r_pend_q && !fw_dw_w_pend_q && fw_atr_zero;
  wire fw_b_done;
  wire fw_r_ar_done;
  wire fw_r_aw_done;
  wire fw_m_b_hs = m_b_valid_i && m_b_ready_o;
  wire fw_m_r_last_hs = m_r_valid_i && m_r_ready_o && m_r_payload_i[HK_R_LAST_LSB];

  // Counters: a response without a request in flight (a fault below) does not wrap them.
  always @(*) begin
    fw_wr_out_d = fw_wr_out_q;
    if (fw_aw_fwd && !(fw_m_b_hs && !fw_wr_zero)) begin
      fw_wr_out_d = fw_wr_out_q + CNT_ONE;
    end else if (!fw_aw_fwd && fw_m_b_hs && !fw_wr_zero) begin
      fw_wr_out_d = fw_wr_out_q - CNT_ONE;
    end
  end

  wire fw_rd_dec = fw_m_r_last_hs && !m_r_id_i[FID_TBIT] && !fw_rd_zero;

  always @(*) begin
    fw_rd_out_d = fw_rd_out_q;
    if (fw_ar_fwd && !fw_rd_dec) begin
      fw_rd_out_d = fw_rd_out_q + CNT_ONE;
    end else if (!fw_ar_fwd && fw_rd_dec) begin
      fw_rd_out_d = fw_rd_out_q - CNT_ONE;
    end
  end

  wire fw_atr_inc = fw_aw_fwd && fw_aw_rdata;
  wire fw_atr_dec = fw_m_r_last_hs && m_r_id_i[FID_TBIT] && !fw_atr_zero;

  always @(*) begin
    fw_atr_out_d = fw_atr_out_q;
    if (fw_atr_inc && !fw_atr_dec) begin
      fw_atr_out_d = fw_atr_out_q + CNT_ONE;
    end else if (!fw_atr_inc && fw_atr_dec) begin
      fw_atr_out_d = fw_atr_out_q - CNT_ONE;
    end
  end

  wire fw_w_alw_dec = fw_w_hs && fw_w_last && !fw_w_drain && !fw_w_alw_zero;

  always @(*) begin
    fw_w_alw_d = fw_w_alw_q;
    if (fw_aw_fwd && !fw_w_alw_dec) begin
      fw_w_alw_d = fw_w_alw_q + CNT_ONE;
    end else if (!fw_aw_fwd && fw_w_alw_dec) begin
      fw_w_alw_d = fw_w_alw_q - CNT_ONE;
    end
  end

  // Denial flags: set at the denied handshake, cleared by the last step of each response.
  always @(*) begin
    fw_dw_w_pend_d = fw_dw_w_pend_q;
    fw_dw_b_pend_d = fw_dw_b_pend_q;
    fw_dw_r_pend_d = fw_dw_r_pend_q;
    if (fw_aw_deny) begin
      fw_dw_w_pend_d = 1'b1;
      fw_dw_b_pend_d = 1'b1;
      fw_dw_r_pend_d = fw_aw_rdata;
    end else begin
      if (fw_w_hs && fw_w_last && fw_w_drain) begin
        fw_dw_w_pend_d = 1'b0;
      end
      if (fw_b_done) begin
        fw_dw_b_pend_d = 1'b0;
      end
      if (fw_r_aw_done) begin
        fw_dw_r_pend_d = 1'b0;
      end
    end
  end

  always @(*) begin
    fw_dr_pend_d = fw_dr_pend_q;
    if (fw_ar_deny) begin
      fw_dr_pend_d = 1'b1;
    end else if (fw_r_ar_done) begin
      fw_dr_pend_d = 1'b0;
    end
  end

  // The denied requests' IDs and R lengths: AtomicLoad and AtomicSwap return AWLEN+1 beats,
  // AtomicCompare (AWLEN+1)/2, at least one (AWLEN >> 1 as a length).
  wire [HK_LEN_W-1:0] fw_aw_len = s_aw_payload_i[HK_AX_LEN_LSB+:HK_LEN_W];

  always @(posedge clk_i) begin
    if (fw_aw_deny) begin
      fw_dw_fid_q  <= s_aw_id_i;
      fw_dw_rlen_q <= (fw_aw_atop == HK_ATOP_COMPARE) ? (fw_aw_len >> 1) : fw_aw_len;
    end
  end

  always @(posedge clk_i) begin
    if (fw_ar_deny) begin
      fw_dr_fid_q <= s_ar_id_i;
      fw_dr_len_q <= s_ar_payload_i[HK_AX_LEN_LSB+:HK_LEN_W];
    end
  end

  hk_fw_resp #(
      .FID_W (FID_W),
      .DATA_W(DATA_W)
  ) u_resp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .b_req_i      (fw_b_req),
      .b_fid_i      (fw_dw_fid_q),
      .b_done_o     (fw_b_done),
      .r_ar_req_i   (fw_r_ar_req),
      .r_ar_fid_i   (fw_dr_fid_q),
      .r_ar_len_i   (fw_dr_len_q),
      .r_ar_done_o  (fw_r_ar_done),
      .r_aw_req_i   (fw_r_aw_req),
      .r_aw_fid_i   (fw_dw_fid_q),
      .r_aw_len_i   (fw_dw_rlen_q),
      .r_aw_done_o  (fw_r_aw_done),
      .s_b_valid_o  (s_b_valid_o),
      .s_b_ready_i  (s_b_ready_i),
      .s_b_id_o     (s_b_id_o),
      .s_b_resp_o   (s_b_resp_o),
      .s_r_valid_o  (s_r_valid_o),
      .s_r_ready_i  (s_r_ready_i),
      .s_r_id_o     (s_r_id_o),
      .s_r_payload_o(s_r_payload_o),
      .m_b_valid_i  (m_b_valid_i),
      .m_b_ready_o  (m_b_ready_o),
      .m_b_id_i     (m_b_id_i),
      .m_b_resp_i   (m_b_resp_i),
      .m_r_valid_i  (m_r_valid_i),
      .m_r_ready_o  (m_r_ready_o),
      .m_r_id_i     (m_r_id_i),
      .m_r_payload_i(m_r_payload_i)
  );

  // ---------------------------------------------------------------------------------------
  // Fault records: d1 registers the denied request and its deny vector, d2 the record with
  // the cause and the lowest denying region (a priority encoder on the registered vector).
  // ---------------------------------------------------------------------------------------
  reg fw_aw_v_d1_q;
  reg fw_ar_v_d1_q;
  reg fw_aw_v_d2_q;
  reg fw_ar_v_d2_q;
  reg [HK_FLT_SRC_W-1:0] fw_aw_rec_d1_q;
  reg [HK_FLT_SRC_W-1:0] fw_ar_rec_d1_q;
  reg [FW_REGIONS-1:0] fw_aw_dvec_d1_q;
  reg [FW_REGIONS-1:0] fw_ar_dvec_d1_q;
  reg [HK_FLT_SRC_W-1:0] fw_aw_rec_d2_q;
  reg [HK_FLT_SRC_W-1:0] fw_ar_rec_d2_q;
  reg [HK_FLT_SRC_W-1:0] fw_aw_rec_s0;
  reg [HK_FLT_SRC_W-1:0] fw_ar_rec_s0;

  // Request fields of a record; the cause and region are filled in d2.
  always @(*) begin
    fw_aw_rec_s0 = {HK_FLT_SRC_W{1'b0}};
    fw_aw_rec_s0[HK_FLT_ADDR_LSB+:ADDR_W] = fw_aw_addr;
    fw_aw_rec_s0[HK_FLT_LEN_LSB+:HK_LEN_W] = fw_aw_len;
    fw_aw_rec_s0[HK_FLT_SIZE_LSB+:HK_SIZE_W] = s_aw_payload_i[HK_AX_SIZE_LSB+:HK_SIZE_W];
    fw_aw_rec_s0[HK_FLT_PROT_LSB+:HK_PROT_W] = s_aw_payload_i[HK_AX_PROT_LSB+:HK_PROT_W];
    fw_aw_rec_s0[HK_FLT_MID_LSB+:MGR_ID_W] = s_aw_payload_i[HK_AX_MID_LSB+:MGR_ID_W];
    fw_aw_rec_s0[HK_FLT_MGR_LSB+:MGR_IDX_W] = s_aw_id_i[FID_MGR_LSB+:MGR_IDX_W];
  end

  always @(*) begin
    fw_ar_rec_s0 = {HK_FLT_SRC_W{1'b0}};
    fw_ar_rec_s0[HK_FLT_ADDR_LSB+:ADDR_W] = fw_ar_addr;
    fw_ar_rec_s0[HK_FLT_LEN_LSB+:HK_LEN_W] = s_ar_payload_i[HK_AX_LEN_LSB+:HK_LEN_W];
    fw_ar_rec_s0[HK_FLT_SIZE_LSB+:HK_SIZE_W] = s_ar_payload_i[HK_AX_SIZE_LSB+:HK_SIZE_W];
    fw_ar_rec_s0[HK_FLT_PROT_LSB+:HK_PROT_W] = s_ar_payload_i[HK_AX_PROT_LSB+:HK_PROT_W];
    fw_ar_rec_s0[HK_FLT_MID_LSB+:MGR_ID_W] = s_ar_payload_i[HK_AX_MID_LSB+:MGR_ID_W];
    fw_ar_rec_s0[HK_FLT_MGR_LSB+:MGR_IDX_W] = s_ar_id_i[FID_MGR_LSB+:MGR_IDX_W];
  end

  always @(posedge clk_i) begin
    if (fw_aw_deny) begin
      fw_aw_rec_d1_q  <= fw_aw_rec_s0;
      fw_aw_dvec_d1_q <= fw_aw_deny_vec;
    end
    if (fw_ar_deny) begin
      fw_ar_rec_d1_q  <= fw_ar_rec_s0;
      fw_ar_dvec_d1_q <= fw_ar_deny_vec;
    end
  end

  // Cause and lowest denying region of a registered deny vector.
  function [HK_FLT_CAUSE_W+HK_FLT_IDX_W-1:0] fw_cause;
    input [FW_REGIONS-1:0] dvec;
    integer r;
    reg found;
    reg [HK_FLT_IDX_W-1:0] idx;
    begin
      found = 1'b0;
      idx   = {HK_FLT_IDX_W{1'b0}};
      for (r = FW_REGIONS - 1; r >= 0; r = r - 1) begin
        if (dvec[r]) begin
          found = 1'b1;
          idx   = r[HK_FLT_IDX_W-1:0];
        end
      end
      fw_cause = {idx, found ? HK_FLT_CAUSE_FW_REGION : HK_FLT_CAUSE_FW_NONE};
    end
  endfunction

  wire [HK_FLT_CAUSE_W+HK_FLT_IDX_W-1:0] fw_aw_cause_d1 = fw_cause(fw_aw_dvec_d1_q);
  wire [HK_FLT_CAUSE_W+HK_FLT_IDX_W-1:0] fw_ar_cause_d1 = fw_cause(fw_ar_dvec_d1_q);

  always @(posedge clk_i) begin
    if (fw_aw_v_d1_q) begin
      fw_aw_rec_d2_q <= fw_aw_rec_d1_q;
      fw_aw_rec_d2_q[HK_FLT_CAUSE_LSB+:HK_FLT_CAUSE_W+HK_FLT_IDX_W] <= fw_aw_cause_d1;
    end
    if (fw_ar_v_d1_q) begin
      fw_ar_rec_d2_q <= fw_ar_rec_d1_q;
      fw_ar_rec_d2_q[HK_FLT_CAUSE_LSB+:HK_FLT_CAUSE_W+HK_FLT_IDX_W] <= fw_ar_cause_d1;
    end
  end

  assign flt_aw_valid_o = fw_aw_v_d2_q;
  assign flt_aw_rec_o   = fw_aw_rec_d2_q;
  assign flt_ar_valid_o = fw_ar_v_d2_q;
  assign flt_ar_rec_o   = fw_ar_rec_d2_q;
  assign evt_aw_deny_o  = fw_aw_v_d2_q;
  assign evt_ar_deny_o  = fw_ar_v_d2_q;
  assign evt_aw_drain_o = fw_aw_hold;
  assign evt_ar_drain_o = fw_dr_pend_q;

  // ---------------------------------------------------------------------------------------
  // Control registers.
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_wr_out_q    <= {CNT_W{1'b0}};
      fw_rd_out_q    <= {CNT_W{1'b0}};
      fw_atr_out_q   <= {CNT_W{1'b0}};
      fw_w_alw_q     <= {CNT_W{1'b0}};
      fw_dw_w_pend_q <= 1'b0;
      fw_dw_b_pend_q <= 1'b0;
      fw_dw_r_pend_q <= 1'b0;
      fw_dr_pend_q   <= 1'b0;
      fw_aw_v_d1_q   <= 1'b0;
      fw_ar_v_d1_q   <= 1'b0;
      fw_aw_v_d2_q   <= 1'b0;
      fw_ar_v_d2_q   <= 1'b0;
    end else begin
      fw_wr_out_q    <= fw_wr_out_d;
      fw_rd_out_q    <= fw_rd_out_d;
      fw_atr_out_q   <= fw_atr_out_d;
      fw_w_alw_q     <= fw_w_alw_d;
      fw_dw_w_pend_q <= fw_dw_w_pend_d;
      fw_dw_b_pend_q <= fw_dw_b_pend_d;
      fw_dw_r_pend_q <= fw_dw_r_pend_d;
      fw_dr_pend_q   <= fw_dr_pend_d;
      fw_aw_v_d1_q   <= fw_aw_deny;
      fw_ar_v_d1_q   <= fw_ar_deny;
      fw_aw_v_d2_q   <= fw_aw_v_d1_q;
      fw_ar_v_d2_q   <= fw_ar_v_d1_q;
    end
  end

endmodule

`default_nettype wire
