// hk_perf_grp: one counter group of the performance monitor (doc/units/perf.rst).
// Function: stage 1 selects the group's source bundle (GRP_CTRL: port kind, index, direction)
// and gates its conditions by the counting state and EN; stage 2 classifies the cycle (idle,
// arbitration, transfer), applies the filter to the transaction and latency events and finds
// the histogram bin; stage 3 holds the counters (hk_perf_bank with the counter RAM of
// hk_perf_store, hk_perf_cnt for TXN_BEATS, hk_perf_lstat), snapshots and overflow flags.
// Configuration registers are written in the cycle of the register-bus request; reads return
// the registered data of the offset given by the register block.
// Latency: an event of cycle t enters stage 1 in t+1 and the counters at the end of t+3; the
// commands (snap_i, clr_i, load_i) come aligned with the events of their request cycle.
// Threshold select (hk_perf_thr): the live counter thr_cnt_i of the cycle before, registered
// while thr_en_i: thr_val_o for TXN_BEATS and LAT_SUM_LO, thr_lo_o and flags otherwise.
// Handshakes: none; observation only.
// Timing: stage 1 is a binary mux tree over the source registers; stage 2 one compare
// level (16-, 20- or ADDR_W-bit) and a few gates; stage 3 one 10-bit add (32 for TXN_BEATS).
// Parameters: NUM_MGR, NUM_SUB 1..8; ADDR_W 32..63; ID_W, B_W as hk_perf_src.
`default_nettype none

module hk_perf_grp #(
    parameter integer NUM_MGR = 2,
    parameter integer NUM_SUB = 3,
    parameter integer ADDR_W  = 32,
    parameter integer ID_W    = 4,
    parameter integer B_W     = 79
) (
    input  wire                               clk_i,           // fabric clock
    input  wire                               rst_ni,          // asynchronous reset, active low
    // Stage-0 source bundles
    input  wire [2*(NUM_MGR+NUM_SUB)*B_W-1:0] src_i,           // hk_perf_src
    // Global control
    input  wire                               counting_i,      // this cycle's events are counted
    input  wire                               sat_i,           // counters saturate
    // Register write, in the request cycle
    input  wire                               wr_i,            // write to this group
    input  wire [                        7:0] wr_off_i,        // byte offset in the group
    input  wire [                       31:0] wr_data_i,       // write data
    input  wire [                        3:0] wr_strb_i,       // byte strobes
    // Register read, one cycle after the request
    input  wire                               rd_sel_i,        // read of this group
    input  wire [                        7:0] rd_off_i,        // byte offset in the group
    output wire [                       31:0] rd_data_o,       // read data (0 if not selected)
    // Commands at stage 3
    input  wire                               snap_i,          // snapshot
    input  wire                               clr_i,           // clear counters and flags
    input  wire                               load_i,          // load a counter of this group
    input  wire [                        4:0] load_idx_i,      // its index
    input  wire [                       31:0] load_data_i,     // load value
    input  wire [                        3:0] load_strb_i,     // byte strobes
    // Overflow
    output wire                               ovf_any_o,       // a flag of the group is set
    output wire                               ovf_new_o,       // a flag rose (registered pulse)
    output wire                               ovf_evt_o,       // a counter overflowed (registered)
    // Counter RAM (hk_perf_store): side word, commit, write
    input  wire [                       21:0] side_live_i,     // side word: live upper bits
    input  wire [                       21:0] side_live_p1_i,  // plus one
    input  wire [                       21:0] side_snap_i,     // snapshot upper bits
    input  wire                               cm_i,            // commit in this group
    input  wire [                        4:0] cm_idx_i,        // its counter index
    input  wire [                       21:0] cm_live_i,       // RAM live bits
    input  wire [                       21:0] cm_live_p1_i,    // plus one
    input  wire                               cm_ones_i,       // all ones
    input  wire                               cm_m1_i,         // all ones minus one
    input  wire [                       21:0] cm_snap_i,       // RAM snapshot bits
    output wire                               wr_o,            // RAM write (commit, load)
    output wire [                       43:0] wr_word_o,       // its word
    // Threshold trigger: registered select of a live counter (stage A)
    input  wire                               thr_en_i,        // load the select register
    input  wire [                        4:0] thr_cnt_i,       // counter index
    output wire [                       31:0] thr_val_o,       // TXN_BEATS or LAT_SUM_LO value
    output wire [                        9:0] thr_lo_o,        // RAM-backed counter: low bits
    output wire                               thr_cp_o,        // its pending carry
    output wire                               thr_z_o,         // its RAM word reads as zero
    output wire                               thr_sat_o        // it is saturated
);

  `include "hk_perf.vh"

  localparam integer NSRC = 2 * (NUM_MGR + NUM_SUB);
  localparam integer B_ID_LSB = HK_PERF_E_NUM;
  localparam integer B_QOS_LSB = B_ID_LSB + ID_W;
  localparam integer B_ADDR_LSB = B_QOS_LSB + 4;
  localparam integer B_LEN_LSB = B_ADDR_LSB + ADDR_W;
  localparam integer B_LAT_LSB = B_LEN_LSB + 8;
  localparam integer B_LID_LSB = B_LAT_LSB + 16;
  localparam integer NCNT = HK_PERF_C_NUM;
  localparam integer NH = HK_PERF_HIST_NUM;
  localparam integer SEL_W = (NSRC > 1) ? $clog2(NSRC) : 1;  // source index bits
  localparam integer SRC_PAD = 1 << SEL_W;  // sources padded to a power of two
  localparam [3:0] NUM_MGR_U = NUM_MGR[3:0] - 4'd1;  // last manager index
  localparam [3:0] NUM_SUB_U = NUM_SUB[3:0] - 4'd1;

  generate
    if ((ADDR_W < 32) || (ADDR_W > 63)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_perf_grp: ADDR_W = %0d must be 32..63", ADDR_W);
        $finish;
      end
    end
    if (B_W != B_LID_LSB + ID_W) begin : g_err_b_w
      initial begin
        $display("ERROR: hk_perf_grp: B_W = %0d must be %0d", B_W, B_LID_LSB + ID_W);
        $finish;
      end
    end
    if (HK_PERF_BINS != 8) begin : g_err_bins
      initial begin
        $display("ERROR: hk_perf_grp: HK_PERF_BINS = %0d, the threshold products need 8",
                 HK_PERF_BINS);
        $finish;
      end
    end
  endgenerate

  function [31:0] merge32;
    input [31:0] old;
    input [31:0] data;
    input [3:0] strb;
    integer b;
    begin
      merge32 = old;
      for (b = 0; b < 4; b = b + 1) begin
        merge32[b*8+:8] = strb[b] ? data[b*8+:8] : old[b*8+:8];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Configuration registers (control: reset), written in the request cycle.
  // ---------------------------------------------------------------------------------------
  reg [HK_PERF_GC_W-1:0] pgr_ctrl_q;
  reg [HK_PERF_GC_W-1:0] pgr_ctrl_d;
  reg [31:0] pgr_flt_id_q;
  reg [31:0] pgr_flt_id_d;
  reg [7:0] pgr_flt_qos_q;  // {hi, lo}
  reg [7:0] pgr_flt_qos_d;
  // Window bounds: 64 bits (the addresses compare zero-extended), so that the register pair
  // holds what software wrote whatever ADDR_W is.
  reg [63:0] pgr_base_q;
  reg [63:0] pgr_base_d;
  reg [63:0] pgr_limit_q;
  reg [63:0] pgr_limit_d;
  reg [31:0] pgr_hist_q;
  reg [31:0] pgr_hist_d;
  wire [63:0] pgr_base_ext = pgr_base_q;
  wire [63:0] pgr_limit_ext = pgr_limit_q;
  wire [31:0] pgr_qos_word = {20'd0, pgr_flt_qos_q[7:4], 4'd0, pgr_flt_qos_q[3:0]};
  reg [63:0] pgr_addr_new;
  wire [31:0] pgr_ctrl_word = {{(32 - HK_PERF_GC_W) {1'b0}}, pgr_ctrl_q};
  wire [31:0] pgr_ctrl_new = merge32(pgr_ctrl_word, wr_data_i, wr_strb_i);
  wire [31:0] pgr_qos_new = merge32(pgr_qos_word, wr_data_i, wr_strb_i);
  (* unused *)
  wire [31:0] pgr_ctrl_new_unused = pgr_ctrl_new;  // bits above the fields
  (* unused *)
  wire [31:0] pgr_qos_new_unused = pgr_qos_new;
  (* unused *)
  wire [63:0] pgr_addr_new_unused = pgr_addr_new;

  // Merged write values (continuous, so that the selects below hold no function call).
  wire [31:0] pgr_flt_id_new = merge32(pgr_flt_id_q, wr_data_i, wr_strb_i);
  wire [31:0] pgr_hist_new = merge32(pgr_hist_q, wr_data_i, wr_strb_i);
  wire [63:0] pgr_base_lo_new = {
    pgr_base_ext[63:32], merge32(pgr_base_ext[31:0], wr_data_i, wr_strb_i)
  };
  wire [63:0] pgr_base_hi_new = {
    merge32(pgr_base_ext[63:32], wr_data_i, wr_strb_i), pgr_base_ext[31:0]
  };
  wire [63:0] pgr_limit_lo_new = {
    pgr_limit_ext[63:32], merge32(pgr_limit_ext[31:0], wr_data_i, wr_strb_i)
  };
  wire [63:0] pgr_limit_hi_new = {
    merge32(pgr_limit_ext[63:32], wr_data_i, wr_strb_i), pgr_limit_ext[31:0]
  };

  always @(*) begin : p_cfg_next
    pgr_ctrl_d    = pgr_ctrl_q;
    pgr_flt_id_d  = pgr_flt_id_q;
    pgr_flt_qos_d = pgr_flt_qos_q;
    pgr_base_d    = pgr_base_q;
    pgr_limit_d   = pgr_limit_q;
    pgr_hist_d    = pgr_hist_q;
    pgr_addr_new  = 64'd0;
    if (wr_i) begin
      case (wr_off_i)
        HK_PERF_GRP_CTRL: pgr_ctrl_d = pgr_ctrl_new[HK_PERF_GC_W-1:0] & HK_PERF_GC_MASK;
        HK_PERF_FLT_ID: pgr_flt_id_d = pgr_flt_id_new;
        HK_PERF_FLT_QOS: pgr_flt_qos_d = {pgr_qos_new[11:8], pgr_qos_new[3:0]};
        HK_PERF_FLT_BASE_LO: pgr_addr_new = pgr_base_lo_new;
        HK_PERF_FLT_BASE_HI: pgr_addr_new = pgr_base_hi_new;
        HK_PERF_FLT_LIMIT_LO: pgr_addr_new = pgr_limit_lo_new;
        HK_PERF_FLT_LIMIT_HI: pgr_addr_new = pgr_limit_hi_new;
        HK_PERF_HIST_CFG: pgr_hist_d = pgr_hist_new;
        default: ;
      endcase
      if ((wr_off_i == HK_PERF_FLT_BASE_LO) || (wr_off_i == HK_PERF_FLT_BASE_HI)) begin
        pgr_base_d = pgr_addr_new;
      end
      if ((wr_off_i == HK_PERF_FLT_LIMIT_LO) || (wr_off_i == HK_PERF_FLT_LIMIT_HI)) begin
        pgr_limit_d = pgr_addr_new;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_cfg_regs
    if (!rst_ni) begin
      pgr_ctrl_q    <= {HK_PERF_GC_W{1'b0}};
      pgr_flt_id_q  <= HK_PERF_FLT_ID_RESET;
      pgr_flt_qos_q <= {HK_PERF_FLT_QOS_RESET[11:8], HK_PERF_FLT_QOS_RESET[3:0]};
      pgr_base_q    <= 64'd0;
      pgr_limit_q   <= {64{1'b1}};
      pgr_hist_q    <= HK_PERF_HIST_CFG_RESET;
    end else begin
      pgr_ctrl_q    <= pgr_ctrl_d;
      pgr_flt_id_q  <= pgr_flt_id_d;
      pgr_flt_qos_q <= pgr_flt_qos_d;
      pgr_base_q    <= pgr_base_d;
      pgr_limit_q   <= pgr_limit_d;
      pgr_hist_q    <= pgr_hist_d;
    end
  end

  wire pgr_en = pgr_ctrl_q[HK_PERF_GC_EN];
  wire pgr_dir = pgr_ctrl_q[HK_PERF_GC_DIR];
  wire pgr_sub = pgr_ctrl_q[HK_PERF_GC_SUB];
  wire [2:0] pgr_port = pgr_ctrl_q[HK_PERF_GC_PORT_LSB+:HK_PERF_GC_PORT_W];
  wire [1:0] pgr_mode = pgr_ctrl_q[HK_PERF_GC_FLT_LSB+:HK_PERF_GC_FLT_W];
  wire pgr_bad_port = pgr_sub ? ({1'b0, pgr_port} > NUM_SUB_U) : ({1'b0, pgr_port} > NUM_MGR_U);
  wire pgr_bad_bin = (pgr_hist_q[15:0] == 16'd0);

  // ---------------------------------------------------------------------------------------
  // Stage 1: source select and gating.
  // ---------------------------------------------------------------------------------------
  reg [B_W-1:0] pgr_sel;
  reg [HK_PERF_E_NUM-1:0] pgr_s1_evt_q;  // conditions of the source (reset)
  reg [B_W-1:HK_PERF_E_NUM] pgr_s1_fld_q;  // its fields (datapath)
  wire [B_W-1:0] pgr_s1_q = {pgr_s1_fld_q, pgr_s1_evt_q};
  reg pgr_s1_cnt_q;  // the cycle is counted for this group
  wire pgr_count = counting_i && pgr_en;

  // Source index: 2 x port + direction, subordinates after the managers.
  localparam [31:0] SUB_SRC_BASE_W = 2 * NUM_MGR;
  localparam [5:0] SUB_SRC_BASE = SUB_SRC_BASE_W[5:0];
  wire [5:0] pgr_src_idx = pgr_sub ? (SUB_SRC_BASE + {2'b00, pgr_port, pgr_dir}) :
      {2'b00, pgr_port, pgr_dir};

  (* unused *)
  wire [5:0] pgr_unused_src_idx = pgr_src_idx;  // bits above SEL_W: a bad port only

  // Binary mux tree over the sources (SEL_W levels of 2:1 selects by the registered index),
  // padded with idle sources to a power of two; a bad port selects nothing.
  wire [SRC_PAD*B_W-1:0] pgr_src_pad = {{((SRC_PAD - NSRC) * B_W) {1'b0}}, src_i};

  always @(*) begin : p_sel
    integer lv;
    integer k;
    reg [SRC_PAD*B_W-1:0] tree;
    tree = pgr_src_pad;
    for (lv = 0; lv < SEL_W; lv = lv + 1) begin
      for (k = 0; k < (SRC_PAD >> (lv + 1)); k = k + 1) begin
        tree[k*B_W+:B_W] = pgr_src_idx[lv] ? tree[(2*k+1)*B_W+:B_W] : tree[(2*k)*B_W+:B_W];
      end
    end
    pgr_sel = tree[B_W-1:0] & {B_W{!pgr_bad_port}};
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_s1_ctrl
    if (!rst_ni) begin
      pgr_s1_evt_q <= {HK_PERF_E_NUM{1'b0}};
      pgr_s1_cnt_q <= 1'b0;
    end else begin
      pgr_s1_evt_q <= pgr_sel[HK_PERF_E_NUM-1:0] & {HK_PERF_E_NUM{pgr_count}};
      pgr_s1_cnt_q <= pgr_count;
    end
  end

  always @(posedge clk_i) begin : p_s1_fields
    if (pgr_sel[HK_PERF_E_TXN] || pgr_sel[HK_PERF_E_LAT]) begin
      pgr_s1_fld_q <= pgr_sel[B_W-1:HK_PERF_E_NUM];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: classification, filter, histogram bin.
  // ---------------------------------------------------------------------------------------
  // Thresholds BIN_BASE + k x BIN_W, k = 0 .. 8, from HIST_CFG in two register stages, one
  // adder deep each: the products k x BIN_W (a shift, or one add or subtract of two shifted
  // copies: 3 = 2 + 1, 5 = 4 + 1, 6 = 4 + 2, 7 = 8 - 1) with BIN_BASE beside them, so that both
  // fields of one HIST_CFG value meet; then BIN_BASE + k x BIN_W.
  wire [                 HK_PERF_THR_W-1:0] pgr_bin_w = {4'd0, pgr_hist_q[15:0]};
  wire [                 HK_PERF_THR_W-1:0] pgr_bin_base = {4'd0, pgr_hist_q[31:16]};

  // Control state (they decide bins): reset; they follow HIST_CFG two cycles later, long
  // before any latency can be counted after a reset or a write.
  reg  [(HK_PERF_BINS+1)*HK_PERF_THR_W-1:0] pgr_prod_d;
  reg  [(HK_PERF_BINS+1)*HK_PERF_THR_W-1:0] pgr_prod_q;
  reg  [                 HK_PERF_THR_W-1:0] pgr_base_p_q;
  reg  [(HK_PERF_BINS+1)*HK_PERF_THR_W-1:0] pgr_thr_d;
  reg  [(HK_PERF_BINS+1)*HK_PERF_THR_W-1:0] pgr_thr_q;

  always @(*) begin : p_prod_next
    integer k;
    reg [HK_PERF_THR_W-1:0] prod;
    for (k = 0; k <= HK_PERF_BINS; k = k + 1) begin
      case (k)
        0: prod = {HK_PERF_THR_W{1'b0}};
        1: prod = pgr_bin_w;
        2: prod = pgr_bin_w << 1;
        3: prod = (pgr_bin_w << 1) + pgr_bin_w;
        4: prod = pgr_bin_w << 2;
        5: prod = (pgr_bin_w << 2) + pgr_bin_w;
        6: prod = (pgr_bin_w << 2) + (pgr_bin_w << 1);
        7: prod = (pgr_bin_w << 3) - pgr_bin_w;
        default: prod = pgr_bin_w << 3;
      endcase
      pgr_prod_d[k*HK_PERF_THR_W+:HK_PERF_THR_W] = prod;
    end
  end

  always @(*) begin : p_thr_next
    integer k;
    for (k = 0; k <= HK_PERF_BINS; k = k + 1) begin
      pgr_thr_d[k*HK_PERF_THR_W+:HK_PERF_THR_W] =
          pgr_base_p_q + pgr_prod_q[k*HK_PERF_THR_W+:HK_PERF_THR_W];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_thr
    if (!rst_ni) begin
      pgr_prod_q   <= {((HK_PERF_BINS + 1) * HK_PERF_THR_W) {1'b0}};
      pgr_base_p_q <= {HK_PERF_THR_W{1'b0}};
      pgr_thr_q    <= {((HK_PERF_BINS + 1) * HK_PERF_THR_W) {1'b0}};
    end else begin
      pgr_prod_q   <= pgr_prod_d;
      pgr_base_p_q <= pgr_bin_base;
      pgr_thr_q    <= pgr_thr_d;
    end
  end

  wire [ID_W-1:0] pgr_s1_id = pgr_s1_q[B_ID_LSB+:ID_W];
  wire [3:0] pgr_s1_qos = pgr_s1_q[B_QOS_LSB+:4];
  wire [ADDR_W-1:0] pgr_s1_addr = pgr_s1_q[B_ADDR_LSB+:ADDR_W];
  wire [7:0] pgr_s1_len = pgr_s1_q[B_LEN_LSB+:8];
  wire [15:0] pgr_s1_lat = pgr_s1_q[B_LAT_LSB+:16];
  wire [ID_W-1:0] pgr_s1_lid = pgr_s1_q[B_LID_LSB+:ID_W];
  wire [15:0] pgr_id16 = {{(16 - ID_W) {1'b0}}, pgr_s1_id};
  wire [15:0] pgr_lid16 = {{(16 - ID_W) {1'b0}}, pgr_s1_lid};
  wire [15:0] pgr_id_lo = pgr_flt_id_q[15:0];
  wire [15:0] pgr_id_hi = pgr_flt_id_q[31:16];
  wire pgr_id_ok = (pgr_id16 >= pgr_id_lo) && (pgr_id16 <= pgr_id_hi);
  wire pgr_lid_ok = (pgr_lid16 >= pgr_id_lo) && (pgr_lid16 <= pgr_id_hi);
  wire pgr_qos_ok = (pgr_s1_qos >= pgr_flt_qos_q[3:0]) && (pgr_s1_qos <= pgr_flt_qos_q[7:4]);
  // The 64-bit bounds against the zero-extended address, compared at ADDR_W bits: a base with a
  // bit set above the address width is above every address, a limit with one is above too.
  wire pgr_base_above = |pgr_base_q[63:ADDR_W];
  wire pgr_limit_above = |pgr_limit_q[63:ADDR_W];
  wire pgr_addr_ok = !pgr_base_above && (pgr_s1_addr >= pgr_base_q[ADDR_W-1:0]) &&
      (pgr_limit_above || (pgr_s1_addr <= pgr_limit_q[ADDR_W-1:0]));
  reg pgr_txn_match;
  wire pgr_lat_match;

  always @(*) begin : p_match
    case (pgr_mode)
      HK_PERF_FLT_ID_RANGE: pgr_txn_match = pgr_id_ok;
      HK_PERF_FLT_QOS_RANGE: pgr_txn_match = pgr_qos_ok;
      HK_PERF_FLT_ADDR: pgr_txn_match = pgr_addr_ok;
      default: pgr_txn_match = 1'b1;
    endcase
  end
  assign pgr_lat_match = (pgr_mode != HK_PERF_FLT_ID_RANGE) || pgr_lid_ok;

  wire [HK_PERF_C_EVT_NUM-1:0] pgr_inc_s2;
  reg  [       HK_PERF_BINS:0] pgr_ge;
  reg  [               NH-1:0] pgr_bin_oh;
  wire                         pgr_beat = pgr_s1_q[HK_PERF_E_BEAT];
  wire                         pgr_req = pgr_s1_q[HK_PERF_E_REQ];
  wire                         pgr_txn = pgr_s1_q[HK_PERF_E_TXN] && pgr_txn_match;
  wire                         pgr_lat = pgr_s1_q[HK_PERF_E_LAT] && pgr_lat_match;

  assign pgr_inc_s2[HK_PERF_C_IDLE]         = pgr_s1_cnt_q && !pgr_beat && !pgr_req;
  assign pgr_inc_s2[HK_PERF_C_ARB]          = pgr_s1_cnt_q && !pgr_beat && pgr_req;
  assign pgr_inc_s2[HK_PERF_C_XFER]         = pgr_beat;
  assign pgr_inc_s2[HK_PERF_C_TXNS]         = pgr_txn;
  assign pgr_inc_s2[HK_PERF_C_TXN_BEATS]    = pgr_txn;
  assign pgr_inc_s2[HK_PERF_C_STALL_ADDR]   = pgr_s1_q[HK_PERF_E_ADDR_V];
  assign pgr_inc_s2[HK_PERF_C_STALL_DATA]   = pgr_s1_q[HK_PERF_E_DATA_V];
  assign pgr_inc_s2[HK_PERF_C_STALL_ARB]    = pgr_s1_q[HK_PERF_E_LOST];
  assign pgr_inc_s2[HK_PERF_C_STALL_WORDER] = pgr_s1_q[HK_PERF_E_WORDER];
  assign pgr_inc_s2[HK_PERF_C_STALL_REMAP]  = pgr_s1_q[HK_PERF_E_REMAP];
  assign pgr_inc_s2[HK_PERF_C_STALL_ROB]    = pgr_s1_q[HK_PERF_E_ROB];
  assign pgr_inc_s2[HK_PERF_C_STALL_QOS]    = pgr_s1_q[HK_PERF_E_QOS];
  assign pgr_inc_s2[HK_PERF_C_STALL_FW]     = pgr_s1_q[HK_PERF_E_FW];
  assign pgr_inc_s2[HK_PERF_C_OWN_USED]     = pgr_s1_q[HK_PERF_E_OWN_USED];
  assign pgr_inc_s2[HK_PERF_C_OWN_UNUSED]   = pgr_s1_q[HK_PERF_E_OWN_UNUSED];
  assign pgr_inc_s2[HK_PERF_C_OTHER_USED]   = pgr_s1_q[HK_PERF_E_OTHER];
  assign pgr_inc_s2[HK_PERF_C_LAT_COUNT]    = pgr_lat;

  always @(*) begin : p_bin
    integer k;
    for (k = 0; k <= HK_PERF_BINS; k = k + 1) begin
      pgr_ge[k] = ({4'd0, pgr_s1_lat} >= pgr_thr_q[k*HK_PERF_THR_W+:HK_PERF_THR_W]);
    end
    pgr_bin_oh[0] = pgr_lat && !pgr_ge[0];
    for (k = 0; k < HK_PERF_BINS; k = k + 1) begin
      pgr_bin_oh[k+1] = pgr_lat && pgr_ge[k] && !pgr_ge[k+1];
    end
    pgr_bin_oh[NH-1] = pgr_lat && pgr_ge[HK_PERF_BINS];
  end

  reg  [HK_PERF_C_EVT_NUM-1:0] pgr_inc_q;
  // TXN_BEATS counts by pgr_beats_q; its one-bit increment is not used.
  (* unused *)
  wire                         pgr_unused_txn_inc;
  reg  [                  8:0] pgr_beats_q;  // AxLEN + 1 of a matching transaction
  reg  [               NH-1:0] pgr_bin_q;
  reg                          pgr_lat_v_q;
  reg  [                 15:0] pgr_lat_q;

  always @(posedge clk_i or negedge rst_ni) begin : p_s2_ctrl
    if (!rst_ni) begin
      pgr_inc_q   <= {HK_PERF_C_EVT_NUM{1'b0}};
      pgr_bin_q   <= {NH{1'b0}};
      pgr_lat_v_q <= 1'b0;
      pgr_beats_q <= 9'd0;
    end else begin
      pgr_inc_q   <= pgr_inc_s2;
      pgr_bin_q   <= pgr_bin_oh;
      pgr_lat_v_q <= pgr_lat;
      pgr_beats_q <= pgr_txn ? ({1'b0, pgr_s1_len} + 9'd1) : 9'd0;
    end
  end

  assign pgr_unused_txn_inc = pgr_inc_q[HK_PERF_C_TXN_BEATS];

  always @(posedge clk_i) begin : p_s2_lat
    if (pgr_lat) begin
      pgr_lat_q <= pgr_s1_lat;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: counters, snapshot copies, overflow flags.
  // ---------------------------------------------------------------------------------------
  // The RAM-backed counters (HK_PERF_RAM_CNT: every counter but TXN_BEATS and the latency
  // statistics) are in hk_perf_bank; TXN_BEATS (increments up to 256 per cycle) is a
  // hk_perf_cnt, the sum, minimum and maximum are hk_perf_lstat, all with flop copies.
  wire [        5:0] pgr_rd_word = rd_off_i[7:2];
  wire [        5:0] pgr_rd_cnt = pgr_rd_word - 6'd16;  // counter index of offset 0x40 + 4k
  wire [       31:0] pgr_rd_bank;  // snapshot copy of a RAM-backed counter
  wire [NCNT*32-1:0] pgr_snap;  // snapshot copy of the flop counters at k*32
  wire [   NCNT-1:0] pgr_ovf;  // counter k overflowed in this update
  wire [       31:0] pgr_bank_ovf;
  wire [       31:0] pgr_inc;  // increment bit of counter k
  wire [       31:0] pgr_beats_live;
  wire [       31:0] pgr_sum_lo_live;
  wire [        9:0] pgr_thr_lo;  // threshold stage A of the bank
  wire               pgr_thr_cp;
  wire               pgr_thr_z;
  wire               pgr_thr_sat;

  assign pgr_inc = {
    2'b00,
    pgr_bin_q,
    3'b000,
    pgr_inc_q[HK_PERF_C_EVT_NUM-1:HK_PERF_C_TXN_BEATS+1],
    1'b0,
    pgr_inc_q[HK_PERF_C_TXN_BEATS-1:0]
  };

  hk_perf_bank u_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .inc_i         (pgr_inc),
      .sat_i         (sat_i),
      .clr_i         (clr_i),
      .snap_i        (snap_i),
      .load_i        (load_i),
      .load_idx_i    (load_idx_i),
      .load_data_i   (load_data_i),
      .load_strb_i   (load_strb_i),
      .ovf_o         (pgr_bank_ovf),
      .side_live_i   (side_live_i),
      .side_live_p1_i(side_live_p1_i),
      .side_snap_i   (side_snap_i),
      .cm_i          (cm_i),
      .cm_idx_i      (cm_idx_i),
      .cm_live_i     (cm_live_i),
      .cm_live_p1_i  (cm_live_p1_i),
      .cm_ones_i     (cm_ones_i),
      .cm_m1_i       (cm_m1_i),
      .cm_snap_i     (cm_snap_i),
      .wr_o          (wr_o),
      .wr_word_o     (wr_word_o),
      .rd_idx_i      (pgr_rd_cnt[4:0]),
      .rd_val_o      (pgr_rd_bank),
      .thr_en_i      (thr_en_i),
      .thr_cnt_i     (thr_cnt_i),
      .thr_lo_o      (pgr_thr_lo),
      .thr_cp_o      (pgr_thr_cp),
      .thr_z_o       (pgr_thr_z),
      .thr_sat_o     (pgr_thr_sat)
  );

  hk_perf_cnt #(
      .W    (HK_PERF_CNT_W),
      .INC_W(9)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_i      (pgr_beats_q),
      .clr_i      (clr_i),
      .load_i     (load_i && (load_idx_i == HK_PERF_C_TXN_BEATS[4:0])),
      .load_data_i(load_data_i),
      .load_strb_i(load_strb_i),
      .sat_i      (sat_i),
      .snap_i     (snap_i),
      .snap_o     (pgr_snap[HK_PERF_C_TXN_BEATS*32+:32]),
      .cnt_o      (pgr_beats_live),
      .ovf_o      (pgr_ovf[HK_PERF_C_TXN_BEATS])
  );

  wire [15:0] pgr_snap_sum_hi;

  hk_perf_lstat u_lstat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lat_valid_i(pgr_lat_v_q),
      .lat_i      (pgr_lat_q),
      .clr_i      (clr_i),
      .load_lo_i  (load_i && (load_idx_i == HK_PERF_C_LAT_SUM_LO[4:0])),
      .load_hi_i  (load_i && (load_idx_i == HK_PERF_C_LAT_SUM_HI[4:0])),
      .load_mm_i  (load_i && (load_idx_i == HK_PERF_C_LAT_MINMAX[4:0])),
      .load_data_i(load_data_i),
      .load_strb_i(load_strb_i),
      .sat_i      (sat_i),
      .snap_i     (snap_i),
      .snap_lo_o  (pgr_snap[HK_PERF_C_LAT_SUM_LO*32+:32]),
      .snap_hi_o  (pgr_snap_sum_hi),
      .snap_mm_o  (pgr_snap[HK_PERF_C_LAT_MINMAX*32+:32]),
      .live_lo_o  (pgr_sum_lo_live),
      .ovf_o      (pgr_ovf[HK_PERF_C_LAT_SUM_LO])
  );

  assign pgr_snap[HK_PERF_C_LAT_SUM_HI*32+:32] = {16'd0, pgr_snap_sum_hi};
  assign pgr_ovf[HK_PERF_C_LAT_SUM_HI] = 1'b0;
  assign pgr_ovf[HK_PERF_C_LAT_MINMAX] = 1'b0;

  genvar gk;
  generate
    for (gk = 0; gk < NCNT; gk = gk + 1) begin : g_ovf
      if (HK_PERF_RAM_CNT[gk]) begin : g_bank
        assign pgr_ovf[gk] = pgr_bank_ovf[gk];
        assign pgr_snap[gk*32+:32] = 32'd0;  // read from the RAM (pgr_rd_bank)
      end
    end
  endgenerate

  (* unused *)
  wire [31:0] pgr_unused_bank_ovf = pgr_bank_ovf;  // bits of the flop counters are 0

  // Threshold trigger, stage A: the flop counters' live values (TXN_BEATS, LAT_SUM_LO),
  // registered; the bank registers the RAM-backed counter's low bits and flags.
  reg  [31:0] pgr_tsel_q;

  always @(posedge clk_i) begin : p_thr_sel
    if (thr_en_i) begin
      pgr_tsel_q <= (thr_cnt_i == HK_PERF_C_TXN_BEATS[4:0]) ? pgr_beats_live : pgr_sum_lo_live;
    end
  end

  assign thr_val_o = pgr_tsel_q;
  assign thr_lo_o  = pgr_thr_lo;
  assign thr_cp_o  = pgr_thr_cp;
  assign thr_z_o   = pgr_thr_z;
  assign thr_sat_o = pgr_thr_sat;

  // Overflow flags: set by an overflow, cleared by CLEAR (stage 3) or a W1C write (request
  // cycle); a set wins over a clear of the same cycle.
  reg [NCNT-1:0] pgr_flag_q;
  reg [NCNT-1:0] pgr_flag_d;
  reg pgr_new_q;
  reg pgr_evt_q;
  wire [31:0] pgr_w1c = (wr_i && (wr_off_i == HK_PERF_GRP_OVF)) ? merge32(
      32'd0, wr_data_i, wr_strb_i
  ) : 32'd0;

  always @(*) begin : p_flag_next
    pgr_flag_d = pgr_flag_q & ~pgr_w1c[NCNT-1:0];
    if (clr_i) begin
      pgr_flag_d = {NCNT{1'b0}};
    end
    pgr_flag_d = pgr_flag_d | pgr_ovf;
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_flag_regs
    if (!rst_ni) begin
      pgr_flag_q <= {NCNT{1'b0}};
      pgr_new_q  <= 1'b0;
      pgr_evt_q  <= 1'b0;
    end else begin
      pgr_flag_q <= pgr_flag_d;
      pgr_new_q  <= |(pgr_ovf & ~pgr_flag_q);
      pgr_evt_q  <= |pgr_ovf;
    end
  end

  (* unused *)
  wire [31-NCNT:0] pgr_unused_w1c = pgr_w1c[31:NCNT];  // no counter there

  assign ovf_any_o = |pgr_flag_q;
  assign ovf_new_o = pgr_new_q;
  assign ovf_evt_o = pgr_evt_q;

  // ---------------------------------------------------------------------------------------
  // Read data, registered.
  // ---------------------------------------------------------------------------------------
  reg [31:0] pgr_rd_d;
  reg [31:0] pgr_rd_q;

  reg [31:0] pgr_rd_cnt_data;  // snapshot copy of the counter at the offset

  always @(*) begin : p_rd_cnt
    integer k;
    pgr_rd_cnt_data = 32'd0;
    for (k = 0; k < NCNT; k = k + 1) begin
      if ((rd_off_i >= HK_PERF_CNT_BASE) && (pgr_rd_cnt == k[5:0])) begin
        pgr_rd_cnt_data = HK_PERF_RAM_CNT[k] ? pgr_rd_bank : pgr_snap[k*32+:32];
      end
    end
  end

  always @(*) begin : p_rd
    case (rd_off_i)
      HK_PERF_GRP_CTRL: pgr_rd_d = pgr_ctrl_word;
      HK_PERF_GRP_STATUS: pgr_rd_d = {30'd0, pgr_bad_bin, pgr_bad_port};
      HK_PERF_GRP_OVF: pgr_rd_d = {{(32 - NCNT) {1'b0}}, pgr_flag_q};
      HK_PERF_FLT_ID: pgr_rd_d = pgr_flt_id_q;
      HK_PERF_FLT_QOS: pgr_rd_d = pgr_qos_word;
      HK_PERF_FLT_BASE_LO: pgr_rd_d = pgr_base_ext[31:0];
      HK_PERF_FLT_BASE_HI: pgr_rd_d = pgr_base_ext[63:32];
      HK_PERF_FLT_LIMIT_LO: pgr_rd_d = pgr_limit_ext[31:0];
      HK_PERF_FLT_LIMIT_HI: pgr_rd_d = pgr_limit_ext[63:32];
      HK_PERF_HIST_CFG: pgr_rd_d = pgr_hist_q;
      default: pgr_rd_d = pgr_rd_cnt_data;
    endcase
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_rd_reg
    if (!rst_ni) begin
      pgr_rd_q <= 32'd0;
    end else begin
      pgr_rd_q <= rd_sel_i ? pgr_rd_d : 32'd0;
    end
  end

  assign rd_data_o = pgr_rd_q;

endmodule

`default_nettype wire
