// hk_atomic_rng: byte range of a request inside its 4 KiB page, for the atomic engine's lock.
// Function: from AxADDR, AxLEN, AxSIZE, AxBURST a superset of the request's bytes: INCR from
// AxADDR aligned to AxSIZE to that plus (AxLEN + 1) << AxSIZE minus one, WRAP the wrap
// container, FIXED one transfer; as the first and last byte offsets in the page of AxADDR, and
// a flag for a range that leaves that page (illegal in AXI; the lock counts it as overlapping
// every lock, so a burst that starts on the page before a lock and runs into it is held).
// Latency: combinational (a shift and a 16-bit adder).
// Handshakes: none.
// Parameters: none (the page offset is 12 bits).
`default_nettype none

module hk_atomic_rng (
    // The request
    input  wire [11:0] addr_lo_i,  // AxADDR[11:0]
    input  wire [ 7:0] len_i,      // AxLEN
    input  wire [ 2:0] size_i,     // AxSIZE
    input  wire [ 1:0] burst_i,    // AxBURST
    // Range
    output wire [11:0] start_o,    // first byte offset in the page
    output wire [11:0] end_o,      // last byte offset in the page (valid when wild_o is low)
    output wire        wild_o      // the range leaves the page
);

  `include "hk_axi_defs.vh"

  // Bytes of one transfer minus one, and of the burst minus one (up to 255 * 128 + 127).
  wire [14:0] rng_smask = ~({15{1'b1}} << size_i);
  wire [14:0] rng_span = (burst_i == HK_BURST_FIXED) ? rng_smask :
                         (({7'd0, len_i} << size_i) | rng_smask);
  wire [11:0] rng_align = (burst_i == HK_BURST_WRAP) ? rng_span[11:0] : rng_smask[11:0];
  wire [15:0] rng_end = {4'd0, start_o} + {1'b0, rng_span};

  assign start_o = addr_lo_i & ~rng_align;
  assign end_o   = rng_end[11:0];
  assign wild_o  = (rng_end[15:12] != 4'd0);

endmodule

`default_nettype wire
