// Hickory-AXI formal harness: hk_rr_arb with its checker hk_rr_arb_chk (dv/assertions), for
// SymbiYosys (dv/formal/run.sh). The inputs are free except for the users' side of the
// arbiter's contract, assumed here exactly as the checker states it: a request is not withdrawn
// before its grant is acknowledged, and ack_i comes only with a grant. The reset is asserted in
// the first cycle and free afterwards.
module hk_rr_arb_fv #(
    parameter integer N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         ack_i
);
  localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;

  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             gnt_valid;

  hk_rr_arb #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid),
      .ack_i      (ack_i)
  );

  hk_rr_arb_chk #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid),
      .ack_i      (ack_i)
  );

  logic f_past_valid = 1'b0;
  always @(posedge clk_i) f_past_valid <= 1'b1;
  always @(*) if (!f_past_valid) assume (!rst_ni);

  // Requests not acknowledged in the previous cycle.
  logic [N-1:0] f_pending_q;
  always @(posedge clk_i) begin
    f_pending_q <= rst_ni ? (req_i & ~((gnt_valid && ack_i) ? gnt : '0)) : '0;
  end
  always @(*) if (f_past_valid && rst_ni) assume ((f_pending_q & ~req_i) == '0);
  always @(*) assume (!ack_i || gnt_valid);
endmodule
