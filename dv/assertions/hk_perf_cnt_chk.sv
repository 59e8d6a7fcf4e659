// Hickory-AXI checker: hk_perf_cnt (one event counter of the performance monitor with its
// snapshot copy), bound to every instance; ports only. Counter monotonicity between clears
// (performance monitor page, "Counters, width and overflow", "Control"): a snapshot copies the
// count before its cycle's update, so the copy of a snapshot must equal the copy of the
// previous snapshot plus every increment of the cycles from the previous snapshot's cycle up to
// the cycle before this one, whenever no clear, load or overflow came in between; the copy
// never falls then. Overflow: an update that passes all ones is flagged, so between two
// snapshots without a clear or a load the sum of the increments that wraps the count must
// come with the flag.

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
    input logic             snap_i,
    input logic [    W-1:0] snap_o,
    input logic             ovf_o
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

  localparam logic [63:0] MOD_MASK = (W >= 64) ? '1 : ((64'd1 << W) - 64'd1);

  // Since the last snapshot: the sum of the increments (from its cycle on) and whether a
  // clear, a load or an overflow came; the copy it produced, once visible.
  logic [63:0] acc_q;
  logic dirty_q;
  logic ovf_seen_q;
  logic pend_q;  // a snapshot was taken in the previous cycle: snap_o shows it now
  logic [63:0] acc_at_snap_q;  // acc_q and dirty_q frozen at that snapshot
  logic dirty_at_snap_q;
  logic ovf_at_snap_q;
  logic have_base_q;
  logic [63:0] base_q;  // the previous snapshot's copy

  always @(posedge clk_i) begin : p_track
    if (in_reset) begin
      acc_q <= '0;
      dirty_q <= 1'b1;
      ovf_seen_q <= 1'b0;
      pend_q <= 1'b0;
      have_base_q <= 1'b0;
    end else begin
      if (snap_i) begin
        acc_at_snap_q <= acc_q;
        dirty_at_snap_q <= dirty_q;
        ovf_at_snap_q <= ovf_seen_q;
        acc_q <= 64'(inc_i);
        dirty_q <= clr_i || load_i;
        ovf_seen_q <= ovf_o;
      end else begin
        acc_q <= acc_q + 64'(inc_i);
        if (clr_i || load_i) dirty_q <= 1'b1;
        if (ovf_o) ovf_seen_q <= 1'b1;
      end
      pend_q <= snap_i;
      if (pend_q) begin
        base_q <= 64'(snap_o);
        have_base_q <= 1'b1;
      end
    end
  end

  logic chk_now;
  assign chk_now = pend_q && have_base_q && !dirty_at_snap_q;

  a_snap_follows_increments :
  assert property (@(posedge clk_i) disable iff (in_reset)
      (chk_now && !ovf_at_snap_q) |-> 64'(snap_o) == base_q + acc_at_snap_q)
  else
    $error(
        "%m: snapshot copy %0d, the previous one %0d plus %0d increments gives %0d",
        snap_o,
        base_q,
        acc_at_snap_q,
        base_q + acc_at_snap_q
    );

  a_snap_monotonic :
  assert property (@(posedge clk_i) disable iff (in_reset)
      (chk_now && !ovf_at_snap_q) |-> 64'(snap_o) >= base_q)
  else
    $error(
        "%m: snapshot copy fell from %0d to %0d without a clear, a load or an overflow",
        base_q,
        snap_o
    );

  a_wrap_flagged :
  assert property (@(posedge clk_i) disable iff (in_reset)
      (chk_now && base_q + acc_at_snap_q > MOD_MASK) |-> ovf_at_snap_q)
  else
    $error(
        "%m: %0d plus %0d increments passed all ones without the overflow flag",
        base_q,
        acc_at_snap_q
    );
endmodule

`endif
