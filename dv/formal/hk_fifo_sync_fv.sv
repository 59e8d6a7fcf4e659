// Hickory-AXI formal harness: hk_fifo_sync with its checker hk_fifo_sync_chk (dv/assertions),
// for SymbiYosys (dv/formal/run.sh). Every input is free (the FIFO's push side need not hold an
// offered push, and the pop side may pop whenever valid); the reset is asserted in the first
// cycle and free afterwards.
module hk_fifo_sync_fv #(
    parameter integer W     = 3,
    parameter integer DEPTH = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         in_valid_i,
    input logic [W-1:0] in_data_i,
    input logic         out_ready_i
);
  localparam integer CNT_W = $clog2(DEPTH + 1);

  logic             in_ready;
  logic             out_valid;
  logic [    W-1:0] out_data;
  logic [CNT_W-1:0] count;

  hk_fifo_sync #(
      .W    (W),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  hk_fifo_sync_chk #(
      .W    (W),
      .DEPTH(DEPTH)
  ) u_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  logic f_past_valid = 1'b0;
  always @(posedge clk_i) f_past_valid <= 1'b1;
  always @(*) if (!f_past_valid) assume (!rst_ni);
endmodule
