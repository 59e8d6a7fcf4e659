// hk_trace_mgr: the four trace event sources of one manager and their merge.
// Function: two request sources (hk_trace_src_req: AW, AR) and two response sources
// (hk_trace_src_rsp: B, RLAST), each with the filter in its capture cycle, a capture register
// and a source queue; a round-robin arbiter (hk_rr_arb, order WR_REQ, RD_REQ, WR_RSP, RD_RSP)
// offers one queued record (hk_trace.vh; the packet is formed at the ring writer) to the merge
// over the managers.
// Latency: the source's stages (2 cycles, responses LAT_DELAY more) to the queue head; the
// record output is combinational from the queue heads (an AND-OR on the grant). Throughput:
// one record per cycle.
// Handshakes: the AW, AR, B and RLAST events are the observed channels' handshakes (valid
// AND ready, R with RLAST), formed here; the decode-error and latency inputs are one-cycle
// qualifiers. The output is a valid/ready stream whose valid and data hold until taken (the
// arbiter's grant hold on registered queue heads); rec_ready_i pops the granted queue.
// drop_o: one bit per source, one-cycle pulses.
// Parameters: NUM_SUB 1..8, SUB_IDX_W 1..3, ADDR_W 1..40, MGR_ID_W 1..8, SRC_DEPTH >= 1,
// LAT_DELAY 0..3 (checked by hk_trace).
`default_nettype none

module hk_trace_mgr #(
    parameter integer NUM_SUB   = 1,
    parameter integer SUB_IDX_W = 1,
    parameter integer ADDR_W    = 32,
    parameter integer MGR_ID_W  = 4,
    parameter integer SRC_DEPTH = 2,
    parameter integer LAT_DELAY = 0
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Time base and trace state
    time_lo_i,
    active_i,
    // Filter configuration
    cfg_fctrl_i,
    cfg_mgr_en_i,
    cfg_sub_mask_i,
    cfg_derr_en_i,
    cfg_id_match_i,
    cfg_id_mask_i,
    cfg_addr_lo_i,
    cfg_addr_hi_i,
    // Requests issued to the request crossbar
    req_aw_valid_i,
    req_aw_ready_i,
    req_aw_sub_i,
    req_aw_addr_i,
    req_aw_len_i,
    req_aw_size_i,
    req_aw_burst_i,
    req_aw_id_i,
    req_ar_valid_i,
    req_ar_ready_i,
    req_ar_sub_i,
    req_ar_addr_i,
    req_ar_len_i,
    req_ar_size_i,
    req_ar_burst_i,
    req_ar_id_i,
    // Decode-error requests
    derr_aw_valid_i,
    derr_aw_addr_i,
    derr_aw_id_i,
    derr_ar_valid_i,
    derr_ar_addr_i,
    derr_ar_id_i,
    // Responses at the manager node's fabric-side AXI
    rsp_b_valid_i,
    rsp_b_ready_i,
    rsp_b_id_i,
    rsp_b_resp_i,
    rsp_r_valid_i,
    rsp_r_ready_i,
    rsp_r_last_i,
    rsp_r_id_i,
    rsp_r_resp_i,
    // Latency unit
    lat_wr_valid_i,
    lat_wr_cycles_i,
    lat_rd_valid_i,
    lat_rd_cycles_i,
    // Records towards the merge over the managers
    rec_valid_o,
    rec_ready_i,
    rec_o,
    // Status
    drop_o,
    busy_o
);

  `include "hk_axi_defs.vh"
  `include "hk_trace.vh"

  localparam integer LAT_W = 16;

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Time base and trace state
  input wire [HK_TRC_TLO_W-1:0] time_lo_i;  // top_time, low bits (TLO)
  input wire active_i;  // the trace admits events in this cycle
  // Filter configuration
  input wire [HK_TRC_FC_W-1:0] cfg_fctrl_i;  // FILT_CTRL
  input wire cfg_mgr_en_i;  // FILT_MGR bit of this manager
  input wire [NUM_SUB-1:0] cfg_sub_mask_i;  // FILT_SUB subordinate bits
  input wire cfg_derr_en_i;  // FILT_SUB.DERR
  input wire [MGR_ID_W-1:0] cfg_id_match_i;  // FILT_ID.ID_MATCH
  input wire [MGR_ID_W-1:0] cfg_id_mask_i;  // FILT_ID.ID_MASK
  input wire [HK_TRC_ADDR_W-1:0] cfg_addr_lo_i;  // address window low bound
  input wire [HK_TRC_ADDR_W-1:0] cfg_addr_hi_i;  // address window high bound
  // Requests issued to the request crossbar (valid and ready of the observed channel)
  input wire req_aw_valid_i;  // AWVALID at the crossbar input
  input wire req_aw_ready_i;  // AWREADY at the crossbar input
  input wire [SUB_IDX_W-1:0] req_aw_sub_i;  // decoded subordinate
  input wire [ADDR_W-1:0] req_aw_addr_i;  // AWADDR
  input wire [HK_LEN_W-1:0] req_aw_len_i;  // AWLEN
  input wire [HK_SIZE_W-1:0] req_aw_size_i;  // AWSIZE
  input wire [HK_BURST_W-1:0] req_aw_burst_i;  // AWBURST
  input wire [MGR_ID_W-1:0] req_aw_id_i;  // manager ID
  input wire req_ar_valid_i;  // ARVALID at the crossbar input
  input wire req_ar_ready_i;  // ARREADY at the crossbar input
  input wire [SUB_IDX_W-1:0] req_ar_sub_i;  // decoded subordinate
  input wire [ADDR_W-1:0] req_ar_addr_i;  // ARADDR
  input wire [HK_LEN_W-1:0] req_ar_len_i;  // ARLEN
  input wire [HK_SIZE_W-1:0] req_ar_size_i;  // ARSIZE
  input wire [HK_BURST_W-1:0] req_ar_burst_i;  // ARBURST
  input wire [MGR_ID_W-1:0] req_ar_id_i;  // manager ID
  // Decode-error requests
  input wire derr_aw_valid_i;  // the error responder takes an AW
  input wire [ADDR_W-1:0] derr_aw_addr_i;  // AWADDR
  input wire [MGR_ID_W-1:0] derr_aw_id_i;  // manager ID
  input wire derr_ar_valid_i;  // the error responder takes an AR
  input wire [ADDR_W-1:0] derr_ar_addr_i;  // ARADDR
  input wire [MGR_ID_W-1:0] derr_ar_id_i;  // manager ID
  // Responses at the manager node's fabric-side AXI (valid, ready, RLAST of the channel)
  input wire rsp_b_valid_i;  // BVALID
  input wire rsp_b_ready_i;  // BREADY
  input wire [MGR_ID_W-1:0] rsp_b_id_i;  // BID
  input wire [HK_RESP_W-1:0] rsp_b_resp_i;  // BRESP
  input wire rsp_r_valid_i;  // RVALID
  input wire rsp_r_ready_i;  // RREADY
  input wire rsp_r_last_i;  // RLAST
  input wire [MGR_ID_W-1:0] rsp_r_id_i;  // RID
  input wire [HK_RESP_W-1:0] rsp_r_resp_i;  // RRESP of the last beat
  // Latency unit
  input wire lat_wr_valid_i;  // write latency pulse
  input wire [LAT_W-1:0] lat_wr_cycles_i;  // write latency
  input wire lat_rd_valid_i;  // read latency pulse
  input wire [LAT_W-1:0] lat_rd_cycles_i;  // read latency
  // Records towards the merge over the managers
  output wire rec_valid_o;  // a record is ready
  input wire rec_ready_i;  // the record is taken
  output wire [HK_TRC_REC_W-1:0] rec_o;  // the record (manager index added by the merge)
  // Status
  output wire [HK_TRC_SRCS-1:0] drop_o;  // per source: an admitted event was dropped
  output wire busy_o;  // an admitted event is in this manager's sources

  // ---------------------------------------------------------------------------------------
  // Events: the observed handshakes (R with RLAST only)
  // ---------------------------------------------------------------------------------------
  wire tmg_aw_hs;
  wire tmg_ar_hs;
  wire tmg_b_hs;
  wire tmg_rlast_hs;

  assign tmg_aw_hs    = req_aw_valid_i && req_aw_ready_i;
  assign tmg_ar_hs    = req_ar_valid_i && req_ar_ready_i;
  assign tmg_b_hs     = rsp_b_valid_i && rsp_b_ready_i;
  assign tmg_rlast_hs = rsp_r_valid_i && rsp_r_ready_i && rsp_r_last_i;

  // ---------------------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------------------
  wire [             HK_TRC_SRCS-1:0] tmg_q_valid;
  wire [             HK_TRC_SRCS-1:0] tmg_q_ready;
  wire [             HK_TRC_SRCS-1:0] tmg_busy;
  wire [HK_TRC_SRCS*HK_TRC_REC_W-1:0] tmg_q_rec;  // queue heads, source k at [k*REC_W +:]

  hk_trace_src_req #(
      .SRC      (HK_TRC_SRC_WR_REQ),
      .NUM_SUB  (NUM_SUB),
      .SUB_IDX_W(SUB_IDX_W),
      .ADDR_W   (ADDR_W),
      .MGR_ID_W (MGR_ID_W),
      .DEPTH    (SRC_DEPTH)
  ) u_src_wr_req (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_lo_i     (time_lo_i),
      .active_i      (active_i),
      .cfg_cls_en_i  (cfg_fctrl_i[HK_TRC_FC_REQ_EN_BIT]),
      .cfg_dir_en_i  (cfg_fctrl_i[HK_TRC_FC_WR_EN_BIT]),
      .cfg_mgr_en_i  (cfg_mgr_en_i),
      .cfg_sub_mask_i(cfg_sub_mask_i),
      .cfg_derr_en_i (cfg_derr_en_i),
      .cfg_id_match_i(cfg_id_match_i),
      .cfg_id_mask_i (cfg_id_mask_i),
      .cfg_addr_en_i (cfg_fctrl_i[HK_TRC_FC_ADDR_EN_BIT]),
      .cfg_addr_lo_i (cfg_addr_lo_i),
      .cfg_addr_hi_i (cfg_addr_hi_i),
      .req_valid_i   (tmg_aw_hs),
      .req_sub_i     (req_aw_sub_i),
      .req_addr_i    (req_aw_addr_i),
      .req_len_i     (req_aw_len_i),
      .req_size_i    (req_aw_size_i),
      .req_burst_i   (req_aw_burst_i),
      .req_id_i      (req_aw_id_i),
      .derr_valid_i  (derr_aw_valid_i),
      .derr_addr_i   (derr_aw_addr_i),
      .derr_id_i     (derr_aw_id_i),
      .q_valid_o     (tmg_q_valid[HK_TRC_SRC_WR_REQ]),
      .q_ready_i     (tmg_q_ready[HK_TRC_SRC_WR_REQ]),
      .q_rec_o       (tmg_q_rec[HK_TRC_SRC_WR_REQ*HK_TRC_REC_W+:HK_TRC_REC_W]),
      .drop_o        (drop_o[HK_TRC_SRC_WR_REQ]),
      .busy_o        (tmg_busy[HK_TRC_SRC_WR_REQ])
  );

  hk_trace_src_req #(
      .SRC      (HK_TRC_SRC_RD_REQ),
      .NUM_SUB  (NUM_SUB),
      .SUB_IDX_W(SUB_IDX_W),
      .ADDR_W   (ADDR_W),
      .MGR_ID_W (MGR_ID_W),
      .DEPTH    (SRC_DEPTH)
  ) u_src_rd_req (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_lo_i     (time_lo_i),
      .active_i      (active_i),
      .cfg_cls_en_i  (cfg_fctrl_i[HK_TRC_FC_REQ_EN_BIT]),
      .cfg_dir_en_i  (cfg_fctrl_i[HK_TRC_FC_RD_EN_BIT]),
      .cfg_mgr_en_i  (cfg_mgr_en_i),
      .cfg_sub_mask_i(cfg_sub_mask_i),
      .cfg_derr_en_i (cfg_derr_en_i),
      .cfg_id_match_i(cfg_id_match_i),
      .cfg_id_mask_i (cfg_id_mask_i),
      .cfg_addr_en_i (cfg_fctrl_i[HK_TRC_FC_ADDR_EN_BIT]),
      .cfg_addr_lo_i (cfg_addr_lo_i),
      .cfg_addr_hi_i (cfg_addr_hi_i),
      .req_valid_i   (tmg_ar_hs),
      .req_sub_i     (req_ar_sub_i),
      .req_addr_i    (req_ar_addr_i),
      .req_len_i     (req_ar_len_i),
      .req_size_i    (req_ar_size_i),
      .req_burst_i   (req_ar_burst_i),
      .req_id_i      (req_ar_id_i),
      .derr_valid_i  (derr_ar_valid_i),
      .derr_addr_i   (derr_ar_addr_i),
      .derr_id_i     (derr_ar_id_i),
      .q_valid_o     (tmg_q_valid[HK_TRC_SRC_RD_REQ]),
      .q_ready_i     (tmg_q_ready[HK_TRC_SRC_RD_REQ]),
      .q_rec_o       (tmg_q_rec[HK_TRC_SRC_RD_REQ*HK_TRC_REC_W+:HK_TRC_REC_W]),
      .drop_o        (drop_o[HK_TRC_SRC_RD_REQ]),
      .busy_o        (tmg_busy[HK_TRC_SRC_RD_REQ])
  );

  hk_trace_src_rsp #(
      .SRC      (HK_TRC_SRC_WR_RSP),
      .MGR_ID_W (MGR_ID_W),
      .DEPTH    (SRC_DEPTH),
      .LAT_DELAY(LAT_DELAY)
  ) u_src_wr_rsp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_lo_i     (time_lo_i),
      .active_i      (active_i),
      .cfg_cls_en_i  (cfg_fctrl_i[HK_TRC_FC_RSP_EN_BIT]),
      .cfg_dir_en_i  (cfg_fctrl_i[HK_TRC_FC_WR_EN_BIT]),
      .cfg_mgr_en_i  (cfg_mgr_en_i),
      .cfg_id_match_i(cfg_id_match_i),
      .cfg_id_mask_i (cfg_id_mask_i),
      .cfg_err_only_i(cfg_fctrl_i[HK_TRC_FC_ERR_ONLY_BIT]),
      .rsp_valid_i   (tmg_b_hs),
      .rsp_id_i      (rsp_b_id_i),
      .rsp_resp_i    (rsp_b_resp_i),
      .lat_valid_i   (lat_wr_valid_i),
      .lat_cycles_i  (lat_wr_cycles_i),
      .q_valid_o     (tmg_q_valid[HK_TRC_SRC_WR_RSP]),
      .q_ready_i     (tmg_q_ready[HK_TRC_SRC_WR_RSP]),
      .q_rec_o       (tmg_q_rec[HK_TRC_SRC_WR_RSP*HK_TRC_REC_W+:HK_TRC_REC_W]),
      .drop_o        (drop_o[HK_TRC_SRC_WR_RSP]),
      .busy_o        (tmg_busy[HK_TRC_SRC_WR_RSP])
  );

  hk_trace_src_rsp #(
      .SRC      (HK_TRC_SRC_RD_RSP),
      .MGR_ID_W (MGR_ID_W),
      .DEPTH    (SRC_DEPTH),
      .LAT_DELAY(LAT_DELAY)
  ) u_src_rd_rsp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_lo_i     (time_lo_i),
      .active_i      (active_i),
      .cfg_cls_en_i  (cfg_fctrl_i[HK_TRC_FC_RSP_EN_BIT]),
      .cfg_dir_en_i  (cfg_fctrl_i[HK_TRC_FC_RD_EN_BIT]),
      .cfg_mgr_en_i  (cfg_mgr_en_i),
      .cfg_id_match_i(cfg_id_match_i),
      .cfg_id_mask_i (cfg_id_mask_i),
      .cfg_err_only_i(cfg_fctrl_i[HK_TRC_FC_ERR_ONLY_BIT]),
      .rsp_valid_i   (tmg_rlast_hs),
      .rsp_id_i      (rsp_r_id_i),
      .rsp_resp_i    (rsp_r_resp_i),
      .lat_valid_i   (lat_rd_valid_i),
      .lat_cycles_i  (lat_rd_cycles_i),
      .q_valid_o     (tmg_q_valid[HK_TRC_SRC_RD_RSP]),
      .q_ready_i     (tmg_q_ready[HK_TRC_SRC_RD_RSP]),
      .q_rec_o       (tmg_q_rec[HK_TRC_SRC_RD_RSP*HK_TRC_REC_W+:HK_TRC_REC_W]),
      .drop_o        (drop_o[HK_TRC_SRC_RD_RSP]),
      .busy_o        (tmg_busy[HK_TRC_SRC_RD_RSP])
  );

  // ---------------------------------------------------------------------------------------
  // Round-robin pick towards the merge. The queue heads are stable until popped, so the
  // arbiter's grant hold keeps the offered record stable until it is taken.
  // ---------------------------------------------------------------------------------------
  wire [ HK_TRC_SRCS-1:0] tmg_gnt;
  (* unused *)
  wire [             1:0] tmg_gnt_idx_unused;  // the one-hot grant selects the record
  wire                    tmg_gnt_valid;
  reg  [HK_TRC_REC_W-1:0] tmg_sel;

  hk_rr_arb #(
      .N    (HK_TRC_SRCS),
      .IDX_W(2)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (tmg_q_valid),
      .gnt_o      (tmg_gnt),
      .gnt_idx_o  (tmg_gnt_idx_unused),
      .gnt_valid_o(tmg_gnt_valid),
      .ack_i      (tmg_gnt_valid && rec_ready_i)
  );

  assign tmg_q_ready = tmg_gnt & {HK_TRC_SRCS{rec_ready_i}};

  // AND-OR multiplexer on the one-hot grant.
  always @(*) begin : p_sel
    integer k;
    tmg_sel = {HK_TRC_REC_W{1'b0}};
    for (k = 0; k < HK_TRC_SRCS; k = k + 1) begin
      tmg_sel = tmg_sel | (tmg_q_rec[k*HK_TRC_REC_W+:HK_TRC_REC_W] & {HK_TRC_REC_W{tmg_gnt[k]}});
    end
  end

  assign rec_valid_o = tmg_gnt_valid;
  assign rec_o       = tmg_sel;
  assign busy_o      = |tmg_busy;

endmodule

`default_nettype wire
