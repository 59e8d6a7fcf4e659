// Hickory-AXI formal harness: hk_reg_slice in full mode (two-entry skid buffer) with its checker
// hk_reg_slice_chk (dv/assertions), for SymbiYosys (dv/formal/run.sh). The input stream is
// assumed to keep the handshake rules that the checker asserts on it (valid held until ready,
// payload stable meanwhile); the output ready is free; the reset is asserted in the first cycle
// and free afterwards.
module hk_reg_slice_fv #(
    parameter integer W = 3
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         in_valid_i,
    input logic [W-1:0] in_data_i,
    input logic         out_ready_i
);
  logic         in_ready;
  logic         out_valid;
  logic [W-1:0] out_data;

  hk_reg_slice #(
      .W   (W),
      .MODE(1)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  hk_reg_slice_chk #(
      .W   (W),
      .MODE(1)
  ) u_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  logic f_past_valid = 1'b0;
  always @(posedge clk_i) f_past_valid <= 1'b1;
  always @(*) if (!f_past_valid) assume (!rst_ni);

  // The input stream's handshake rules, and no input beat while the reset is asserted.
  logic         f_wait_q;
  logic [W-1:0] f_data_q;
  always @(posedge clk_i) begin
    f_wait_q <= rst_ni && in_valid_i && !in_ready;
    f_data_q <= in_data_i;
  end
  always @(*) if (f_past_valid && rst_ni && f_wait_q) assume (in_valid_i && in_data_i == f_data_q);
  always @(*) if (!rst_ni) assume (!in_valid_i);
endmodule
