// hk_perf_regs: register block of the performance monitor on the register bus (0x2000 -
// 0x30FF): request decode, the global control and status registers, ELAPSED and SNAP_TIME,
// the command and load pipeline towards the groups, read-data collection and the interrupt.
// Function: writes take effect in the request cycle T (configuration and control at the end
// of T; commands and counter loads travel three stages, beside the events of cycle T, to the
// counters). Reads: the groups register the data of the registered offset in T+1, this block
// ORs them in T+2; rb_ack_o, rb_rdata_o and rb_err_o are registers, high in T+3.
// Latency: acknowledge 3 cycles after rb_req_i. Handshakes: rb_req_i one-cycle pulse, one
// rb_ack_o pulse per request in the range; rb_rdata_o is 0 outside the acknowledge.
// Overflow: counting stops (FREEZE) in the cycle after a registered overflow event of a group
// when FREEZE_ON_OVF is set; irq_o pulses one cycle after a flag of the monitor rose.
// Threshold trigger: PERF_THR_SEL and PERF_THR_VAL (fields to hk_perf_thr, thr_rearm_o in the
// write's request cycle) and PERF_THR_STATUS.HIT (set by thr_trig_i, W1C on byte lane 0).
// Parameters: GROUPS 1..16.
`default_nettype none

module hk_perf_regs #(
    parameter integer GROUPS = 4
) (
    input  wire                 clk_i,          // fabric clock
    input  wire                 rst_ni,         // asynchronous reset, active low
    input  wire [         31:0] time_i,         // shared time base
    // Register bus
    input  wire                 rb_req_i,       // request pulse
    input  wire                 rb_write_i,     // write (1) or read (0)
    input  wire [         15:0] rb_addr_i,      // byte address
    input  wire [         31:0] rb_wdata_i,     // write data
    input  wire [          3:0] rb_strb_i,      // write strobes (rb_prot is not checked)
    output wire                 rb_ack_o,       // acknowledge pulse
    output wire [         31:0] rb_rdata_o,     // read data with the acknowledge, else 0
    output wire                 rb_err_o,       // PSLVERR with the acknowledge
    // Groups: register write in the request cycle
    output wire [   GROUPS-1:0] grp_wr_o,       // write to group g
    output wire [          7:0] wr_off_o,       // offset in the group
    output wire [         31:0] wr_data_o,      // data
    output wire [          3:0] wr_strb_o,      // strobes
    // Groups: register read
    output wire [   GROUPS-1:0] grp_rd_o,       // read of group g, cycle T+1
    output wire [          7:0] rd_off_o,       // offset in the group, cycle T+1
    input  wire [GROUPS*32-1:0] grp_rdata_i,    // group read data, cycle T+2
    // Groups: commands at stage 3
    output wire                 snap_o,         // snapshot
    output wire                 clr_o,          // clear
    output wire [   GROUPS-1:0] grp_load_o,     // load a counter of group g
    output wire [          4:0] load_idx_o,     // its index
    output wire [         31:0] load_data_o,    // value
    output wire [          3:0] load_strb_o,    // strobes
    // Counter RAM (hk_perf_store): commands and group loads at stages 2 and 3
    output wire                 op_s2_o,        // a command or a load at stage 2
    output wire                 ld_s2_o,        // a group counter load at stage 2
    output wire [          3:0] ld_grp_s2_o,    // its group
    output wire [          4:0] ld_idx_s2_o,    // its counter index
    output wire                 op_s3_o,        // a command or a load at stage 3
    output wire                 ld_s3_o,        // a group counter load at stage 3
    output wire [          3:0] ld_grp_s3_o,    // its group (index: load_idx_o)
    // Global state
    output wire                 counting_o,     // RUN and not FREEZE
    output wire                 sat_o,          // counters saturate
    input  wire [   GROUPS-1:0] ovf_any_i,      // group flags set
    input  wire [   GROUPS-1:0] ovf_new_i,      // group flag rose (pulse)
    input  wire [   GROUPS-1:0] ovf_evt_i,      // group counter overflowed (pulse)
    output wire                 irq_o,          // HK_IRQ_PERF pulse
    // Threshold trigger
    output wire                 thr_en_o,       // PERF_THR_SEL.EN
    output wire [          3:0] thr_grp_o,      // PERF_THR_SEL.GRP
    output wire [          4:0] thr_cnt_o,      // PERF_THR_SEL.CNT
    output wire [         31:0] thr_val_o,      // PERF_THR_VAL
    output wire                 thr_rearm_o,    // write to PERF_THR_SEL or PERF_THR_VAL (pulse)
    output wire                 thr_sel_wr_o,   // write to PERF_THR_SEL (request cycle)
    output wire [          3:0] thr_sel_grp_o,  // its new GRP
    output wire [          4:0] thr_sel_cnt_o,  // its new CNT
    input  wire                 thr_trig_i      // the trigger pulsed
);

  `include "hk_perf.vh"

  localparam [7:0] GROUPS_U = GROUPS[7:0];
  localparam [16:0] GRP_MASK_W = (17'd1 << GROUPS) - 17'd1;
  localparam [15:0] GRP_MASK = GRP_MASK_W[15:0];  // bit g: group g exists
  localparam [5:0] CNT_WORD_END = 6'd16 + HK_PERF_C_NUM[5:0];  // first word past the counters
  localparam [4:0] IDX_ELAPSED = 5'd31;  // load index of ELAPSED (global block)

  generate
    if ((GROUPS < 1) || (GROUPS > 16)) begin : g_err_groups
      initial begin
        $display("ERROR: hk_perf_regs: GROUPS = %0d must be 1..16", GROUPS);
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

  // Offsets that name a group register.
  function grp_mapped;
    input [7:0] off;
    begin
      case (off)
        HK_PERF_GRP_CTRL, HK_PERF_GRP_STATUS, HK_PERF_GRP_OVF, HK_PERF_FLT_ID, HK_PERF_FLT_QOS,
        HK_PERF_FLT_BASE_LO, HK_PERF_FLT_BASE_HI, HK_PERF_FLT_LIMIT_LO, HK_PERF_FLT_LIMIT_HI,
        HK_PERF_HIST_CFG:
        grp_mapped = 1'b1;
        default: grp_mapped = (off >= HK_PERF_CNT_BASE) && (off[7:2] < CNT_WORD_END);
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Request-cycle decode (cycle T).
  // ---------------------------------------------------------------------------------------
  wire prg_in_grp = (rb_addr_i[15:12] == HK_PERF_GRP_BASE[15:12]);
  wire prg_in_glb = (rb_addr_i[15:8] == HK_PERF_GLB_BASE[15:8]);
  wire prg_in = prg_in_grp || prg_in_glb;
  wire [3:0] prg_grp = rb_addr_i[11:8];
  wire [7:0] prg_off = rb_addr_i[7:0];
  wire prg_grp_ok = prg_in_grp && GRP_MASK[prg_grp];
  wire prg_wr = rb_req_i && rb_write_i;
  wire prg_glb_wr = prg_wr && prg_in_glb;
  wire prg_cnt_off = (prg_off >= HK_PERF_CNT_BASE) && (prg_off[7:2] < CNT_WORD_END);

  genvar gg;
  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_wr
      assign grp_wr_o[gg] = prg_wr && prg_in_grp && (prg_grp == gg);
    end
  endgenerate
  assign wr_off_o  = prg_off;
  assign wr_data_o = rb_wdata_i;
  assign wr_strb_o = rb_strb_i;

  // Global control.
  reg [HK_PERF_CTRL_W-1:0] prg_ctrl_q;
  reg [HK_PERF_CTRL_W-1:0] prg_ctrl_d;
  reg prg_ovf_frozen_q;
  reg prg_ovf_frozen_d;
  reg prg_el_flag_q;
  reg prg_el_flag_d;
  reg prg_el_new_q;
  reg [31:0] prg_snap_time_q;
  wire prg_el_ovf;
  wire [31:0] prg_ctrl_new = merge32(
      {{(32 - HK_PERF_CTRL_W) {1'b0}}, prg_ctrl_q}, rb_wdata_i, rb_strb_i
  );
  (* unused *)
  wire [31:0] prg_ctrl_new_unused = prg_ctrl_new;  // bits above the fields
  wire prg_cmd_wr = prg_glb_wr && (prg_off == HK_PERF_CMD) && rb_strb_i[0];
  wire prg_cmd_snap = prg_cmd_wr && rb_wdata_i[HK_PERF_CMD_SNAPSHOT];
  wire prg_cmd_clr = prg_cmd_wr && rb_wdata_i[HK_PERF_CMD_CLEAR];
  wire prg_st_w1c = prg_glb_wr && (prg_off == HK_PERF_STATUS) && rb_strb_i[0];
  reg prg_el_evt_q;  // ELAPSED overflowed (registered, as ovf_evt_i)
  wire prg_hw_freeze = prg_ctrl_q[HK_PERF_CTRL_FREEZE_ON_OVF] && ((|ovf_evt_i) || prg_el_evt_q);
  wire prg_clr_s3;  // CLEAR at stage 3

  always @(*) begin : p_ctrl_next
    prg_ctrl_d = prg_ctrl_q;
    if (prg_glb_wr && (prg_off == HK_PERF_CTRL)) begin
      prg_ctrl_d = prg_ctrl_new[HK_PERF_CTRL_W-1:0];
    end
    if (prg_hw_freeze) begin
      prg_ctrl_d[HK_PERF_CTRL_FREEZE] = 1'b1;
    end
  end

  always @(*) begin : p_status_next
    prg_ovf_frozen_d = prg_ovf_frozen_q;
    prg_el_flag_d    = prg_el_flag_q;
    if (prg_st_w1c && rb_wdata_i[HK_PERF_STATUS_OVF_FROZEN]) begin
      prg_ovf_frozen_d = 1'b0;
    end
    if (prg_st_w1c && rb_wdata_i[HK_PERF_STATUS_ELAPSED_OVF]) begin
      prg_el_flag_d = 1'b0;
    end
    if (prg_clr_s3) begin
      prg_ovf_frozen_d = 1'b0;
      prg_el_flag_d    = 1'b0;
    end
    if (prg_hw_freeze) begin
      prg_ovf_frozen_d = 1'b1;
    end
    if (prg_el_ovf) begin
      prg_el_flag_d = 1'b1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      prg_ctrl_q       <= {HK_PERF_CTRL_W{1'b0}};
      prg_ovf_frozen_q <= 1'b0;
      prg_el_flag_q    <= 1'b0;
      prg_el_new_q     <= 1'b0;
      prg_el_evt_q     <= 1'b0;
    end else begin
      prg_ctrl_q       <= prg_ctrl_d;
      prg_ovf_frozen_q <= prg_ovf_frozen_d;
      prg_el_flag_q    <= prg_el_flag_d;
      prg_el_new_q     <= prg_el_ovf && !prg_el_flag_q;
      prg_el_evt_q     <= prg_el_ovf;
    end
  end

  // Time base at the snapshot request: reset to 0 like the snapshot copies.
  always @(posedge clk_i or negedge rst_ni) begin : p_snap_time
    if (!rst_ni) begin
      prg_snap_time_q <= 32'd0;
    end else if (prg_cmd_snap) begin
      prg_snap_time_q <= time_i;
    end
  end

  // Threshold trigger registers: control state, reset 0; writes merge the strobed bytes.
  reg [31:0] prg_thr_sel_q;
  reg [31:0] prg_thr_val_q;
  reg prg_thr_hit_q;
  wire prg_thr_sel_wr = prg_glb_wr && (prg_off == HK_PERF_THR_SEL);
  wire prg_thr_val_wr = prg_glb_wr && (prg_off == HK_PERF_THR_VAL);
  wire        prg_thr_hit_clr = prg_glb_wr && (prg_off == HK_PERF_THR_STATUS) && rb_strb_i[0] &&
      rb_wdata_i[HK_PERF_THR_HIT];
  wire [31:0] prg_thr_sel_new = merge32(prg_thr_sel_q, rb_wdata_i, rb_strb_i) & HK_PERF_TS_MASK;
  wire [31:0] prg_thr_val_new = merge32(prg_thr_val_q, rb_wdata_i, rb_strb_i);
  // HIT: the trigger's pulse wins over a clear of the same cycle.
  wire prg_thr_hit_d = thr_trig_i || (prg_thr_hit_q && !prg_thr_hit_clr);

  always @(posedge clk_i or negedge rst_ni) begin : p_thr_regs
    if (!rst_ni) begin
      prg_thr_sel_q <= 32'd0;
      prg_thr_val_q <= 32'd0;
      prg_thr_hit_q <= 1'b0;
    end else begin
      if (prg_thr_sel_wr) begin
        prg_thr_sel_q <= prg_thr_sel_new;
      end
      if (prg_thr_val_wr) begin
        prg_thr_val_q <= prg_thr_val_new;
      end
      prg_thr_hit_q <= prg_thr_hit_d;
    end
  end

  assign thr_en_o      = prg_thr_sel_q[HK_PERF_TS_EN];
  assign thr_grp_o     = prg_thr_sel_q[HK_PERF_TS_GRP_LSB+:HK_PERF_TS_GRP_W];
  assign thr_cnt_o     = prg_thr_sel_q[HK_PERF_TS_CNT_LSB+:HK_PERF_TS_CNT_W];
  assign thr_val_o     = prg_thr_val_q;
  assign thr_rearm_o   = prg_thr_sel_wr || prg_thr_val_wr;
  assign thr_sel_wr_o  = prg_thr_sel_wr;
  assign thr_sel_grp_o = prg_thr_sel_new[HK_PERF_TS_GRP_LSB+:HK_PERF_TS_GRP_W];
  assign thr_sel_cnt_o = prg_thr_sel_new[HK_PERF_TS_CNT_LSB+:HK_PERF_TS_CNT_W];

  assign counting_o    = prg_ctrl_q[HK_PERF_CTRL_RUN] && !prg_ctrl_q[HK_PERF_CTRL_FREEZE];
  assign sat_o         = prg_ctrl_q[HK_PERF_CTRL_SAT];

  // ---------------------------------------------------------------------------------------
  // Command and load pipeline: three stages, beside the events of cycle T.
  // ---------------------------------------------------------------------------------------
  localparam integer CMD_W = 2;
  localparam integer LD_W = 1 + 4 + 5 + 32 + 4;  // {valid, group, index, data, strobes}
  reg  [CMD_W-1:0] prg_cmd_q                                                          [0:2];
  reg              prg_ld_v_q                                                         [0:2];
  reg  [ LD_W-2:0] prg_ld_q                                                           [0:2];
  wire             prg_ld_grp = prg_wr && prg_grp_ok && prg_cnt_off;
  wire             prg_ld_el = prg_glb_wr && (prg_off == HK_PERF_ELAPSED);
  wire [      5:0] prg_cnt_word = prg_off[7:2] - 6'd16;  // counter index of 0x40 + 4k
  wire [      4:0] prg_ld_idx = prg_ld_el ? IDX_ELAPSED : prg_cnt_word[4:0];
  (* unused *)
  wire             prg_unused_cnt_word = prg_cnt_word[5];  // indices below 32
  // Counting state of the events at each stage, for ELAPSED.
  reg              prg_cnt_s1_q;
  reg              prg_cnt_s2_q;

  always @(posedge clk_i or negedge rst_ni) begin : p_cmd_pipe
    if (!rst_ni) begin
      prg_cmd_q[0]  <= {CMD_W{1'b0}};
      prg_cmd_q[1]  <= {CMD_W{1'b0}};
      prg_cmd_q[2]  <= {CMD_W{1'b0}};
      prg_ld_v_q[0] <= 1'b0;
      prg_ld_v_q[1] <= 1'b0;
      prg_ld_v_q[2] <= 1'b0;
      prg_cnt_s1_q  <= 1'b0;
      prg_cnt_s2_q  <= 1'b0;
    end else begin
      prg_cmd_q[0]  <= {prg_cmd_clr, prg_cmd_snap};
      prg_cmd_q[1]  <= prg_cmd_q[0];
      prg_cmd_q[2]  <= prg_cmd_q[1];
      prg_ld_v_q[0] <= prg_ld_grp || prg_ld_el;
      prg_ld_v_q[1] <= prg_ld_v_q[0];
      prg_ld_v_q[2] <= prg_ld_v_q[1];
      prg_cnt_s1_q  <= counting_o;
      prg_cnt_s2_q  <= prg_cnt_s1_q;
    end
  end

  // Load payload: datapath, moved with its valid bit.
  always @(posedge clk_i) begin : p_ld_pipe
    if (prg_ld_grp || prg_ld_el) begin
      prg_ld_q[0] <= {prg_grp, prg_ld_idx, rb_wdata_i, rb_strb_i};
    end
    if (prg_ld_v_q[0]) begin
      prg_ld_q[1] <= prg_ld_q[0];
    end
    if (prg_ld_v_q[1]) begin
      prg_ld_q[2] <= prg_ld_q[1];
    end
  end

  wire [3:0] prg_ld_grp_s3 = prg_ld_q[2][LD_W-2-:4];
  wire [4:0] prg_ld_idx_s3 = prg_ld_q[2][36+:5];
  wire       prg_ld_el_s3 = prg_ld_v_q[2] && (prg_ld_idx_s3 == IDX_ELAPSED);

  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_load
      assign grp_load_o[gg] = prg_ld_v_q[2] && !prg_ld_el_s3 && (prg_ld_grp_s3 == gg);
    end
  endgenerate
  assign snap_o      = prg_cmd_q[2][HK_PERF_CMD_SNAPSHOT];
  assign clr_o       = prg_cmd_q[2][HK_PERF_CMD_CLEAR];
  assign prg_clr_s3  = clr_o;
  assign load_idx_o  = prg_ld_idx_s3;
  assign load_data_o = prg_ld_q[2][4+:32];
  assign load_strb_o = prg_ld_q[2][0+:4];

  // Stages 2 and 3 for the counter RAM: its flush holds for a command or a load.
  wire [4:0] prg_ld_idx_s2 = prg_ld_q[1][36+:5];
  assign op_s2_o     = prg_ld_v_q[1] || (|prg_cmd_q[1]);
  assign ld_s2_o     = prg_ld_v_q[1] && (prg_ld_idx_s2 != IDX_ELAPSED);
  assign ld_grp_s2_o = prg_ld_q[1][LD_W-2-:4];
  assign ld_idx_s2_o = prg_ld_idx_s2;
  assign op_s3_o     = prg_ld_v_q[2] || (|prg_cmd_q[2]);
  assign ld_s3_o     = prg_ld_v_q[2] && !prg_ld_el_s3;
  assign ld_grp_s3_o = prg_ld_grp_s3;

  // ELAPSED: counted cycles, at stage 3 like the group counters.
  wire [31:0] prg_el_snap;
  (* unused *)
  wire [31:0] prg_el_unused_live;  // ELAPSED is no threshold source

  hk_perf_cnt #(
      .W    (HK_PERF_CNT_W),
      .INC_W(1)
  ) u_elapsed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_i      (prg_cnt_s2_q),
      .clr_i      (clr_o),
      .load_i     (prg_ld_el_s3),
      .load_data_i(load_data_o),
      .load_strb_i(load_strb_o),
      .sat_i      (sat_o),
      .snap_i     (snap_o),
      .snap_o     (prg_el_snap),
      .cnt_o      (prg_el_unused_live),
      .ovf_o      (prg_el_ovf)
  );

  // ---------------------------------------------------------------------------------------
  // Read and acknowledge pipeline.
  // ---------------------------------------------------------------------------------------
  reg         prg_a_v_q;  // request of cycle T, registered (T+1)
  reg         prg_a_wr_q;
  reg  [15:0] prg_a_addr_q;
  reg         prg_b_v_q;  // T+2
  reg         prg_b_err_q;
  reg  [31:0] prg_b_glb_q;
  reg         prg_ack_q;  // T+3
  reg         prg_err_q;
  reg  [31:0] prg_rdata_q;
  reg  [31:0] prg_glb_rd;
  reg         prg_a_mapped;
  reg  [31:0] prg_grp_or;
  wire        prg_a_in_grp = (prg_a_addr_q[15:12] == HK_PERF_GRP_BASE[15:12]);
  wire [ 3:0] prg_a_grp = prg_a_addr_q[11:8];
  wire [ 7:0] prg_a_off = prg_a_addr_q[7:0];

  always @(posedge clk_i or negedge rst_ni) begin : p_a_ctrl
    if (!rst_ni) begin
      prg_a_v_q <= 1'b0;
    end else begin
      prg_a_v_q <= rb_req_i && prg_in;
    end
  end

  // Request fields: datapath, loaded with the request.
  always @(posedge clk_i) begin : p_a_fields
    if (rb_req_i) begin
      prg_a_wr_q   <= rb_write_i;
      prg_a_addr_q <= rb_addr_i;
    end
  end

  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_rd
      assign grp_rd_o[gg] = prg_a_v_q && !prg_a_wr_q && prg_a_in_grp && (prg_a_grp == gg);
    end
  endgenerate
  assign rd_off_o = prg_a_off;

  always @(*) begin : p_glb_rd
    prg_glb_rd = 32'd0;
    case (prg_a_off)
      HK_PERF_CTRL: prg_glb_rd = {{(32 - HK_PERF_CTRL_W) {1'b0}}, prg_ctrl_q};
      HK_PERF_STATUS: prg_glb_rd = {29'd0, prg_el_flag_q, prg_ovf_frozen_q, counting_o};
      HK_PERF_OVF: prg_glb_rd = {{(32 - GROUPS) {1'b0}}, ovf_any_i};
      HK_PERF_INFO: prg_glb_rd = {8'd0, HK_PERF_CNT_W[7:0], HK_PERF_BINS[7:0], GROUPS_U};
      HK_PERF_ELAPSED: prg_glb_rd = prg_el_snap;
      HK_PERF_SNAP_TIME: prg_glb_rd = prg_snap_time_q;
      HK_PERF_THR_SEL: prg_glb_rd = prg_thr_sel_q;
      HK_PERF_THR_VAL: prg_glb_rd = prg_thr_val_q;
      HK_PERF_THR_STATUS: prg_glb_rd = {31'd0, prg_thr_hit_q};
      default: prg_glb_rd = 32'd0;
    endcase
  end

  wire prg_a_grp_mapped = grp_mapped(prg_a_off);

  always @(*) begin : p_mapped
    if (prg_a_in_grp) begin
      prg_a_mapped = GRP_MASK[prg_a_grp] && prg_a_grp_mapped;
    end else begin
      prg_a_mapped = ((prg_a_off <= HK_PERF_SNAP_TIME) || ((prg_a_off >= HK_PERF_THR_SEL) &&
          (prg_a_off <= HK_PERF_THR_STATUS))) && (prg_a_off[1:0] == 2'b00);
    end
  end

  always @(*) begin : p_grp_or
    integer g;
    prg_grp_or = 32'd0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      prg_grp_or = prg_grp_or | grp_rdata_i[g*32+:32];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_b_regs
    if (!rst_ni) begin
      prg_b_v_q   <= 1'b0;
      prg_b_err_q <= 1'b0;
      prg_b_glb_q <= 32'd0;
      prg_ack_q   <= 1'b0;
      prg_err_q   <= 1'b0;
      prg_rdata_q <= 32'd0;
    end else begin
      prg_b_v_q <= prg_a_v_q;
      prg_b_err_q <= prg_a_v_q && !prg_a_mapped;
      prg_b_glb_q <= (prg_a_v_q && !prg_a_wr_q && !prg_a_in_grp && prg_a_mapped) ?
          prg_glb_rd : 32'd0;
      prg_ack_q <= prg_b_v_q;
      prg_err_q <= prg_b_v_q && prg_b_err_q;
      prg_rdata_q <= (prg_b_v_q && !prg_b_err_q) ? (prg_grp_or | prg_b_glb_q) : 32'd0;
    end
  end

  assign rb_ack_o   = prg_ack_q;
  assign rb_err_o   = prg_err_q;
  assign rb_rdata_o = prg_rdata_q;

  // Interrupt: one pulse per cycle in which a flag of the monitor rose.
  reg prg_irq_q;

  always @(posedge clk_i or negedge rst_ni) begin : p_irq
    if (!rst_ni) begin
      prg_irq_q <= 1'b0;
    end else begin
      prg_irq_q <= (|ovf_new_i) || prg_el_new_q;
    end
  end

  assign irq_o = prg_irq_q;

endmodule

`default_nettype wire
