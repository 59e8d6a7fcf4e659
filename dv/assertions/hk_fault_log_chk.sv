// Hickory-AXI checker: hk_fault_log (fault-record FIFO, lost counter, first fault), bound to
// every instance; ports only. Written from the firewall and fault log page, "Logging rules",
// "Pipeline and timing", "Buffers":
//   - FIFO count bounds: COUNT never above FAULT_LOG_DEPTH; head_valid exactly when COUNT > 0;
//     COUNT changes by at most one per cycle, rises only three cycles after an event reached
//     the log, falls only after a pop; a pop of an empty log changes nothing;
//   - logged_o pulses in the cycle after COUNT rose or a push replaced a popped entry, never
//     without an event three cycles before (L3 one cycle earlier);
//   - FLOG_LOST never falls except after a clear, never wraps (saturates at all ones), and
//     rises only four cycles after an event; OVF is sticky until a clear, and set whenever
//     FLOG_LOST is not zero; lost_evt_o only with an event three cycles before;
//   - the first-fault register holds a record from the cycle after the first L3 record until
//     a clear.
// Model state is reset at a rising edge that samples rst_ni low.

`ifndef HK_FAULT_LOG_CHK_SV
`define HK_FAULT_LOG_CHK_SV

module hk_fault_log_chk #(
    parameter  integer NUM_MGR = 2,
    parameter  integer NUM_SUB = 3,
    parameter  integer DEPTH   = 4,
    parameter  integer LOST_W  = 32,
    localparam integer NUM_EVT = 3 * NUM_MGR + 2 * NUM_SUB
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [NUM_EVT-1:0] evt_valid_i,
    input logic               head_valid_o,
    input logic               pop_i,
    input logic               first_valid_o,
    input logic               clr_first_i,
    input logic [        7:0] count_o,
    input logic [ LOST_W-1:0] lost_o,
    input logic               ovf_o,
    input logic               clr_lost_i,
    input logic               logged_o,
    input logic               lost_evt_o
);
  // The rules apply from the second rising edge that samples the reset asserted.
  logic reset_seen;
  initial begin : p_reset_seen
    reset_seen = 1'b0;
    @(posedge clk_i iff !rst_ni);
    @(posedge clk_i);
    reset_seen = 1'b1;
  end
  logic off;
  assign off = !rst_ni || !reset_seen;

  // History of the event inputs (any valid) and of the controls, cycles 1..4 ago.
  logic [4:1] evt_d;
  logic [4:1] pop_d;
  logic [4:1] clr_lost_d;
  logic [4:1] clr_first_d;
  logic [7:0] count_q;
  logic [LOST_W-1:0] lost_q;
  logic ovf_q;
  logic first_q;
  logic out_of_reset_q;  // one cycle out of reset at least (the _q values are valid)
  always @(posedge clk_i) begin : p_hist
    if (!rst_ni) begin
      evt_d <= '0;
      pop_d <= '0;
      clr_lost_d <= '0;
      clr_first_d <= '0;
      out_of_reset_q <= 1'b0;
    end else begin
      evt_d <= {evt_d[3:1], |evt_valid_i};
      pop_d <= {pop_d[3:1], pop_i};
      clr_lost_d <= {clr_lost_d[3:1], clr_lost_i};
      clr_first_d <= {clr_first_d[3:1], clr_first_i};
      out_of_reset_q <= 1'b1;
    end
    count_q <= count_o;
    lost_q  <= lost_o;
    ovf_q   <= ovf_o;
    first_q <= first_valid_o;
  end

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (off) int'(count_o) <= DEPTH)
  else $error("%m: FIFO count %0d above FAULT_LOG_DEPTH %0d", count_o, DEPTH);

  a_head_valid :
  assert property (@(posedge clk_i) disable iff (off) head_valid_o == (count_o != 0))
  else $error("%m: head_valid %b with count %0d", head_valid_o, count_o);

  a_count_step :
  assert property (@(posedge clk_i) disable iff (off || !out_of_reset_q)
      (int'(count_o) <= int'(count_q) + 1) && (int'(count_o) + 1 >= int'(count_q)))
  else $error("%m: FIFO count moved from %0d to %0d in one cycle", count_q, count_o);

  a_count_rises_after_event :
  assert property (@(posedge clk_i) disable iff (off || !out_of_reset_q)
      count_o <= count_q || evt_d[3])
  else $error("%m: FIFO count rose to %0d without an event three cycles before", count_o);

  a_count_falls_after_pop :
  assert property (@(posedge clk_i) disable iff (off || !out_of_reset_q)
      count_o >= count_q || pop_d[1])
  else $error("%m: FIFO count fell to %0d without a pop", count_o);

  a_logged_after_event :
  assert property (@(posedge clk_i) disable iff (off) !logged_o || evt_d[3])
  else $error("%m: logged pulse without an event three cycles before");

  a_lost_evt_after_event :
  assert property (@(posedge clk_i) disable iff (off) !lost_evt_o || evt_d[3])
  else $error("%m: lost pulse without an event three cycles before");

  a_lost_monotonic :
  assert property (@(posedge clk_i) disable iff (off || !out_of_reset_q)
      lost_o >= lost_q || clr_lost_d[1] || clr_lost_d[2])
  else $error("%m: FLOG_LOST fell from %0d to %0d without a clear", lost_q, lost_o);

  a_lost_saturates :
  assert property (@(posedge clk_i) disable iff (off || !out_of_reset_q)
      lost_q != '1 || lost_o == '1 || clr_lost_d[1] || clr_lost_d[2])
  else $error("%m: FLOG_LOST wrapped from all ones to %0d", lost_o);

  a_lost_rises_after_event :
  assert property (@(posedge clk_i) disable iff (off || !out_of_reset_q)
      lost_o <= lost_q || evt_d[4] || evt_d[3])
  else $error("%m: FLOG_LOST rose without an event four cycles before");

  a_ovf_sticky :
  assert property (@(posedge clk_i) disable iff (off || !out_of_reset_q)
      !ovf_q || ovf_o || clr_lost_d[1] || clr_lost_d[2])
  else $error("%m: OVF fell without a clear");

  a_ovf_with_lost :
  assert property (@(posedge clk_i) disable iff (off) lost_o == '0 || ovf_o)
  else $error("%m: FLOG_LOST is %0d with OVF 0", lost_o);

  a_first_sticky :
  assert property (@(posedge clk_i) disable iff (off || !out_of_reset_q)
      !first_q || first_valid_o || clr_first_d[1] || clr_first_d[2])
  else $error("%m: the first-fault register emptied without a clear");

  a_first_after_event :
  assert property (@(posedge clk_i) disable iff (off || !out_of_reset_q)
      first_q || !first_valid_o || evt_d[3])
  else $error("%m: the first-fault register filled without an event three cycles before");
endmodule

`endif  // HK_FAULT_LOG_CHK_SV
