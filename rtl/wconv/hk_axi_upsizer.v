// hk_axi_upsizer: AXI width converter from a narrow upstream port to a wide downstream port.
// Function: packs Modifiable INCR and WRAP bursts (several narrow beats in one wide beat,
// length reduced, see hk_wconv_up_conv); passes every other transaction with address, length,
// size, burst and lock unchanged, each narrow beat one wide beat on the lanes of its address.
// Never splits or merges transactions: B passes unchanged. Read beats (and the R beats of
// atomics with read data) are unpacked per transaction through a slot table looked up by ID.
// Latency (cycles, no backpressure): AW, AR 2; W 2 (a packed wide beat 2 after its last
// narrow beat); B 1; R 3 (first narrow beat), then one narrow beat per cycle.
// Handshakes: AXI valid/ready on both sides; every output comes from a register slice. AW
// waits for a W command entry and a write count below MAX_OUT (and a read slot for an atomic
// with read data), AR for a read slot; MAX_OUT of each. Upstream W waits for its AW;
// downstream W may precede its AW. Every input ready is low during reset and in the first
// cycle after its release; with both AR slices bypassed, ARREADY is the downstream ARREADY
// ANDed with registered flags, so it is low whenever that one is.
// Parameters: ID_W 1..32, ADDR_W 12..64, USER_W 1..64, S_DATA_W < M_DATA_W, both powers of two
// in 32..1024, ratio 2..16, MAX_OUT 2..64.
`default_nettype none

module hk_axi_upsizer #(
    parameter integer       ID_W     = 4,
    parameter integer       ADDR_W   = 32,
    parameter integer       USER_W   = 1,
    parameter integer       S_DATA_W = 64,
    parameter integer       M_DATA_W = 256,
    parameter integer       MAX_OUT  = 8,
    parameter         [4:0] S_SLICE  = 5'b11111,
    parameter         [4:0] M_SLICE  = 5'b11111
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Upstream AXI subordinate interface (narrow): AW
    s_awvalid_i,
    s_awready_o,
    s_awid_i,
    s_awaddr_i,
    s_awlen_i,
    s_awsize_i,
    s_awburst_i,
    s_awlock_i,
    s_awcache_i,
    s_awprot_i,
    s_awqos_i,
    s_awregion_i,
    s_awuser_i,
    s_awatop_i,
    // W
    s_wvalid_i,
    s_wready_o,
    s_wdata_i,
    s_wstrb_i,
    s_wlast_i,
    // B
    s_bvalid_o,
    s_bready_i,
    s_bid_o,
    s_bresp_o,
    // AR
    s_arvalid_i,
    s_arready_o,
    s_arid_i,
    s_araddr_i,
    s_arlen_i,
    s_arsize_i,
    s_arburst_i,
    s_arlock_i,
    s_arcache_i,
    s_arprot_i,
    s_arqos_i,
    s_arregion_i,
    s_aruser_i,
    // R
    s_rvalid_o,
    s_rready_i,
    s_rid_o,
    s_rdata_o,
    s_rresp_o,
    s_rlast_o,
    // Downstream AXI manager interface (wide): AW
    m_awvalid_o,
    m_awready_i,
    m_awid_o,
    m_awaddr_o,
    m_awlen_o,
    m_awsize_o,
    m_awburst_o,
    m_awlock_o,
    m_awcache_o,
    m_awprot_o,
    m_awqos_o,
    m_awregion_o,
    m_awuser_o,
    m_awatop_o,
    // W
    m_wvalid_o,
    m_wready_i,
    m_wdata_o,
    m_wstrb_o,
    m_wlast_o,
    // B
    m_bvalid_i,
    m_bready_o,
    m_bid_i,
    m_bresp_i,
    // AR
    m_arvalid_o,
    m_arready_i,
    m_arid_o,
    m_araddr_o,
    m_arlen_o,
    m_arsize_o,
    m_arburst_o,
    m_arlock_o,
    m_arcache_o,
    m_arprot_o,
    m_arqos_o,
    m_arregion_o,
    m_aruser_o,
    // R
    m_rvalid_i,
    m_rready_o,
    m_rid_i,
    m_rdata_i,
    m_rresp_i,
    m_rlast_i
);

  `include "hk_axi_defs.vh"

  // Register-slice modes, bit order {R, AR, B, W, AW} of the configuration's slice masks:
  // S_SLICE for the upstream side's slices, M_SLICE for the downstream side's (1 = full,
  // 0 = bypass; the upsizer's single B slice is S_SLICE's). AW, W and B stay full (checked
  // below).
  localparam integer AW_S_MODE = S_SLICE[0] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer W_S_MODE = S_SLICE[1] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer B_S_MODE = S_SLICE[2] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer AR_S_MODE = S_SLICE[3] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer R_S_MODE = S_SLICE[4] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer AW_M_MODE = M_SLICE[0] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer W_M_MODE = M_SLICE[1] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer AR_M_MODE = M_SLICE[3] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer R_M_MODE = M_SLICE[4] ? HK_SLICE_FULL : HK_SLICE_BYPASS;

  // Bus geometry.
  localparam integer NB = S_DATA_W / 8;  // narrow bus bytes
  localparam integer WB = M_DATA_W / 8;  // wide bus bytes
  localparam integer RATIO = (NB > 0) ? (WB / NB) : 1;
  localparam integer NB_LOG = $clog2(NB);
  localparam integer WB_LOG = $clog2(WB);
  localparam integer LANE_W = (RATIO > 1) ? $clog2(RATIO) : 1;
  // Walker address bits: the largest WRAP container (16 narrow beats) and one bit above the
  // wide beat, so that a step into the next wide beat is always seen.
  localparam integer NA_W = ((NB_LOG + 4) > (WB_LOG + 1)) ? (NB_LOG + 4) : (WB_LOG + 1);
  localparam integer SLOT_IDX_W = (MAX_OUT > 1) ? $clog2(MAX_OUT) : 1;
  // Writes in flight, from the AW handshake into the conversion stage to the B handshake.
  localparam integer WR_CNT_W = $clog2(MAX_OUT + 1);
  localparam [WR_CNT_W-1:0] WR_CNT_MAX = MAX_OUT[WR_CNT_W-1:0];
  localparam [WR_CNT_W-1:0] WR_CNT_ONE = {{(WR_CNT_W - 1) {1'b0}}, 1'b1};
  // Request word in the slices: fields from bit 0 up; AR has no ATOP.
  localparam integer AX_ADDR_LSB = 0;
  localparam integer AX_LEN_LSB = AX_ADDR_LSB + ADDR_W;
  localparam integer AX_SIZE_LSB = AX_LEN_LSB + HK_LEN_W;
  localparam integer AX_BURST_LSB = AX_SIZE_LSB + HK_SIZE_W;
  localparam integer AX_LOCK_LSB = AX_BURST_LSB + HK_BURST_W;
  localparam integer AX_CACHE_LSB = AX_LOCK_LSB + HK_LOCK_W;
  localparam integer AX_PROT_LSB = AX_CACHE_LSB + HK_CACHE_W;
  localparam integer AX_QOS_LSB = AX_PROT_LSB + HK_PROT_W;
  localparam integer AX_REGION_LSB = AX_QOS_LSB + HK_QOS_W;
  localparam integer AX_USER_LSB = AX_REGION_LSB + HK_REGION_W;
  localparam integer AX_ID_LSB = AX_USER_LSB + USER_W;
  localparam integer AR_W = AX_ID_LSB + ID_W;
  localparam integer AX_ATOP_LSB = AR_W;
  localparam integer AW_W = AX_ATOP_LSB + HK_ATOP_W;
  // W words.
  localparam integer SW_W = S_DATA_W + NB + 1;
  localparam integer MW_W = M_DATA_W + WB + 1;
  // Response words.
  localparam integer B_W = ID_W + HK_RESP_W;
  localparam integer SR_W = ID_W + S_DATA_W + HK_RESP_W + 1;
  localparam integer MR_W = ID_W + M_DATA_W + HK_RESP_W + 1;
  // W command: {cross, packed, burst, size, mask, address}; cross: the burst's narrow beats
  // move on to the next wide beat at a wide boundary (INCR, WRAP larger than a wide beat).
  localparam integer WC_ADDR_LSB = 0;
  localparam integer WC_MASK_LSB = WC_ADDR_LSB + NA_W;
  localparam integer WC_SIZE_LSB = WC_MASK_LSB + NA_W;
  localparam integer WC_BURST_LSB = WC_SIZE_LSB + HK_SIZE_W;
  localparam integer WC_PACKED_LSB = WC_BURST_LSB + HK_BURST_W;
  localparam integer WC_CROSS_LSB = WC_PACKED_LSB + 1;
  localparam integer WC_W = WC_CROSS_LSB + 1;

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Upstream AXI subordinate interface (narrow): AW
  input wire s_awvalid_i;  // AWVALID
  output wire s_awready_o;  // AWREADY
  input wire [ID_W-1:0] s_awid_i;  // AWID
  input wire [ADDR_W-1:0] s_awaddr_i;  // AWADDR
  input wire [HK_LEN_W-1:0] s_awlen_i;  // AWLEN
  input wire [HK_SIZE_W-1:0] s_awsize_i;  // AWSIZE
  input wire [HK_BURST_W-1:0] s_awburst_i;  // AWBURST
  input wire [HK_LOCK_W-1:0] s_awlock_i;  // AWLOCK
  input wire [HK_CACHE_W-1:0] s_awcache_i;  // AWCACHE
  input wire [HK_PROT_W-1:0] s_awprot_i;  // AWPROT
  input wire [HK_QOS_W-1:0] s_awqos_i;  // AWQOS
  input wire [HK_REGION_W-1:0] s_awregion_i;  // AWREGION
  input wire [USER_W-1:0] s_awuser_i;  // AWUSER
  input wire [HK_ATOP_W-1:0] s_awatop_i;  // AWATOP
  // W
  input wire s_wvalid_i;  // WVALID
  output wire s_wready_o;  // WREADY
  input wire [S_DATA_W-1:0] s_wdata_i;  // WDATA
  input wire [NB-1:0] s_wstrb_i;  // WSTRB
  input wire s_wlast_i;  // WLAST
  // B
  output wire s_bvalid_o;  // BVALID
  input wire s_bready_i;  // BREADY
  output wire [ID_W-1:0] s_bid_o;  // BID
  output wire [HK_RESP_W-1:0] s_bresp_o;  // BRESP
  // AR
  input wire s_arvalid_i;  // ARVALID
  output wire s_arready_o;  // ARREADY
  input wire [ID_W-1:0] s_arid_i;  // ARID
  input wire [ADDR_W-1:0] s_araddr_i;  // ARADDR
  input wire [HK_LEN_W-1:0] s_arlen_i;  // ARLEN
  input wire [HK_SIZE_W-1:0] s_arsize_i;  // ARSIZE
  input wire [HK_BURST_W-1:0] s_arburst_i;  // ARBURST
  input wire [HK_LOCK_W-1:0] s_arlock_i;  // ARLOCK
  input wire [HK_CACHE_W-1:0] s_arcache_i;  // ARCACHE
  input wire [HK_PROT_W-1:0] s_arprot_i;  // ARPROT
  input wire [HK_QOS_W-1:0] s_arqos_i;  // ARQOS
  input wire [HK_REGION_W-1:0] s_arregion_i;  // ARREGION
  input wire [USER_W-1:0] s_aruser_i;  // ARUSER
  // R
  output wire s_rvalid_o;  // RVALID
  input wire s_rready_i;  // RREADY
  output wire [ID_W-1:0] s_rid_o;  // RID
  output wire [S_DATA_W-1:0] s_rdata_o;  // RDATA
  output wire [HK_RESP_W-1:0] s_rresp_o;  // RRESP
  output wire s_rlast_o;  // RLAST
  // Downstream AXI manager interface (wide): AW
  output wire m_awvalid_o;  // AWVALID
  input wire m_awready_i;  // AWREADY
  output wire [ID_W-1:0] m_awid_o;  // AWID
  output wire [ADDR_W-1:0] m_awaddr_o;  // AWADDR
  output wire [HK_LEN_W-1:0] m_awlen_o;  // AWLEN
  output wire [HK_SIZE_W-1:0] m_awsize_o;  // AWSIZE
  output wire [HK_BURST_W-1:0] m_awburst_o;  // AWBURST
  output wire [HK_LOCK_W-1:0] m_awlock_o;  // AWLOCK
  output wire [HK_CACHE_W-1:0] m_awcache_o;  // AWCACHE
  output wire [HK_PROT_W-1:0] m_awprot_o;  // AWPROT
  output wire [HK_QOS_W-1:0] m_awqos_o;  // AWQOS
  output wire [HK_REGION_W-1:0] m_awregion_o;  // AWREGION
  output wire [USER_W-1:0] m_awuser_o;  // AWUSER
  output wire [HK_ATOP_W-1:0] m_awatop_o;  // AWATOP
  // W
  output wire m_wvalid_o;  // WVALID
  input wire m_wready_i;  // WREADY
  output wire [M_DATA_W-1:0] m_wdata_o;  // WDATA
  output wire [WB-1:0] m_wstrb_o;  // WSTRB
  output wire m_wlast_o;  // WLAST
  // B
  input wire m_bvalid_i;  // BVALID
  output wire m_bready_o;  // BREADY
  input wire [ID_W-1:0] m_bid_i;  // BID
  input wire [HK_RESP_W-1:0] m_bresp_i;  // BRESP
  // AR
  output wire m_arvalid_o;  // ARVALID
  input wire m_arready_i;  // ARREADY
  output wire [ID_W-1:0] m_arid_o;  // ARID
  output wire [ADDR_W-1:0] m_araddr_o;  // ARADDR
  output wire [HK_LEN_W-1:0] m_arlen_o;  // ARLEN
  output wire [HK_SIZE_W-1:0] m_arsize_o;  // ARSIZE
  output wire [HK_BURST_W-1:0] m_arburst_o;  // ARBURST
  output wire [HK_LOCK_W-1:0] m_arlock_o;  // ARLOCK
  output wire [HK_CACHE_W-1:0] m_arcache_o;  // ARCACHE
  output wire [HK_PROT_W-1:0] m_arprot_o;  // ARPROT
  output wire [HK_QOS_W-1:0] m_arqos_o;  // ARQOS
  output wire [HK_REGION_W-1:0] m_arregion_o;  // ARREGION
  output wire [USER_W-1:0] m_aruser_o;  // ARUSER
  // R
  input wire m_rvalid_i;  // RVALID
  output wire m_rready_o;  // RREADY
  input wire [ID_W-1:0] m_rid_i;  // RID
  input wire [M_DATA_W-1:0] m_rdata_i;  // RDATA
  input wire [HK_RESP_W-1:0] m_rresp_i;  // RRESP
  input wire m_rlast_i;  // RLAST

  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  generate
    if ((ID_W < 1) || (ID_W > 32)) begin : g_err_id_w
      initial begin
        $display("ERROR: hk_axi_upsizer: ID_W = %0d must be 1..32", ID_W);
        $finish;
      end
    end
    if ((ADDR_W < 12) || (ADDR_W > 64)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_axi_upsizer: ADDR_W = %0d must be 12..64", ADDR_W);
        $finish;
      end
    end
    if ((USER_W < 1) || (USER_W > 64)) begin : g_err_user_w
      initial begin
        $display("ERROR: hk_axi_upsizer: USER_W = %0d must be 1..64", USER_W);
        $finish;
      end
    end
    if ((S_DATA_W < 32) || (S_DATA_W > 1024) || ((S_DATA_W & (S_DATA_W - 1)) != 0))
    begin : g_err_s_data_w
      initial begin
        $display("ERROR: hk_axi_upsizer: S_DATA_W = %0d must be a power of two, 32..1024",
                 S_DATA_W);
        $finish;
      end
    end
    if ((M_DATA_W < 32) || (M_DATA_W > 1024) || ((M_DATA_W & (M_DATA_W - 1)) != 0))
    begin : g_err_m_data_w
      initial begin
        $display("ERROR: hk_axi_upsizer: M_DATA_W = %0d must be a power of two, 32..1024",
                 M_DATA_W);
        $finish;
      end
    end
    if ((M_DATA_W < 2 * S_DATA_W) || (M_DATA_W > 16 * S_DATA_W)) begin : g_err_ratio
      initial begin
        $display("ERROR: hk_axi_upsizer: M_DATA_W / S_DATA_W = %0d / %0d must be 2..16", M_DATA_W,
                 S_DATA_W);
        $finish;
      end
    end
    if ((S_SLICE[2:0] != 3'b111) || (M_SLICE[2:0] != 3'b111)) begin : g_err_slice
      initial begin
        $display(
            "ERROR: hk_axi_upsizer: S_SLICE = %b, M_SLICE = %b: AW, W and B slices must be full",
            S_SLICE, M_SLICE);
        $finish;
      end
    end
    if ((MAX_OUT < 2) || (MAX_OUT > 64)) begin : g_err_max_out
      initial begin
        $display("ERROR: hk_axi_upsizer: MAX_OUT = %0d must be 2..64", MAX_OUT);
        $finish;
      end
    end
  endgenerate

  // Address step of a walker: the next beat's low address bits for INCR (aligned, then one
  // transfer size up), WRAP (the same inside the container) and FIXED (unchanged).
  function [NA_W-1:0] wlk_next;
    input [NA_W-1:0] addr;
    input [HK_SIZE_W-1:0] size;
    input [HK_BURST_W-1:0] burst;
    input [NA_W-1:0] mask;
    reg [NA_W-1:0] low;
    reg [NA_W-1:0] inc;
    begin
      low = ~({NA_W{1'b1}} << size);
      inc = (addr | low) + {{(NA_W - 1) {1'b0}}, 1'b1};
      if (burst == HK_BURST_WRAP) begin
        wlk_next = (addr & ~mask) | (inc & mask);
      end else if (burst == HK_BURST_FIXED) begin
        wlk_next = addr;
      end else begin
        wlk_next = inc;
      end
    end
  endfunction

  // The beat at addr is the last one of its wide beat in an incrementing walk: its address
  // bits from the transfer size up to the wide beat are all ones. No adder on this path.
  function wlk_end;
    input [WB_LOG-1:0] addr;
    input [HK_SIZE_W-1:0] size;
    reg [WB_LOG-1:0] low;
    begin
      low = ~({WB_LOG{1'b1}} << size);
      wlk_end = &(addr | low);
    end
  endfunction

  // =======================================================================================
  // AW: input slice, conversion, output slice. The W command is pushed with the AW.
  // =======================================================================================
  wire [      AW_W-1:0] ups_aw_in;
  wire [      AW_W-1:0] ups_aw_s1;
  wire                  ups_aw_valid_s1;
  wire                  ups_aw_ready_s1;
  wire [      AW_W-1:0] ups_aw_out_s1;
  wire                  ups_aw_out_ready;
  wire [    ADDR_W-1:0] ups_aw_addr_cv;
  wire [  HK_LEN_W-1:0] ups_aw_len_cv;
  wire [ HK_SIZE_W-1:0] ups_aw_size_cv;
  wire [HK_BURST_W-1:0] ups_aw_burst_cv;
  wire                  ups_aw_packed;
  wire                  ups_aw_cross;
  wire [  HK_LEN_W-1:0] ups_aw_rlen;
  wire [      NA_W-1:0] ups_aw_wlk_addr;
  wire [      NA_W-1:0] ups_aw_wlk_mask;
  wire [      AW_W-1:0] ups_aw_out;
  wire [      WC_W-1:0] ups_wc_in;
  wire                  ups_wc_ready;
  wire                  ups_aw_needs_r;
  wire                  ups_aw_fire;
  wire                  ups_aw_ok;
  reg                   ups_wr_room_d;
  reg                   ups_wr_room_q;
  reg  [  WR_CNT_W-1:0] ups_wr_cnt_d;
  reg  [  WR_CNT_W-1:0] ups_wr_cnt_q;
  wire                  ups_aw_r_alloc;
  wire                  ups_aw_r_pend;
  reg                   ups_ar_hold_d;
  reg                   ups_ar_hold_q;
  wire                  ups_slot_ready;
  wire [   MAX_OUT-1:0] ups_slot_alloc_oh;

  assign ups_aw_in[AX_ADDR_LSB+:ADDR_W] = s_awaddr_i;
  assign ups_aw_in[AX_LEN_LSB+:HK_LEN_W] = s_awlen_i;
  assign ups_aw_in[AX_SIZE_LSB+:HK_SIZE_W] = s_awsize_i;
  assign ups_aw_in[AX_BURST_LSB+:HK_BURST_W] = s_awburst_i;
  assign ups_aw_in[AX_LOCK_LSB+:HK_LOCK_W] = s_awlock_i;
  assign ups_aw_in[AX_CACHE_LSB+:HK_CACHE_W] = s_awcache_i;
  assign ups_aw_in[AX_PROT_LSB+:HK_PROT_W] = s_awprot_i;
  assign ups_aw_in[AX_QOS_LSB+:HK_QOS_W] = s_awqos_i;
  assign ups_aw_in[AX_REGION_LSB+:HK_REGION_W] = s_awregion_i;
  assign ups_aw_in[AX_USER_LSB+:USER_W] = s_awuser_i;
  assign ups_aw_in[AX_ID_LSB+:ID_W] = s_awid_i;
  assign ups_aw_in[AX_ATOP_LSB+:HK_ATOP_W] = s_awatop_i;

  hk_reg_slice #(
      .W   (AW_W),
      .MODE(AW_S_MODE)
  ) u_aw_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_awvalid_i),
      .in_ready_o (s_awready_o),
      .in_data_i  (ups_aw_in),
      .out_valid_o(ups_aw_valid_s1),
      .out_ready_i(ups_aw_ready_s1),
      .out_data_o (ups_aw_s1)
  );

  hk_wconv_up_conv #(
      .ADDR_W(ADDR_W),
      .NB_LOG(NB_LOG),
      .WB_LOG(WB_LOG),
      .NA_W  (NA_W)
  ) u_aw_conv (
      .addr_i    (ups_aw_s1[AX_ADDR_LSB+:ADDR_W]),
      .len_i     (ups_aw_s1[AX_LEN_LSB+:HK_LEN_W]),
      .size_i    (ups_aw_s1[AX_SIZE_LSB+:HK_SIZE_W]),
      .burst_i   (ups_aw_s1[AX_BURST_LSB+:HK_BURST_W]),
      .cache_i   (ups_aw_s1[AX_CACHE_LSB+:HK_CACHE_W]),
      .lock_i    (ups_aw_s1[AX_LOCK_LSB+:HK_LOCK_W]),
      .atop_i    (ups_aw_s1[AX_ATOP_LSB+:HK_ATOP_W]),
      .addr_o    (ups_aw_addr_cv),
      .len_o     (ups_aw_len_cv),
      .size_o    (ups_aw_size_cv),
      .burst_o   (ups_aw_burst_cv),
      .packed_o  (ups_aw_packed),
      .cross_o   (ups_aw_cross),
      .rlen_o    (ups_aw_rlen),
      .wlk_addr_o(ups_aw_wlk_addr),
      .wlk_mask_o(ups_aw_wlk_mask)
  );

  // An AtomicLoad, AtomicSwap or AtomicCompare (AWATOP[5] set) returns R beats with the AW's
  // ID: it takes a read slot. It has priority over an AR for the slot, except over an AR
  // already offered to its output slice and not yet taken (see the AR path).
  assign ups_aw_needs_r = ups_aw_s1[AX_ATOP_LSB+HK_ATOP_W-1];
  assign ups_aw_ok = ups_wr_room_q && (!ups_aw_needs_r || (ups_slot_ready && !ups_ar_hold_q));
  assign ups_aw_ready_s1 = ups_aw_out_ready && ups_wc_ready && ups_aw_ok;
  assign ups_aw_fire = ups_aw_valid_s1 && ups_aw_ready_s1;
  assign ups_aw_r_alloc = ups_aw_fire && ups_aw_needs_r;
  // An atomic with read data waiting in the AW input slice owns the read slot allocation port,
  // unless an AR holds it: the selection comes from registers, not from the AW handshake.
  assign ups_aw_r_pend = ups_aw_valid_s1 && ups_aw_needs_r && !ups_ar_hold_q;

  assign ups_aw_out = {
    ups_aw_s1[AX_ATOP_LSB+:HK_ATOP_W],
    ups_aw_s1[AX_ID_LSB+:ID_W],
    ups_aw_s1[AX_USER_LSB+:USER_W],
    ups_aw_s1[AX_REGION_LSB+:HK_REGION_W],
    ups_aw_s1[AX_QOS_LSB+:HK_QOS_W],
    ups_aw_s1[AX_PROT_LSB+:HK_PROT_W],
    ups_aw_s1[AX_CACHE_LSB+:HK_CACHE_W],
    ups_aw_s1[AX_LOCK_LSB+:HK_LOCK_W],
    ups_aw_burst_cv,
    ups_aw_size_cv,
    ups_aw_len_cv,
    ups_aw_addr_cv
  };

  hk_reg_slice #(
      .W   (AW_W),
      .MODE(AW_M_MODE)
  ) u_aw_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ups_aw_valid_s1 && ups_wc_ready && ups_aw_ok),
      .in_ready_o (ups_aw_out_ready),
      .in_data_i  (ups_aw_out),
      .out_valid_o(m_awvalid_o),
      .out_ready_i(m_awready_i),
      .out_data_o (ups_aw_out_s1)
  );

  assign m_awaddr_o                          = ups_aw_out_s1[AX_ADDR_LSB+:ADDR_W];
  assign m_awlen_o                           = ups_aw_out_s1[AX_LEN_LSB+:HK_LEN_W];
  assign m_awsize_o                          = ups_aw_out_s1[AX_SIZE_LSB+:HK_SIZE_W];
  assign m_awburst_o                         = ups_aw_out_s1[AX_BURST_LSB+:HK_BURST_W];
  assign m_awlock_o                          = ups_aw_out_s1[AX_LOCK_LSB+:HK_LOCK_W];
  assign m_awcache_o                         = ups_aw_out_s1[AX_CACHE_LSB+:HK_CACHE_W];
  assign m_awprot_o                          = ups_aw_out_s1[AX_PROT_LSB+:HK_PROT_W];
  assign m_awqos_o                           = ups_aw_out_s1[AX_QOS_LSB+:HK_QOS_W];
  assign m_awregion_o                        = ups_aw_out_s1[AX_REGION_LSB+:HK_REGION_W];
  assign m_awuser_o                          = ups_aw_out_s1[AX_USER_LSB+:USER_W];
  assign m_awid_o                            = ups_aw_out_s1[AX_ID_LSB+:ID_W];
  assign m_awatop_o                          = ups_aw_out_s1[AX_ATOP_LSB+:HK_ATOP_W];

  // W command FIFO: one entry per accepted AW, in AW order.
  assign ups_wc_in[WC_ADDR_LSB+:NA_W]        = ups_aw_wlk_addr;
  assign ups_wc_in[WC_MASK_LSB+:NA_W]        = ups_aw_wlk_mask;
  assign ups_wc_in[WC_SIZE_LSB+:HK_SIZE_W]   = ups_aw_s1[AX_SIZE_LSB+:HK_SIZE_W];
  assign ups_wc_in[WC_BURST_LSB+:HK_BURST_W] = ups_aw_s1[AX_BURST_LSB+:HK_BURST_W];
  assign ups_wc_in[WC_PACKED_LSB]            = ups_aw_packed;
  assign ups_wc_in[WC_CROSS_LSB]             = ups_aw_cross;

  wire            ups_wc_valid;
  wire [WC_W-1:0] ups_wc;
  wire            ups_wc_pop;
  wire            ups_wc_push;
  wire            ups_wc_byp;
  wire [WC_W-1:0] ups_wk_src;

  // A W command is written when its AW enters the output slice. When the FIFO is empty and
  // the walker takes a new command in that cycle, the command goes straight into the walker's
  // register instead (bypass): a W burst that follows its AW by one cycle then starts without
  // waiting a cycle for the FIFO, so AW-then-W traffic keeps one narrow beat per cycle.
  assign ups_wc_push = ups_aw_fire;
  (* unused *)
  wire [$clog2(MAX_OUT+1)-1:0] ups_wc_count_unused;  // fill level, not needed

  hk_fifo_sync #(
      .W    (WC_W),
      .DEPTH(MAX_OUT)
  ) u_wcmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ups_wc_push && !ups_wc_byp),
      .in_ready_o (ups_wc_ready),
      .in_data_i  (ups_wc_in),
      .out_valid_o(ups_wc_valid),
      .out_ready_i(ups_wc_pop),
      .out_data_o (ups_wc),
      .count_o    (ups_wc_count_unused)
  );

  // =======================================================================================
  // W: input slice, placement into the wide beat register, output slice.
  // =======================================================================================
  wire [    SW_W-1:0] ups_w_s1;
  wire                ups_w_valid_s1;
  wire                ups_w_ready_s1;
  wire [S_DATA_W-1:0] ups_w_data_s1;
  wire [      NB-1:0] ups_w_strb_s1;
  wire                ups_w_last_s1;
  wire                ups_w_out_ready;
  reg                 ups_wk_valid_d;
  reg                 ups_wk_valid_q;
  reg  [    WC_W-1:0] ups_wk_q;
  wire                ups_wk_load;
  reg  [    NA_W-1:0] ups_w_addr_d;
  reg  [    NA_W-1:0] ups_w_addr_q;
  reg  [      WB-1:0] ups_w_acc_strb_d;
  reg  [      WB-1:0] ups_w_acc_strb_q;
  reg  [M_DATA_W-1:0] ups_w_acc_data_q;
  wire [    NA_W-1:0] ups_w_addr_nxt;
  wire [  LANE_W-1:0] ups_w_lane;
  reg  [      WB-1:0] ups_w_place_strb;
  reg  [M_DATA_W-1:0] ups_w_merge_data;
  wire [      WB-1:0] ups_w_merge_strb;
  wire                ups_w_end;
  wire                ups_w_send;
  wire                ups_w_fire;

  hk_reg_slice #(
      .W   (SW_W),
      .MODE(W_S_MODE)
  ) u_w_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_wvalid_i),
      .in_ready_o (s_wready_o),
      .in_data_i  ({s_wlast_i, s_wstrb_i, s_wdata_i}),
      .out_valid_o(ups_w_valid_s1),
      .out_ready_i(ups_w_ready_s1),
      .out_data_o (ups_w_s1)
  );

  assign ups_w_data_s1 = ups_w_s1[0+:S_DATA_W];
  assign ups_w_strb_s1 = ups_w_s1[S_DATA_W+:NB];
  assign ups_w_last_s1 = ups_w_s1[S_DATA_W+NB];

  // The W command of the current transaction is held in a register, loaded from the FIFO when
  // the walker is idle or takes the last beat of the previous transaction; the address
  // register is loaded with the command's start address at the same time. So the FIFO's read
  // multiplexer drives registers only, and back-to-back transactions have no idle cycle.
  assign ups_wk_load = (ups_wc_valid || ups_wc_push) &&
      (!ups_wk_valid_q || (ups_w_fire && ups_w_last_s1));
  assign ups_wc_pop = ups_wk_load && ups_wc_valid;
  assign ups_wc_byp = ups_wk_load && !ups_wc_valid;
  assign ups_wk_src = ups_wc_valid ? ups_wc : ups_wc_in;

  assign ups_w_addr_nxt = wlk_next(
      ups_w_addr_q,
      ups_wk_q[WC_SIZE_LSB+:HK_SIZE_W],
      ups_wk_q[WC_BURST_LSB+:HK_BURST_W],
      ups_wk_q[WC_MASK_LSB+:NA_W]
  );
  assign ups_w_lane = ups_w_addr_q[NB_LOG+:LANE_W];

  // Strobes on the lane of the beat's address; data merged byte by byte where they are set.
  // A byte that no beat of this wide beat has strobed is zero: the accumulator is masked by its
  // own strobes, so the bytes of an earlier wide beat (another transaction's, perhaps another
  // manager's) never reach the subordinate on a strobe-low lane.
  always @(*) begin : p_w_place
    integer l;
    integer b;
    for (l = 0; l < RATIO; l = l + 1) begin
      ups_w_place_strb[l*NB+:NB] = (ups_w_lane == l[LANE_W-1:0]) ? ups_w_strb_s1 : {NB{1'b0}};
    end
    for (b = 0; b < WB; b = b + 1) begin
      ups_w_merge_data[b*8+:8] = ups_w_place_strb[b] ? ups_w_data_s1[(b%NB)*8+:8] :
          (ups_w_acc_data_q[b*8+:8] & {8{ups_w_acc_strb_q[b]}});
    end
  end

  assign ups_w_merge_strb = ups_w_acc_strb_q | ups_w_place_strb;

  // A wide beat is sent for every unpacked beat, on WLAST, and when the next narrow beat lies
  // in another wide beat.
  assign ups_w_end = wlk_end(ups_w_addr_q[WB_LOG-1:0], ups_wk_q[WC_SIZE_LSB+:HK_SIZE_W]);
  assign ups_w_send = !ups_wk_q[WC_PACKED_LSB] || ups_w_last_s1 ||
      (ups_wk_q[WC_CROSS_LSB] && ups_w_end);
  assign ups_w_ready_s1 = ups_wk_valid_q && (!ups_w_send || ups_w_out_ready);
  assign ups_w_fire = ups_w_valid_s1 && ups_w_ready_s1;

  always @(*) begin
    ups_wk_valid_d = ups_wk_valid_q;
    if (ups_wk_load) begin
      ups_wk_valid_d = 1'b1;
    end else if (ups_w_fire && ups_w_last_s1) begin
      ups_wk_valid_d = 1'b0;
    end
  end

  always @(*) begin
    ups_w_addr_d = ups_w_addr_q;
    if (ups_wk_load) begin
      ups_w_addr_d = ups_wk_src[WC_ADDR_LSB+:NA_W];
    end else if (ups_w_fire) begin
      ups_w_addr_d = ups_w_addr_nxt;
    end
  end

  always @(*) begin
    ups_w_acc_strb_d = ups_w_acc_strb_q;
    if (ups_w_fire) begin
      ups_w_acc_strb_d = ups_w_send ? {WB{1'b0}} : ups_w_merge_strb;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ups_wk_valid_q   <= 1'b0;
      ups_w_acc_strb_q <= {WB{1'b0}};
    end else begin
      ups_wk_valid_q   <= ups_wk_valid_d;
      ups_w_acc_strb_q <= ups_w_acc_strb_d;
    end
  end

  always @(posedge clk_i) begin
    if (ups_wk_load) begin
      ups_wk_q <= ups_wk_src;
    end
  end

  always @(posedge clk_i) begin
    if (ups_wk_load || ups_w_fire) begin
      ups_w_addr_q <= ups_w_addr_d;
    end
  end

  always @(posedge clk_i) begin
    if (ups_w_fire && !ups_w_send) begin
      ups_w_acc_data_q <= ups_w_merge_data;
    end
  end

  wire [MW_W-1:0] ups_w_out_s1;

  hk_reg_slice #(
      .W   (MW_W),
      .MODE(W_M_MODE)
  ) u_w_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ups_w_valid_s1 && ups_wk_valid_q && ups_w_send),
      .in_ready_o (ups_w_out_ready),
      .in_data_i  ({ups_w_last_s1, ups_w_merge_strb, ups_w_merge_data}),
      .out_valid_o(m_wvalid_o),
      .out_ready_i(m_wready_i),
      .out_data_o (ups_w_out_s1)
  );

  assign m_wdata_o = ups_w_out_s1[0+:M_DATA_W];
  assign m_wstrb_o = ups_w_out_s1[M_DATA_W+:WB];
  assign m_wlast_o = ups_w_out_s1[M_DATA_W+WB];

  // =======================================================================================
  // B: one slice, unchanged (one downstream write per upstream write).
  // =======================================================================================
  wire [B_W-1:0] ups_b_s1;

  hk_reg_slice #(
      .W   (B_W),
      .MODE(B_S_MODE)
  ) u_b_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_bvalid_i),
      .in_ready_o (m_bready_o),
      .in_data_i  ({m_bid_i, m_bresp_i}),
      .out_valid_o(s_bvalid_o),
      .out_ready_i(s_bready_i),
      .out_data_o (ups_b_s1)
  );

  // Writes in flight: at most MAX_OUT, counted from the AW leaving the input slice to the B
  // handshake upstream. The room flag is a register, so it adds no logic to the AW path.
  always @(*) begin
    ups_wr_cnt_d = ups_wr_cnt_q;
    if (ups_aw_fire && !(s_bvalid_o && s_bready_i)) begin
      ups_wr_cnt_d = ups_wr_cnt_q + WR_CNT_ONE;
    end else if (!ups_aw_fire && s_bvalid_o && s_bready_i) begin
      ups_wr_cnt_d = ups_wr_cnt_q - WR_CNT_ONE;
    end
    ups_wr_room_d = (ups_wr_cnt_d != WR_CNT_MAX);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ups_wr_cnt_q  <= {WR_CNT_W{1'b0}};
      ups_wr_room_q <= 1'b1;
    end else begin
      ups_wr_cnt_q  <= ups_wr_cnt_d;
      ups_wr_room_q <= ups_wr_room_d;
    end
  end

  assign s_bresp_o = ups_b_s1[0+:HK_RESP_W];
  assign s_bid_o   = ups_b_s1[HK_RESP_W+:ID_W];

  // =======================================================================================
  // AR: input slice, conversion, output slice; a read slot is allocated with the AR.
  // =======================================================================================
  wire [      AR_W-1:0] ups_ar_in;
  wire [      AR_W-1:0] ups_ar_s1;
  wire                  ups_ar_valid_s1;
  wire                  ups_ar_ready_s1;
  wire [      AR_W-1:0] ups_ar_out_s1;
  wire                  ups_ar_out_ready;
  wire [    ADDR_W-1:0] ups_ar_addr_cv;
  wire [  HK_LEN_W-1:0] ups_ar_len_cv;
  wire [ HK_SIZE_W-1:0] ups_ar_size_cv;
  wire [HK_BURST_W-1:0] ups_ar_burst_cv;
  wire                  ups_ar_packed;
  wire                  ups_ar_cross;
  wire [  HK_LEN_W-1:0] ups_ar_rlen;
  wire [      NA_W-1:0] ups_ar_wlk_addr;
  wire [      NA_W-1:0] ups_ar_wlk_mask;
  wire [      AR_W-1:0] ups_ar_out;
  wire                  ups_ar_slot_ok;
  wire                  ups_ar_offer;
  wire                  ups_ar_fire;

  assign ups_ar_in[AX_ADDR_LSB+:ADDR_W] = s_araddr_i;
  assign ups_ar_in[AX_LEN_LSB+:HK_LEN_W] = s_arlen_i;
  assign ups_ar_in[AX_SIZE_LSB+:HK_SIZE_W] = s_arsize_i;
  assign ups_ar_in[AX_BURST_LSB+:HK_BURST_W] = s_arburst_i;
  assign ups_ar_in[AX_LOCK_LSB+:HK_LOCK_W] = s_arlock_i;
  assign ups_ar_in[AX_CACHE_LSB+:HK_CACHE_W] = s_arcache_i;
  assign ups_ar_in[AX_PROT_LSB+:HK_PROT_W] = s_arprot_i;
  assign ups_ar_in[AX_QOS_LSB+:HK_QOS_W] = s_arqos_i;
  assign ups_ar_in[AX_REGION_LSB+:HK_REGION_W] = s_arregion_i;
  assign ups_ar_in[AX_USER_LSB+:USER_W] = s_aruser_i;
  assign ups_ar_in[AX_ID_LSB+:ID_W] = s_arid_i;

  hk_reg_slice #(
      .W   (AR_W),
      .MODE(AR_S_MODE)
  ) u_ar_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_arvalid_i),
      .in_ready_o (s_arready_o),
      .in_data_i  (ups_ar_in),
      .out_valid_o(ups_ar_valid_s1),
      .out_ready_i(ups_ar_ready_s1),
      .out_data_o (ups_ar_s1)
  );

  hk_wconv_up_conv #(
      .ADDR_W(ADDR_W),
      .NB_LOG(NB_LOG),
      .WB_LOG(WB_LOG),
      .NA_W  (NA_W)
  ) u_ar_conv (
      .addr_i    (ups_ar_s1[AX_ADDR_LSB+:ADDR_W]),
      .len_i     (ups_ar_s1[AX_LEN_LSB+:HK_LEN_W]),
      .size_i    (ups_ar_s1[AX_SIZE_LSB+:HK_SIZE_W]),
      .burst_i   (ups_ar_s1[AX_BURST_LSB+:HK_BURST_W]),
      .cache_i   (ups_ar_s1[AX_CACHE_LSB+:HK_CACHE_W]),
      .lock_i    (ups_ar_s1[AX_LOCK_LSB+:HK_LOCK_W]),
      .atop_i    ({HK_ATOP_W{1'b0}}),
      .addr_o    (ups_ar_addr_cv),
      .len_o     (ups_ar_len_cv),
      .size_o    (ups_ar_size_cv),
      .burst_o   (ups_ar_burst_cv),
      .packed_o  (ups_ar_packed),
      .cross_o   (ups_ar_cross),
      .rlen_o    (ups_ar_rlen),
      .wlk_addr_o(ups_ar_wlk_addr),
      .wlk_mask_o(ups_ar_wlk_mask)
  );

  // The AR takes a read slot when one is free and no atomic with read data waits for one.
  // Hazard: an AR offered to the output slice and not taken must stay offered (valid held
  // until ready). An atomic that reaches the AW input slice while the AR waits would take the
  // allocation port, and the AR's valid would drop. So an AR offered and not taken holds the
  // port (ups_ar_hold_q) until it is taken; the atomic waits for it. While the AR waits, only
  // frees change the slot table, so its slot stays free. An AR is offered only when no atomic
  // waits, or while it holds the port, so the hold is never set under a waiting atomic.
  assign ups_ar_slot_ok = ups_slot_ready && !ups_aw_r_pend;
  assign ups_ar_offer = ups_ar_valid_s1 && ups_ar_slot_ok;
  assign ups_ar_ready_s1 = ups_ar_out_ready && ups_ar_slot_ok;
  assign ups_ar_fire = ups_ar_valid_s1 && ups_ar_ready_s1;

  always @(*) begin
    ups_ar_hold_d = ups_ar_offer && !ups_ar_out_ready;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ups_ar_hold_q <= 1'b0;
    end else begin
      ups_ar_hold_q <= ups_ar_hold_d;
    end
  end

  assign ups_ar_out = {
    ups_ar_s1[AX_ID_LSB+:ID_W],
    ups_ar_s1[AX_USER_LSB+:USER_W],
    ups_ar_s1[AX_REGION_LSB+:HK_REGION_W],
    ups_ar_s1[AX_QOS_LSB+:HK_QOS_W],
    ups_ar_s1[AX_PROT_LSB+:HK_PROT_W],
    ups_ar_s1[AX_CACHE_LSB+:HK_CACHE_W],
    ups_ar_s1[AX_LOCK_LSB+:HK_LOCK_W],
    ups_ar_burst_cv,
    ups_ar_size_cv,
    ups_ar_len_cv,
    ups_ar_addr_cv
  };

  hk_reg_slice #(
      .W   (AR_W),
      .MODE(AR_M_MODE)
  ) u_ar_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ups_ar_offer),
      .in_ready_o (ups_ar_out_ready),
      .in_data_i  (ups_ar_out),
      .out_valid_o(m_arvalid_o),
      .out_ready_i(m_arready_i),
      .out_data_o (ups_ar_out_s1)
  );

  assign m_araddr_o   = ups_ar_out_s1[AX_ADDR_LSB+:ADDR_W];
  assign m_arlen_o    = ups_ar_out_s1[AX_LEN_LSB+:HK_LEN_W];
  assign m_arsize_o   = ups_ar_out_s1[AX_SIZE_LSB+:HK_SIZE_W];
  assign m_arburst_o  = ups_ar_out_s1[AX_BURST_LSB+:HK_BURST_W];
  assign m_arlock_o   = ups_ar_out_s1[AX_LOCK_LSB+:HK_LOCK_W];
  assign m_arcache_o  = ups_ar_out_s1[AX_CACHE_LSB+:HK_CACHE_W];
  assign m_arprot_o   = ups_ar_out_s1[AX_PROT_LSB+:HK_PROT_W];
  assign m_arqos_o    = ups_ar_out_s1[AX_QOS_LSB+:HK_QOS_W];
  assign m_arregion_o = ups_ar_out_s1[AX_REGION_LSB+:HK_REGION_W];
  assign m_aruser_o   = ups_ar_out_s1[AX_USER_LSB+:USER_W];
  assign m_arid_o     = ups_ar_out_s1[AX_ID_LSB+:ID_W];

  // =======================================================================================
  // Read slots: allocated by the AR or by an atomic AW with read data.
  // =======================================================================================
  wire                  ups_slot_alloc;
  wire [      ID_W-1:0] ups_slot_alloc_id;
  wire [      NA_W-1:0] ups_slot_alloc_addr;
  wire [      NA_W-1:0] ups_slot_alloc_mask;
  wire [ HK_SIZE_W-1:0] ups_slot_alloc_size;
  wire [HK_BURST_W-1:0] ups_slot_alloc_burst;
  wire [  HK_LEN_W-1:0] ups_slot_alloc_len;
  wire                  ups_slot_alloc_packed;
  wire                  ups_slot_alloc_cross;
  wire [   MAX_OUT-1:0] ups_slot_lkp_oh;
  wire                  ups_r_free;
  wire [      ID_W-1:0] ups_r_id_s1;
  reg  [   MAX_OUT-1:0] ups_r_lk_oh_q;

  assign ups_slot_alloc = ups_aw_r_alloc || ups_ar_fire;
  assign ups_slot_alloc_id = ups_aw_r_pend ? ups_aw_s1[AX_ID_LSB+:ID_W] :
      ups_ar_s1[AX_ID_LSB+:ID_W];
  assign ups_slot_alloc_addr = ups_aw_r_pend ? ups_aw_wlk_addr : ups_ar_wlk_addr;
  assign ups_slot_alloc_mask = ups_aw_r_pend ? ups_aw_wlk_mask : ups_ar_wlk_mask;
  assign ups_slot_alloc_size = ups_aw_r_pend ? ups_aw_s1[AX_SIZE_LSB+:HK_SIZE_W] :
      ups_ar_s1[AX_SIZE_LSB+:HK_SIZE_W];
  assign ups_slot_alloc_burst = ups_aw_r_pend ? ups_aw_s1[AX_BURST_LSB+:HK_BURST_W] :
      ups_ar_s1[AX_BURST_LSB+:HK_BURST_W];
  assign ups_slot_alloc_len = ups_aw_r_pend ? ups_aw_rlen : ups_ar_rlen;
  assign ups_slot_alloc_packed = ups_aw_r_pend ? ups_aw_packed : ups_ar_packed;
  assign ups_slot_alloc_cross = ups_aw_r_pend ? ups_aw_cross : ups_ar_cross;

  hk_wconv_slots #(
      .N    (MAX_OUT),
      .ID_W (ID_W),
      .IDX_W(SLOT_IDX_W)
  ) u_rd_slots (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(ups_slot_alloc),
      .alloc_id_i   (ups_slot_alloc_id),
      .alloc_ready_o(ups_slot_ready),
      .alloc_oh_o   (ups_slot_alloc_oh),
      .lkp_id_i     (ups_r_id_s1),
      .lkp_oh_o     (ups_slot_lkp_oh),
      .free_valid_i (ups_r_free),
      .free_oh_i    (ups_r_lk_oh_q)
  );

  // =======================================================================================
  // R: input slice, slot lookup register, unpack into the output slice.
  // =======================================================================================
  wire [              MR_W-1:0] ups_r_s1;
  wire                          ups_r_valid_s1;
  wire                          ups_r_ready_s1;
  reg                           ups_r_run_q;
  reg                           ups_r_lk_valid_q;
  reg  [              MR_W-1:0] ups_r_lk_q;
  wire                          ups_r_lk_done;
  wire                          ups_r_lk_hit;
  wire [          M_DATA_W-1:0] ups_r_lk_data;
  wire [         HK_RESP_W-1:0] ups_r_lk_resp;
  wire                          ups_r_lk_last;
  wire [              ID_W-1:0] ups_r_lk_id;
  wire                          ups_r_out_ready;
  // Per-slot burst state: static fields written at allocation, address and count per beat.
  reg  [      MAX_OUT*NA_W-1:0] ups_rs_addr_q;
  reg  [      MAX_OUT*NA_W-1:0] ups_rs_mask_q;
  reg  [ MAX_OUT*HK_SIZE_W-1:0] ups_rs_size_q;
  reg  [MAX_OUT*HK_BURST_W-1:0] ups_rs_burst_q;
  reg  [  MAX_OUT*HK_LEN_W-1:0] ups_rs_len_q;
  reg  [  MAX_OUT*HK_LEN_W-1:0] ups_rs_cnt_q;
  reg  [           MAX_OUT-1:0] ups_rs_packed_q;
  reg  [           MAX_OUT-1:0] ups_rs_cross_q;
  // State of the slot of the beat in the lookup register.
  reg  [              NA_W-1:0] ups_rk_addr;
  reg  [              NA_W-1:0] ups_rk_mask;
  reg  [         HK_SIZE_W-1:0] ups_rk_size;
  reg  [        HK_BURST_W-1:0] ups_rk_burst;
  reg  [          HK_LEN_W-1:0] ups_rk_len;
  reg  [          HK_LEN_W-1:0] ups_rk_cnt;
  reg                           ups_rk_packed;
  reg                           ups_rk_cross;
  wire [              NA_W-1:0] ups_rk_addr_nxt;
  wire [            LANE_W-1:0] ups_rk_lane;
  reg  [          S_DATA_W-1:0] ups_rk_ndata;
  wire                          ups_rk_nlast;
  wire                          ups_rk_end;
  wire                          ups_rk_send;
  wire                          ups_rk_fire;

  hk_reg_slice #(
      .W   (MR_W),
      .MODE(R_M_MODE)
  ) u_r_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_rvalid_i),
      .in_ready_o (m_rready_o),
      .in_data_i  ({m_rid_i, m_rlast_i, m_rresp_i, m_rdata_i}),
      .out_valid_o(ups_r_valid_s1),
      .out_ready_i(ups_r_ready_s1),
      .out_data_o (ups_r_s1)
  );

  assign ups_r_id_s1 = ups_r_s1[M_DATA_W+HK_RESP_W+1+:ID_W];

  // The lookup register holds the wide beat being unpacked and its slot; it takes the next
  // beat in the cycle the current one is done.
  // Out of reset: reset clears the flag and the first clock edge after the release sets it.
  // With the R input slice bypassed, ups_r_ready_s1 may be the RREADY of a subordinate port;
  // the lookup register takes nothing until the flag is set. The reset net reaches the flag's
  // reset pin only.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ups_r_run_q <= 1'b0;
    end else begin
      ups_r_run_q <= 1'b1;
    end
  end

  assign ups_r_ready_s1 = ups_r_run_q && (!ups_r_lk_valid_q || ups_r_lk_done);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ups_r_lk_valid_q <= 1'b0;
    end else if (ups_r_ready_s1) begin
      ups_r_lk_valid_q <= ups_r_valid_s1;
    end
  end

  always @(posedge clk_i) begin
    if (ups_r_ready_s1 && ups_r_valid_s1) begin
      ups_r_lk_q    <= ups_r_s1;
      ups_r_lk_oh_q <= ups_slot_lkp_oh;
    end
  end

  assign ups_r_lk_data = ups_r_lk_q[0+:M_DATA_W];
  assign ups_r_lk_resp = ups_r_lk_q[M_DATA_W+:HK_RESP_W];
  assign ups_r_lk_last = ups_r_lk_q[M_DATA_W+HK_RESP_W];
  assign ups_r_lk_id   = ups_r_lk_q[M_DATA_W+HK_RESP_W+1+:ID_W];
  assign ups_r_lk_hit  = |ups_r_lk_oh_q;

  // Slot state select (AND-OR over the one-hot slot).
  always @(*) begin : p_rk_sel
    integer i;
    ups_rk_addr   = {NA_W{1'b0}};
    ups_rk_mask   = {NA_W{1'b0}};
    ups_rk_size   = {HK_SIZE_W{1'b0}};
    ups_rk_burst  = {HK_BURST_W{1'b0}};
    ups_rk_len    = {HK_LEN_W{1'b0}};
    ups_rk_cnt    = {HK_LEN_W{1'b0}};
    ups_rk_packed = 1'b0;
    ups_rk_cross  = 1'b0;
    for (i = 0; i < MAX_OUT; i = i + 1) begin
      if (ups_r_lk_oh_q[i]) begin
        ups_rk_addr   = ups_rk_addr | ups_rs_addr_q[i*NA_W+:NA_W];
        ups_rk_mask   = ups_rk_mask | ups_rs_mask_q[i*NA_W+:NA_W];
        ups_rk_size   = ups_rk_size | ups_rs_size_q[i*HK_SIZE_W+:HK_SIZE_W];
        ups_rk_burst  = ups_rk_burst | ups_rs_burst_q[i*HK_BURST_W+:HK_BURST_W];
        ups_rk_len    = ups_rk_len | ups_rs_len_q[i*HK_LEN_W+:HK_LEN_W];
        ups_rk_cnt    = ups_rk_cnt | ups_rs_cnt_q[i*HK_LEN_W+:HK_LEN_W];
        ups_rk_packed = ups_rk_packed | ups_rs_packed_q[i];
        ups_rk_cross  = ups_rk_cross | ups_rs_cross_q[i];
      end
    end
  end

  assign ups_rk_addr_nxt = wlk_next(ups_rk_addr, ups_rk_size, ups_rk_burst, ups_rk_mask);
  assign ups_rk_lane = ups_rk_addr[NB_LOG+:LANE_W];

  always @(*) begin : p_rk_lane
    integer l;
    ups_rk_ndata = {S_DATA_W{1'b0}};
    for (l = 0; l < RATIO; l = l + 1) begin
      if (ups_rk_lane == l[LANE_W-1:0]) begin
        ups_rk_ndata = ups_rk_ndata | ups_r_lk_data[l*S_DATA_W+:S_DATA_W];
      end
    end
  end

  // Narrow RLAST: beat AxLEN + 1 of a packed read; the wide RLAST of an unpacked one (one
  // narrow beat per wide beat, and for an atomic the subordinate's beat count).
  assign ups_rk_nlast = ups_rk_packed ? (ups_rk_cnt == ups_rk_len) : ups_r_lk_last;
  assign ups_rk_end = wlk_end(ups_rk_addr[WB_LOG-1:0], ups_rk_size);
  assign ups_rk_send = !ups_rk_packed || ups_rk_nlast || (ups_rk_cross && ups_rk_end);
  assign ups_rk_fire = ups_r_lk_valid_q && ups_r_lk_hit && ups_r_out_ready;
  // A beat without an open transaction of its ID is dropped.
  assign ups_r_lk_done = (ups_rk_fire && ups_rk_send) || (ups_r_lk_valid_q && !ups_r_lk_hit);
  assign ups_r_free = ups_rk_fire && ups_rk_nlast;

  // Slot state registers: allocation writes the static fields and clears the count; each
  // narrow beat advances the address and the count of its slot.
  genvar g;
  generate
    for (g = 0; g < MAX_OUT; g = g + 1) begin : g_rslot
      always @(posedge clk_i) begin
        if (ups_slot_alloc && ups_slot_alloc_oh[g]) begin
          ups_rs_mask_q[g*NA_W+:NA_W]              <= ups_slot_alloc_mask;
          ups_rs_size_q[g*HK_SIZE_W+:HK_SIZE_W]    <= ups_slot_alloc_size;
          ups_rs_burst_q[g*HK_BURST_W+:HK_BURST_W] <= ups_slot_alloc_burst;
          ups_rs_len_q[g*HK_LEN_W+:HK_LEN_W]       <= ups_slot_alloc_len;
          ups_rs_packed_q[g]                       <= ups_slot_alloc_packed;
          ups_rs_cross_q[g]                        <= ups_slot_alloc_cross;
        end
      end
      always @(posedge clk_i) begin
        if (ups_slot_alloc && ups_slot_alloc_oh[g]) begin
          ups_rs_addr_q[g*NA_W+:NA_W]        <= ups_slot_alloc_addr;
          ups_rs_cnt_q[g*HK_LEN_W+:HK_LEN_W] <= {HK_LEN_W{1'b0}};
        end else if (ups_rk_fire && ups_r_lk_oh_q[g]) begin
          ups_rs_addr_q[g*NA_W+:NA_W]        <= ups_rk_addr_nxt;
          ups_rs_cnt_q[g*HK_LEN_W+:HK_LEN_W] <= ups_rk_cnt + {{(HK_LEN_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  endgenerate

  wire [SR_W-1:0] ups_r_out_s1;

  hk_reg_slice #(
      .W   (SR_W),
      .MODE(R_S_MODE)
  ) u_r_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ups_r_lk_valid_q && ups_r_lk_hit),
      .in_ready_o (ups_r_out_ready),
      .in_data_i  ({ups_r_lk_id, ups_rk_nlast, ups_r_lk_resp, ups_rk_ndata}),
      .out_valid_o(s_rvalid_o),
      .out_ready_i(s_rready_i),
      .out_data_o (ups_r_out_s1)
  );

  assign s_rdata_o = ups_r_out_s1[0+:S_DATA_W];
  assign s_rresp_o = ups_r_out_s1[S_DATA_W+:HK_RESP_W];
  assign s_rlast_o = ups_r_out_s1[S_DATA_W+HK_RESP_W];
  assign s_rid_o   = ups_r_out_s1[S_DATA_W+HK_RESP_W+1+:ID_W];

endmodule

`default_nettype wire
