// hk_sub_track_dir: the entries of one direction (reads or writes) of the in-flight tracker.
// Function: a CAM of TRK flop entries {valid, fid, qpos, tag, first, last, wild}. A request
// accepted at the tracker point (alloc_i) takes the lowest free entry; in the next cycle, from
// registers, its qpos becomes the number of other valid entries with its fabric ID, less one if
// one of them retires in that cycle, and prev_o shows that entry. A last response (done_i) retires
// the valid entry with its ID and qpos 0, or the entry still waiting for its qpos when no other
// entry has that ID (free_o, one-hot or zero), and decrements qpos of the other entries of
// that ID. Per query port, q_ovl_o marks the valid entries whose range overlaps the query's
// (equal tags and intersecting line ranges, or either range wild) and q_fid_o the valid
// entries with the query's fabric ID, neither an entry that retires in that cycle; Q_OVL and
// Q_FID (bit q per port) say which outputs are built (the others are zero).
// Latency: an entry is valid from the cycle after its allocation; full_o and prev_o are
// registers. free_o and the query outputs are combinational (subordinate node page, "Tracker
// implementation"). Handshakes: none (the node gates its request channel with full_o).
// Parameters: FID_W 1..32, TRK 2..32, TAG_W 1..52, NUM_Q >= 1 (checked by hk_sub_track).
`default_nettype none

module hk_sub_track_dir #(
    parameter integer FID_W = 4,
    parameter integer TRK = 8,
    parameter integer TAG_W = 20,
    parameter integer NUM_Q = 3,
    // Query outputs built, bit q for port q
    parameter [31:0] Q_OVL = 32'hffff_ffff,
    parameter [31:0] Q_FID = 32'hffff_ffff
) (
    // Clock and reset
    input  wire                   clk_i,          // fabric clock
    input  wire                   rst_ni,         // asynchronous reset, active low
    // Allocation: a request accepted at the tracker point, with its range
    input  wire                   alloc_i,        // request handshake
    input  wire [      FID_W-1:0] alloc_fid_i,    // its fabric ID
    input  wire [      TAG_W-1:0] alloc_tag_i,    // its page tag
    input  wire [            5:0] alloc_first_i,  // its first line in the page
    input  wire [            5:0] alloc_last_i,   // its last line in the page
    input  wire                   alloc_wild_i,   // it passes its page's end
    // Completion: a last response at the tracker point
    input  wire                   done_i,         // B handshake, or R handshake with RLAST
    input  wire [      FID_W-1:0] done_id_i,      // its fabric ID
    // State
    output wire                   full_o,         // no free entry (registered)
    output wire [        TRK-1:0] free_o,         // the entry that retires in this cycle
    output wire [        TRK-1:0] prev_o,         // the entry allocated in the previous cycle
    // Query ports, port q at [q*width +: width]
    input  wire [NUM_Q*TAG_W-1:0] q_tag_i,        // the query's page tag
    input  wire [    NUM_Q*6-1:0] q_first_i,      // its first line in the page
    input  wire [    NUM_Q*6-1:0] q_last_i,       // its last line in the page
    input  wire [      NUM_Q-1:0] q_wild_i,       // it passes its page's end
    input  wire [NUM_Q*FID_W-1:0] q_fid_i,        // its fabric ID
    output wire [  NUM_Q*TRK-1:0] q_ovl_o,        // the valid entries that overlap it
    output wire [  NUM_Q*TRK-1:0] q_fid_o         // the valid entries with its fabric ID
);

  // Line number in the page (HK_TRK_LINE_W of hk_sub.vh; hk_sub_track checks that they agree).
  localparam integer LINE_W = 6;
  // qpos counts the older entries of one ID: at most TRK - 1.
  localparam integer QPOS_W = $clog2(TRK);
  localparam [QPOS_W:0] QPOS_ONE_W = {{QPOS_W{1'b0}}, 1'b1};
  localparam [QPOS_W-1:0] QPOS_ONE = QPOS_ONE_W[QPOS_W-1:0];
  // Same-ID count of the allocation: a balanced adder tree over TRK_P = 2^CNT_LV inputs.
  localparam integer CNT_LV = $clog2(TRK);
  localparam integer TRK_P = 1 << CNT_LV;
  localparam integer CNT_W = CNT_LV + 1;
  localparam [TRK-1:0] ENT_ONE = {{(TRK - 1) {1'b0}}, 1'b1};

  // Entries: control state (reset) and fields (written at allocation, read only while valid).
  reg  [       TRK-1:0] trk_valid_q;
  reg  [       TRK-1:0] trk_valid_d;
  reg  [TRK*QPOS_W-1:0] trk_qpos_q;
  reg  [TRK*QPOS_W-1:0] trk_qpos_d;
  reg  [ TRK*FID_W-1:0] trk_fid_q;
  reg  [ TRK*TAG_W-1:0] trk_tag_q;
  reg  [TRK*LINE_W-1:0] trk_first_q;
  reg  [TRK*LINE_W-1:0] trk_last_q;
  reg  [       TRK-1:0] trk_wild_q;
  reg                   trk_full_q;
  wire                  trk_full_d;
  // The entry allocated in the previous cycle, whose qpos is computed in this one (one-hot or
  // zero), and its fabric ID.
  reg  [       TRK-1:0] trk_pend_q;
  reg  [     FID_W-1:0] trk_pfid_q;
  // ---------------------------------------------------------------------------------------
  // Allocation: the lowest free entry (lowest set bit of the free mask, from registers only).
  // The request handshake is the latest input of the node's request path (it comes through
  // the atomic engine's lock compare and the exclusive monitor's pass-or-park choice), so it
  // reaches only the valid and pending flags and the last select of the full flag: the fields
  // are written into the selected entry in every cycle in which one is free (the entry stays
  // invalid, and is not read, unless the handshake allocates it).
  // ---------------------------------------------------------------------------------------
  wire [       TRK-1:0] trk_empty = ~trk_valid_q;
  wire [       TRK-1:0] trk_alloc_sel = trk_empty & (~trk_empty + ENT_ONE);
  wire [       TRK-1:0] trk_alloc_en = alloc_i ? trk_alloc_sel : {TRK{1'b0}};
  wire                  trk_room = |trk_empty;

  // ---------------------------------------------------------------------------------------
  // Retirement: the valid entry with the response's ID and qpos 0 (the pending entry when no
  // other entry has that ID); the other entries of that ID move up. The compare runs on
  // registered entries and the registered response ID.
  // ---------------------------------------------------------------------------------------
  reg  [       TRK-1:0] trk_done_match;
  reg  [       TRK-1:0] trk_head;
  wire [       TRK-1:0] trk_free;
  wire [       TRK-1:0] trk_dec;
  wire                  trk_pend_head;
  always @(*) begin : p_done_match
    integer e;
    for (e = 0; e < TRK; e = e + 1) begin
      trk_done_match[e] = trk_valid_q[e] && (trk_fid_q[e*FID_W+:FID_W] == done_id_i);
      trk_head[e] = trk_pend_q[e] ? trk_pend_head :
          (trk_qpos_q[e*QPOS_W+:QPOS_W] == {QPOS_W{1'b0}});
    end
  end

  assign trk_pend_head = !(|(trk_done_match & ~trk_pend_q));
  assign trk_free = done_i ? (trk_done_match & trk_head) : {TRK{1'b0}};
  assign trk_dec = done_i ? (trk_done_match & ~trk_head & ~trk_pend_q) : {TRK{1'b0}};

  // ---------------------------------------------------------------------------------------
  // qpos of the pending entry (allocated in the previous cycle): the other valid entries with
  // its ID, less the one retiring in this cycle. Registers only: no request handshake is on
  // this path.
  // ---------------------------------------------------------------------------------------
  reg  [   TRK-1:0] trk_alloc_same;
  wire [ TRK_P-1:0] trk_cnt_in;
  reg  [ CNT_W-1:0] trk_cnt;
  wire              trk_alloc_ret;
  // The pending entry is not counted, so at most TRK - 1 entries share its ID: the count's top bit
  // (set only by a count of TRK) is zero whenever the result is used.
  /* verilator lint_off UNUSEDSIGNAL */
  (* maybe_unused *)
  wire [ CNT_W-1:0] trk_alloc_qpos_w;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QPOS_W-1:0] trk_alloc_qpos;

  always @(*) begin : p_alloc_same
    integer e;
    for (e = 0; e < TRK; e = e + 1) begin
      trk_alloc_same[e] = trk_valid_q[e] && !trk_pend_q[e] &&
          (trk_fid_q[e*FID_W+:FID_W] == trk_pfid_q);
    end
  end

  generate
    if (TRK_P > TRK) begin : g_cnt_pad
      assign trk_cnt_in = {{(TRK_P - TRK) {1'b0}}, trk_alloc_same};
    end else begin : g_cnt_exact
      assign trk_cnt_in = trk_alloc_same;
    end
  endgenerate

  // Population count as a balanced tree of CNT_LV adder levels: at level lv, node nd becomes
  // the sum of nodes 2 nd and 2 nd + 1 (each read before it is overwritten).
  always @(*) begin : p_count
    integer lv;
    integer nd;
    reg [TRK_P*CNT_W-1:0] node;
    for (nd = 0; nd < TRK_P; nd = nd + 1) begin
      node[nd*CNT_W+:CNT_W] = {{(CNT_W - 1) {1'b0}}, trk_cnt_in[nd]};
    end
    for (lv = 0; lv < CNT_LV; lv = lv + 1) begin
      for (nd = 0; nd < (TRK_P >> (lv + 1)); nd = nd + 1) begin
        node[nd*CNT_W+:CNT_W] = node[2*nd*CNT_W+:CNT_W] + node[(2*nd+1)*CNT_W+:CNT_W];
      end
    end
    trk_cnt = node[0+:CNT_W];
  end

  // The retiring entry is one-hot: it has the allocation's ID when it is one of trk_alloc_same.
  assign trk_alloc_ret = |(trk_free & trk_alloc_same);
  assign trk_alloc_qpos_w = trk_alloc_ret ? (trk_cnt - {{(CNT_W - 1) {1'b0}}, 1'b1}) : trk_cnt;
  assign trk_alloc_qpos = trk_alloc_qpos_w[QPOS_W-1:0];

  // ---------------------------------------------------------------------------------------
  // Next state of the control fields.
  // ---------------------------------------------------------------------------------------
  always @(*) begin : p_next
    integer e;
    for (e = 0; e < TRK; e = e + 1) begin
      trk_valid_d[e] = (trk_valid_q[e] && !trk_free[e]) || trk_alloc_en[e];
      if (trk_pend_q[e]) begin
        trk_qpos_d[e*QPOS_W+:QPOS_W] = trk_alloc_qpos;
      end else if (trk_dec[e]) begin
        trk_qpos_d[e*QPOS_W+:QPOS_W] = trk_qpos_q[e*QPOS_W+:QPOS_W] - QPOS_ONE;
      end else begin
        trk_qpos_d[e*QPOS_W+:QPOS_W] = trk_qpos_q[e*QPOS_W+:QPOS_W];
      end
    end
  end

  // Full after this cycle: every entry kept, with or without the selected entry; the
  // handshake only picks one of the two.
  wire [TRK-1:0] trk_keep = trk_valid_q & ~trk_free;
  wire trk_full_keep = &trk_keep;
  wire trk_full_alloc = &(trk_keep | trk_alloc_sel);
  assign trk_full_d = alloc_i ? trk_full_alloc : trk_full_keep;

  // ---------------------------------------------------------------------------------------
  // Registers.
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_valid_q <= {TRK{1'b0}};
      trk_qpos_q  <= {(TRK * QPOS_W) {1'b0}};
      trk_full_q  <= 1'b0;
      trk_pend_q  <= {TRK{1'b0}};
    end else begin
      trk_valid_q <= trk_valid_d;
      trk_qpos_q  <= trk_qpos_d;
      trk_full_q  <= trk_full_d;
      trk_pend_q  <= trk_alloc_en;
    end
  end

  // The pending entry's ID (datapath, read only while trk_pend_q is not zero: written in
  // every cycle with a free entry, so it holds the ID of the previous cycle's allocation).
  always @(posedge clk_i) begin
    if (trk_room) begin
      trk_pfid_q <= alloc_fid_i;
    end
  end

  // Entry fields (datapath): the selected free entry is written in every cycle, whether or not
  // the handshake allocates it.
  genvar ge;
  generate
    for (ge = 0; ge < TRK; ge = ge + 1) begin : g_ent
      always @(posedge clk_i) begin
        if (trk_alloc_sel[ge]) begin
          trk_fid_q[ge*FID_W+:FID_W]     <= alloc_fid_i;
          trk_tag_q[ge*TAG_W+:TAG_W]     <= alloc_tag_i;
          trk_first_q[ge*LINE_W+:LINE_W] <= alloc_first_i;
          trk_last_q[ge*LINE_W+:LINE_W]  <= alloc_last_i;
          trk_wild_q[ge]                 <= alloc_wild_i;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Queries: one tag compare, two line compares and one ID compare per entry and port; the
  // entry retiring in this cycle is masked last (its mask comes from the response handshake).
  // ---------------------------------------------------------------------------------------
  wire [TRK-1:0] trk_live = trk_valid_q & ~trk_free;
  reg [NUM_Q*TRK-1:0] trk_q_ovl;
  reg [NUM_Q*TRK-1:0] trk_q_fid;

  always @(*) begin : p_query
    integer q;
    integer e;
    reg ovl_tag;
    reg ovl_line;
    for (q = 0; q < NUM_Q; q = q + 1) begin
      for (e = 0; e < TRK; e = e + 1) begin
        ovl_tag = (trk_tag_q[e*TAG_W+:TAG_W] == q_tag_i[q*TAG_W+:TAG_W]);
        ovl_line = (trk_first_q[e*LINE_W+:LINE_W] <= q_last_i[q*LINE_W+:LINE_W]) &&
            (q_first_i[q*LINE_W+:LINE_W] <= trk_last_q[e*LINE_W+:LINE_W]);
        trk_q_ovl[q*TRK+e] = Q_OVL[q] && trk_live[e] &&
            (trk_wild_q[e] || q_wild_i[q] || (ovl_tag && ovl_line));
        trk_q_fid[q*TRK+e] = Q_FID[q] && trk_live[e] &&
            (trk_fid_q[e*FID_W+:FID_W] == q_fid_i[q*FID_W+:FID_W]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs.
  // ---------------------------------------------------------------------------------------
  assign full_o  = trk_full_q;
  assign free_o  = trk_free;
  assign prev_o  = trk_pend_q;
  assign q_ovl_o = trk_q_ovl;
  assign q_fid_o = trk_q_fid;

endmodule

`default_nettype wire
