// hk_perf_grp: one counter group of the performance monitor (doc/units/perf.rst).
// Function: the configuration registers (GRP_CTRL, filter, HIST_CFG), written in the cycle of
// the register-bus request; hk_perf_sel (source select, filter, classification, bin: stages 1
// and 2); the counters of the update stage: hk_perf_bank (low bits and flags of the 25
// RAM-backed counters, whose upper bits hk_perf_store holds), TXN_BEATS (hk_perf_acc) and the
// latency statistics (hk_perf_lstat); the overflow flags (GRP_OVF) and the threshold
// trigger's overflow select.
// Latency: an event of cycle t is counted in the update of cycle t+2; its overflow sets the
// flag and the registered outputs in t+3. Clear and loads (clr_i, load_i) come in the update
// cycle of their request's events. Reads: rd_data_o is the value of rd_off_i in this cycle
// (registers other than the RAM-backed counters, which hk_perf_regs takes from the store).
// Handshakes: none; observation only.
// Timing: see hk_perf_sel; the update stage is one 32-bit add (TXN_BEATS, the sum) or an
// LO_W-bit increment per counter from registers.
// Parameters: NUM_MGR, NUM_SUB 1..8; GRP 0..15; BIND; ADDR_W 32..63; ID_W 1..16; E_W, F_W as
// hk_perf_sel; LO_W as hk_perf_bank.
`default_nettype none

module hk_perf_grp #(
    parameter integer NUM_MGR = 2,
    parameter integer NUM_SUB = 3,
    parameter integer GRP     = 0,
    parameter integer BIND    = 1,
    parameter integer ADDR_W  = 32,
    parameter integer ID_W    = 5,
    parameter integer E_W     = 15,
    parameter integer F_W     = 2 + 5 + 4 + 32 + 8 + 16 + 5,
    parameter integer LO_W    = 8
) (
    input  wire                               clk_i,        // fabric clock
    input  wire                               rst_ni,       // asynchronous reset, active low
    // Sources (hk_perf_src)
    input  wire [2*(NUM_MGR+NUM_SUB)*E_W-1:0] evt_i,        // stage-0 condition registers
    input  wire [2*(NUM_MGR+NUM_SUB)*F_W-1:0] fld_i,        // fields and handshakes
    // Global control
    input  wire                               counting_i,   // counting (for stage 2)
    input  wire                               sat_i,        // counters saturate
    // Register write, in the request cycle
    input  wire                               wr_i,         // write to this group
    input  wire [                        7:0] wr_off_i,     // byte offset in the group
    input  wire [                       31:0] wr_data_i,    // write data
    input  wire [                        3:0] wr_strb_i,    // byte strobes
    // Register read, in the sampling cycle
    input  wire                               rd_sel_i,     // read of this group
    input  wire [                        7:0] rd_off_i,     // byte offset in the group
    output wire [                       31:0] rd_data_o,    // read data (0 if not selected)
    // Clear and counter load, in the update cycle
    input  wire                               clr_i,        // clear counters and flags
    input  wire                               load_i,       // load a counter of this group
    input  wire [                        4:0] load_k_i,     // its index k
    input  wire [                       24:0] load_j_oh_i,  // its RAM slot, one-hot
    input  wire [                       31:0] load_data_i,  // load value
    // Counter RAM commit (hk_perf_store)
    input  wire                               cm_v_i,       // a word is committed
    input  wire [                        3:0] cm_g_i,       // its group
    input  wire [                        2:0] cm_w_i,       // its word
    input  wire [                        3:0] cm_f1_i,      // lanes written all ones
    output wire [                        3:0] cm_cp_o,      // lanes' pending carries
    output wire                               cm_z_o,       // the word reads as zero
    output wire [                 4*LO_W-1:0] cm_lo_o,      // lanes' low bits
    // Overflow and threshold trigger
    output wire                               ovf_any_o,    // a flag of the group is set
    output wire                               ovf_new_o,    // a flag rose (registered pulse)
    output wire                               ovf_evt_o,    // a counter overflowed (registered)
    input  wire                               thr_sel_i,    // the trigger watches this group
    input  wire [                        4:0] thr_cnt_i,    // PERF_THR_SEL.CNT
    output wire                               thr_hit_o     // that counter overflowed (reg)
);

  `include "hk_perf.vh"

  // Window bounds: ADDR_W bits, 33 for ADDR_W = 32 (the _HI registers hold at least one bit).
  localparam integer BND_W = (ADDR_W > 32) ? ADDR_W : 33;
  localparam [31:0] NUM_MGR_W = NUM_MGR;
  localparam [31:0] NUM_SUB_W = NUM_SUB;
  localparam [31:0] RES_W = GRP % BIND;  // the port residue of this group
  localparam [31:0] RES_MASK_W = BIND - 1;
  localparam [31:0] GRP_W = GRP;
  localparam [3:0] NUM_MGR_U = NUM_MGR_W[3:0];
  localparam [3:0] NUM_SUB_U = NUM_SUB_W[3:0];
  localparam [2:0] RES = RES_W[2:0];
  localparam [2:0] RES_MASK = RES_MASK_W[2:0];
  localparam [3:0] GRP_U = GRP_W[3:0];
  localparam [4:0] K_BEATS = HK_PERF_C_TXN_BEATS[4:0];
  localparam [4:0] K_SUM_LO = HK_PERF_C_LAT_SUM_LO[4:0];
  localparam [4:0] K_SUM_HI = HK_PERF_C_LAT_SUM_HI[4:0];
  localparam [4:0] K_MINMAX = HK_PERF_C_LAT_MINMAX[4:0];
  localparam [7:0] OFF_BEATS = HK_PERF_CNT_BASE + 8'd4 * HK_PERF_C_TXN_BEATS[7:0];
  localparam [7:0] OFF_SUM_LO = HK_PERF_CNT_BASE + 8'd4 * HK_PERF_C_LAT_SUM_LO[7:0];
  localparam [7:0] OFF_SUM_HI = HK_PERF_CNT_BASE + 8'd4 * HK_PERF_C_LAT_SUM_HI[7:0];
  localparam [7:0] OFF_MINMAX = HK_PERF_CNT_BASE + 8'd4 * HK_PERF_C_LAT_MINMAX[7:0];

  generate
    if ((ADDR_W < 32) || (ADDR_W > 63)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_perf_grp: ADDR_W = %0d must be 32..63", ADDR_W);
        $finish;
      end
    end
    if ((ID_W < 1) || (ID_W > 16) || (GRP < 0) || (GRP > 15)) begin : g_err_id_w
      initial begin
        $display("ERROR: hk_perf_grp: ID_W = %0d must be 1..16, GRP = %0d 0..15", ID_W, GRP);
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
  // Configuration registers (control: reset), written in the request cycle. Register words
  // as read (reserved bits 0); a write merges its strobed bytes and keeps the fields' bits.
  // ---------------------------------------------------------------------------------------
  reg [HK_PERF_GC_W-1:0] pgr_ctrl_q;
  reg [ID_W-1:0] pgr_id_lo_q;
  reg [ID_W-1:0] pgr_id_hi_q;
  reg [3:0] pgr_qos_lo_q;
  reg [3:0] pgr_qos_hi_q;
  reg [BND_W-1:0] pgr_base_q;
  reg [BND_W-1:0] pgr_limit_q;
  reg [HK_PERF_SHIFT_W-1:0] pgr_shift_q;

  wire [31:0] pgr_ctrl_word = {{(32 - HK_PERF_GC_W) {1'b0}}, pgr_ctrl_q};
  wire [        31:0] pgr_id_word = ({{(32 - ID_W) {1'b0}}, pgr_id_hi_q} << HK_PERF_FI_HI_LSB) |
      {{(32 - ID_W) {1'b0}}, pgr_id_lo_q};
  wire [31:0] pgr_qos_word = {20'd0, pgr_qos_hi_q, 4'd0, pgr_qos_lo_q};
  wire [63:0] pgr_base_word = {{(64 - BND_W) {1'b0}}, pgr_base_q};
  wire [63:0] pgr_limit_word = {{(64 - BND_W) {1'b0}}, pgr_limit_q};
  wire [31:0] pgr_hist_word = {{(32 - HK_PERF_SHIFT_W) {1'b0}}, pgr_shift_q};

  wire [31:0] pgr_ctrl_new = merge32(pgr_ctrl_word, wr_data_i, wr_strb_i);
  wire [31:0] pgr_id_new = merge32(pgr_id_word, wr_data_i, wr_strb_i);
  wire [31:0] pgr_qos_new = merge32(pgr_qos_word, wr_data_i, wr_strb_i);
  wire [31:0] pgr_hist_new = merge32(pgr_hist_word, wr_data_i, wr_strb_i);
  wire [31:0] pgr_base_lo_new = merge32(pgr_base_word[31:0], wr_data_i, wr_strb_i);
  wire [31:0] pgr_base_hi_new = merge32(pgr_base_word[63:32], wr_data_i, wr_strb_i);
  wire [31:0] pgr_limit_lo_new = merge32(pgr_limit_word[31:0], wr_data_i, wr_strb_i);
  wire [31:0] pgr_limit_hi_new = merge32(pgr_limit_word[63:32], wr_data_i, wr_strb_i);
  wire pgr_wr_ctrl = wr_i && (wr_off_i == HK_PERF_GRP_CTRL);
  wire pgr_wr_id = wr_i && (wr_off_i == HK_PERF_FLT_ID);
  wire pgr_wr_qos = wr_i && (wr_off_i == HK_PERF_FLT_QOS);
  wire pgr_wr_blo = wr_i && (wr_off_i == HK_PERF_FLT_BASE_LO);
  wire pgr_wr_bhi = wr_i && (wr_off_i == HK_PERF_FLT_BASE_HI);
  wire pgr_wr_llo = wr_i && (wr_off_i == HK_PERF_FLT_LIMIT_LO);
  wire pgr_wr_lhi = wr_i && (wr_off_i == HK_PERF_FLT_LIMIT_HI);
  wire pgr_wr_hist = wr_i && (wr_off_i == HK_PERF_HIST_CFG);
  // New bounds: the written half beside the other half of the register pair.
  wire [        63:0] pgr_base_new = pgr_wr_bhi ? {pgr_base_hi_new, pgr_base_word[31:0]} :
      {pgr_base_word[63:32], pgr_base_lo_new};
  wire [        63:0] pgr_limit_new = pgr_wr_lhi ? {pgr_limit_hi_new, pgr_limit_word[31:0]} :
      {pgr_limit_word[63:32], pgr_limit_lo_new};
  (* unused *)
  wire pgr_unused_new = ^{pgr_ctrl_new, pgr_id_new, pgr_qos_new, pgr_hist_new, pgr_base_new,
                          pgr_limit_new};

  always @(posedge clk_i or negedge rst_ni) begin : p_cfg_regs
    if (!rst_ni) begin
      pgr_ctrl_q   <= {HK_PERF_GC_W{1'b0}};
      pgr_id_lo_q  <= {ID_W{1'b0}};
      pgr_id_hi_q  <= {ID_W{1'b1}};
      pgr_qos_lo_q <= HK_PERF_FLT_QOS_RESET[3:0];
      pgr_qos_hi_q <= HK_PERF_FLT_QOS_RESET[11:8];
      pgr_base_q   <= {BND_W{1'b0}};
      pgr_limit_q  <= {BND_W{1'b1}};
      pgr_shift_q  <= HK_PERF_SHIFT_RESET;
    end else begin
      if (pgr_wr_ctrl) begin
        pgr_ctrl_q <= pgr_ctrl_new[HK_PERF_GC_W-1:0] & HK_PERF_GC_MASK;
      end
      if (pgr_wr_id) begin
        pgr_id_lo_q <= pgr_id_new[ID_W-1:0];
        pgr_id_hi_q <= pgr_id_new[HK_PERF_FI_HI_LSB+:ID_W];
      end
      if (pgr_wr_qos) begin
        pgr_qos_lo_q <= pgr_qos_new[3:0];
        pgr_qos_hi_q <= pgr_qos_new[11:8];
      end
      if (pgr_wr_blo || pgr_wr_bhi) begin
        pgr_base_q <= pgr_base_new[BND_W-1:0];
      end
      if (pgr_wr_llo || pgr_wr_lhi) begin
        pgr_limit_q <= pgr_limit_new[BND_W-1:0];
      end
      if (pgr_wr_hist) begin
        pgr_shift_q <= pgr_hist_new[HK_PERF_SHIFT_W-1:0];
      end
    end
  end

  wire pgr_en = pgr_ctrl_q[HK_PERF_GC_EN];
  wire pgr_dir = pgr_ctrl_q[HK_PERF_GC_DIR];
  wire pgr_sub = pgr_ctrl_q[HK_PERF_GC_SUB];
  wire [2:0] pgr_port = pgr_ctrl_q[HK_PERF_GC_PORT_LSB+:HK_PERF_GC_PORT_W];
  wire [1:0] pgr_mode = pgr_ctrl_q[HK_PERF_GC_FLT_LSB+:HK_PERF_GC_FLT_W];
  // A bad binding: no such port, or a port of another residue (doc: "Source binding").
  wire pgr_bad_port = (pgr_sub ? ({1'b0, pgr_port} >= NUM_SUB_U) :
      ({1'b0, pgr_port} >= NUM_MGR_U)) || ((pgr_port & RES_MASK) != RES);

  // ---------------------------------------------------------------------------------------
  // Stages 1 and 2.
  // ---------------------------------------------------------------------------------------
  wire [24:0] pgr_inc;
  wire [8:0] pgr_beats;
  wire pgr_lat_v;
  wire [15:0] pgr_lat;

  hk_perf_sel #(
      .NUM_MGR(NUM_MGR),
      .NUM_SUB(NUM_SUB),
      .GRP    (GRP),
      .BIND   (BIND),
      .ADDR_W (ADDR_W),
      .BND_W  (BND_W),
      .ID_W   (ID_W),
      .E_W    (E_W),
      .F_W    (F_W)
  ) u_sel (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .evt_i   (evt_i),
      .fld_i   (fld_i),
      .sub_i   (pgr_sub),
      .port_i  (pgr_port),
      .dir_i   (pgr_dir),
      .bad_i   (pgr_bad_port),
      .mode_i  (pgr_mode),
      .id_lo_i (pgr_id_lo_q),
      .id_hi_i (pgr_id_hi_q),
      .qos_lo_i(pgr_qos_lo_q),
      .qos_hi_i(pgr_qos_hi_q),
      .base_i  (pgr_base_q),
      .limit_i (pgr_limit_q),
      .shift_i (pgr_shift_q),
      .count_i (counting_i && pgr_en),
      .inc_o   (pgr_inc),
      .beats_o (pgr_beats),
      .lat_v_o (pgr_lat_v),
      .lat_o   (pgr_lat)
  );

  // ---------------------------------------------------------------------------------------
  // Update stage: the counters.
  // ---------------------------------------------------------------------------------------
  wire        pgr_cm = cm_v_i && (cm_g_i == GRP_U);
  wire [24:0] pgr_bank_ovf;
  wire [31:0] pgr_beats_cnt;
  wire        pgr_beats_ovf;
  wire [31:0] pgr_sum_lo;
  wire [15:0] pgr_sum_hi;
  wire [31:0] pgr_mm;
  wire        pgr_sum_ovf;

  hk_perf_bank #(
      .LO_W (LO_W),
      .RAM_N(HK_PERF_RAM_N)
  ) u_bank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_i      (pgr_inc),
      .sat_i      (sat_i),
      .clr_i      (clr_i),
      .load_i     (load_j_oh_i & {25{load_i}}),
      .load_lo_i  (load_data_i[LO_W-1:0]),
      .load_ones_i(&load_data_i[31:LO_W]),
      .cm_i       (pgr_cm),
      .cm_w_i     (cm_w_i),
      .cm_f1_i    (cm_f1_i),
      .cm_cp_o    (cm_cp_o),
      .cm_z_o     (cm_z_o),
      .cm_lo_o    (cm_lo_o),
      .ovf_o      (pgr_bank_ovf)
  );

  hk_perf_acc #(
      .W    (HK_PERF_CNT_W),
      .INC_W(9)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_i      (pgr_beats),
      .clr_i      (clr_i),
      .load_i     (load_i && (load_k_i == K_BEATS)),
      .load_data_i(load_data_i),
      .sat_i      (sat_i),
      .cnt_o      (pgr_beats_cnt),
      .ovf_o      (pgr_beats_ovf)
  );

  hk_perf_lstat u_lstat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lat_valid_i(pgr_lat_v),
      .lat_i      (pgr_lat),
      .clr_i      (clr_i),
      .load_lo_i  (load_i && (load_k_i == K_SUM_LO)),
      .load_hi_i  (load_i && (load_k_i == K_SUM_HI)),
      .load_mm_i  (load_i && (load_k_i == K_MINMAX)),
      .load_data_i(load_data_i),
      .sat_i      (sat_i),
      .sum_lo_o   (pgr_sum_lo),
      .sum_hi_o   (pgr_sum_hi),
      .mm_o       (pgr_mm),
      .ovf_o      (pgr_sum_ovf)
  );

  // Overflow of the update, by counter index k (GRP_OVF bit k).
  wire [31:0] pgr_ovf = {
    2'b00,
    pgr_bank_ovf[24:HK_PERF_J_HIST],
    2'b00,
    pgr_sum_ovf,
    pgr_bank_ovf[HK_PERF_J_HIST-1:HK_PERF_J_STALL],
    pgr_beats_ovf,
    pgr_bank_ovf[HK_PERF_J_STALL-1:0],
    1'b0
  };

  // ---------------------------------------------------------------------------------------
  // Overflow flags (W1C in the request cycle; a set wins), the registered outputs.
  // ---------------------------------------------------------------------------------------
  reg [31:0] pgr_flag_q;
  reg [31:0] pgr_flag_d;
  reg pgr_new_q;
  reg pgr_evt_q;
  reg pgr_hit_q;
  wire [31:0] pgr_w1c = (wr_i && (wr_off_i == HK_PERF_GRP_OVF)) ? merge32(
      32'd0, wr_data_i, wr_strb_i
  ) : 32'd0;

  always @(*) begin : p_flag_next
    pgr_flag_d = pgr_flag_q & ~pgr_w1c;
    if (clr_i) begin
      pgr_flag_d = 32'd0;
    end
    pgr_flag_d = (pgr_flag_d | pgr_ovf) & HK_PERF_OVF_MASK;
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_flag_regs
    if (!rst_ni) begin
      pgr_flag_q <= 32'd0;
      pgr_new_q  <= 1'b0;
      pgr_evt_q  <= 1'b0;
      pgr_hit_q  <= 1'b0;
    end else begin
      pgr_flag_q <= pgr_flag_d;
      pgr_new_q  <= |(pgr_ovf & ~pgr_flag_q);
      pgr_evt_q  <= |pgr_ovf;
      pgr_hit_q  <= thr_sel_i && pgr_ovf[thr_cnt_i];
    end
  end

  assign ovf_any_o = |pgr_flag_q;
  assign ovf_new_o = pgr_new_q;
  assign ovf_evt_o = pgr_evt_q;
  assign thr_hit_o = pgr_hit_q;

  // ---------------------------------------------------------------------------------------
  // Read data of the registers held here (the RAM-backed counters come from the store).
  // ---------------------------------------------------------------------------------------
  reg [31:0] pgr_rd;

  always @(*) begin : p_rd
    pgr_rd = 32'd0;
    case (rd_off_i)
      HK_PERF_GRP_CTRL: pgr_rd = pgr_ctrl_word;
      HK_PERF_GRP_STATUS: pgr_rd = {31'd0, pgr_bad_port};
      HK_PERF_GRP_OVF: pgr_rd = pgr_flag_q;
      HK_PERF_FLT_ID: pgr_rd = pgr_id_word;
      HK_PERF_FLT_QOS: pgr_rd = pgr_qos_word;
      HK_PERF_FLT_BASE_LO: pgr_rd = pgr_base_word[31:0];
      HK_PERF_FLT_BASE_HI: pgr_rd = pgr_base_word[63:32];
      HK_PERF_FLT_LIMIT_LO: pgr_rd = pgr_limit_word[31:0];
      HK_PERF_FLT_LIMIT_HI: pgr_rd = pgr_limit_word[63:32];
      HK_PERF_HIST_CFG: pgr_rd = pgr_hist_word;
      OFF_BEATS: pgr_rd = pgr_beats_cnt;
      OFF_SUM_LO: pgr_rd = pgr_sum_lo;
      OFF_SUM_HI: pgr_rd = {16'd0, pgr_sum_hi};
      OFF_MINMAX: pgr_rd = pgr_mm;
      default: pgr_rd = 32'd0;
    endcase
  end

  assign rd_data_o = rd_sel_i ? pgr_rd : 32'd0;

endmodule

`default_nettype wire
