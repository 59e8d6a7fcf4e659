// hk_axi_downsizer: AXI width converter from a wide upstream port to a narrow downstream port.
// Function: a request that fits the narrow bus passes unchanged; a wider one is split into
// narrow bursts (hk_wconv_dn_split: INCR at 256-beat boundaries, WRAP kept or as INCR pieces,
// FIXED per beat), all with the upstream ID. Wide W beats are sent as their narrow beats; the
// B of all pieces are merged into one B (worst response); narrow R beats are assembled into
// wide beats per transaction in a slot table looked up by ID, RLAST on the last one.
// Latency (cycles, no backpressure): AW, AR 3 (first piece), then one piece per cycle; W 2,
// then one narrow beat per cycle; B 3 after the last piece's B; R 3 after the last narrow beat
// of a wide beat.
// Handshakes: AXI valid/ready on both sides; every output comes from a register slice. AW
// waits for a write slot and a W command entry (and a read slot for an atomic with read data),
// AR for a read slot; MAX_OUT of each. Downstream W never waits for AWREADY. Every input ready
// is low during reset and in the first cycle after its release, also behind a bypassed slice.
// Parameters: ID_W 1..32, ADDR_W 12..64, USER_W 1..64, S_DATA_W > M_DATA_W, both powers of two
// in 32..1024, ratio 2..16, MAX_OUT 2..64.
`default_nettype none

module hk_axi_downsizer #(
    parameter integer       ID_W     = 4,
    parameter integer       ADDR_W   = 32,
    parameter integer       USER_W   = 1,
    parameter integer       S_DATA_W = 64,
    parameter integer       M_DATA_W = 32,
    parameter integer       MAX_OUT  = 8,
    parameter         [4:0] S_SLICE  = 5'b11111,
    parameter         [4:0] M_SLICE  = 5'b11111
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Upstream AXI subordinate interface (wide): AW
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
    // Downstream AXI manager interface (narrow): AW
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
  // 0 = bypass). AW, W and B stay full (checked below).
  localparam integer AW_S_MODE = S_SLICE[0] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer W_S_MODE = S_SLICE[1] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer B_S_MODE = S_SLICE[2] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer AR_S_MODE = S_SLICE[3] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer R_S_MODE = S_SLICE[4] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer AW_M_MODE = M_SLICE[0] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer W_M_MODE = M_SLICE[1] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer B_M_MODE = M_SLICE[2] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer AR_M_MODE = M_SLICE[3] ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam integer R_M_MODE = M_SLICE[4] ? HK_SLICE_FULL : HK_SLICE_BYPASS;

  // Bus geometry.
  localparam integer WB = S_DATA_W / 8;  // wide (upstream) bus bytes
  localparam integer NB = M_DATA_W / 8;  // narrow (downstream) bus bytes
  localparam integer RATIO = (NB > 0) ? (WB / NB) : 1;
  localparam integer NB_LOG = $clog2(NB);
  localparam integer WB_LOG = $clog2(WB);
  localparam integer LANE_W = (RATIO > 1) ? $clog2(RATIO) : 1;
  localparam [HK_SIZE_W-1:0] NB_SIZE = NB_LOG[HK_SIZE_W-1:0];
  // Walker address bits: the largest WRAP container (16 wide beats).
  localparam integer NA_W = WB_LOG + 4;
  localparam integer SLOT_IDX_W = (MAX_OUT > 1) ? $clog2(MAX_OUT) : 1;
  // Fields passed unchanged with every piece: {ATOP (AW only), ID, USER, REGION, QOS, PROT,
  // CACHE}.
  localparam integer PS_CACHE_LSB = 0;
  localparam integer PS_PROT_LSB = PS_CACHE_LSB + HK_CACHE_W;
  localparam integer PS_QOS_LSB = PS_PROT_LSB + HK_PROT_W;
  localparam integer PS_REGION_LSB = PS_QOS_LSB + HK_QOS_W;
  localparam integer PS_USER_LSB = PS_REGION_LSB + HK_REGION_W;
  localparam integer PS_ID_LSB = PS_USER_LSB + USER_W;
  localparam integer AR_PS_W = PS_ID_LSB + ID_W;
  localparam integer PS_ATOP_LSB = AR_PS_W;
  localparam integer AW_PS_W = PS_ATOP_LSB + HK_ATOP_W;
  // Request words in the slices: {pass, lock, burst, size, len, addr}.
  localparam integer AX_ADDR_LSB = 0;
  localparam integer AX_LEN_LSB = AX_ADDR_LSB + ADDR_W;
  localparam integer AX_SIZE_LSB = AX_LEN_LSB + HK_LEN_W;
  localparam integer AX_BURST_LSB = AX_SIZE_LSB + HK_SIZE_W;
  localparam integer AX_LOCK_LSB = AX_BURST_LSB + HK_BURST_W;
  localparam integer AX_PASS_LSB = AX_LOCK_LSB + HK_LOCK_W;
  localparam integer AW_W = AX_PASS_LSB + AW_PS_W;
  localparam integer AR_W = AX_PASS_LSB + AR_PS_W;
  // W words.
  localparam integer SW_W = S_DATA_W + WB + 1;
  localparam integer MW_W = M_DATA_W + NB + 1;
  // Response words.
  localparam integer B_W = ID_W + HK_RESP_W;
  localparam integer SR_W = ID_W + S_DATA_W + HK_RESP_W + 1;
  localparam integer MR_W = ID_W + M_DATA_W + HK_RESP_W + 1;
  // W command: {kill, one, burst, size, mask, address}; one: a WRAP of a single upstream beat
  // (an AtomicCompare), whose narrow beats wrap inside that beat; kill: an exclusive write
  // issued without AxLOCK, sent with all strobes low so that it writes nothing.
  localparam integer WC_ADDR_LSB = 0;
  localparam integer WC_MASK_LSB = WC_ADDR_LSB + NA_W;
  localparam integer WC_SIZE_LSB = WC_MASK_LSB + NA_W;
  localparam integer WC_BURST_LSB = WC_SIZE_LSB + HK_SIZE_W;
  localparam integer WC_ONE_LSB = WC_BURST_LSB + HK_BURST_W;
  localparam integer WC_KILL_LSB = WC_ONE_LSB + 1;
  localparam integer WC_W = WC_KILL_LSB + 1;
  // Response severity rank, worst highest: EXOKAY 0, OKAY 1, SLVERR 2, DECERR 3.
  localparam [1:0] RANK_BEST = 2'd0;

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Upstream AXI subordinate interface (wide): AW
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
  input wire [WB-1:0] s_wstrb_i;  // WSTRB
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
  // Downstream AXI manager interface (narrow): AW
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
  output wire [NB-1:0] m_wstrb_o;  // WSTRB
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
        $display("ERROR: hk_axi_downsizer: ID_W = %0d must be 1..32", ID_W);
        $finish;
      end
    end
    if ((ADDR_W < 12) || (ADDR_W > 64)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_axi_downsizer: ADDR_W = %0d must be 12..64", ADDR_W);
        $finish;
      end
    end
    if ((USER_W < 1) || (USER_W > 64)) begin : g_err_user_w
      initial begin
        $display("ERROR: hk_axi_downsizer: USER_W = %0d must be 1..64", USER_W);
        $finish;
      end
    end
    if ((S_DATA_W < 32) || (S_DATA_W > 1024) || ((S_DATA_W & (S_DATA_W - 1)) != 0))
    begin : g_err_s_data_w
      initial begin
        $display("ERROR: hk_axi_downsizer: S_DATA_W = %0d must be a power of two, 32..1024",
                 S_DATA_W);
        $finish;
      end
    end
    if ((M_DATA_W < 32) || (M_DATA_W > 1024) || ((M_DATA_W & (M_DATA_W - 1)) != 0))
    begin : g_err_m_data_w
      initial begin
        $display("ERROR: hk_axi_downsizer: M_DATA_W = %0d must be a power of two, 32..1024",
                 M_DATA_W);
        $finish;
      end
    end
    if ((S_DATA_W < 2 * M_DATA_W) || (S_DATA_W > 16 * M_DATA_W)) begin : g_err_ratio
      initial begin
        $display("ERROR: hk_axi_downsizer: S_DATA_W / M_DATA_W = %0d / %0d must be 2..16",
                 S_DATA_W, M_DATA_W);
        $finish;
      end
    end
    if ((S_SLICE[2:0] != 3'b111) || (M_SLICE[2:0] != 3'b111)) begin : g_err_slice
      initial begin
        $display(
            "ERROR: hk_axi_downsizer: S_SLICE = %b, M_SLICE = %b: AW, W and B slices must be full",
            S_SLICE, M_SLICE);
        $finish;
      end
    end
    if ((MAX_OUT < 2) || (MAX_OUT > 64)) begin : g_err_max_out
      initial begin
        $display("ERROR: hk_axi_downsizer: MAX_OUT = %0d must be 2..64", MAX_OUT);
        $finish;
      end
    end
  endgenerate

  // Narrow address step: the next narrow beat's low address bits. The step is the transfer
  // size, at most the narrow bus; WRAP stays inside the container. FIXED steps like INCR
  // through the bytes of one wide beat; the walker returns to the start address after it.
  function [NA_W-1:0] wlk_next;
    input [NA_W-1:0] addr;
    input [HK_SIZE_W-1:0] size;
    input [HK_BURST_W-1:0] burst;
    input [NA_W-1:0] mask;
    reg [HK_SIZE_W-1:0] step;
    reg [NA_W-1:0] low;
    reg [NA_W-1:0] inc;
    begin
      step = (size > NB_SIZE) ? NB_SIZE : size;
      low  = ~({NA_W{1'b1}} << step);
      inc  = (addr | low) + {{(NA_W - 1) {1'b0}}, 1'b1};
      if (burst == HK_BURST_WRAP) begin
        wlk_next = (addr & ~mask) | (inc & mask);
      end else begin
        wlk_next = inc;
      end
    end
  endfunction

  // The narrow beat at addr is the last one of its upstream beat (its 2^size block) in an
  // incrementing walk: the address bits from the narrow step up to the size are all ones. A
  // WRAP container's end is also a block end. No adder on this path.
  function wlk_end;
    input [WB_LOG-1:0] addr;
    input [HK_SIZE_W-1:0] size;
    reg [HK_SIZE_W-1:0] step;
    reg [WB_LOG-1:0] low;
    reg [WB_LOG-1:0] blk;
    begin
      step = (size > NB_SIZE) ? NB_SIZE : size;
      low = ~({WB_LOG{1'b1}} << step);
      blk = ~({WB_LOG{1'b1}} << size);
      wlk_end = &(addr | low | ~blk);
    end
  endfunction

  // A WRAP whose container is one upstream beat (AxLEN = 0, an AtomicCompare): its narrow
  // beats wrap inside that beat, so the end of the block is not the end of the beat.
  function wrap_one;
    input [HK_BURST_W-1:0] burst;
    input [HK_SIZE_W-1:0] size;
    input [NA_W-1:0] mask;
    begin
      wrap_one = (burst == HK_BURST_WRAP) && ((mask >> size) == {NA_W{1'b0}});
    end
  endfunction

  // Response severity rank and back (the map is its own inverse).
  function [1:0] rsp_rank;
    input [HK_RESP_W-1:0] resp;
    begin
      rsp_rank = {resp[1], ~(resp[1] ^ resp[0])};
    end
  endfunction

  // Index of the set bit of a one-hot (or zero) slot vector: an OR of the set bits' indices.
  function [SLOT_IDX_W-1:0] oh_index;
    input [MAX_OUT-1:0] oh;
    integer i;
    begin
      oh_index = {SLOT_IDX_W{1'b0}};
      for (i = 0; i < MAX_OUT; i = i + 1) begin
        if (oh[i]) begin
          oh_index = oh_index | i[SLOT_IDX_W-1:0];
        end
      end
    end
  endfunction

  function [1:0] rank_max;
    input [1:0] a;
    input [1:0] b;
    begin
      rank_max = (a > b) ? a : b;
    end
  endfunction

  // =======================================================================================
  // AW: input slice, splitter, output slice and piece FIFO.
  // =======================================================================================
  wire [      AW_W-1:0] dns_aw_s1;
  wire                  dns_aw_valid_s1;
  wire                  dns_aw_ready_s1;
  wire                  dns_aw_txn_ready;
  wire                  dns_aw_txn_fire;
  wire [  HK_LEN_W-1:0] dns_aw_txn_pcs;
  wire [      NA_W-1:0] dns_aw_txn_addr;
  wire [      NA_W-1:0] dns_aw_txn_mask;
  wire [ HK_SIZE_W-1:0] dns_aw_txn_size;
  wire [HK_BURST_W-1:0] dns_aw_txn_burst;
  // Only the ID and AWATOP[5] of the passed fields are needed at allocation.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   AW_PS_W-1:0] dns_aw_txn_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  dns_aw_pc_valid;
  wire                  dns_aw_pc_ready;
  wire [    ADDR_W-1:0] dns_aw_pc_addr;
  wire [  HK_LEN_W-1:0] dns_aw_pc_len;
  wire [ HK_SIZE_W-1:0] dns_aw_pc_size;
  wire [HK_BURST_W-1:0] dns_aw_pc_burst;
  wire [ HK_LOCK_W-1:0] dns_aw_pc_lock;
  wire [   AW_PS_W-1:0] dns_aw_pc_pass;
  (* unused *)
  wire                  dns_aw_pc_last_unused;  // the W path ends a burst on WLAST
  wire                  dns_aw_out_ready;
  wire                  dns_pf_ready;
  wire [      AW_W-1:0] dns_aw_out_s1;
  wire                  dns_aw_needs_r;
  wire                  dns_aw_txn_one;
  wire                  dns_aw_txn_xlost;
  wire                  dns_aw_r_alloc;
  wire                  dns_aw_r_pend;
  wire                  dns_aw_txn_valid;
  wire                  dns_wc_ready;
  wire                  dns_bs_ready;
  wire [   MAX_OUT-1:0] dns_bs_alloc_oh;
  wire                  dns_rs_ready;
  wire [   MAX_OUT-1:0] dns_rs_alloc_oh;

  hk_reg_slice #(
      .W   (AW_W),
      .MODE(AW_S_MODE)
  ) u_aw_in_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(s_awvalid_i),
      .in_ready_o(s_awready_o),
      .in_data_i({
        s_awatop_i,
        s_awid_i,
        s_awuser_i,
        s_awregion_i,
        s_awqos_i,
        s_awprot_i,
        s_awcache_i,
        s_awlock_i,
        s_awburst_i,
        s_awsize_i,
        s_awlen_i,
        s_awaddr_i
      }),
      .out_valid_o(dns_aw_valid_s1),
      .out_ready_i(dns_aw_ready_s1),
      .out_data_o(dns_aw_s1)
  );

  // An AtomicLoad, AtomicSwap or AtomicCompare (AWATOP[5] set) takes a read slot for its R
  // beats; it has priority over an AR for the slot.
  assign dns_aw_needs_r   = dns_aw_txn_pass[PS_ATOP_LSB+HK_ATOP_W-1];
  assign dns_aw_txn_one   = wrap_one(dns_aw_txn_burst, dns_aw_txn_size, dns_aw_txn_mask);
  assign dns_aw_txn_ready = dns_wc_ready && dns_bs_ready && (!dns_aw_needs_r || dns_rs_ready);
  assign dns_aw_r_alloc   = dns_aw_txn_fire && dns_aw_needs_r;
  // An atomic with read data waiting in the decode register owns the read slot allocation
  // port: the selection comes from registers, not from the hand-over.
  assign dns_aw_r_pend    = dns_aw_txn_valid && dns_aw_needs_r;

  hk_wconv_dn_split #(
      .ADDR_W(ADDR_W),
      .NB_LOG(NB_LOG),
      .WB_LOG(WB_LOG),
      .NA_W  (NA_W),
      .PASS_W(AW_PS_W)
  ) u_aw_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (dns_aw_valid_s1),
      .in_ready_o     (dns_aw_ready_s1),
      .in_addr_i      (dns_aw_s1[AX_ADDR_LSB+:ADDR_W]),
      .in_len_i       (dns_aw_s1[AX_LEN_LSB+:HK_LEN_W]),
      .in_size_i      (dns_aw_s1[AX_SIZE_LSB+:HK_SIZE_W]),
      .in_burst_i     (dns_aw_s1[AX_BURST_LSB+:HK_BURST_W]),
      .in_lock_i      (dns_aw_s1[AX_LOCK_LSB+:HK_LOCK_W]),
      .in_pass_i      (dns_aw_s1[AX_PASS_LSB+:AW_PS_W]),
      .txn_ready_i    (dns_aw_txn_ready),
      .txn_valid_o    (dns_aw_txn_valid),
      .txn_fire_o     (dns_aw_txn_fire),
      .txn_pieces_m1_o(dns_aw_txn_pcs),
      .txn_addr_o     (dns_aw_txn_addr),
      .txn_mask_o     (dns_aw_txn_mask),
      .txn_size_o     (dns_aw_txn_size),
      .txn_burst_o    (dns_aw_txn_burst),
      .txn_pass_o     (dns_aw_txn_pass),
      .txn_xlost_o    (dns_aw_txn_xlost),
      .out_valid_o    (dns_aw_pc_valid),
      .out_ready_i    (dns_aw_pc_ready),
      .out_addr_o     (dns_aw_pc_addr),
      .out_len_o      (dns_aw_pc_len),
      .out_size_o     (dns_aw_pc_size),
      .out_burst_o    (dns_aw_pc_burst),
      .out_lock_o     (dns_aw_pc_lock),
      .out_pass_o     (dns_aw_pc_pass),
      .out_last_o     (dns_aw_pc_last_unused)
  );

  // A piece enters the AW output slice and the piece FIFO in the same cycle, so its W beats
  // can leave as soon as the AW is presented, before AWREADY.
  assign dns_aw_pc_ready = dns_aw_out_ready && dns_pf_ready;

  hk_reg_slice #(
      .W   (AW_W),
      .MODE(AW_M_MODE)
  ) u_aw_out_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(dns_aw_pc_valid && dns_pf_ready),
      .in_ready_o(dns_aw_out_ready),
      .in_data_i({
        dns_aw_pc_pass,
        dns_aw_pc_lock,
        dns_aw_pc_burst,
        dns_aw_pc_size,
        dns_aw_pc_len,
        dns_aw_pc_addr
      }),
      .out_valid_o(m_awvalid_o),
      .out_ready_i(m_awready_i),
      .out_data_o(dns_aw_out_s1)
  );

  assign m_awaddr_o   = dns_aw_out_s1[AX_ADDR_LSB+:ADDR_W];
  assign m_awlen_o    = dns_aw_out_s1[AX_LEN_LSB+:HK_LEN_W];
  assign m_awsize_o   = dns_aw_out_s1[AX_SIZE_LSB+:HK_SIZE_W];
  assign m_awburst_o  = dns_aw_out_s1[AX_BURST_LSB+:HK_BURST_W];
  assign m_awlock_o   = dns_aw_out_s1[AX_LOCK_LSB+:HK_LOCK_W];
  assign m_awcache_o  = dns_aw_out_s1[AX_PASS_LSB+PS_CACHE_LSB+:HK_CACHE_W];
  assign m_awprot_o   = dns_aw_out_s1[AX_PASS_LSB+PS_PROT_LSB+:HK_PROT_W];
  assign m_awqos_o    = dns_aw_out_s1[AX_PASS_LSB+PS_QOS_LSB+:HK_QOS_W];
  assign m_awregion_o = dns_aw_out_s1[AX_PASS_LSB+PS_REGION_LSB+:HK_REGION_W];
  assign m_awuser_o   = dns_aw_out_s1[AX_PASS_LSB+PS_USER_LSB+:USER_W];
  assign m_awid_o     = dns_aw_out_s1[AX_PASS_LSB+PS_ID_LSB+:ID_W];
  assign m_awatop_o   = dns_aw_out_s1[AX_PASS_LSB+PS_ATOP_LSB+:HK_ATOP_W];

  // W command FIFO (one entry per transaction) and piece FIFO (one length per piece).
  wire                         dns_wc_valid;
  wire [             WC_W-1:0] dns_wc;
  wire                         dns_wc_pop;
  (* unused *)
  wire [$clog2(MAX_OUT+1)-1:0] dns_wc_count_unused;  // fill level, not needed
  wire                         dns_pf_valid;
  wire [         HK_LEN_W-1:0] dns_pf_len;
  wire                         dns_pf_pop;
  (* unused *)
  wire [$clog2(MAX_OUT+1)-1:0] dns_pf_count_unused;  // fill level, not needed

  hk_fifo_sync #(
      .W    (WC_W),
      .DEPTH(MAX_OUT)
  ) u_wcmd_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(dns_aw_txn_fire),
      .in_ready_o(dns_wc_ready),
      .in_data_i({
        dns_aw_txn_xlost,
        dns_aw_txn_one,
        dns_aw_txn_burst,
        dns_aw_txn_size,
        dns_aw_txn_mask,
        dns_aw_txn_addr
      }),
      .out_valid_o(dns_wc_valid),
      .out_ready_i(dns_wc_pop),
      .out_data_o(dns_wc),
      .count_o(dns_wc_count_unused)
  );

  hk_fifo_sync #(
      .W    (HK_LEN_W),
      .DEPTH(MAX_OUT)
  ) u_piece_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dns_aw_pc_valid && dns_aw_out_ready),
      .in_ready_o (dns_pf_ready),
      .in_data_i  (dns_aw_pc_len),
      .out_valid_o(dns_pf_valid),
      .out_ready_i(dns_pf_pop),
      .out_data_o (dns_pf_len),
      .count_o    (dns_pf_count_unused)
  );

  // =======================================================================================
  // W: input slice, narrow beat select, output slice.
  // =======================================================================================
  wire [    SW_W-1:0] dns_w_s1;
  wire                dns_w_valid_s1;
  wire                dns_w_ready_s1;
  wire [S_DATA_W-1:0] dns_w_data_s1;
  wire [      WB-1:0] dns_w_strb_s1;
  wire                dns_w_last_s1;
  wire                dns_w_out_ready;
  reg                 dns_wk_valid_d;
  reg                 dns_wk_valid_q;
  reg  [    WC_W-1:0] dns_wk_q;
  wire                dns_wk_load;
  reg                 dns_wp_valid_d;
  reg                 dns_wp_valid_q;
  reg  [HK_LEN_W-1:0] dns_wp_len_q;
  wire                dns_wp_load;
  reg  [    NA_W-1:0] dns_w_addr_d;
  reg  [    NA_W-1:0] dns_w_addr_q;
  reg  [HK_LEN_W-1:0] dns_w_cnt_d;
  reg  [HK_LEN_W-1:0] dns_w_cnt_q;
  wire                dns_w_end;
  wire [    NA_W-1:0] dns_w_addr_nxt;
  wire [  LANE_W-1:0] dns_w_lane;
  reg  [M_DATA_W-1:0] dns_w_ndata;
  reg  [      NB-1:0] dns_w_nstrb;
  wire                dns_w_plast;
  wire                dns_w_tlast;
  wire                dns_w_next_beat;
  wire                dns_w_go;
  wire                dns_w_fire;

  hk_reg_slice #(
      .W   (SW_W),
      .MODE(W_S_MODE)
  ) u_w_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_wvalid_i),
      .in_ready_o (s_wready_o),
      .in_data_i  ({s_wlast_i, s_wstrb_i, s_wdata_i}),
      .out_valid_o(dns_w_valid_s1),
      .out_ready_i(dns_w_ready_s1),
      .out_data_o (dns_w_s1)
  );

  assign dns_w_data_s1 = dns_w_s1[0+:S_DATA_W];
  assign dns_w_strb_s1 = dns_w_s1[S_DATA_W+:WB];
  assign dns_w_last_s1 = dns_w_s1[S_DATA_W+WB];

  // The W command of the current transaction and the length of the current piece are held in
  // registers, loaded from their FIFOs when the walker is idle or takes the last beat of the
  // previous transaction or piece; the address register takes the start address with the
  // command. So the FIFO read multiplexers drive registers only, and back-to-back
  // transactions have no idle cycle.
  assign dns_wk_load = dns_wc_valid && (!dns_wk_valid_q || (dns_w_fire && dns_w_tlast));
  assign dns_wp_load = dns_pf_valid && (!dns_wp_valid_q || (dns_w_fire && dns_w_plast));
  assign dns_wc_pop = dns_wk_load;
  assign dns_pf_pop = dns_wp_load;

  assign dns_w_addr_nxt = wlk_next(
      dns_w_addr_q,
      dns_wk_q[WC_SIZE_LSB+:HK_SIZE_W],
      dns_wk_q[WC_BURST_LSB+:HK_BURST_W],
      dns_wk_q[WC_MASK_LSB+:NA_W]
  );
  assign dns_w_lane = dns_w_addr_q[NB_LOG+:LANE_W];

  always @(*) begin : p_w_lane
    integer l;
    dns_w_ndata = {M_DATA_W{1'b0}};
    dns_w_nstrb = {NB{1'b0}};
    for (l = 0; l < RATIO; l = l + 1) begin
      if (dns_w_lane == l[LANE_W-1:0]) begin
        dns_w_ndata = dns_w_ndata | dns_w_data_s1[l*M_DATA_W+:M_DATA_W];
        dns_w_nstrb = dns_w_nstrb | (dns_w_strb_s1[l*NB+:NB] & {NB{!dns_wk_q[WC_KILL_LSB]}});
      end
    end
  end

  // WLAST of a piece after its length; the wide beat is done at the end of its 2^size block,
  // or at the end of the burst (the piece ending with the upstream WLAST).
  assign dns_w_plast = (dns_w_cnt_q == dns_wp_len_q);
  assign dns_w_tlast = dns_w_plast && dns_w_last_s1;
  assign dns_w_end = wlk_end(dns_w_addr_q[WB_LOG-1:0], dns_wk_q[WC_SIZE_LSB+:HK_SIZE_W]);
  assign dns_w_next_beat = dns_w_tlast || (dns_w_end && !dns_wk_q[WC_ONE_LSB]);
  assign dns_w_go = dns_w_valid_s1 && dns_wk_valid_q && dns_wp_valid_q;
  assign dns_w_fire = dns_w_go && dns_w_out_ready;
  assign dns_w_ready_s1 = dns_wk_valid_q && dns_wp_valid_q && dns_w_out_ready && dns_w_next_beat;

  always @(*) begin
    dns_wk_valid_d = dns_wk_valid_q;
    if (dns_wk_load) begin
      dns_wk_valid_d = 1'b1;
    end else if (dns_w_fire && dns_w_tlast) begin
      dns_wk_valid_d = 1'b0;
    end
  end

  always @(*) begin
    dns_wp_valid_d = dns_wp_valid_q;
    if (dns_wp_load) begin
      dns_wp_valid_d = 1'b1;
    end else if (dns_w_fire && dns_w_plast) begin
      dns_wp_valid_d = 1'b0;
    end
  end

  always @(*) begin
    dns_w_cnt_d = dns_w_cnt_q;
    if (dns_w_fire) begin
      dns_w_cnt_d = dns_w_plast ? {HK_LEN_W{1'b0}} : (dns_w_cnt_q + 8'd1);
    end
  end

  always @(*) begin
    dns_w_addr_d = dns_w_addr_q;
    if (dns_wk_load) begin
      dns_w_addr_d = dns_wc[WC_ADDR_LSB+:NA_W];
    end else if (dns_w_fire) begin
      // FIXED: every upstream beat starts again at the start address.
      if ((dns_wk_q[WC_BURST_LSB+:HK_BURST_W] == HK_BURST_FIXED) && dns_w_next_beat) begin
        dns_w_addr_d = dns_wk_q[WC_ADDR_LSB+:NA_W];
      end else begin
        dns_w_addr_d = dns_w_addr_nxt;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dns_wk_valid_q <= 1'b0;
      dns_wp_valid_q <= 1'b0;
      dns_w_cnt_q    <= {HK_LEN_W{1'b0}};
    end else begin
      dns_wk_valid_q <= dns_wk_valid_d;
      dns_wp_valid_q <= dns_wp_valid_d;
      dns_w_cnt_q    <= dns_w_cnt_d;
    end
  end

  always @(posedge clk_i) begin
    if (dns_wk_load) begin
      dns_wk_q <= dns_wc;
    end
  end

  always @(posedge clk_i) begin
    if (dns_wp_load) begin
      dns_wp_len_q <= dns_pf_len;
    end
  end

  always @(posedge clk_i) begin
    if (dns_wk_load || dns_w_fire) begin
      dns_w_addr_q <= dns_w_addr_d;
    end
  end

  wire [MW_W-1:0] dns_w_out_s1;

  hk_reg_slice #(
      .W   (MW_W),
      .MODE(W_M_MODE)
  ) u_w_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dns_w_go),
      .in_ready_o (dns_w_out_ready),
      .in_data_i  ({dns_w_plast, dns_w_nstrb, dns_w_ndata}),
      .out_valid_o(m_wvalid_o),
      .out_ready_i(m_wready_i),
      .out_data_o (dns_w_out_s1)
  );

  assign m_wdata_o = dns_w_out_s1[0+:M_DATA_W];
  assign m_wstrb_o = dns_w_out_s1[M_DATA_W+:NB];
  assign m_wlast_o = dns_w_out_s1[M_DATA_W+NB];

  // =======================================================================================
  // B: input slice, slot lookup register, merge, output slice.
  // =======================================================================================
  wire [             B_W-1:0] dns_b_s1;
  wire                        dns_b_valid_s1;
  wire                        dns_b_ready_s1;
  wire [         MAX_OUT-1:0] dns_bs_lkp_oh;
  reg                         dns_b_lk_valid_q;
  reg  [         MAX_OUT-1:0] dns_b_lk_oh_q;
  reg  [             B_W-1:0] dns_b_lk_q;
  wire                        dns_b_lk_hit;
  wire                        dns_b_lk_done;
  wire                        dns_b_out_ready;
  reg  [MAX_OUT*HK_LEN_W-1:0] dns_bs_pcs_q;
  reg  [       MAX_OUT*2-1:0] dns_bs_rank_q;
  reg  [        HK_LEN_W-1:0] dns_bk_pcs;
  reg  [                 1:0] dns_bk_rank;
  wire [                 1:0] dns_bk_rank_new;
  wire                        dns_bk_last;
  wire                        dns_bk_fire;
  wire                        dns_b_free;

  hk_reg_slice #(
      .W   (B_W),
      .MODE(B_M_MODE)
  ) u_b_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_bvalid_i),
      .in_ready_o (m_bready_o),
      .in_data_i  ({m_bid_i, m_bresp_i}),
      .out_valid_o(dns_b_valid_s1),
      .out_ready_i(dns_b_ready_s1),
      .out_data_o (dns_b_s1)
  );

  hk_wconv_slots #(
      .N    (MAX_OUT),
      .ID_W (ID_W),
      .IDX_W(SLOT_IDX_W)
  ) u_wr_slots (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(dns_aw_txn_fire),
      .alloc_id_i   (dns_aw_txn_pass[PS_ID_LSB+:ID_W]),
      .alloc_ready_o(dns_bs_ready),
      .alloc_oh_o   (dns_bs_alloc_oh),
      .lkp_id_i     (dns_b_s1[HK_RESP_W+:ID_W]),
      .lkp_oh_o     (dns_bs_lkp_oh),
      .free_valid_i (dns_b_free),
      .free_oh_i    (dns_b_lk_oh_q)
  );

  assign dns_b_ready_s1 = !dns_b_lk_valid_q || dns_b_lk_done;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dns_b_lk_valid_q <= 1'b0;
    end else if (dns_b_ready_s1) begin
      dns_b_lk_valid_q <= dns_b_valid_s1;
    end
  end

  always @(posedge clk_i) begin
    if (dns_b_ready_s1 && dns_b_valid_s1) begin
      dns_b_lk_q    <= dns_b_s1;
      dns_b_lk_oh_q <= dns_bs_lkp_oh;
    end
  end

  assign dns_b_lk_hit = |dns_b_lk_oh_q;

  always @(*) begin : p_bk_sel
    integer i;
    dns_bk_pcs  = {HK_LEN_W{1'b0}};
    dns_bk_rank = 2'd0;
    for (i = 0; i < MAX_OUT; i = i + 1) begin
      if (dns_b_lk_oh_q[i]) begin
        dns_bk_pcs  = dns_bk_pcs | dns_bs_pcs_q[i*HK_LEN_W+:HK_LEN_W];
        dns_bk_rank = dns_bk_rank | dns_bs_rank_q[i*2+:2];
      end
    end
  end

  assign dns_bk_rank_new = rank_max(dns_bk_rank, rsp_rank(dns_b_lk_q[0+:HK_RESP_W]));
  assign dns_bk_last = (dns_bk_pcs == {HK_LEN_W{1'b0}});
  assign dns_bk_fire = dns_b_lk_valid_q && dns_b_lk_hit && (!dns_bk_last || dns_b_out_ready);
  // A B without an open write of its ID is dropped.
  assign dns_b_lk_done = dns_bk_fire || (dns_b_lk_valid_q && !dns_b_lk_hit);
  assign dns_b_free = dns_bk_fire && dns_bk_last;

  genvar g;
  generate
    for (g = 0; g < MAX_OUT; g = g + 1) begin : g_bslot
      always @(posedge clk_i) begin
        if (dns_aw_txn_fire && dns_bs_alloc_oh[g]) begin
          dns_bs_pcs_q[g*HK_LEN_W+:HK_LEN_W] <= dns_aw_txn_pcs;
          dns_bs_rank_q[g*2+:2]              <= RANK_BEST;
        end else if (dns_bk_fire && dns_b_lk_oh_q[g]) begin
          dns_bs_pcs_q[g*HK_LEN_W+:HK_LEN_W] <= dns_bk_pcs - 8'd1;
          dns_bs_rank_q[g*2+:2]              <= dns_bk_rank_new;
        end
      end
    end
  endgenerate

  wire [B_W-1:0] dns_b_out_s1;

  hk_reg_slice #(
      .W   (B_W),
      .MODE(B_S_MODE)
  ) u_b_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dns_b_lk_valid_q && dns_b_lk_hit && dns_bk_last),
      .in_ready_o (dns_b_out_ready),
      .in_data_i  ({dns_b_lk_q[HK_RESP_W+:ID_W], rsp_rank(dns_bk_rank_new)}),
      .out_valid_o(s_bvalid_o),
      .out_ready_i(s_bready_i),
      .out_data_o (dns_b_out_s1)
  );

  assign s_bresp_o = dns_b_out_s1[0+:HK_RESP_W];
  assign s_bid_o   = dns_b_out_s1[HK_RESP_W+:ID_W];

  // =======================================================================================
  // AR: input slice, splitter, output slice; a read slot is allocated per transaction.
  // =======================================================================================
  wire [      AR_W-1:0] dns_ar_s1;
  wire                  dns_ar_valid_s1;
  wire                  dns_ar_ready_s1;
  wire                  dns_ar_txn_ready;
  (* unused *)
  wire                  dns_ar_txn_valid_unused;  // the AR path needs only the hand-over
  (* unused *)
  wire                  dns_ar_txn_xlost_unused;  // a read that loses AxLOCK needs no action
  wire                  dns_ar_txn_fire;
  wire [  HK_LEN_W-1:0] dns_ar_txn_pcs;
  wire [      NA_W-1:0] dns_ar_txn_addr;
  wire [      NA_W-1:0] dns_ar_txn_mask;
  wire [ HK_SIZE_W-1:0] dns_ar_txn_size;
  wire [HK_BURST_W-1:0] dns_ar_txn_burst;
  // Only the ID of the passed fields is needed at allocation.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   AR_PS_W-1:0] dns_ar_txn_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  dns_ar_pc_valid;
  wire [    ADDR_W-1:0] dns_ar_pc_addr;
  wire [  HK_LEN_W-1:0] dns_ar_pc_len;
  wire [ HK_SIZE_W-1:0] dns_ar_pc_size;
  wire [HK_BURST_W-1:0] dns_ar_pc_burst;
  wire [ HK_LOCK_W-1:0] dns_ar_pc_lock;
  wire [   AR_PS_W-1:0] dns_ar_pc_pass;
  (* unused *)
  wire                  dns_ar_pc_last_unused;  // the R path ends a burst on RLAST
  wire                  dns_ar_out_ready;
  wire [      AR_W-1:0] dns_ar_out_s1;

  hk_reg_slice #(
      .W   (AR_W),
      .MODE(AR_S_MODE)
  ) u_ar_in_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(s_arvalid_i),
      .in_ready_o(s_arready_o),
      .in_data_i({
        s_arid_i,
        s_aruser_i,
        s_arregion_i,
        s_arqos_i,
        s_arprot_i,
        s_arcache_i,
        s_arlock_i,
        s_arburst_i,
        s_arsize_i,
        s_arlen_i,
        s_araddr_i
      }),
      .out_valid_o(dns_ar_valid_s1),
      .out_ready_i(dns_ar_ready_s1),
      .out_data_o(dns_ar_s1)
  );

  assign dns_ar_txn_ready = dns_rs_ready && !dns_aw_r_pend;

  hk_wconv_dn_split #(
      .ADDR_W(ADDR_W),
      .NB_LOG(NB_LOG),
      .WB_LOG(WB_LOG),
      .NA_W  (NA_W),
      .PASS_W(AR_PS_W)
  ) u_ar_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (dns_ar_valid_s1),
      .in_ready_o     (dns_ar_ready_s1),
      .in_addr_i      (dns_ar_s1[AX_ADDR_LSB+:ADDR_W]),
      .in_len_i       (dns_ar_s1[AX_LEN_LSB+:HK_LEN_W]),
      .in_size_i      (dns_ar_s1[AX_SIZE_LSB+:HK_SIZE_W]),
      .in_burst_i     (dns_ar_s1[AX_BURST_LSB+:HK_BURST_W]),
      .in_lock_i      (dns_ar_s1[AX_LOCK_LSB+:HK_LOCK_W]),
      .in_pass_i      (dns_ar_s1[AX_PASS_LSB+:AR_PS_W]),
      .txn_ready_i    (dns_ar_txn_ready),
      .txn_valid_o    (dns_ar_txn_valid_unused),
      .txn_fire_o     (dns_ar_txn_fire),
      .txn_pieces_m1_o(dns_ar_txn_pcs),
      .txn_addr_o     (dns_ar_txn_addr),
      .txn_mask_o     (dns_ar_txn_mask),
      .txn_size_o     (dns_ar_txn_size),
      .txn_burst_o    (dns_ar_txn_burst),
      .txn_pass_o     (dns_ar_txn_pass),
      .txn_xlost_o    (dns_ar_txn_xlost_unused),
      .out_valid_o    (dns_ar_pc_valid),
      .out_ready_i    (dns_ar_out_ready),
      .out_addr_o     (dns_ar_pc_addr),
      .out_len_o      (dns_ar_pc_len),
      .out_size_o     (dns_ar_pc_size),
      .out_burst_o    (dns_ar_pc_burst),
      .out_lock_o     (dns_ar_pc_lock),
      .out_pass_o     (dns_ar_pc_pass),
      .out_last_o     (dns_ar_pc_last_unused)
  );

  hk_reg_slice #(
      .W   (AR_W),
      .MODE(AR_M_MODE)
  ) u_ar_out_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(dns_ar_pc_valid),
      .in_ready_o(dns_ar_out_ready),
      .in_data_i({
        dns_ar_pc_pass,
        dns_ar_pc_lock,
        dns_ar_pc_burst,
        dns_ar_pc_size,
        dns_ar_pc_len,
        dns_ar_pc_addr
      }),
      .out_valid_o(m_arvalid_o),
      .out_ready_i(m_arready_i),
      .out_data_o(dns_ar_out_s1)
  );

  assign m_araddr_o   = dns_ar_out_s1[AX_ADDR_LSB+:ADDR_W];
  assign m_arlen_o    = dns_ar_out_s1[AX_LEN_LSB+:HK_LEN_W];
  assign m_arsize_o   = dns_ar_out_s1[AX_SIZE_LSB+:HK_SIZE_W];
  assign m_arburst_o  = dns_ar_out_s1[AX_BURST_LSB+:HK_BURST_W];
  assign m_arlock_o   = dns_ar_out_s1[AX_LOCK_LSB+:HK_LOCK_W];
  assign m_arcache_o  = dns_ar_out_s1[AX_PASS_LSB+PS_CACHE_LSB+:HK_CACHE_W];
  assign m_arprot_o   = dns_ar_out_s1[AX_PASS_LSB+PS_PROT_LSB+:HK_PROT_W];
  assign m_arqos_o    = dns_ar_out_s1[AX_PASS_LSB+PS_QOS_LSB+:HK_QOS_W];
  assign m_arregion_o = dns_ar_out_s1[AX_PASS_LSB+PS_REGION_LSB+:HK_REGION_W];
  assign m_aruser_o   = dns_ar_out_s1[AX_PASS_LSB+PS_USER_LSB+:USER_W];
  assign m_arid_o     = dns_ar_out_s1[AX_PASS_LSB+PS_ID_LSB+:ID_W];

  // =======================================================================================
  // R: input slice, slot lookup register, assembly in the slot's wide beat, output slice.
  // =======================================================================================
  wire                          dns_rs_alloc;
  wire [              ID_W-1:0] dns_rs_alloc_id;
  wire [          HK_LEN_W-1:0] dns_rs_alloc_pcs;
  wire [              NA_W-1:0] dns_rs_alloc_addr;
  wire [              NA_W-1:0] dns_rs_alloc_mask;
  wire [         HK_SIZE_W-1:0] dns_rs_alloc_size;
  wire [        HK_BURST_W-1:0] dns_rs_alloc_burst;
  wire                          dns_rs_alloc_one;
  wire [           MAX_OUT-1:0] dns_rs_lkp_oh;
  wire                          dns_r_free;
  wire [              MR_W-1:0] dns_r_s1;
  wire                          dns_r_valid_s1;
  wire                          dns_r_ready_s1;
  reg                           dns_r_run_q;
  reg                           dns_r_lk_valid_q;
  reg  [           MAX_OUT-1:0] dns_r_lk_oh_q;
  reg  [              MR_W-1:0] dns_r_lk_q;
  wire                          dns_r_lk_hit;
  wire                          dns_r_lk_done;
  wire [          M_DATA_W-1:0] dns_r_lk_data;
  wire [         HK_RESP_W-1:0] dns_r_lk_resp;
  wire                          dns_r_lk_last;
  wire [              ID_W-1:0] dns_r_lk_id;
  wire                          dns_r_out_ready;
  // Per-slot burst state and the wide beat being assembled.
  reg  [      MAX_OUT*NA_W-1:0] dns_rs_addr_q;
  reg  [      MAX_OUT*NA_W-1:0] dns_rs_start_q;
  reg  [      MAX_OUT*NA_W-1:0] dns_rs_mask_q;
  reg  [ MAX_OUT*HK_SIZE_W-1:0] dns_rs_size_q;
  reg  [MAX_OUT*HK_BURST_W-1:0] dns_rs_burst_q;
  reg  [           MAX_OUT-1:0] dns_rs_one_q;
  reg  [  MAX_OUT*HK_LEN_W-1:0] dns_rs_pcs_q;
  reg  [         MAX_OUT*2-1:0] dns_rs_rank_q;
  // Collected lanes of each slot's wide beat: one RAM per lane (hk_ram_2p, MAX_OUT words of
  // M_DATA_W bits), read with the lookup, written by the beat in the lookup register.
  wire [          S_DATA_W-1:0] dns_rs_lane_rdata;
  wire                          dns_rs_rd;
  wire [        SLOT_IDX_W-1:0] dns_rs_raddr;
  wire [        SLOT_IDX_W-1:0] dns_rs_waddr;
  wire                          dns_rs_wr;
  reg                           dns_rs_fwd_q;
  reg  [            LANE_W-1:0] dns_rs_fwd_lane_q;
  reg  [          M_DATA_W-1:0] dns_rs_fwd_data_q;
  // State of the slot of the beat in the lookup register.
  reg  [              NA_W-1:0] dns_rk_addr;
  reg  [              NA_W-1:0] dns_rk_start;
  reg  [              NA_W-1:0] dns_rk_mask;
  reg  [         HK_SIZE_W-1:0] dns_rk_size;
  reg  [        HK_BURST_W-1:0] dns_rk_burst;
  reg                           dns_rk_one;
  reg  [          HK_LEN_W-1:0] dns_rk_pcs;
  reg  [                   1:0] dns_rk_rank;
  reg  [          S_DATA_W-1:0] dns_rk_data;
  wire [              NA_W-1:0] dns_rk_addr_nxt;
  wire [            LANE_W-1:0] dns_rk_lane;
  reg  [          S_DATA_W-1:0] dns_rk_wdata;
  reg  [             RATIO-1:0] dns_rk_lvld;
  reg  [             RATIO-1:0] dns_rk_lvld_new;
  reg  [     MAX_OUT*RATIO-1:0] dns_rs_lvld_q;
  wire [                   1:0] dns_rk_rank_new;
  wire                          dns_rk_tlast;
  wire                          dns_rk_end;
  wire                          dns_rk_send;
  wire                          dns_rk_fire;

  assign dns_rs_alloc = dns_aw_r_alloc || dns_ar_txn_fire;
  assign dns_rs_alloc_id = dns_aw_r_pend ? dns_aw_txn_pass[PS_ID_LSB+:ID_W] :
      dns_ar_txn_pass[PS_ID_LSB+:ID_W];
  assign dns_rs_alloc_pcs = dns_aw_r_pend ? dns_aw_txn_pcs : dns_ar_txn_pcs;
  assign dns_rs_alloc_addr = dns_aw_r_pend ? dns_aw_txn_addr : dns_ar_txn_addr;
  assign dns_rs_alloc_mask = dns_aw_r_pend ? dns_aw_txn_mask : dns_ar_txn_mask;
  assign dns_rs_alloc_size = dns_aw_r_pend ? dns_aw_txn_size : dns_ar_txn_size;
  assign dns_rs_alloc_burst = dns_aw_r_pend ? dns_aw_txn_burst : dns_ar_txn_burst;
  assign dns_rs_alloc_one = wrap_one(dns_rs_alloc_burst, dns_rs_alloc_size, dns_rs_alloc_mask);

  hk_reg_slice #(
      .W   (MR_W),
      .MODE(R_M_MODE)
  ) u_r_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_rvalid_i),
      .in_ready_o (m_rready_o),
      .in_data_i  ({m_rid_i, m_rlast_i, m_rresp_i, m_rdata_i}),
      .out_valid_o(dns_r_valid_s1),
      .out_ready_i(dns_r_ready_s1),
      .out_data_o (dns_r_s1)
  );

  hk_wconv_slots #(
      .N    (MAX_OUT),
      .ID_W (ID_W),
      .IDX_W(SLOT_IDX_W)
  ) u_rd_slots (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(dns_rs_alloc),
      .alloc_id_i   (dns_rs_alloc_id),
      .alloc_ready_o(dns_rs_ready),
      .alloc_oh_o   (dns_rs_alloc_oh),
      .lkp_id_i     (dns_r_s1[M_DATA_W+HK_RESP_W+1+:ID_W]),
      .lkp_oh_o     (dns_rs_lkp_oh),
      .free_valid_i (dns_r_free),
      .free_oh_i    (dns_r_lk_oh_q)
  );

  // Out of reset: reset clears the flag and the first clock edge after the release sets it.
  // With the R input slice bypassed, dns_r_ready_s1 is the RREADY pin of a subordinate port,
  // whose subordinate may present a beat from that edge on: the lookup register takes nothing
  // until then. The reset net reaches the flag's reset pin only.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dns_r_run_q <= 1'b0;
    end else begin
      dns_r_run_q <= 1'b1;
    end
  end

  assign dns_r_ready_s1 = dns_r_run_q && (!dns_r_lk_valid_q || dns_r_lk_done);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dns_r_lk_valid_q <= 1'b0;
    end else if (dns_r_ready_s1) begin
      dns_r_lk_valid_q <= dns_r_valid_s1;
    end
  end

  always @(posedge clk_i) begin
    if (dns_r_ready_s1 && dns_r_valid_s1) begin
      dns_r_lk_q    <= dns_r_s1;
      dns_r_lk_oh_q <= dns_rs_lkp_oh;
    end
  end

  assign dns_r_lk_data = dns_r_lk_q[0+:M_DATA_W];
  assign dns_r_lk_resp = dns_r_lk_q[M_DATA_W+:HK_RESP_W];
  assign dns_r_lk_last = dns_r_lk_q[M_DATA_W+HK_RESP_W];
  assign dns_r_lk_id   = dns_r_lk_q[M_DATA_W+HK_RESP_W+1+:ID_W];
  assign dns_r_lk_hit  = |dns_r_lk_oh_q;

  always @(*) begin : p_rk_sel
    integer i;
    dns_rk_addr  = {NA_W{1'b0}};
    dns_rk_start = {NA_W{1'b0}};
    dns_rk_mask  = {NA_W{1'b0}};
    dns_rk_size  = {HK_SIZE_W{1'b0}};
    dns_rk_burst = {HK_BURST_W{1'b0}};
    dns_rk_one   = 1'b0;
    dns_rk_pcs   = {HK_LEN_W{1'b0}};
    dns_rk_rank  = 2'd0;
    dns_rk_lvld  = {RATIO{1'b0}};
    for (i = 0; i < MAX_OUT; i = i + 1) begin
      if (dns_r_lk_oh_q[i]) begin
        dns_rk_addr  = dns_rk_addr | dns_rs_addr_q[i*NA_W+:NA_W];
        dns_rk_start = dns_rk_start | dns_rs_start_q[i*NA_W+:NA_W];
        dns_rk_mask  = dns_rk_mask | dns_rs_mask_q[i*NA_W+:NA_W];
        dns_rk_size  = dns_rk_size | dns_rs_size_q[i*HK_SIZE_W+:HK_SIZE_W];
        dns_rk_burst = dns_rk_burst | dns_rs_burst_q[i*HK_BURST_W+:HK_BURST_W];
        dns_rk_one   = dns_rk_one | dns_rs_one_q[i];
        dns_rk_pcs   = dns_rk_pcs | dns_rs_pcs_q[i*HK_LEN_W+:HK_LEN_W];
        dns_rk_rank  = dns_rk_rank | dns_rs_rank_q[i*2+:2];
        dns_rk_lvld  = dns_rk_lvld | dns_rs_lvld_q[i*RATIO+:RATIO];
      end
    end
  end

  assign dns_rk_addr_nxt = wlk_next(dns_rk_addr, dns_rk_size, dns_rk_burst, dns_rk_mask);
  assign dns_rk_lane = dns_rk_addr[NB_LOG+:LANE_W];

  // Slot lane RAMs. A narrow beat that does not end its wide beat writes its lane of its slot
  // (the lanes of a wide beat that is sent are not kept). The next beat's lanes are read in
  // the cycle it enters the lookup register, by the slot that the lookup gives, so they are
  // ready with it. Hazard: when the beat leaving the lookup register writes the slot that the
  // entering beat reads at the same edge, the RAM returns the old word; the written lane is
  // then taken from a forwarding register (only that beat can write the slot meanwhile: a
  // slot's beats pass the lookup register one at a time). The lane-valid flags are flops, so
  // an unwritten or stale lane is masked to zero.
  assign dns_rs_rd = dns_r_ready_s1 && dns_r_valid_s1;
  assign dns_rs_raddr = oh_index(dns_rs_lkp_oh);
  assign dns_rs_wr = dns_rk_fire && !dns_rk_send;
  assign dns_rs_waddr = oh_index(dns_r_lk_oh_q);

  generate
    for (g = 0; g < RATIO; g = g + 1) begin : g_rlane
      hk_ram_2p #(
          .DEPTH(MAX_OUT),
          .W    (M_DATA_W)
      ) u_lane_ram (
          .clk_i  (clk_i),
          .we_i   (dns_rs_wr && (dns_rk_lane == g[LANE_W-1:0])),
          .waddr_i(dns_rs_waddr),
          .wdata_i(dns_r_lk_data),
          .re_i   (dns_rs_rd),
          .raddr_i(dns_rs_raddr),
          .rdata_o(dns_rs_lane_rdata[g*M_DATA_W+:M_DATA_W])
      );
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dns_rs_fwd_q <= 1'b0;
    end else if (dns_rs_rd) begin
      dns_rs_fwd_q <= dns_rs_wr && (dns_rs_waddr == dns_rs_raddr);
    end
  end

  always @(posedge clk_i) begin
    if (dns_rs_rd && dns_rs_wr) begin
      dns_rs_fwd_lane_q <= dns_rk_lane;
      dns_rs_fwd_data_q <= dns_r_lk_data;
    end
  end

  always @(*) begin : p_rk_data
    integer l;
    for (l = 0; l < RATIO; l = l + 1) begin
      if (dns_rs_fwd_q && (dns_rs_fwd_lane_q == l[LANE_W-1:0])) begin
        dns_rk_data[l*M_DATA_W+:M_DATA_W] = dns_rs_fwd_data_q;
      end else begin
        dns_rk_data[l*M_DATA_W+:M_DATA_W] = dns_rs_lane_rdata[l*M_DATA_W+:M_DATA_W];
      end
    end
  end

  // The wide beat: the lanes collected so far, with this narrow beat on its own lane. Lanes
  // that no narrow beat of this wide beat wrote are zero, so that no data of an earlier
  // transaction of the slot (another manager's, on a subordinate port) leaves on them.
  always @(*) begin : p_rk_lane
    integer l;
    for (l = 0; l < RATIO; l = l + 1) begin
      if (dns_rk_lane == l[LANE_W-1:0]) begin
        dns_rk_wdata[l*M_DATA_W+:M_DATA_W] = dns_r_lk_data;
        dns_rk_lvld_new[l] = 1'b1;
      end else begin
        dns_rk_wdata[l*M_DATA_W+:M_DATA_W] = dns_rk_data[l*M_DATA_W+:M_DATA_W] &
            {M_DATA_W{dns_rk_lvld[l]}};
        dns_rk_lvld_new[l] = dns_rk_lvld[l];
      end
    end
  end

  assign dns_rk_rank_new = rank_max(dns_rk_rank, rsp_rank(dns_r_lk_resp));
  // The last narrow beat of the transaction: RLAST of its last piece.
  assign dns_rk_tlast = dns_r_lk_last && (dns_rk_pcs == {HK_LEN_W{1'b0}});
  assign dns_rk_end = wlk_end(dns_rk_addr[WB_LOG-1:0], dns_rk_size);
  assign dns_rk_send = dns_rk_tlast || (dns_rk_end && !dns_rk_one);
  assign dns_rk_fire = dns_r_lk_valid_q && dns_r_lk_hit && (!dns_rk_send || dns_r_out_ready);
  // A beat without an open transaction of its ID is dropped.
  assign dns_r_lk_done = dns_rk_fire || (dns_r_lk_valid_q && !dns_r_lk_hit);
  assign dns_r_free = dns_rk_fire && dns_rk_tlast;

  generate
    for (g = 0; g < MAX_OUT; g = g + 1) begin : g_rslot
      always @(posedge clk_i) begin
        if (dns_rs_alloc && dns_rs_alloc_oh[g]) begin
          dns_rs_start_q[g*NA_W+:NA_W]             <= dns_rs_alloc_addr;
          dns_rs_mask_q[g*NA_W+:NA_W]              <= dns_rs_alloc_mask;
          dns_rs_size_q[g*HK_SIZE_W+:HK_SIZE_W]    <= dns_rs_alloc_size;
          dns_rs_burst_q[g*HK_BURST_W+:HK_BURST_W] <= dns_rs_alloc_burst;
          dns_rs_one_q[g]                          <= dns_rs_alloc_one;
        end
      end
      always @(posedge clk_i) begin
        if (dns_rs_alloc && dns_rs_alloc_oh[g]) begin
          dns_rs_addr_q[g*NA_W+:NA_W]        <= dns_rs_alloc_addr;
          dns_rs_pcs_q[g*HK_LEN_W+:HK_LEN_W] <= dns_rs_alloc_pcs;
          dns_rs_rank_q[g*2+:2]              <= RANK_BEST;
          dns_rs_lvld_q[g*RATIO+:RATIO]      <= {RATIO{1'b0}};
        end else if (dns_rk_fire && dns_r_lk_oh_q[g]) begin
          dns_rs_lvld_q[g*RATIO+:RATIO] <= dns_rk_send ? {RATIO{1'b0}} : dns_rk_lvld_new;
          // FIXED: every upstream beat starts again at the start address.
          if ((dns_rk_burst == HK_BURST_FIXED) && dns_rk_send) begin
            dns_rs_addr_q[g*NA_W+:NA_W] <= dns_rk_start;
          end else begin
            dns_rs_addr_q[g*NA_W+:NA_W] <= dns_rk_addr_nxt;
          end
          if (dns_r_lk_last) begin
            dns_rs_pcs_q[g*HK_LEN_W+:HK_LEN_W] <= dns_rk_pcs - 8'd1;
          end
          dns_rs_rank_q[g*2+:2] <= dns_rk_send ? RANK_BEST : dns_rk_rank_new;
        end
      end
    end
  endgenerate

  wire [SR_W-1:0] dns_r_out_s1;

  hk_reg_slice #(
      .W   (SR_W),
      .MODE(R_S_MODE)
  ) u_r_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dns_r_lk_valid_q && dns_r_lk_hit && dns_rk_send),
      .in_ready_o (dns_r_out_ready),
      .in_data_i  ({dns_r_lk_id, dns_rk_tlast, rsp_rank(dns_rk_rank_new), dns_rk_wdata}),
      .out_valid_o(s_rvalid_o),
      .out_ready_i(s_rready_i),
      .out_data_o (dns_r_out_s1)
  );

  assign s_rdata_o = dns_r_out_s1[0+:S_DATA_W];
  assign s_rresp_o = dns_r_out_s1[S_DATA_W+:HK_RESP_W];
  assign s_rlast_o = dns_r_out_s1[S_DATA_W+HK_RESP_W];
  assign s_rid_o   = dns_r_out_s1[S_DATA_W+HK_RESP_W+1+:ID_W];

endmodule

`default_nettype wire
