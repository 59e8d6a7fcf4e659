// hk_perf_regs: register block of the performance monitor on the register bus (0x2000 -
// 0x30FF, doc/units/perf.rst, "Registers"): request decode, the global control and status
// registers, ELAPSED, the clear and load pipeline, the counter accesses of the counter RAM,
// read-data collection with the derived CYC_IDLE, the interrupt and the threshold trigger.
// Function: configuration and control writes take effect at the end of the request cycle T;
// the clear and the counter loads reach the counters in T+2, the update cycle of the events
// of T. A counter access requests its RAM word in T (steal_next_o), the store reads it in T+1
// (steal_o) and returns its values in T+2. Every read samples in T+2 (groups' rd_data, the
// store's values, the registers here), CYC_IDLE = ELAPSED - CYC_ARB - CYC_XFER is formed in
// T+3, and rb_ack_o, rb_rdata_o, rb_err_o are registers, high in T+4.
// Latency: acknowledge 4 cycles after rb_req_i. Handshakes: rb_req_i one-cycle pulse, one
// rb_ack_o pulse per request in the range; rb_rdata_o is 0 outside the acknowledge.
// Overflow: the groups' registered overflow events and ELAPSED's are ORed into a register;
// with FREEZE_ON_OVF it sets FREEZE at the end of the next cycle; irq_o pulses one cycle after
// a flag of the monitor rose; trig_o one cycle after the watched counter's registered overflow.
// Parameters: GROUPS 1..16; BIND 1..8; LO_W as hk_perf_store.
`default_nettype none

module hk_perf_regs #(
    parameter integer GROUPS = 4,
    parameter integer BIND   = 1,
    parameter integer LO_W   = 8
) (
    input  wire                 clk_i,         // fabric clock
    input  wire                 rst_ni,        // asynchronous reset, active low
    // Register bus
    input  wire                 rb_req_i,      // request pulse
    input  wire                 rb_write_i,    // write (1) or read (0)
    input  wire [         15:0] rb_addr_i,     // byte address
    input  wire [         31:0] rb_wdata_i,    // write data
    input  wire [          3:0] rb_strb_i,     // write strobes (rb_prot is not checked)
    output wire                 rb_ack_o,      // acknowledge pulse
    output wire [         31:0] rb_rdata_o,    // read data with the acknowledge, else 0
    output wire                 rb_err_o,      // PSLVERR with the acknowledge
    // Groups: configuration write, in the request cycle
    output wire [   GROUPS-1:0] grp_wr_o,      // write to group g
    output wire [          7:0] wr_off_o,      // offset in the group
    output wire [         31:0] wr_data_o,     // data
    output wire [          3:0] wr_strb_o,     // strobes
    // Groups: read, in the sampling cycle T+2
    output wire [   GROUPS-1:0] grp_rd_o,      // read of group g
    output wire [          7:0] rd_off_o,      // offset in the group
    input  wire [GROUPS*32-1:0] grp_rdata_i,   // group read data
    // Groups: clear and load, in the update cycle T+2
    output wire                 clr_o,         // clear
    output wire [   GROUPS-1:0] grp_load_o,    // load a counter of group g
    output wire [          4:0] load_k_o,      // its index k
    output wire [         24:0] load_j_oh_o,   // its RAM slot, one-hot
    output wire [         31:0] load_data_o,   // value
    // Counter RAM (hk_perf_store)
    output wire                 steal_next_o,  // a counter access is requested (T)
    output wire                 steal_o,       // read its word (T+1)
    output wire [          3:0] steal_g_o,     // its group
    output wire [          2:0] steal_w_o,     // its word
    output wire                 st_load_o,     // load a lane in the commit (T+2)
    output wire [          1:0] st_lane_o,     // the lane
    output wire [  32-LO_W-1:0] st_hi_o,       // its upper bits
    input  wire [     4*32-1:0] cm_val_i,      // the word's values (T+2)
    // Global state
    output wire                 counting_o,    // RUN and not FREEZE
    output wire                 sat_o,         // counters saturate
    input  wire [   GROUPS-1:0] ovf_any_i,     // group flags set
    input  wire [   GROUPS-1:0] ovf_new_i,     // group flag rose (registered pulse)
    input  wire [   GROUPS-1:0] ovf_evt_i,     // group counter overflowed (registered)
    output wire                 irq_o,         // HK_IRQ_PERF pulse
    // Threshold trigger
    output wire [   GROUPS-1:0] thr_sel_o,     // the trigger watches group g
    output wire [          4:0] thr_cnt_o,     // PERF_THR_SEL.CNT
    input  wire [   GROUPS-1:0] thr_hit_i,     // group g: the watched counter overflowed
    output wire                 trig_o         // trigger pulse
);

  `include "hk_perf.vh"

  localparam [31:0] GROUPS_W = GROUPS;
  localparam [31:0] BIND_W = BIND;
  localparam [7:0] GROUPS_U = GROUPS_W[7:0];
  localparam [7:0] BIND_U = BIND_W[7:0];
  localparam [4:0] K_IDLE = HK_PERF_C_IDLE[4:0];
  localparam [16:0] GRP_MASK_W = (17'd1 << GROUPS) - 17'd1;
  localparam [15:0] GRP_MASK = GRP_MASK_W[15:0];  // bit g: group g exists
  localparam [7:0] CNT_END = HK_PERF_CNT_BASE + 8'd4 * HK_PERF_C_NUM[7:0];  // past the counters
  localparam integer HI_W = 32 - LO_W;

  generate
    if ((GROUPS < 1) || (GROUPS > 16) || (BIND < 1) || (BIND > 8)) begin : g_err_groups
      initial begin
        $display("ERROR: hk_perf_regs: GROUPS = %0d must be 1..16, BIND = %0d 1..8", GROUPS, BIND);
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

  // Counter index k has a RAM slot (hk_perf.vh); its slot j.
  function ram_k;
    input [4:0] k;
    begin
      ram_k = ((k >= 5'd1) && (k <= 5'd3)) || ((k >= 5'd5) && (k <= 5'd16)) ||
          ((k >= 5'd20) && (k <= 5'd29));
    end
  endfunction

  function [4:0] slot_j;
    input [4:0] k;
    begin
      if (k <= 5'd3) begin
        slot_j = (k == 5'd0) ? 5'd0 : (k - 5'd1);  // CYC_IDLE reads the word of CYC_ARB
      end else if (k <= 5'd16) begin
        slot_j = k - 5'd2;
      end else begin
        slot_j = k - 5'd5;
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
        default: grp_mapped = (off >= HK_PERF_CNT_BASE) && (off < CNT_END) && (off[1:0] == 2'd0);
      endcase
    end
  endfunction

  function glb_mapped;
    input [7:0] off;
    begin
      case (off)
        HK_PERF_CTRL, HK_PERF_CMD, HK_PERF_STATUS, HK_PERF_OVF, HK_PERF_INFO, HK_PERF_ELAPSED,
        HK_PERF_THR_SEL, HK_PERF_THR_STATUS:
        glb_mapped = 1'b1;
        default: glb_mapped = 1'b0;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Request-cycle decode (cycle T).
  // ---------------------------------------------------------------------------------------
  wire prg_in_grp = (rb_addr_i[15:12] == HK_PERF_GRP_BASE[15:12]);
  wire prg_in_glb = (rb_addr_i[15:8] == HK_PERF_GLB_BASE[15:8]);
  wire [3:0] prg_grp = rb_addr_i[11:8];
  wire [7:0] prg_off = rb_addr_i[7:0];
  wire prg_grp_ok = prg_in_grp && GRP_MASK[prg_grp];
  wire prg_wr = rb_req_i && rb_write_i;
  wire prg_glb_wr = prg_wr && prg_in_glb;
  wire prg_full = (rb_strb_i == 4'hF);
  wire prg_cnt_off = (prg_off >= HK_PERF_CNT_BASE) && (prg_off < CNT_END);
  wire [7:0] prg_cnt_rel = prg_off - HK_PERF_CNT_BASE;
  wire [4:0] prg_k = prg_cnt_rel[6:2];
  (* unused *)
  wire prg_unused_rel = ^{prg_cnt_rel[7], prg_cnt_rel[1:0]};
  wire prg_grp_cnt = rb_req_i && prg_grp_ok && prg_cnt_off;
  // Group counter loads (all strobes, not CYC_IDLE) and the accesses that need the RAM word.
  wire prg_ld = prg_grp_cnt && rb_write_i && prg_full && (prg_k != K_IDLE);
  wire prg_steal = prg_grp_cnt && (rb_write_i ? (prg_full && ram_k(
      prg_k
  )) : (ram_k(
      prg_k
  ) || (prg_k == K_IDLE)));
  wire prg_el_ld = prg_glb_wr && (prg_off == HK_PERF_ELAPSED) && prg_full;

  genvar gg;
  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_wr
      assign grp_wr_o[gg] = prg_wr && prg_in_grp && (prg_grp == gg);
    end
  endgenerate
  assign wr_off_o     = prg_off;
  assign wr_data_o    = rb_wdata_i;
  assign wr_strb_o    = rb_strb_i;
  assign steal_next_o = prg_steal;

  // ---------------------------------------------------------------------------------------
  // Global control and status.
  // ---------------------------------------------------------------------------------------
  reg [HK_PERF_CTRL_W-1:0] prg_ctrl_q;
  reg [HK_PERF_CTRL_W-1:0] prg_ctrl_d;
  reg prg_ovf_frozen_q;
  reg prg_ovf_frozen_d;
  reg prg_el_flag_q;
  reg prg_el_flag_d;
  reg prg_el_new_q;
  reg prg_el_evt_q;  // ELAPSED overflowed (registered, as ovf_evt_i)
  reg prg_ovf_or_q;  // some counter overflowed (one more register)
  wire prg_el_ovf;
  wire prg_clr_b;  // CLEAR in the update cycle
  wire [31:0] prg_ctrl_new = merge32(
      {{(32 - HK_PERF_CTRL_W) {1'b0}}, prg_ctrl_q}, rb_wdata_i, rb_strb_i
  );
  (* unused *)
  wire [31:0] prg_ctrl_new_unused = prg_ctrl_new;  // bits above the fields
  wire prg_cmd_clr = prg_glb_wr && (prg_off == HK_PERF_CMD) && rb_strb_i[0] &&
      rb_wdata_i[HK_PERF_CMD_CLEAR];
  wire prg_st_w1c = prg_glb_wr && (prg_off == HK_PERF_STATUS) && rb_strb_i[0];
  wire prg_hw_freeze = prg_ctrl_q[HK_PERF_CTRL_FREEZE_ON_OVF] && prg_ovf_or_q;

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
    if (prg_clr_b) begin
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
      prg_ovf_or_q     <= 1'b0;
    end else begin
      prg_ctrl_q       <= prg_ctrl_d;
      prg_ovf_frozen_q <= prg_ovf_frozen_d;
      prg_el_flag_q    <= prg_el_flag_d;
      prg_el_new_q     <= prg_el_ovf && !prg_el_flag_q;
      prg_el_evt_q     <= prg_el_ovf;
      prg_ovf_or_q     <= (|ovf_evt_i) || prg_el_evt_q;
    end
  end

  assign counting_o = prg_ctrl_q[HK_PERF_CTRL_RUN] && !prg_ctrl_q[HK_PERF_CTRL_FREEZE];
  assign sat_o      = prg_ctrl_q[HK_PERF_CTRL_SAT];

  // Threshold trigger: PERF_THR_SEL (control, reset 0), HIT (a pulse wins over a W1C), the
  // pulse register.
  reg [31:0] prg_thr_sel_q;
  reg prg_thr_hit_q;
  reg prg_trig_q;
  wire prg_thr_sel_wr = prg_glb_wr && (prg_off == HK_PERF_THR_SEL);
  wire prg_thr_hit_clr = prg_glb_wr && (prg_off == HK_PERF_THR_STATUS) && rb_strb_i[0] &&
      rb_wdata_i[HK_PERF_THR_HIT];
  wire [31:0] prg_thr_sel_new = merge32(prg_thr_sel_q, rb_wdata_i, rb_strb_i) & HK_PERF_TS_MASK;
  wire prg_trig_d = |thr_hit_i;
  wire [3:0] prg_thr_grp = prg_thr_sel_q[HK_PERF_TS_GRP_LSB+:HK_PERF_TS_GRP_W];

  always @(posedge clk_i or negedge rst_ni) begin : p_thr_regs
    if (!rst_ni) begin
      prg_thr_sel_q <= 32'd0;
      prg_thr_hit_q <= 1'b0;
      prg_trig_q    <= 1'b0;
    end else begin
      if (prg_thr_sel_wr) begin
        prg_thr_sel_q <= prg_thr_sel_new;
      end
      prg_thr_hit_q <= prg_trig_d || (prg_thr_hit_q && !prg_thr_hit_clr);
      prg_trig_q    <= prg_trig_d;
    end
  end

  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_thr
      assign thr_sel_o[gg] = prg_thr_sel_q[HK_PERF_TS_EN] && (prg_thr_grp == gg);
    end
  endgenerate
  assign thr_cnt_o = prg_thr_sel_q[HK_PERF_TS_CNT_LSB+:HK_PERF_TS_CNT_W];
  assign trig_o    = prg_trig_q;

  // ---------------------------------------------------------------------------------------
  // Access pipeline: A (T+1, the RAM read), B (T+2: loads, clear, sampling), C (T+3:
  // CYC_IDLE), acknowledge (T+4).
  // ---------------------------------------------------------------------------------------
  reg prg_a_v_q;
  reg prg_a_steal_q;
  reg prg_a_ld_q;
  reg prg_a_el_ld_q;
  reg prg_a_clr_q;
  reg prg_a_wr_q;
  reg [15:0] prg_a_addr_q;
  reg [31:0] prg_a_wdata_q;
  reg prg_b_v_q;
  reg prg_b_ld_q;
  reg prg_b_el_ld_q;
  reg prg_b_clr_q;
  reg prg_b_wr_q;
  reg prg_b_err_q;
  reg [15:0] prg_b_addr_q;
  reg [31:0] prg_b_wdata_q;
  wire prg_a_in_grp = (prg_a_addr_q[15:12] == HK_PERF_GRP_BASE[15:12]);
  wire [3:0] prg_a_grp = prg_a_addr_q[11:8];
  wire [7:0] prg_a_off = prg_a_addr_q[7:0];
  wire [7:0] prg_a_rel = prg_a_off - HK_PERF_CNT_BASE;
  wire [4:0] prg_a_j = slot_j(prg_a_rel[6:2]);
  (* unused *)
  wire prg_unused_a_rel = ^{prg_a_rel[7], prg_a_rel[1:0], prg_a_j[1:0]};
  wire prg_a_mapped = prg_a_in_grp ? (GRP_MASK[prg_a_grp] && grp_mapped(
      prg_a_off
  )) : glb_mapped(
      prg_a_off
  );
  wire prg_b_in_grp = (prg_b_addr_q[15:12] == HK_PERF_GRP_BASE[15:12]);
  wire [3:0] prg_b_grp = prg_b_addr_q[11:8];
  wire [7:0] prg_b_off = prg_b_addr_q[7:0];
  wire [7:0] prg_b_rel = prg_b_off - HK_PERF_CNT_BASE;
  wire [4:0] prg_b_k = prg_b_rel[6:2];
  wire [4:0] prg_b_j = slot_j(prg_b_k);
  (* unused *)
  wire prg_unused_b_rel = ^{prg_b_rel[7], prg_b_rel[1:0], prg_b_j[4:2]};
  wire prg_b_cnt = prg_b_in_grp && (prg_b_off >= HK_PERF_CNT_BASE) && (prg_b_off < CNT_END);
  wire prg_b_ram = prg_b_cnt && ram_k(prg_b_k);
  wire prg_b_idle = prg_b_cnt && (prg_b_k == K_IDLE);

  always @(posedge clk_i or negedge rst_ni) begin : p_pipe_ctrl
    if (!rst_ni) begin
      prg_a_v_q     <= 1'b0;
      prg_a_steal_q <= 1'b0;
      prg_a_ld_q    <= 1'b0;
      prg_a_el_ld_q <= 1'b0;
      prg_a_clr_q   <= 1'b0;
      prg_b_v_q     <= 1'b0;
      prg_b_ld_q    <= 1'b0;
      prg_b_el_ld_q <= 1'b0;
      prg_b_clr_q   <= 1'b0;
      prg_b_err_q   <= 1'b0;
    end else begin
      prg_a_v_q     <= rb_req_i && (prg_in_grp || prg_in_glb);
      prg_a_steal_q <= prg_steal;
      prg_a_ld_q    <= prg_ld;
      prg_a_el_ld_q <= prg_el_ld;
      prg_a_clr_q   <= prg_cmd_clr;
      prg_b_v_q     <= prg_a_v_q;
      prg_b_ld_q    <= prg_a_ld_q;
      prg_b_el_ld_q <= prg_a_el_ld_q;
      prg_b_clr_q   <= prg_a_clr_q;
      prg_b_err_q   <= prg_a_v_q && !prg_a_mapped;
    end
  end

  // Request fields: datapath, moved with the request.
  always @(posedge clk_i) begin : p_pipe_data
    if (rb_req_i) begin
      prg_a_wr_q    <= rb_write_i;
      prg_a_addr_q  <= rb_addr_i;
      prg_a_wdata_q <= rb_wdata_i;
    end
    if (prg_a_v_q) begin
      prg_b_wr_q    <= prg_a_wr_q;
      prg_b_addr_q  <= prg_a_addr_q;
      prg_b_wdata_q <= prg_a_wdata_q;
    end
  end

  assign steal_o   = prg_a_steal_q;
  assign steal_g_o = prg_a_grp;
  assign steal_w_o = prg_a_j[4:2];

  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_b
      assign grp_load_o[gg] = prg_b_ld_q && (prg_b_grp == gg);
      assign grp_rd_o[gg]   = prg_b_v_q && !prg_b_wr_q && prg_b_in_grp && (prg_b_grp == gg);
    end
  endgenerate
  assign rd_off_o  = prg_b_off;
  assign clr_o     = prg_b_clr_q;
  assign prg_clr_b = prg_b_clr_q;
  assign load_k_o  = prg_b_k;

  // The RAM slot of the loaded counter, decoded once for all groups.
  reg [24:0] prg_b_j_oh;

  always @(*) begin : p_j_oh
    integer j;
    for (j = 0; j < 25; j = j + 1) begin
      prg_b_j_oh[j] = prg_b_ram && (prg_b_j == j[4:0]);
    end
  end

  assign load_j_oh_o = prg_b_j_oh;
  assign load_data_o = prg_b_wdata_q;
  assign st_load_o   = prg_b_ld_q && prg_b_ram;
  assign st_lane_o   = prg_b_j[1:0];
  assign st_hi_o     = prg_b_wdata_q[31:LO_W];

  // ELAPSED: counted cycles, in the update cycle like the group counters.
  reg         prg_el_inc_q;
  wire [31:0] prg_el_cnt;

  always @(posedge clk_i or negedge rst_ni) begin : p_el_inc
    if (!rst_ni) begin
      prg_el_inc_q <= 1'b0;
    end else begin
      prg_el_inc_q <= counting_o;
    end
  end

  hk_perf_acc #(
      .W    (HK_PERF_CNT_W),
      .INC_W(1)
  ) u_elapsed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_i      (prg_el_inc_q),
      .clr_i      (prg_clr_b),
      .load_i     (prg_b_el_ld_q),
      .load_data_i(prg_b_wdata_q),
      .sat_i      (sat_o),
      .cnt_o      (prg_el_cnt),
      .ovf_o      (prg_el_ovf)
  );

  // Sampling (T+2): the global registers, the groups' data, the store's lane.
  reg [31:0] prg_glb_rd;
  reg [31:0] prg_grp_or;

  always @(*) begin : p_glb_rd
    case (prg_b_off)
      HK_PERF_CTRL: prg_glb_rd = {{(32 - HK_PERF_CTRL_W) {1'b0}}, prg_ctrl_q};
      HK_PERF_STATUS: prg_glb_rd = {29'd0, prg_el_flag_q, prg_ovf_frozen_q, counting_o};
      HK_PERF_OVF: prg_glb_rd = {{(32 - GROUPS) {1'b0}}, ovf_any_i};
      HK_PERF_INFO: prg_glb_rd = {BIND_U, HK_PERF_CNT_W[7:0], HK_PERF_BINS[7:0], GROUPS_U};
      HK_PERF_ELAPSED: prg_glb_rd = prg_el_cnt;
      HK_PERF_THR_SEL: prg_glb_rd = prg_thr_sel_q;
      HK_PERF_THR_STATUS: prg_glb_rd = {31'd0, prg_thr_hit_q};
      default: prg_glb_rd = 32'd0;
    endcase
  end

  always @(*) begin : p_grp_or
    integer g;
    prg_grp_or = 32'd0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      prg_grp_or = prg_grp_or | grp_rdata_i[g*32+:32];
    end
  end

  wire [31:0] prg_b_lane = cm_val_i[{prg_b_j[1:0], 5'd0}+:32];
  reg  [31:0] prg_b_val;

  always @(*) begin : p_b_val
    if (prg_b_in_grp) begin
      prg_b_val = prg_b_ram ? prg_b_lane : prg_grp_or;
    end else begin
      prg_b_val = prg_glb_rd;
    end
  end

  reg         prg_c_v_q;
  reg         prg_c_err_q;
  reg         prg_c_idle_q;
  reg  [31:0] prg_c_val_q;
  reg  [31:0] prg_c_arb_q;
  reg  [31:0] prg_c_xfer_q;
  reg  [31:0] prg_c_el_q;
  reg         prg_ack_q;
  reg         prg_err_q;
  reg  [31:0] prg_rdata_q;
  wire        prg_b_rd = prg_b_v_q && !prg_b_wr_q && !prg_b_err_q;

  always @(posedge clk_i or negedge rst_ni) begin : p_c_ctrl
    if (!rst_ni) begin
      prg_c_v_q    <= 1'b0;
      prg_c_err_q  <= 1'b0;
      prg_c_idle_q <= 1'b0;
      prg_ack_q    <= 1'b0;
      prg_err_q    <= 1'b0;
      prg_rdata_q  <= 32'd0;
    end else begin
      prg_c_v_q <= prg_b_v_q;
      prg_c_err_q <= prg_b_v_q && prg_b_err_q;
      prg_c_idle_q <= prg_b_rd && prg_b_idle;
      prg_ack_q <= prg_c_v_q;
      prg_err_q <= prg_c_err_q;
      prg_rdata_q  <= !prg_c_v_q ? 32'd0 : prg_c_idle_q ?
          (prg_c_el_q - prg_c_arb_q - prg_c_xfer_q) : prg_c_val_q;
    end
  end

  // Read data: datapath, loaded with a read (0 for writes and errors).
  always @(posedge clk_i) begin : p_c_data
    if (prg_b_v_q) begin
      prg_c_val_q <= prg_b_rd ? prg_b_val : 32'd0;
    end
    if (prg_b_rd && prg_b_idle) begin
      prg_c_arb_q  <= cm_val_i[0+:32];
      prg_c_xfer_q <= cm_val_i[32+:32];
      prg_c_el_q   <= prg_el_cnt;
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
