// hk_dbg_regs: register-bus block of the debug manager (0x3400-0x3FFF) with the transfer
// registers, the status, the START decision and the two 16-beat data buffers.
// Function: DBG_ADDR_LO/HI, DBG_CFG, DBG_CMD, DBG_STATUS, DBG_TIMEOUT, DBG_WBUF_w, DBG_RBUF_w
// (Hickory-AXI
// registers, "Debug manager registers"). Latency, cycle 0 being that of rb_req_i: cycle 1
// performs the registered request (writes take effect at its end) and takes a buffer read
// through the registered first level of the read tree (a beat of either buffer); cycle 2
// selects the word of the beat or a control register; rb_ack_o is high in cycle 3. START is
// decided in cycle 1 against BUSY and the registered attribute check (dbr_chk_bad_q, from the
// stored DBG_ADDR and DBG_CFG) and DRAIN; BUSY is 1 from cycle 2, start_o pulses in cycle 2.
// ABORT (while BUSY) marks the transfer: its completion sets ABORTED instead of DONE. The
// secure bit: prot_o[1] = DBG_CFG.PROT[1] | PPROT[1] of the accepted START write.
// Handshakes: rb_req_i is a one-cycle pulse, one request at a time, the next one no earlier
// than the cycle after rb_ack_o (the register bus rules), so dbr_chk_bad_q always reflects the
// last DBG_ADDR or DBG_CFG write. rb_ack_o, rb_rdata_o, rb_err_o are registers, 0 outside the
// acknowledge. done_i (one cycle) ends the transfer; evt_done_o and evt_err_o are registered
// one-cycle pulses. wb_data_o is beat wb_idx_i of DBG_WBUF (combinational tree); rbw_valid_i
// writes rbw_data_i into beat rbw_idx_i of DBG_RBUF.
// Buffers: flops with enables and no reset; a reset valid bit per DBG_WBUF word and per
// DBG_RBUF beat (written whole) makes unwritten words read 0 and leave as 0 in WDATA.
// Parameters: ADDR_W 32..64, DATA_W 64, 128, 256 or 512 (checked by hk_dbg_mgr and here).
`default_nettype none

module hk_dbg_regs #(
    parameter integer ADDR_W = 32,
    parameter integer DATA_W = 64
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
    // Transfer attributes
    addr_o,
    len_o,
    size_o,
    burst_o,
    write_o,
    prot_o,
    qos_o,
    cache_o,
    start_o,
    tmo_limit_o,
    // Completion
    done_i,
    done_tmo_i,
    drain_i,
    done_resp_i,
    done_read_i,
    done_rbeats_i,
    // Write buffer beat read
    wb_idx_i,
    wb_data_o,
    // Read buffer beat write
    rbw_valid_i,
    rbw_idx_i,
    rbw_data_i,
    // Interrupt events
    evt_done_o,
    evt_err_o
);

  `include "hk_axi_defs.vh"
  `include "hk_regs.vh"
  `include "hk_dbg.vh"

  localparam integer BW = DATA_W / 32;  // buffer words per beat
  localparam integer BW_W = $clog2(BW);
  localparam integer NW = HK_DBG_BEATS * BW;  // buffer words per buffer
  localparam integer WIDX_W = HK_DBG_BEAT_IDX_W + BW_W;  // word index width
  localparam integer BUF_W = HK_DBG_BEATS * DATA_W;  // bits per buffer
  localparam integer SIZE_MAX = $clog2(DATA_W / 8);  // largest legal AxSIZE
  localparam integer HI_W = (ADDR_W > 32) ? (ADDR_W - 32) : 1;  // DBG_ADDR_HI stored bits
  localparam [31:0] NW_U = NW;

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Register bus
  input wire rb_req_i;  // one-cycle request
  input wire rb_write_i;  // 1 = write
  input wire [15:0] rb_addr_i;  // byte address
  input wire [31:0] rb_wdata_i;  // write data
  input wire [3:0] rb_strb_i;  // byte strobes
  input wire [2:0] rb_prot_i;  // PPROT: bit 1 of a START write forces AxPROT[1]
  output wire rb_ack_o;  // one-cycle acknowledge
  output wire [31:0] rb_rdata_o;  // read data, 0 outside the acknowledge
  output wire rb_err_o;  // PSLVERR, with the acknowledge
  // Transfer attributes (registers; writes are refused while BUSY, so stable during a transfer)
  output wire [ADDR_W-1:0] addr_o;  // {DBG_ADDR_HI, DBG_ADDR_LO}
  output wire [HK_DBG_LEN_W-1:0] len_o;  // DBG_CFG.LEN
  output wire [HK_SIZE_W-1:0] size_o;  // DBG_CFG.SIZE
  output wire [HK_BURST_W-1:0] burst_o;  // DBG_CFG.BURST
  output wire write_o;  // DBG_CFG.WRITE
  output wire [HK_PROT_W-1:0] prot_o;  // DBG_CFG.PROT
  output wire [HK_QOS_W-1:0] qos_o;  // DBG_CFG.QOS
  output wire [HK_CACHE_W-1:0] cache_o;  // DBG_CFG.CACHE
  output wire start_o;  // accepted START (one cycle)
  output wire [HK_DBG_TMO_W-1:0] tmo_limit_o;  // DBG_TIMEOUT.LIMIT
  // Completion
  input wire done_i;  // the transfer completed or timed out (one cycle)
  input wire done_tmo_i;  // ... by its time-out
  input wire drain_i;  // an abandoned transfer still owes handshakes or responses
  input wire [HK_RESP_W-1:0] done_resp_i;  // its response (RESP)
  input wire done_read_i;  // it was a read (RBEATS is loaded)
  input wire [HK_DBG_RBEATS_W-1:0] done_rbeats_i;  // R beats received
  // Write buffer beat read
  input wire [HK_DBG_BEAT_IDX_W-1:0] wb_idx_i;  // beat index
  output wire [DATA_W-1:0] wb_data_o;  // beat wb_idx_i of DBG_WBUF, unwritten words 0
  // Read buffer beat write
  input wire rbw_valid_i;  // store an R beat
  input wire [HK_DBG_BEAT_IDX_W-1:0] rbw_idx_i;  // its beat index
  input wire [DATA_W-1:0] rbw_data_i;  // RDATA
  // Interrupt events
  output wire evt_done_o;  // HK_IRQ_DBG_DONE pulse
  output wire evt_err_o;  // HK_IRQ_DBG_ERR pulse

  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  generate
    if ((ADDR_W < 32) || (ADDR_W > 64)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_dbg_regs: ADDR_W = %0d is outside 32..64", ADDR_W);
        $finish;
      end
    end
    if ((DATA_W != 64) && (DATA_W != 128) && (DATA_W != 256) && (DATA_W != 512))
    begin : g_err_data_w
      initial begin
        $display("ERROR: hk_dbg_regs: DATA_W = %0d is not 64, 128, 256 or 512", DATA_W);
        $finish;
      end
    end
  endgenerate

  // Strobe merge of a write into a 32-bit value.
  function [31:0] strb_merge;
    input [31:0] old;
    input [31:0] wdata;
    input [3:0] strb;
    begin
      strb_merge = {
        strb[3] ? wdata[31:24] : old[31:24],
        strb[2] ? wdata[23:16] : old[23:16],
        strb[1] ? wdata[15:8] : old[15:8],
        strb[0] ? wdata[7:0] : old[7:0]
      };
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Cycle 0: request register. Only requests in the range are taken.
  // ---------------------------------------------------------------------------------------
  wire dbr_in_range = (rb_addr_i[15:8] >= HK_RB_DBG_FIRST) && (rb_addr_i[15:8] <= HK_RB_DBG_LAST);
  // PPROT bits 0 and 2 are not checked; the byte address bits [1:0] are 0 by the register bus
  // rules.
  (* maybe_unused *)
  wire [3:0] dbr_unused_fields = {rb_prot_i[2], rb_prot_i[0], rb_addr_i[1:0]};
  reg dbr_pns_q;  // PPROT[1] of the request: non-secure
  reg dbr_req_q;
  reg dbr_write_q;
  reg [HK_DBG_WIN_W-1:0] dbr_win_q;
  reg [HK_DBG_IDX_W-1:0] dbr_idx_q;
  reg [31:0] dbr_wdata_q;
  reg [3:0] dbr_strb_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbr_req_q <= 1'b0;
    end else begin
      dbr_req_q <= rb_req_i && dbr_in_range;
    end
  end

  always @(posedge clk_i) begin
    if (rb_req_i) begin
      dbr_write_q <= rb_write_i;
      dbr_win_q   <= rb_addr_i[11:10];
      dbr_idx_q   <= rb_addr_i[9:2];
      dbr_wdata_q <= rb_wdata_i;
      dbr_strb_q  <= rb_strb_i;
      dbr_pns_q   <= rb_prot_i[HK_DBG_PROT_NS_BIT];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Cycle 1: decode; writes and the START decision take effect at the end of the cycle.
  // ---------------------------------------------------------------------------------------
  wire dbr_wr = dbr_req_q && dbr_write_q;
  wire dbr_rd = dbr_req_q && !dbr_write_q;
  wire dbr_w_ctrl = (dbr_win_q == HK_DBG_WIN_CTRL);
  wire dbr_w_wbuf = (dbr_win_q == HK_DBG_WIN_WBUF);
  wire dbr_w_rbuf = (dbr_win_q == HK_DBG_WIN_RBUF);
  // A buffer word of this configuration.
  wire dbr_idx_ok = ({{(32 - HK_DBG_IDX_W) {1'b0}}, dbr_idx_q} < NW_U);
  wire dbr_o_addr_lo = dbr_w_ctrl && (dbr_idx_q == HK_DBG_REG_ADDR_LO);
  wire dbr_o_addr_hi = dbr_w_ctrl && (dbr_idx_q == HK_DBG_REG_ADDR_HI);
  wire dbr_o_cfg = dbr_w_ctrl && (dbr_idx_q == HK_DBG_REG_CFG);
  wire dbr_o_cmd = dbr_w_ctrl && (dbr_idx_q == HK_DBG_REG_CMD);
  wire dbr_o_status = dbr_w_ctrl && (dbr_idx_q == HK_DBG_REG_STATUS);
  wire dbr_o_tmo = dbr_w_ctrl && (dbr_idx_q == HK_DBG_REG_TIMEOUT);
  wire dbr_o_wbuf = dbr_w_wbuf && dbr_idx_ok;
  wire dbr_o_rbuf = dbr_w_rbuf && dbr_idx_ok;
  wire dbr_mapped = dbr_o_addr_lo || dbr_o_addr_hi || dbr_o_cfg || dbr_o_cmd || dbr_o_status ||
      dbr_o_tmo || dbr_o_wbuf || dbr_o_rbuf;
  // Registers that hold the transfer's attributes and data: refused while BUSY or DRAIN.
  wire dbr_o_held = dbr_o_addr_lo || dbr_o_addr_hi || dbr_o_cfg || dbr_o_tmo || dbr_o_wbuf;

  reg dbr_busy_q;
  reg dbr_chk_bad_q;
  wire dbr_hold = dbr_busy_q || drain_i;  // a transfer, or an abandoned one, is in the fabric
  wire dbr_err_busy = dbr_wr && dbr_o_held && dbr_hold;
  wire dbr_err = dbr_req_q && (!dbr_mapped || dbr_err_busy);
  wire dbr_wr_held = dbr_wr && !dbr_hold;  // a write to a held register takes effect

  // START: refused while BUSY or DRAIN (REFUSED) or with illegal attributes (BAD_PROG). ABORT:
  // acts while BUSY, ignored otherwise.
  wire dbr_cmd_start = dbr_wr && dbr_o_cmd && dbr_strb_q[0] && dbr_wdata_q[HK_DBG_CMD_START_BIT];
  wire dbr_cmd_abort = dbr_wr && dbr_o_cmd && dbr_strb_q[0] && dbr_wdata_q[HK_DBG_CMD_ABORT_BIT];
  wire dbr_refused = dbr_cmd_start && dbr_hold;
  wire dbr_bad_prog = dbr_cmd_start && !dbr_hold && dbr_chk_bad_q;
  wire dbr_start = dbr_cmd_start && !dbr_hold && !dbr_chk_bad_q;
  wire dbr_abort = dbr_cmd_abort && dbr_busy_q;

  // ---------------------------------------------------------------------------------------
  // Transfer registers: DBG_ADDR_LO, DBG_ADDR_HI, DBG_CFG (byte strobes honoured).
  // ---------------------------------------------------------------------------------------
  reg [31:0] dbr_addr_lo_q;
  reg [HI_W-1:0] dbr_addr_hi_q;
  reg [31:0] dbr_cfg_q;  // stored bits HK_DBG_CFG_MASK, others 0
  reg [HK_DBG_TMO_W-1:0] dbr_tmo_q;  // DBG_TIMEOUT.LIMIT
  reg [31:0] dbr_addr_lo_d;
  reg [HI_W-1:0] dbr_addr_hi_d;
  reg [31:0] dbr_cfg_d;
  reg [HK_DBG_TMO_W-1:0] dbr_tmo_d;
  reg [31:0] dbr_addr_hi_word;  // DBG_ADDR_HI as read

  always @(*) begin : p_addr_hi_word
    dbr_addr_hi_word = 32'd0;
    dbr_addr_hi_word[HI_W-1:0] = dbr_addr_hi_q;
  end

  // Merged write values; the bits above DBG_ADDR_HI's field are dropped.
  wire [31:0] dbr_wm_addr_lo = strb_merge(dbr_addr_lo_q, dbr_wdata_q, dbr_strb_q);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] dbr_wm_addr_hi = strb_merge(dbr_addr_hi_word, dbr_wdata_q, dbr_strb_q);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] dbr_wm_cfg = strb_merge(dbr_cfg_q, dbr_wdata_q, dbr_strb_q) & HK_DBG_CFG_MASK;
  wire [31:0] dbr_wm_tmo = strb_merge(dbr_tmo_q, dbr_wdata_q, dbr_strb_q);

  always @(*) begin : p_xfer_regs
    dbr_addr_lo_d = dbr_addr_lo_q;
    dbr_addr_hi_d = dbr_addr_hi_q;
    dbr_cfg_d     = dbr_cfg_q;
    dbr_tmo_d     = dbr_tmo_q;
    if (dbr_wr_held && dbr_o_addr_lo) dbr_addr_lo_d = dbr_wm_addr_lo;
    if (dbr_wr_held && dbr_o_addr_hi) dbr_addr_hi_d = dbr_wm_addr_hi[HI_W-1:0];
    if (dbr_wr_held && dbr_o_cfg) dbr_cfg_d = dbr_wm_cfg;
    if (dbr_wr_held && dbr_o_tmo) dbr_tmo_d = dbr_wm_tmo;
  end

  wire [HK_DBG_LEN_W-1:0] dbr_len = dbr_cfg_q[HK_DBG_CFG_LEN_LSB+:HK_DBG_LEN_W];
  wire [HK_SIZE_W-1:0] dbr_size = dbr_cfg_q[HK_DBG_CFG_SIZE_LSB+:HK_SIZE_W];
  wire [HK_BURST_W-1:0] dbr_burst = dbr_cfg_q[HK_DBG_CFG_BURST_LSB+:HK_BURST_W];

  // ---------------------------------------------------------------------------------------
  // Attribute check, registered every cycle from the stored DBG_ADDR_LO and DBG_CFG: SIZE above
  // clog2(DATA_W/8); BURST = 3; WRAP with LEN not 1, 3, 7, 15 or an address not aligned to
  // 2**SIZE; INCR whose bytes from the address aligned down to 2**SIZE cross 4 KB.
  // ---------------------------------------------------------------------------------------
  localparam [31:0] SIZE_MAX_U = SIZE_MAX;
  localparam [HK_DBG_PAGE_W:0] PAGE_BYTES = 1 << HK_DBG_PAGE_W;
  wire [HK_DBG_PAGE_W-1:0] dbr_size_mask = ~({HK_DBG_PAGE_W{1'b1}} << dbr_size);
  wire [HK_DBG_PAGE_W-1:0] dbr_page_off = dbr_addr_lo_q[HK_DBG_PAGE_W-1:0];
  wire [HK_DBG_PAGE_W-1:0] dbr_page_al = dbr_page_off & ~dbr_size_mask;
  wire [HK_DBG_LEN_W:0] dbr_beats = {1'b0, dbr_len} + 5'd1;
  wire [HK_DBG_PAGE_W-1:0] dbr_bytes = {{(HK_DBG_PAGE_W - HK_DBG_LEN_W - 1) {1'b0}}, dbr_beats} <<
      dbr_size;
  wire [HK_DBG_PAGE_W:0] dbr_end = {1'b0, dbr_page_al} + {1'b0, dbr_bytes};
  wire dbr_bad_size = ({{(32 - HK_SIZE_W) {1'b0}}, dbr_size} > SIZE_MAX_U);
  wire dbr_bad_burst = (dbr_burst == 2'b11);
  wire dbr_wrap_len_ok = (dbr_len == 4'd1) || (dbr_len == 4'd3) || (dbr_len == 4'd7) ||
      (dbr_len == 4'd15);
  wire dbr_bad_wrap = (dbr_burst == HK_BURST_WRAP) &&
      (!dbr_wrap_len_ok || ((dbr_page_off & dbr_size_mask) != {HK_DBG_PAGE_W{1'b0}}));
  wire dbr_bad_incr = (dbr_burst == HK_BURST_INCR) && (dbr_end > PAGE_BYTES);
  wire dbr_chk_bad_d = dbr_bad_size || dbr_bad_burst || dbr_bad_wrap || dbr_bad_incr;

  // ---------------------------------------------------------------------------------------
  // Status: BUSY, the W1C bits (a set wins over a clear in the same cycle), RESP, RBEATS.
  // ---------------------------------------------------------------------------------------
  reg dbr_done_q;
  reg dbr_refused_q;
  reg dbr_bad_prog_q;
  reg dbr_resp_err_q;
  reg dbr_aborted_q;
  reg dbr_timeout_q;
  reg dbr_abort_q;  // an ABORT was written during the transfer in progress
  reg dbr_nonsec_q;  // the accepted START was a non-secure write
  reg [HK_RESP_W-1:0] dbr_resp_q;
  reg [HK_DBG_RBEATS_W-1:0] dbr_rbeats_q;
  reg dbr_busy_d;
  reg dbr_done_d;
  reg dbr_refused_d;
  reg dbr_bad_prog_d;
  reg dbr_resp_err_d;
  reg dbr_aborted_d;
  reg dbr_timeout_d;
  reg dbr_abort_d;
  reg dbr_nonsec_d;
  reg [HK_RESP_W-1:0] dbr_resp_d;
  reg [HK_DBG_RBEATS_W-1:0] dbr_rbeats_d;
  wire dbr_st_w1c = dbr_wr && dbr_o_status && dbr_strb_q[0];
  wire dbr_st_w1c1 = dbr_wr && dbr_o_status && dbr_strb_q[1];  // TIMEOUT's lane
  // A completion (not a time-out), and whether it ends an aborted transfer.
  wire dbr_cpl = done_i && !done_tmo_i;
  wire dbr_tmo = done_i && done_tmo_i;
  wire dbr_done_err = dbr_cpl && done_resp_i[1];  // SLVERR or DECERR
  wire dbr_end_err = dbr_done_err || dbr_tmo || (dbr_cpl && dbr_abort_q);

  always @(*) begin : p_busy
    dbr_busy_d = dbr_busy_q;
    if (dbr_start) begin
      dbr_busy_d = 1'b1;
    end else if (done_i) begin
      dbr_busy_d = 1'b0;
    end
  end

  always @(*) begin : p_status
    dbr_done_d     = dbr_done_q;
    dbr_refused_d  = dbr_refused_q;
    dbr_bad_prog_d = dbr_bad_prog_q;
    dbr_resp_err_d = dbr_resp_err_q;
    dbr_aborted_d  = dbr_aborted_q;
    dbr_timeout_d  = dbr_timeout_q;
    if (dbr_st_w1c) begin
      if (dbr_wdata_q[HK_DBG_ST_DONE_BIT]) dbr_done_d = 1'b0;
      if (dbr_wdata_q[HK_DBG_ST_REFUSED_BIT]) dbr_refused_d = 1'b0;
      if (dbr_wdata_q[HK_DBG_ST_BAD_PROG_BIT]) dbr_bad_prog_d = 1'b0;
      if (dbr_wdata_q[HK_DBG_ST_RESP_ERR_BIT]) dbr_resp_err_d = 1'b0;
      if (dbr_wdata_q[HK_DBG_ST_ABORTED_BIT]) dbr_aborted_d = 1'b0;
    end
    if (dbr_st_w1c1 && dbr_wdata_q[HK_DBG_ST_TIMEOUT_BIT]) dbr_timeout_d = 1'b0;
    if (dbr_cpl && !dbr_abort_q) dbr_done_d = 1'b1;
    if (done_i && dbr_abort_q) dbr_aborted_d = 1'b1;
    if (dbr_tmo) dbr_timeout_d = 1'b1;
    if (dbr_refused) dbr_refused_d = 1'b1;
    if (dbr_bad_prog) dbr_bad_prog_d = 1'b1;
    if (dbr_done_err) dbr_resp_err_d = 1'b1;
  end

  // ABORT mark of the transfer in progress; the START's PPROT[1] for AxPROT[1].
  always @(*) begin : p_abort
    dbr_abort_d  = dbr_abort_q;
    dbr_nonsec_d = dbr_nonsec_q;
    if (dbr_start) begin
      dbr_abort_d  = 1'b0;
      dbr_nonsec_d = dbr_pns_q;
    end else if (done_i) begin
      dbr_abort_d = 1'b0;
    end else if (dbr_abort) begin
      dbr_abort_d = 1'b1;
    end
  end

  always @(*) begin : p_result
    dbr_resp_d   = dbr_resp_q;
    dbr_rbeats_d = dbr_rbeats_q;
    if (dbr_cpl) dbr_resp_d = done_resp_i;
    if (dbr_cpl && done_read_i) dbr_rbeats_d = done_rbeats_i;
  end

  // ---------------------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------------------
  reg dbr_start_q;
  reg dbr_evt_done_q;
  reg dbr_evt_err_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbr_addr_lo_q  <= 32'd0;
      dbr_addr_hi_q  <= {HI_W{1'b0}};
      dbr_cfg_q      <= HK_DBG_CFG_RESET;
      dbr_tmo_q      <= {HK_DBG_TMO_W{1'b0}};
      dbr_chk_bad_q  <= 1'b0;
      dbr_busy_q     <= 1'b0;
      dbr_done_q     <= 1'b0;
      dbr_refused_q  <= 1'b0;
      dbr_bad_prog_q <= 1'b0;
      dbr_resp_err_q <= 1'b0;
      dbr_aborted_q  <= 1'b0;
      dbr_timeout_q  <= 1'b0;
      dbr_abort_q    <= 1'b0;
      dbr_nonsec_q   <= 1'b0;
      dbr_resp_q     <= HK_RESP_OKAY;
      dbr_rbeats_q   <= {HK_DBG_RBEATS_W{1'b0}};
      dbr_start_q    <= 1'b0;
      dbr_evt_done_q <= 1'b0;
      dbr_evt_err_q  <= 1'b0;
    end else begin
      dbr_addr_lo_q  <= dbr_addr_lo_d;
      dbr_addr_hi_q  <= dbr_addr_hi_d;
      dbr_cfg_q      <= dbr_cfg_d;
      dbr_tmo_q      <= dbr_tmo_d;
      dbr_chk_bad_q  <= dbr_chk_bad_d;
      dbr_busy_q     <= dbr_busy_d;
      dbr_done_q     <= dbr_done_d;
      dbr_refused_q  <= dbr_refused_d;
      dbr_bad_prog_q <= dbr_bad_prog_d;
      dbr_resp_err_q <= dbr_resp_err_d;
      dbr_aborted_q  <= dbr_aborted_d;
      dbr_timeout_q  <= dbr_timeout_d;
      dbr_abort_q    <= dbr_abort_d;
      dbr_nonsec_q   <= dbr_nonsec_d;
      dbr_resp_q     <= dbr_resp_d;
      dbr_rbeats_q   <= dbr_rbeats_d;
      dbr_start_q    <= dbr_start;
      dbr_evt_done_q <= dbr_cpl && !dbr_abort_q;
      dbr_evt_err_q  <= dbr_refused || dbr_bad_prog || dbr_end_err;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Buffers. DBG_WBUF word w is bits [32w +: 32] of dbr_wbuf_q (beat w / BW, word w mod BW);
  // a first write of a word zeroes its bytes with a 0 strobe, so a valid word holds no
  // unwritten byte. DBG_RBUF beat n is bits [n*DATA_W +: DATA_W] of dbr_rbuf_q.
  // ---------------------------------------------------------------------------------------
  reg [BUF_W-1:0] dbr_wbuf_q;
  reg [BUF_W-1:0] dbr_rbuf_q;
  reg [NW-1:0] dbr_wvalid_q;
  reg [HK_DBG_BEATS-1:0] dbr_rvalid_q;
  wire [WIDX_W-1:0] dbr_widx = dbr_idx_q[WIDX_W-1:0];
  wire dbr_wbuf_wr = dbr_wr_held && dbr_o_wbuf && (|dbr_strb_q);

  genvar w;
  genvar b;
  genvar n;
  generate
    for (w = 0; w < NW; w = w + 1) begin : g_wbuf_word
      wire dbr_word_wr = dbr_wbuf_wr && (dbr_widx == w);
      for (b = 0; b < 4; b = b + 1) begin : g_byte
        always @(posedge clk_i) begin
          if (dbr_word_wr && (dbr_strb_q[b] || !dbr_wvalid_q[w])) begin
            dbr_wbuf_q[32*w+8*b+:8] <= dbr_strb_q[b] ? dbr_wdata_q[8*b+:8] : 8'd0;
          end
        end
      end
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          dbr_wvalid_q[w] <= 1'b0;
        end else if (dbr_word_wr) begin
          dbr_wvalid_q[w] <= 1'b1;
        end
      end
    end
    for (n = 0; n < HK_DBG_BEATS; n = n + 1) begin : g_rbuf_beat
      wire dbr_beat_wr = rbw_valid_i && (rbw_idx_i == n);
      always @(posedge clk_i) begin
        if (dbr_beat_wr) begin
          dbr_rbuf_q[n*DATA_W+:DATA_W] <= rbw_data_i;
        end
      end
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          dbr_rvalid_q[n] <= 1'b0;
        end else if (dbr_beat_wr) begin
          dbr_rvalid_q[n] <= 1'b1;
        end
      end
    end
  endgenerate

  // Word valid bits of both buffers, one per word: DBG_WBUF words, then DBG_RBUF beats
  // repeated for each word of the beat.
  wire [2*NW-1:0] dbr_valid_all;
  assign dbr_valid_all[NW-1:0] = dbr_wvalid_q;
  generate
    for (n = 0; n < HK_DBG_BEATS; n = n + 1) begin : g_rvalid_words
      assign dbr_valid_all[NW+n*BW+:BW] = {BW{dbr_rvalid_q[n]}};
    end
  endgenerate

  // Expands one valid bit per word to a 32-bit mask per word.
  function [DATA_W-1:0] word_mask;
    input [BW-1:0] valid;
    integer j;
    begin
      word_mask = {DATA_W{1'b0}};
      for (j = 0; j < BW; j = j + 1) begin
        word_mask[32*j+:32] = {32{valid[j]}};
      end
    end
  endfunction

  // W beat read port: beat wb_idx_i of DBG_WBUF, unwritten words 0.
  wire [DATA_W-1:0] dbr_wb_beat;
  wire [BW-1:0] dbr_wb_valid;

  hk_dbg_mux #(
      .W    (DATA_W),
      .SEL_W(HK_DBG_BEAT_IDX_W)
  ) u_wb_mux (
      .sel_i(wb_idx_i),
      .in_i (dbr_wbuf_q),
      .out_o(dbr_wb_beat)
  );

  hk_dbg_mux #(
      .W    (BW),
      .SEL_W(HK_DBG_BEAT_IDX_W)
  ) u_wb_valid_mux (
      .sel_i(wb_idx_i),
      .in_i (dbr_wvalid_q),
      .out_o(dbr_wb_valid)
  );

  assign wb_data_o = dbr_wb_beat & word_mask(dbr_wb_valid);

  // ---------------------------------------------------------------------------------------
  // Read tree, level 1 (cycle 1, registered): the beat of either buffer, masked by its valid
  // bits. Select {buffer, beat}: entries 0-15 DBG_WBUF beats, 16-31 DBG_RBUF beats.
  // ---------------------------------------------------------------------------------------
  wire [HK_DBG_BEAT_IDX_W:0] dbr_rd_sel = {dbr_w_rbuf, dbr_widx[WIDX_W-1:BW_W]};
  wire [DATA_W-1:0] dbr_rd_beat;
  wire [BW-1:0] dbr_rd_valid;

  hk_dbg_mux #(
      .W    (DATA_W),
      .SEL_W(HK_DBG_BEAT_IDX_W + 1)
  ) u_rd_beat_mux (
      .sel_i(dbr_rd_sel),
      .in_i ({dbr_rbuf_q, dbr_wbuf_q}),
      .out_o(dbr_rd_beat)
  );

  hk_dbg_mux #(
      .W    (BW),
      .SEL_W(HK_DBG_BEAT_IDX_W + 1)
  ) u_rd_valid_mux (
      .sel_i(dbr_rd_sel),
      .in_i (dbr_valid_all),
      .out_o(dbr_rd_valid)
  );

  wire dbr_rd_buf = dbr_rd && (dbr_o_wbuf || dbr_o_rbuf);
  reg [DATA_W-1:0] dbr_s2_beat_q;
  reg dbr_s2_req_q;
  reg dbr_s2_err_q;
  reg dbr_s2_rd_q;  // a mapped read: return data
  reg dbr_s2_buf_q;  // a buffer read: data from dbr_s2_beat_q
  reg [BW_W-1:0] dbr_s2_lane_q;  // word of the beat
  reg [2:0] dbr_s2_reg_q;  // control register (word index [2:0])

  // One unconditional function call per wire (read_slang makes latches of the variables of a
  // function called under a condition).
  wire [DATA_W-1:0] dbr_rd_masked = dbr_rd_beat & word_mask(dbr_rd_valid);

  always @(posedge clk_i) begin
    if (dbr_rd_buf) begin
      dbr_s2_beat_q <= dbr_rd_masked;
    end
  end

  always @(posedge clk_i) begin
    if (dbr_req_q) begin
      dbr_s2_buf_q  <= dbr_o_wbuf || dbr_o_rbuf;
      dbr_s2_lane_q <= dbr_widx[BW_W-1:0];
      dbr_s2_reg_q  <= dbr_idx_q[2:0];
      dbr_s2_err_q  <= dbr_err;
      dbr_s2_rd_q   <= dbr_rd && dbr_mapped;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbr_s2_req_q <= 1'b0;
    end else begin
      dbr_s2_req_q <= dbr_req_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read tree, level 2 (cycle 2): the word of the beat, or a control register; the registered
  // acknowledge is high in cycle 3.
  // ---------------------------------------------------------------------------------------
  wire [31:0] dbr_rd_word;

  hk_dbg_mux #(
      .W    (32),
      .SEL_W(BW_W)
  ) u_rd_word_mux (
      .sel_i(dbr_s2_lane_q),
      .in_i (dbr_s2_beat_q),
      .out_o(dbr_rd_word)
  );

  reg [31:0] dbr_status_word;
  reg [31:0] dbr_reg_word;

  always @(*) begin : p_status_word
    dbr_status_word = 32'd0;
    dbr_status_word[HK_DBG_ST_BUSY_BIT] = dbr_busy_q;
    dbr_status_word[HK_DBG_ST_DONE_BIT] = dbr_done_q;
    dbr_status_word[HK_DBG_ST_REFUSED_BIT] = dbr_refused_q;
    dbr_status_word[HK_DBG_ST_BAD_PROG_BIT] = dbr_bad_prog_q;
    dbr_status_word[HK_DBG_ST_RESP_LSB+:HK_RESP_W] = dbr_resp_q;
    dbr_status_word[HK_DBG_ST_RESP_ERR_BIT] = dbr_resp_err_q;
    dbr_status_word[HK_DBG_ST_RBEATS_LSB+:HK_DBG_RBEATS_W] = dbr_rbeats_q;
    dbr_status_word[HK_DBG_ST_ABORTED_BIT] = dbr_aborted_q;
    dbr_status_word[HK_DBG_ST_TIMEOUT_BIT] = dbr_timeout_q;
    dbr_status_word[HK_DBG_ST_DRAIN_BIT] = drain_i;
    dbr_status_word[HK_DBG_ST_NONSEC_BIT] = dbr_nonsec_q;
  end

  // Control registers by word index; DBG_CMD (index 3) reads 0.
  always @(*) begin : p_reg_word
    case (dbr_s2_reg_q)
      HK_DBG_REG_ADDR_LO[2:0]: dbr_reg_word = dbr_addr_lo_q;
      HK_DBG_REG_ADDR_HI[2:0]: dbr_reg_word = dbr_addr_hi_word;
      HK_DBG_REG_CFG[2:0]: dbr_reg_word = dbr_cfg_q;
      HK_DBG_REG_STATUS[2:0]: dbr_reg_word = dbr_status_word;
      HK_DBG_REG_TIMEOUT[2:0]: dbr_reg_word = dbr_tmo_q;
      default: dbr_reg_word = 32'd0;
    endcase
  end

  reg dbr_ack_q;
  reg dbr_err_q;
  reg [31:0] dbr_rdata_q;
  wire [31:0] dbr_rdata_d = !(dbr_s2_req_q && dbr_s2_rd_q) ? 32'd0 :
      (dbr_s2_buf_q ? dbr_rd_word : dbr_reg_word);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbr_ack_q   <= 1'b0;
      dbr_err_q   <= 1'b0;
      dbr_rdata_q <= 32'd0;
    end else begin
      dbr_ack_q   <= dbr_s2_req_q;
      dbr_err_q   <= dbr_s2_req_q && dbr_s2_err_q;
      dbr_rdata_q <= dbr_rdata_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  generate
    if (ADDR_W > 32) begin : g_addr_wide
      assign addr_o = {dbr_addr_hi_q, dbr_addr_lo_q};
    end else begin : g_addr_32
      // DBG_ADDR_HI holds one stored bit that is not part of the address.
      assign addr_o = dbr_addr_lo_q;
    end
  endgenerate

  assign len_o = dbr_len;
  assign size_o = dbr_size;
  assign burst_o = dbr_burst;
  assign write_o = dbr_cfg_q[HK_DBG_CFG_WRITE_BIT];
  // AxPROT[1] (non-secure) is forced by a non-secure START write.
  assign prot_o     = dbr_cfg_q[HK_DBG_CFG_PROT_LSB+:HK_PROT_W] |
      ({{(HK_PROT_W - 1) {1'b0}}, dbr_nonsec_q} << HK_DBG_PROT_NS_BIT);
  assign qos_o = dbr_cfg_q[HK_DBG_CFG_QOS_LSB+:HK_QOS_W];
  assign cache_o = dbr_cfg_q[HK_DBG_CFG_CACHE_LSB+:HK_CACHE_W];
  assign start_o = dbr_start_q;
  assign tmo_limit_o = dbr_tmo_q;
  assign rb_ack_o = dbr_ack_q;
  assign rb_err_o = dbr_err_q;
  assign rb_rdata_o = dbr_rdata_q;
  assign evt_done_o = dbr_evt_done_q;
  assign evt_err_o = dbr_evt_err_q;

endmodule

`default_nettype wire
