// hk_trace_regs: register block of the trace on the register bus (0x3100 - 0x33FF), with the
// trace's control state.
// Function: TRACE_CTRL, TRACE_CMD, TRACE_STATUS, pointers, TRACE_LOST, TRACE_INFO, TRACE_TRIG,
// the filter registers and the read window TRACE_DATA0-3 (Hickory-AXI registers, "Trace
// registers"). Keeps ACTIVE (set by START or a start trigger, cleared by STOP, a stop trigger
// or the filling write in stop mode; a stop wins), the sticky status bits and the interrupt
// pulse (a stop by a trigger or by a full ring).
// Latency: a request in the range is registered (cycle 1) and performed (cycle 2: writes take
// effect at the edge that starts the acknowledge cycle); rb_ack_o is high two cycles after
// rb_req_i, four for a TRACE_DATA0 read of a written entry (RAM read through the ring).
// Handshakes: rb_req_i is a one-cycle pulse with its fields; one request at a time (hk_regs
// waits for the acknowledge). rb_ack_o, rb_rdata_o, rb_err_o are registers, zero outside the
// acknowledge cycle. rd_req_o is a one-cycle RAM read request, answered by rd_valid_i.
// irq_o: one-cycle pulse (a register) in the cycle after the trace stopped by a trigger or a
// full ring.
// Parameters: NUM_MGR 1..8, NUM_SUB 1..8, ADDR_W 1..40, MGR_ID_W 1..8, ENTRIES a power of two
// 4..65536, PTR_W = clog2(ENTRIES) (checked by hk_trace).
`default_nettype none

module hk_trace_regs #(
    parameter integer NUM_MGR  = 2,
    parameter integer NUM_SUB  = 3,
    parameter integer ADDR_W   = 32,
    parameter integer MGR_ID_W = 4,
    parameter integer ENTRIES  = 256,
    parameter integer PTR_W    = 8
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
    // Triggers
    trig_fault_i,
    trig_perf_i,
    // Ring status
    busy_i,
    wr_ptr_i,
    wrapped_i,
    fill_i,
    lost_i,
    // Ring read port
    rd_req_o,
    rd_addr_o,
    rd_valid_i,
    rd_data_i,
    // Control
    active_o,
    mode_stop_o,
    clear_o,
    // Filter configuration
    fctrl_o,
    mgr_mask_o,
    sub_mask_o,
    derr_en_o,
    id_match_o,
    id_mask_o,
    addr_lo_o,
    addr_hi_o,
    // Interrupt event
    irq_o
);

  `include "hk_trace.vh"
  `include "hk_regs.vh"

  localparam [31:0] ENTRIES_U = ENTRIES;
  localparam [31:0] INFO_VALUE = {HK_TRC_FORMAT_VERSION, 8'd4, ENTRIES_U[15:0]};
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Register bus
  input wire rb_req_i;  // one-cycle request
  input wire rb_write_i;  // 1 = write
  input wire [15:0] rb_addr_i;  // byte address
  input wire [31:0] rb_wdata_i;  // write data
  input wire [3:0] rb_strb_i;  // byte strobes
  input wire [2:0] rb_prot_i;  // PPROT: not checked by this block
  output wire rb_ack_o;  // one-cycle acknowledge
  output wire [31:0] rb_rdata_o;  // read data, 0 outside the acknowledge
  output wire rb_err_o;  // PSLVERR, with the acknowledge
  // Triggers
  input wire trig_fault_i;  // a fault was logged (one cycle)
  input wire trig_perf_i;  // a performance counter crossed its threshold (one cycle)
  // Ring status
  input wire busy_i;  // admitted packets not yet written or dropped
  input wire [PTR_W-1:0] wr_ptr_i;  // WR_PTR
  input wire wrapped_i;  // WRAPPED
  input wire fill_i;  // stop mode: the ring fills in this cycle
  input wire [31:0] lost_i;  // TRACE_LOST
  // Ring read port
  output wire rd_req_o;  // read the entry at rd_addr_o (one cycle)
  output wire [PTR_W-1:0] rd_addr_o;  // RD_PTR
  input wire rd_valid_i;  // rd_data_i holds the entry
  input wire [HK_TRC_PKT_W-1:0] rd_data_i;  // entry read
  // Control
  output wire active_o;  // ACTIVE
  output wire mode_stop_o;  // TRACE_CTRL.MODE
  output wire clear_o;  // CLEAR command accepted (one cycle)
  // Filter configuration
  output wire [HK_TRC_FC_W-1:0] fctrl_o;  // FILT_CTRL
  output wire [NUM_MGR-1:0] mgr_mask_o;  // FILT_MGR
  output wire [NUM_SUB-1:0] sub_mask_o;  // FILT_SUB subordinate bits
  output wire derr_en_o;  // FILT_SUB.DERR
  output wire [MGR_ID_W-1:0] id_match_o;  // FILT_ID.ID_MATCH
  output wire [MGR_ID_W-1:0] id_mask_o;  // FILT_ID.ID_MASK
  output wire [HK_TRC_ADDR_W-1:0] addr_lo_o;  // address window low bound (40 bits)
  output wire [HK_TRC_ADDR_W-1:0] addr_hi_o;  // address window high bound (40 bits)
  // Interrupt event
  output wire irq_o;  // HK_IRQ_TRACE pulse

  // ---------------------------------------------------------------------------------------
  // Cycle 1: request register. Only requests in the range are taken.
  // ---------------------------------------------------------------------------------------
  wire trr_in_range = (rb_addr_i[15:8] >= HK_RB_TRACE_FIRST) &&
      (rb_addr_i[15:8] <= HK_RB_TRACE_LAST);
  // Word offset in the range: byte address bits [9:2] less those of the range base.
  localparam [15:0] RB_BASE = {HK_RB_TRACE_FIRST, 8'h00};
  wire [HK_TRC_OFF_W-1:0] trr_off = rb_addr_i[HK_TRC_OFF_W+1:2] - RB_BASE[HK_TRC_OFF_W+1:2];
  // PPROT is not checked; the byte address bits [1:0] are 0 by the register bus rules.
  (* maybe_unused *)
  wire [4:0] trr_unused_fields = {rb_prot_i, rb_addr_i[1:0]};
  reg trr_req_q;
  reg trr_write_q;
  reg [HK_TRC_OFF_W-1:0] trr_off_q;
  reg [31:0] trr_wdata_q;
  reg [3:0] trr_strb_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trr_req_q <= 1'b0;
    end else begin
      trr_req_q <= rb_req_i && trr_in_range;
    end
  end

  always @(posedge clk_i) begin
    if (rb_req_i) begin
      trr_write_q <= rb_write_i;
      trr_off_q   <= trr_off;
      trr_wdata_q <= rb_wdata_i;
      trr_strb_q  <= rb_strb_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Cycle 2: decode.
  // ---------------------------------------------------------------------------------------
  wire trr_wr = trr_req_q && trr_write_q;
  wire trr_rd = trr_req_q && !trr_write_q;

  function is_off;
    input [HK_TRC_OFF_W-1:0] off;
    input [HK_TRC_OFF_W-1:0] reg_off;
    begin
      is_off = (off == reg_off);
    end
  endfunction

  // Byte-strobe merge of a write into a 32-bit register value (no loop: a function's loop
  // variable is static and would be shared by every call).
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

  wire trr_o_ctrl = is_off(trr_off_q, HK_TRC_REG_CTRL);
  wire trr_o_cmd = is_off(trr_off_q, HK_TRC_REG_CMD);
  wire trr_o_status = is_off(trr_off_q, HK_TRC_REG_STATUS);
  wire trr_o_wr_ptr = is_off(trr_off_q, HK_TRC_REG_WR_PTR);
  wire trr_o_rd_ptr = is_off(trr_off_q, HK_TRC_REG_RD_PTR);
  wire trr_o_lost = is_off(trr_off_q, HK_TRC_REG_LOST);
  wire trr_o_info = is_off(trr_off_q, HK_TRC_REG_INFO);
  wire trr_o_trig = is_off(trr_off_q, HK_TRC_REG_TRIG);
  wire trr_o_fctrl = is_off(trr_off_q, HK_TRC_REG_FILT_CTRL);
  wire trr_o_fmgr = is_off(trr_off_q, HK_TRC_REG_FILT_MGR);
  wire trr_o_fsub = is_off(trr_off_q, HK_TRC_REG_FILT_SUB);
  wire trr_o_fid = is_off(trr_off_q, HK_TRC_REG_FILT_ID);
  wire trr_o_alo = is_off(trr_off_q, HK_TRC_REG_ADDR_LO);
  wire trr_o_alo_hi = is_off(trr_off_q, HK_TRC_REG_ADDR_LO_HI);
  wire trr_o_ahi = is_off(trr_off_q, HK_TRC_REG_ADDR_HI);
  wire trr_o_ahi_hi = is_off(trr_off_q, HK_TRC_REG_ADDR_HI_HI);
  wire trr_o_data0 = is_off(trr_off_q, HK_TRC_REG_DATA0);
  wire trr_o_data1 = is_off(trr_off_q, HK_TRC_REG_DATA1);
  wire trr_o_data2 = is_off(trr_off_q, HK_TRC_REG_DATA2);
  wire trr_o_data3 = is_off(trr_off_q, HK_TRC_REG_DATA3);
  wire trr_mapped = trr_o_ctrl || trr_o_cmd || trr_o_status || trr_o_wr_ptr || trr_o_rd_ptr ||
      trr_o_lost || trr_o_info || trr_o_trig || trr_o_fctrl || trr_o_fmgr || trr_o_fsub ||
      trr_o_fid || trr_o_alo || trr_o_alo_hi || trr_o_ahi || trr_o_ahi_hi || trr_o_data0 ||
      trr_o_data1 || trr_o_data2 || trr_o_data3;

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  reg trr_active_q;
  reg trr_active_p_q;  // ACTIVE of the previous cycle
  reg trr_mode_q;
  reg trr_stop_full_q;
  reg trr_stop_trig_q;
  reg trr_start_trig_q;
  reg [PTR_W-1:0] trr_rd_ptr_q;
  reg [HK_TRC_TRIG_ACT_W-1:0] trr_fault_act_q;
  reg [HK_TRC_TRIG_ACT_W-1:0] trr_perf_act_q;
  reg [HK_TRC_FC_W-1:0] trr_fctrl_q;
  reg [NUM_MGR-1:0] trr_mgr_mask_q;
  reg [NUM_SUB-1:0] trr_sub_mask_q;
  reg trr_derr_en_q;
  reg [MGR_ID_W-1:0] trr_id_match_q;
  reg [MGR_ID_W-1:0] trr_id_mask_q;
  reg [HK_TRC_ADDR_W-1:0] trr_addr_lo_q;
  reg [HK_TRC_ADDR_W-1:0] trr_addr_hi_q;
  reg trr_win_valid_q;  // the window holds a written entry
  reg [HK_TRC_PKT_W-1:32] trr_win_q;  // read window, words 1-3 (word 0 is returned at once)
  reg trr_d0_pend_q;  // a TRACE_DATA0 read waits for the RAM
  reg trr_d0_zero_q;  // that read is of an entry not yet written: it returns zeros
  reg trr_ack_q;
  reg trr_err_q;
  reg [31:0] trr_rdata_q;
  reg trr_irq_q;

  // 64-bit views of the address bounds (bits above ADDR_W are 0).
  reg [63:0] trr_alo64;
  reg [63:0] trr_ahi64;
  always @(*) begin : p_addr64
    trr_alo64 = 64'd0;
    trr_ahi64 = 64'd0;
    trr_alo64[HK_TRC_ADDR_W-1:0] = trr_addr_lo_q;
    trr_ahi64[HK_TRC_ADDR_W-1:0] = trr_addr_hi_q;
  end

  // ---------------------------------------------------------------------------------------
  // Commands and refusals
  // ---------------------------------------------------------------------------------------
  wire [2:0] trr_cmd_bits = trr_wdata_q[2:0];
  wire trr_cmd_wr = trr_wr && trr_o_cmd && trr_strb_q[0];
  wire trr_cmd_multi = (trr_cmd_bits != 3'b000) && (trr_cmd_bits != 3'b001) &&
      (trr_cmd_bits != 3'b010) && (trr_cmd_bits != 3'b100);
  wire trr_full = trr_mode_q && wrapped_i;
  // busy_i is the stage valids of the previous cycle: an event admitted in the last active
  // cycle sits in a capture register in the cycle after it, where busy_i cannot show it yet.
  wire trr_busy = busy_i || trr_active_p_q;
  wire trr_idle = !trr_active_q && !trr_busy;
  wire trr_err_cmd = trr_cmd_wr && (trr_cmd_multi ||
      (trr_cmd_bits[HK_TRC_CMD_START_BIT] && trr_full) ||
      (trr_cmd_bits[HK_TRC_CMD_CLEAR_BIT] && !trr_idle));
  wire trr_cmd_ok = trr_cmd_wr && !trr_err_cmd;
  wire trr_cmd_start = trr_cmd_ok && trr_cmd_bits[HK_TRC_CMD_START_BIT];
  wire trr_cmd_stop = trr_cmd_ok && trr_cmd_bits[HK_TRC_CMD_STOP_BIT];
  wire trr_cmd_clear = trr_cmd_ok && trr_cmd_bits[HK_TRC_CMD_CLEAR_BIT];

  wire trr_ctrl_wr = trr_wr && trr_o_ctrl && trr_strb_q[0];
  wire trr_err_ctrl = trr_ctrl_wr && !trr_idle;

  wire [31:0] trr_rd_ptr_ext = {{(32 - PTR_W) {1'b0}}, trr_rd_ptr_q};
  // The merged write value; bits [31:16] of TRACE_RD_PTR are not implemented.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] trr_rd_ptr_new = strb_merge(trr_rd_ptr_ext, trr_wdata_q, trr_strb_q);
  /* verilator lint_on UNUSEDSIGNAL */
  wire trr_rd_ptr_wr = trr_wr && trr_o_rd_ptr && (|trr_strb_q[1:0]);
  wire trr_err_rd_ptr = trr_rd_ptr_wr && ({16'd0, trr_rd_ptr_new[15:0]} >= ENTRIES_U);

  wire trr_trig_wr = trr_wr && trr_o_trig && trr_strb_q[0];
  wire [HK_TRC_TRIG_ACT_W-1:0] trr_fault_act_new =
      trr_wdata_q[HK_TRC_TRIG_FAULT_LSB+:HK_TRC_TRIG_ACT_W];
  wire [HK_TRC_TRIG_ACT_W-1:0] trr_perf_act_new =
      trr_wdata_q[HK_TRC_TRIG_PERF_LSB+:HK_TRC_TRIG_ACT_W];

  // Window reads: every TRACE_DATA0 read goes to the RAM, so it is acknowledged after the RAM
  // read in every case; for an entry not yet written the RAM data is replaced by zeros (and
  // the window cleared) when it returns.
  wire trr_written = wrapped_i || (trr_rd_ptr_q < wr_ptr_i);
  wire trr_d0_rd = trr_rd && trr_o_data0;
  wire trr_d0_ram = trr_d0_rd;
  wire trr_d0_bad = trr_d0_rd && !trr_written;
  wire trr_d0_zero = trr_d0_pend_q ? trr_d0_zero_q : trr_d0_bad;  // this read returns zeros
  wire trr_d3_rd = trr_rd && trr_o_data3;
  // CLEAR and a new RD_PTR empty the window: it then belongs to no entry, so DATA1 - 3 read 0
  // and DATA3 does not advance RD_PTR before the next TRACE_DATA0 read of a written entry.
  wire trr_win_drop = trr_cmd_clear || (trr_rd_ptr_wr && !trr_err_rd_ptr);

  wire trr_err = trr_req_q && (!trr_mapped || trr_err_cmd || trr_err_ctrl || trr_err_rd_ptr);

  assign rd_req_o  = trr_d0_ram;
  assign rd_addr_o = trr_rd_ptr_q;

  // ---------------------------------------------------------------------------------------
  // ACTIVE, triggers, status bits, interrupt
  // ---------------------------------------------------------------------------------------
  // Action bits: START and STOP; both set acts as a stop (a stop wins).
  wire trr_trig_start = (trig_fault_i && trr_fault_act_q[HK_TRC_ACT_START_BIT]) ||
      (trig_perf_i && trr_perf_act_q[HK_TRC_ACT_START_BIT]);
  wire trr_trig_stop = (trig_fault_i && trr_fault_act_q[HK_TRC_ACT_STOP_BIT]) ||
      (trig_perf_i && trr_perf_act_q[HK_TRC_ACT_STOP_BIT]);
  // A stop trigger acts on a running trace only: while ACTIVE = 0 it does not block a START
  // command of its cycle; over a start trigger of its cycle it wins in either state.
  wire trr_stop_trig_evt = trr_trig_stop && trr_active_q;
  wire trr_any_stop = trr_cmd_stop || trr_stop_trig_evt || fill_i;
  wire trr_start_trig_evt = trr_trig_start && !trr_trig_stop && !trr_active_q && !trr_full &&
      !trr_any_stop;
  wire trr_st_w1c = trr_wr && trr_o_status && trr_strb_q[1];
  reg trr_active_d;
  reg trr_stop_full_d;
  reg trr_stop_trig_d;
  reg trr_start_trig_d;

  always @(*) begin : p_active
    trr_active_d = trr_active_q;
    if (trr_any_stop) begin
      trr_active_d = 1'b0;
    end else if (trr_cmd_start || trr_start_trig_evt) begin
      trr_active_d = 1'b1;
    end
  end

  // Sticky status bits: a W1C write or CLEAR clears, a set in the same cycle wins.
  always @(*) begin : p_status
    trr_stop_full_d  = trr_stop_full_q;
    trr_stop_trig_d  = trr_stop_trig_q;
    trr_start_trig_d = trr_start_trig_q;
    if (trr_cmd_clear) begin
      trr_stop_full_d  = 1'b0;
      trr_stop_trig_d  = 1'b0;
      trr_start_trig_d = 1'b0;
    end else if (trr_st_w1c) begin
      if (trr_wdata_q[HK_TRC_ST_STOP_FULL_BIT]) trr_stop_full_d = 1'b0;
      if (trr_wdata_q[HK_TRC_ST_STOP_TRIG_BIT]) trr_stop_trig_d = 1'b0;
      if (trr_wdata_q[HK_TRC_ST_START_TRIG_BIT]) trr_start_trig_d = 1'b0;
    end
    if (fill_i) trr_stop_full_d = 1'b1;
    if (trr_stop_trig_evt) trr_stop_trig_d = 1'b1;
    if (trr_start_trig_evt) trr_start_trig_d = 1'b1;
  end

  // ---------------------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------------------
  reg                         trr_mode_d;
  reg [            PTR_W-1:0] trr_rd_ptr_d;
  reg [HK_TRC_TRIG_ACT_W-1:0] trr_fault_act_d;
  reg [HK_TRC_TRIG_ACT_W-1:0] trr_perf_act_d;
  reg [      HK_TRC_FC_W-1:0] trr_fctrl_d;
  reg [          NUM_MGR-1:0] trr_mgr_mask_d;
  reg [          NUM_SUB-1:0] trr_sub_mask_d;
  reg                         trr_derr_en_d;
  reg [         MGR_ID_W-1:0] trr_id_match_d;
  reg [         MGR_ID_W-1:0] trr_id_mask_d;
  // Register views at the register width; the bits above the implemented fields are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [                 63:0] trr_alo64_d;
  reg [                 63:0] trr_ahi64_d;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin : p_ctrl_regs
    trr_mode_d = trr_mode_q;
    if (trr_ctrl_wr && !trr_err_ctrl) begin
      trr_mode_d = trr_wdata_q[0];
    end
    trr_fault_act_d = trr_fault_act_q;
    trr_perf_act_d  = trr_perf_act_q;
    if (trr_trig_wr) begin
      trr_fault_act_d = trr_fault_act_new;
      trr_perf_act_d  = trr_perf_act_new;
    end
  end

  // RD_PTR: written, advanced by a TRACE_DATA3 read of a written entry, 0 after CLEAR.
  always @(*) begin : p_rd_ptr
    trr_rd_ptr_d = trr_rd_ptr_q;
    if (trr_cmd_clear) begin
      trr_rd_ptr_d = {PTR_W{1'b0}};
    end else if (trr_rd_ptr_wr && !trr_err_rd_ptr) begin
      trr_rd_ptr_d = trr_rd_ptr_new[PTR_W-1:0];
    end else if (trr_d3_rd && trr_win_valid_q) begin
      trr_rd_ptr_d = trr_rd_ptr_q + PTR_ONE;
    end
  end

  // Merged write values, one unconditional function call per wire (read_slang makes latches
  // of the variables of a function called under a condition).
  reg [31:0] trr_fsub_old;
  reg [31:0] trr_fid_old;
  reg [31:0] trr_fmgr_old;

  always @(*) begin : p_old_words
    trr_fsub_old = 32'd0;
    trr_fsub_old[NUM_SUB-1:0] = trr_sub_mask_q;
    trr_fsub_old[HK_TRC_FS_DERR_BIT] = trr_derr_en_q;
    trr_fid_old = 32'd0;
    trr_fid_old[HK_TRC_FID_MATCH_LSB+:MGR_ID_W] = trr_id_match_q;
    trr_fid_old[HK_TRC_FID_MASK_LSB+:MGR_ID_W] = trr_id_mask_q;
    trr_fmgr_old = 32'd0;
    trr_fmgr_old[NUM_MGR-1:0] = trr_mgr_mask_q;
  end

  // Bits above the implemented fields of each merged word are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] trr_wm_fmgr = strb_merge(trr_fmgr_old, trr_wdata_q, trr_strb_q);
  wire [31:0] trr_wm_fsub = strb_merge(trr_fsub_old, trr_wdata_q, trr_strb_q);
  wire [31:0] trr_wm_fid = strb_merge(trr_fid_old, trr_wdata_q, trr_strb_q);
  wire [31:0] trr_wm_alo = strb_merge(trr_alo64[31:0], trr_wdata_q, trr_strb_q);
  wire [31:0] trr_wm_alo_hi = strb_merge(trr_alo64[63:32], trr_wdata_q, trr_strb_q);
  wire [31:0] trr_wm_ahi = strb_merge(trr_ahi64[31:0], trr_wdata_q, trr_strb_q);
  wire [31:0] trr_wm_ahi_hi = strb_merge(trr_ahi64[63:32], trr_wdata_q, trr_strb_q);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin : p_filter_regs
    trr_fctrl_d = trr_fctrl_q;
    if (trr_wr && trr_o_fctrl && trr_strb_q[0]) begin
      trr_fctrl_d = trr_wdata_q[HK_TRC_FC_W-1:0];
    end
    trr_mgr_mask_d = trr_mgr_mask_q;
    if (trr_wr && trr_o_fmgr) begin
      trr_mgr_mask_d = trr_wm_fmgr[NUM_MGR-1:0];
    end
    trr_sub_mask_d = trr_sub_mask_q;
    trr_derr_en_d  = trr_derr_en_q;
    if (trr_wr && trr_o_fsub) begin
      trr_sub_mask_d = trr_wm_fsub[NUM_SUB-1:0];
      trr_derr_en_d  = trr_wm_fsub[HK_TRC_FS_DERR_BIT];
    end
    trr_id_match_d = trr_id_match_q;
    trr_id_mask_d  = trr_id_mask_q;
    if (trr_wr && trr_o_fid) begin
      trr_id_match_d = trr_wm_fid[HK_TRC_FID_MATCH_LSB+:MGR_ID_W];
      trr_id_mask_d  = trr_wm_fid[HK_TRC_FID_MASK_LSB+:MGR_ID_W];
    end
  end

  always @(*) begin : p_addr_regs
    trr_alo64_d = trr_alo64;
    trr_ahi64_d = trr_ahi64;
    if (trr_wr && trr_o_alo) trr_alo64_d[31:0] = trr_wm_alo;
    if (trr_wr && trr_o_alo_hi) trr_alo64_d[63:32] = trr_wm_alo_hi;
    if (trr_wr && trr_o_ahi) trr_ahi64_d[31:0] = trr_wm_ahi;
    if (trr_wr && trr_o_ahi_hi) trr_ahi64_d[63:32] = trr_wm_ahi_hi;
  end

  // ---------------------------------------------------------------------------------------
  // Read multiplexer and acknowledge
  // ---------------------------------------------------------------------------------------
  reg [31:0] trr_rmux;
  reg [31:0] trr_status_word;
  reg [31:0] trr_wrp_word;

  always @(*) begin : p_words
    trr_status_word = 32'd0;
    trr_status_word[HK_TRC_ST_ACTIVE_BIT] = trr_active_q;
    trr_status_word[HK_TRC_ST_BUSY_BIT] = trr_busy;
    trr_status_word[HK_TRC_ST_FULL_BIT] = trr_full;
    trr_status_word[HK_TRC_ST_WRAPPED_BIT] = wrapped_i;
    trr_status_word[HK_TRC_ST_STOP_FULL_BIT] = trr_stop_full_q;
    trr_status_word[HK_TRC_ST_STOP_TRIG_BIT] = trr_stop_trig_q;
    trr_status_word[HK_TRC_ST_START_TRIG_BIT] = trr_start_trig_q;
    trr_wrp_word = 32'd0;
    trr_wrp_word[PTR_W-1:0] = wr_ptr_i;
    trr_wrp_word[HK_TRC_WRP_WRAPPED_BIT] = wrapped_i;
  end

  always @(*) begin : p_rmux
    trr_rmux = 32'd0;
    if (trr_o_ctrl) trr_rmux = {31'd0, trr_mode_q};
    if (trr_o_status) trr_rmux = trr_status_word;
    if (trr_o_wr_ptr) trr_rmux = trr_wrp_word;
    if (trr_o_rd_ptr) trr_rmux = trr_rd_ptr_ext;
    if (trr_o_lost) trr_rmux = lost_i;
    if (trr_o_info) trr_rmux = INFO_VALUE;
    if (trr_o_trig) begin
      trr_rmux[HK_TRC_TRIG_FAULT_LSB+:HK_TRC_TRIG_ACT_W] = trr_fault_act_q;
      trr_rmux[HK_TRC_TRIG_PERF_LSB+:HK_TRC_TRIG_ACT_W]  = trr_perf_act_q;
    end
    if (trr_o_fctrl) trr_rmux = {{(32 - HK_TRC_FC_W) {1'b0}}, trr_fctrl_q};
    if (trr_o_fmgr) trr_rmux = trr_fmgr_old;
    if (trr_o_fsub) trr_rmux = trr_fsub_old;
    if (trr_o_fid) trr_rmux = trr_fid_old;
    if (trr_o_alo) trr_rmux = trr_alo64[31:0];
    if (trr_o_alo_hi) trr_rmux = trr_alo64[63:32];
    if (trr_o_ahi) trr_rmux = trr_ahi64[31:0];
    if (trr_o_ahi_hi) trr_rmux = trr_ahi64[63:32];
    if (trr_o_data1) trr_rmux = trr_win_q[32+:32];
    if (trr_o_data2) trr_rmux = trr_win_q[64+:32];
    if (trr_o_data3) trr_rmux = trr_win_q[96+:32];
  end

  // Acknowledge: every request in the range, in the cycle after it is performed; a TRACE_DATA0
  // read of a written entry when its RAM data arrives.
  wire trr_ack_now = trr_req_q && !trr_d0_ram;
  reg trr_ack_d;
  reg trr_err_d;
  reg [31:0] trr_rdata_d;

  always @(*) begin : p_ack
    trr_ack_d   = 1'b0;
    trr_err_d   = 1'b0;
    trr_rdata_d = 32'd0;
    if (trr_ack_now) begin
      trr_ack_d = 1'b1;
      trr_err_d = trr_err;
      if (trr_rd && !trr_err) begin
        trr_rdata_d = trr_rmux;
      end
    end else if (trr_d0_pend_q && rd_valid_i) begin
      trr_ack_d   = 1'b1;
      trr_rdata_d = trr_d0_zero_q ? 32'd0 : rd_data_i[31:0];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register blocks
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trr_active_q     <= 1'b0;
      trr_active_p_q   <= 1'b0;
      trr_mode_q       <= 1'b0;
      trr_stop_full_q  <= 1'b0;
      trr_stop_trig_q  <= 1'b0;
      trr_start_trig_q <= 1'b0;
      trr_rd_ptr_q     <= {PTR_W{1'b0}};
      trr_fault_act_q  <= {HK_TRC_TRIG_ACT_W{1'b0}};
      trr_perf_act_q   <= {HK_TRC_TRIG_ACT_W{1'b0}};
      trr_fctrl_q      <= HK_TRC_FC_RESET;
      trr_mgr_mask_q   <= {NUM_MGR{1'b1}};
      trr_sub_mask_q   <= {NUM_SUB{1'b1}};
      trr_derr_en_q    <= 1'b1;
      trr_id_match_q   <= {MGR_ID_W{1'b0}};
      trr_id_mask_q    <= {MGR_ID_W{1'b0}};
      trr_addr_lo_q    <= {HK_TRC_ADDR_W{1'b0}};
      trr_addr_hi_q    <= {HK_TRC_ADDR_W{1'b1}};
      trr_win_valid_q  <= 1'b0;
      trr_d0_pend_q    <= 1'b0;
      trr_d0_zero_q    <= 1'b0;
      trr_ack_q        <= 1'b0;
      trr_err_q        <= 1'b0;
      trr_rdata_q      <= 32'd0;
      trr_irq_q        <= 1'b0;
      trr_win_q        <= {(HK_TRC_PKT_W - 32) {1'b0}};
    end else begin
      trr_active_q     <= trr_active_d;
      trr_active_p_q   <= trr_active_q;
      trr_mode_q       <= trr_mode_d;
      trr_stop_full_q  <= trr_stop_full_d;
      trr_stop_trig_q  <= trr_stop_trig_d;
      trr_start_trig_q <= trr_start_trig_d;
      trr_rd_ptr_q     <= trr_rd_ptr_d;
      trr_fault_act_q  <= trr_fault_act_d;
      trr_perf_act_q   <= trr_perf_act_d;
      trr_fctrl_q      <= trr_fctrl_d;
      trr_mgr_mask_q   <= trr_mgr_mask_d;
      trr_sub_mask_q   <= trr_sub_mask_d;
      trr_derr_en_q    <= trr_derr_en_d;
      trr_id_match_q   <= trr_id_match_d;
      trr_id_mask_q    <= trr_id_mask_d;
      trr_addr_lo_q    <= trr_alo64_d[HK_TRC_ADDR_W-1:0];
      trr_addr_hi_q    <= trr_ahi64_d[HK_TRC_ADDR_W-1:0];
      if (trr_win_drop) begin
        trr_win_valid_q <= 1'b0;
      end else if (trr_d0_pend_q && rd_valid_i) begin
        trr_win_valid_q <= !trr_d0_zero_q;
      end
      trr_d0_pend_q <= trr_d0_ram || (trr_d0_pend_q && !rd_valid_i);
      trr_d0_zero_q <= trr_d0_zero;
      trr_ack_q     <= trr_ack_d;
      trr_err_q     <= trr_err_d;
      trr_rdata_q   <= trr_rdata_d;
      trr_irq_q     <= trr_stop_trig_evt || fill_i;
      // Read window: software-visible, so reset to 0; loaded by a TRACE_DATA0 read, cleared
      // by one of an unwritten entry, by CLEAR and by a TRACE_RD_PTR write.
      if (trr_win_drop) begin
        trr_win_q <= {(HK_TRC_PKT_W - 32) {1'b0}};
      end else if (trr_d0_pend_q && rd_valid_i) begin
        trr_win_q <= trr_d0_zero_q ? {(HK_TRC_PKT_W - 32) {1'b0}} : rd_data_i[HK_TRC_PKT_W-1:32];
      end
    end
  end

  assign rb_ack_o    = trr_ack_q;
  assign rb_err_o    = trr_err_q;
  assign rb_rdata_o  = trr_rdata_q;
  assign active_o    = trr_active_q;
  assign mode_stop_o = trr_mode_q;
  assign clear_o     = trr_cmd_clear;
  assign fctrl_o     = trr_fctrl_q;
  assign mgr_mask_o  = trr_mgr_mask_q;
  assign sub_mask_o  = trr_sub_mask_q;
  assign derr_en_o   = trr_derr_en_q;
  assign id_match_o  = trr_id_match_q;
  assign id_mask_o   = trr_id_mask_q;
  assign addr_lo_o   = trr_addr_lo_q;
  assign addr_hi_o   = trr_addr_hi_q;
  assign irq_o       = trr_irq_q;

endmodule

`default_nettype wire
