// hk_timestamp: the shared fabric time base. A free-running W-bit count of clock cycles, reset
// to 0, +1 in every cycle, wrapping at 2**W. The fault log, the performance monitor and the
// trace take their timestamps from the one instance in hk_xbar (top_time).
// Latency: time_o is a register; in the first cycle after reset release it reads 0.
// Handshakes: none.
// Parameters: W >= 1.
`default_nettype none

module hk_timestamp #(
    parameter integer W = 32
) (
    input  wire         clk_i,   // clock
    input  wire         rst_ni,  // asynchronous reset, active low
    output wire [W-1:0] time_o   // cycles since reset, modulo 2**W
);

  localparam [W-1:0] ONE = {{(W - 1) {1'b0}}, 1'b1};

  generate
    if (W < 1) begin : g_err_w
      initial begin
        $display("ERROR: hk_timestamp: W = %0d must be at least 1", W);
        $finish;
      end
    end
  endgenerate

  reg [W-1:0] tsc_q;

  always @(posedge clk_i or negedge rst_ni) begin : p_count
    if (!rst_ni) begin
      tsc_q <= {W{1'b0}};
    end else begin
      tsc_q <= tsc_q + ONE;
    end
  end

  assign time_o = tsc_q;

endmodule

`default_nettype wire
