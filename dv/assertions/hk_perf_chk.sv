// Hickory-AXI checker: hk_perf (the performance monitor), bound to every instance; ports only.
// The register-bus answer (performance monitor page, "Registers"; register map, "Register
// bus"):
//   - every request in the monitor's range (0x2000 - 0x30FF) whose rb_req is in cycle T is
//     acknowledged in cycle T + 4 exactly, once; no acknowledge comes otherwise;
//   - rb_rdata_o and rb_err_o are 0 outside the acknowledge cycle;
//   - the bus side of the contract: a new request in the range comes only after the previous
//     one has been acknowledged.
// The counters themselves are reconciled by the top-level tests (hk_perf_model); there is no
// per-counter module to bind to (the counters live in the group banks and the counter RAM).
// All properties are single expressions over current values and a few flops.

`ifndef HK_PERF_CHK_SV
`define HK_PERF_CHK_SV

module hk_perf_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        rb_req_i,
    input logic [15:0] rb_addr_i,
    input logic        rb_ack_o,
    input logic [31:0] rb_rdata_o,
    input logic        rb_err_o
);

  localparam int unsigned ACK_DELAY = 4;

  logic in_range;
  logic [ACK_DELAY-1:0] due_q;  // bit i: a request in the range i + 1 cycles ago
  logic pend_q;

  assign in_range = rb_req_i && (rb_addr_i >= 16'h2000) && (rb_addr_i <= 16'h30FF);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q  <= '0;
      pend_q <= 1'b0;
    end else begin
      due_q <= {due_q[ACK_DELAY-2:0], in_range};
      if (in_range) pend_q <= 1'b1;
      else if (rb_ack_o) pend_q <= 1'b0;
    end
  end

  a_ack_at_t4 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rb_ack_o == due_q[ACK_DELAY-1]))
  else
    $error(
        "hk_perf_chk: rb_ack_o %0d, a request in the range %0d cycles before: %0d",
        rb_ack_o,
        ACK_DELAY,
        due_q[ACK_DELAY-1]
    );

  a_quiet_rdata :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rb_ack_o || rb_rdata_o == '0))
  else $error("hk_perf_chk: rb_rdata_o not 0 outside the acknowledge");

  a_quiet_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rb_ack_o || !rb_err_o))
  else $error("hk_perf_chk: rb_err_o outside the acknowledge");

  m_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_range || !pend_q || rb_ack_o))
  else $error("hk_perf_chk: a request while the previous one is not acknowledged");

endmodule

`endif
