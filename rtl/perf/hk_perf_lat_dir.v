// hk_perf_lat_dir: per-transaction latency of one direction of one manager port, exact, by the
// reorder unit's tags. Issue FIFO: the time of each request handshake at the observation point,
// in order, until the remapper accepts the request and allocates its tag; time table: the issue
// time per tag; completion FIFO: the issue time of each completion entering the manager-port
// response slice, in order, until it leaves the slice at the observation point.
// Function: cpl_valid_o = cpl_out_i && the head's flag (cpl_in_flag_i of that completion: 0 for
// an entry that is not a transaction of this direction, an atomic's RLAST on the read side);
// cpl_cycles_o = time_i - the head's issue time, saturated at 2**16 - 1.
// Latency: cpl_valid_o is combinational from cpl_out_i; cpl_cycles_o is a subtraction of two
// registers, formed in every cycle.
// Handshakes: none; observation only. The FIFOs mirror the manager-port slice (full mode, two
// entries), so they are never pushed while full nor popped while empty (the checker
// hk_perf_lat_dir_chk counts both sides); the FIFOs' ready and the issue FIFO's valid are
// therefore not needed.
// Timing: the table write is enabled by the tag decode; the completion lookup is an AND-OR
// mux by the tag; the subtraction starts from registers.
// Parameters: MAX_OUT >= 1 (tags), TAG_W = max(1, clog2(MAX_OUT)), TIME_W 17..32, DEPTH >= 1.
`default_nettype none

module hk_perf_lat_dir #(
    parameter integer MAX_OUT = 4,   // tags of the direction
    parameter integer TAG_W   = 2,   // tag width
    parameter integer TIME_W  = 32,  // time base width
    parameter integer DEPTH   = 2    // slice entries between the observation point and the tags
) (
    // Clock and reset
    input  wire              clk_i,          // fabric clock
    input  wire              rst_ni,         // asynchronous reset, active low
    // Time base
    input  wire [TIME_W-1:0] time_i,         // free-running fabric-cycle count
    // Request side
    input  wire              req_i,          // request handshake at the observation point
    input  wire              alloc_i,        // the remapper accepts the oldest such request
    input  wire [ TAG_W-1:0] alloc_tag_i,    // the tag it takes
    // Completion side
    input  wire              cpl_in_i,       // a completion enters the response slice
    input  wire              cpl_in_flag_i,  // ... and completes a transaction of this table
    input  wire [ TAG_W-1:0] cpl_in_tag_i,   // its tag (with cpl_in_flag_i)
    input  wire              cpl_out_i,      // a completion handshake at the observation point
    // Latency
    output wire              cpl_valid_o,    // a transaction completes at the observation point
    output wire [      15:0] cpl_cycles_o    // its latency in cycles, saturated
);

  localparam integer TAG_W_EXP = (MAX_OUT > 1) ? $clog2(MAX_OUT) : 1;
  localparam integer CPL_W = 1 + TIME_W;  // completion entry {flag, issue time}
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam [15:0] LAT_MAX = 16'hFFFF;

  // Parameter checks.
  generate
    if (MAX_OUT < 1) begin : g_err_max_out
      initial begin
        $display("ERROR: hk_perf_lat_dir: MAX_OUT = %0d must be at least 1", MAX_OUT);
        $finish;
      end
    end
    if (TAG_W != TAG_W_EXP) begin : g_err_tag_w
      initial begin
        $display("ERROR: hk_perf_lat_dir: TAG_W = %0d must be %0d", TAG_W, TAG_W_EXP);
        $finish;
      end
    end
    if ((TIME_W < 17) || (TIME_W > 32)) begin : g_err_time_w
      initial begin
        $display("ERROR: hk_perf_lat_dir: TIME_W = %0d must be 17..32", TIME_W);
        $finish;
      end
    end
    if (DEPTH < 1) begin : g_err_depth
      initial begin
        $display("ERROR: hk_perf_lat_dir: DEPTH = %0d must be at least 1", DEPTH);
        $finish;
      end
    end
  endgenerate

  // Issue FIFO: request times in request order.
  (* unused *)
  wire              pld_issue_ready_unused;
  (* unused *)
  wire              pld_issue_valid_unused;
  wire [TIME_W-1:0] pld_issue_time;
  (* unused *)
  wire [ CNT_W-1:0] pld_issue_count_unused;

  hk_fifo_sync #(
      .W    (TIME_W),
      .DEPTH(DEPTH)
  ) u_issue_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_i),
      .in_ready_o (pld_issue_ready_unused),
      .in_data_i  (time_i),
      .out_valid_o(pld_issue_valid_unused),
      .out_ready_i(alloc_i),
      .out_data_o (pld_issue_time),
      .count_o    (pld_issue_count_unused)
  );

  // Time table: datapath, written at allocation, read only for an allocated tag.
  reg [MAX_OUT*TIME_W-1:0] pld_tbl_q;
  reg [        TIME_W-1:0] pld_cpl_time;

  always @(posedge clk_i) begin : p_tbl
    integer t;
    for (t = 0; t < MAX_OUT; t = t + 1) begin
      if (alloc_i && (alloc_tag_i == t[TAG_W-1:0])) begin
        pld_tbl_q[t*TIME_W+:TIME_W] <= pld_issue_time;
      end
    end
  end

  always @(*) begin : p_lookup
    integer t;
    pld_cpl_time = {TIME_W{1'b0}};
    for (t = 0; t < MAX_OUT; t = t + 1) begin
      pld_cpl_time = pld_cpl_time |
          (pld_tbl_q[t*TIME_W+:TIME_W] & {TIME_W{cpl_in_tag_i == t[TAG_W-1:0]}});
    end
  end

  // Completion FIFO: issue times in the slice's order.
  (* unused *)
  wire             pld_cpl_ready_unused;
  wire             pld_cpl_valid;
  wire [CPL_W-1:0] pld_cpl_head;
  (* unused *)
  wire [CNT_W-1:0] pld_cpl_count_unused;

  hk_fifo_sync #(
      .W    (CPL_W),
      .DEPTH(DEPTH)
  ) u_cpl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_in_i),
      .in_ready_o (pld_cpl_ready_unused),
      .in_data_i  ({cpl_in_flag_i, pld_cpl_time}),
      .out_valid_o(pld_cpl_valid),
      .out_ready_i(cpl_out_i),
      .out_data_o (pld_cpl_head),
      .count_o    (pld_cpl_count_unused)
  );

  // Latency: saturated difference of the time base and the head's issue time.
  wire [TIME_W-1:0] pld_diff = time_i - pld_cpl_head[0+:TIME_W];
  wire              pld_sat = |pld_diff[TIME_W-1:16];

  assign cpl_valid_o  = cpl_out_i && pld_cpl_valid && pld_cpl_head[TIME_W];
  assign cpl_cycles_o = pld_sat ? LAT_MAX : pld_diff[15:0];

endmodule

`default_nettype wire
