// hk_fw: address firewall of one subordinate port, first unit of hk_sub_node.
// Function: an input register per request channel (hk_reg_slice, full), the node's only AW/AR
// register above hk_sub_port; one checker per channel (hk_fw_check) judges the request at the
// register output against the active table (regions of 4 KB pages, per-manager read/write
// masks, AxPROT admission, default action; most restrictive wins; a 4 KB-crossing burst is
// denied). Allowed requests pass to m_; a denied one leaves the register, is never forwarded,
// and is answered here with DECERR (hk_fw_resp): a write after its W beats are drained, a read
// with AxLEN+1 beats, an atomic with data also its R beats, each once its manager's older
// transactions below have responded (per-manager counts). A denial holds only its manager:
// hold_*_o[m] (registered) keeps this subordinate's arbiter from granting m while a denial of
// m is in service; a request of m granted before the hold rose waits at the register output.
// Commit: the cycle after commit_req_i rises judges no request, loads cfg_i and pulses
// commit_ack_o; a request already presented at m_ keeps its verdict.
// Latency: one cycle on AW and AR (the input register); W, B, R zero; fault events two cycles
// after the denied request's judgment.
// Handshakes: valid/ready streams; s_aw_ready_o / s_ar_ready_o are the registers' own; m_
// valids are held until taken; W passes only after its AW was forwarded.
// Parameters: FID_W = MGR_IDX_W + 1 + RID_W; NUM_MGR 1..9; MGR_ID_W 1..16; ADDR_W 16..44;
// DATA_W a power of two 32..1024; USER_W 1..64; FW_REGIONS a power of two 2..16; MGR_OUT_MAX >= 1;
// W_DEPTH >= 1; RESET_ALLOW 0 or 1.
`default_nettype none

module hk_fw #(
    parameter integer FID_W       = 4,
    parameter integer MGR_IDX_W   = 1,
    parameter integer RID_W       = 2,
    parameter integer NUM_MGR     = 2,
    parameter integer MGR_ID_W    = 4,
    parameter integer ADDR_W      = 32,
    parameter integer DATA_W      = 64,
    parameter integer USER_W      = 2,
    parameter integer FW_REGIONS  = 4,
    parameter integer MGR_OUT_MAX = 4,
    parameter integer W_DEPTH     = 4,
    parameter integer RESET_ALLOW = 1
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
    evt_ar_drain_o,
    // Hold masks to this subordinate's arbiters
    hold_aw_o,
    hold_ar_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"
  `include "hk_fw.vh"

  // Derived widths. Values from legal parameters, so that an illegal one reaches its check.
  // Per-manager counts: an atomic with read data counts twice (its B and its RLAST).
  localparam integer CNT_W = $clog2(2 * ((MGR_OUT_MAX > 1) ? MGR_OUT_MAX : 1) + 1);
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_TWO = {{(CNT_W - 2) {1'b0}}, 2'b10};
  localparam integer FID_TBIT = RID_W;  // write-table bit of the fabric ID
  localparam integer FID_MGR_LSB = RID_W + 1;  // manager index field of the fabric ID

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
  // Hold masks
  output wire [NUM_MGR-1:0] hold_aw_o;  // bit m: grant no AW of fabric manager m (registered)
  output wire [NUM_MGR-1:0] hold_ar_o;  // bit m: grant no AR of fabric manager m (registered)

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
    if (MGR_OUT_MAX < 1) begin : g_err_out_max
      initial begin
        $display("ERROR: hk_fw: MGR_OUT_MAX = %0d must be >= 1", MGR_OUT_MAX);
        $finish;
      end
    end
    if (W_DEPTH < 1) begin : g_err_w_depth
      initial begin
        $display("ERROR: hk_fw: W_DEPTH = %0d must be >= 1", W_DEPTH);
        $finish;
      end
    end
    if ((RESET_ALLOW != 0) && (RESET_ALLOW != 1)) begin : g_err_reset_allow
      initial begin
        $display("ERROR: hk_fw: RESET_ALLOW = %0d must be 0 or 1", RESET_ALLOW);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Active table. The enables and the default action are reset (every region disabled, the
  // default action RESET_ALLOW); the other fields are loaded at a commit and unused while
  // disabled.
  // ---------------------------------------------------------------------------------------
  localparam integer FLD_W = HK_FW_ENT_W - 1;  // region fields other than the enable
  localparam integer ELSB = HK_FW_CFG_REGION_LSB;  // first region entry in the table
  localparam [0:0] DEF_RESET = (RESET_ALLOW != 0) ? 1'b1 : 1'b0;
  reg                        fw_def_q;
  reg [      FW_REGIONS-1:0] fw_en_q;
  reg [FW_REGIONS*FLD_W-1:0] fw_fld_q;
  reg [     HK_FW_CFG_W-1:0] fw_tbl;
  reg                        fw_cmt_q;  // commit point: the table is loaded at its end

  // The commit point is the cycle after the first cycle with commit_req_i high; in it no
  // request is judged (a request already presented at m_ keeps its verdict), so no verdict sees
  // the change. The flop cuts the load enable, which fans out to the whole table and to the
  // register block's status, from the register bus.
  assign commit_ack_o = fw_cmt_q;

  reg [FW_REGIONS-1:0] fw_en_d;

  always @(*) begin : p_tbl_en
    integer r;
    for (r = 0; r < FW_REGIONS; r = r + 1) begin
      fw_en_d[r] = fw_cmt_q ? cfg_i[ELSB+r*HK_FW_ENT_W+HK_FW_ENT_EN_BIT] : fw_en_q[r];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_cmt_q <= 1'b0;
      fw_def_q <= DEF_RESET;
      fw_en_q  <= {FW_REGIONS{1'b0}};
    end else begin
      fw_cmt_q <= commit_req_i && !fw_cmt_q;
      fw_en_q  <= fw_en_d;
      if (fw_cmt_q) begin
        fw_def_q <= cfg_i[HK_FW_CFG_DEFAULT_BIT];
      end
    end
  end

  always @(posedge clk_i) begin : p_tbl_fld
    integer r;
    if (fw_cmt_q) begin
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
  // Input registers: the arbiter's grant ends here; the verdict is judged on their outputs.
  // ---------------------------------------------------------------------------------------
  wire               fw_aw_v;  // a request at the AW register's output
  wire               fw_aw_take;  // it leaves the register (forwarded or denied)
  wire [  FID_W-1:0] fw_aw_id;
  wire [HK_AX_W-1:0] fw_aw_pl;
  wire               fw_ar_v;
  wire               fw_ar_take;
  wire [  FID_W-1:0] fw_ar_id;
  wire [HK_AX_W-1:0] fw_ar_pl;

  hk_reg_slice #(
      .W   (FID_W + HK_AX_W),
      .MODE(HK_SLICE_FULL)
  ) u_aw_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_aw_valid_i),
      .in_ready_o (s_aw_ready_o),
      .in_data_i  ({s_aw_id_i, s_aw_payload_i}),
      .out_valid_o(fw_aw_v),
      .out_ready_i(fw_aw_take),
      .out_data_o ({fw_aw_id, fw_aw_pl})
  );

  hk_reg_slice #(
      .W   (FID_W + HK_AX_W),
      .MODE(HK_SLICE_FULL)
  ) u_ar_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_ar_valid_i),
      .in_ready_o (s_ar_ready_o),
      .in_data_i  ({s_ar_id_i, s_ar_payload_i}),
      .out_valid_o(fw_ar_v),
      .out_ready_i(fw_ar_take),
      .out_data_o ({fw_ar_id, fw_ar_pl})
  );

  // ---------------------------------------------------------------------------------------
  // Checkers and the 4 KB check, on the registers' outputs.
  // ---------------------------------------------------------------------------------------
  wire [    ADDR_W-1:0] fw_aw_addr = fw_aw_pl[HK_AX_ADDR_LSB+:ADDR_W];
  wire [ HK_ATOP_W-1:0] fw_aw_atop = fw_aw_pl[HK_AX_ATOP_LSB+:HK_ATOP_W];
  wire [  HK_LEN_W-1:0] fw_aw_len = fw_aw_pl[HK_AX_LEN_LSB+:HK_LEN_W];
  wire [ MGR_IDX_W-1:0] fw_aw_mgr = fw_aw_id[FID_MGR_LSB+:MGR_IDX_W];
  // An atomic that returns data (AtomicLoad, AtomicSwap, AtomicCompare) also reads.
  wire                  fw_aw_rdata = fw_aw_atop[HK_ATOP_W-1];
  wire [    ADDR_W-1:0] fw_ar_addr = fw_ar_pl[HK_AX_ADDR_LSB+:ADDR_W];
  wire [  HK_LEN_W-1:0] fw_ar_len = fw_ar_pl[HK_AX_LEN_LSB+:HK_LEN_W];
  wire [ MGR_IDX_W-1:0] fw_ar_mgr = fw_ar_id[FID_MGR_LSB+:MGR_IDX_W];
  wire                  fw_aw_tbl_allow;
  wire                  fw_ar_tbl_allow;
  wire [FW_REGIONS-1:0] fw_aw_dvec;
  wire [FW_REGIONS-1:0] fw_ar_dvec;
  wire [FW_REGIONS-1:0] fw_aw_mfail;
  wire [FW_REGIONS-1:0] fw_ar_mfail;
  wire [FW_REGIONS-1:0] fw_aw_sfail;
  wire [FW_REGIONS-1:0] fw_ar_sfail;
  wire [FW_REGIONS-1:0] fw_aw_pfail;
  wire [FW_REGIONS-1:0] fw_ar_pfail;

  hk_fw_check #(
      .NUM_MGR   (NUM_MGR),
      .MGR_IDX_W (MGR_IDX_W),
      .ADDR_W    (ADDR_W),
      .MGR_ID_W  (MGR_ID_W),
      .FW_REGIONS(FW_REGIONS)
  ) u_aw_check (
      .table_i  (fw_tbl),
      .page_i   (fw_aw_addr[ADDR_W-1:HK_FW_PAGE_LSB]),
      .mgr_i    (fw_aw_mgr),
      .prot_i   (fw_aw_pl[HK_AX_PROT_LSB+:HK_PROT_W]),
      .need_rd_i(fw_aw_rdata),
      .need_wr_i(1'b1),
      .allow_o  (fw_aw_tbl_allow),
      .deny_o   (fw_aw_dvec),
      .mfail_o  (fw_aw_mfail),
      .sfail_o  (fw_aw_sfail),
      .pfail_o  (fw_aw_pfail)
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
      .mgr_i    (fw_ar_mgr),
      .prot_i   (fw_ar_pl[HK_AX_PROT_LSB+:HK_PROT_W]),
      .need_rd_i(1'b1),
      .need_wr_i(1'b0),
      .allow_o  (fw_ar_tbl_allow),
      .deny_o   (fw_ar_dvec),
      .mfail_o  (fw_ar_mfail),
      .sfail_o  (fw_ar_sfail),
      .pfail_o  (fw_ar_pfail)
  );

  // An INCR burst crosses a 4 KB boundary when its aligned start in the page plus its bytes
  // passes the page's end; WRAP and FIXED bursts stay inside their page.
  function fw_cross4k;
    input [11:0] addr;  // AxADDR[11:0]
    input [HK_LEN_W-1:0] len;
    input [HK_SIZE_W-1:0] size;
    input [HK_BURST_W-1:0] burst;
    reg [11:0] lo;
    reg [16:0] bytes;
    reg [16:0] last;
    begin
      lo = addr & ~((12'd1 << size) - 12'd1);
      bytes = ({9'd0, len} + 17'd1) << size;
      last = {5'd0, lo} + bytes;
      fw_cross4k = (burst == HK_BURST_INCR) && (last > 17'd4096);
    end
  endfunction

  wire fw_aw_cross = fw_cross4k(
      fw_aw_addr[11:0],
      fw_aw_len,
      fw_aw_pl[HK_AX_SIZE_LSB+:HK_SIZE_W],
      fw_aw_pl[HK_AX_BURST_LSB+:HK_BURST_W]
  );
  wire fw_ar_cross = fw_cross4k(
      fw_ar_addr[11:0],
      fw_ar_len,
      fw_ar_pl[HK_AX_SIZE_LSB+:HK_SIZE_W],
      fw_ar_pl[HK_AX_BURST_LSB+:HK_BURST_W]
  );
  wire fw_aw_allow = fw_aw_tbl_allow && !fw_aw_cross;
  wire fw_ar_allow = fw_ar_tbl_allow && !fw_ar_cross;

  // ---------------------------------------------------------------------------------------
  // Judgment. go: registered conditions only (not the commit point; on AW room in the
  // W-order FIFO). A request presented at m_ and not taken stays presented (presented flag),
  // whatever the table; a denied request leaves the register in its judgment cycle (its
  // manager has no other denial of this channel in service: a request waits for that).
  // ---------------------------------------------------------------------------------------
  wire fw_wq_room;
  reg fw_aw_pres_q;
  reg fw_ar_pres_q;
  wire fw_aw_go = !fw_cmt_q && fw_wq_room;
  wire fw_ar_go = !fw_cmt_q;
  // A request whose manager has a denial of this channel in service waits at the register
  // output (the hold keeps further requests of that manager away; only one granted in the
  // denial's judgment cycle can be here): it must not pass the denial's response.
  wire fw_aw_wait;
  wire fw_ar_wait;
  wire fw_aw_judge = fw_aw_v && !fw_aw_pres_q && fw_aw_go && !fw_aw_wait;
  wire fw_ar_judge = fw_ar_v && !fw_ar_pres_q && fw_ar_go && !fw_ar_wait;
  wire fw_aw_deny = fw_aw_judge && !fw_aw_allow;
  wire fw_ar_deny = fw_ar_judge && !fw_ar_allow;

  assign m_aw_valid_o = fw_aw_v && (fw_aw_pres_q || (fw_aw_judge && fw_aw_allow));
  assign m_aw_id_o = fw_aw_id;
  assign m_aw_payload_o = fw_aw_pl;
  assign m_ar_valid_o = fw_ar_v && (fw_ar_pres_q || (fw_ar_judge && fw_ar_allow));
  assign m_ar_id_o = fw_ar_id;
  assign m_ar_payload_o = fw_ar_pl;

  wire fw_aw_fwd = m_aw_valid_o && m_aw_ready_i;
  wire fw_ar_fwd = m_ar_valid_o && m_ar_ready_i;
  assign fw_aw_take = fw_aw_fwd || fw_aw_deny;
  assign fw_ar_take = fw_ar_fwd || fw_ar_deny;

  // ---------------------------------------------------------------------------------------
  // W order: one entry per AW that leaves the register (drain or pass, manager), in the
  // order of the W bursts at s_w. W passes only with its entry at the head, so never before
  // its AW was forwarded.
  // ---------------------------------------------------------------------------------------
  localparam integer WQ_W = 1 + MGR_IDX_W;
  localparam integer WQ_CNT_W = $clog2(W_DEPTH + 1);
  wire                 fw_wq_v;
  wire                 fw_wq_drain;
  wire [MGR_IDX_W-1:0] fw_wq_mgr;
  wire                 fw_wq_pop;
  // Fill level: not needed (room and head come from the flags).
  (* unused *)
  wire [ WQ_CNT_W-1:0] fw_unused_wq_count;

  hk_fifo_sync #(
      .W    (WQ_W),
      .DEPTH(W_DEPTH)
  ) u_w_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fw_aw_take),
      .in_ready_o (fw_wq_room),
      .in_data_i  ({fw_aw_deny, fw_aw_mgr}),
      .out_valid_o(fw_wq_v),
      .out_ready_i(fw_wq_pop),
      .out_data_o ({fw_wq_drain, fw_wq_mgr}),
      .count_o    (fw_unused_wq_count)
  );

  wire fw_w_last = s_w_payload_i[HK_W_LAST_LSB];
  assign s_w_ready_o   = fw_wq_v && (fw_wq_drain || m_w_ready_i);
  assign m_w_valid_o   = s_w_valid_i && fw_wq_v && !fw_wq_drain;
  assign m_w_payload_o = s_w_payload_i;
  assign fw_wq_pop     = s_w_valid_i && s_w_ready_o && fw_w_last;
  wire fw_w_drain_last = fw_wq_pop && fw_wq_drain;

  // ---------------------------------------------------------------------------------------
  // Per fabric manager: in-flight counts below, denial state, holds.
  // ---------------------------------------------------------------------------------------
  wire fw_m_b_hs = m_b_valid_i && m_b_ready_o;
  wire fw_m_r_last_hs = m_r_valid_i && m_r_ready_o && m_r_payload_i[HK_R_LAST_LSB];
  wire [MGR_IDX_W-1:0] fw_b_mgr = m_b_id_i[FID_MGR_LSB+:MGR_IDX_W];
  wire [MGR_IDX_W-1:0] fw_r_mgr = m_r_id_i[FID_MGR_LSB+:MGR_IDX_W];
  // The denied write's R beats: AtomicLoad and AtomicSwap AWLEN+1, AtomicCompare
  // max(1, (AWLEN+1)/2) (AWLEN >> 1 as a length).
  wire [HK_LEN_W-1:0] fw_aw_rlen = (fw_aw_atop == HK_ATOP_COMPARE) ? (fw_aw_len >> 1) : fw_aw_len;
  wire [NUM_MGR-1:0] fw_b_due;
  wire [NUM_MGR-1:0] fw_b_done;
  wire [2*NUM_MGR-1:0] fw_r_due;
  wire [2*NUM_MGR-1:0] fw_r_done;
  wire [NUM_MGR*RID_W-1:0] fw_b_rid;
  wire [2*NUM_MGR*RID_W-1:0] fw_r_rid;
  wire [2*NUM_MGR*HK_LEN_W-1:0] fw_r_len;
  wire [NUM_MGR-1:0] fw_aw_busy;  // a write denial of m is in service
  wire [NUM_MGR-1:0] fw_ar_busy;  // a read denial of m is in service

  genvar gm;
  generate
    for (gm = 0; gm < NUM_MGR; gm = gm + 1) begin : g_mgr
      wire is_aw = (fw_aw_mgr == gm);
      wire is_ar = (fw_ar_mgr == gm);
      wire is_b = (fw_b_mgr == gm);
      wire is_r = (fw_r_mgr == gm);
      // Writes of m forwarded and not responded: one per B, and one more per atomic with read
      // data until its RLAST (write-table bit 1).
      reg [CNT_W-1:0] wr_out_d;
      reg [CNT_W-1:0] wr_out_q;
      reg [CNT_W-1:0] rd_out_d;  // reads of m forwarded, RLAST not yet returned
      reg [CNT_W-1:0] rd_out_q;
      wire wr_zero = (wr_out_q == {CNT_W{1'b0}});
      wire rd_zero = (rd_out_q == {CNT_W{1'b0}});
      wire wr_inc = fw_aw_fwd && is_aw;
      wire wr_dec_b = fw_m_b_hs && is_b;
      wire wr_dec_r = fw_m_r_last_hs && is_r && m_r_id_i[FID_TBIT];
      wire rd_inc = fw_ar_fwd && is_ar;
      wire rd_dec = fw_m_r_last_hs && is_r && !m_r_id_i[FID_TBIT] && !rd_zero;
      // Denial state.
      reg dw_w_d;  // the denied write's W beats are still to be drained
      reg dw_w_q;
      reg dw_b_d;  // its B is still to be sent
      reg dw_b_q;
      reg dw_r_d;  // its R beats (atomic with data) are still to be sent
      reg dw_r_q;
      reg dr_d;  // the denied read's R beats are still to be sent
      reg dr_q;
      reg [RID_W-1:0] dw_rid_q;
      reg [HK_LEN_W-1:0] dw_rlen_q;
      reg [RID_W-1:0] dr_rid_q;
      reg [HK_LEN_W-1:0] dr_len_q;
      reg hold_aw_q;
      reg hold_ar_q;

      // A response without a transaction in flight (a fault below) does not wrap the count.
      always @(*) begin : p_wr_out
        reg [CNT_W-1:0] up;
        reg [CNT_W-1:0] down;
        up = wr_out_q;
        if (wr_inc) begin
          up = wr_out_q + (fw_aw_rdata ? CNT_TWO : CNT_ONE);
        end
        down = (wr_dec_b && wr_dec_r) ? CNT_TWO :
            ((wr_dec_b || wr_dec_r) ? CNT_ONE : {CNT_W{1'b0}});
        wr_out_d = (up >= down) ? (up - down) : {CNT_W{1'b0}};
      end

      always @(*) begin
        rd_out_d = rd_out_q;
        if (rd_inc && !rd_dec) begin
          rd_out_d = rd_out_q + CNT_ONE;
        end else if (!rd_inc && rd_dec) begin
          rd_out_d = rd_out_q - CNT_ONE;
        end
      end


      // Denial flags: set in the judgment cycle, cleared by the last step of each response.
      always @(*) begin
        dw_w_d = dw_w_q;
        dw_b_d = dw_b_q;
        dw_r_d = dw_r_q;
        if (fw_aw_deny && is_aw) begin
          dw_w_d = 1'b1;
          dw_b_d = 1'b1;
          dw_r_d = fw_aw_rdata;
        end else begin
          if (fw_w_drain_last && (fw_wq_mgr == gm)) begin
            dw_w_d = 1'b0;
          end
          if (fw_b_done[gm]) begin
            dw_b_d = 1'b0;
          end
          if (fw_r_done[2*gm+1]) begin
            dw_r_d = 1'b0;
          end
        end
      end

      always @(*) begin
        dr_d = dr_q;
        if (fw_ar_deny && is_ar) begin
          dr_d = 1'b1;
        end else if (fw_r_done[2*gm]) begin
          dr_d = 1'b0;
        end
      end

      always @(posedge clk_i) begin
        if (fw_aw_deny && is_aw) begin
          dw_rid_q  <= fw_aw_id[0+:RID_W];
          dw_rlen_q <= fw_aw_rlen;
        end
        if (fw_ar_deny && is_ar) begin
          dr_rid_q <= fw_ar_id[0+:RID_W];
          dr_len_q <= fw_ar_len;
        end
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wr_out_q  <= {CNT_W{1'b0}};
          rd_out_q  <= {CNT_W{1'b0}};
          dw_w_q    <= 1'b0;
          dw_b_q    <= 1'b0;
          dw_r_q    <= 1'b0;
          dr_q      <= 1'b0;
          hold_aw_q <= 1'b0;
          hold_ar_q <= 1'b0;
        end else begin
          wr_out_q  <= wr_out_d;
          rd_out_q  <= rd_out_d;
          dw_w_q    <= dw_w_d;
          dw_b_q    <= dw_b_d;
          dw_r_q    <= dw_r_d;
          dr_q      <= dr_d;
          hold_aw_q <= dw_w_d || dw_b_d || dw_r_d;
          hold_ar_q <= dr_d;
        end
      end

      // Responses are due once the older transactions of m below have responded.
      assign fw_b_due[gm] = dw_b_q && !dw_w_q && wr_zero;
      assign fw_r_due[2*gm] = dr_q && rd_zero;
      assign fw_r_due[2*gm+1] = dw_r_q && !dw_w_q && wr_zero;
      assign fw_b_rid[gm*RID_W+:RID_W] = dw_rid_q;
      assign fw_r_rid[2*gm*RID_W+:RID_W] = dr_rid_q;
      assign fw_r_rid[(2*gm+1)*RID_W+:RID_W] = dw_rid_q;
      assign fw_r_len[2*gm*HK_LEN_W+:HK_LEN_W] = dr_len_q;
      assign fw_r_len[(2*gm+1)*HK_LEN_W+:HK_LEN_W] = dw_rlen_q;
      assign fw_aw_busy[gm] = dw_w_q || dw_b_q || dw_r_q;
      assign fw_ar_busy[gm] = dr_q;
      assign hold_aw_o[gm] = hold_aw_q;
      assign hold_ar_o[gm] = hold_ar_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Presented flags.
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_aw_pres_q <= 1'b0;
      fw_ar_pres_q <= 1'b0;
    end else begin
      fw_aw_pres_q <= m_aw_valid_o && !m_aw_ready_i;
      fw_ar_pres_q <= m_ar_valid_o && !m_ar_ready_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Response merge.
  // ---------------------------------------------------------------------------------------
  hk_fw_resp #(
      .NUM_MGR  (NUM_MGR),
      .MGR_IDX_W(MGR_IDX_W),
      .RID_W    (RID_W),
      .FID_W    (FID_W),
      .DATA_W   (DATA_W)
  ) u_resp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .b_due_i      (fw_b_due),
      .b_rid_i      (fw_b_rid),
      .b_done_o     (fw_b_done),
      .r_due_i      (fw_r_due),
      .r_rid_i      (fw_r_rid),
      .r_len_i      (fw_r_len),
      .r_done_o     (fw_r_done),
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
  // Fault records (hk_fw_rec: two stages).
  // ---------------------------------------------------------------------------------------
  reg [HK_FLT_SRC_W-1:0] fw_aw_rec_s0;
  reg [HK_FLT_SRC_W-1:0] fw_ar_rec_s0;

  // Request fields of a record; the cause, region, failed permission and protocol fault are
  // filled in by hk_fw_rec.
  always @(*) begin
    fw_aw_rec_s0 = {HK_FLT_SRC_W{1'b0}};
    fw_aw_rec_s0[HK_FLT_ADDR_LSB+:ADDR_W] = fw_aw_addr;
    fw_aw_rec_s0[HK_FLT_LEN_LSB+:HK_LEN_W] = fw_aw_len;
    fw_aw_rec_s0[HK_FLT_SIZE_LSB+:HK_SIZE_W] = fw_aw_pl[HK_AX_SIZE_LSB+:HK_SIZE_W];
    fw_aw_rec_s0[HK_FLT_PROT_LSB+:HK_PROT_W] = fw_aw_pl[HK_AX_PROT_LSB+:HK_PROT_W];
    fw_aw_rec_s0[HK_FLT_MID_LSB+:MGR_ID_W] = fw_aw_pl[HK_AX_MID_LSB+:MGR_ID_W];
    fw_aw_rec_s0[HK_FLT_MGR_LSB+:MGR_IDX_W] = fw_aw_mgr;
    fw_aw_rec_s0[HK_FLT_LOCK_LSB+:HK_LOCK_W] = fw_aw_pl[HK_AX_LOCK_LSB+:HK_LOCK_W];
    fw_aw_rec_s0[HK_FLT_ATOP_LSB+:HK_ATOP_W] = fw_aw_atop;
  end

  always @(*) begin
    fw_ar_rec_s0 = {HK_FLT_SRC_W{1'b0}};
    fw_ar_rec_s0[HK_FLT_ADDR_LSB+:ADDR_W] = fw_ar_addr;
    fw_ar_rec_s0[HK_FLT_LEN_LSB+:HK_LEN_W] = fw_ar_len;
    fw_ar_rec_s0[HK_FLT_SIZE_LSB+:HK_SIZE_W] = fw_ar_pl[HK_AX_SIZE_LSB+:HK_SIZE_W];
    fw_ar_rec_s0[HK_FLT_PROT_LSB+:HK_PROT_W] = fw_ar_pl[HK_AX_PROT_LSB+:HK_PROT_W];
    fw_ar_rec_s0[HK_FLT_MID_LSB+:MGR_ID_W] = fw_ar_pl[HK_AX_MID_LSB+:MGR_ID_W];
    fw_ar_rec_s0[HK_FLT_MGR_LSB+:MGR_IDX_W] = fw_ar_mgr;
    fw_ar_rec_s0[HK_FLT_LOCK_LSB+:HK_LOCK_W] = fw_ar_pl[HK_AX_LOCK_LSB+:HK_LOCK_W];
  end

  hk_fw_rec #(
      .NUM_MGR   (NUM_MGR),
      .ADDR_W    (ADDR_W),
      .MGR_ID_W  (MGR_ID_W),
      .FW_REGIONS(FW_REGIONS)
  ) u_aw_rec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .deny_i (fw_aw_deny),
      .rec_i  (fw_aw_rec_s0),
      .cross_i(fw_aw_cross),
      .dvec_i (fw_aw_dvec),
      .mfail_i(fw_aw_mfail),
      .sfail_i(fw_aw_sfail),
      .pfail_i(fw_aw_pfail),
      .valid_o(flt_aw_valid_o),
      .rec_o  (flt_aw_rec_o)
  );

  hk_fw_rec #(
      .NUM_MGR   (NUM_MGR),
      .ADDR_W    (ADDR_W),
      .MGR_ID_W  (MGR_ID_W),
      .FW_REGIONS(FW_REGIONS)
  ) u_ar_rec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .deny_i (fw_ar_deny),
      .rec_i  (fw_ar_rec_s0),
      .cross_i(fw_ar_cross),
      .dvec_i (fw_ar_dvec),
      .mfail_i(fw_ar_mfail),
      .sfail_i(fw_ar_sfail),
      .pfail_i(fw_ar_pfail),
      .valid_o(flt_ar_valid_o),
      .rec_o  (flt_ar_rec_o)
  );

  assign evt_aw_deny_o = flt_aw_valid_o;
  assign evt_ar_deny_o = flt_ar_valid_o;
  assign fw_aw_wait = fw_aw_busy[fw_aw_mgr];
  assign fw_ar_wait = fw_ar_busy[fw_ar_mgr];
  assign evt_aw_drain_o = |fw_aw_busy;
  assign evt_ar_drain_o = |fw_ar_busy;

endmodule

`default_nettype wire
