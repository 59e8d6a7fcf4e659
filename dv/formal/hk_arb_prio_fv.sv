// Hickory-AXI formal harness: hk_arb_prio (the arbiter's AxQOS priority mask) with its checker
// hk_arb_prio_chk (dv/assertions), for SymbiYosys (dv/formal/run.sh). Combinational unit: every
// input is free in every cycle; the clock only samples the checker's properties.
module hk_arb_prio_fv #(
    parameter integer NUM_MGR = 9
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [  NUM_MGR-1:0] req_valid_i,
    input logic [NUM_MGR*4-1:0] req_qos_i,
    input logic                 qos_en_i
);
  logic [NUM_MGR-1:0] top;

  hk_arb_prio #(
      .NUM_MGR(NUM_MGR)
  ) u_dut (
      .req_valid_i(req_valid_i),
      .req_qos_i  (req_qos_i),
      .qos_en_i   (qos_en_i),
      .top_o      (top)
  );

  hk_arb_prio_chk #(
      .NUM_MGR(NUM_MGR)
  ) u_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_qos_i  (req_qos_i),
      .qos_en_i   (qos_en_i),
      .top_o      (top)
  );
endmodule
