// hk_perf_lstat: latency statistics of one counter group: the 48-bit sum of the latencies and
// their minimum and maximum, each with its snapshot copy.
// Function: on lat_valid_i the sum adds lat_i, the minimum and maximum take lat_i if it is
// lower / higher. The sum is a 32-bit lower part whose carry is registered into a 16-bit upper
// part in the next cycle (value = {hi, lo} + carry x 2**32); the snapshot copies the lower part
// and the upper part plus the pending carry, so it is exact at the snapshot boundary. Clear:
// sum 0, minimum 0xFFFF, maximum 0 (then this cycle's latency); loads replace the strobed bytes
// of LAT_SUM_LO (sum [31:0]), LAT_SUM_HI (sum [47:32]) or LAT_MINMAX ({max, min}); a load of
// the upper part drops the pending carry of the old value. Overflow of the 48-bit sum pulses
// ovf_o in the cycle of the add that passes all ones (a lower carry while the upper part with
// its pending carry is 0xFFFF); with sat_i the sum then reads all ones from the next cycle (a
// sticky flag, cleared by a clear or a load of the sum) and stops adding.
// live_lo_o: the live sum [31:0] (all ones once saturated), as LAT_SUM_LO would read.
// Latency: updates visible in the next cycle (the carry one more).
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
    input  wire [ 3:0] load_strb_i,  // byte lanes of load_data_i to take
    input  wire        sat_i,        // 1: saturate, 0: wrap
    input  wire        snap_i,       // copy into the snapshot registers
    output wire [31:0] snap_lo_o,    // snapshot: sum [31:0]
    output wire [15:0] snap_hi_o,    // snapshot: sum [47:32]
    output wire [31:0] snap_mm_o,    // snapshot: {max, min}
    output wire [31:0] live_lo_o,    // live sum [31:0]
    output wire        ovf_o         // the sum passed all ones
);

  localparam [15:0] MIN_CLR = 16'hFFFF;
  localparam [15:0] MAX_CLR = 16'h0000;

  reg         pls_sat_q;  // saturated sum (sat_i mode), reads all ones
  reg         pls_sat_d;
  reg  [31:0] pls_lo_q;
  reg  [31:0] pls_lo_d;
  reg  [15:0] pls_hi_q;
  reg  [15:0] pls_hi_d;
  reg         pls_c_q;  // carry from the lower part, pending for the upper part
  reg  [15:0] pls_min_q;
  reg  [15:0] pls_min_d;
  reg  [15:0] pls_max_q;
  reg  [15:0] pls_max_d;
  reg  [31:0] pls_lo_base;
  reg  [15:0] pls_hi_base;
  reg  [31:0] pls_mm_base;
  wire [32:0] pls_lo_sum;
  wire [16:0] pls_hi_sum;
  wire        pls_add;
  wire        pls_ovf;  // this cycle's add passes 2**48 - 1
  reg  [31:0] pls_snap_lo_q;
  reg  [15:0] pls_snap_hi_q;
  reg  [31:0] pls_snap_mm_q;

  function [31:0] pls_merge;
    input [31:0] old;
    input [31:0] data;
    input [3:0] strb;
    integer b;
    begin
      pls_merge = old;
      for (b = 0; b < 4; b = b + 1) begin
        pls_merge[b*8+:8] = strb[b] ? data[b*8+:8] : old[b*8+:8];
      end
    end
  endfunction

  // Load values (continuous, so that the selects below hold no function call).
  wire [31:0] pls_lo_load = pls_merge(pls_lo_q, load_data_i, load_strb_i);
  wire [31:0] pls_hi_load = pls_merge({16'd0, pls_hi_q}, load_data_i, load_strb_i);
  wire [31:0] pls_mm_load = pls_merge({pls_max_q, pls_min_q}, load_data_i, load_strb_i);
  (* unused *)
  wire [15:0] pls_unused_hi_load = pls_hi_load[31:16];  // the register has 16 bits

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
      pls_lo_base = pls_lo_load;
    end
    if (load_hi_i) begin
      pls_hi_base = pls_hi_load[15:0];
    end
    if (load_mm_i) begin
      pls_mm_base = pls_mm_load;
    end
  end

  // The pending carry belongs to the old upper part: dropped by a clear or an upper load.
  wire pls_keep_c = pls_c_q && !clr_i && !load_hi_i;
  wire pls_sat_keep = pls_sat_q && !clr_i && !load_lo_i && !load_hi_i;

  assign pls_add    = lat_valid_i && !pls_sat_keep;
  assign pls_lo_sum = {1'b0, pls_lo_base} + {17'd0, pls_add ? lat_i : 16'd0};
  assign pls_hi_sum = {1'b0, pls_hi_base} + {16'd0, pls_keep_c};
  // The carry into bit 48 is decided here, not one cycle later at the upper part's increment,
  // so that the flag, the freeze and the saturation follow the add itself. An upper part that
  // wraps with the pending carry was counted at the add that made that carry.
  assign pls_ovf    = pls_lo_sum[32] && (pls_hi_sum == 17'h0_FFFF);

  always @(*) begin : p_sum_next
    pls_lo_d  = pls_lo_sum[31:0];
    pls_hi_d  = pls_hi_sum[15:0];
    pls_sat_d = pls_sat_keep || (pls_ovf && sat_i);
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
      pls_sat_q <= 1'b0;
      pls_lo_q  <= 32'd0;
      pls_hi_q  <= 16'd0;
      pls_c_q   <= 1'b0;
      pls_min_q <= MIN_CLR;
      pls_max_q <= MAX_CLR;
    end else begin
      pls_sat_q <= pls_sat_d;
      pls_lo_q  <= pls_lo_d;
      pls_hi_q  <= pls_hi_d;
      pls_c_q   <= pls_lo_sum[32];
      pls_min_q <= pls_min_d;
      pls_max_q <= pls_max_d;
    end
  end

  // Snapshot copies: reset to the clear values (a snapshot taken at reset), loaded by a
  // snapshot; the upper part with its pending carry, all ones once saturated.
  always @(posedge clk_i or negedge rst_ni) begin : p_snap
    if (!rst_ni) begin
      pls_snap_lo_q <= 32'd0;
      pls_snap_hi_q <= 16'd0;
      pls_snap_mm_q <= {MAX_CLR, MIN_CLR};
    end else if (snap_i) begin
      pls_snap_lo_q <= pls_sat_q ? 32'hFFFF_FFFF : pls_lo_q;
      pls_snap_hi_q <= pls_sat_q ? 16'hFFFF : (pls_hi_q + {15'd0, pls_c_q});
      pls_snap_mm_q <= {pls_max_q, pls_min_q};
    end
  end

  assign snap_lo_o = pls_snap_lo_q;
  assign snap_hi_o = pls_snap_hi_q;
  assign snap_mm_o = pls_snap_mm_q;
  assign live_lo_o = pls_sat_q ? 32'hFFFF_FFFF : pls_lo_q;
  assign ovf_o     = pls_ovf;

endmodule

`default_nettype wire
