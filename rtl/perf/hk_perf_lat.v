// hk_perf_lat: per-transaction latency of one manager port (doc/units/perf.rst, "Transaction
// latency"). Read: cycles from the AR handshake to the RLAST handshake of that read at the
// manager port's fabric-side AXI (mgc); write: from the AW handshake to the B handshake. Exact:
// the issue times are kept per reorder tag (hk_perf_lat_dir, one per direction). The R beats
// of an atomic with read data give no read latency; its B gives its write latency.
// Latency: lat_*_valid_o in the cycle of the completing handshake (combinational from it);
// lat_*_cycles_o from registers, saturated at 65535.
// Handshakes: none; observation only, no output reaches the fabric.
// Parameters: MAX_OUT_RD, MAX_OUT_WR >= 1; TAG_RD_W, TAG_WR_W = max(1, clog2(MAX_OUT_*));
// TIME_W 17..32; SLICE: the manager port's slice modes {R, AR, B, W, AW}; AW, B, AR and R must
// be full (two entries, the FIFO depth the unit mirrors).
`default_nettype none

module hk_perf_lat #(
    parameter integer       MAX_OUT_RD = 4,
    parameter integer       MAX_OUT_WR = 4,
    parameter integer       TAG_RD_W   = 2,
    parameter integer       TAG_WR_W   = 2,
    parameter integer       TIME_W     = 32,
    parameter         [4:0] SLICE      = 5'b11111
) (
    // Clock and reset
    input  wire                clk_i,            // fabric clock
    input  wire                rst_ni,           // asynchronous reset, active low
    // Time base
    input  wire [  TIME_W-1:0] time_i,           // shared fabric-cycle count
    // Manager port, fabric-side AXI (observation point)
    input  wire                ar_valid_i,       // ARVALID
    input  wire                ar_ready_i,       // ARREADY
    input  wire                r_valid_i,        // RVALID
    input  wire                r_ready_i,        // RREADY
    input  wire                r_last_i,         // RLAST
    input  wire                aw_valid_i,       // AWVALID
    input  wire                aw_ready_i,       // AWREADY
    input  wire                b_valid_i,        // BVALID
    input  wire                b_ready_i,        // BREADY
    // Manager node: reorder tags
    input  wire                rd_alloc_i,       // the read remapper accepts an AR
    input  wire [TAG_RD_W-1:0] rd_alloc_tag_i,   // its read tag
    input  wire                r_last_in_i,      // an RLAST beat enters the R slice
    input  wire                r_read_in_i,      // ... of a read (0: an atomic's)
    input  wire [TAG_RD_W-1:0] r_tag_in_i,       // the read's tag
    input  wire                wr_alloc_i,       // the write remapper accepts an AW
    input  wire [TAG_WR_W-1:0] wr_alloc_tag_i,   // its write tag
    input  wire                b_in_i,           // a B enters the B slice
    input  wire [TAG_WR_W-1:0] b_tag_in_i,       // its write tag
    // Latency
    output wire                lat_rd_valid_o,   // a read completes (RLAST handshake)
    output wire [        15:0] lat_rd_cycles_o,  // its latency, saturated
    output wire                lat_wr_valid_o,   // a write completes (B handshake)
    output wire [        15:0] lat_wr_cycles_o   // its latency, saturated
);

  `include "hk_axi_defs.vh"
  `include "hk_perf.vh"

  localparam integer SLICE_AW = 0;
  localparam integer SLICE_B = 2;
  localparam integer SLICE_AR = 3;
  localparam integer SLICE_R = 4;

  // Parameter checks.
  generate
    if (!SLICE[SLICE_AW] || !SLICE[SLICE_B] || !SLICE[SLICE_AR] || !SLICE[SLICE_R])
    begin : g_err_slice
      initial begin
        $display("ERROR: hk_perf_lat: SLICE = %b must have AW, B, AR and R full", SLICE);
        $finish;
      end
    end
  endgenerate

  hk_perf_lat_dir #(
      .MAX_OUT(MAX_OUT_RD),
      .TAG_W  (TAG_RD_W),
      .TIME_W (TIME_W),
      .DEPTH  (HK_PERF_LAT_FIFO_DEPTH)
  ) u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .time_i       (time_i),
      .req_i        (ar_valid_i && ar_ready_i),
      .alloc_i      (rd_alloc_i),
      .alloc_tag_i  (rd_alloc_tag_i),
      .cpl_in_i     (r_last_in_i),
      .cpl_in_flag_i(r_read_in_i),
      .cpl_in_tag_i (r_tag_in_i),
      .cpl_out_i    (r_valid_i && r_ready_i && r_last_i),
      .cpl_valid_o  (lat_rd_valid_o),
      .cpl_cycles_o (lat_rd_cycles_o)
  );

  hk_perf_lat_dir #(
      .MAX_OUT(MAX_OUT_WR),
      .TAG_W  (TAG_WR_W),
      .TIME_W (TIME_W),
      .DEPTH  (HK_PERF_LAT_FIFO_DEPTH)
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .time_i       (time_i),
      .req_i        (aw_valid_i && aw_ready_i),
      .alloc_i      (wr_alloc_i),
      .alloc_tag_i  (wr_alloc_tag_i),
      .cpl_in_i     (b_in_i),
      .cpl_in_flag_i(1'b1),
      .cpl_in_tag_i (b_tag_in_i),
      .cpl_out_i    (b_valid_i && b_ready_i),
      .cpl_valid_o  (lat_wr_valid_o),
      .cpl_cycles_o (lat_wr_cycles_o)
  );

endmodule

`default_nettype wire
