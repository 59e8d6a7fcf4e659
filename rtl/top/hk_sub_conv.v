// hk_sub_conv: port-side conversion of one subordinate port, between hk_sub_port and the
// top-level pins. Function: where PORT_DATA_W differs from FAB_DATA_W, an hk_axi_upsizer or
// hk_axi_downsizer converts from the fabric width on the fabric clock; then, with ASYNC = 1,
// an hk_axi_cdc takes the five channels to the subordinate's clock (port_clk_i). A
// synchronous port at the fabric width is wired through.
// Latency: the sum of the instantiated units' latencies (doc/units/wconv.rst, cdc.rst); zero
// when nothing is instantiated.
// Handshakes: AXI valid/ready on both sides; s_* in the fabric clock domain, m_* in the port
// clock domain (the fabric clock for a synchronous port).
// Resets: port_rst_ni and fab_rst_ni are released synchronously to their own clocks (the
// caller's hk_reset_sync outputs); port_rst_ni may be asserted alone (hk_axi_cdc's
// one-sided reset). A synchronous port uses fab_rst_ni only.
// Parameters: ID_W 1..32; PORT_DATA_W and FAB_DATA_W 32..512, powers of two; ASYNC 0 or 1;
// CONV_SLICE: the width converter's {M_SLICE, S_SLICE} (checked by the converter).
`default_nettype none

module hk_sub_conv #(
    parameter integer       ID_W        = 4,
    parameter integer       ADDR_W      = 32,
    parameter integer       USER_W      = 1,
    parameter integer       PORT_DATA_W = 64,
    parameter integer       FAB_DATA_W  = 64,
    parameter integer       ASYNC       = 0,
    parameter integer       MAX_OUT     = 8,
    parameter integer       CDC_DEPTH   = 8,
    parameter         [9:0] CONV_SLICE  = 10'b11111_11111
) (
    // Clocks and resets
    port_clk_i,
    port_rst_ni,
    fab_clk_i,
    fab_rst_ni,
    // Upstream AXI (towards the manager)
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
    s_wvalid_i,
    s_wready_o,
    s_wdata_i,
    s_wstrb_i,
    s_wlast_i,
    s_bvalid_o,
    s_bready_i,
    s_bid_o,
    s_bresp_o,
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
    s_rvalid_o,
    s_rready_i,
    s_rid_o,
    s_rdata_o,
    s_rresp_o,
    s_rlast_o,
    // Downstream AXI (towards the subordinate)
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
    m_wvalid_o,
    m_wready_i,
    m_wdata_o,
    m_wstrb_o,
    m_wlast_o,
    m_bvalid_i,
    m_bready_o,
    m_bid_i,
    m_bresp_i,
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
    m_rvalid_i,
    m_rready_o,
    m_rid_i,
    m_rdata_i,
    m_rresp_i,
    m_rlast_i,
    // Status of the clock converter (fabric clock)
    port_down_o,
    port_wr_out_o,
    port_rd_out_o
);

  `include "hk_axi_defs.vh"

  // Clocks and resets
  /* verilator lint_off UNUSEDSIGNAL */
  input wire port_clk_i;  // port clock (asynchronous ports only)
  input wire port_rst_ni;  // port reset, active low (asynchronous ports only)
  input wire fab_clk_i;  // fabric clock (used by the converters)
  input wire fab_rst_ni;  // fabric reset, active low
  /* verilator lint_on UNUSEDSIGNAL */
  // Upstream AXI (towards the manager)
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
  input wire s_wvalid_i;  // WVALID
  output wire s_wready_o;  // WREADY
  input wire [FAB_DATA_W-1:0] s_wdata_i;  // WDATA
  input wire [FAB_DATA_W/8-1:0] s_wstrb_i;  // WSTRB
  input wire s_wlast_i;  // WLAST
  output wire s_bvalid_o;  // BVALID
  input wire s_bready_i;  // BREADY
  output wire [ID_W-1:0] s_bid_o;  // BID
  output wire [HK_RESP_W-1:0] s_bresp_o;  // BRESP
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
  output wire s_rvalid_o;  // RVALID
  input wire s_rready_i;  // RREADY
  output wire [ID_W-1:0] s_rid_o;  // RID
  output wire [FAB_DATA_W-1:0] s_rdata_o;  // RDATA
  output wire [HK_RESP_W-1:0] s_rresp_o;  // RRESP
  output wire s_rlast_o;  // RLAST
  // Downstream AXI (towards the subordinate)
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
  output wire m_wvalid_o;  // WVALID
  input wire m_wready_i;  // WREADY
  output wire [PORT_DATA_W-1:0] m_wdata_o;  // WDATA
  output wire [PORT_DATA_W/8-1:0] m_wstrb_o;  // WSTRB
  output wire m_wlast_o;  // WLAST
  input wire m_bvalid_i;  // BVALID
  output wire m_bready_o;  // BREADY
  input wire [ID_W-1:0] m_bid_i;  // BID
  input wire [HK_RESP_W-1:0] m_bresp_i;  // BRESP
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
  input wire m_rvalid_i;  // RVALID
  output wire m_rready_o;  // RREADY
  input wire [ID_W-1:0] m_rid_i;  // RID
  input wire [PORT_DATA_W-1:0] m_rdata_i;  // RDATA
  input wire [HK_RESP_W-1:0] m_rresp_i;  // RRESP
  input wire m_rlast_i;  // RLAST
  // Status of the clock converter (fabric clock); zero for a synchronous port
  output wire port_down_o;  // the port is in reset or its restart is not complete
  output wire [$clog2(MAX_OUT+1)-1:0] port_wr_out_o;  // writes in flight through the port
  output wire [$clog2(MAX_OUT+1)-1:0] port_rd_out_o;  // reads in flight through the port

  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  generate
    if ((PORT_DATA_W < 32) || (PORT_DATA_W > 512) ||
        ((PORT_DATA_W & (PORT_DATA_W - 1)) != 0)) begin : g_err_port_w
      initial begin
        $display("ERROR: hk_sub_conv: PORT_DATA_W = %0d must be a power of two, 32..512",
                 PORT_DATA_W);
        $finish;
      end
    end
    if ((FAB_DATA_W < 32) || (FAB_DATA_W > 512) ||
        ((FAB_DATA_W & (FAB_DATA_W - 1)) != 0)) begin : g_err_fab_w
      initial begin
        $display("ERROR: hk_sub_conv: FAB_DATA_W = %0d must be a power of two, 32..512",
                 FAB_DATA_W);
        $finish;
      end
    end
    if ((ASYNC != 0) && (ASYNC != 1)) begin : g_err_async
      initial begin
        $display("ERROR: hk_sub_conv: ASYNC = %0d must be 0 or 1", ASYNC);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Between the clock converter and the width converter (port width).
  // ---------------------------------------------------------------------------------------
  wire scv_c_awvalid;
  wire scv_c_awready;
  wire [ID_W-1:0] scv_c_awid;
  wire [ADDR_W-1:0] scv_c_awaddr;
  wire [HK_LEN_W-1:0] scv_c_awlen;
  wire [HK_SIZE_W-1:0] scv_c_awsize;
  wire [HK_BURST_W-1:0] scv_c_awburst;
  wire [HK_LOCK_W-1:0] scv_c_awlock;
  wire [HK_CACHE_W-1:0] scv_c_awcache;
  wire [HK_PROT_W-1:0] scv_c_awprot;
  wire [HK_QOS_W-1:0] scv_c_awqos;
  wire [HK_REGION_W-1:0] scv_c_awregion;
  wire [USER_W-1:0] scv_c_awuser;
  wire [HK_ATOP_W-1:0] scv_c_awatop;
  wire scv_c_wvalid;
  wire scv_c_wready;
  wire [PORT_DATA_W-1:0] scv_c_wdata;
  wire [PORT_DATA_W/8-1:0] scv_c_wstrb;
  wire scv_c_wlast;
  wire scv_c_bvalid;
  wire scv_c_bready;
  wire [ID_W-1:0] scv_c_bid;
  wire [HK_RESP_W-1:0] scv_c_bresp;
  wire scv_c_arvalid;
  wire scv_c_arready;
  wire [ID_W-1:0] scv_c_arid;
  wire [ADDR_W-1:0] scv_c_araddr;
  wire [HK_LEN_W-1:0] scv_c_arlen;
  wire [HK_SIZE_W-1:0] scv_c_arsize;
  wire [HK_BURST_W-1:0] scv_c_arburst;
  wire [HK_LOCK_W-1:0] scv_c_arlock;
  wire [HK_CACHE_W-1:0] scv_c_arcache;
  wire [HK_PROT_W-1:0] scv_c_arprot;
  wire [HK_QOS_W-1:0] scv_c_arqos;
  wire [HK_REGION_W-1:0] scv_c_arregion;
  wire [USER_W-1:0] scv_c_aruser;
  wire scv_c_rvalid;
  wire scv_c_rready;
  wire [ID_W-1:0] scv_c_rid;
  wire [PORT_DATA_W-1:0] scv_c_rdata;
  wire [HK_RESP_W-1:0] scv_c_rresp;
  wire scv_c_rlast;

  // ---------------------------------------------------------------------------------------
  // Width converter on the fabric clock: fabric width to the port width.
  // ---------------------------------------------------------------------------------------
  generate
    if (FAB_DATA_W < PORT_DATA_W) begin : g_upsize
      hk_axi_upsizer #(
          .ID_W    (ID_W),
          .ADDR_W  (ADDR_W),
          .USER_W  (USER_W),
          .S_DATA_W(FAB_DATA_W),
          .M_DATA_W(PORT_DATA_W),
          .MAX_OUT (MAX_OUT),
          .S_SLICE (CONV_SLICE[4:0]),
          .M_SLICE (CONV_SLICE[9:5])
      ) u_wconv (
          .clk_i       (fab_clk_i),
          .rst_ni      (fab_rst_ni),
          .s_awvalid_i (s_awvalid_i),
          .s_awready_o (s_awready_o),
          .s_awid_i    (s_awid_i),
          .s_awaddr_i  (s_awaddr_i),
          .s_awlen_i   (s_awlen_i),
          .s_awsize_i  (s_awsize_i),
          .s_awburst_i (s_awburst_i),
          .s_awlock_i  (s_awlock_i),
          .s_awcache_i (s_awcache_i),
          .s_awprot_i  (s_awprot_i),
          .s_awqos_i   (s_awqos_i),
          .s_awregion_i(s_awregion_i),
          .s_awuser_i  (s_awuser_i),
          .s_awatop_i  (s_awatop_i),
          .s_wvalid_i  (s_wvalid_i),
          .s_wready_o  (s_wready_o),
          .s_wdata_i   (s_wdata_i),
          .s_wstrb_i   (s_wstrb_i),
          .s_wlast_i   (s_wlast_i),
          .s_bvalid_o  (s_bvalid_o),
          .s_bready_i  (s_bready_i),
          .s_bid_o     (s_bid_o),
          .s_bresp_o   (s_bresp_o),
          .s_arvalid_i (s_arvalid_i),
          .s_arready_o (s_arready_o),
          .s_arid_i    (s_arid_i),
          .s_araddr_i  (s_araddr_i),
          .s_arlen_i   (s_arlen_i),
          .s_arsize_i  (s_arsize_i),
          .s_arburst_i (s_arburst_i),
          .s_arlock_i  (s_arlock_i),
          .s_arcache_i (s_arcache_i),
          .s_arprot_i  (s_arprot_i),
          .s_arqos_i   (s_arqos_i),
          .s_arregion_i(s_arregion_i),
          .s_aruser_i  (s_aruser_i),
          .s_rvalid_o  (s_rvalid_o),
          .s_rready_i  (s_rready_i),
          .s_rid_o     (s_rid_o),
          .s_rdata_o   (s_rdata_o),
          .s_rresp_o   (s_rresp_o),
          .s_rlast_o   (s_rlast_o),
          .m_awvalid_o (scv_c_awvalid),
          .m_awready_i (scv_c_awready),
          .m_awid_o    (scv_c_awid),
          .m_awaddr_o  (scv_c_awaddr),
          .m_awlen_o   (scv_c_awlen),
          .m_awsize_o  (scv_c_awsize),
          .m_awburst_o (scv_c_awburst),
          .m_awlock_o  (scv_c_awlock),
          .m_awcache_o (scv_c_awcache),
          .m_awprot_o  (scv_c_awprot),
          .m_awqos_o   (scv_c_awqos),
          .m_awregion_o(scv_c_awregion),
          .m_awuser_o  (scv_c_awuser),
          .m_awatop_o  (scv_c_awatop),
          .m_wvalid_o  (scv_c_wvalid),
          .m_wready_i  (scv_c_wready),
          .m_wdata_o   (scv_c_wdata),
          .m_wstrb_o   (scv_c_wstrb),
          .m_wlast_o   (scv_c_wlast),
          .m_bvalid_i  (scv_c_bvalid),
          .m_bready_o  (scv_c_bready),
          .m_bid_i     (scv_c_bid),
          .m_bresp_i   (scv_c_bresp),
          .m_arvalid_o (scv_c_arvalid),
          .m_arready_i (scv_c_arready),
          .m_arid_o    (scv_c_arid),
          .m_araddr_o  (scv_c_araddr),
          .m_arlen_o   (scv_c_arlen),
          .m_arsize_o  (scv_c_arsize),
          .m_arburst_o (scv_c_arburst),
          .m_arlock_o  (scv_c_arlock),
          .m_arcache_o (scv_c_arcache),
          .m_arprot_o  (scv_c_arprot),
          .m_arqos_o   (scv_c_arqos),
          .m_arregion_o(scv_c_arregion),
          .m_aruser_o  (scv_c_aruser),
          .m_rvalid_i  (scv_c_rvalid),
          .m_rready_o  (scv_c_rready),
          .m_rid_i     (scv_c_rid),
          .m_rdata_i   (scv_c_rdata),
          .m_rresp_i   (scv_c_rresp),
          .m_rlast_i   (scv_c_rlast)
      );
    end else if (FAB_DATA_W > PORT_DATA_W) begin : g_downsize
      hk_axi_downsizer #(
          .ID_W    (ID_W),
          .ADDR_W  (ADDR_W),
          .USER_W  (USER_W),
          .S_DATA_W(FAB_DATA_W),
          .M_DATA_W(PORT_DATA_W),
          .MAX_OUT (MAX_OUT),
          .S_SLICE (CONV_SLICE[4:0]),
          .M_SLICE (CONV_SLICE[9:5])
      ) u_wconv (
          .clk_i       (fab_clk_i),
          .rst_ni      (fab_rst_ni),
          .s_awvalid_i (s_awvalid_i),
          .s_awready_o (s_awready_o),
          .s_awid_i    (s_awid_i),
          .s_awaddr_i  (s_awaddr_i),
          .s_awlen_i   (s_awlen_i),
          .s_awsize_i  (s_awsize_i),
          .s_awburst_i (s_awburst_i),
          .s_awlock_i  (s_awlock_i),
          .s_awcache_i (s_awcache_i),
          .s_awprot_i  (s_awprot_i),
          .s_awqos_i   (s_awqos_i),
          .s_awregion_i(s_awregion_i),
          .s_awuser_i  (s_awuser_i),
          .s_awatop_i  (s_awatop_i),
          .s_wvalid_i  (s_wvalid_i),
          .s_wready_o  (s_wready_o),
          .s_wdata_i   (s_wdata_i),
          .s_wstrb_i   (s_wstrb_i),
          .s_wlast_i   (s_wlast_i),
          .s_bvalid_o  (s_bvalid_o),
          .s_bready_i  (s_bready_i),
          .s_bid_o     (s_bid_o),
          .s_bresp_o   (s_bresp_o),
          .s_arvalid_i (s_arvalid_i),
          .s_arready_o (s_arready_o),
          .s_arid_i    (s_arid_i),
          .s_araddr_i  (s_araddr_i),
          .s_arlen_i   (s_arlen_i),
          .s_arsize_i  (s_arsize_i),
          .s_arburst_i (s_arburst_i),
          .s_arlock_i  (s_arlock_i),
          .s_arcache_i (s_arcache_i),
          .s_arprot_i  (s_arprot_i),
          .s_arqos_i   (s_arqos_i),
          .s_arregion_i(s_arregion_i),
          .s_aruser_i  (s_aruser_i),
          .s_rvalid_o  (s_rvalid_o),
          .s_rready_i  (s_rready_i),
          .s_rid_o     (s_rid_o),
          .s_rdata_o   (s_rdata_o),
          .s_rresp_o   (s_rresp_o),
          .s_rlast_o   (s_rlast_o),
          .m_awvalid_o (scv_c_awvalid),
          .m_awready_i (scv_c_awready),
          .m_awid_o    (scv_c_awid),
          .m_awaddr_o  (scv_c_awaddr),
          .m_awlen_o   (scv_c_awlen),
          .m_awsize_o  (scv_c_awsize),
          .m_awburst_o (scv_c_awburst),
          .m_awlock_o  (scv_c_awlock),
          .m_awcache_o (scv_c_awcache),
          .m_awprot_o  (scv_c_awprot),
          .m_awqos_o   (scv_c_awqos),
          .m_awregion_o(scv_c_awregion),
          .m_awuser_o  (scv_c_awuser),
          .m_awatop_o  (scv_c_awatop),
          .m_wvalid_o  (scv_c_wvalid),
          .m_wready_i  (scv_c_wready),
          .m_wdata_o   (scv_c_wdata),
          .m_wstrb_o   (scv_c_wstrb),
          .m_wlast_o   (scv_c_wlast),
          .m_bvalid_i  (scv_c_bvalid),
          .m_bready_o  (scv_c_bready),
          .m_bid_i     (scv_c_bid),
          .m_bresp_i   (scv_c_bresp),
          .m_arvalid_o (scv_c_arvalid),
          .m_arready_i (scv_c_arready),
          .m_arid_o    (scv_c_arid),
          .m_araddr_o  (scv_c_araddr),
          .m_arlen_o   (scv_c_arlen),
          .m_arsize_o  (scv_c_arsize),
          .m_arburst_o (scv_c_arburst),
          .m_arlock_o  (scv_c_arlock),
          .m_arcache_o (scv_c_arcache),
          .m_arprot_o  (scv_c_arprot),
          .m_arqos_o   (scv_c_arqos),
          .m_arregion_o(scv_c_arregion),
          .m_aruser_o  (scv_c_aruser),
          .m_rvalid_i  (scv_c_rvalid),
          .m_rready_o  (scv_c_rready),
          .m_rid_i     (scv_c_rid),
          .m_rdata_i   (scv_c_rdata),
          .m_rresp_i   (scv_c_rresp),
          .m_rlast_i   (scv_c_rlast)
      );
    end else begin : g_same_width
      assign scv_c_awvalid = s_awvalid_i;
      assign s_awready_o = scv_c_awready;
      assign scv_c_awid = s_awid_i;
      assign scv_c_awaddr = s_awaddr_i;
      assign scv_c_awlen = s_awlen_i;
      assign scv_c_awsize = s_awsize_i;
      assign scv_c_awburst = s_awburst_i;
      assign scv_c_awlock = s_awlock_i;
      assign scv_c_awcache = s_awcache_i;
      assign scv_c_awprot = s_awprot_i;
      assign scv_c_awqos = s_awqos_i;
      assign scv_c_awregion = s_awregion_i;
      assign scv_c_awuser = s_awuser_i;
      assign scv_c_awatop = s_awatop_i;
      assign scv_c_wvalid = s_wvalid_i;
      assign s_wready_o = scv_c_wready;
      assign scv_c_wdata = s_wdata_i;
      assign scv_c_wstrb = s_wstrb_i;
      assign scv_c_wlast = s_wlast_i;
      assign s_bvalid_o = scv_c_bvalid;
      assign scv_c_bready = s_bready_i;
      assign s_bid_o = scv_c_bid;
      assign s_bresp_o = scv_c_bresp;
      assign scv_c_arvalid = s_arvalid_i;
      assign s_arready_o = scv_c_arready;
      assign scv_c_arid = s_arid_i;
      assign scv_c_araddr = s_araddr_i;
      assign scv_c_arlen = s_arlen_i;
      assign scv_c_arsize = s_arsize_i;
      assign scv_c_arburst = s_arburst_i;
      assign scv_c_arlock = s_arlock_i;
      assign scv_c_arcache = s_arcache_i;
      assign scv_c_arprot = s_arprot_i;
      assign scv_c_arqos = s_arqos_i;
      assign scv_c_arregion = s_arregion_i;
      assign scv_c_aruser = s_aruser_i;
      assign s_rvalid_o = scv_c_rvalid;
      assign scv_c_rready = s_rready_i;
      assign s_rid_o = scv_c_rid;
      assign s_rdata_o = scv_c_rdata;
      assign s_rresp_o = scv_c_rresp;
      assign s_rlast_o = scv_c_rlast;
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Clock converter: fabric clock to the subordinate's clock.
  // ---------------------------------------------------------------------------------------
  generate
    if (ASYNC != 0) begin : g_cdc
      hk_axi_cdc #(
          .ID_W     (ID_W),
          .ADDR_W   (ADDR_W),
          .DATA_W   (PORT_DATA_W),
          .USER_W   (USER_W),
          .DEPTH    (CDC_DEPTH),
          .MAX_OUT  (MAX_OUT),
          .PORT_SIDE(HK_CDC_PORT_M)
      ) u_cdc (
          .s_clk_i        (fab_clk_i),
          .s_rst_ni       (fab_rst_ni),
          .m_clk_i        (port_clk_i),
          .m_rst_ni       (port_rst_ni),
          .s_awvalid_i    (scv_c_awvalid),
          .s_awready_o    (scv_c_awready),
          .s_awid_i       (scv_c_awid),
          .s_awaddr_i     (scv_c_awaddr),
          .s_awlen_i      (scv_c_awlen),
          .s_awsize_i     (scv_c_awsize),
          .s_awburst_i    (scv_c_awburst),
          .s_awlock_i     (scv_c_awlock),
          .s_awcache_i    (scv_c_awcache),
          .s_awprot_i     (scv_c_awprot),
          .s_awqos_i      (scv_c_awqos),
          .s_awregion_i   (scv_c_awregion),
          .s_awuser_i     (scv_c_awuser),
          .s_awatop_i     (scv_c_awatop),
          .s_wvalid_i     (scv_c_wvalid),
          .s_wready_o     (scv_c_wready),
          .s_wdata_i      (scv_c_wdata),
          .s_wstrb_i      (scv_c_wstrb),
          .s_wlast_i      (scv_c_wlast),
          .s_bvalid_o     (scv_c_bvalid),
          .s_bready_i     (scv_c_bready),
          .s_bid_o        (scv_c_bid),
          .s_bresp_o      (scv_c_bresp),
          .s_arvalid_i    (scv_c_arvalid),
          .s_arready_o    (scv_c_arready),
          .s_arid_i       (scv_c_arid),
          .s_araddr_i     (scv_c_araddr),
          .s_arlen_i      (scv_c_arlen),
          .s_arsize_i     (scv_c_arsize),
          .s_arburst_i    (scv_c_arburst),
          .s_arlock_i     (scv_c_arlock),
          .s_arcache_i    (scv_c_arcache),
          .s_arprot_i     (scv_c_arprot),
          .s_arqos_i      (scv_c_arqos),
          .s_arregion_i   (scv_c_arregion),
          .s_aruser_i     (scv_c_aruser),
          .s_rvalid_o     (scv_c_rvalid),
          .s_rready_i     (scv_c_rready),
          .s_rid_o        (scv_c_rid),
          .s_rdata_o      (scv_c_rdata),
          .s_rresp_o      (scv_c_rresp),
          .s_rlast_o      (scv_c_rlast),
          .m_awvalid_o    (m_awvalid_o),
          .m_awready_i    (m_awready_i),
          .m_awid_o       (m_awid_o),
          .m_awaddr_o     (m_awaddr_o),
          .m_awlen_o      (m_awlen_o),
          .m_awsize_o     (m_awsize_o),
          .m_awburst_o    (m_awburst_o),
          .m_awlock_o     (m_awlock_o),
          .m_awcache_o    (m_awcache_o),
          .m_awprot_o     (m_awprot_o),
          .m_awqos_o      (m_awqos_o),
          .m_awregion_o   (m_awregion_o),
          .m_awuser_o     (m_awuser_o),
          .m_awatop_o     (m_awatop_o),
          .m_wvalid_o     (m_wvalid_o),
          .m_wready_i     (m_wready_i),
          .m_wdata_o      (m_wdata_o),
          .m_wstrb_o      (m_wstrb_o),
          .m_wlast_o      (m_wlast_o),
          .m_bvalid_i     (m_bvalid_i),
          .m_bready_o     (m_bready_o),
          .m_bid_i        (m_bid_i),
          .m_bresp_i      (m_bresp_i),
          .m_arvalid_o    (m_arvalid_o),
          .m_arready_i    (m_arready_i),
          .m_arid_o       (m_arid_o),
          .m_araddr_o     (m_araddr_o),
          .m_arlen_o      (m_arlen_o),
          .m_arsize_o     (m_arsize_o),
          .m_arburst_o    (m_arburst_o),
          .m_arlock_o     (m_arlock_o),
          .m_arcache_o    (m_arcache_o),
          .m_arprot_o     (m_arprot_o),
          .m_arqos_o      (m_arqos_o),
          .m_arregion_o   (m_arregion_o),
          .m_aruser_o     (m_aruser_o),
          .m_rvalid_i     (m_rvalid_i),
          .m_rready_o     (m_rready_o),
          .m_rid_i        (m_rid_i),
          .m_rdata_i      (m_rdata_i),
          .m_rresp_i      (m_rresp_i),
          .m_rlast_i      (m_rlast_i),
          .fab_port_down_o(port_down_o),
          .fab_wr_out_o   (port_wr_out_o),
          .fab_rd_out_o   (port_rd_out_o)
      );
    end else begin : g_no_cdc
      assign port_down_o = 1'b0;
      assign port_wr_out_o = {$clog2(MAX_OUT + 1) {1'b0}};
      assign port_rd_out_o = {$clog2(MAX_OUT + 1) {1'b0}};
      assign m_awvalid_o = scv_c_awvalid;
      assign scv_c_awready = m_awready_i;
      assign m_awid_o = scv_c_awid;
      assign m_awaddr_o = scv_c_awaddr;
      assign m_awlen_o = scv_c_awlen;
      assign m_awsize_o = scv_c_awsize;
      assign m_awburst_o = scv_c_awburst;
      assign m_awlock_o = scv_c_awlock;
      assign m_awcache_o = scv_c_awcache;
      assign m_awprot_o = scv_c_awprot;
      assign m_awqos_o = scv_c_awqos;
      assign m_awregion_o = scv_c_awregion;
      assign m_awuser_o = scv_c_awuser;
      assign m_awatop_o = scv_c_awatop;
      assign m_wvalid_o = scv_c_wvalid;
      assign scv_c_wready = m_wready_i;
      assign m_wdata_o = scv_c_wdata;
      assign m_wstrb_o = scv_c_wstrb;
      assign m_wlast_o = scv_c_wlast;
      assign scv_c_bvalid = m_bvalid_i;
      assign m_bready_o = scv_c_bready;
      assign scv_c_bid = m_bid_i;
      assign scv_c_bresp = m_bresp_i;
      assign m_arvalid_o = scv_c_arvalid;
      assign scv_c_arready = m_arready_i;
      assign m_arid_o = scv_c_arid;
      assign m_araddr_o = scv_c_araddr;
      assign m_arlen_o = scv_c_arlen;
      assign m_arsize_o = scv_c_arsize;
      assign m_arburst_o = scv_c_arburst;
      assign m_arlock_o = scv_c_arlock;
      assign m_arcache_o = scv_c_arcache;
      assign m_arprot_o = scv_c_arprot;
      assign m_arqos_o = scv_c_arqos;
      assign m_arregion_o = scv_c_arregion;
      assign m_aruser_o = scv_c_aruser;
      assign scv_c_rvalid = m_rvalid_i;
      assign m_rready_o = scv_c_rready;
      assign scv_c_rid = m_rid_i;
      assign scv_c_rdata = m_rdata_i;
      assign scv_c_rresp = m_rresp_i;
      assign scv_c_rlast = m_rlast_i;
    end
  endgenerate

endmodule

`default_nettype wire
