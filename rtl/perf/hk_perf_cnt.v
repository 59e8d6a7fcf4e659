// hk_perf_cnt: one event counter of a performance counter group with its snapshot copy.
// Function: W-bit count += inc_i in every cycle. A clear (clr_i) restarts from CLR_VAL and a
// load (load_i) from the byte-merged load_data_i (load_strb_i lanes replace the count's bytes),
// both plus inc_i of the same cycle; a load takes precedence over a clear. An increment that
// passes all ones pulses ovf_o and then wraps (sat_i = 0) or leaves the count at all ones
// (sat_i = 1: a sticky flag holds it there, with no further ovf_o, until a clear or a load).
// snap_i copies the count before this cycle's update into snap_o (CLR_VAL after reset); cnt_o
// is the live count register.
// Latency: the count includes inc_i from the next cycle; ovf_o is combinational with the update.
// Handshakes: none.
// Timing: one W-bit adder from the count register and a registered increment, the selects
// around it; W up to 32 fits the fabric cycle.
// Parameters: W 8..32 (a multiple of 8), INC_W 1..W, CLR_VAL the clear and reset value.
`default_nettype none

module hk_perf_cnt #(
    parameter integer         W       = 32,
    parameter integer         INC_W   = 1,
    parameter         [W-1:0] CLR_VAL = {W{1'b0}}
) (
    input  wire             clk_i,        // fabric clock
    input  wire             rst_ni,       // asynchronous reset, active low
    input  wire [INC_W-1:0] inc_i,        // increment of this cycle (registered upstream)
    input  wire             clr_i,        // restart from CLR_VAL
    input  wire             load_i,       // restart from the merged load value
    input  wire [    W-1:0] load_data_i,  // load value
    input  wire [  W/8-1:0] load_strb_i,  // byte lanes of load_data_i to take
    input  wire             sat_i,        // 1: saturate, 0: wrap
    input  wire             snap_i,       // copy the count into snap_o
    output wire [    W-1:0] snap_o,       // snapshot copy
    output wire [    W-1:0] cnt_o,        // live count (register)
    output wire             ovf_o         // this update passed all ones
);

  localparam [W-1:0] ALL_ONES = {W{1'b1}};

  generate
    if ((W < 8) || (W > 32) || ((W % 8) != 0)) begin : g_err_w
      initial begin
        $display("ERROR: hk_perf_cnt: W = %0d must be 8..32, a multiple of 8", W);
        $finish;
      end
    end
    if ((INC_W < 1) || (INC_W > W)) begin : g_err_inc_w
      initial begin
        $display("ERROR: hk_perf_cnt: INC_W = %0d must be 1..W", INC_W);
        $finish;
      end
    end
  endgenerate

  reg  [W-1:0] pcn_cnt_q;
  reg  [W-1:0] pcn_cnt_d;
  reg          pcn_sat_q;  // saturated (sat_i mode): the count stays at all ones
  reg  [W-1:0] pcn_snap_q;
  reg  [W-1:0] pcn_base;
  reg  [W-1:0] pcn_load_val;
  wire [  W:0] pcn_sum;

  // Load value: strobed bytes from the data, the others from the count.
  always @(*) begin : p_load_merge
    integer b;
    for (b = 0; b < W / 8; b = b + 1) begin
      pcn_load_val[b*8+:8] = load_strb_i[b] ? load_data_i[b*8+:8] : pcn_cnt_q[b*8+:8];
    end
  end

  always @(*) begin : p_base
    if (load_i) begin
      pcn_base = pcn_load_val;
    end else if (clr_i) begin
      pcn_base = CLR_VAL;
    end else begin
      pcn_base = pcn_cnt_q;
    end
  end

  assign pcn_sum = {1'b0, pcn_base} + {{(W + 1 - INC_W) {1'b0}}, inc_i};

  // One overflow event per overflow: a saturated count is not passed again by its increments.
  wire pcn_sat_keep = pcn_sat_q && !clr_i && !load_i;
  wire pcn_sat_d = pcn_sat_keep || (pcn_sum[W] && sat_i);

  always @(*) begin : p_next
    pcn_cnt_d = pcn_sum[W-1:0];
    if ((pcn_sum[W] && sat_i) || pcn_sat_keep) begin
      pcn_cnt_d = ALL_ONES;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_cnt
    if (!rst_ni) begin
      pcn_cnt_q <= CLR_VAL;
      pcn_sat_q <= 1'b0;
    end else begin
      pcn_cnt_q <= pcn_cnt_d;
      pcn_sat_q <= pcn_sat_d;
    end
  end

  // Snapshot copy: reset to the clear value (reads as a snapshot taken at reset), loaded by a
  // snapshot.
  always @(posedge clk_i or negedge rst_ni) begin : p_snap
    if (!rst_ni) begin
      pcn_snap_q <= CLR_VAL;
    end else if (snap_i) begin
      pcn_snap_q <= pcn_cnt_q;
    end
  end

  assign snap_o = pcn_snap_q;
  assign cnt_o  = pcn_cnt_q;
  assign ovf_o  = pcn_sum[W] && !pcn_sat_keep;

endmodule

`default_nettype wire
