// hk_excl_clr: clear pipeline of the exclusive monitor.
// Function: for each write forwarded by hk_excl_mon (aw_fwd_i with its address, length, size,
// burst and manager index), the byte range that the write can touch (INCR, WRAP container,
// FIXED; WSTRB not looked at) compared with every monitor's range and every parked exclusive
// read's range ([start, start | span], start aligned). Stage c1 registers the write and forms
// its start and span; stage c2 registers start and end (one adder) and compares.
// Latency: a write forwarded in cycle t is compared in cycle t+2: hit_mon_o, hit_park_o and
// wr_mgr_o are valid in that cycle (combinational from the c2 registers and the ranges at the
// inputs); the caller applies them at the end of t+2. busy_o: a write is in c1 or c2.
// Handshakes: none (one write per cycle at most, no back-pressure).
// Parameters: MGR_IDX_W >= 1; ADDR_W 16..64; NUM_MON, PARK >= 1 (checked by hk_excl_mon).
`default_nettype none

module hk_excl_clr #(
    parameter integer MGR_IDX_W = 1,
    parameter integer ADDR_W    = 32,
    parameter integer NUM_MON   = 2,
    parameter integer PARK      = 4
) (
    // Clock and reset
    input  wire                      clk_i,         // fabric clock
    input  wire                      rst_ni,        // asynchronous reset, active low
    // The write forwarded in this cycle
    input  wire                      aw_fwd_i,      // a write leaves on m_aw in this cycle
    input  wire [        ADDR_W-1:0] aw_addr_i,     // AWADDR
    input  wire [               7:0] aw_len_i,      // AWLEN
    input  wire [               2:0] aw_size_i,     // AWSIZE
    input  wire [               1:0] aw_burst_i,    // AWBURST
    input  wire [     MGR_IDX_W-1:0] aw_mgr_i,      // manager index of its fabric ID
    // Ranges compared in c2
    input  wire [NUM_MON*ADDR_W-1:0] mon_start_i,   // monitor m's start at [m*ADDR_W +: ADDR_W]
    input  wire [     NUM_MON*7-1:0] mon_span_i,    // monitor m's span (bytes - 1)
    input  wire [   PARK*ADDR_W-1:0] park_start_i,  // park entry e's start
    input  wire [        PARK*7-1:0] park_span_i,   // park entry e's span
    // Results
    output wire                      busy_o,        // a write is in c1 or c2 (clear pending)
    output wire [       NUM_MON-1:0] hit_mon_o,     // the c2 write overlaps monitor m
    output wire [          PARK-1:0] hit_park_o,    // the c2 write overlaps park entry e
    output wire [     MGR_IDX_W-1:0] wr_mgr_o       // manager index of the c2 write
);

  `include "hk_axi_defs.vh"

  localparam integer SPAN_W = 15;  // bytes - 1 of a burst: 256 beats of up to 128 bytes
  localparam integer MSPAN_W = 7;  // bytes - 1 of a monitored range: up to 128 bytes

  // 2^size - 1.
  function [SPAN_W-1:0] xc_size_mask;
    input [2:0] size;
    begin
      case (size)
        3'd0: xc_size_mask = 15'h0000;
        3'd1: xc_size_mask = 15'h0001;
        3'd2: xc_size_mask = 15'h0003;
        3'd3: xc_size_mask = 15'h0007;
        3'd4: xc_size_mask = 15'h000F;
        3'd5: xc_size_mask = 15'h001F;
        3'd6: xc_size_mask = 15'h003F;
        default: xc_size_mask = 15'h007F;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // c1: the forwarded write.
  // ---------------------------------------------------------------------------------------
  reg                 xc_valid_c1_q;
  reg                 xc_valid_c2_q;
  reg [   ADDR_W-1:0] xc_addr_c1_q;
  reg [          7:0] xc_len_c1_q;
  reg [          2:0] xc_size_c1_q;
  reg [          1:0] xc_burst_c1_q;
  reg [MGR_IDX_W-1:0] xc_mgr_c1_q;

  always @(posedge clk_i) begin
    if (aw_fwd_i) begin
      xc_addr_c1_q  <= aw_addr_i;
      xc_len_c1_q   <= aw_len_i;
      xc_size_c1_q  <= aw_size_i;
      xc_burst_c1_q <= aw_burst_i;
      xc_mgr_c1_q   <= aw_mgr_i;
    end
  end

  // Span: (len + 1) * 2^size - 1 = (len << size) | (2^size - 1); FIXED: one transfer. Start:
  // the address aligned down to the transfer size, or to the container for WRAP.
  wire [SPAN_W-1:0] xc_smask_c1 = xc_size_mask(xc_size_c1_q);
  wire [SPAN_W-1:0] xc_bspan_c1 = ({7'd0, xc_len_c1_q} << xc_size_c1_q) | xc_smask_c1;
  wire [SPAN_W-1:0] xc_span_c1 = (xc_burst_c1_q == HK_BURST_FIXED) ? xc_smask_c1 : xc_bspan_c1;
  wire [SPAN_W-1:0] xc_amask_c1 = (xc_burst_c1_q == HK_BURST_WRAP) ? xc_span_c1 : xc_smask_c1;
  wire [ADDR_W-1:0] xc_start_c1 = xc_addr_c1_q & ~{{(ADDR_W - SPAN_W) {1'b0}}, xc_amask_c1};
  wire [ADDR_W-1:0] xc_end_c1 = xc_start_c1 + {{(ADDR_W - SPAN_W) {1'b0}}, xc_span_c1};

  // ---------------------------------------------------------------------------------------
  // c2: range registered, then compared with every monitor and park entry.
  // ---------------------------------------------------------------------------------------
  reg [   ADDR_W-1:0] xc_start_c2_q;
  reg [   ADDR_W-1:0] xc_end_c2_q;
  reg [MGR_IDX_W-1:0] xc_mgr_c2_q;

  always @(posedge clk_i) begin
    if (xc_valid_c1_q) begin
      xc_start_c2_q <= xc_start_c1;
      xc_end_c2_q   <= xc_end_c1;
      xc_mgr_c2_q   <= xc_mgr_c1_q;
    end
  end

  reg [NUM_MON-1:0] xc_hit_mon;
  reg [   PARK-1:0] xc_hit_park;

  always @(*) begin : p_hit_mon
    integer i;
    reg [ADDR_W-1:0] r_start;
    reg [ADDR_W-1:0] r_end;
    for (i = 0; i < NUM_MON; i = i + 1) begin
      r_start = mon_start_i[i*ADDR_W+:ADDR_W];
      r_end = r_start | {{(ADDR_W - MSPAN_W) {1'b0}}, mon_span_i[i*MSPAN_W+:MSPAN_W]};
      xc_hit_mon[i] = xc_valid_c2_q && (xc_start_c2_q <= r_end) && (r_start <= xc_end_c2_q);
    end
  end

  always @(*) begin : p_hit_park
    integer i;
    reg [ADDR_W-1:0] r_start;
    reg [ADDR_W-1:0] r_end;
    for (i = 0; i < PARK; i = i + 1) begin
      r_start = park_start_i[i*ADDR_W+:ADDR_W];
      r_end = r_start | {{(ADDR_W - MSPAN_W) {1'b0}}, park_span_i[i*MSPAN_W+:MSPAN_W]};
      xc_hit_park[i] = xc_valid_c2_q && (xc_start_c2_q <= r_end) && (r_start <= xc_end_c2_q);
    end
  end

  assign hit_mon_o  = xc_hit_mon;
  assign hit_park_o = xc_hit_park;
  assign wr_mgr_o   = xc_mgr_c2_q;
  assign busy_o     = xc_valid_c1_q || xc_valid_c2_q;

  // ---------------------------------------------------------------------------------------
  // Control registers.
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xc_valid_c1_q <= 1'b0;
      xc_valid_c2_q <= 1'b0;
    end else begin
      xc_valid_c1_q <= aw_fwd_i;
      xc_valid_c2_q <= xc_valid_c1_q;
    end
  end

endmodule

`default_nettype wire
