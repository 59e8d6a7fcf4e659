// hk_perf_acc: one flop counter of the performance monitor (TXN_BEATS of a group, ELAPSED).
// Function: the W-bit count adds inc_i in every cycle. A clear (clr_i) restarts from 0 and a
// load (load_i) from load_data_i, both plus inc_i of the same cycle; a load takes precedence
// over a clear. Overflow (doc/units/perf.rst, "Counters, width and overflow"): with sat_i = 0
// the count wraps and ovf_o marks an update that carries out; with sat_i = 1 the count stops
// at all ones, ovf_o marks the update that takes it from below all ones to all ones, and a
// count at all ones keeps its value (no sticky flag: one overflow per saturation).
// Latency: the count includes inc_i from the next cycle; ovf_o is combinational with the update.
// Handshakes: none.
// Timing: one W-bit adder from the count register and a registered increment, a W-bit
// all-ones compare of the sum and the selects around it; W up to 32 fits the fabric cycle.
// Parameters: W 8..32, INC_W 1..W.
`default_nettype none

module hk_perf_acc #(
    parameter integer W     = 32,
    parameter integer INC_W = 1
) (
    input  wire             clk_i,        // fabric clock
    input  wire             rst_ni,       // asynchronous reset, active low
    input  wire [INC_W-1:0] inc_i,        // increment of this cycle (registered upstream)
    input  wire             clr_i,        // restart from 0
    input  wire             load_i,       // restart from load_data_i
    input  wire [    W-1:0] load_data_i,  // load value
    input  wire             sat_i,        // 1: saturate, 0: wrap
    output wire [    W-1:0] cnt_o,        // count (register)
    output wire             ovf_o         // this update overflowed
);

  localparam [W-1:0] ALL_ONES = {W{1'b1}};

  generate
    if ((W < 8) || (W > 32)) begin : g_err_w
      initial begin
        $display("ERROR: hk_perf_acc: W = %0d must be 8..32", W);
        $finish;
      end
    end
    if ((INC_W < 1) || (INC_W > W)) begin : g_err_inc_w
      initial begin
        $display("ERROR: hk_perf_acc: INC_W = %0d must be 1..W", INC_W);
        $finish;
      end
    end
  endgenerate

  reg  [W-1:0] pac_cnt_q;
  reg  [W-1:0] pac_cnt_d;
  reg  [W-1:0] pac_base;
  reg          pac_ovf;
  wire [  W:0] pac_sum;

  always @(*) begin : p_base
    if (load_i) begin
      pac_base = load_data_i;
    end else if (clr_i) begin
      pac_base = {W{1'b0}};
    end else begin
      pac_base = pac_cnt_q;
    end
  end

  assign pac_sum = {1'b0, pac_base} + {{(W + 1 - INC_W) {1'b0}}, inc_i};

  wire pac_at_ones = (pac_base == ALL_ONES);
  wire pac_reach = pac_sum[W] || (pac_sum[W-1:0] == ALL_ONES);

  always @(*) begin : p_next
    pac_cnt_d = pac_sum[W-1:0];
    pac_ovf   = pac_sum[W];
    if (sat_i) begin
      pac_ovf = pac_reach && !pac_at_ones;
      if (pac_reach) begin
        pac_cnt_d = ALL_ONES;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_cnt
    if (!rst_ni) begin
      pac_cnt_q <= {W{1'b0}};
    end else begin
      pac_cnt_q <= pac_cnt_d;
    end
  end

  assign cnt_o = pac_cnt_q;
  assign ovf_o = pac_ovf;

endmodule

`default_nettype wire
