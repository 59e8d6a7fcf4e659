// hk_perf_thr: counter threshold trigger of the performance monitor (doc/units/perf.rst,
// "Counter threshold trigger"): group select, unsigned compare and the upward-crossing pulse.
// Function: stage A is in the groups (hk_perf_grp: the live counter cnt_i of each group, or
// its low bits and flags, registered while en_i; hk_perf_store: the RAM live bits); stage B
// registers group grp_i's value; stage C compares it with thr_i (>=) and pulses trig_o where
// the compare is true and the previous one was false. The
// selection names a counter only for grp_i < GROUPS and cnt_i 0 .. 29 other than 18 and 19;
// data selected before a rearm_i (a write to PERF_THR_SEL or PERF_THR_VAL) is not compared and
// counts as "below", so a counter already at or above thr_i pulses once after the write.
// Latency: trig_o is a register, high 3 cycles after the cycle in which the selected live
// counter holds the crossing value (A in the next cycle, B one later, C registers trig_o).
// Handshakes: none; trig_o is a one-cycle pulse per crossing.
// Timing: stage B a 16:1 mux tree and a 22-bit increment; stage C one 32-bit compare.
// Parameters: GROUPS 1..16.
`default_nettype none

module hk_perf_thr #(
    parameter integer GROUPS = 4
) (
    input  wire                 clk_i,      // fabric clock
    input  wire                 rst_ni,     // asynchronous reset, active low
    // PERF_THR_SEL and PERF_THR_VAL fields (registers of hk_perf_regs)
    input  wire                 en_i,       // EN: the trigger is armed
    input  wire [          3:0] grp_i,      // GRP: group
    input  wire [          4:0] cnt_i,      // CNT: counter index in the group
    input  wire [         31:0] thr_i,      // the threshold
    input  wire                 rearm_i,    // a write to PERF_THR_SEL or PERF_THR_VAL (pulse)
    // Stage A: the groups' registered selects
    output wire                 grp_en_o,   // load the groups' select registers
    input  wire [GROUPS*32-1:0] grp_val_i,  // group g's TXN_BEATS or LAT_SUM_LO at g*32
    input  wire [GROUPS*10-1:0] grp_lo_i,   // group g's RAM-backed counter: low bits
    input  wire [   GROUPS-1:0] grp_cp_i,   // its pending carry
    input  wire [   GROUPS-1:0] grp_z_i,    // its RAM word reads as zero
    input  wire [   GROUPS-1:0] grp_sat_i,  // it is saturated
    input  wire [         21:0] hi_i,       // the selected slot's RAM live bits (hk_perf_store)
    // Trigger
    output wire                 trig_o      // upward crossing (one-cycle pulse)
);

  `include "hk_perf.vh"

  localparam integer NGRP = 16;  // groups the 4-bit GRP field names
  localparam [4:0] GROUPS_U = GROUPS[4:0];

  generate
    if ((GROUPS < 1) || (GROUPS > NGRP)) begin : g_err_groups
      initial begin
        $display("ERROR: hk_perf_thr: GROUPS = %0d must be 1..16", GROUPS);
        $finish;
      end
    end
  endgenerate

  // The selection names a counter.
  wire pth_cnt_ok = (cnt_i < HK_PERF_C_NUM[4:0]) && (cnt_i != HK_PERF_C_LAT_SUM_HI[4:0]) &&
      (cnt_i != HK_PERF_C_LAT_MINMAX[4:0]);
  wire pth_grp_ok = ({1'b0, grp_i} < GROUPS_U);
  wire pth_sel_ok = en_i && pth_cnt_ok && pth_grp_ok;

  // Group values padded to the 16 groups of the field: {sat, z, cp, lo, value}.
  localparam integer GV_W = 32 + 10 + 3;
  wire [GROUPS*GV_W-1:0] pth_grp_all;
  wire [  NGRP*GV_W-1:0] pth_grp_val;

  genvar gg;
  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_val
      assign pth_grp_all[gg*GV_W+:GV_W] = {
        grp_sat_i[gg], grp_z_i[gg], grp_cp_i[gg], grp_lo_i[gg*10+:10], grp_val_i[gg*32+:32]
      };
    end
    if (GROUPS < NGRP) begin : g_pad
      assign pth_grp_val = {{((NGRP - GROUPS) * GV_W) {1'b0}}, pth_grp_all};
    end else begin : g_full
      assign pth_grp_val = pth_grp_all;
    end
  endgenerate

  // Control state: the valid bits of stages A and B, the previous compare, the pulse.
  reg pth_a_v_q;
  reg pth_b_v_q;
  reg pth_prev_q;
  reg pth_trig_q;
  // Datapath: stage A's group index, stage B's value.
  reg [3:0] pth_a_grp_q;
  reg pth_a_ram_q;  // the selected counter is RAM-backed
  reg [31:0] pth_b_val_q;

  wire pth_ge = pth_b_v_q && (pth_b_val_q >= thr_i);
  wire pth_prev_d = pth_ge && !rearm_i;
  wire pth_trig_d = en_i && pth_ge && !pth_prev_q && !rearm_i;

  always @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      pth_a_v_q  <= 1'b0;
      pth_b_v_q  <= 1'b0;
      pth_prev_q <= 1'b0;
      pth_trig_q <= 1'b0;
    end else begin
      pth_a_v_q  <= pth_sel_ok && !rearm_i;
      pth_b_v_q  <= pth_a_v_q && !rearm_i;
      pth_prev_q <= pth_prev_d;
      pth_trig_q <= pth_trig_d;
    end
  end

  always @(posedge clk_i) begin : p_a_grp
    if (en_i) begin
      pth_a_grp_q <= grp_i;
      pth_a_ram_q <= HK_PERF_RAM_CNT[cnt_i];
    end
  end

  // Stage B: a 16:1 mux tree (four 2:1 levels); a RAM-backed counter's value from its low
  // bits, its flags and the RAM live bits (plus its pending carry), registered.
  wire [9:0] pth_b_base = {6'd0, pth_a_grp_q} * 10'd45;  // group x GV_W
  wire [GV_W-1:0] pth_b_sel = pth_grp_val[pth_b_base+:GV_W];
  wire [21:0] pth_hi_p1 = hi_i + 22'd1;
  reg [21:0] pth_b_hi;

  always @(*) begin : p_b_hi
    if (pth_b_sel[44]) begin
      pth_b_hi = {22{1'b1}};
    end else if (pth_b_sel[43]) begin
      pth_b_hi = {21'd0, pth_b_sel[42]};
    end else begin
      pth_b_hi = pth_b_sel[42] ? pth_hi_p1 : hi_i;
    end
  end

  always @(posedge clk_i) begin : p_b_val
    if (pth_a_v_q) begin
      pth_b_val_q <= pth_a_ram_q ? {pth_b_hi, pth_b_sel[41:32]} : pth_b_sel[31:0];
    end
  end

  assign grp_en_o = en_i;
  assign trig_o   = pth_trig_q;

endmodule

`default_nettype wire
