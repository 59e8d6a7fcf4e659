// Hickory-AXI checker: hk_perf_acc (one flop counter of the performance monitor: TXN_BEATS of a
// group, ELAPSED), bound to every instance; ports only. The update rule of the performance
// monitor page, "Counters, width and overflow", checked one step at a time against the count
// the counter shows: with the base V = load_data_i on a load, 0 on a clear, else cnt_o, and n =
// inc_i of the cycle,
//   - wrap (sat_i = 0): the next count is (V + n) mod 2**W, and ovf_o marks V + n above all ones;
//   - saturate (sat_i = 1): the next count is min(V + n, all ones), and ovf_o marks V below all
//     ones with V + n reaching all ones; a count at all ones keeps its value without an
//     overflow;
// a load takes precedence over a clear (the module's header). The checker forms the next count
// itself (an independent implementation of the rule) and compares it with cnt_o one cycle later.
// All properties are single expressions over current values and a few flops.

`ifndef HK_PERF_CNT_CHK_SV
`define HK_PERF_CNT_CHK_SV

module hk_perf_cnt_chk #(
    parameter integer W     = 32,
    parameter integer INC_W = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [INC_W-1:0] inc_i,
    input logic             clr_i,
    input logic             load_i,
    input logic [    W-1:0] load_data_i,
    input logic             sat_i,
    input logic [    W-1:0] cnt_o,
    input logic             ovf_o
);

  localparam logic [W:0] ALL_ONES = {1'b0, {W{1'b1}}};

  logic [W-1:0] base;
  logic [  W:0] sum;
  logic [W-1:0] next_x;
  logic         ovf_x;
  logic [W-1:0] next_q;
  logic         next_valid_q;

  assign base = load_i ? load_data_i : (clr_i ? '0 : cnt_o);
  assign sum  = {1'b0, base} + (W + 1)'(inc_i);

  always_comb begin : p_rule
    if (!sat_i) begin
      next_x = sum[W-1:0];
      ovf_x  = sum[W];
    end else if ({1'b0, base} == ALL_ONES) begin
      next_x = base;
      ovf_x  = 1'b0;
    end else if (sum >= ALL_ONES) begin
      next_x = ALL_ONES[W-1:0];
      ovf_x  = 1'b1;
    end else begin
      next_x = sum[W-1:0];
      ovf_x  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q       <= '0;
      next_valid_q <= 1'b0;
    end else begin
      next_q       <= next_x;
      next_valid_q <= 1'b1;
    end
  end

  a_next_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!next_valid_q || cnt_o == next_q))
  else $error("hk_perf_cnt_chk: count 0x%0h, the update rule gives 0x%0h", cnt_o, next_q);

  a_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ovf_o == ovf_x))
  else
    $error(
        "hk_perf_cnt_chk: ovf_o %0d, the update rule gives %0d (base 0x%0h, increment %0d, sat %0d)",
        ovf_o,
        ovf_x,
        base,
        inc_i,
        sat_i
    );

endmodule

`endif
