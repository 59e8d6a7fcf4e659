// Hickory-AXI checker: hk_dbg_mgr (debug AXI manager), bound to every instance; ports only (the
// port names of the interface contract between the units, section "Debug manager").
//
// Rules on the AXI manager outputs (AMBA AXI protocol specification, "Handshake process",
// "Write data"; the debug manager's unit page, "Transfer"):
//   - AWVALID, WVALID and ARVALID held until their READY, the payload stable meanwhile;
//   - one transaction in flight: no AWVALID or ARVALID from the cycle after an address
//     handshake until the cycle after its B or RLAST handshake; never AWVALID and ARVALID in
//     the same cycle;
//   - W only for a write whose AW is presented (in the same cycle as AW or later), at most
//     AWLEN + 1 beats, WLAST exactly on beat AWLEN;
//   - AxID 0, AxLOCK 0, AxUSER 0, AWATOP 0 while the address is valid;
//   - BREADY and RREADY always high (the debug manager never back-pressures responses).
// Rules on its register bus (Hickory-AXI registers, "Register bus"): every request in its range
// (0x3400 - 0x3FFF) acknowledged exactly once, at least one cycle after it and within 8
// cycles; rb_rdata_o and rb_err_o 0 outside the acknowledge; the bus side: no new request in
// the range before the previous one's acknowledge.
// All properties are single expressions over current values and a few flops; the rules start
// in the first cycle out of reset.

`ifndef HK_DBG_MGR_CHK_SV
`define HK_DBG_MGR_CHK_SV

