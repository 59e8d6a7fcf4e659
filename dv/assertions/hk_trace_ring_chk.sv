// Hickory-AXI checker: hk_trace_ring (the trace's ring writer), bound to every instance; ports
// only. Ring pointer bounds and rules of the trace page ("Ring, modes, start and stop",
// "Reading the ring", "Queues, merge and loss"):
//   - the write pointer stays below ENTRIES, and a software read addresses an entry below
//     ENTRIES;
//   - the write pointer moves only forward by one entry per cycle, modulo ENTRIES, or to 0 at a
//     clear;
//   - WRAPPED rises only with the write that moves the pointer from ENTRIES - 1 to 0 and falls
//     only at a clear;
//   - the filling write (fill_o) happens only in stop mode and only into entry ENTRIES - 1;
//     after it the pointer stands until a clear;
//   - TRACE_LOST never decreases between clears (it saturates).
// A clear may act in its own cycle or the next one; the rules allow either.

`ifndef HK_TRACE_RING_CHK_SV
`define HK_TRACE_RING_CHK_SV

module hk_trace_ring_chk #(
    parameter integer ENTRIES = 256,
    parameter integer PTR_W   = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             mode_stop_i,
    input logic             clear_i,
    input logic             rd_req_i,
    input logic [PTR_W-1:0] rd_addr_i,
    input logic [PTR_W-1:0] wr_ptr_o,
    input logic             wrapped_o,
    input logic             fill_o,
    input logic [     31:0] lost_o
);

  logic reset_seen;
  initial begin : p_reset_seen
    reset_seen = 1'b0;
    @(posedge clk_i iff !rst_ni);
    @(posedge clk_i);
    reset_seen = 1'b1;
  end
  logic in_reset;
  assign in_reset = !rst_ni || !reset_seen;

  // A clear in this or the previous cycle.
  logic clear_q;
  always @(posedge clk_i) clear_q <= clear_i;
  logic clr;
  assign clr = clear_i || clear_q;

  // Full in stop mode: from the filling write until a clear.
  logic full_q;
  always @(posedge clk_i) begin : p_full
    if (!rst_ni || clear_i) full_q <= 1'b0;
    else if (fill_o) full_q <= 1'b1;
  end

  function automatic logic [PTR_W-1:0] f_next(input logic [PTR_W-1:0] p);
    return (32'(p) == ENTRIES - 1) ? '0 : p + 1'b1;
  endfunction

  a_wr_ptr_in_ring :
  assert property (@(posedge clk_i) disable iff (in_reset) 32'(wr_ptr_o) < ENTRIES)
  else $error("%m: write pointer %0d past the ring of %0d entries", wr_ptr_o, ENTRIES);

  a_rd_addr_in_ring :
  assert property (@(posedge clk_i) disable iff (in_reset) rd_req_i |-> 32'(rd_addr_i) < ENTRIES)
  else $error("%m: software read of entry %0d past the ring of %0d entries", rd_addr_i, ENTRIES);

  a_wr_ptr_steps :
  assert property (@(posedge clk_i) disable iff (in_reset) wr_ptr_o == $past(
      wr_ptr_o
  ) || wr_ptr_o == f_next(
      $past(wr_ptr_o)
  ) || (clr && wr_ptr_o == '0))
  else $error("%m: write pointer moved from %0d to %0d", $past(wr_ptr_o), wr_ptr_o);

  a_wrapped_rises_at_wrap :
  assert property (@(posedge clk_i) disable iff (in_reset) (wrapped_o && !$past(
      wrapped_o
  )) |-> (32'($past(
      wr_ptr_o
  )) == ENTRIES - 1 && wr_ptr_o == '0))
  else $error("%m: WRAPPED set with the pointer moving from %0d to %0d", $past(wr_ptr_o), wr_ptr_o);

  a_wrapped_falls_at_clear :
  assert property (@(posedge clk_i) disable iff (in_reset) (!wrapped_o && $past(wrapped_o)) |-> clr)
  else $error("%m: WRAPPED cleared without a clear");

  a_fill_stop_mode_last_entry :
  assert property (@(posedge clk_i) disable iff (in_reset)
      fill_o |-> (mode_stop_i && 32'(wr_ptr_o) == ENTRIES - 1))
  else $error("%m: filling write with mode_stop %0d at entry %0d", mode_stop_i, wr_ptr_o);

  a_full_ring_stands :
  assert property (@(posedge clk_i) disable iff (in_reset) (full_q && $past(
      full_q
  ) && !clr) |-> wr_ptr_o == $past(
      wr_ptr_o
  ))
  else
    $error(
        "%m: a full ring in stop mode moved its pointer from %0d to %0d", $past(wr_ptr_o), wr_ptr_o
    );

  a_lost_monotonic :
  assert property (@(posedge clk_i) disable iff (in_reset) !clr |-> lost_o >= $past(lost_o))
  else $error("%m: TRACE_LOST fell from %0d to %0d without a clear", $past(lost_o), lost_o);
endmodule

`endif
