// Hickory-AXI formal harness: hk_rr_pick (combinational round-robin pick) with its checker
// hk_rr_pick_chk (dv/assertions), for SymbiYosys (dv/formal/run.sh). Every input is free in
// every cycle; the clock only samples the checker's properties.
module hk_rr_pick_fv #(
    parameter integer N = 9
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic [N-1:0] mask_i
);
  logic [N-1:0] gnt;
  logic [N-1:0] above;

  hk_rr_pick #(
      .N(N)
  ) u_dut (
      .req_i  (req_i),
      .mask_i (mask_i),
      .gnt_o  (gnt),
      .above_o(above)
  );

  hk_rr_pick_chk #(
      .N(N)
  ) u_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i),
      .mask_i (mask_i),
      .gnt_o  (gnt),
      .above_o(above)
  );
endmodule
