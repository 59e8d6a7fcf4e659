// hk_arb_prio: AxQOS priority of one arbiter channel (second level).
// Function: top_o[m] is set when manager m requests and, with qos_en_i, no other requester has
// a higher AxQOS; without qos_en_i every requester is set. At least one bit is set whenever a
// request is present (the requesters at the highest AxQOS).
// Latency: combinational.
// Timing: every pairwise compare qos[m] >= qos[n] runs in parallel (NUM_MGR x NUM_MGR 4-bit
// compares), then an AND over n per m: a tree of about 5 gate levels, independent of the 16
// priority levels and without a chain over the managers.
// Parameters: NUM_MGR 1..9.
`default_nettype none

module hk_arb_prio #(
    parameter integer NUM_MGR = 2
) (
    // Requests
    input  wire [  NUM_MGR-1:0] req_valid_i,  // requests
    input  wire [NUM_MGR*4-1:0] req_qos_i,    // AxQOS of each request
    input  wire                 qos_en_i,     // 1: AxQOS priority; 0: equal priority
    // Requesters at the highest AxQOS
    output wire [  NUM_MGR-1:0] top_o         // requesters at the highest requesting AxQOS
);

  // Parameter checks.
  generate
    if ((NUM_MGR < 1) || (NUM_MGR > 9)) begin : g_err_num_mgr
      initial begin
        $display("ERROR: hk_arb_prio: NUM_MGR = %0d must be 1..9", NUM_MGR);
        $finish;
      end
    end
  endgenerate

  reg [NUM_MGR-1:0] prio_top;

  // m is at the top when every other requester n has an AxQOS of at most m's.
  always @(*) begin : p_top
    integer m;
    integer n;
    reg     not_below;
    for (m = 0; m < NUM_MGR; m = m + 1) begin
      not_below = 1'b1;
      for (n = 0; n < NUM_MGR; n = n + 1) begin
        if (n != m) begin
          not_below = not_below && (!req_valid_i[n] || (req_qos_i[m*4+:4] >= req_qos_i[n*4+:4]));
        end
      end
      prio_top[m] = req_valid_i[m] && (!qos_en_i || not_below);
    end
  end

  assign top_o = prio_top;

endmodule

`default_nettype wire
