// hk_axi_cdc: AXI4 clock converter (AWATOP carried) between an upstream s_ and a downstream m_
// clock domain, at one data width.
// Function: one hk_fifo_async per channel (AW, W, AR towards m_, B, R towards s_), STAGES 2.
// PORT_SIDE names the side that is a top-level port and may be reset alone while the other side
// (the fabric) carries traffic: HK_CDC_PORT_S (manager port) or HK_CDC_PORT_M (subordinate
// port). The fabric side tracks the transactions in flight (hk_axi_cdc_sub_ctl or
// hk_axi_cdc_mgr_ctl, at most MAX_OUT per direction) and completes them itself while the port
// is down; hk_axi_cdc_rst runs the reset handshake. The unit page "Clock conversion" gives the
// sequence and what each side sees.
// Latency: 3 to 4 cycles of the receiving clock per channel; on the channels that the port side
// writes one port cycle (delayed commit, hk_fifo_async WR_COMMIT) plus 2 to 3 fabric cycles.
// Handshakes: AXI valid/ready at both sides; one beat per cycle of the slower clock with
// DEPTH = 8 at the reference clocks.
// Resets: each asserted asynchronously and released synchronously to its own clock; a fabric
// reset must assert the port reset too.
// Parameters: ID_W 1..32, ADDR_W 12..64, DATA_W a power of two 32..1024, USER_W 1..64, DEPTH a
// power of two 4..64, MAX_OUT a power of two 2..64, PORT_SIDE HK_CDC_PORT_S or HK_CDC_PORT_M.
`default_nettype none

module hk_axi_cdc #(
    parameter integer ID_W      = 4,
    parameter integer ADDR_W    = 32,
    parameter integer DATA_W    = 64,
    parameter integer USER_W    = 1,
    parameter integer DEPTH     = 8,
    parameter integer MAX_OUT   = 8,
    parameter integer PORT_SIDE = 1
) (
    // Clocks and resets
    s_clk_i,
    s_rst_ni,
    m_clk_i,
    m_rst_ni,
    // Upstream (s_) AW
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
    // Downstream (m_) AW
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
    m_rlast_i,
    // Status (fabric-side clock)
    fab_port_down_o,
    fab_wr_out_o,
    fab_rd_out_o
);

  `include "hk_axi_defs.vh"

  localparam integer STRB_W = DATA_W / 8;
  localparam integer CW = $clog2(MAX_OUT + 1);
  localparam integer STAGES = 2;
  // Write commit on the FIFOs that the port side writes.
  localparam integer REQ_COMMIT = (PORT_SIDE == HK_CDC_PORT_S) ? 1 : 0;
  localparam integer RSP_COMMIT = (PORT_SIDE == HK_CDC_PORT_M) ? 1 : 0;

  // AX FIFO word, least significant first: id, addr, len, size, burst, lock, cache, prot, qos,
  // region, user, atop (AW only).
  localparam integer AX_ID_LSB = 0;
  localparam integer AX_ADDR_LSB = AX_ID_LSB + ID_W;
  localparam integer AX_LEN_LSB = AX_ADDR_LSB + ADDR_W;
  localparam integer AX_SIZE_LSB = AX_LEN_LSB + HK_LEN_W;
  localparam integer AX_BURST_LSB = AX_SIZE_LSB + HK_SIZE_W;
  localparam integer AX_LOCK_LSB = AX_BURST_LSB + HK_BURST_W;
  localparam integer AX_CACHE_LSB = AX_LOCK_LSB + HK_LOCK_W;
  localparam integer AX_PROT_LSB = AX_CACHE_LSB + HK_CACHE_W;
  localparam integer AX_QOS_LSB = AX_PROT_LSB + HK_PROT_W;
  localparam integer AX_REGION_LSB = AX_QOS_LSB + HK_QOS_W;
  localparam integer AX_USER_LSB = AX_REGION_LSB + HK_REGION_W;
  localparam integer AX_ATOP_LSB = AX_USER_LSB + USER_W;
  localparam integer AR_FW = AX_ATOP_LSB;
  localparam integer AW_FW = AX_ATOP_LSB + HK_ATOP_W;
  // W word: data, strb, last. B word: id, resp. R word: id, data, resp, last.
  localparam integer WF_STRB_LSB = DATA_W;
  localparam integer WF_LAST_LSB = DATA_W + STRB_W;
  localparam integer W_FW = WF_LAST_LSB + 1;
  localparam integer B_FW = ID_W + HK_RESP_W;
  localparam integer RF_DATA_LSB = ID_W;
  localparam integer RF_RESP_LSB = ID_W + DATA_W;
  localparam integer RF_LAST_LSB = RF_RESP_LSB + HK_RESP_W;
  localparam integer R_FW = RF_LAST_LSB + 1;

  // Clocks and resets
  input wire s_clk_i;  // upstream clock
  input wire s_rst_ni;  // upstream reset, active low
  input wire m_clk_i;  // downstream clock
  input wire m_rst_ni;  // downstream reset, active low
  // Upstream AW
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
  // Upstream W
  input wire s_wvalid_i;  // WVALID
  output wire s_wready_o;  // WREADY
  input wire [DATA_W-1:0] s_wdata_i;  // WDATA
  input wire [STRB_W-1:0] s_wstrb_i;  // WSTRB
  input wire s_wlast_i;  // WLAST
  // Upstream B
  output wire s_bvalid_o;  // BVALID
  input wire s_bready_i;  // BREADY
  output wire [ID_W-1:0] s_bid_o;  // BID
  output wire [HK_RESP_W-1:0] s_bresp_o;  // BRESP
  // Upstream AR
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
  // Upstream R
  output wire s_rvalid_o;  // RVALID
  input wire s_rready_i;  // RREADY
  output wire [ID_W-1:0] s_rid_o;  // RID
  output wire [DATA_W-1:0] s_rdata_o;  // RDATA
  output wire [HK_RESP_W-1:0] s_rresp_o;  // RRESP
  output wire s_rlast_o;  // RLAST
  // Downstream AW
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
  // Downstream W
  output wire m_wvalid_o;  // WVALID
  input wire m_wready_i;  // WREADY
  output wire [DATA_W-1:0] m_wdata_o;  // WDATA
  output wire [STRB_W-1:0] m_wstrb_o;  // WSTRB
  output wire m_wlast_o;  // WLAST
  // Downstream B
  input wire m_bvalid_i;  // BVALID
  output wire m_bready_o;  // BREADY
  input wire [ID_W-1:0] m_bid_i;  // BID
  input wire [HK_RESP_W-1:0] m_bresp_i;  // BRESP
  // Downstream AR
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
  // Downstream R
  input wire m_rvalid_i;  // RVALID
  output wire m_rready_o;  // RREADY
  input wire [ID_W-1:0] m_rid_i;  // RID
  input wire [DATA_W-1:0] m_rdata_i;  // RDATA
  input wire [HK_RESP_W-1:0] m_rresp_i;  // RRESP
  input wire m_rlast_i;  // RLAST
  // Status, on the fabric side's clock
  output wire fab_port_down_o;  // the port is down or its restart is not complete
  output wire [CW-1:0] fab_wr_out_o;  // writes in flight
  output wire [CW-1:0] fab_rd_out_o;  // reads in flight

  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  generate
    if ((ID_W < 1) || (ID_W > 32)) begin : g_err_id_w
      initial begin
        $display("ERROR: hk_axi_cdc: ID_W = %0d must be 1..32", ID_W);
        $finish;
      end
    end
    if ((ADDR_W < 12) || (ADDR_W > 64)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_axi_cdc: ADDR_W = %0d must be 12..64", ADDR_W);
        $finish;
      end
    end
    if ((DATA_W < 32) || (DATA_W > 1024) || (DATA_W != (1 << $clog2(DATA_W)))) begin : g_err_data_w
      initial begin
        $display("ERROR: hk_axi_cdc: DATA_W = %0d must be a power of two in 32..1024", DATA_W);
        $finish;
      end
    end
    if ((USER_W < 1) || (USER_W > 64)) begin : g_err_user_w
      initial begin
        $display("ERROR: hk_axi_cdc: USER_W = %0d must be 1..64", USER_W);
        $finish;
      end
    end
    if ((DEPTH < 4) || (DEPTH > 64) || (DEPTH != (1 << $clog2(DEPTH)))) begin : g_err_depth
      initial begin
        $display("ERROR: hk_axi_cdc: DEPTH = %0d must be a power of two in 4..64", DEPTH);
        $finish;
      end
    end
    if ((MAX_OUT < 2) || (MAX_OUT > 64) || (MAX_OUT != (1 << $clog2(
            MAX_OUT
        )))) begin : g_err_max_out
      initial begin
        $display("ERROR: hk_axi_cdc: MAX_OUT = %0d must be a power of two in 2..64", MAX_OUT);
        $finish;
      end
    end
    if ((PORT_SIDE != HK_CDC_PORT_S) && (PORT_SIDE != HK_CDC_PORT_M)) begin : g_err_port_side
      initial begin
        $display("ERROR: hk_axi_cdc: PORT_SIDE = %0d is neither HK_CDC_PORT_S nor _M", PORT_SIDE);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // FIFO ports and reset nets
  // ---------------------------------------------------------------------------------------
  wire             cdc_aw_wr_valid;
  wire             cdc_aw_wr_ready;
  wire [AW_FW-1:0] cdc_aw_wr_data;
  wire             cdc_aw_rd_valid;
  wire             cdc_aw_rd_ready;
  wire [AW_FW-1:0] cdc_aw_rd_data;
  wire             cdc_w_wr_valid;
  wire             cdc_w_wr_ready;
  wire [ W_FW-1:0] cdc_w_wr_data;
  wire             cdc_w_rd_valid;
  wire             cdc_w_rd_ready;
  // WLAST of the W FIFO is not used at a manager port (the fabric side counts the beats).
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ W_FW-1:0] cdc_w_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             cdc_b_wr_valid;
  wire             cdc_b_wr_ready;
  wire [ B_FW-1:0] cdc_b_wr_data;
  wire             cdc_b_rd_valid;
  wire             cdc_b_rd_ready;
  wire [ B_FW-1:0] cdc_b_rd_data;
  wire             cdc_ar_wr_valid;
  wire             cdc_ar_wr_ready;
  wire [AR_FW-1:0] cdc_ar_wr_data;
  wire             cdc_ar_rd_valid;
  wire             cdc_ar_rd_ready;
  wire [AR_FW-1:0] cdc_ar_rd_data;
  wire             cdc_r_wr_valid;
  wire             cdc_r_wr_ready;
  wire [ R_FW-1:0] cdc_r_wr_data;
  wire             cdc_r_rd_valid;
  wire             cdc_r_rd_ready;
  wire [ R_FW-1:0] cdc_r_rd_data;
  // Reset of each side's FIFO pointers: the fabric side's reset, and on the port side the
  // fabric reset synchronized to the port clock (hk_axi_cdc_rst).
  wire             cdc_s_fifo_rst_n;
  wire             cdc_m_fifo_rst_n;
  wire             cdc_p_fifo_rst_n;
  // Fabric-side state and status.
  wire             cdc_f_run;
  wire             cdc_f_err;
  // DRAIN matters only at a subordinate port and INIT only at a manager port.
  /* verilator lint_off UNUSEDSIGNAL */
  wire             cdc_f_drain;
  wire             cdc_f_init;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             cdc_f_done;
  wire             cdc_f_p_empty;
  wire             cdc_p_run;
  wire             cdc_p_f_empty;

  // ---------------------------------------------------------------------------------------
  // FIFO words
  // ---------------------------------------------------------------------------------------
  assign cdc_aw_wr_data = {
    s_awatop_i,
    s_awuser_i,
    s_awregion_i,
    s_awqos_i,
    s_awprot_i,
    s_awcache_i,
    s_awlock_i,
    s_awburst_i,
    s_awsize_i,
    s_awlen_i,
    s_awaddr_i,
    s_awid_i
  };
  assign cdc_ar_wr_data = {
    s_aruser_i,
    s_arregion_i,
    s_arqos_i,
    s_arprot_i,
    s_arcache_i,
    s_arlock_i,
    s_arburst_i,
    s_arsize_i,
    s_arlen_i,
    s_araddr_i,
    s_arid_i
  };
  assign cdc_w_wr_data = {s_wlast_i, s_wstrb_i, s_wdata_i};
  assign cdc_b_wr_data = {m_bresp_i, m_bid_i};
  assign cdc_r_wr_data = {m_rlast_i, m_rresp_i, m_rdata_i, m_rid_i};

  assign m_awid_o = cdc_aw_rd_data[AX_ID_LSB+:ID_W];
  assign m_awaddr_o = cdc_aw_rd_data[AX_ADDR_LSB+:ADDR_W];
  assign m_awlen_o = cdc_aw_rd_data[AX_LEN_LSB+:HK_LEN_W];
  assign m_awsize_o = cdc_aw_rd_data[AX_SIZE_LSB+:HK_SIZE_W];
  assign m_awburst_o = cdc_aw_rd_data[AX_BURST_LSB+:HK_BURST_W];
  assign m_awlock_o = cdc_aw_rd_data[AX_LOCK_LSB+:HK_LOCK_W];
  assign m_awcache_o = cdc_aw_rd_data[AX_CACHE_LSB+:HK_CACHE_W];
  assign m_awprot_o = cdc_aw_rd_data[AX_PROT_LSB+:HK_PROT_W];
  assign m_awqos_o = cdc_aw_rd_data[AX_QOS_LSB+:HK_QOS_W];
  assign m_awregion_o = cdc_aw_rd_data[AX_REGION_LSB+:HK_REGION_W];
  assign m_awuser_o = cdc_aw_rd_data[AX_USER_LSB+:USER_W];
  assign m_awatop_o = cdc_aw_rd_data[AX_ATOP_LSB+:HK_ATOP_W];
  assign m_arid_o = cdc_ar_rd_data[AX_ID_LSB+:ID_W];
  assign m_araddr_o = cdc_ar_rd_data[AX_ADDR_LSB+:ADDR_W];
  assign m_arlen_o = cdc_ar_rd_data[AX_LEN_LSB+:HK_LEN_W];
  assign m_arsize_o = cdc_ar_rd_data[AX_SIZE_LSB+:HK_SIZE_W];
  assign m_arburst_o = cdc_ar_rd_data[AX_BURST_LSB+:HK_BURST_W];
  assign m_arlock_o = cdc_ar_rd_data[AX_LOCK_LSB+:HK_LOCK_W];
  assign m_arcache_o = cdc_ar_rd_data[AX_CACHE_LSB+:HK_CACHE_W];
  assign m_arprot_o = cdc_ar_rd_data[AX_PROT_LSB+:HK_PROT_W];
  assign m_arqos_o = cdc_ar_rd_data[AX_QOS_LSB+:HK_QOS_W];
  assign m_arregion_o = cdc_ar_rd_data[AX_REGION_LSB+:HK_REGION_W];
  assign m_aruser_o = cdc_ar_rd_data[AX_USER_LSB+:USER_W];

  // ---------------------------------------------------------------------------------------
  // FIFOs
  // ---------------------------------------------------------------------------------------
  hk_fifo_async #(
      .W        (AW_FW),
      .DEPTH    (DEPTH),
      .STAGES   (STAGES),
      .WR_COMMIT(REQ_COMMIT)
  ) u_aw_fifo (
      .wr_clk_i        (s_clk_i),
      .wr_rst_ni       (cdc_s_fifo_rst_n),
      .wr_commit_rst_ni(s_rst_ni),
      .wr_valid_i      (cdc_aw_wr_valid),
      .wr_ready_o      (cdc_aw_wr_ready),
      .wr_data_i       (cdc_aw_wr_data),
      .rd_clk_i        (m_clk_i),
      .rd_rst_ni       (cdc_m_fifo_rst_n),
      .rd_valid_o      (cdc_aw_rd_valid),
      .rd_ready_i      (cdc_aw_rd_ready),
      .rd_data_o       (cdc_aw_rd_data)
  );

  hk_fifo_async #(
      .W        (W_FW),
      .DEPTH    (DEPTH),
      .STAGES   (STAGES),
      .WR_COMMIT(REQ_COMMIT)
  ) u_w_fifo (
      .wr_clk_i        (s_clk_i),
      .wr_rst_ni       (cdc_s_fifo_rst_n),
      .wr_commit_rst_ni(s_rst_ni),
      .wr_valid_i      (cdc_w_wr_valid),
      .wr_ready_o      (cdc_w_wr_ready),
      .wr_data_i       (cdc_w_wr_data),
      .rd_clk_i        (m_clk_i),
      .rd_rst_ni       (cdc_m_fifo_rst_n),
      .rd_valid_o      (cdc_w_rd_valid),
      .rd_ready_i      (cdc_w_rd_ready),
      .rd_data_o       (cdc_w_rd_data)
  );

  hk_fifo_async #(
      .W        (AR_FW),
      .DEPTH    (DEPTH),
      .STAGES   (STAGES),
      .WR_COMMIT(REQ_COMMIT)
  ) u_ar_fifo (
      .wr_clk_i        (s_clk_i),
      .wr_rst_ni       (cdc_s_fifo_rst_n),
      .wr_commit_rst_ni(s_rst_ni),
      .wr_valid_i      (cdc_ar_wr_valid),
      .wr_ready_o      (cdc_ar_wr_ready),
      .wr_data_i       (cdc_ar_wr_data),
      .rd_clk_i        (m_clk_i),
      .rd_rst_ni       (cdc_m_fifo_rst_n),
      .rd_valid_o      (cdc_ar_rd_valid),
      .rd_ready_i      (cdc_ar_rd_ready),
      .rd_data_o       (cdc_ar_rd_data)
  );

  hk_fifo_async #(
      .W        (B_FW),
      .DEPTH    (DEPTH),
      .STAGES   (STAGES),
      .WR_COMMIT(RSP_COMMIT)
  ) u_b_fifo (
      .wr_clk_i        (m_clk_i),
      .wr_rst_ni       (cdc_m_fifo_rst_n),
      .wr_commit_rst_ni(m_rst_ni),
      .wr_valid_i      (cdc_b_wr_valid),
      .wr_ready_o      (cdc_b_wr_ready),
      .wr_data_i       (cdc_b_wr_data),
      .rd_clk_i        (s_clk_i),
      .rd_rst_ni       (cdc_s_fifo_rst_n),
      .rd_valid_o      (cdc_b_rd_valid),
      .rd_ready_i      (cdc_b_rd_ready),
      .rd_data_o       (cdc_b_rd_data)
  );

  hk_fifo_async #(
      .W        (R_FW),
      .DEPTH    (DEPTH),
      .STAGES   (STAGES),
      .WR_COMMIT(RSP_COMMIT)
  ) u_r_fifo (
      .wr_clk_i        (m_clk_i),
      .wr_rst_ni       (cdc_m_fifo_rst_n),
      .wr_commit_rst_ni(m_rst_ni),
      .wr_valid_i      (cdc_r_wr_valid),
      .wr_ready_o      (cdc_r_wr_ready),
      .wr_data_i       (cdc_r_wr_data),
      .rd_clk_i        (s_clk_i),
      .rd_rst_ni       (cdc_s_fifo_rst_n),
      .rd_valid_o      (cdc_r_rd_valid),
      .rd_ready_i      (cdc_r_rd_ready),
      .rd_data_o       (cdc_r_rd_data)
  );

  // ---------------------------------------------------------------------------------------
  // Port side and fabric side
  // ---------------------------------------------------------------------------------------
  generate
    if (PORT_SIDE == HK_CDC_PORT_M) begin : g_sub_port
      // Subordinate port: the fabric is on s_, the port on m_.
      wire cdc_r_data_fifo;

      assign cdc_s_fifo_rst_n = s_rst_ni;
      assign cdc_m_fifo_rst_n = cdc_p_fifo_rst_n;

      hk_axi_cdc_rst u_rst (
          .f_clk_i      (s_clk_i),
          .f_rst_ni     (s_rst_ni),
          .f_p_empty_i  (cdc_f_p_empty),
          .f_done_i     (cdc_f_done),
          .f_run_o      (cdc_f_run),
          .f_err_o      (cdc_f_err),
          .f_drain_o    (cdc_f_drain),
          .f_init_o     (cdc_f_init),
          .p_clk_i      (m_clk_i),
          .p_rst_ni     (m_rst_ni),
          .p_f_empty_i  (cdc_p_f_empty),
          .p_run_o      (cdc_p_run),
          .p_fifo_rst_no(cdc_p_fifo_rst_n)
      );

      assign cdc_f_p_empty = !cdc_b_rd_valid && !cdc_r_rd_valid;
      assign cdc_p_f_empty = !cdc_aw_rd_valid && !cdc_w_rd_valid && !cdc_ar_rd_valid;

      // Port side: quiet and discarding until the restart is complete.
      assign m_awvalid_o = cdc_aw_rd_valid && cdc_p_run;
      assign cdc_aw_rd_ready = cdc_p_run ? m_awready_i : 1'b1;
      assign m_wvalid_o = cdc_w_rd_valid && cdc_p_run;
      assign cdc_w_rd_ready = cdc_p_run ? m_wready_i : 1'b1;
      assign m_wdata_o = cdc_w_rd_data[0+:DATA_W];
      assign m_wstrb_o = cdc_w_rd_data[WF_STRB_LSB+:STRB_W];
      assign m_wlast_o = cdc_w_rd_data[WF_LAST_LSB];
      assign m_arvalid_o = cdc_ar_rd_valid && cdc_p_run;
      assign cdc_ar_rd_ready = cdc_p_run ? m_arready_i : 1'b1;
      assign m_bready_o = cdc_b_wr_ready && cdc_p_run;
      assign cdc_b_wr_valid = m_bvalid_i && cdc_p_run;
      assign m_rready_o = cdc_r_wr_ready && cdc_p_run;
      assign cdc_r_wr_valid = m_rvalid_i && cdc_p_run;

      // Fabric side.
      hk_axi_cdc_sub_ctl #(
          .ID_W   (ID_W),
          .MAX_OUT(MAX_OUT)
      ) u_ctl (
          .clk_i          (s_clk_i),
          .rst_ni         (s_rst_ni),
          .st_run_i       (cdc_f_run),
          .st_err_i       (cdc_f_err),
          .st_drain_i     (cdc_f_drain),
          .s_awvalid_i    (s_awvalid_i),
          .s_awready_o    (s_awready_o),
          .s_awid_i       (s_awid_i),
          .s_awlen_i      (s_awlen_i),
          .s_awatop_i     (s_awatop_i),
          .aw_push_o      (cdc_aw_wr_valid),
          .aw_fifo_ready_i(cdc_aw_wr_ready),
          .s_wvalid_i     (s_wvalid_i),
          .s_wready_o     (s_wready_o),
          .s_wlast_i      (s_wlast_i),
          .w_push_o       (cdc_w_wr_valid),
          .w_fifo_ready_i (cdc_w_wr_ready),
          .s_bvalid_o     (s_bvalid_o),
          .s_bready_i     (s_bready_i),
          .s_bid_o        (s_bid_o),
          .s_bresp_o      (s_bresp_o),
          .b_fifo_valid_i (cdc_b_rd_valid),
          .b_fifo_ready_o (cdc_b_rd_ready),
          .b_fifo_id_i    (cdc_b_rd_data[0+:ID_W]),
          .b_fifo_resp_i  (cdc_b_rd_data[ID_W+:HK_RESP_W]),
          .s_arvalid_i    (s_arvalid_i),
          .s_arready_o    (s_arready_o),
          .s_arid_i       (s_arid_i),
          .s_arlen_i      (s_arlen_i),
          .ar_push_o      (cdc_ar_wr_valid),
          .ar_fifo_ready_i(cdc_ar_wr_ready),
          .s_rvalid_o     (s_rvalid_o),
          .s_rready_i     (s_rready_i),
          .s_rid_o        (s_rid_o),
          .s_rresp_o      (s_rresp_o),
          .s_rlast_o      (s_rlast_o),
          .s_rdata_fifo_o (cdc_r_data_fifo),
          .r_fifo_valid_i (cdc_r_rd_valid),
          .r_fifo_ready_o (cdc_r_rd_ready),
          .r_fifo_id_i    (cdc_r_rd_data[0+:ID_W]),
          .r_fifo_resp_i  (cdc_r_rd_data[RF_RESP_LSB+:HK_RESP_W]),
          .r_fifo_last_i  (cdc_r_rd_data[RF_LAST_LSB]),
          .done_o         (cdc_f_done),
          .wr_out_o       (fab_wr_out_o),
          .rd_out_o       (fab_rd_out_o)
      );

      // Error beats carry RDATA 0.
      assign s_rdata_o = cdc_r_rd_data[RF_DATA_LSB+:DATA_W] & {DATA_W{cdc_r_data_fifo}};
      assign fab_port_down_o = !cdc_f_run;
    end else begin : g_mgr_port
      // Manager port: the port is on s_, the fabric on m_.
      wire cdc_w_data_fifo;
      wire cdc_f_discard;

      assign cdc_s_fifo_rst_n = cdc_p_fifo_rst_n;
      assign cdc_m_fifo_rst_n = m_rst_ni;

      hk_axi_cdc_rst u_rst (
          .f_clk_i      (m_clk_i),
          .f_rst_ni     (m_rst_ni),
          .f_p_empty_i  (cdc_f_p_empty),
          .f_done_i     (cdc_f_done),
          .f_run_o      (cdc_f_run),
          .f_err_o      (cdc_f_err),
          .f_drain_o    (cdc_f_drain),
          .f_init_o     (cdc_f_init),
          .p_clk_i      (s_clk_i),
          .p_rst_ni     (s_rst_ni),
          .p_f_empty_i  (cdc_p_f_empty),
          .p_run_o      (cdc_p_run),
          .p_fifo_rst_no(cdc_p_fifo_rst_n)
      );

      assign cdc_f_p_empty = !cdc_aw_rd_valid && !cdc_w_rd_valid && !cdc_ar_rd_valid;
      assign cdc_p_f_empty = !cdc_b_rd_valid && !cdc_r_rd_valid;
      assign cdc_f_discard = cdc_f_err || cdc_f_init;

      // Port side: quiet and discarding until the restart is complete.
      assign s_awready_o = cdc_aw_wr_ready && cdc_p_run;
      assign cdc_aw_wr_valid = s_awvalid_i && cdc_p_run;
      assign s_wready_o = cdc_w_wr_ready && cdc_p_run;
      assign cdc_w_wr_valid = s_wvalid_i && cdc_p_run;
      assign s_arready_o = cdc_ar_wr_ready && cdc_p_run;
      assign cdc_ar_wr_valid = s_arvalid_i && cdc_p_run;
      assign s_bvalid_o = cdc_b_rd_valid && cdc_p_run;
      assign cdc_b_rd_ready = cdc_p_run ? s_bready_i : 1'b1;
      assign s_bid_o = cdc_b_rd_data[0+:ID_W];
      assign s_bresp_o = cdc_b_rd_data[ID_W+:HK_RESP_W];
      assign s_rvalid_o = cdc_r_rd_valid && cdc_p_run;
      assign cdc_r_rd_ready = cdc_p_run ? s_rready_i : 1'b1;
      assign s_rid_o = cdc_r_rd_data[0+:ID_W];
      assign s_rdata_o = cdc_r_rd_data[RF_DATA_LSB+:DATA_W];
      assign s_rresp_o = cdc_r_rd_data[RF_RESP_LSB+:HK_RESP_W];
      assign s_rlast_o = cdc_r_rd_data[RF_LAST_LSB];

      // Fabric side.
      hk_axi_cdc_mgr_ctl #(
          .MAX_OUT(MAX_OUT)
      ) u_ctl (
          .clk_i          (m_clk_i),
          .rst_ni         (m_rst_ni),
          .st_run_i       (cdc_f_run),
          .st_err_i       (cdc_f_discard),
          .m_awvalid_o    (m_awvalid_o),
          .m_awready_i    (m_awready_i),
          .aw_fifo_valid_i(cdc_aw_rd_valid),
          .aw_fifo_ready_o(cdc_aw_rd_ready),
          .aw_fifo_len_i  (cdc_aw_rd_data[AX_LEN_LSB+:HK_LEN_W]),
          .aw_fifo_atop_i (cdc_aw_rd_data[AX_ATOP_LSB+:HK_ATOP_W]),
          .m_wvalid_o     (m_wvalid_o),
          .m_wready_i     (m_wready_i),
          .m_wlast_o      (m_wlast_o),
          .m_wdata_fifo_o (cdc_w_data_fifo),
          .w_fifo_valid_i (cdc_w_rd_valid),
          .w_fifo_ready_o (cdc_w_rd_ready),
          .m_bvalid_i     (m_bvalid_i),
          .m_bready_o     (m_bready_o),
          .b_push_o       (cdc_b_wr_valid),
          .b_fifo_ready_i (cdc_b_wr_ready),
          .m_arvalid_o    (m_arvalid_o),
          .m_arready_i    (m_arready_i),
          .ar_fifo_valid_i(cdc_ar_rd_valid),
          .ar_fifo_ready_o(cdc_ar_rd_ready),
          .m_rvalid_i     (m_rvalid_i),
          .m_rready_o     (m_rready_o),
          .m_rlast_i      (m_rlast_i),
          .r_push_o       (cdc_r_wr_valid),
          .r_fifo_ready_i (cdc_r_wr_ready),
          .done_o         (cdc_f_done),
          .wr_out_o       (fab_wr_out_o),
          .rd_out_o       (fab_rd_out_o)
      );

      // Completion beats carry WDATA 0 and WSTRB 0.
      assign m_wdata_o = cdc_w_rd_data[0+:DATA_W] & {DATA_W{cdc_w_data_fifo}};
      assign m_wstrb_o = cdc_w_rd_data[WF_STRB_LSB+:STRB_W] & {STRB_W{cdc_w_data_fifo}};
      assign fab_port_down_o = !cdc_f_run;
    end
  endgenerate

endmodule

`default_nettype wire
