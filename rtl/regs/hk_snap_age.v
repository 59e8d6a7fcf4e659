// hk_snap_age: oldest outstanding transaction of one manager node and direction, for the
// outstanding-transaction snapshot (snapshot page, "Microarchitecture", age unit).
// Function: registered acceptance and completion events (reorder tags) set and clear one
// in-flight flag per tag; an acceptance writes time_d1_i (the TIME_W-bit time of its cycle)
// into the tag's word of a hk_ram_2p store. start_i (the cycle after the capture cycle C)
// clears the result. The shared scan (scan_valid_i, scan_idx_i = t) reads tag t with its
// in-flight flag; one cycle later a TIME_W-bit compare keeps the smallest acceptance time of
// the tags read in flight in min_o, with found_o. A tag accepted after C enters min_o only
// when no tag read was accepted by C (its time is larger); hk_snap tells the two apart by
// comparing min_o with the capture time.
// Latency: events of cycle X are registered in X + 1 (flags, store write). Tag t is read in
// C + 2 + t and compared in C + 3 + t; the result of the last tag is in min_o from the cycle
// after its compare.
// Handshakes: none; observation only. At most one acceptance and one completion per cycle; a
// tag is accepted only while free (the reorder unit's allocation).
// Parameters: MAX_OUT 1..64, TAG_W = max(1, clog2(MAX_OUT)), IDX_W >= TAG_W, TIME_W 33..64.
`default_nettype none

module hk_snap_age #(
    parameter integer MAX_OUT = 4,  // tags of the node and direction
    parameter integer TAG_W   = 2,  // max(1, clog2(MAX_OUT)) (checked)
    parameter integer IDX_W   = 2,  // scan index width (the largest tag count of the block)
    parameter integer TIME_W  = 64  // stored acceptance time
) (
    // Clock and reset
    input  wire              clk_i,         // fabric clock
    input  wire              rst_ni,        // asynchronous reset, active low
    // Time of the previous cycle (the acceptance cycle of a registered event)
    input  wire [TIME_W-1:0] time_d1_i,     // time of the previous cycle, registered
    // Transaction events of the node (reorder tags)
    input  wire              acc_valid_i,   // the remapper accepts a transaction
    input  wire [ TAG_W-1:0] acc_tag_i,     // the tag it takes
    input  wire              cpl_valid_i,   // a transaction completes
    input  wire [ TAG_W-1:0] cpl_tag_i,     // its tag
    // Scan control (from hk_snap)
    input  wire              start_i,       // cycle C + 1: clear the result
    input  wire              scan_valid_i,  // read tag scan_idx_i this cycle
    input  wire [ IDX_W-1:0] scan_idx_i,    // tag to read
    // Result
    output wire              found_o,       // a tag was read in flight
    output wire [TIME_W-1:0] min_o          // the smallest acceptance time of those
);

  localparam integer TAG_W_EXP = (MAX_OUT > 1) ? $clog2(MAX_OUT) : 1;
  localparam integer DEPTH = 1 << TAG_W;  // store words (2 or more)
  // Stores of 16 tags or more fill one fakeregfile_64x64 tile in less area than their flops
  // (snapshot page, "Store mapping"); smaller ones stay flops in the wrapper.
  localparam integer MACRO_TAGS = 16;
  localparam integer STORE_MACRO = (MAX_OUT >= MACRO_TAGS) ? 1 : 0;
  localparam [IDX_W:0] IDX_TAGS = MAX_OUT[IDX_W:0];  // one bit more: MAX_OUT may be 2**IDX_W

  // Parameter checks.
  generate
    if ((MAX_OUT < 1) || (MAX_OUT > 64)) begin : g_err_max_out
      initial begin
        $display("ERROR: hk_snap_age: MAX_OUT = %0d must be 1..64", MAX_OUT);
        $finish;
      end
    end
    if (TAG_W != TAG_W_EXP) begin : g_err_tag_w
      initial begin
        $display("ERROR: hk_snap_age: TAG_W = %0d must be max(1, clog2(MAX_OUT)) = %0d", TAG_W,
                 TAG_W_EXP);
        $finish;
      end
    end
    if ((IDX_W < TAG_W) || (IDX_W > 7)) begin : g_err_idx_w
      initial begin
        $display("ERROR: hk_snap_age: IDX_W = %0d must be TAG_W (%0d) .. 7", IDX_W, TAG_W);
        $finish;
      end
    end
    if ((TIME_W < 33) || (TIME_W > 64)) begin : g_err_time_w
      initial begin
        $display("ERROR: hk_snap_age: TIME_W = %0d must be 33..64", TIME_W);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Event registers: the node's handshake-qualified events, one cycle late.
  // ---------------------------------------------------------------------------------------
  reg             agu_acc_q;
  reg [TAG_W-1:0] agu_acc_tag_q;
  reg             agu_cpl_q;
  reg [TAG_W-1:0] agu_cpl_tag_q;

  always @(posedge clk_i or negedge rst_ni) begin : p_evt_ctrl_regs
    if (!rst_ni) begin
      agu_acc_q <= 1'b0;
      agu_cpl_q <= 1'b0;
    end else begin
      agu_acc_q <= acc_valid_i;
      agu_cpl_q <= cpl_valid_i;
    end
  end

  always @(posedge clk_i) begin : p_evt_data_regs
    if (acc_valid_i) begin
      agu_acc_tag_q <= acc_tag_i;
    end
    if (cpl_valid_i) begin
      agu_cpl_tag_q <= cpl_tag_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // In-flight flags (control, reset).
  // ---------------------------------------------------------------------------------------
  wire [MAX_OUT-1:0] agu_acc_oh;
  wire [MAX_OUT-1:0] agu_cpl_oh;
  reg  [MAX_OUT-1:0] agu_act_q;
  reg  [MAX_OUT-1:0] agu_act_d;

  genvar gt;
  generate
    for (gt = 0; gt < MAX_OUT; gt = gt + 1) begin : g_tag
      localparam [TAG_W-1:0] TAG = gt;
      assign agu_acc_oh[gt] = agu_acc_q && (agu_acc_tag_q == TAG);
      assign agu_cpl_oh[gt] = agu_cpl_q && (agu_cpl_tag_q == TAG);
    end
  endgenerate

  // A flag in cycle Y shows the tag in flight in cycle Y - 2 (events registered on entry).
  always @(*) begin : p_act_next
    agu_act_d = (agu_act_q & ~agu_cpl_oh) | agu_acc_oh;
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_flag_regs
    if (!rst_ni) begin
      agu_act_q <= {MAX_OUT{1'b0}};
    end else begin
      agu_act_q <= agu_act_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Acceptance-time store: written by the registered acceptance with the time of its cycle,
  // read by the scan. A tag whose flag is set in the read's cycle was written at the latest in
  // the cycle before, so the word read is its transaction's acceptance time.
  // ---------------------------------------------------------------------------------------
  wire              agu_rd_in_range = scan_valid_i && ({1'b0, scan_idx_i} < IDX_TAGS);
  wire [ TAG_W-1:0] agu_rd_tag = scan_idx_i[TAG_W-1:0];
  wire [TIME_W-1:0] agu_rd_time;
  reg               agu_rd_act;

  // In-flight flag of the tag read (AND-OR over the tags).
  always @(*) begin : p_rd_act
    integer t;
    agu_rd_act = 1'b0;
    for (t = 0; t < MAX_OUT; t = t + 1) begin
      agu_rd_act = agu_rd_act | (agu_act_q[t] && (agu_rd_tag == t[TAG_W-1:0]));
    end
  end

  hk_ram_2p #(
      .DEPTH(DEPTH),
      .W    (TIME_W),
      .MACRO(STORE_MACRO)
  ) u_store (
      .clk_i  (clk_i),
      .we_i   (agu_acc_q),
      .waddr_i(agu_acc_tag_q),
      .wdata_i(time_d1_i),
      .re_i   (agu_rd_in_range),
      .raddr_i(agu_rd_tag),
      .rdata_o(agu_rd_time)
  );

  // ---------------------------------------------------------------------------------------
  // Compare stage: the word read in the previous cycle, counted when its flag was set;
  // the running minimum (datapath with enable) and its found flag (control).
  // ---------------------------------------------------------------------------------------
  reg               agu_cmp_q;
  reg               agu_found_q;
  reg  [TIME_W-1:0] agu_min_q;
  wire              agu_take = agu_cmp_q && (!agu_found_q || (agu_rd_time < agu_min_q));

  always @(posedge clk_i or negedge rst_ni) begin : p_cmp_ctrl_regs
    if (!rst_ni) begin
      agu_cmp_q   <= 1'b0;
      agu_found_q <= 1'b0;
    end else begin
      agu_cmp_q   <= agu_rd_in_range && agu_rd_act && !start_i;
      agu_found_q <= !start_i && (agu_found_q || agu_cmp_q);
    end
  end

  always @(posedge clk_i) begin : p_min_reg
    if (agu_take && !start_i) begin
      agu_min_q <= agu_rd_time;
    end
  end

  assign found_o = agu_found_q;
  assign min_o   = agu_min_q;

endmodule

`default_nettype wire
