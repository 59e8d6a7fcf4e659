// hk_dbg_axi: transfer sequencing of the debug manager: one AXI read or write of up to 16 beats
// at the fabric width, with the W strobes of the AMBA AXI protocol specification ("Transfer
// address", "Narrow transfers", "Unaligned transfers").
// Function: start_i (attributes stable on the inputs until done_o) sets AWVALID with WVALID
// and beat 0 of W (write), or ARVALID (read). W beat n carries beat n of the write buffer and
// the byte lanes of its beat address (FIXED: the start address; INCR: aligned plus n * 2**SIZE,
// beat 0 at the start address; WRAP: wrapped at (LEN+1) * 2**SIZE); WLAST on beat LEN. R beat
// n is written into beat n of the read buffer; the first RRESP that is not OKAY is kept.
// Latency: AW/AR and the first W beat valid one cycle after start_i; beat n+1 in the cycle
// after the handshake of beat n. done_o one cycle after the B handshake (and not before the
// last W handshake and the AW handshake) or after the R beat with RLAST.
// Handshakes: AXI valid/ready; every AXI output is a register or a constant (ID 0, AxLOCK 0,
// AxUSER 0, AWATOP 0, BREADY and RREADY 1: responses are never back-pressured). The payload
// of AW and AR is the attribute registers of hk_dbg_regs, which do not change while BUSY.
// A B that arrives before the last W handshake (outside the protocol) is kept until it.
// Responses outside a transfer of their direction are ignored; RIDs and BIDs are not checked
// (one transaction at a time, ID 0). R beats past the 16th are counted and not stored.
// Time-out: a down-counter loaded with tmo_limit_i at start_i (0 = none); without a completion
// event by cycle start + LIMIT the transfer is abandoned in that cycle: done_o with done_tmo_o
// one cycle later; the owed AW/AR and W handshakes are still made, later B and R are accepted
// and dropped (not stored), drain_o is high until the abandoned transfer's last handshake.
// Parameters: ADDR_W 32..64, DATA_W 64..512 (power of two), USER_W >= 1, MGR_ID_W >= 1.
`default_nettype none

module hk_dbg_axi #(
    parameter integer ADDR_W   = 32,
    parameter integer DATA_W   = 64,
    parameter integer USER_W   = 2,
    parameter integer MGR_ID_W = 4
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Transfer attributes and start
    addr_i,
    len_i,
    size_i,
    burst_i,
    write_i,
    prot_i,
    qos_i,
    cache_i,
    start_i,
    tmo_limit_i,
    // Completion
    done_o,
    done_tmo_o,
    drain_o,
    done_resp_o,
    done_read_o,
    done_rbeats_o,
    // Write buffer beat read
    wb_idx_o,
    wb_data_i,
    // Read buffer beat write
    rbw_valid_o,
    rbw_idx_o,
    rbw_data_o,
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
    m_rlast_i
);

  `include "hk_axi_defs.vh"
  `include "hk_dbg.vh"

  localparam integer NB = DATA_W / 8;  // byte lanes
  localparam integer LANE_W = $clog2(NB);  // lane address bits
  localparam [HK_DBG_RBEATS_W-1:0] RBEATS_MAX = {HK_DBG_RBEATS_W{1'b1}};

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Transfer attributes (registers, stable from start_i to done_o) and start
  input wire [ADDR_W-1:0] addr_i;  // start address
  input wire [HK_DBG_LEN_W-1:0] len_i;  // AxLEN[3:0]
  input wire [HK_SIZE_W-1:0] size_i;  // AxSIZE, at most clog2(DATA_W/8)
  input wire [HK_BURST_W-1:0] burst_i;  // AxBURST: FIXED, INCR or WRAP
  input wire write_i;  // 1 = write
  input wire [HK_PROT_W-1:0] prot_i;  // AxPROT
  input wire [HK_QOS_W-1:0] qos_i;  // AxQOS
  input wire [HK_CACHE_W-1:0] cache_i;  // AxCACHE
  input wire start_i;  // start the transfer (one cycle, attributes checked)
  input wire [HK_DBG_TMO_W-1:0] tmo_limit_i;  // DBG_TIMEOUT.LIMIT, sampled at start_i
  // Completion
  output wire done_o;  // the transfer completed or timed out (one cycle)
  output wire done_tmo_o;  // ... by its time-out (with done_o)
  output wire drain_o;  // an abandoned transfer still owes handshakes or responses
  output wire [HK_RESP_W-1:0] done_resp_o;  // BRESP, or the first RRESP that is not OKAY
  output wire done_read_o;  // the transfer was a read
  output wire [HK_DBG_RBEATS_W-1:0] done_rbeats_o;  // R beats received (with done_o)
  // Write buffer beat read
  output wire [HK_DBG_BEAT_IDX_W-1:0] wb_idx_o;  // beat to load into W next
  input wire [DATA_W-1:0] wb_data_i;  // that beat of the write buffer
  // Read buffer beat write
  output wire rbw_valid_o;  // store the R beat
  output wire [HK_DBG_BEAT_IDX_W-1:0] rbw_idx_o;  // its beat index
  output wire [DATA_W-1:0] rbw_data_o;  // RDATA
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
  output wire [NB-1:0] m_wstrb_o;  // WSTRB
  output wire m_wlast_o;  // WLAST
  // B
  input wire m_bvalid_i;  // BVALID
  output wire m_bready_o;  // BREADY, 1
  input wire [MGR_ID_W-1:0] m_bid_i;  // BID: not checked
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
  input wire [MGR_ID_W-1:0] m_rid_i;  // RID: not checked
  input wire [DATA_W-1:0] m_rdata_i;  // RDATA
  input wire [HK_RESP_W-1:0] m_rresp_i;  // RRESP
  input wire m_rlast_i;  // RLAST

  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  generate
    if ((ADDR_W < 32) || (ADDR_W > 64)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_dbg_axi: ADDR_W = %0d is outside 32..64", ADDR_W);
        $finish;
      end
    end
    if ((DATA_W < 64) || (DATA_W > 512) || ((DATA_W & (DATA_W - 1)) != 0)) begin : g_err_data_w
      initial begin
        $display("ERROR: hk_dbg_axi: DATA_W = %0d is not a power of two in 64..512", DATA_W);
        $finish;
      end
    end
    if ((USER_W < 1) || (MGR_ID_W < 1)) begin : g_err_user_id
      initial begin
        $display("ERROR: hk_dbg_axi: USER_W = %0d and MGR_ID_W = %0d must be at least 1", USER_W,
                 MGR_ID_W);
        $finish;
      end
    end
  endgenerate

  // IDs are not checked: the manager has one transaction in flight, with ID 0.
  (* maybe_unused *)
  wire [2*MGR_ID_W-1:0] dba_unused_ids = {m_bid_i, m_rid_i};

  // ---------------------------------------------------------------------------------------
  // Transfer state
  // ---------------------------------------------------------------------------------------
  reg dba_wr_act_q;  // a write is in progress (start to done)
  reg dba_rd_act_q;  // a read is in progress
  reg dba_awvalid_q;
  reg dba_arvalid_q;
  reg dba_wvalid_q;
  reg dba_wlast_q;
  reg [HK_DBG_BEAT_IDX_W-1:0] dba_widx_q;  // next beat to load into W; 0 when no W is due
  reg [LANE_W-1:0] dba_waddr_q;  // lane address of that beat
  reg [DATA_W-1:0] dba_wdata_q;
  reg [NB-1:0] dba_wstrb_q;
  reg dba_bseen_q;  // B taken before the last W handshake
  reg [HK_RESP_W-1:0] dba_bresp_q;  // its BRESP
  reg [HK_DBG_RBEATS_W-1:0] dba_rcnt_q;  // R beats received
  reg [HK_RESP_W-1:0] dba_racc_q;  // first RRESP that is not OKAY, or OKAY
  reg dba_done_q;
  reg [HK_RESP_W-1:0] dba_done_resp_q;
  reg dba_done_read_q;
  reg dba_done_tmo_q;
  reg [HK_DBG_TMO_W-1:0] dba_tmo_q;  // cycles left before the time-out; 0 = none
  reg dba_drop_q;  // the transfer in progress was abandoned by its time-out

  wire dba_start_wr = start_i && write_i;
  wire dba_start_rd = start_i && !write_i;
  wire dba_aw_hs = dba_awvalid_q && m_awready_i;
  wire dba_ar_hs = dba_arvalid_q && m_arready_i;
  wire dba_w_hs = dba_wvalid_q && m_wready_i;
  wire dba_w_last_hs = dba_w_hs && dba_wlast_q;
  wire dba_w_load = dba_start_wr || (dba_w_hs && !dba_wlast_q);
  // Write: B taken (BREADY is 1); completion once AW and every W beat have gone.
  wire dba_b_take = dba_wr_act_q && m_bvalid_i && !dba_bseen_q;
  wire dba_b_got = dba_bseen_q || dba_b_take;
  wire dba_wr_done = dba_wr_act_q && dba_b_got && !dba_awvalid_q && !dba_wvalid_q;
  wire [HK_RESP_W-1:0] dba_wr_resp = dba_bseen_q ? dba_bresp_q : m_bresp_i;
  // Read: R taken (RREADY is 1) once AR has gone; completion at RLAST.
  wire dba_r_take = dba_rd_act_q && !dba_arvalid_q && m_rvalid_i;
  wire dba_rd_done = dba_r_take && m_rlast_i;
  wire [HK_RESP_W-1:0] dba_rd_resp = (dba_racc_q == HK_RESP_OKAY) ? m_rresp_i : dba_racc_q;
  // Time-out: the counter's value 1 (a register compare) with the transfer active, not yet
  // abandoned and not completing in this cycle (a completion in the last cycle wins).
  localparam [HK_DBG_TMO_W-1:0] TMO_ONE = {{(HK_DBG_TMO_W - 1) {1'b0}}, 1'b1};
  localparam [HK_DBG_TMO_W-1:0] TMO_ZERO = {HK_DBG_TMO_W{1'b0}};
  wire dba_act = dba_wr_act_q || dba_rd_act_q;
  wire dba_cpl = dba_wr_done || dba_rd_done;  // completion event of the transfer
  wire dba_tmo_fire = (dba_tmo_q == TMO_ONE) && dba_act && !dba_drop_q && !dba_cpl;

  // ---------------------------------------------------------------------------------------
  // W beat addresses and strobes (lane address bits only: the beat address modulo DATA_W/8).
  // Size mask 2**SIZE - 1; burst mask: FIXED 0 (the address repeats), INCR all ones, WRAP
  // (LEN << SIZE) | size mask, that is (LEN + 1) * 2**SIZE - 1 for LEN + 1 a power of two.
  // ---------------------------------------------------------------------------------------
  wire [LANE_W-1:0] dba_smask = ~({LANE_W{1'b1}} << size_i);
  // Only the lane address bits of LEN << SIZE are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HK_DBG_LEN_W+LANE_W-1:0] dba_len_sh = {{LANE_W{1'b0}}, len_i} << size_i;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LANE_W-1:0] dba_bmask;

  always @(*) begin : p_bmask
    case (burst_i)
      HK_BURST_FIXED: dba_bmask = {LANE_W{1'b0}};
      HK_BURST_WRAP: dba_bmask = dba_len_sh[LANE_W-1:0] | dba_smask;
      default: dba_bmask = {LANE_W{1'b1}};
    endcase
  end

  // Lane address of the beat being loaded, and of the beat after it: the aligned address plus
  // 2**SIZE, that is (address | size mask) + 1, kept outside the burst mask.
  wire [LANE_W-1:0] dba_cur_addr = dba_start_wr ? addr_i[LANE_W-1:0] : dba_waddr_q;
  wire [LANE_W-1:0] dba_lin_addr = (dba_cur_addr | dba_smask) + {{(LANE_W - 1) {1'b0}}, 1'b1};
  wire [LANE_W-1:0] dba_nxt_addr = (dba_cur_addr & ~dba_bmask) | (dba_lin_addr & dba_bmask);

  // Strobes: lanes from the beat address up to the next 2**SIZE boundary.
  reg [NB-1:0] dba_strb;

  always @(*) begin : p_strb
    integer i;
    for (i = 0; i < NB; i = i + 1) begin
      dba_strb[i] = (i[LANE_W-1:0] >= dba_cur_addr) &&
          ((i[LANE_W-1:0] | dba_smask) == (dba_cur_addr | dba_smask));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Next-state logic
  // ---------------------------------------------------------------------------------------
  reg dba_wr_act_d;
  reg dba_rd_act_d;
  reg dba_awvalid_d;
  reg dba_arvalid_d;
  reg dba_wvalid_d;
  reg [HK_DBG_BEAT_IDX_W-1:0] dba_widx_d;
  reg dba_bseen_d;
  reg [HK_DBG_RBEATS_W-1:0] dba_rcnt_d;
  reg [HK_RESP_W-1:0] dba_racc_d;
  reg [HK_DBG_TMO_W-1:0] dba_tmo_d;
  reg dba_drop_d;

  always @(*) begin : p_tmo
    dba_tmo_d = dba_tmo_q;
    if (start_i) begin
      dba_tmo_d = tmo_limit_i;
    end else if (dba_tmo_q != TMO_ZERO) begin
      dba_tmo_d = dba_tmo_q - TMO_ONE;
    end
  end

  // Abandoned from the time-out to the transfer's last handshake.
  always @(*) begin : p_drop
    dba_drop_d = dba_drop_q;
    if (dba_tmo_fire) begin
      dba_drop_d = 1'b1;
    end else if (dba_cpl) begin
      dba_drop_d = 1'b0;
    end
  end

  always @(*) begin : p_act
    dba_wr_act_d = dba_wr_act_q;
    dba_rd_act_d = dba_rd_act_q;
    if (dba_start_wr) dba_wr_act_d = 1'b1;
    if (dba_wr_done) dba_wr_act_d = 1'b0;
    if (dba_start_rd) dba_rd_act_d = 1'b1;
    if (dba_rd_done) dba_rd_act_d = 1'b0;
  end

  always @(*) begin : p_addr_valid
    dba_awvalid_d = dba_awvalid_q;
    dba_arvalid_d = dba_arvalid_q;
    if (dba_start_wr) dba_awvalid_d = 1'b1;
    if (dba_aw_hs) dba_awvalid_d = 1'b0;
    if (dba_start_rd) dba_arvalid_d = 1'b1;
    if (dba_ar_hs) dba_arvalid_d = 1'b0;
  end

  always @(*) begin : p_w
    dba_wvalid_d = dba_wvalid_q;
    dba_widx_d   = dba_widx_q;
    if (dba_w_load) begin
      dba_wvalid_d = 1'b1;
      dba_widx_d   = dba_widx_q + {{(HK_DBG_BEAT_IDX_W - 1) {1'b0}}, 1'b1};
    end else if (dba_w_last_hs) begin
      dba_wvalid_d = 1'b0;
      dba_widx_d   = {HK_DBG_BEAT_IDX_W{1'b0}};
    end
  end

  always @(*) begin : p_b
    dba_bseen_d = dba_bseen_q;
    if (dba_b_take && !dba_wr_done) dba_bseen_d = 1'b1;
    if (dba_wr_done) dba_bseen_d = 1'b0;
  end

  always @(*) begin : p_r
    dba_rcnt_d = dba_rcnt_q;
    dba_racc_d = dba_racc_q;
    if (dba_start_rd) begin
      dba_rcnt_d = {HK_DBG_RBEATS_W{1'b0}};
      dba_racc_d = HK_RESP_OKAY;
    end else if (dba_r_take) begin
      if (dba_rcnt_q != RBEATS_MAX) begin
        dba_rcnt_d = dba_rcnt_q + {{(HK_DBG_RBEATS_W - 1) {1'b0}}, 1'b1};
      end
      if (dba_racc_q == HK_RESP_OKAY) dba_racc_d = m_rresp_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dba_wr_act_q    <= 1'b0;
      dba_rd_act_q    <= 1'b0;
      dba_awvalid_q   <= 1'b0;
      dba_arvalid_q   <= 1'b0;
      dba_wvalid_q    <= 1'b0;
      dba_widx_q      <= {HK_DBG_BEAT_IDX_W{1'b0}};
      dba_bseen_q     <= 1'b0;
      dba_rcnt_q      <= {HK_DBG_RBEATS_W{1'b0}};
      dba_racc_q      <= HK_RESP_OKAY;
      dba_done_q      <= 1'b0;
      dba_done_read_q <= 1'b0;
      dba_done_tmo_q  <= 1'b0;
      dba_tmo_q       <= TMO_ZERO;
      dba_drop_q      <= 1'b0;
    end else begin
      dba_wr_act_q    <= dba_wr_act_d;
      dba_rd_act_q    <= dba_rd_act_d;
      dba_awvalid_q   <= dba_awvalid_d;
      dba_arvalid_q   <= dba_arvalid_d;
      dba_wvalid_q    <= dba_wvalid_d;
      dba_widx_q      <= dba_widx_d;
      dba_bseen_q     <= dba_bseen_d;
      dba_rcnt_q      <= dba_rcnt_d;
      dba_racc_q      <= dba_racc_d;
      dba_done_q      <= (dba_cpl && !dba_drop_q) || dba_tmo_fire;
      dba_done_read_q <= dba_rd_done;
      dba_done_tmo_q  <= dba_tmo_fire;
      dba_tmo_q       <= dba_tmo_d;
      dba_drop_q      <= dba_drop_d;
    end
  end

  // W beat payload: loaded at the start and after each handshake that is not the last.
  always @(posedge clk_i) begin
    if (dba_w_load) begin
      dba_wdata_q <= wb_data_i;
      dba_wstrb_q <= dba_strb;
      dba_waddr_q <= dba_nxt_addr;
    end
  end

  // WLAST: control state of the W handshake (reset).
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dba_wlast_q <= 1'b0;
    end else if (dba_w_load) begin
      dba_wlast_q <= (dba_widx_q == len_i);
    end
  end

  always @(posedge clk_i) begin
    if (dba_b_take) begin
      dba_bresp_q <= m_bresp_i;
    end
  end

  always @(posedge clk_i) begin
    if (dba_wr_done || dba_rd_done) begin
      dba_done_resp_q <= dba_wr_done ? dba_wr_resp : dba_rd_resp;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign done_o        = dba_done_q;
  assign done_resp_o   = dba_done_resp_q;
  assign done_read_o   = dba_done_read_q;
  assign done_tmo_o    = dba_done_tmo_q;
  assign drain_o       = dba_drop_q;
  assign done_rbeats_o = dba_rcnt_q;
  assign wb_idx_o      = dba_widx_q;
  assign rbw_valid_o   = dba_r_take && !dba_rcnt_q[HK_DBG_RBEATS_W-1] && !dba_drop_q;
  assign rbw_idx_o     = dba_rcnt_q[HK_DBG_BEAT_IDX_W-1:0];
  assign rbw_data_o    = m_rdata_i;

  assign m_awvalid_o   = dba_awvalid_q;
  assign m_awid_o      = {MGR_ID_W{1'b0}};
  assign m_awaddr_o    = addr_i;
  assign m_awlen_o     = {{(HK_LEN_W - HK_DBG_LEN_W) {1'b0}}, len_i};
  assign m_awsize_o    = size_i;
  assign m_awburst_o   = burst_i;
  assign m_awlock_o    = HK_LOCK_NORMAL;
  assign m_awcache_o   = cache_i;
  assign m_awprot_o    = prot_i;
  assign m_awqos_o     = qos_i;
  assign m_awuser_o    = {USER_W{1'b0}};
  assign m_awatop_o    = {HK_ATOP_W{1'b0}};
  assign m_wvalid_o    = dba_wvalid_q;
  assign m_wdata_o     = dba_wdata_q;
  assign m_wstrb_o     = dba_wstrb_q;
  assign m_wlast_o     = dba_wlast_q;
  assign m_bready_o    = 1'b1;
  assign m_arvalid_o   = dba_arvalid_q;
  assign m_arid_o      = {MGR_ID_W{1'b0}};
  assign m_araddr_o    = addr_i;
  assign m_arlen_o     = {{(HK_LEN_W - HK_DBG_LEN_W) {1'b0}}, len_i};
  assign m_arsize_o    = size_i;
  assign m_arburst_o   = burst_i;
  assign m_arlock_o    = HK_LOCK_NORMAL;
  assign m_arcache_o   = cache_i;
  assign m_arprot_o    = prot_i;
  assign m_arqos_o     = qos_i;
  assign m_aruser_o    = {USER_W{1'b0}};
  assign m_rready_o    = 1'b1;

endmodule

`default_nettype wire
