// hk_dbg_mgr: debug AXI manager: one read or write of up to 16 beats at the fabric width,
// driven from registers on the register bus (range 0x3400-0x3FFF), as fabric manager NUM_MGR
// through a manager node of its own (the debug manager page; Hickory-AXI registers, "Debug
// manager registers").
// Function: hk_dbg_regs holds the registers, the status and the two buffers and decides START
// (refused while BUSY or DRAIN or with illegal attributes, from a registered check) and ABORT;
// hk_dbg_axi issues the transaction (AXI ID 0, AxLOCK, AxUSER and AWATOP 0; AxPROT[1] forced
// non-secure by a non-secure START write), generates the W strobes, stores the R beats,
// reports the completion, and abandons a transfer at its time-out (DBG_TIMEOUT), dropping its
// late responses.
// Latency: rb_ack_o three cycles after rb_req_i. A START write's AW (with W beat 0) or AR is
// valid in the cycle of its acknowledge; W beat n+1 in the cycle after the handshake of beat
// n. BUSY falls, DONE rises and evt_done_o pulses two cycles after the B handshake or the R
// beat with RLAST.
// Handshakes: register bus (one request pulse, one registered acknowledge, rb_rdata_o and
// rb_err_o 0 outside it); AXI valid/ready with every output from a register or a constant,
// BREADY and RREADY always 1. evt_done_o and evt_err_o are one-cycle pulses (registers) for
// IRQ_STATUS bits HK_IRQ_DBG_DONE and HK_IRQ_DBG_ERR.
// Parameters: ADDR_W 32..64, DATA_W 64, 128, 256 or 512 (the 256-word buffer windows),
// USER_W >= 1, MGR_ID_W >= 1.
`default_nettype none

module hk_dbg_mgr #(
    parameter integer ADDR_W   = 32,
    parameter integer DATA_W   = 64,
    parameter integer USER_W   = 2,
    parameter integer MGR_ID_W = 4
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Register bus
    rb_req_i,
    rb_write_i,
    rb_addr_i,
    rb_wdata_i,
    rb_strb_i,
    rb_prot_i,
    rb_ack_o,
    rb_rdata_o,
    rb_err_o,
    // AXI manager: AW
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
    m_aruser_o,
    // R
    m_rvalid_i,
    m_rready_o,
    m_rid_i,
    m_rdata_i,
    m_rresp_i,
    m_rlast_i,
    // Interrupt events
    evt_done_o,
    evt_err_o
);

  `include "hk_axi_defs.vh"
  `include "hk_dbg.vh"

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Register bus
  input wire rb_req_i;  // one-cycle request
  input wire rb_write_i;  // 1 = write
  input wire [15:0] rb_addr_i;  // byte address
  input wire [31:0] rb_wdata_i;  // write data
  input wire [3:0] rb_strb_i;  // byte strobes
  input wire [2:0] rb_prot_i;  // PPROT: bit 1 of the START write forces AxPROT[1]
  output wire rb_ack_o;  // one-cycle acknowledge
  output wire [31:0] rb_rdata_o;  // read data, 0 outside the acknowledge
  output wire rb_err_o;  // PSLVERR, with the acknowledge
  // AXI manager: AW
  output wire m_awvalid_o;  // AWVALID
  input wire m_awready_i;  // AWREADY
  output wire [MGR_ID_W-1:0] m_awid_o;  // AWID, 0
  output wire [ADDR_W-1:0] m_awaddr_o;  // AWADDR
  output wire [HK_LEN_W-1:0] m_awlen_o;  // AWLEN
  output wire [HK_SIZE_W-1:0] m_awsize_o;  // AWSIZE
  output wire [HK_BURST_W-1:0] m_awburst_o;  // AWBURST
  output wire m_awlock_o;  // AWLOCK, 0
  output wire [HK_CACHE_W-1:0] m_awcache_o;  // AWCACHE
  output wire [HK_PROT_W-1:0] m_awprot_o;  // AWPROT
  output wire [HK_QOS_W-1:0] m_awqos_o;  // AWQOS
  output wire [USER_W-1:0] m_awuser_o;  // AWUSER, 0
  output wire [HK_ATOP_W-1:0] m_awatop_o;  // AWATOP, 0
  // W
  output wire m_wvalid_o;  // WVALID
  input wire m_wready_i;  // WREADY
  output wire [DATA_W-1:0] m_wdata_o;  // WDATA
  output wire [DATA_W/8-1:0] m_wstrb_o;  // WSTRB
  output wire m_wlast_o;  // WLAST
  // B
  input wire m_bvalid_i;  // BVALID
  output wire m_bready_o;  // BREADY, 1
  input wire [MGR_ID_W-1:0] m_bid_i;  // BID
  input wire [HK_RESP_W-1:0] m_bresp_i;  // BRESP
  // AR
  output wire m_arvalid_o;  // ARVALID
  input wire m_arready_i;  // ARREADY
  output wire [MGR_ID_W-1:0] m_arid_o;  // ARID, 0
  output wire [ADDR_W-1:0] m_araddr_o;  // ARADDR
  output wire [HK_LEN_W-1:0] m_arlen_o;  // ARLEN
  output wire [HK_SIZE_W-1:0] m_arsize_o;  // ARSIZE
  output wire [HK_BURST_W-1:0] m_arburst_o;  // ARBURST
  output wire m_arlock_o;  // ARLOCK, 0
  output wire [HK_CACHE_W-1:0] m_arcache_o;  // ARCACHE
  output wire [HK_PROT_W-1:0] m_arprot_o;  // ARPROT
  output wire [HK_QOS_W-1:0] m_arqos_o;  // ARQOS
  output wire [USER_W-1:0] m_aruser_o;  // ARUSER, 0
  // R
  input wire m_rvalid_i;  // RVALID
  output wire m_rready_o;  // RREADY, 1
  input wire [MGR_ID_W-1:0] m_rid_i;  // RID
  input wire [DATA_W-1:0] m_rdata_i;  // RDATA
  input wire [HK_RESP_W-1:0] m_rresp_i;  // RRESP
  input wire m_rlast_i;  // RLAST
  // Interrupt events
  output wire evt_done_o;  // HK_IRQ_DBG_DONE pulse: a transfer completed
  output wire evt_err_o;  // HK_IRQ_DBG_ERR pulse: a START refused, or SLVERR / DECERR

  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  generate
    if ((ADDR_W < 32) || (ADDR_W > 64)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_dbg_mgr: ADDR_W = %0d is outside 32..64", ADDR_W);
        $finish;
      end
    end
    if ((DATA_W != 64) && (DATA_W != 128) && (DATA_W != 256) && (DATA_W != 512))
    begin : g_err_data_w
      initial begin
        $display("ERROR: hk_dbg_mgr: DATA_W = %0d is not 64, 128, 256 or 512", DATA_W);
        $finish;
      end
    end
    if (USER_W < 1) begin : g_err_user_w
      initial begin
        $display("ERROR: hk_dbg_mgr: USER_W = %0d must be at least 1", USER_W);
        $finish;
      end
    end
    if (MGR_ID_W < 1) begin : g_err_mgr_id_w
      initial begin
        $display("ERROR: hk_dbg_mgr: MGR_ID_W = %0d must be at least 1", MGR_ID_W);
        $finish;
      end
    end
  endgenerate

  // Transfer attributes, start and completion between the two halves.
  wire [ADDR_W-1:0] dbg_addr;
  wire [HK_DBG_LEN_W-1:0] dbg_len;
  wire [HK_SIZE_W-1:0] dbg_size;
  wire [HK_BURST_W-1:0] dbg_burst;
  wire dbg_write;
  wire [HK_PROT_W-1:0] dbg_prot;
  wire [HK_QOS_W-1:0] dbg_qos;
  wire [HK_CACHE_W-1:0] dbg_cache;
  wire dbg_start;
  wire [HK_DBG_TMO_W-1:0] dbg_tmo_limit;
  wire dbg_done;
  wire dbg_done_tmo;
  wire dbg_drain;
  wire [HK_RESP_W-1:0] dbg_done_resp;
  wire dbg_done_read;
  wire [HK_DBG_RBEATS_W-1:0] dbg_done_rbeats;
  wire [HK_DBG_BEAT_IDX_W-1:0] dbg_wb_idx;
  wire [DATA_W-1:0] dbg_wb_data;
  wire dbg_rbw_valid;
  wire [HK_DBG_BEAT_IDX_W-1:0] dbg_rbw_idx;
  wire [DATA_W-1:0] dbg_rbw_data;

  hk_dbg_regs #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rb_req_i     (rb_req_i),
      .rb_write_i   (rb_write_i),
      .rb_addr_i    (rb_addr_i),
      .rb_wdata_i   (rb_wdata_i),
      .rb_strb_i    (rb_strb_i),
      .rb_prot_i    (rb_prot_i),
      .rb_ack_o     (rb_ack_o),
      .rb_rdata_o   (rb_rdata_o),
      .rb_err_o     (rb_err_o),
      .addr_o       (dbg_addr),
      .len_o        (dbg_len),
      .size_o       (dbg_size),
      .burst_o      (dbg_burst),
      .write_o      (dbg_write),
      .prot_o       (dbg_prot),
      .qos_o        (dbg_qos),
      .cache_o      (dbg_cache),
      .start_o      (dbg_start),
      .tmo_limit_o  (dbg_tmo_limit),
      .done_i       (dbg_done),
      .done_tmo_i   (dbg_done_tmo),
      .drain_i      (dbg_drain),
      .done_resp_i  (dbg_done_resp),
      .done_read_i  (dbg_done_read),
      .done_rbeats_i(dbg_done_rbeats),
      .wb_idx_i     (dbg_wb_idx),
      .wb_data_o    (dbg_wb_data),
      .rbw_valid_i  (dbg_rbw_valid),
      .rbw_idx_i    (dbg_rbw_idx),
      .rbw_data_i   (dbg_rbw_data),
      .evt_done_o   (evt_done_o),
      .evt_err_o    (evt_err_o)
  );

  hk_dbg_axi #(
      .ADDR_W  (ADDR_W),
      .DATA_W  (DATA_W),
      .USER_W  (USER_W),
      .MGR_ID_W(MGR_ID_W)
  ) u_axi (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .addr_i       (dbg_addr),
      .len_i        (dbg_len),
      .size_i       (dbg_size),
      .burst_i      (dbg_burst),
      .write_i      (dbg_write),
      .prot_i       (dbg_prot),
      .qos_i        (dbg_qos),
      .cache_i      (dbg_cache),
      .start_i      (dbg_start),
      .tmo_limit_i  (dbg_tmo_limit),
      .done_o       (dbg_done),
      .done_tmo_o   (dbg_done_tmo),
      .drain_o      (dbg_drain),
      .done_resp_o  (dbg_done_resp),
      .done_read_o  (dbg_done_read),
      .done_rbeats_o(dbg_done_rbeats),
      .wb_idx_o     (dbg_wb_idx),
      .wb_data_i    (dbg_wb_data),
      .rbw_valid_o  (dbg_rbw_valid),
      .rbw_idx_o    (dbg_rbw_idx),
      .rbw_data_o   (dbg_rbw_data),
      .m_awvalid_o  (m_awvalid_o),
      .m_awready_i  (m_awready_i),
      .m_awid_o     (m_awid_o),
      .m_awaddr_o   (m_awaddr_o),
      .m_awlen_o    (m_awlen_o),
      .m_awsize_o   (m_awsize_o),
      .m_awburst_o  (m_awburst_o),
      .m_awlock_o   (m_awlock_o),
      .m_awcache_o  (m_awcache_o),
      .m_awprot_o   (m_awprot_o),
      .m_awqos_o    (m_awqos_o),
      .m_awuser_o   (m_awuser_o),
      .m_awatop_o   (m_awatop_o),
      .m_wvalid_o   (m_wvalid_o),
      .m_wready_i   (m_wready_i),
      .m_wdata_o    (m_wdata_o),
      .m_wstrb_o    (m_wstrb_o),
      .m_wlast_o    (m_wlast_o),
      .m_bvalid_i   (m_bvalid_i),
      .m_bready_o   (m_bready_o),
      .m_bid_i      (m_bid_i),
      .m_bresp_i    (m_bresp_i),
      .m_arvalid_o  (m_arvalid_o),
      .m_arready_i  (m_arready_i),
      .m_arid_o     (m_arid_o),
      .m_araddr_o   (m_araddr_o),
      .m_arlen_o    (m_arlen_o),
      .m_arsize_o   (m_arsize_o),
      .m_arburst_o  (m_arburst_o),
      .m_arlock_o   (m_arlock_o),
      .m_arcache_o  (m_arcache_o),
      .m_arprot_o   (m_arprot_o),
      .m_arqos_o    (m_arqos_o),
      .m_aruser_o   (m_aruser_o),
      .m_rvalid_i   (m_rvalid_i),
      .m_rready_o   (m_rready_o),
      .m_rid_i      (m_rid_i),
      .m_rdata_i    (m_rdata_i),
      .m_rresp_i    (m_rresp_i),
      .m_rlast_i    (m_rlast_i)
  );

endmodule

`default_nettype wire
