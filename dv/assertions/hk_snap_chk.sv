// Hickory-AXI checker: hk_snap (outstanding-transaction snapshot), bound to every instance;
// ports only (the register-bus ports of the interface contract between the units, section
// "Snapshot").
//
// Rules (Hickory-AXI registers, "Register bus" and "Snapshot registers"; the snapshot's unit
// page, "Microarchitecture requirements"):
//   - every request in the block's range (0x4000 - 0x7FFF) is acknowledged exactly once, at
//     least one cycle after it and within 8 cycles; no acknowledge without a request pending;
//   - rb_rdata_o and rb_err_o are 0 outside the acknowledge cycle;
//   - the bus side of the contract: a new request in the range comes only when the previous
//     one has been acknowledged.
// All properties are single expressions over current values and a few flops.

`ifndef HK_SNAP_CHK_SV
`define HK_SNAP_CHK_SV

module hk_snap_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        rb_req_i,
    input logic [15:0] rb_addr_i,
    input logic        rb_ack_o,
    input logic [31:0] rb_rdata_o,
    input logic        rb_err_o
);

  localparam logic [7:0] RANGE_FIRST = 8'h40;
  localparam logic [7:0] RANGE_LAST = 8'h7F;
  localparam logic [3:0] ACK_LIMIT = 4'd8;

  logic in_range;
  logic pend_q;
  logic [3:0] wait_q;

  assign in_range = rb_req_i && (rb_addr_i[15:8] >= RANGE_FIRST) && (rb_addr_i[15:8] <= RANGE_LAST);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
      wait_q <= '0;
    end else begin
      if (in_range) begin
        pend_q <= 1'b1;
        wait_q <= '0;
      end else if (rb_ack_o) begin
        pend_q <= 1'b0;
      end else if (pend_q && wait_q != 4'hF) begin
        wait_q <= wait_q + 4'd1;
      end
    end
  end

  a_ack_only_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!rb_ack_o || pend_q))
  else $error("hk_snap_chk: acknowledge without a request in the range pending");

  a_ack_deadline :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pend_q || wait_q < ACK_LIMIT))
  else $error("hk_snap_chk: no acknowledge within %0d cycles", ACK_LIMIT);

  a_quiet_rdata :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rb_ack_o || rb_rdata_o == '0))
  else $error("hk_snap_chk: rb_rdata_o not 0 outside the acknowledge");

  a_quiet_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rb_ack_o || !rb_err_o))
  else $error("hk_snap_chk: rb_err_o outside the acknowledge");

  m_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_range || !pend_q || rb_ack_o))
  else $error("hk_snap_chk: a request while the previous one is not acknowledged");

endmodule

`endif
