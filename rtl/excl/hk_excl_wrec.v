// hk_excl_wrec: exclusive-write records and B merge of the exclusive monitor.
// Function: one record per exclusive write awaiting its B (XW_MAX), with the count of older
// writes of its fabric ID below (the tracker's entries of its ID at allocation), decremented by
// each B of that ID from below (per-ID order). A passing write's B is the first B of its ID
// from below once the count is zero: OKAY becomes EXOKAY. A failing write's record makes its
// OKAY B once its W beats are drained, its count is zero, every older failing write of its
// ID has had its B and its hold has ended: none of the claims that were ahead of it at its
// decision (alloc_blk_i) lasts (claim_i; a claim that ends is dropped), or its cap is reached
// (the third hold epoch boundary, epoch_i, after its allocation), or it is released (a B from
// below of its ID waited for it), or no record is free. A B from below of that ID waits while
// the record is first in its ID: two cycles at most (release, then the made B).
// Latency: B one cycle (hk_reg_slice full after the merge); a due record's B enters the slice
// before the B from below.
// Handshakes: valid/ready on m_b and s_b; alloc_i only while room_o; alloc_idx_o is the record
// that alloc_i takes (lowest free).
// Parameters: FID_W >= 1; TRK_WR, XW_MAX, NUM_MON >= 1 (checked by hk_excl_mon).
`default_nettype none

module hk_excl_wrec #(
    parameter integer FID_W   = 4,
    parameter integer TRK_WR  = 8,
    parameter integer XW_MAX  = 4,
    parameter integer NUM_MON = 2,
    parameter integer IDX_W   = 2,  // clog2(XW_MAX), at least 1
    parameter integer CNT_W   = 4   // clog2(TRK_WR + 1)
) (
    // Clock and reset
    input  wire               clk_i,         // fabric clock
    input  wire               rst_ni,        // asynchronous reset, active low
    // Allocation (an exclusive write is forwarded or accepted as failing)
    input  wire               alloc_i,       // take a record
    input  wire               alloc_pass_i,  // the write passes (forwarded)
    input  wire [  FID_W-1:0] alloc_fid_i,   // its fabric ID
    input  wire [ TRK_WR-1:0] alloc_snap_i,  // write entries of its fabric ID below
    input  wire [NUM_MON-1:0] alloc_blk_i,   // failing: the claims ahead of it (hold its B)
    output wire               room_o,        // a record is free
    output wire [  IDX_W-1:0] alloc_idx_o,   // the record alloc_i takes
    // W drained (WLAST of a failing write taken at s_w)
    input  wire               wdone_i,       // drained in this cycle
    input  wire [  IDX_W-1:0] wdone_idx_i,   // its record
    // Monitor claims and the hold epoch (hk_excl_mons)
    input  wire [NUM_MON-1:0] claim_i,       // monitor m claims
    input  wire               epoch_i,       // hold epoch boundary
    // B from below
    input  wire               m_b_valid_i,   // B valid
    output wire               m_b_ready_o,   // B taken
    input  wire [  FID_W-1:0] m_b_id_i,      // fabric ID
    input  wire [        1:0] m_b_resp_i,    // BRESP
    // B upstream
    output wire               s_b_valid_o,   // B valid
    input  wire               s_b_ready_i,   // B taken
    output wire [  FID_W-1:0] s_b_id_o,      // fabric ID
    output wire [        1:0] s_b_resp_o     // BRESP
);

  `include "hk_axi_defs.vh"

  localparam integer B_SLC_W = FID_W + HK_RESP_W;

  reg [        XW_MAX-1:0] xb_v_q;
  reg [        XW_MAX-1:0] xb_pass_q;
  reg [        XW_MAX-1:0] xb_wd_q;
  reg [  XW_MAX*FID_W-1:0] xb_fid_q;
  reg [  XW_MAX*CNT_W-1:0] xb_cnt_q;  // older writes of its ID below, B not yet seen
  reg [ XW_MAX*XW_MAX-1:0] xb_dep_q;
  reg [XW_MAX*NUM_MON-1:0] xb_blk_q;  // claims that were ahead of a failing write, lasting
  reg [XW_MAX*NUM_MON-1:0] xb_blk_d;
  reg [        XW_MAX-1:0] xb_v_d;
  reg [        XW_MAX-1:0] xb_pass_d;
  reg [        XW_MAX-1:0] xb_wd_d;
  reg [  XW_MAX*CNT_W-1:0] xb_cnt_d;
  reg [ XW_MAX*XW_MAX-1:0] xb_dep_d;
  reg [        XW_MAX-1:0] xb_rel_q;  // failing: a B from below of its ID waited for it
  reg [        XW_MAX-1:0] xb_rel_d;
  reg [      XW_MAX*2-1:0] xb_ep_q;  // failing: hold epoch boundaries seen (3 = cap)
  reg [      XW_MAX*2-1:0] xb_ep_d;

  // ---------------------------------------------------------------------------------------
  // Record state per entry: free, lowest free, due (failing), first in its ID (count and
  // older failing writes retired), ID compare with the B from below.
  // ---------------------------------------------------------------------------------------
  reg [        XW_MAX-1:0] xb_free_1h;
  reg [         IDX_W-1:0] xb_free_idx;
  reg [        XW_MAX-1:0] xb_first;
  reg [        XW_MAX-1:0] xb_due;
  reg [        XW_MAX-1:0] xb_due_1h;
  reg [        XW_MAX-1:0] xb_bid_hit;
  reg [        XW_MAX-1:0] xb_same_fid;  // failing records with the allocated write's ID
  reg [        XW_MAX-1:0] xb_bid_eq;  // records with the ID of the B from below
  reg [         CNT_W-1:0] xb_alloc_cnt;  // write entries of the allocated write's ID below

  always @(*) begin : p_state
    integer i;
    integer j;
    reg lower;
    xb_free_idx = {IDX_W{1'b0}};
    for (i = 0; i < XW_MAX; i = i + 1) begin
      lower = 1'b0;
      for (j = 0; j < i; j = j + 1) begin
        lower = lower || !xb_v_q[j];
      end
      xb_free_1h[i] = !xb_v_q[i] && !lower;
      if (xb_free_1h[i]) begin
        xb_free_idx = xb_free_idx | i[IDX_W-1:0];
      end
      xb_first[i] = xb_v_q[i] && (xb_cnt_q[i*CNT_W+:CNT_W] == {CNT_W{1'b0}}) &&
          (xb_dep_q[i*XW_MAX+:XW_MAX] == {XW_MAX{1'b0}});
      // A failing write's B is held while a claim ahead of it lasts, up to its cap, unless a B
      // from below of its ID waited for it or every record is in use (then no exclusive write
      // could be decided).
      xb_due[i] = xb_first[i] && !xb_pass_q[i] && xb_wd_q[i] &&
          (!(|xb_blk_q[i*NUM_MON+:NUM_MON]) || (&xb_v_q) || xb_rel_q[i] ||
           (xb_ep_q[i*2+:2] == 2'd3));
      xb_bid_eq[i] = xb_v_q[i] && (xb_fid_q[i*FID_W+:FID_W] == m_b_id_i);
      xb_bid_hit[i] = xb_first[i] && xb_bid_eq[i];
      xb_same_fid[i] = xb_v_q[i] && !xb_pass_q[i] && (xb_fid_q[i*FID_W+:FID_W] == alloc_fid_i);
    end
  end

  // Entries of the allocated write's ID below (the tracker's query result).
  always @(*) begin : p_alloc_cnt
    integer i;
    xb_alloc_cnt = {CNT_W{1'b0}};
    for (i = 0; i < TRK_WR; i = i + 1) begin
      xb_alloc_cnt = xb_alloc_cnt + {{(CNT_W - 1) {1'b0}}, alloc_snap_i[i]};
    end
  end

  // Lowest due record.
  always @(*) begin : p_due_pick
    integer i;
    integer j;
    reg lower;
    for (i = 0; i < XW_MAX; i = i + 1) begin
      lower = 1'b0;
      for (j = 0; j < i; j = j + 1) begin
        lower = lower || xb_due[j];
      end
      xb_due_1h[i] = xb_due[i] && !lower;
    end
  end

  assign room_o      = !(&xb_v_q);
  assign alloc_idx_o = xb_free_idx;

  // ---------------------------------------------------------------------------------------
  // B merge: a due record's B first; a B from below waits while a failing record of its ID is
  // first in its ID (that B answers a younger write); a passing record's B gets EXOKAY.
  // ---------------------------------------------------------------------------------------
  wire                 xb_due_any = |xb_due;
  wire                 xb_hold = |(xb_bid_hit & ~xb_pass_q);
  wire [   XW_MAX-1:0] xb_pass_hit = xb_bid_hit & xb_pass_q;
  wire                 xb_slc_in_ready;
  wire                 xb_slc_in_valid = xb_due_any || (m_b_valid_i && !xb_hold);
  reg  [    FID_W-1:0] xb_due_fid;
  reg  [HK_RESP_W-1:0] xb_below_resp;
  wire [  B_SLC_W-1:0] xb_slc_in;
  wire [  B_SLC_W-1:0] xb_slc_out;

  always @(*) begin : p_due_fid
    integer i;
    xb_due_fid = {FID_W{1'b0}};
    for (i = 0; i < XW_MAX; i = i + 1) begin
      if (xb_due_1h[i]) begin
        xb_due_fid = xb_due_fid | xb_fid_q[i*FID_W+:FID_W];
      end
    end
  end

  always @(*) begin
    xb_below_resp = m_b_resp_i;
    if ((|xb_pass_hit) && (m_b_resp_i == HK_RESP_OKAY)) begin
      xb_below_resp = HK_RESP_EXOKAY;
    end
  end

  assign m_b_ready_o = xb_slc_in_ready && !xb_due_any && !xb_hold;
  assign xb_slc_in   = xb_due_any ? {xb_due_fid, HK_RESP_OKAY} : {m_b_id_i, xb_below_resp};

  hk_reg_slice #(
      .W   (B_SLC_W),
      .MODE(HK_SLICE_FULL)
  ) u_b_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (xb_slc_in_valid),
      .in_ready_o (xb_slc_in_ready),
      .in_data_i  (xb_slc_in),
      .out_valid_o(s_b_valid_o),
      .out_ready_i(s_b_ready_i),
      .out_data_o (xb_slc_out)
  );

  assign s_b_id_o   = xb_slc_out[HK_RESP_W+:FID_W];
  assign s_b_resp_o = xb_slc_out[0+:HK_RESP_W];

  // Records that finish in this cycle: a due one sent, a passing one's B taken from below.
  wire xb_m_b_hs = m_b_valid_i && m_b_ready_o;
  wire [XW_MAX-1:0] xb_done = (xb_due_any && xb_slc_in_ready) ? xb_due_1h :
      (xb_m_b_hs ? xb_pass_hit : {XW_MAX{1'b0}});

  // ---------------------------------------------------------------------------------------
  // Next state.
  // ---------------------------------------------------------------------------------------
  always @(*) begin : p_next
    integer i;
    xb_v_d    = xb_v_q & ~xb_done;
    xb_wd_d   = xb_wd_q;
    xb_pass_d = xb_pass_q;
    xb_cnt_d  = xb_cnt_q;
    xb_dep_d  = xb_dep_q;
    xb_blk_d  = xb_blk_q;
    xb_rel_d  = xb_rel_q;
    xb_ep_d   = xb_ep_q;
    for (i = 0; i < XW_MAX; i = i + 1) begin
      xb_blk_d[i*NUM_MON+:NUM_MON] = xb_blk_q[i*NUM_MON+:NUM_MON] & claim_i;
      // A B from below of its ID waits behind it: end the hold so that the B stream moves.
      if (m_b_valid_i && xb_bid_hit[i] && !xb_pass_q[i]) begin
        xb_rel_d[i] = 1'b1;
      end
      if (epoch_i && (xb_ep_q[i*2+:2] != 2'd3)) begin
        xb_ep_d[i*2+:2] = xb_ep_q[i*2+:2] + 2'd1;
      end
      // A B of its ID from below while the count is not zero answers an older write.
      if (xb_m_b_hs && xb_bid_eq[i] && (xb_cnt_q[i*CNT_W+:CNT_W] != {CNT_W{1'b0}})) begin
        xb_cnt_d[i*CNT_W+:CNT_W] = xb_cnt_q[i*CNT_W+:CNT_W] - {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
      xb_dep_d[i*XW_MAX+:XW_MAX] = xb_dep_q[i*XW_MAX+:XW_MAX] & ~xb_done;
      if (wdone_i && (wdone_idx_i == i[IDX_W-1:0])) begin
        xb_wd_d[i] = 1'b1;
      end
      if (alloc_i && xb_free_1h[i]) begin
        xb_v_d[i] = 1'b1;
        xb_pass_d[i] = alloc_pass_i;
        xb_wd_d[i] = 1'b0;
        xb_cnt_d[i*CNT_W+:CNT_W] = xb_alloc_cnt;
        xb_dep_d[i*XW_MAX+:XW_MAX] = alloc_pass_i ? {XW_MAX{1'b0}} : (xb_same_fid & ~xb_done);
        xb_blk_d[i*NUM_MON+:NUM_MON] = alloc_pass_i ? {NUM_MON{1'b0}} : alloc_blk_i;
        xb_rel_d[i] = 1'b0;
        xb_ep_d[i*2+:2] = 2'd0;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < XW_MAX; g = g + 1) begin : g_rec
      always @(posedge clk_i) begin
        if (alloc_i && xb_free_1h[g]) begin
          xb_fid_q[g*FID_W+:FID_W] <= alloc_fid_i;
        end
      end
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xb_v_q    <= {XW_MAX{1'b0}};
      xb_pass_q <= {XW_MAX{1'b0}};
      xb_wd_q   <= {XW_MAX{1'b0}};
      xb_cnt_q <= {(XW_MAX * CNT_W) {1'b0}};
      xb_dep_q  <= {(XW_MAX * XW_MAX) {1'b0}};
      xb_blk_q  <= {(XW_MAX * NUM_MON) {1'b0}};
      xb_rel_q  <= {XW_MAX{1'b0}};
      xb_ep_q   <= {(XW_MAX * 2) {1'b0}};
    end else begin
      xb_v_q    <= xb_v_d;
      xb_pass_q <= xb_pass_d;
      xb_wd_q   <= xb_wd_d;
      xb_cnt_q <= xb_cnt_d;
      xb_dep_q  <= xb_dep_d;
      xb_blk_q  <= xb_blk_d;
      xb_rel_q  <= xb_rel_d;
      xb_ep_q   <= xb_ep_d;
    end
  end

endmodule

`default_nettype wire
