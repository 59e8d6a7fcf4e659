// hk_remap_skid: second entry of the ID remapper's output, which makes the remapper output a
// two-entry skid buffer whose ready is a register.
// Function: the remapper's output register is the first entry. While the skid entry is empty,
// the first entry passes straight through to out_* (no register between them); a request that
// the downstream does not take in its cycle moves into the skid entry, and the remapper may
// load its next request behind it. While the skid entry is full, out_* shows it and the
// remapper's output register holds.
// Latency: zero cycles (out_* follows in_* while the skid entry is empty); no added cycle.
// Handshakes: in_ready_o = !skid full, a register: the downstream's ready (the crossbar grant)
// reaches only the skid flag and out_*'s select, never the remapper's table, the reorder
// allocation or the manager-port slice. out_valid_o is the OR of the skid flag and in_valid_i
// (the remapper's output register); out_data_o is stable while out_valid_o waits. Order: the
// skid entry is always older than the remapper's output register.
// Parameters: W >= 1 (rid, destination, decode error and payload of the remapper output).
`default_nettype none

module hk_remap_skid #(
    parameter integer W = 1  // request width
) (
    // Clock and reset
    input  wire         clk_i,        // fabric clock
    input  wire         rst_ni,       // asynchronous reset, active low
    // Request in: the remapper's output register
    input  wire         in_valid_i,   // request valid (a register)
    output wire         in_ready_o,   // request taken: the skid entry is empty (a register)
    input  wire [W-1:0] in_data_i,    // request
    // Request out: towards the request crossbar or the error responder
    output wire         out_valid_o,  // request valid
    input  wire         out_ready_i,  // request taken downstream
    output wire [W-1:0] out_data_o    // request
);

  // Parameter checks.
  generate
    if (W < 1) begin : g_err_w
      initial begin
        $display("ERROR: hk_remap_skid: W = %0d must be at least 1", W);
        $finish;
      end
    end
  endgenerate

  reg         rsk_valid_q;  // the skid entry holds a request
  reg         rsk_valid_d;
  reg [W-1:0] rsk_data_q;  // the skid entry's request (no reset: read only while valid)

  // The skid entry fills when the remapper's request is not taken downstream while the entry
  // is empty, and empties when its own request is taken.
  always @(*) begin : p_skid_next
    rsk_valid_d = rsk_valid_q;
    if (rsk_valid_q) begin
      rsk_valid_d = !out_ready_i;
    end else begin
      rsk_valid_d = in_valid_i && !out_ready_i;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      rsk_valid_q <= 1'b0;
    end else begin
      rsk_valid_q <= rsk_valid_d;
    end
  end

  // The data register loads whenever the entry is empty: its contents matter only once the
  // flag is set, which keeps the downstream ready off the wide enable.
  always @(posedge clk_i) begin : p_data_regs
    if (!rsk_valid_q) begin
      rsk_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = !rsk_valid_q;
  assign out_valid_o = rsk_valid_q || in_valid_i;
  assign out_data_o  = rsk_valid_q ? rsk_data_q : in_data_i;

endmodule

`default_nettype wire
