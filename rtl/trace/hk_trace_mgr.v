// hk_trace_mgr: the four trace event sources of manager MGR_IDX and their merge.
// Function: two request sources (hk_trace_src_req: AW, AR) and two response sources
// (hk_trace_src_rsp: B, RLAST), each with capture, filter and source queue; a round-robin
// arbiter (hk_rr_arb, order WR_REQ, RD_REQ, WR_RSP, RD_RSP) moves one queued packet per cycle,
// formatted as a 128-bit ring entry, into the manager's output slice (hk_reg_slice, full).
// Latency: the source's stages (3 cycles, responses LAT_DELAY more) to the queue head, one
// cycle through the output slice. Throughput: one packet per cycle.
// Handshakes: event inputs are one-cycle qualifiers; the output is a valid/ready stream from
// the slice's registers. drop_o: one bit per source, one-cycle pulses.
// Parameters: MGR_IDX 0..7, NUM_SUB 1..8, ADDR_W 1..40, MGR_ID_W 1..8, SRC_DEPTH >= 1,
// LAT_DELAY 0..3 (checked by hk_trace).
`default_nettype none

module hk_trace_mgr #(
    parameter integer MGR_IDX   = 0,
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
    time_i,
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
    req_aw_sub_i,
    req_aw_addr_i,
    req_aw_len_i,
    req_aw_size_i,
    req_aw_burst_i,
    req_aw_id_i,
    req_ar_valid_i,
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
    rsp_b_id_i,
    rsp_b_resp_i,
    rsp_r_valid_i,
    rsp_r_id_i,
    rsp_r_resp_i,
    // Latency unit
    lat_wr_valid_i,
    lat_wr_cycles_i,
    lat_rd_valid_i,
    lat_rd_cycles_i,
    // Packets towards the merge over the managers
    pkt_valid_o,
    pkt_ready_i,
    pkt_data_o,
    // Status
    drop_o,
    busy_o
);

  `include "hk_axi_defs.vh"
  `include "hk_trace.vh"

  localparam integer LAT_W = 16;
  localparam [HK_TRC_MGR_W-1:0] MGR_FIELD = MGR_IDX[HK_TRC_MGR_W-1:0];

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Time base and trace state
  input wire [31:0] time_i;  // top_time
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
  // Requests issued to the request crossbar (handshake qualifiers)
  input wire req_aw_valid_i;  // AW handshake at the crossbar input
  input wire [SUB_IDX_W-1:0] req_aw_sub_i;  // decoded subordinate
  input wire [ADDR_W-1:0] req_aw_addr_i;  // AWADDR
  input wire [HK_LEN_W-1:0] req_aw_len_i;  // AWLEN
  input wire [HK_SIZE_W-1:0] req_aw_size_i;  // AWSIZE
  input wire [HK_BURST_W-1:0] req_aw_burst_i;  // AWBURST
  input wire [MGR_ID_W-1:0] req_aw_id_i;  // manager ID
  input wire req_ar_valid_i;  // AR handshake at the crossbar input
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
  // Responses at the manager node's fabric-side AXI (handshake qualifiers)
  input wire rsp_b_valid_i;  // B handshake
  input wire [MGR_ID_W-1:0] rsp_b_id_i;  // BID
  input wire [HK_RESP_W-1:0] rsp_b_resp_i;  // BRESP
  input wire rsp_r_valid_i;  // R handshake with RLAST
  input wire [MGR_ID_W-1:0] rsp_r_id_i;  // RID
  input wire [HK_RESP_W-1:0] rsp_r_resp_i;  // RRESP of the last beat
  // Latency unit
  input wire lat_wr_valid_i;  // write latency pulse
  input wire [LAT_W-1:0] lat_wr_cycles_i;  // write latency
  input wire lat_rd_valid_i;  // read latency pulse
  input wire [LAT_W-1:0] lat_rd_cycles_i;  // read latency
  // Packets towards the merge over the managers
  output wire pkt_valid_o;  // a packet is ready
  input wire pkt_ready_i;  // the packet is taken
  output wire [HK_TRC_PKT_W-1:0] pkt_data_o;  // ring entry
  // Status
  output wire [HK_TRC_SRCS-1:0] drop_o;  // per source: an admitted event was dropped
  output wire busy_o;  // an admitted event is in this manager's sources or slice

  // ---------------------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------------------
  wire [HK_TRC_SRCS-1:0] tmg_q_valid;
  wire [HK_TRC_SRCS-1:0] tmg_q_ready;
  wire [HK_TRC_SRCS-1:0] tmg_busy;

  // Request queue heads (index 0: AW, 1: AR) and response queue heads (0: B, 1: R).
  wire [2*32-1:0] tmg_rq_time;
  wire [1:0] tmg_rq_derr;
  wire [2*SUB_IDX_W-1:0] tmg_rq_sub;
  wire [2*ADDR_W-1:0] tmg_rq_addr;
  wire [2*HK_LEN_W-1:0] tmg_rq_len;
  wire [2*HK_SIZE_W-1:0] tmg_rq_size;
  wire [2*HK_BURST_W-1:0] tmg_rq_burst;
  wire [2*MGR_ID_W-1:0] tmg_rq_id;
  wire [2*32-1:0] tmg_rs_time;
  wire [2*MGR_ID_W-1:0] tmg_rs_id;
  wire [2*HK_RESP_W-1:0] tmg_rs_resp;
  wire [1:0] tmg_rs_lat_valid;
  wire [2*LAT_W-1:0] tmg_rs_lat;

  hk_trace_src_req #(
      .NUM_SUB  (NUM_SUB),
      .SUB_IDX_W(SUB_IDX_W),
      .ADDR_W   (ADDR_W),
      .MGR_ID_W (MGR_ID_W),
      .DEPTH    (SRC_DEPTH)
  ) u_src_wr_req (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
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
      .req_valid_i   (req_aw_valid_i),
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
      .q_time_o      (tmg_rq_time[0+:32]),
      .q_derr_o      (tmg_rq_derr[0]),
      .q_sub_o       (tmg_rq_sub[0+:SUB_IDX_W]),
      .q_addr_o      (tmg_rq_addr[0+:ADDR_W]),
      .q_len_o       (tmg_rq_len[0+:HK_LEN_W]),
      .q_size_o      (tmg_rq_size[0+:HK_SIZE_W]),
      .q_burst_o     (tmg_rq_burst[0+:HK_BURST_W]),
      .q_id_o        (tmg_rq_id[0+:MGR_ID_W]),
      .drop_o        (drop_o[HK_TRC_SRC_WR_REQ]),
      .busy_o        (tmg_busy[HK_TRC_SRC_WR_REQ])
  );

  hk_trace_src_req #(
      .NUM_SUB  (NUM_SUB),
      .SUB_IDX_W(SUB_IDX_W),
      .ADDR_W   (ADDR_W),
      .MGR_ID_W (MGR_ID_W),
      .DEPTH    (SRC_DEPTH)
  ) u_src_rd_req (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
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
      .req_valid_i   (req_ar_valid_i),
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
      .q_time_o      (tmg_rq_time[32+:32]),
      .q_derr_o      (tmg_rq_derr[1]),
      .q_sub_o       (tmg_rq_sub[SUB_IDX_W+:SUB_IDX_W]),
      .q_addr_o      (tmg_rq_addr[ADDR_W+:ADDR_W]),
      .q_len_o       (tmg_rq_len[HK_LEN_W+:HK_LEN_W]),
      .q_size_o      (tmg_rq_size[HK_SIZE_W+:HK_SIZE_W]),
      .q_burst_o     (tmg_rq_burst[HK_BURST_W+:HK_BURST_W]),
      .q_id_o        (tmg_rq_id[MGR_ID_W+:MGR_ID_W]),
      .drop_o        (drop_o[HK_TRC_SRC_RD_REQ]),
      .busy_o        (tmg_busy[HK_TRC_SRC_RD_REQ])
  );

  hk_trace_src_rsp #(
      .MGR_ID_W (MGR_ID_W),
      .DEPTH    (SRC_DEPTH),
      .LAT_DELAY(LAT_DELAY)
  ) u_src_wr_rsp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .active_i      (active_i),
      .cfg_cls_en_i  (cfg_fctrl_i[HK_TRC_FC_RSP_EN_BIT]),
      .cfg_dir_en_i  (cfg_fctrl_i[HK_TRC_FC_WR_EN_BIT]),
      .cfg_mgr_en_i  (cfg_mgr_en_i),
      .cfg_id_match_i(cfg_id_match_i),
      .cfg_id_mask_i (cfg_id_mask_i),
      .cfg_err_only_i(cfg_fctrl_i[HK_TRC_FC_ERR_ONLY_BIT]),
      .rsp_valid_i   (rsp_b_valid_i),
      .rsp_id_i      (rsp_b_id_i),
      .rsp_resp_i    (rsp_b_resp_i),
      .lat_valid_i   (lat_wr_valid_i),
      .lat_cycles_i  (lat_wr_cycles_i),
      .q_valid_o     (tmg_q_valid[HK_TRC_SRC_WR_RSP]),
      .q_ready_i     (tmg_q_ready[HK_TRC_SRC_WR_RSP]),
      .q_time_o      (tmg_rs_time[0+:32]),
      .q_id_o        (tmg_rs_id[0+:MGR_ID_W]),
      .q_resp_o      (tmg_rs_resp[0+:HK_RESP_W]),
      .q_lat_valid_o (tmg_rs_lat_valid[0]),
      .q_lat_o       (tmg_rs_lat[0+:LAT_W]),
      .drop_o        (drop_o[HK_TRC_SRC_WR_RSP]),
      .busy_o        (tmg_busy[HK_TRC_SRC_WR_RSP])
  );

  hk_trace_src_rsp #(
      .MGR_ID_W (MGR_ID_W),
      .DEPTH    (SRC_DEPTH),
      .LAT_DELAY(LAT_DELAY)
  ) u_src_rd_rsp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .active_i      (active_i),
      .cfg_cls_en_i  (cfg_fctrl_i[HK_TRC_FC_RSP_EN_BIT]),
      .cfg_dir_en_i  (cfg_fctrl_i[HK_TRC_FC_RD_EN_BIT]),
      .cfg_mgr_en_i  (cfg_mgr_en_i),
      .cfg_id_match_i(cfg_id_match_i),
      .cfg_id_mask_i (cfg_id_mask_i),
      .cfg_err_only_i(cfg_fctrl_i[HK_TRC_FC_ERR_ONLY_BIT]),
      .rsp_valid_i   (rsp_r_valid_i),
      .rsp_id_i      (rsp_r_id_i),
      .rsp_resp_i    (rsp_r_resp_i),
      .lat_valid_i   (lat_rd_valid_i),
      .lat_cycles_i  (lat_rd_cycles_i),
      .q_valid_o     (tmg_q_valid[HK_TRC_SRC_RD_RSP]),
      .q_ready_i     (tmg_q_ready[HK_TRC_SRC_RD_RSP]),
      .q_time_o      (tmg_rs_time[32+:32]),
      .q_id_o        (tmg_rs_id[MGR_ID_W+:MGR_ID_W]),
      .q_resp_o      (tmg_rs_resp[HK_RESP_W+:HK_RESP_W]),
      .q_lat_valid_o (tmg_rs_lat_valid[1]),
      .q_lat_o       (tmg_rs_lat[LAT_W+:LAT_W]),
      .drop_o        (drop_o[HK_TRC_SRC_RD_RSP]),
      .busy_o        (tmg_busy[HK_TRC_SRC_RD_RSP])
  );

  // ---------------------------------------------------------------------------------------
  // Packet format of each queue head (trace unit page, "Packet format"); unused fields 0.
  // ---------------------------------------------------------------------------------------
  reg [HK_TRC_PKT_W-1:0] tmg_fmt[0:HK_TRC_SRCS-1];

  always @(*) begin : p_format
    integer k;
    for (k = 0; k < 2; k = k + 1) begin
      // Requests: k = 0 write (source WR_REQ), k = 1 read (source RD_REQ).
      tmg_fmt[k] = {HK_TRC_PKT_W{1'b0}};
      tmg_fmt[k][HK_TRC_TIME_LSB+:HK_TRC_TIME_W] = tmg_rq_time[k*32+:32];
      tmg_fmt[k][HK_TRC_TYPE_LSB+:HK_TRC_TYPE_W] =
          (k == 0) ? HK_TRC_TYPE_WR_REQ : HK_TRC_TYPE_RD_REQ;
      tmg_fmt[k][HK_TRC_DERR_BIT] = tmg_rq_derr[k];
      tmg_fmt[k][HK_TRC_MGR_LSB+:HK_TRC_MGR_W] = MGR_FIELD;
      tmg_fmt[k][HK_TRC_SUB_LSB+:SUB_IDX_W] = tmg_rq_sub[k*SUB_IDX_W+:SUB_IDX_W];
      tmg_fmt[k][HK_TRC_BURST_LSB+:HK_BURST_W] = tmg_rq_burst[k*HK_BURST_W+:HK_BURST_W];
      tmg_fmt[k][HK_TRC_ID_LSB+:MGR_ID_W] = tmg_rq_id[k*MGR_ID_W+:MGR_ID_W];
      tmg_fmt[k][HK_TRC_LEN_LSB+:HK_LEN_W] = tmg_rq_len[k*HK_LEN_W+:HK_LEN_W];
      tmg_fmt[k][HK_TRC_ADDR_LSB+:ADDR_W] = tmg_rq_addr[k*ADDR_W+:ADDR_W];
      tmg_fmt[k][HK_TRC_SIZE_LSB+:HK_SIZE_W] = tmg_rq_size[k*HK_SIZE_W+:HK_SIZE_W];
      // Responses: k = 0 write (source WR_RSP), k = 1 read (source RD_RSP).
      tmg_fmt[k+2] = {HK_TRC_PKT_W{1'b0}};
      tmg_fmt[k+2][HK_TRC_TIME_LSB+:HK_TRC_TIME_W] = tmg_rs_time[k*32+:32];
      tmg_fmt[k+2][HK_TRC_TYPE_LSB+:HK_TRC_TYPE_W] =
          (k == 0) ? HK_TRC_TYPE_WR_RSP : HK_TRC_TYPE_RD_RSP;
      tmg_fmt[k+2][HK_TRC_MGR_LSB+:HK_TRC_MGR_W] = MGR_FIELD;
      tmg_fmt[k+2][HK_TRC_LATV_BIT] = tmg_rs_lat_valid[k];
      tmg_fmt[k+2][HK_TRC_RESP_LSB+:HK_RESP_W] = tmg_rs_resp[k*HK_RESP_W+:HK_RESP_W];
      tmg_fmt[k+2][HK_TRC_ID_LSB+:MGR_ID_W] = tmg_rs_id[k*MGR_ID_W+:MGR_ID_W];
      tmg_fmt[k+2][HK_TRC_LAT_LSB+:HK_TRC_LAT_W] = tmg_rs_lat[k*LAT_W+:LAT_W];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Round-robin pick into the output slice. The queue heads are stable until popped, so the
  // arbiter's grant hold keeps the slice input stable.
  // ---------------------------------------------------------------------------------------
  wire [HK_TRC_SRCS-1:0] tmg_gnt;
  (* unused *)
  wire [1:0] tmg_gnt_idx_unused;  // the one-hot grant selects the packet
  wire tmg_gnt_valid;
  wire tmg_slice_ready;
  reg [HK_TRC_PKT_W-1:0] tmg_sel;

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
      .ack_i      (tmg_gnt_valid && tmg_slice_ready)
  );

  assign tmg_q_ready = tmg_gnt & {HK_TRC_SRCS{tmg_slice_ready}};

  // AND-OR multiplexer on the one-hot grant.
  always @(*) begin : p_sel
    integer k;
    tmg_sel = {HK_TRC_PKT_W{1'b0}};
    for (k = 0; k < HK_TRC_SRCS; k = k + 1) begin
      tmg_sel = tmg_sel | (tmg_fmt[k] & {HK_TRC_PKT_W{tmg_gnt[k]}});
    end
  end

  hk_reg_slice #(
      .W   (HK_TRC_PKT_W),
      .MODE(HK_SLICE_FULL)
  ) u_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tmg_gnt_valid),
      .in_ready_o (tmg_slice_ready),
      .in_data_i  (tmg_sel),
      .out_valid_o(pkt_valid_o),
      .out_ready_i(pkt_ready_i),
      .out_data_o (pkt_data_o)
  );

  assign busy_o = (|tmg_busy) || pkt_valid_o;

endmodule

`default_nettype wire
