// hk_sub_range: line range of one AXI request, for the in-flight tracker hk_sub_track.
// Function: from AxADDR, AxLEN, AxSIZE and AxBURST, the burst's byte range (INCR: AxADDR
// aligned to AxSIZE up to that plus (AxLEN + 1) << AxSIZE minus one; WRAP: the wrap container;
// FIXED: one transfer) given as its page tag, its first and last 64-byte line in the page, and
// a wild flag for a burst that passes its page's end (illegal in AXI; it overlaps every range).
// The tag is the page number AxADDR[ADDR_W-1:12] folded by XOR into TAG_W bits (no fold when
// TAG_W is the page number's width): equal pages give equal tags, so an overlap is never missed.
// Latency: combinational (a shift, a 16-bit add of the offset and the span, a page-number XOR).
// Handshakes: none.
// Parameters: ADDR_W 13..64; TAG_W 1..ADDR_W-12 (checked by hk_sub_track).
`default_nettype none

module hk_sub_range #(
    parameter integer ADDR_W = 32,
    parameter integer TAG_W  = 20
) (
    // The request
    input  wire [ADDR_W-1:0] addr_i,   // AxADDR
    input  wire [       7:0] len_i,    // AxLEN
    input  wire [       2:0] size_i,   // AxSIZE
    input  wire [       1:0] burst_i,  // AxBURST
    // Its range
    output wire [ TAG_W-1:0] tag_o,    // page tag
    output wire [       5:0] first_o,  // first 64-byte line in the page
    output wire [       5:0] last_o,   // last 64-byte line in the page
    output wire              wild_o    // the burst passes its page's end
);

  `include "hk_axi_defs.vh"
  `include "hk_sub.vh"

  // Page-number chunks of TAG_W bits folded into the tag (the last one zero-extended).
  localparam integer FOLD_N = (HK_TRK_PAGE_W + TAG_W - 1) / TAG_W;
  localparam integer FOLD_PAD_W = FOLD_N * TAG_W;
  // Offset arithmetic: the span of a burst is at most 256 transfers of 128 bytes (15 bits); the
  // sum of a 12-bit offset and a 15-bit span fits 16 bits.
  localparam integer SPAN_W = 15;
  localparam integer SUM_W = 16;

  // ---------------------------------------------------------------------------------------
  // Offset range in the page.
  // ---------------------------------------------------------------------------------------
  // rng_smask: the bytes of one transfer below its alignment; rng_span: the burst's extent in
  // bytes minus one (one transfer for FIXED); WRAP aligns the start to the whole span.
  wire [SPAN_W-1:0] rng_smask = ~({SPAN_W{1'b1}} << size_i);
  wire [SPAN_W-1:0] rng_span = (burst_i == HK_BURST_FIXED) ? rng_smask :
                               (({7'd0, len_i} << size_i) | rng_smask);
  wire [HK_TRK_PAGE_LSB-1:0] rng_align = (burst_i == HK_BURST_WRAP) ?
                                         rng_span[HK_TRK_PAGE_LSB-1:0] :
                                         rng_smask[HK_TRK_PAGE_LSB-1:0];
  wire [HK_TRK_PAGE_LSB-1:0] rng_start = addr_i[HK_TRK_PAGE_LSB-1:0] & ~rng_align;
  // The last byte's offset below its line is not needed: the granule is the line.
  /* verilator lint_off UNUSEDSIGNAL */
  (* maybe_unused *)
  wire [SUM_W-1:0] rng_end = {{(SUM_W - HK_TRK_PAGE_LSB) {1'b0}}, rng_start} +
                             {{(SUM_W - SPAN_W) {1'b0}}, rng_span};
  /* verilator lint_on UNUSEDSIGNAL */

  assign first_o = rng_start[HK_TRK_PAGE_LSB-1:HK_TRK_LINE_LSB];
  assign last_o  = rng_end[HK_TRK_PAGE_LSB-1:HK_TRK_LINE_LSB];
  assign wild_o  = |rng_end[SUM_W-1:HK_TRK_PAGE_LSB];

  // ---------------------------------------------------------------------------------------
  // Page tag: XOR of the page number's TAG_W-bit chunks.
  // ---------------------------------------------------------------------------------------
  wire [FOLD_PAD_W-1:0] rng_page;
  reg  [     TAG_W-1:0] rng_tag;

  generate
    if (FOLD_PAD_W > HK_TRK_PAGE_W) begin : g_page_pad
      assign rng_page = {{(FOLD_PAD_W - HK_TRK_PAGE_W) {1'b0}}, addr_i[ADDR_W-1:HK_TRK_PAGE_LSB]};
    end else begin : g_page_exact
      assign rng_page = addr_i[ADDR_W-1:HK_TRK_PAGE_LSB];
    end
  endgenerate

  always @(*) begin : p_fold
    integer k;
    rng_tag = {TAG_W{1'b0}};
    for (k = 0; k < FOLD_N; k = k + 1) begin
      rng_tag = rng_tag ^ rng_page[k*TAG_W+:TAG_W];
    end
  end

  assign tag_o = rng_tag;

endmodule

`default_nettype wire
