// hk_addr_dec: address decoder of one AW or AR channel of a manager node.
// Function: rule k of NUM_RULES matches when (addr_i & RULE_MASK[k]) == RULE_BASE[k]; the
// lowest matching rule gives sub_o = RULE_SUB[k] and region_o = RULE_REGION[k]. No match sets
// err_o (decode error) with sub_o and region_o zero. Rules are checked at elaboration: a base
// has no bit outside its mask, no two rules overlap and every rule names an existing
// subordinate, so at most one rule matches and the lowest-rule priority only matters if the
// checks are bypassed.
// Structure: NUM_RULES masked compares in parallel; each match is qualified by a NOR of the
// lower matches (one-hot first match, no priority chain), and sub_o / region_o are the OR of
// the one-hot terms. Depth: one wide AND per compare, one NOR, one AND-OR.
// 4 KB crossing: cross_o is high for an INCR burst whose last byte, from the start address
// aligned down to 2**size_i, lies in another 4 KB page: (addr[11:0] | (2**size - 1)) +
// (len << size) > 4095 (a 3-level shift and one 16-bit add, parallel to the compares). WRAP and
// FIXED bursts never cross. cross_o does not depend on the rules.
// Latency: zero cycles (combinational); no clock, no handshake.
// Parameters: ADDR_W 12..64; NUM_SUB 1..8; SUB_IDX_W = max(1, clog2(NUM_SUB)); NUM_RULES >= 1;
// RULE_BASE, RULE_MASK [NUM_RULES][ADDR_W]; RULE_SUB, RULE_REGION [NUM_RULES][4].
`default_nettype none

module hk_addr_dec #(
    parameter integer                        ADDR_W      = 32,
    parameter integer                        NUM_SUB     = 1,
    parameter integer                        SUB_IDX_W   = 1,
    parameter integer                        NUM_RULES   = 1,
    parameter         [NUM_RULES*ADDR_W-1:0] RULE_BASE   = {(NUM_RULES * ADDR_W) {1'b0}},
    parameter         [NUM_RULES*ADDR_W-1:0] RULE_MASK   = {(NUM_RULES * ADDR_W) {1'b0}},
    parameter         [     NUM_RULES*4-1:0] RULE_SUB    = {(NUM_RULES * 4) {1'b0}},
    parameter         [     NUM_RULES*4-1:0] RULE_REGION = {(NUM_RULES * 4) {1'b0}}
) (
    // Address and burst in
    addr_i,
    len_i,
    size_i,
    burst_i,
    // Decode result
    sub_o,
    region_o,
    err_o,
    cross_o
);

  `include "hk_axi_defs.vh"

  // Width of one RULE_SUB / RULE_REGION field in the configuration tables.
  localparam integer RULE_FIELD_W = 4;
  localparam integer SUB_IDX_W_EXP = (NUM_SUB > 1) ? $clog2(NUM_SUB) : 1;

  // 4 KB page offset bits and the width of the crossing sum (offset + (len << size)).
  localparam integer PAGE_W = 12;
  localparam integer XSUM_W = 16;

  // Address and burst in
  input wire [ADDR_W-1:0] addr_i;  // AxADDR from the manager-port slice
  input wire [HK_LEN_W-1:0] len_i;  // AxLEN
  input wire [HK_SIZE_W-1:0] size_i;  // AxSIZE
  input wire [HK_BURST_W-1:0] burst_i;  // AxBURST
  // Decode result
  output wire [SUB_IDX_W-1:0] sub_o;  // subordinate index of the matching rule
  output wire [HK_REGION_W-1:0] region_o;  // AxREGION of the matching rule
  output wire err_o;  // no rule matches: decode error
  output wire cross_o;  // an INCR burst that crosses a 4 KB boundary

  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  genvar gi;
  genvar gj;
  generate
    if ((ADDR_W < 12) || (ADDR_W > 64)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_addr_dec: ADDR_W = %0d must be 12..64", ADDR_W);
        $finish;
      end
    end
    if ((NUM_SUB < 1) || (NUM_SUB > 8)) begin : g_err_num_sub
      initial begin
        $display("ERROR: hk_addr_dec: NUM_SUB = %0d must be 1..8", NUM_SUB);
        $finish;
      end
    end
    if (SUB_IDX_W != SUB_IDX_W_EXP) begin : g_err_sub_idx_w
      initial begin
        $display("ERROR: hk_addr_dec: SUB_IDX_W = %0d must be max(1, clog2(NUM_SUB)) = %0d",
                 SUB_IDX_W, SUB_IDX_W_EXP);
        $finish;
      end
    end
    if (NUM_RULES < 1) begin : g_err_num_rules
      initial begin
        $display("ERROR: hk_addr_dec: NUM_RULES = %0d must be at least 1", NUM_RULES);
        $finish;
      end
    end
    for (gi = 0; gi < NUM_RULES; gi = gi + 1) begin : g_chk_rule
      localparam integer SUB_VAL = {
        {(32 - RULE_FIELD_W) {1'b0}}, RULE_SUB[gi*RULE_FIELD_W+:RULE_FIELD_W]
      };
      if (SUB_VAL >= NUM_SUB) begin : g_err_rule_sub
        initial begin
          $display("ERROR: hk_addr_dec: RULE_SUB[%0d] = %0d must be below NUM_SUB = %0d", gi,
                   SUB_VAL, NUM_SUB);
          $finish;
        end
      end
      if ((RULE_BASE[gi*ADDR_W+:ADDR_W] & ~RULE_MASK[gi*ADDR_W+:ADDR_W]) != {ADDR_W{1'b0}})
      begin : g_err_rule_base
        initial begin
          $display("ERROR: hk_addr_dec: RULE_BASE[%0d] = 0x%0h has bits outside RULE_MASK 0x%0h",
                   gi, RULE_BASE[gi*ADDR_W+:ADDR_W], RULE_MASK[gi*ADDR_W+:ADDR_W]);
          $finish;
        end
      end
      for (gj = gi + 1; gj < NUM_RULES; gj = gj + 1) begin : g_chk_pair
        // Two rules overlap when some address satisfies both: their bases agree on every bit
        // that both masks compare.
        if (((RULE_BASE[gi*ADDR_W+:ADDR_W] ^ RULE_BASE[gj*ADDR_W+:ADDR_W]) &
             RULE_MASK[gi*ADDR_W+:ADDR_W] & RULE_MASK[gj*ADDR_W+:ADDR_W]) == {ADDR_W{1'b0}})
        begin : g_err_overlap
          initial begin
            $display("ERROR: hk_addr_dec: RULE %0d and RULE %0d overlap", gi, gj);
            $finish;
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Decode.
  // ---------------------------------------------------------------------------------------
  wire [            NUM_RULES-1:0] dec_match;  // rule k matches
  wire [            NUM_RULES-1:0] dec_first;  // rule k is the lowest match (one-hot or zero)
  wire [  NUM_RULES*SUB_IDX_W-1:0] dec_sub_t;  // RULE_SUB[k] where rule k is first, else 0
  wire [NUM_RULES*HK_REGION_W-1:0] dec_region_t;  // RULE_REGION[k] where first, else 0
  reg  [            SUB_IDX_W-1:0] dec_sub;
  reg  [          HK_REGION_W-1:0] dec_region;

  generate
    for (gi = 0; gi < NUM_RULES; gi = gi + 1) begin : g_rule
      localparam [ADDR_W-1:0] BASE = RULE_BASE[gi*ADDR_W+:ADDR_W];
      localparam [ADDR_W-1:0] MASK = RULE_MASK[gi*ADDR_W+:ADDR_W];
      localparam [RULE_FIELD_W-1:0] SUB_FIELD = RULE_SUB[gi*RULE_FIELD_W+:RULE_FIELD_W];
      localparam [SUB_IDX_W-1:0] SUB = SUB_FIELD[SUB_IDX_W-1:0];
      localparam [HK_REGION_W-1:0] REGION = RULE_REGION[gi*RULE_FIELD_W+:HK_REGION_W];

      assign dec_match[gi] = ((addr_i & MASK) == BASE);

      // First match: this rule matches and no lower rule does (a wide NOR, not a chain).
      if (gi == 0) begin : g_lowest
        assign dec_first[gi] = dec_match[gi];
      end else begin : g_upper
        assign dec_first[gi] = dec_match[gi] && !(|dec_match[gi-1:0]);
      end

      assign dec_sub_t[gi*SUB_IDX_W+:SUB_IDX_W] = SUB & {SUB_IDX_W{dec_first[gi]}};
      assign dec_region_t[gi*HK_REGION_W+:HK_REGION_W] = REGION & {HK_REGION_W{dec_first[gi]}};
    end
  endgenerate

  // One-hot to index: OR of the qualified rule fields.
  always @(*) begin : p_sub_or
    integer k;
    dec_sub = {SUB_IDX_W{1'b0}};
    for (k = 0; k < NUM_RULES; k = k + 1) begin
      dec_sub = dec_sub | dec_sub_t[k*SUB_IDX_W+:SUB_IDX_W];
    end
  end

  always @(*) begin : p_region_or
    integer k;
    dec_region = {HK_REGION_W{1'b0}};
    for (k = 0; k < NUM_RULES; k = k + 1) begin
      dec_region = dec_region | dec_region_t[k*HK_REGION_W+:HK_REGION_W];
    end
  end

  assign sub_o    = dec_sub;
  assign region_o = dec_region;
  assign err_o    = !(|dec_match);

  // ---------------------------------------------------------------------------------------
  // 4 KB crossing: the last byte's page offset, (offset | size mask) + (len << size), carries
  // out of the 12 offset bits. Bits above the offset are not needed.
  // ---------------------------------------------------------------------------------------
  wire [PAGE_W-1:0] dec_smask = ~({PAGE_W{1'b1}} << size_i);
  wire [PAGE_W-1:0] dec_off = addr_i[PAGE_W-1:0] | dec_smask;
  wire [XSUM_W-1:0] dec_len_sh = {{(XSUM_W - HK_LEN_W) {1'b0}}, len_i} << size_i;
  // Only the bits above the page offset are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [XSUM_W-1:0] dec_last = {{(XSUM_W - PAGE_W) {1'b0}}, dec_off} + dec_len_sh;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cross_o = (burst_i == HK_BURST_INCR) && (|dec_last[XSUM_W-1:PAGE_W]);

endmodule

`default_nettype wire