module hk_dbg_mgr_chk #(
    parameter integer ADDR_W   = 32,
    parameter integer DATA_W   = 64,
    parameter integer USER_W   = 1,
    parameter integer MGR_ID_W = 4
) (
    input logic                clk_i,
    input logic                rst_ni,
    // Register bus
    input logic                rb_req_i,
    input logic [        15:0] rb_addr_i,
    input logic                rb_ack_o,
    input logic [        31:0] rb_rdata_o,
    input logic                rb_err_o,
    // AW
    input logic                m_awvalid_o,
    input logic                m_awready_i,
    input logic [MGR_ID_W-1:0] m_awid_o,
    input logic [  ADDR_W-1:0] m_awaddr_o,
    input logic [         7:0] m_awlen_o,
    input logic [         2:0] m_awsize_o,
    input logic [         1:0] m_awburst_o,
    input logic                m_awlock_o,
    input logic [         3:0] m_awcache_o,
    input logic [         2:0] m_awprot_o,
    input logic [         3:0] m_awqos_o,
    input logic [  USER_W-1:0] m_awuser_o,
    input logic [         5:0] m_awatop_o,
    // W
    input logic                m_wvalid_o,
    input logic                m_wready_i,
    input logic [  DATA_W-1:0] m_wdata_o,
    input logic [DATA_W/8-1:0] m_wstrb_o,
    input logic                m_wlast_o,
    // B
    input logic                m_bvalid_i,
    input logic                m_bready_o,
    // AR
    input logic                m_arvalid_o,
    input logic                m_arready_i,
    input logic [MGR_ID_W-1:0] m_arid_o,
    input logic [  ADDR_W-1:0] m_araddr_o,
    input logic [         7:0] m_arlen_o,
    input logic [         2:0] m_arsize_o,
    input logic [         1:0] m_arburst_o,
    input logic                m_arlock_o,
    input logic [         3:0] m_arcache_o,
    input logic [         2:0] m_arprot_o,
    input logic [         3:0] m_arqos_o,
    input logic [  USER_W-1:0] m_aruser_o,
    // R
    input logic                m_rvalid_i,
    input logic                m_rready_o,
    input logic                m_rlast_i
);

  localparam logic [7:0] RANGE_FIRST = 8'h34;
  localparam logic [7:0] RANGE_LAST = 8'h3F;
  localparam logic [3:0] ACK_LIMIT = 4'd8;
  localparam integer AX_W = MGR_ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4 + USER_W;
  localparam integer W_W = DATA_W + DATA_W / 8 + 1;

  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_last_hs;
  assign aw_hs = m_awvalid_o && m_awready_i;
  assign w_hs = m_wvalid_o && m_wready_i;
  assign b_hs = m_bvalid_i && m_bready_o;
  assign ar_hs = m_arvalid_o && m_arready_i;
  assign r_last_hs = m_rvalid_i && m_rready_o && m_rlast_i;

  logic [AX_W-1:0] aw_payload;
  logic [AX_W-1:0] ar_payload;
  logic [ W_W-1:0] w_payload;
  assign aw_payload = {
    m_awid_o,
    m_awaddr_o,
    m_awlen_o,
    m_awsize_o,
    m_awburst_o,
    m_awlock_o,
    m_awcache_o,
    m_awprot_o,
    m_awqos_o,
    m_awuser_o
  };
  assign ar_payload = {
    m_arid_o,
    m_araddr_o,
    m_arlen_o,
    m_arsize_o,
    m_arburst_o,
    m_arlock_o,
    m_arcache_o,
    m_arprot_o,
    m_arqos_o,
    m_aruser_o
  };
  assign w_payload = {m_wdata_o, m_wstrb_o, m_wlast_o};

  // Previous cycle: waiting valids and their payloads.
  logic aw_wait_q;
  logic w_wait_q;
  logic ar_wait_q;
  logic [AX_W-1:0] aw_payload_q;
  logic [AX_W-1:0] ar_payload_q;
  logic [W_W-1:0] w_payload_q;
  logic [5:0] awatop_q;
  // Transaction state: an address handshake done and its response not complete (busy_q);
  // the write in progress has presented its AW (aw_seen_q) and its W beats so far (w_cnt_q,
  // w_done_q after WLAST), its AWLEN (len_q).
  logic busy_q;
  logic aw_seen_q;
  logic w_done_q;
  logic [8:0] w_cnt_q;
  logic [7:0] len_q;
  // Register bus.
  logic in_range;
  logic pend_q;
  logic [3:0] wait_q;

  assign in_range = rb_req_i && (rb_addr_i[15:8] >= RANGE_FIRST) && (rb_addr_i[15:8] <= RANGE_LAST);

  always_ff @(posedge clk_i) begin
    aw_payload_q <= aw_payload;
    ar_payload_q <= ar_payload;
    w_payload_q <= w_payload;
    awatop_q <= m_awatop_o;
    if (!rst_ni) begin
      aw_wait_q <= 1'b0;
      w_wait_q <= 1'b0;
      ar_wait_q <= 1'b0;
      busy_q <= 1'b0;
      aw_seen_q <= 1'b0;
      w_done_q <= 1'b0;
      w_cnt_q <= '0;
      len_q <= '0;
      pend_q <= 1'b0;
      wait_q <= '0;
    end else begin
      aw_wait_q <= m_awvalid_o && !m_awready_i;
      w_wait_q  <= m_wvalid_o && !m_wready_i;
      ar_wait_q <= m_arvalid_o && !m_arready_i;
      if (aw_hs || ar_hs) busy_q <= 1'b1;
      else if (b_hs || r_last_hs) busy_q <= 1'b0;
      if (m_awvalid_o && !aw_seen_q) begin
        aw_seen_q <= 1'b1;
        len_q <= m_awlen_o;
      end else if (b_hs) begin
        aw_seen_q <= 1'b0;
      end
      if (b_hs) begin
        w_cnt_q  <= '0;
        w_done_q <= 1'b0;
      end else if (w_hs) begin
        w_cnt_q <= w_cnt_q + 9'd1;
        if (m_wlast_o) w_done_q <= 1'b1;
      end
      if (in_range) begin
        pend_q <= 1'b1;
        wait_q <= '0;
      end else if (rb_ack_o) begin
        pend_q <= 1'b0;
      end else if (pend_q && wait_q != 4'hF) begin
        wait_q <= wait_q + 4'd1;
      end
    end
  end

  // The AWLEN of the write in progress (this cycle's when its AW is presented first now).
  logic [7:0] len_now;
  assign len_now = aw_seen_q ? len_q : m_awlen_o;

  // ------------------------------------------------------------------------------------------
  // Handshakes
  // ------------------------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!aw_wait_q || m_awvalid_o))
  else $error("hk_dbg_mgr_chk: AWVALID dropped before AWREADY");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!aw_wait_q || aw_payload == aw_payload_q
                   && m_awatop_o == awatop_q))
  else $error("hk_dbg_mgr_chk: AW payload changed while waiting for AWREADY");

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!w_wait_q || m_wvalid_o))
  else $error("hk_dbg_mgr_chk: WVALID dropped before WREADY");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!w_wait_q || w_payload == w_payload_q))
  else $error("hk_dbg_mgr_chk: W payload changed while waiting for WREADY");

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!ar_wait_q || m_arvalid_o))
  else $error("hk_dbg_mgr_chk: ARVALID dropped before ARREADY");

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!ar_wait_q || ar_payload == ar_payload_q))
  else $error("hk_dbg_mgr_chk: AR payload changed while waiting for ARREADY");

  // ------------------------------------------------------------------------------------------
  // One transaction at a time
  // ------------------------------------------------------------------------------------------
  a_one_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!busy_q || !(m_awvalid_o || m_arvalid_o)))
  else $error("hk_dbg_mgr_chk: a new address while a transaction is in flight");

  a_no_aw_with_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(m_awvalid_o && m_arvalid_o)))
  else $error("hk_dbg_mgr_chk: AWVALID and ARVALID in the same cycle");

  // ------------------------------------------------------------------------------------------
  // Write data
  // ------------------------------------------------------------------------------------------
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!m_wvalid_o || aw_seen_q || m_awvalid_o))
  else $error("hk_dbg_mgr_chk: WVALID before the write's AW");

  a_w_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!m_wvalid_o || !w_done_q))
  else $error("hk_dbg_mgr_chk: a W beat after WLAST of the write in progress");

  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!m_wvalid_o ||
                   m_wlast_o == (w_cnt_q == {1'b0, len_now})))
  else $error("hk_dbg_mgr_chk: WLAST %0d on beat %0d of AWLEN %0d", m_wlast_o, w_cnt_q, len_now);

  // ------------------------------------------------------------------------------------------
  // Fixed attributes and readies
  // ------------------------------------------------------------------------------------------
  a_aw_fixed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!m_awvalid_o || (m_awid_o == '0 &&
                   !m_awlock_o && m_awuser_o == '0 && m_awatop_o == '0)))
  else $error("hk_dbg_mgr_chk: AWID, AWLOCK, AWUSER or AWATOP not 0");

  a_ar_fixed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!m_arvalid_o || (m_arid_o == '0 &&
                   !m_arlock_o && m_aruser_o == '0)))
  else $error("hk_dbg_mgr_chk: ARID, ARLOCK or ARUSER not 0");

  a_readies :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (m_bready_o && m_rready_o))
  else $error("hk_dbg_mgr_chk: BREADY or RREADY low");

  // ------------------------------------------------------------------------------------------
  // Register bus
  // ------------------------------------------------------------------------------------------
  a_ack_only_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!rb_ack_o || pend_q))
  else $error("hk_dbg_mgr_chk: acknowledge without a request in the range pending");

  a_ack_deadline :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pend_q || wait_q < ACK_LIMIT))
  else $error("hk_dbg_mgr_chk: no acknowledge within %0d cycles", ACK_LIMIT);

  a_quiet_rdata :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rb_ack_o || rb_rdata_o == '0))
  else $error("hk_dbg_mgr_chk: rb_rdata_o not 0 outside the acknowledge");

  a_quiet_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rb_ack_o || !rb_err_o))
  else $error("hk_dbg_mgr_chk: rb_err_o outside the acknowledge");

  m_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_range || !pend_q || rb_ack_o))
  else $error("hk_dbg_mgr_chk: a request while the previous one is not acknowledged");

endmodule

`endif
