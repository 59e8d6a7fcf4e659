// hk_timestamp: free-running cycle counter, the time base of the fault log, the performance
// monitor and the trace (one per block; nothing else counts time).
// Function: time_o is 0 after reset and increases by 1 at every rising clock edge; it wraps
// from 2**WIDTH-1 to 0.
// Latency: time_o is a register output; in the first cycle after reset release it reads 0.
// Handshakes: none.
// Timing: one WIDTH-bit increment between flops (a 32-bit carry chain fits the 2 ns fabric
// cycle on ASAP7 at the slow corner).
`default_nettype none

module hk_timestamp #(
    parameter integer WIDTH = 32
) (
    input  wire             clk_i,   // clock whose cycles are counted
    input  wire             rst_ni,  // asynchronous reset, active low
    output wire [WIDTH-1:0] time_o   // cycles since reset release, modulo 2**WIDTH
);

  generate
    if ((WIDTH < 2) || (WIDTH > 64)) begin : g_err_width
      initial begin
        $display("ERROR: hk_timestamp: WIDTH = %0d is outside 2..64", WIDTH);
        $finish;
      end
    end
  endgenerate

  reg [WIDTH-1:0] ts_count_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_count_q <= {WIDTH{1'b0}};
    end else begin
      ts_count_q <= ts_count_q + {{(WIDTH - 1) {1'b0}}, 1'b1};
    end
  end

  assign time_o = ts_count_q;

endmodule

`default_nettype wire
