// hk_perf_bank: the low bits and flags of the RAM-backed counters of one counter group
// (doc/units/perf.rst, "Counter storage"). Per counter j (RAM slot, HK_PERF_RAM_N of them): the
// low LO_W bits lo, the pending carry cp into the upper bits held in the counter RAM, and f1
// (those upper bits are all ones); per RAM word w (HK_PERF_LANES counters): z (the word reads
// as zero). The counter's value is {H, lo} with H = (z ? 0 : RAM bits) + cp.
// Function: every cycle each counter adds inc_i[j] (0 or 1). Because lo reaches all ones (or
// all ones minus 1) only after a commit of its word has cleared cp, f1 alone decides the
// overflow: wrap (sat_i = 0): an increment of lo = all ones with f1 overflows (and wraps
// through cp); saturate: lo = all ones minus 1 with f1 overflows (the counter reaches all
// ones), lo = all ones with f1 drops the increment. A commit of word cm_w_i (cm_i) clears cp
// and z of its counters and sets f1 from the written bits (cm_f1_i); clr_i sets every z and
// clears lo, cp, f1; load_i[j] sets counter j to {load_ones_i ? ones : -, load_lo_i} plus
// the increment of the cycle (its upper bits are written by the same cycle's commit).
// Outputs for the commit of word cm_w_i: cp and z of its counters, their lo (read data).
// Latency: updates visible in the next cycle; ovf_o is combinational with the update.
// Handshakes: none.
// Timing: per counter an LO_W-bit increment and two LO_W-bit compares from registers.
// Parameters: LO_W 4..16; RAM_N = HK_PERF_RAM_N.
`default_nettype none

module hk_perf_bank #(
    parameter integer LO_W  = 8,
    parameter integer RAM_N = 25  // RAM-backed counters (checked)
) (
    input  wire              clk_i,        // fabric clock
    input  wire              rst_ni,       // asynchronous reset, active low
    input  wire [ RAM_N-1:0] inc_i,        // increment per counter (stage-2 register)
    input  wire              sat_i,        // 1: saturate, 0: wrap
    // Clear and load, in the update cycle of the request cycle's events
    input  wire              clr_i,        // clear every counter
    input  wire [ RAM_N-1:0] load_i,       // per RAM slot: load this counter
    input  wire [  LO_W-1:0] load_lo_i,    // its low bits
    input  wire              load_ones_i,  // its upper bits are all ones
    // Commit of one word (hk_perf_store)
    input  wire              cm_i,         // a word of this group is committed
    input  wire [       2:0] cm_w_i,       // its index
    input  wire [       3:0] cm_f1_i,      // per lane: the written upper bits are all ones
    output wire [       3:0] cm_cp_o,      // per lane: cp of the word's counters
    output wire              cm_z_o,       // z of the word
    output wire [4*LO_W-1:0] cm_lo_o,      // per lane: lo of the word's counters
    // Overflow
    output wire [ RAM_N-1:0] ovf_o         // per counter: this update overflowed
);

  `include "hk_perf.vh"

  localparam integer NJ = HK_PERF_RAM_N;
  localparam integer NJP = HK_PERF_WORDS * HK_PERF_LANES;  // slots padded to whole words
  localparam [LO_W-1:0] LO_ONES = {LO_W{1'b1}};
  localparam [LO_W-1:0] LO_ONES_M1 = {{(LO_W - 1) {1'b1}}, 1'b0};

  generate
    if ((LO_W < 4) || (LO_W > 16)) begin : g_err_lo_w
      initial begin
        $display("ERROR: hk_perf_bank: LO_W = %0d must be 4..16", LO_W);
        $finish;
      end
    end
    if ((NJ != RAM_N) || (HK_PERF_LANES != 4) || (NJP < NJ)) begin : g_err_slots
      initial begin
        $display("ERROR: hk_perf_bank: %0d slots in %0d words of %0d lanes", NJ, HK_PERF_WORDS,
                 HK_PERF_LANES);
        $finish;
      end
    end
  endgenerate

  reg [      NJ*LO_W-1:0] pbk_lo_q;
  reg [      NJ*LO_W-1:0] pbk_lo_d;
  reg [           NJ-1:0] pbk_cp_q;
  reg [           NJ-1:0] pbk_cp_d;
  reg [           NJ-1:0] pbk_f1_q;
  reg [           NJ-1:0] pbk_f1_d;
  reg [           NJ-1:0] pbk_ovf;
  reg [HK_PERF_WORDS-1:0] pbk_z_q;
  reg [HK_PERF_WORDS-1:0] pbk_z_d;
  reg [HK_PERF_WORDS-1:0] pbk_cm_oh;  // the committed word, one-hot

  // Counter updates: base (load, clear or the registers), then the increment.
  always @(*) begin : p_cnt_next
    integer j;
    reg [LO_W-1:0] base_lo;
    reg base_f1;
    reg base_cp;
    reg in_word;
    reg is_load;
    reg [LO_W:0] sum;
    reg inc;
    for (j = 0; j < NJ; j = j + 1) begin
      is_load = load_i[j];
      in_word = pbk_cm_oh[j/HK_PERF_LANES];
      base_lo = pbk_lo_q[j*LO_W+:LO_W];
      base_f1 = pbk_f1_q[j];
      base_cp = pbk_cp_q[j] && !in_word;
      if (clr_i) begin
        base_lo = {LO_W{1'b0}};
        base_f1 = 1'b0;
        base_cp = 1'b0;
      end
      if (is_load) begin
        base_lo = load_lo_i;
        base_f1 = load_ones_i;
        base_cp = 1'b0;
      end
      // Saturating, at all ones (f1 and lo all ones): the increment is dropped.
      inc = inc_i[j] && !(sat_i && base_f1 && (base_lo == LO_ONES));
      sum = {1'b0, base_lo} + {{LO_W{1'b0}}, inc};
      pbk_lo_d[j*LO_W+:LO_W] = sum[LO_W-1:0];
      pbk_cp_d[j] = base_cp || sum[LO_W];
      // Overflow: wrapping past all ones, or (saturating) reaching all ones.
      pbk_ovf[j] = inc && base_f1 && (base_lo == (sat_i ? LO_ONES_M1 : LO_ONES));
      // f1 follows the commit's written bits unless a clear or a load sets it.
      pbk_f1_d[j] = base_f1;
      if (in_word && !clr_i && !is_load) begin
        pbk_f1_d[j] = cm_f1_i[j%HK_PERF_LANES];
      end
    end
  end

  always @(*) begin : p_z_next
    integer w;
    for (w = 0; w < HK_PERF_WORDS; w = w + 1) begin
      pbk_z_d[w] = pbk_z_q[w] && !pbk_cm_oh[w];
    end
    if (clr_i) begin
      pbk_z_d = {HK_PERF_WORDS{1'b1}};
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      pbk_lo_q <= {(NJ * LO_W) {1'b0}};
      pbk_cp_q <= {NJ{1'b0}};
      pbk_f1_q <= {NJ{1'b0}};
      pbk_z_q  <= {HK_PERF_WORDS{1'b1}};
    end else begin
      pbk_lo_q <= pbk_lo_d;
      pbk_cp_q <= pbk_cp_d;
      pbk_f1_q <= pbk_f1_d;
      pbk_z_q  <= pbk_z_d;
    end
  end

  // Commit outputs: the lanes of word cm_w_i (unused lanes of the last word read 0), gated by
  // cm_i so that the store can OR the groups.
  wire [NJP*LO_W-1:0] pbk_lo_pad = {{((NJP - NJ) * LO_W) {1'b0}}, pbk_lo_q};
  wire [     NJP-1:0] pbk_cp_pad = {{(NJP - NJ) {1'b0}}, pbk_cp_q};
  reg  [  4*LO_W-1:0] pbk_cm_lo;
  reg  [         3:0] pbk_cm_cp;
  reg                 pbk_cm_z;

  // One-hot word decode and an AND-OR of the words (no priority chain).
  always @(*) begin : p_cm_oh
    integer w;
    for (w = 0; w < HK_PERF_WORDS; w = w + 1) begin
      pbk_cm_oh[w] = cm_i && (cm_w_i == w[2:0]);
    end
  end

  always @(*) begin : p_cm_sel
    integer w;
    pbk_cm_lo = {(4 * LO_W) {1'b0}};
    pbk_cm_cp = 4'd0;
    pbk_cm_z  = 1'b0;
    for (w = 0; w < HK_PERF_WORDS; w = w + 1) begin
      pbk_cm_lo = pbk_cm_lo | (pbk_lo_pad[w*4*LO_W+:4*LO_W] & {(4 * LO_W) {pbk_cm_oh[w]}});
      pbk_cm_cp = pbk_cm_cp | (pbk_cp_pad[w*4+:4] & {4{pbk_cm_oh[w]}});
      pbk_cm_z  = pbk_cm_z | (pbk_z_q[w] && pbk_cm_oh[w]);
    end
  end

  assign cm_lo_o = pbk_cm_lo;
  assign cm_cp_o = pbk_cm_cp;
  assign cm_z_o  = pbk_cm_z;
  assign ovf_o   = pbk_ovf;

endmodule

`default_nettype wire
