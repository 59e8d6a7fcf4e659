// hk_dbg_mux: binary multiplexer tree of the debug manager's buffers: out_o is entry sel_i of
// the 2**SEL_W entries of in_i (entry k at bits [k*W +: W]).
// Function: SEL_W levels of two-input multiplexers; the level next to the output is steered by
// sel_i[SEL_W-1], the level next to the inputs by sel_i[0]. Written as a tree so that the depth
// is SEL_W two-input multiplexers whatever the synthesis tool does with a priority chain.
// Latency: combinational (the users register the output).
// Handshakes: none.
// Parameters: W >= 1, SEL_W 1..8.
`default_nettype none

module hk_dbg_mux #(
    parameter integer W     = 32,
    parameter integer SEL_W = 4
) (
    // Select and entries
    sel_i,
    in_i,
    // Selected entry
    out_o
);

  localparam integer N = 1 << SEL_W;

  // Select and entries
  input wire [SEL_W-1:0] sel_i;  // entry index
  input wire [N*W-1:0] in_i;  // entries, entry 0 in the least significant bits
  // Selected entry
  output wire [W-1:0] out_o;  // entry sel_i

  // Parameter checks.
  generate
    if (W < 1) begin : g_err_w
      initial begin
        $display("ERROR: hk_dbg_mux: W = %0d must be at least 1", W);
        $finish;
      end
    end
    if ((SEL_W < 1) || (SEL_W > 8)) begin : g_err_sel_w
      initial begin
        $display("ERROR: hk_dbg_mux: SEL_W = %0d is outside 1..8", SEL_W);
        $finish;
      end
    end
  endgenerate

  // Tree nodes in heap order: node 1 is the output, nodes 2j and 2j+1 feed node j, nodes N to
  // 2N-1 are the entries. Node j at depth d (2**d <= j < 2**(d+1)) is steered by
  // sel_i[SEL_W-1-d].
  wire [2*N*W-1:W] dbx_node;

  assign dbx_node[N*W+:N*W] = in_i;

  genvar d;
  genvar i;
  generate
    for (d = 0; d < SEL_W; d = d + 1) begin : g_level
      for (i = 0; i < (1 << d); i = i + 1) begin : g_node
        assign dbx_node[((1<<d)+i)*W+:W] = sel_i[SEL_W-1-d] ?
            dbx_node[(2*((1<<d)+i)+1)*W+:W] : dbx_node[(2*((1<<d)+i))*W+:W];
      end
    end
  endgenerate

  assign out_o = dbx_node[W+:W];

endmodule

`default_nettype wire
