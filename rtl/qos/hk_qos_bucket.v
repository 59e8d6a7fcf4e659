// hk_qos_bucket: one token bucket of the QoS regulator (QoS regulator page, "Token buckets").
// Function: a signed level L, a 16-bit fraction F and a registered integer refill K. Each cycle
// of an active bucket: {c, F} <= F + RATE_FRAC; K <= RATE_INT + c; L <= min(L + K - debit, D),
// debit = the request's cost in an admission cycle. An inactive bucket loads L = D, F = K = 0.
// Cost: BYTES = 1: (len + 1) << size bytes; BYTES = 0: one transaction.
// cover_o = !active || L >= D || L >= cost, from registers only: "L >= cost" is precomputed for
// the request at the gate into a register (bkt_holds_q), valid in the next cycle if that
// request waits there (wait_i); a byte bucket also covers any request when L >= 2^15 (the
// largest cost). So no path runs from len/size to cover_o.
// Latency: an admission in cycle n is in the level from cycle n + 1 on; a request that the
// bucket holds but that is not full is covered from its second cycle at the gate on.
// Handshakes: none; adm_i is the channel's admission (its handshake at the regulator), wait_i
// says that the request at the gate was there in the previous cycle and was not admitted.
// Parameters: DEPTH_W >= 1; LVL_W = DEPTH_W + 2, and at least 17 for a byte bucket (a cost of
// 256 << 7 must fit below the sign).
`default_nettype none

module hk_qos_bucket #(
    parameter integer BYTES   = 1,
    parameter integer DEPTH_W = 20,
    parameter integer LVL_W   = 22
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Configuration (registers of the register block)
    active_i,
    rate_i,
    depth_i,
    // Request at the gate
    len_i,
    size_i,
    wait_i,
    cover_o,
    adm_i,
    // Status
    level_o
);

  `include "hk_qos.vh"

  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  input wire active_i;  // enabled and rate not 0
  input wire [HK_QOS_RATE_W-1:0] rate_i;  // tokens per cycle, 8.16 fixed point
  input wire [DEPTH_W-1:0] depth_i;  // bucket depth D
  input wire [7:0] len_i;  // AxLEN (byte bucket only)
  input wire [2:0] size_i;  // AxSIZE (byte bucket only)
  input wire wait_i;  // the request at the gate waited there in the previous cycle
  output wire cover_o;  // the bucket lets the request go
  input wire adm_i;  // the channel admits the request this cycle
  output wire [LVL_W-1:0] level_o;  // level L, signed

  localparam integer MAG_W = LVL_W - 1;  // magnitude bits of a non-negative level

  // Parameter checks.
  generate
    if (DEPTH_W < 1) begin : g_err_depth_w
      initial begin
        $display("ERROR: hk_qos_bucket: DEPTH_W = %0d must be at least 1", DEPTH_W);
        $finish;
      end
    end
    if ((LVL_W != DEPTH_W + 2) || ((BYTES != 0) && (LVL_W < 17))) begin : g_err_lvl_w
      initial begin
        $display("ERROR: hk_qos_bucket: LVL_W = %0d must be DEPTH_W + 2 (at least 17 for bytes)",
                 LVL_W);
        $finish;
      end
    end
  endgenerate

  reg  [        LVL_W-1:0] bkt_lvl_d;
  reg  [        LVL_W-1:0] bkt_lvl_q;
  reg  [HK_QOS_FRAC_W-1:0] bkt_frac_d;
  reg  [HK_QOS_FRAC_W-1:0] bkt_frac_q;
  reg  [ HK_QOS_INC_W-1:0] bkt_inc_d;
  reg  [ HK_QOS_INC_W-1:0] bkt_inc_q;

  wire [        LVL_W-1:0] bkt_depth;  // D as a signed level
  wire [        LVL_W-1:0] bkt_inc;  // K as a signed level
  wire [        LVL_W-1:0] bkt_neg_cost;  // -cost, signed
  wire                     bkt_full;  // L >= D
  wire                     bkt_holds;  // L >= cost
  wire [        LVL_W-1:0] bkt_sum;  // L + K
  wire [        LVL_W-1:0] bkt_sum_adm;  // L + K - cost
  wire [        LVL_W-1:0] bkt_over;  // Q = L + K - D
  wire                     bkt_clamp;  // L + K >= D: no debit, clamp to D
  wire                     bkt_clamp_adm;  // L + K - cost >= D: debit, clamp to D

  assign bkt_depth = {{(LVL_W - DEPTH_W) {1'b0}}, depth_i};
  assign bkt_inc   = {{(LVL_W - HK_QOS_INC_W) {1'b0}}, bkt_inc_q};

  // "value >= cost" of a signed value, without forming the cost: for a byte bucket,
  // v >= (len + 1) << size is (v >> size) > len for v >= 0, because the cost is a multiple of
  // 2^size; for a transaction bucket it is v >= 1.
  function automatic covers_cost;
    input [LVL_W-1:0] v;
    input [7:0] len;
    input [2:0] size;
    reg [MAG_W-1:0] shifted;
    begin
      if (BYTES != 0) begin
        shifted = v[MAG_W-1:0] >> size;
        covers_cost = !v[LVL_W-1] && ((|shifted[MAG_W-1:8]) || (shifted[7:0] > len));
      end else begin
        covers_cost = !v[LVL_W-1] && (|v[MAG_W-1:0]);
      end
    end
  endfunction

  // -cost: -(len + 1) << size = (~len sign-extended) << size, no increment; -1 for a
  // transaction.
  generate
    if (BYTES != 0) begin : g_cost_bytes
      wire [LVL_W-1:0] bkt_neg_len = {{(LVL_W - 8) {1'b1}}, ~len_i};
      assign bkt_neg_cost = bkt_neg_len << size_i;
    end else begin : g_cost_txns
      // A transaction costs 1 whatever its length: the request fields have no load.
      (* maybe_unused *)
      wire [10:0] bkt_unused_req = {len_i, size_i};
      assign bkt_neg_cost = {LVL_W{1'b1}};
    end
  endgenerate

  // Gate: from registers only. A byte bucket's "L >= cost" for the request at the gate is the
  // register computed in the cycle before (valid when that request waited, wait_i); a level of
  // at least 2^15 covers any cost (at most 256 << 7). A transaction costs 1: L >= 1.
  assign bkt_full = !bkt_lvl_q[LVL_W-1] && (bkt_lvl_q >= bkt_depth);
  generate
    if (BYTES != 0) begin : g_holds_bytes
      reg bkt_holds_d;  // next cycle's L >= cost of the request now at the gate
      reg bkt_holds_q;

      // Next cycle's level without an admission (the request waits only if it is not admitted
      // now) is min(L + K, D) (D while inactive), and min(a, D) >= cost is a >= cost and
      // D >= cost: two compares in parallel, without the clamp's three-operand sum.
      always @(*) begin : p_holds_next
        bkt_holds_d = covers_cost(bkt_depth, len_i, size_i) &&
            (!active_i || covers_cost(bkt_sum, len_i, size_i));
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bkt_holds_q <= 1'b0;
        end else begin
          bkt_holds_q <= bkt_holds_d;
        end
      end

      assign bkt_holds = (wait_i && bkt_holds_q) ||
          (!bkt_lvl_q[LVL_W-1] && (|bkt_lvl_q[MAG_W-1:HK_QOS_COST_MAX_LOG2]));
    end else begin : g_holds_txns
      // A transaction bucket's cover needs no precompute.
      (* maybe_unused *)
      wire bkt_unused_wait = wait_i;
      assign bkt_holds = covers_cost(bkt_lvl_q, 8'd0, 3'd0);
    end
  endgenerate
  assign cover_o = !active_i || bkt_holds || bkt_full;

  // Update: the three sums in parallel; Q and its clamp flags from registers and the request.
  assign bkt_sum = bkt_lvl_q + bkt_inc;
  assign bkt_sum_adm = bkt_lvl_q + bkt_inc + bkt_neg_cost;
  assign bkt_over = bkt_lvl_q + bkt_inc - bkt_depth;
  assign bkt_clamp = !bkt_over[LVL_W-1];
  assign bkt_clamp_adm = covers_cost(bkt_over, len_i, size_i);

  always @(*) begin : p_level_next
    if (!active_i) begin
      bkt_lvl_d = bkt_depth;
    end else if (adm_i) begin
      bkt_lvl_d = bkt_clamp_adm ? bkt_depth : bkt_sum_adm;
    end else begin
      bkt_lvl_d = bkt_clamp ? bkt_depth : bkt_sum;
    end
  end

  // Fraction accumulator and the integer refill of the next cycle.
  always @(*) begin : p_refill_next
    reg [HK_QOS_FRAC_W:0] frac_sum;
    frac_sum = {1'b0, bkt_frac_q} + {1'b0, rate_i[HK_QOS_FRAC_W-1:0]};
    if (!active_i) begin
      bkt_frac_d = {HK_QOS_FRAC_W{1'b0}};
      bkt_inc_d  = {HK_QOS_INC_W{1'b0}};
    end else begin
      bkt_frac_d = frac_sum[HK_QOS_FRAC_W-1:0];
      bkt_inc_d  = {1'b0, rate_i[HK_QOS_RATE_W-1:HK_QOS_FRAC_W]} +
          {{(HK_QOS_INC_W - 1) {1'b0}}, frac_sum[HK_QOS_FRAC_W]};
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bkt_lvl_q  <= {LVL_W{1'b0}};
      bkt_frac_q <= {HK_QOS_FRAC_W{1'b0}};
      bkt_inc_q  <= {HK_QOS_INC_W{1'b0}};
    end else begin
      bkt_lvl_q  <= bkt_lvl_d;
      bkt_frac_q <= bkt_frac_d;
      bkt_inc_q  <= bkt_inc_d;
    end
  end

  assign level_o = bkt_lvl_q;

endmodule

`default_nettype wire
