// hk_sub_track: in-flight tracker of one subordinate node (subordinate node page, "In-flight
// tracker").
// Function: records the reads and writes accepted at the tracker point (the request handshake
// into hk_sub_port) until their last response returns there: TRK_RD read and TRK_WR write
// entries of fabric ID, same-ID queue position, page tag and line range (hk_sub_range). An AR
// or AW handshake allocates the lowest free entry of its direction; an R handshake with RLAST
// retires the read entry with the RID and queue position 0, a B handshake the write entry with
// the BID. rd_full_o / wr_full_o stop the node's AR / AW at the tracker point. For each of
// NUM_Q query ports (the atomic engine's and the exclusive monitor's requests), the valid
// entries of each direction that overlap the query's range and those with its fabric ID, both
// without the entry that retires in that cycle; rd_free_o / wr_free_o show that entry, so that
// a user can clear it from a snapshot of a query, and rd_prev_o the read entry allocated in
// the previous cycle. Q_RD_OVL, Q_WR_OVL, Q_RD_FID, Q_WR_FID (bit q for query port q) say
// which query outputs are built; the others are zero. The defaults build all of them (the node
// leaves the vectors it does not read unconnected); HK_TRK_Q_RD_OVL and the others of
// hk_sub.vh are the node's, for a figure of the unit alone.
// Latency: an entry is valid (and seen by queries) from the cycle after its handshake; the
// full flags and rd_prev_o are registers. The free vectors are combinational from the response
// handshake and an FID_W-bit compare on registered entries; the query outputs from the query
// inputs through hk_sub_range and one compare per entry and field. No flop is on the request
// path. Handshakes: none of its own; the inputs are handshakes observed at the tracker point.
// Parameters: FID_W 1..32; ADDR_W 13..64; TRK_RD, TRK_WR 2..32; TAG_W 1..ADDR_W-12; NUM_Q
// 1..32; the query masks any value (bits at and above NUM_Q unused).
`default_nettype none

module hk_sub_track #(
    parameter integer FID_W = 4,
    parameter integer ADDR_W = 32,
    parameter integer TRK_RD = 8,
    parameter integer TRK_WR = 8,
    parameter integer TAG_W = 20,
    parameter integer NUM_Q = 3,
    // Query outputs built, bit q for query port q (all by default)
    parameter [31:0] Q_RD_OVL = 32'hffff_ffff,
    parameter [31:0] Q_WR_OVL = 32'hffff_ffff,
    parameter [31:0] Q_RD_FID = 32'hffff_ffff,
    parameter [31:0] Q_WR_FID = 32'hffff_ffff
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Read allocation: AR handshake at the tracker point
    ar_hs_i,
    ar_fid_i,
    ar_addr_i,
    ar_len_i,
    ar_size_i,
    ar_burst_i,
    // Write allocation: AW handshake at the tracker point
    aw_hs_i,
    aw_fid_i,
    aw_addr_i,
    aw_len_i,
    aw_size_i,
    aw_burst_i,
    // Read completion: R handshake at the tracker point
    r_hs_i,
    r_last_i,
    r_id_i,
    // Write completion: B handshake at the tracker point
    b_hs_i,
    b_id_i,
    // State
    rd_full_o,
    wr_full_o,
    rd_free_o,
    wr_free_o,
    rd_prev_o,
    // Query ports
    q_addr_i,
    q_len_i,
    q_size_i,
    q_burst_i,
    q_fid_i,
    q_rd_ovl_o,
    q_wr_ovl_o,
    q_rd_fid_o,
    q_wr_fid_o
);

  `include "hk_axi_defs.vh"
  `include "hk_sub.vh"

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Read allocation
  input wire ar_hs_i;  // AR handshake into hk_sub_port
  input wire [FID_W-1:0] ar_fid_i;  // ARID: fabric ID
  input wire [ADDR_W-1:0] ar_addr_i;  // ARADDR
  input wire [HK_LEN_W-1:0] ar_len_i;  // ARLEN
  input wire [HK_SIZE_W-1:0] ar_size_i;  // ARSIZE
  input wire [HK_BURST_W-1:0] ar_burst_i;  // ARBURST
  // Write allocation
  input wire aw_hs_i;  // AW handshake into hk_sub_port
  input wire [FID_W-1:0] aw_fid_i;  // AWID: fabric ID
  input wire [ADDR_W-1:0] aw_addr_i;  // AWADDR
  input wire [HK_LEN_W-1:0] aw_len_i;  // AWLEN
  input wire [HK_SIZE_W-1:0] aw_size_i;  // AWSIZE
  input wire [HK_BURST_W-1:0] aw_burst_i;  // AWBURST
  // Read completion
  input wire r_hs_i;  // R handshake out of hk_sub_port
  input wire r_last_i;  // RLAST
  input wire [FID_W-1:0] r_id_i;  // RID: fabric ID
  // Write completion
  input wire b_hs_i;  // B handshake out of hk_sub_port
  input wire [FID_W-1:0] b_id_i;  // BID: fabric ID
  // State
  output wire rd_full_o;  // no free read entry (registered)
  output wire wr_full_o;  // no free write entry (registered)
  output wire [TRK_RD-1:0] rd_free_o;  // the read entry retiring in this cycle (one-hot or 0)
  output wire [TRK_WR-1:0] wr_free_o;  // the write entry retiring in this cycle (one-hot or 0)
  output wire [TRK_RD-1:0] rd_prev_o;  // the read entry allocated in the previous cycle
  // Query ports, port q at [q*width +: width]
  input wire [NUM_Q*ADDR_W-1:0] q_addr_i;  // AxADDR
  input wire [NUM_Q*HK_LEN_W-1:0] q_len_i;  // AxLEN
  input wire [NUM_Q*HK_SIZE_W-1:0] q_size_i;  // AxSIZE
  input wire [NUM_Q*HK_BURST_W-1:0] q_burst_i;  // AxBURST
  input wire [NUM_Q*FID_W-1:0] q_fid_i;  // fabric ID
  output wire [NUM_Q*TRK_RD-1:0] q_rd_ovl_o;  // the read entries that overlap the query
  output wire [NUM_Q*TRK_WR-1:0] q_wr_ovl_o;  // the write entries that overlap the query
  output wire [NUM_Q*TRK_RD-1:0] q_rd_fid_o;  // the read entries with the query's fabric ID
  output wire [NUM_Q*TRK_WR-1:0] q_wr_fid_o;  // the write entries with the query's fabric ID

  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  generate
    if ((FID_W < 1) || (FID_W > 32)) begin : g_err_fid_w
      initial begin
        $display("ERROR: hk_sub_track: FID_W = %0d must be 1..32", FID_W);
        $finish;
      end
    end
    if ((ADDR_W < HK_TRK_PAGE_LSB + 1) || (ADDR_W > 64)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_sub_track: ADDR_W = %0d must be 13..64", ADDR_W);
        $finish;
      end
    end
    if ((TRK_RD < 2) || (TRK_RD > 32)) begin : g_err_trk_rd
      initial begin
        $display("ERROR: hk_sub_track: TRK_RD = %0d must be 2..32", TRK_RD);
        $finish;
      end
    end
    if ((TRK_WR < 2) || (TRK_WR > 32)) begin : g_err_trk_wr
      initial begin
        $display("ERROR: hk_sub_track: TRK_WR = %0d must be 2..32", TRK_WR);
        $finish;
      end
    end
    if ((TAG_W < 1) || (TAG_W > HK_TRK_PAGE_W)) begin : g_err_tag_w
      initial begin
        $display("ERROR: hk_sub_track: TAG_W = %0d must be 1..ADDR_W-12 (%0d)", TAG_W,
                 HK_TRK_PAGE_W);
        $finish;
      end
    end
    if ((NUM_Q < 1) || (NUM_Q > 32)) begin : g_err_num_q
      initial begin
        $display("ERROR: hk_sub_track: NUM_Q = %0d must be 1..32", NUM_Q);
        $finish;
      end
    end
    if (HK_TRK_LINE_W != 6) begin : g_err_line_w
      initial begin
        $display("ERROR: hk_sub_track: HK_TRK_LINE_W = %0d must be 6", HK_TRK_LINE_W);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Ranges of the two allocations and of the query ports.
  // ---------------------------------------------------------------------------------------
  wire [TAG_W-1:0] trk_ar_tag;
  wire [HK_TRK_LINE_W-1:0] trk_ar_first;
  wire [HK_TRK_LINE_W-1:0] trk_ar_last;
  wire trk_ar_wild;
  wire [TAG_W-1:0] trk_aw_tag;
  wire [HK_TRK_LINE_W-1:0] trk_aw_first;
  wire [HK_TRK_LINE_W-1:0] trk_aw_last;
  wire trk_aw_wild;
  wire [NUM_Q*TAG_W-1:0] trk_q_tag;
  wire [NUM_Q*HK_TRK_LINE_W-1:0] trk_q_first;
  wire [NUM_Q*HK_TRK_LINE_W-1:0] trk_q_last;
  wire [NUM_Q-1:0] trk_q_wild;

  hk_sub_range #(
      .ADDR_W(ADDR_W),
      .TAG_W (TAG_W)
  ) u_ar_range (
      .addr_i (ar_addr_i),
      .len_i  (ar_len_i),
      .size_i (ar_size_i),
      .burst_i(ar_burst_i),
      .tag_o  (trk_ar_tag),
      .first_o(trk_ar_first),
      .last_o (trk_ar_last),
      .wild_o (trk_ar_wild)
  );

  hk_sub_range #(
      .ADDR_W(ADDR_W),
      .TAG_W (TAG_W)
  ) u_aw_range (
      .addr_i (aw_addr_i),
      .len_i  (aw_len_i),
      .size_i (aw_size_i),
      .burst_i(aw_burst_i),
      .tag_o  (trk_aw_tag),
      .first_o(trk_aw_first),
      .last_o (trk_aw_last),
      .wild_o (trk_aw_wild)
  );

  genvar gq;
  generate
    for (gq = 0; gq < NUM_Q; gq = gq + 1) begin : g_q_range
      hk_sub_range #(
          .ADDR_W(ADDR_W),
          .TAG_W (TAG_W)
      ) u_q_range (
          .addr_i (q_addr_i[gq*ADDR_W+:ADDR_W]),
          .len_i  (q_len_i[gq*HK_LEN_W+:HK_LEN_W]),
          .size_i (q_size_i[gq*HK_SIZE_W+:HK_SIZE_W]),
          .burst_i(q_burst_i[gq*HK_BURST_W+:HK_BURST_W]),
          .tag_o  (trk_q_tag[gq*TAG_W+:TAG_W]),
          .first_o(trk_q_first[gq*HK_TRK_LINE_W+:HK_TRK_LINE_W]),
          .last_o (trk_q_last[gq*HK_TRK_LINE_W+:HK_TRK_LINE_W]),
          .wild_o (trk_q_wild[gq])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Read entries: allocated by AR, retired by the last R beat.
  // ---------------------------------------------------------------------------------------
  hk_sub_track_dir #(
      .FID_W(FID_W),
      .TRK  (TRK_RD),
      .TAG_W(TAG_W),
      .NUM_Q(NUM_Q),
      .Q_OVL(Q_RD_OVL),
      .Q_FID(Q_RD_FID)
  ) u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_i      (ar_hs_i),
      .alloc_fid_i  (ar_fid_i),
      .alloc_tag_i  (trk_ar_tag),
      .alloc_first_i(trk_ar_first),
      .alloc_last_i (trk_ar_last),
      .alloc_wild_i (trk_ar_wild),
      .done_i       (r_hs_i && r_last_i),
      .done_id_i    (r_id_i),
      .full_o       (rd_full_o),
      .free_o       (rd_free_o),
      .prev_o       (rd_prev_o),
      .q_tag_i      (trk_q_tag),
      .q_first_i    (trk_q_first),
      .q_last_i     (trk_q_last),
      .q_wild_i     (trk_q_wild),
      .q_fid_i      (q_fid_i),
      .q_ovl_o      (q_rd_ovl_o),
      .q_fid_o      (q_rd_fid_o)
  );

  // ---------------------------------------------------------------------------------------
  // Write entries: allocated by AW, retired by B.
  // ---------------------------------------------------------------------------------------
  (* unused *)
  wire [TRK_WR-1:0] trk_wr_prev_unused;  // no user of the write entry allocated before
  hk_sub_track_dir #(
      .FID_W(FID_W),
      .TRK  (TRK_WR),
      .TAG_W(TAG_W),
      .NUM_Q(NUM_Q),
      .Q_OVL(Q_WR_OVL),
      .Q_FID(Q_WR_FID)
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_i      (aw_hs_i),
      .alloc_fid_i  (aw_fid_i),
      .alloc_tag_i  (trk_aw_tag),
      .alloc_first_i(trk_aw_first),
      .alloc_last_i (trk_aw_last),
      .alloc_wild_i (trk_aw_wild),
      .done_i       (b_hs_i),
      .done_id_i    (b_id_i),
      .full_o       (wr_full_o),
      .free_o       (wr_free_o),
      .prev_o       (trk_wr_prev_unused),
      .q_tag_i      (trk_q_tag),
      .q_first_i    (trk_q_first),
      .q_last_i     (trk_q_last),
      .q_wild_i     (trk_q_wild),
      .q_fid_i      (q_fid_i),
      .q_ovl_o      (q_wr_ovl_o),
      .q_fid_o      (q_wr_fid_o)
  );

endmodule

`default_nettype wire
