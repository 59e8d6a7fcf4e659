// hk_mgr_node: fabric entry of one manager port (index MGR_IDX). A thin top over
// hk_mgr_port (five slices, packing), hk_mgr_wr_path (AW decode, write remapper, W buffer,
// W-route FIFO, write-response reorder table, B ID restore), hk_mgr_rd_path (AR decode, read
// remapper, read reorder buffer, R ID restore) and hk_err_sub (decode-error responder).
// Latency (full slices): AW/AR two cycles from the port handshake to aw_valid_o/ar_valid_o;
// W two cycles to w_valid_o (slice, W buffer) once the burst's AW has left; B/R one cycle from
// b_valid_i/r_valid_i into the manager-port slice for a direct response, one more to the port.
// Handshakes: valid/ready streams; every output valid comes from registers or a held grant and
// is held until taken. Ordering: per manager ID and direction, responses reach the manager in
// issue order (reorder units); W bursts follow AW grant order (W-route FIFO); an atomic's R
// beats (write-table bit 1) take their ID from the write remapper, its B follows its last R.
// Protocol faults: an INCR burst that crosses 4 KB goes to hk_err_sub like a decode error; the
// counted last W beat (beat AWLEN) ends a burst whatever WLAST says (manager port page).
// Outputs: derr_*_o pulse when hk_err_sub takes a request (decode error or 4 KB crossing);
// wflt_*_o once per burst whose WLAST differs from the count; stall causes one cycle per
// stalled cycle; lat_*_o the reorder tags; obs_* the snapshot's view (remapper tables, entry e
// at [e*W +: W], dest {decode error, subordinate}; totals; read-buffer beats; Bs held).
// Parameters: the architecture specification, section "Manager node"; MGR_IDX 0..8 (the debug
// manager last); W_BUF_DEPTH W beats, 0 none (manager port page, "W buffer"); the others are
// checked by the units using them.
`default_nettype none

module hk_mgr_node #(
    parameter integer                        MGR_IDX      = 0,
    parameter integer                        NUM_SUB      = 1,
    parameter integer                        SUB_IDX_W    = 1,
    parameter integer                        ADDR_W       = 32,
    parameter integer                        DATA_W       = 64,
    parameter integer                        USER_W       = 1,
    parameter integer                        MGR_ID_W     = 4,
    parameter integer                        RID_W        = 2,
    parameter integer                        MAX_OUT_RD   = 4,
    parameter integer                        MAX_OUT_WR   = 4,
    parameter integer                        ROB_RD_BEATS = 32,
    parameter integer                        W_BUF_DEPTH  = 4,
    parameter integer                        NUM_RULES    = 1,
    parameter         [NUM_RULES*ADDR_W-1:0] RULE_BASE    = {(NUM_RULES * ADDR_W) {1'b0}},
    parameter         [NUM_RULES*ADDR_W-1:0] RULE_MASK    = {(NUM_RULES * ADDR_W) {1'b0}},
    parameter         [     NUM_RULES*4-1:0] RULE_SUB     = {(NUM_RULES * 4) {1'b0}},
    parameter         [     NUM_RULES*4-1:0] RULE_REGION  = {(NUM_RULES * 4) {1'b0}},
    parameter         [                 4:0] SLICE        = 5'b11111
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // AXI subordinate interface towards the manager: AW
    axi_awvalid_i,
    axi_awready_o,
    axi_awid_i,
    axi_awaddr_i,
    axi_awlen_i,
    axi_awsize_i,
    axi_awburst_i,
    axi_awlock_i,
    axi_awcache_i,
    axi_awprot_i,
    axi_awqos_i,
    axi_awuser_i,
    axi_awatop_i,
    // W
    axi_wvalid_i,
    axi_wready_o,
    axi_wdata_i,
    axi_wstrb_i,
    axi_wlast_i,
    // B
    axi_bvalid_o,
    axi_bready_i,
    axi_bid_o,
    axi_bresp_o,
    // AR
    axi_arvalid_i,
    axi_arready_o,
    axi_arid_i,
    axi_araddr_i,
    axi_arlen_i,
    axi_arsize_i,
    axi_arburst_i,
    axi_arlock_i,
    axi_arcache_i,
    axi_arprot_i,
    axi_arqos_i,
    axi_aruser_i,
    // R
    axi_rvalid_o,
    axi_rready_i,
    axi_rid_o,
    axi_rdata_o,
    axi_rresp_o,
    axi_rlast_o,
    // AW to the request crossbar
    aw_valid_o,
    aw_ready_i,
    aw_rid_o,
    aw_sub_o,
    aw_payload_o,
    // W to the request crossbar
    w_valid_o,
    w_ready_i,
    w_sub_o,
    w_payload_o,
    // AR to the request crossbar
    ar_valid_o,
    ar_ready_i,
    ar_rid_o,
    ar_sub_o,
    ar_payload_o,
    // B from the response crossbar
    b_valid_i,
    b_ready_o,
    b_rid_i,
    b_resp_i,
    // R from the response crossbar
    r_valid_i,
    r_ready_o,
    r_rid_i,
    r_payload_i,
    // Error responder output to the response crossbar
    err_b_valid_o,
    err_b_ready_i,
    err_b_rid_o,
    err_b_resp_o,
    err_r_valid_o,
    err_r_ready_i,
    err_r_rid_o,
    err_r_payload_o,
    // Decode-error events
    derr_aw_valid_o,
    derr_aw_addr_o,
    derr_aw_id_o,
    derr_aw_prot_o,
    derr_aw_len_o,
    derr_aw_size_o,
    derr_aw_cause_o,
    derr_aw_proto_o,
    derr_aw_lock_o,
    derr_aw_atop_o,
    derr_ar_valid_o,
    derr_ar_addr_o,
    derr_ar_id_o,
    derr_ar_prot_o,
    derr_ar_len_o,
    derr_ar_size_o,
    derr_ar_cause_o,
    derr_ar_proto_o,
    derr_ar_lock_o,
    // WLAST-fault event
    wflt_valid_o,
    wflt_len_o,
    // Status
    wr_idle_o,
    rd_idle_o,
    // Performance status: stall causes
    rd_stall_full_o,
    rd_stall_dest_o,
    rd_stall_space_o,
    wr_stall_full_o,
    // Latency unit: reorder tags (observation only)
    lat_rd_alloc_o,
    lat_rd_alloc_tag_o,
    lat_r_last_o,
    lat_r_read_o,
    lat_r_tag_o,
    lat_wr_alloc_o,
    lat_wr_alloc_tag_o,
    lat_b_dlv_o,
    lat_b_tag_o,
    // Snapshot observation: read remapper table and total, read reorder buffer beats
    obs_rd_valid_o,
    obs_rd_id_o,
    obs_rd_dest_o,
    obs_rd_cnt_o,
    obs_rd_total_o,
    obs_rd_beats_o,
    // Snapshot observation: write remapper table and total, B responses held
    obs_wr_valid_o,
    obs_wr_id_o,
    obs_wr_dest_o,
    obs_wr_cnt_o,
    obs_wr_total_o,
    obs_wr_held_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"
  `include "hk_regs.vh"
  // hk_fw.vh sizes the firewall's tables by these two; the node uses its fault-record codes only.
  localparam integer NUM_MGR = 1;
  localparam integer FW_REGIONS = 1;
  `include "hk_fw.vh"

  localparam [DATA_W-1:0] ERR_R_DATA = {DATA_W{1'b0}};
  // Reorder tag widths of the two directions.
  localparam integer TAG_RD_W = (MAX_OUT_RD > 1) ? $clog2(MAX_OUT_RD) : 1;
  localparam integer TAG_WR_W = (MAX_OUT_WR > 1) ? $clog2(MAX_OUT_WR) : 1;
  // Snapshot observation widths: remapper entries, destination {decode error, subordinate},
  // the units' count widths of the two directions and the read reorder buffer's beat count.
  // The outputs zero-extend the counts to the snapshot register fields (HK_SNAP_CNT_W,
  // HK_SNAP_BEATS_W), so that every node has the same output widths.
  localparam integer NUM_RID = 1 << RID_W;
  localparam integer DEST_W = SUB_IDX_W + 1;
  localparam integer CNT_RD_W = $clog2(MAX_OUT_RD + 1);
  localparam integer CNT_WR_W = $clog2(MAX_OUT_WR + 1);
  localparam integer BEATS_W = $clog2(ROB_RD_BEATS + 1);
  localparam integer SCW = HK_SNAP_CNT_W;

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // AXI subordinate interface towards the manager: AW
  input wire axi_awvalid_i;  // AWVALID
  output wire axi_awready_o;  // AWREADY
  input wire [MGR_ID_W-1:0] axi_awid_i;  // AWID
  input wire [ADDR_W-1:0] axi_awaddr_i;  // AWADDR
  input wire [HK_LEN_W-1:0] axi_awlen_i;  // AWLEN
  input wire [HK_SIZE_W-1:0] axi_awsize_i;  // AWSIZE
  input wire [HK_BURST_W-1:0] axi_awburst_i;  // AWBURST
  input wire [HK_LOCK_W-1:0] axi_awlock_i;  // AWLOCK
  input wire [HK_CACHE_W-1:0] axi_awcache_i;  // AWCACHE
  input wire [HK_PROT_W-1:0] axi_awprot_i;  // AWPROT
  input wire [HK_QOS_W-1:0] axi_awqos_i;  // AWQOS
  input wire [USER_W-1:0] axi_awuser_i;  // AWUSER
  input wire [HK_ATOP_W-1:0] axi_awatop_i;  // AWATOP
  // W
  input wire axi_wvalid_i;  // WVALID
  output wire axi_wready_o;  // WREADY
  input wire [DATA_W-1:0] axi_wdata_i;  // WDATA
  input wire [HK_STRB_W-1:0] axi_wstrb_i;  // WSTRB
  input wire axi_wlast_i;  // WLAST
  // B
  output wire axi_bvalid_o;  // BVALID
  input wire axi_bready_i;  // BREADY
  output wire [MGR_ID_W-1:0] axi_bid_o;  // BID
  output wire [HK_RESP_W-1:0] axi_bresp_o;  // BRESP
  // AR
  input wire axi_arvalid_i;  // ARVALID
  output wire axi_arready_o;  // ARREADY
  input wire [MGR_ID_W-1:0] axi_arid_i;  // ARID
  input wire [ADDR_W-1:0] axi_araddr_i;  // ARADDR
  input wire [HK_LEN_W-1:0] axi_arlen_i;  // ARLEN
  input wire [HK_SIZE_W-1:0] axi_arsize_i;  // ARSIZE
  input wire [HK_BURST_W-1:0] axi_arburst_i;  // ARBURST
  input wire [HK_LOCK_W-1:0] axi_arlock_i;  // ARLOCK
  input wire [HK_CACHE_W-1:0] axi_arcache_i;  // ARCACHE
  input wire [HK_PROT_W-1:0] axi_arprot_i;  // ARPROT
  input wire [HK_QOS_W-1:0] axi_arqos_i;  // ARQOS
  input wire [USER_W-1:0] axi_aruser_i;  // ARUSER
  // R
  output wire axi_rvalid_o;  // RVALID
  input wire axi_rready_i;  // RREADY
  output wire [MGR_ID_W-1:0] axi_rid_o;  // RID
  output wire [DATA_W-1:0] axi_rdata_o;  // RDATA
  output wire [HK_RESP_W-1:0] axi_rresp_o;  // RRESP
  output wire axi_rlast_o;  // RLAST
  // AW to the request crossbar
  output wire aw_valid_o;  // AW valid (decoded to a subordinate)
  input wire aw_ready_i;  // AW granted and taken
  output wire [RID_W-1:0] aw_rid_o;  // remapped ID
  output wire [SUB_IDX_W-1:0] aw_sub_o;  // destination subordinate
  output wire [HK_AX_W-1:0] aw_payload_o;  // AX payload with region
  // W to the request crossbar
  output wire w_valid_o;  // W beat valid (head of the W-route FIFO is a subordinate)
  input wire w_ready_i;  // W beat taken
  output wire [SUB_IDX_W-1:0] w_sub_o;  // destination subordinate of the beat
  output wire [HK_W_W-1:0] w_payload_o;  // W payload
  // AR to the request crossbar
  output wire ar_valid_o;  // AR valid (decoded to a subordinate)
  input wire ar_ready_i;  // AR granted and taken
  output wire [RID_W-1:0] ar_rid_o;  // remapped ID
  output wire [SUB_IDX_W-1:0] ar_sub_o;  // destination subordinate
  output wire [HK_AX_W-1:0] ar_payload_o;  // AX payload with region
  // B from the response crossbar
  input wire b_valid_i;  // B valid
  output wire b_ready_o;  // B taken
  input wire [RID_W-1:0] b_rid_i;  // remapped ID
  input wire [HK_RESP_W-1:0] b_resp_i;  // BRESP
  // R from the response crossbar
  input wire r_valid_i;  // R beat valid
  output wire r_ready_o;  // R beat taken
  input wire [RID_W:0] r_rid_i;  // {write-table bit, remapped ID}
  input wire [HK_R_W-1:0] r_payload_i;  // R payload
  // Error responder output to the response crossbar
  output wire err_b_valid_o;  // decode-error B valid
  input wire err_b_ready_i;  // decode-error B taken
  output wire [RID_W-1:0] err_b_rid_o;  // remapped ID
  output wire [HK_RESP_W-1:0] err_b_resp_o;  // DECERR
  output wire err_r_valid_o;  // decode-error R beat valid
  input wire err_r_ready_i;  // decode-error R beat taken
  output wire [RID_W:0] err_r_rid_o;  // {write-table bit 0, remapped ID}
  output wire [HK_R_W-1:0] err_r_payload_o;  // data 0, DECERR, last
  // Decode-error events
  output wire derr_aw_valid_o;  // one-cycle pulse: the error responder takes an AW
  output wire [ADDR_W-1:0] derr_aw_addr_o;  // AWADDR of that AW
  output wire [MGR_ID_W-1:0] derr_aw_id_o;  // AWID of that AW (manager ID)
  output wire [HK_PROT_W-1:0] derr_aw_prot_o;  // AWPROT of that AW
  output wire [HK_LEN_W-1:0] derr_aw_len_o;  // AWLEN of that AW
  output wire [HK_SIZE_W-1:0] derr_aw_size_o;  // AWSIZE of that AW
  output wire [HK_FLT_CAUSE_W-1:0] derr_aw_cause_o;  // DECERR, or PROTO (4 KB crossing)
  output wire [HK_FLT_PROTO_W-1:0] derr_aw_proto_o;  // NONE, or MGR_4K
  output wire [HK_LOCK_W-1:0] derr_aw_lock_o;  // AWLOCK of that AW
  output wire [HK_ATOP_W-1:0] derr_aw_atop_o;  // AWATOP of that AW
  output wire derr_ar_valid_o;  // one-cycle pulse: the error responder takes an AR
  output wire [ADDR_W-1:0] derr_ar_addr_o;  // ARADDR of that AR
  output wire [MGR_ID_W-1:0] derr_ar_id_o;  // ARID of that AR (manager ID)
  output wire [HK_PROT_W-1:0] derr_ar_prot_o;  // ARPROT of that AR
  output wire [HK_LEN_W-1:0] derr_ar_len_o;  // ARLEN of that AR
  output wire [HK_SIZE_W-1:0] derr_ar_size_o;  // ARSIZE of that AR
  output wire [HK_FLT_CAUSE_W-1:0] derr_ar_cause_o;  // DECERR, or PROTO (4 KB crossing)
  output wire [HK_FLT_PROTO_W-1:0] derr_ar_proto_o;  // NONE, or MGR_4K
  output wire [HK_LOCK_W-1:0] derr_ar_lock_o;  // ARLOCK of that AR
  // WLAST-fault event
  output wire wflt_valid_o;  // one cycle: a W burst's WLAST differed from its AWLEN + 1 count
  output wire [HK_LEN_W-1:0] wflt_len_o;  // that burst's AWLEN
  // Status
  output wire wr_idle_o;  // no write outstanding
  output wire rd_idle_o;  // no read outstanding
  // Performance status: one cycle high per cycle in which the remapper holds a request
  output wire rd_stall_full_o;  // read remapper full (no entry, or MAX_OUT_RD in flight)
  output wire rd_stall_dest_o;  // AR's ID at another destination, no reorder space
  output wire rd_stall_space_o;  // AR behind a buffered read of its ID, no reorder space
  output wire wr_stall_full_o;  // write remapper full (no entry, or MAX_OUT_WR in flight)
  // Latency unit: the reorder tags of requests and completions
  output wire lat_rd_alloc_o;  // the read remapper accepts an AR (a read tag is allocated)
  output wire [TAG_RD_W-1:0] lat_rd_alloc_tag_o;  // the tag it takes
  output wire lat_r_last_o;  // an R beat with RLAST enters the manager-port R slice
  output wire lat_r_read_o;  // ... of a read (0: an atomic's R beat)
  output wire [TAG_RD_W-1:0] lat_r_tag_o;  // the read's tag (with lat_r_read_o)
  output wire lat_wr_alloc_o;  // the write remapper accepts an AW (a write tag is allocated)
  output wire [TAG_WR_W-1:0] lat_wr_alloc_tag_o;  // the tag it takes
  output wire lat_b_dlv_o;  // a B enters the manager-port B slice
  output wire [TAG_WR_W-1:0] lat_b_tag_o;  // that write's tag
  // Snapshot observation (register outputs; entry e's field at [e*W +: W])
  output wire [NUM_RID-1:0] obs_rd_valid_o;  // read remapper entry in use
  output wire [NUM_RID*MGR_ID_W-1:0] obs_rd_id_o;  // its manager ID
  output wire [NUM_RID*DEST_W-1:0] obs_rd_dest_o;  // its {decode error, subordinate index}
  output wire [NUM_RID*SCW-1:0] obs_rd_cnt_o;  // its reads in flight
  output wire [SCW-1:0] obs_rd_total_o;  // reads in flight (remapper total)
  output wire [HK_SNAP_BEATS_W-1:0] obs_rd_beats_o;  // read reorder buffer beats allocated
  output wire [NUM_RID-1:0] obs_wr_valid_o;  // write remapper entry in use
  output wire [NUM_RID*MGR_ID_W-1:0] obs_wr_id_o;  // its manager ID
  output wire [NUM_RID*DEST_W-1:0] obs_wr_dest_o;  // its {decode error, subordinate index}
  output wire [NUM_RID*SCW-1:0] obs_wr_cnt_o;  // its writes in flight
  output wire [SCW-1:0] obs_wr_total_o;  // writes in flight (remapper total)
  output wire [SCW-1:0] obs_wr_held_o;  // B responses held in the reorder table

  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  generate
    if ((MGR_IDX < 0) || (MGR_IDX > 8)) begin : g_err_mgr_idx
      initial begin
        $display("ERROR: hk_mgr_node: MGR_IDX = %0d must be 0..8", MGR_IDX);
        $finish;
      end
    end
    // The snapshot's count fields hold the counts with at least one leading zero bit.
    if ((MAX_OUT_RD > 127) || (MAX_OUT_WR > 127) || (ROB_RD_BEATS > 16384)) begin : g_err_obs_w
      initial begin
        $display("ERROR: hk_mgr_node: MAX_OUT_RD = %0d, MAX_OUT_WR = %0d must be at most 127, %s",
                 MAX_OUT_RD, MAX_OUT_WR, "ROB_RD_BEATS at most 16384 (snapshot fields)");
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Manager port: slices, packing.
  // ---------------------------------------------------------------------------------------
  // Stage 1: manager-port slice outputs.
  wire                 mgn_aw_valid_s1;
  wire                 mgn_aw_ready_s1;
  wire [ MGR_ID_W-1:0] mgn_aw_id_s1;
  wire [  HK_AX_W-1:0] mgn_aw_payload_s1;
  wire                 mgn_w_valid_s1;
  wire                 mgn_w_ready_s1;
  wire [   HK_W_W-1:0] mgn_w_payload_s1;
  wire                 mgn_ar_valid_s1;
  wire                 mgn_ar_ready_s1;
  wire [ MGR_ID_W-1:0] mgn_ar_id_s1;
  wire [  HK_AX_W-1:0] mgn_ar_payload_s1;
  // Responses into the manager-port slices (after the reorder units and the ID restore).
  wire                 mgn_b_valid;
  wire                 mgn_b_ready;
  wire [ MGR_ID_W-1:0] mgn_b_id;
  wire [HK_RESP_W-1:0] mgn_b_resp;
  wire                 mgn_r_valid;
  wire                 mgn_r_ready;
  wire [ MGR_ID_W-1:0] mgn_r_id;
  wire [   HK_R_W-1:0] mgn_r_payload;

  hk_mgr_port #(
      .MGR_ID_W(MGR_ID_W),
      .ADDR_W  (ADDR_W),
      .DATA_W  (DATA_W),
      .USER_W  (USER_W),
      .SLICE   (SLICE)
  ) u_mgr_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axi_awvalid_i(axi_awvalid_i),
      .axi_awready_o(axi_awready_o),
      .axi_awid_i   (axi_awid_i),
      .axi_awaddr_i (axi_awaddr_i),
      .axi_awlen_i  (axi_awlen_i),
      .axi_awsize_i (axi_awsize_i),
      .axi_awburst_i(axi_awburst_i),
      .axi_awlock_i (axi_awlock_i),
      .axi_awcache_i(axi_awcache_i),
      .axi_awprot_i (axi_awprot_i),
      .axi_awqos_i  (axi_awqos_i),
      .axi_awuser_i (axi_awuser_i),
      .axi_awatop_i (axi_awatop_i),
      .axi_wvalid_i (axi_wvalid_i),
      .axi_wready_o (axi_wready_o),
      .axi_wdata_i  (axi_wdata_i),
      .axi_wstrb_i  (axi_wstrb_i),
      .axi_wlast_i  (axi_wlast_i),
      .axi_bvalid_o (axi_bvalid_o),
      .axi_bready_i (axi_bready_i),
      .axi_bid_o    (axi_bid_o),
      .axi_bresp_o  (axi_bresp_o),
      .axi_arvalid_i(axi_arvalid_i),
      .axi_arready_o(axi_arready_o),
      .axi_arid_i   (axi_arid_i),
      .axi_araddr_i (axi_araddr_i),
      .axi_arlen_i  (axi_arlen_i),
      .axi_arsize_i (axi_arsize_i),
      .axi_arburst_i(axi_arburst_i),
      .axi_arlock_i (axi_arlock_i),
      .axi_arcache_i(axi_arcache_i),
      .axi_arprot_i (axi_arprot_i),
      .axi_arqos_i  (axi_arqos_i),
      .axi_aruser_i (axi_aruser_i),
      .axi_rvalid_o (axi_rvalid_o),
      .axi_rready_i (axi_rready_i),
      .axi_rid_o    (axi_rid_o),
      .axi_rdata_o  (axi_rdata_o),
      .axi_rresp_o  (axi_rresp_o),
      .axi_rlast_o  (axi_rlast_o),
      .aw_valid_o   (mgn_aw_valid_s1),
      .aw_ready_i   (mgn_aw_ready_s1),
      .aw_id_o      (mgn_aw_id_s1),
      .aw_payload_o (mgn_aw_payload_s1),
      .w_valid_o    (mgn_w_valid_s1),
      .w_ready_i    (mgn_w_ready_s1),
      .w_payload_o  (mgn_w_payload_s1),
      .b_valid_i    (mgn_b_valid),
      .b_ready_o    (mgn_b_ready),
      .b_id_i       (mgn_b_id),
      .b_resp_i     (mgn_b_resp),
      .ar_valid_o   (mgn_ar_valid_s1),
      .ar_ready_i   (mgn_ar_ready_s1),
      .ar_id_o      (mgn_ar_id_s1),
      .ar_payload_o (mgn_ar_payload_s1),
      .r_valid_i    (mgn_r_valid),
      .r_ready_o    (mgn_r_ready),
      .r_id_i       (mgn_r_id),
      .r_payload_i  (mgn_r_payload)
  );

  // ---------------------------------------------------------------------------------------
  // Write and read paths.
  // ---------------------------------------------------------------------------------------
  wire                        mgn_esb_aw_valid;
  wire                        mgn_esb_aw_ready;
  wire [           RID_W-1:0] mgn_esb_aw_rid;
  wire [         HK_AX_W-1:0] mgn_esb_aw_payload;
  wire                        mgn_esb_aw_cross;
  wire                        mgn_esb_w_valid;
  wire                        mgn_esb_w_ready;
  wire                        mgn_esb_w_last;
  wire                        mgn_esb_ar_valid;
  wire                        mgn_esb_ar_ready;
  wire [           RID_W-1:0] mgn_esb_ar_rid;
  wire [         HK_AX_W-1:0] mgn_esb_ar_payload;
  wire                        mgn_esb_ar_cross;
  wire [           RID_W-1:0] mgn_atom_rid;  // write rid of the R beat into the R slice
  wire [        MGR_ID_W-1:0] mgn_atom_id;  // its manager ID from the write remapper
  wire                        mgn_atom_done;  // an atomic's last R beat is delivered
  // Snapshot counts at the units' widths.
  wire [NUM_RID*CNT_RD_W-1:0] mgn_obs_rd_cnt;
  wire [        CNT_RD_W-1:0] mgn_obs_rd_total;
  wire [         BEATS_W-1:0] mgn_obs_rd_beats;
  wire [NUM_RID*CNT_WR_W-1:0] mgn_obs_wr_cnt;
  wire [        CNT_WR_W-1:0] mgn_obs_wr_total;
  wire [        CNT_WR_W-1:0] mgn_obs_wr_held;

  hk_mgr_wr_path #(
      .NUM_SUB    (NUM_SUB),
      .SUB_IDX_W  (SUB_IDX_W),
      .ADDR_W     (ADDR_W),
      .DATA_W     (DATA_W),
      .USER_W     (USER_W),
      .MGR_ID_W   (MGR_ID_W),
      .RID_W      (RID_W),
      .MAX_OUT_WR (MAX_OUT_WR),
      .W_BUF_DEPTH(W_BUF_DEPTH),
      .NUM_RULES  (NUM_RULES),
      .RULE_BASE  (RULE_BASE),
      .RULE_MASK  (RULE_MASK),
      .RULE_SUB   (RULE_SUB),
      .RULE_REGION(RULE_REGION)
  ) u_wr_path (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .aw_valid_i      (mgn_aw_valid_s1),
      .aw_ready_o      (mgn_aw_ready_s1),
      .aw_id_i         (mgn_aw_id_s1),
      .aw_payload_i    (mgn_aw_payload_s1),
      .w_valid_i       (mgn_w_valid_s1),
      .w_ready_o       (mgn_w_ready_s1),
      .w_payload_i     (mgn_w_payload_s1),
      .mb_valid_o      (mgn_b_valid),
      .mb_ready_i      (mgn_b_ready),
      .mb_id_o         (mgn_b_id),
      .mb_resp_o       (mgn_b_resp),
      .aw_valid_o      (aw_valid_o),
      .aw_ready_i      (aw_ready_i),
      .aw_rid_o        (aw_rid_o),
      .aw_sub_o        (aw_sub_o),
      .aw_payload_o    (aw_payload_o),
      .w_valid_o       (w_valid_o),
      .w_ready_i       (w_ready_i),
      .w_sub_o         (w_sub_o),
      .w_payload_o     (w_payload_o),
      .b_valid_i       (b_valid_i),
      .b_ready_o       (b_ready_o),
      .b_rid_i         (b_rid_i),
      .b_resp_i        (b_resp_i),
      .esb_aw_valid_o  (mgn_esb_aw_valid),
      .esb_aw_ready_i  (mgn_esb_aw_ready),
      .esb_aw_rid_o    (mgn_esb_aw_rid),
      .esb_aw_payload_o(mgn_esb_aw_payload),
      .esb_aw_cross_o  (mgn_esb_aw_cross),
      .esb_w_valid_o   (mgn_esb_w_valid),
      .esb_w_ready_i   (mgn_esb_w_ready),
      .esb_w_last_o    (mgn_esb_w_last),
      .atom_rid_i      (mgn_atom_rid),
      .atom_id_o       (mgn_atom_id),
      .atom_done_i     (mgn_atom_done),
      .wflt_valid_o    (wflt_valid_o),
      .wflt_len_o      (wflt_len_o),
      .idle_o          (wr_idle_o),
      .stall_full_o    (wr_stall_full_o),
      .lat_alloc_o     (lat_wr_alloc_o),
      .lat_alloc_tag_o (lat_wr_alloc_tag_o),
      .lat_b_dlv_o     (lat_b_dlv_o),
      .lat_b_tag_o     (lat_b_tag_o),
      .obs_valid_o     (obs_wr_valid_o),
      .obs_id_o        (obs_wr_id_o),
      .obs_dest_o      (obs_wr_dest_o),
      .obs_cnt_o       (mgn_obs_wr_cnt),
      .obs_total_o     (mgn_obs_wr_total),
      .obs_held_o      (mgn_obs_wr_held)
  );

  hk_mgr_rd_path #(
      .NUM_SUB     (NUM_SUB),
      .SUB_IDX_W   (SUB_IDX_W),
      .ADDR_W      (ADDR_W),
      .DATA_W      (DATA_W),
      .USER_W      (USER_W),
      .MGR_ID_W    (MGR_ID_W),
      .RID_W       (RID_W),
      .MAX_OUT_RD  (MAX_OUT_RD),
      .ROB_RD_BEATS(ROB_RD_BEATS),
      .NUM_RULES   (NUM_RULES),
      .RULE_BASE   (RULE_BASE),
      .RULE_MASK   (RULE_MASK),
      .RULE_SUB    (RULE_SUB),
      .RULE_REGION (RULE_REGION)
  ) u_rd_path (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ar_valid_i      (mgn_ar_valid_s1),
      .ar_ready_o      (mgn_ar_ready_s1),
      .ar_id_i         (mgn_ar_id_s1),
      .ar_payload_i    (mgn_ar_payload_s1),
      .mr_valid_o      (mgn_r_valid),
      .mr_ready_i      (mgn_r_ready),
      .mr_id_o         (mgn_r_id),
      .mr_payload_o    (mgn_r_payload),
      .ar_valid_o      (ar_valid_o),
      .ar_ready_i      (ar_ready_i),
      .ar_rid_o        (ar_rid_o),
      .ar_sub_o        (ar_sub_o),
      .ar_payload_o    (ar_payload_o),
      .r_valid_i       (r_valid_i),
      .r_ready_o       (r_ready_o),
      .r_rid_i         (r_rid_i),
      .r_payload_i     (r_payload_i),
      .esb_ar_valid_o  (mgn_esb_ar_valid),
      .esb_ar_ready_i  (mgn_esb_ar_ready),
      .esb_ar_rid_o    (mgn_esb_ar_rid),
      .esb_ar_payload_o(mgn_esb_ar_payload),
      .esb_ar_cross_o  (mgn_esb_ar_cross),
      .atom_rid_o      (mgn_atom_rid),
      .atom_id_i       (mgn_atom_id),
      .atom_done_o     (mgn_atom_done),
      .idle_o          (rd_idle_o),
      .stall_full_o    (rd_stall_full_o),
      .stall_dest_o    (rd_stall_dest_o),
      .stall_space_o   (rd_stall_space_o),
      .lat_alloc_o     (lat_rd_alloc_o),
      .lat_alloc_tag_o (lat_rd_alloc_tag_o),
      .lat_r_last_o    (lat_r_last_o),
      .lat_r_read_o    (lat_r_read_o),
      .lat_r_tag_o     (lat_r_tag_o),
      .obs_valid_o     (obs_rd_valid_o),
      .obs_id_o        (obs_rd_id_o),
      .obs_dest_o      (obs_rd_dest_o),
      .obs_cnt_o       (mgn_obs_rd_cnt),
      .obs_total_o     (mgn_obs_rd_total),
      .obs_beats_o     (mgn_obs_rd_beats)
  );

  // ---------------------------------------------------------------------------------------
  // Snapshot observation: the counts zero-extended to the snapshot fields (wires only).
  // ---------------------------------------------------------------------------------------
  genvar ge;
  generate
    for (ge = 0; ge < NUM_RID; ge = ge + 1) begin : g_obs_entry
      assign obs_rd_cnt_o[ge*SCW+:SCW] = {
        {(SCW - CNT_RD_W) {1'b0}}, mgn_obs_rd_cnt[ge*CNT_RD_W+:CNT_RD_W]
      };
      assign obs_wr_cnt_o[ge*SCW+:SCW] = {
        {(SCW - CNT_WR_W) {1'b0}}, mgn_obs_wr_cnt[ge*CNT_WR_W+:CNT_WR_W]
      };
    end
  endgenerate
  assign obs_rd_total_o = {{(SCW - CNT_RD_W) {1'b0}}, mgn_obs_rd_total};
  assign obs_wr_total_o = {{(SCW - CNT_WR_W) {1'b0}}, mgn_obs_wr_total};
  assign obs_wr_held_o  = {{(SCW - CNT_WR_W) {1'b0}}, mgn_obs_wr_held};
  assign obs_rd_beats_o = {{(HK_SNAP_BEATS_W - BEATS_W) {1'b0}}, mgn_obs_rd_beats};

  // ---------------------------------------------------------------------------------------
  // Decode-error responder and its events.
  // ---------------------------------------------------------------------------------------
  wire               mgn_esb_r_last;
  // The responder and the events read the address, length, size, lock, prot, atop and
  // manager-ID fields only.
  (* unused *)
  wire [HK_AX_W-1:0] mgn_unused_esb_aw_payload;
  (* unused *)
  wire [HK_AX_W-1:0] mgn_unused_esb_ar_payload;

  assign mgn_unused_esb_aw_payload = mgn_esb_aw_payload;
  assign mgn_unused_esb_ar_payload = mgn_esb_ar_payload;

  hk_err_sub #(
      .RID_W (RID_W),
      .DATA_W(DATA_W)
  ) u_err_sub (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .aw_valid_i(mgn_esb_aw_valid),
      .aw_ready_o(mgn_esb_aw_ready),
      .aw_rid_i  (mgn_esb_aw_rid),
      .aw_len_i  (mgn_esb_aw_payload[HK_AX_LEN_LSB+:HK_LEN_W]),
      .aw_atop_i (mgn_esb_aw_payload[HK_AX_ATOP_LSB+:HK_ATOP_W]),
      .w_valid_i (mgn_esb_w_valid),
      .w_ready_o (mgn_esb_w_ready),
      .w_last_i  (mgn_esb_w_last),
      .b_valid_o (err_b_valid_o),
      .b_ready_i (err_b_ready_i),
      .b_rid_o   (err_b_rid_o),
      .ar_valid_i(mgn_esb_ar_valid),
      .ar_ready_o(mgn_esb_ar_ready),
      .ar_rid_i  (mgn_esb_ar_rid),
      .ar_len_i  (mgn_esb_ar_payload[HK_AX_LEN_LSB+:HK_LEN_W]),
      .r_valid_o (err_r_valid_o),
      .r_ready_i (err_r_ready_i),
      .r_rid_o   (err_r_rid_o),
      .r_last_o  (mgn_esb_r_last)
  );

  assign err_b_resp_o = HK_RESP_DECERR;
  assign err_r_payload_o[HK_R_DATA_LSB+:DATA_W] = ERR_R_DATA;
  assign err_r_payload_o[HK_R_RESP_LSB+:HK_RESP_W] = HK_RESP_DECERR;
  assign err_r_payload_o[HK_R_LAST_LSB] = mgn_esb_r_last;

  assign derr_aw_valid_o = mgn_esb_aw_valid && mgn_esb_aw_ready;
  assign derr_aw_addr_o = mgn_esb_aw_payload[HK_AX_ADDR_LSB+:ADDR_W];
  assign derr_aw_id_o = mgn_esb_aw_payload[HK_AX_MID_LSB+:MGR_ID_W];
  assign derr_aw_prot_o = mgn_esb_aw_payload[HK_AX_PROT_LSB+:HK_PROT_W];
  assign derr_aw_len_o = mgn_esb_aw_payload[HK_AX_LEN_LSB+:HK_LEN_W];
  assign derr_aw_size_o = mgn_esb_aw_payload[HK_AX_SIZE_LSB+:HK_SIZE_W];
  assign derr_ar_valid_o = mgn_esb_ar_valid && mgn_esb_ar_ready;
  assign derr_ar_addr_o = mgn_esb_ar_payload[HK_AX_ADDR_LSB+:ADDR_W];
  assign derr_ar_id_o = mgn_esb_ar_payload[HK_AX_MID_LSB+:MGR_ID_W];
  assign derr_ar_prot_o = mgn_esb_ar_payload[HK_AX_PROT_LSB+:HK_PROT_W];
  assign derr_ar_len_o = mgn_esb_ar_payload[HK_AX_LEN_LSB+:HK_LEN_W];
  assign derr_ar_size_o = mgn_esb_ar_payload[HK_AX_SIZE_LSB+:HK_SIZE_W];
  assign derr_aw_cause_o = mgn_esb_aw_cross ? HK_FLT_CAUSE_PROTO : HK_FLT_CAUSE_DECERR;
  assign derr_aw_proto_o = mgn_esb_aw_cross ? HK_FLT_PROTO_MGR_4K : HK_FLT_PROTO_NONE;
  assign derr_aw_lock_o = mgn_esb_aw_payload[HK_AX_LOCK_LSB+:HK_LOCK_W];
  assign derr_aw_atop_o = mgn_esb_aw_payload[HK_AX_ATOP_LSB+:HK_ATOP_W];
  assign derr_ar_cause_o = mgn_esb_ar_cross ? HK_FLT_CAUSE_PROTO : HK_FLT_CAUSE_DECERR;
  assign derr_ar_proto_o = mgn_esb_ar_cross ? HK_FLT_PROTO_MGR_4K : HK_FLT_PROTO_NONE;
  assign derr_ar_lock_o = mgn_esb_ar_payload[HK_AX_LOCK_LSB+:HK_LOCK_W];

endmodule

`default_nettype wire
