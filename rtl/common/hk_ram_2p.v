// hk_ram_2p: two-port synchronous RAM (one write port, one read port, one clock), technology
// wrapper.
// Function: DEPTH words of W bits, no write mask. At a rising edge, we_i writes wdata_i to
// waddr_i and re_i reads the word at raddr_i into rdata_o. A read and a write of the same
// address at the same edge return the OLD word; the new word is readable from the next edge.
// The array has no reset: a word reads as unknown until written.
// Latency: rdata_o is valid in the cycle after a read and holds it until the next read.
// Handshakes: none; both ports are served in the cycle they are presented.
// Technology: behavioural flop array by default. With HK_TECH_ASAP7 defined, an array of more
// than 4,096 bits is built from ASAP7 fakeregfile_64x64 tiles (hk_ram_2p_asap7); smaller
// arrays stay as flops unless MACRO = 1, which maps any size to the tiles (a store that the
// requirements name a RAM whatever its size).
// Parameters: DEPTH >= 2, W >= 1, MACRO 0 (by size) or 1 (always the macro).
`default_nettype none

module hk_ram_2p #(
    parameter integer DEPTH = 64,
    parameter integer W     = 64,
    parameter integer MACRO = 0    // 1: the technology's macro whatever the size
) (
    // Clock
    input  wire                     clk_i,    // clock of both ports
    // Write port
    input  wire                     we_i,     // write this cycle
    input  wire [$clog2(DEPTH)-1:0] waddr_i,  // write address
    input  wire [            W-1:0] wdata_i,  // write data
    // Read port
    input  wire                     re_i,     // read this cycle
    input  wire [$clog2(DEPTH)-1:0] raddr_i,  // read address
    output wire [            W-1:0] rdata_o   // read data, one cycle after the read
);

`ifdef HK_TECH_ASAP7
  localparam integer FLOP_MAX_BITS = 4096;  // the flow maps no larger array to flops
  localparam integer USE_MACRO = ((MACRO == 1) || (DEPTH * W > FLOP_MAX_BITS)) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  // Parameter checks.
  generate
    if (DEPTH < 2) begin : g_err_depth
      initial begin
        $display("ERROR: hk_ram_2p: DEPTH = %0d must be at least 2", DEPTH);
        $finish;
      end
    end
    if ((MACRO != 0) && (MACRO != 1)) begin : g_err_macro
      initial begin
        $display("ERROR: hk_ram_2p: MACRO = %0d must be 0 or 1", MACRO);
        $finish;
      end
    end
    if (W < 1) begin : g_err_w
      initial begin
        $display("ERROR: hk_ram_2p: W = %0d must be at least 1", W);
        $finish;
      end
    end
  endgenerate

  generate
    if (USE_MACRO == 0) begin : g_flops
      reg [W-1:0] ram_mem_q[0:DEPTH-1];
      reg [W-1:0] ram_rdata_q;

      always @(posedge clk_i) begin
        if (we_i) begin
          ram_mem_q[waddr_i] <= wdata_i;
        end
      end

      // Non-blocking assignments: a read at the edge of a write to the same word sees the
      // old word.
      always @(posedge clk_i) begin
        if (re_i) begin
          ram_rdata_q <= ram_mem_q[raddr_i];
        end
      end

      assign rdata_o = ram_rdata_q;
    end else begin : g_macro
`ifdef HK_TECH_ASAP7
      hk_ram_2p_asap7 #(
          .DEPTH (DEPTH),
          .ADDR_W($clog2(DEPTH)),
          .W     (W)
      ) u_tiles (
          .clk_i  (clk_i),
          .we_i   (we_i),
          .waddr_i(waddr_i),
          .wdata_i(wdata_i),
          .re_i   (re_i),
          .raddr_i(raddr_i),
          .rdata_o(rdata_o)
      );
`endif
    end
  endgenerate

endmodule

`default_nettype wire
