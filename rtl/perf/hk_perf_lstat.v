// hk_perf_lstat: latency statistics of one counter group: the 48-bit sum of the latencies and
// their minimum and maximum (doc/units/perf.rst, "Latency histogram and statistics").
// Function: on lat_valid_i the sum adds lat_i, the minimum and maximum take lat_i if it is
// lower / higher. The sum is a 32-bit lower part whose carry is registered into a 16-bit upper
// part in the next cycle (value = {hi, lo} + carry x 2**32; sum_hi_o adds the pending carry).
// Clear: sum 0, minimum 0xFFFF, maximum 0 (then this cycle's latency); loads replace LAT_SUM_LO
// (sum [31:0]), LAT_SUM_HI (sum [47:32], dropping the pending carry) or LAT_MINMAX ({max,
// min}). Overflow ("Counters, width and overflow"): a carry of the lower part reaches the upper
// part at most every 2**16 cycles, so the carry pending from the cycle before is 0 whenever
// the lower part can carry or reach all ones: with sat_i = 0 ovf_o marks a lower carry while
// the upper part is all ones (the sum wraps); with sat_i = 1 the sum stops at all ones and
// ovf_o marks the add that takes it there; a sum at all ones keeps its value.
// Latency: updates visible in the next cycle (the carry one more, sum_hi_o includes it).
// Timing: a 32-bit add, a 16-bit increment and two 16-bit compares, each from registers.
// Parameters: none (widths from hk_perf.vh).
`default_nettype none

module hk_perf_lstat (
    input  wire        clk_i,        // fabric clock
    input  wire        rst_ni,       // asynchronous reset, active low
    input  wire        lat_valid_i,  // a latency of the group (registered upstream)
    input  wire [15:0] lat_i,        // its cycles
    input  wire        clr_i,        // clear
    input  wire        load_lo_i,    // load sum [31:0]
    input  wire        load_hi_i,    // load sum [47:32]
    input  wire        load_mm_i,    // load {max, min}
    input  wire [31:0] load_data_i,  // load value
    input  wire        sat_i,        // 1: saturate, 0: wrap
    output wire [31:0] sum_lo_o,     // sum [31:0]
    output wire [15:0] sum_hi_o,     // sum [47:32], with the pending carry
    output wire [31:0] mm_o,         // {max, min}
    output wire        ovf_o         // this add overflowed
);

  localparam [15:0] MIN_CLR = 16'hFFFF;
  localparam [15:0] MAX_CLR = 16'h0000;
  localparam [31:0] LO_ONES = 32'hFFFF_FFFF;
  localparam [15:0] HI_ONES = 16'hFFFF;

  reg  [31:0] pls_lo_q;
  reg  [31:0] pls_lo_d;
  reg  [15:0] pls_hi_q;
  reg         pls_c_q;  // carry from the lower part, pending for the upper part
  reg         pls_c_d;
  reg         pls_ovf;
  reg  [15:0] pls_min_q;
  reg  [15:0] pls_min_d;
  reg  [15:0] pls_max_q;
  reg  [15:0] pls_max_d;
  reg  [31:0] pls_lo_base;
  reg  [15:0] pls_hi_base;
  reg  [31:0] pls_mm_base;
  wire [32:0] pls_lo_sum;

  // Bases of this cycle's update: load, clear or the registers.
  always @(*) begin : p_base
    pls_lo_base = pls_lo_q;
    pls_hi_base = pls_hi_q;
    pls_mm_base = {pls_max_q, pls_min_q};
    if (clr_i) begin
      pls_lo_base = 32'd0;
      pls_hi_base = 16'd0;
      pls_mm_base = {MAX_CLR, MIN_CLR};
    end
    if (load_lo_i) begin
      pls_lo_base = load_data_i;
    end
    if (load_hi_i) begin
      pls_hi_base = load_data_i[15:0];
    end
    if (load_mm_i) begin
      pls_mm_base = load_data_i;
    end
  end

  // The pending carry belongs to the old upper part: dropped by a clear or an upper load.
  wire pls_keep_c = pls_c_q && !clr_i && !load_hi_i;
  wire [15:0] pls_hi_next = pls_hi_base + {15'd0, pls_keep_c};
  // The upper part is all ones and no carry is pending (a pending carry means the lower part
  // carried one cycle ago and is far below all ones).
  wire pls_hi_ones = (pls_hi_base == HI_ONES) && !pls_keep_c;
  wire pls_at_ones = pls_hi_ones && (pls_lo_base == LO_ONES);

  assign pls_lo_sum = {1'b0, pls_lo_base} + {17'd0, lat_valid_i ? lat_i : 16'd0};

  always @(*) begin : p_sum_next
    pls_lo_d = pls_lo_sum[31:0];
    pls_c_d  = pls_lo_sum[32];
    pls_ovf  = pls_lo_sum[32] && pls_hi_ones;
    if (sat_i && pls_hi_ones && (pls_lo_sum[32] || (pls_lo_sum[31:0] == LO_ONES))) begin
      pls_lo_d = LO_ONES;
      pls_c_d  = 1'b0;
      pls_ovf  = !pls_at_ones;
    end
  end

  always @(*) begin : p_minmax_next
    pls_min_d = pls_mm_base[15:0];
    pls_max_d = pls_mm_base[31:16];
    if (lat_valid_i && (lat_i < pls_mm_base[15:0])) begin
      pls_min_d = lat_i;
    end
    if (lat_valid_i && (lat_i > pls_mm_base[31:16])) begin
      pls_max_d = lat_i;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      pls_lo_q  <= 32'd0;
      pls_hi_q  <= 16'd0;
      pls_c_q   <= 1'b0;
      pls_min_q <= MIN_CLR;
      pls_max_q <= MAX_CLR;
    end else begin
      pls_lo_q  <= pls_lo_d;
      pls_hi_q  <= pls_hi_next;
      pls_c_q   <= pls_c_d;
      pls_min_q <= pls_min_d;
      pls_max_q <= pls_max_d;
    end
  end

  assign sum_lo_o = pls_lo_q;
  assign sum_hi_o = pls_hi_q + {15'd0, pls_c_q};
  assign mm_o     = {pls_max_q, pls_min_q};
  assign ovf_o    = pls_ovf;

endmodule

`default_nettype wire
