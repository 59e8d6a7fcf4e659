// Hickory-AXI checker: hk_sub_track (in-flight tracker), bound to every instance; ports only.
// Written from the subordinate node page, "In-flight tracker" (entries, allocation, retirement,
// outputs). The checker keeps its own copy of the entries from the tracker point's handshakes:
// an AR / AW handshake allocates the lowest free entry of its direction (fabric ID, page, first
// and last 64-byte line, wild, and its age); an R handshake with RLAST / a B handshake retires
// the oldest valid entry with the response's ID (none when no entry has it). Checked:
//   - rd_full_o / wr_full_o equal "no free entry" of the copy (registered, so in every cycle);
//   - no request handshake of a direction while it is full (capacity never exceeded), so at
//     most one allocation per direction per cycle and never more than TRK entries;
//   - rd_free_o / wr_free_o one-hot or zero; set exactly in a cycle with a retiring response of
//     an ID that has a valid entry, on the oldest entry of that ID; never an invalid entry, and
//     never an entry of an ID while an older entry of that ID is valid;
//   - every query vector only holds valid entries that do not retire in this cycle; the fabric
//     ID vectors are exactly the valid, non-retiring entries of the query's fabric ID; the
//     overlap vectors hold every valid, non-retiring entry that overlaps the query's range (a
//     hazard is never missed) and, where the tag is the whole page number (TAG_W = ADDR_W - 12),
//     no other.
// The copy is reset at a rising edge that samples rst_ni low. Properties use |->, |=> and $past
// only (the tool notes: no sequence `or`, `within` or [->N]).

`ifndef HK_SUB_TRACK_CHK_SV
`define HK_SUB_TRACK_CHK_SV

module hk_sub_track_chk #(
    parameter integer FID_W  = 4,
    parameter integer ADDR_W = 32,
    parameter integer TRK_RD = 8,
    parameter integer TRK_WR = 8,
    parameter integer TAG_W  = 20,
    parameter integer NUM_Q  = 3
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    // Requests at the tracker point
    input logic                    ar_valid_i,
    input logic                    ar_ready_i,
    input logic [       FID_W-1:0] ar_id_i,
    input logic [      ADDR_W-1:0] ar_addr_i,
    input logic [             7:0] ar_len_i,
    input logic [             2:0] ar_size_i,
    input logic [             1:0] ar_burst_i,
    input logic                    aw_valid_i,
    input logic                    aw_ready_i,
    input logic [       FID_W-1:0] aw_id_i,
    input logic [      ADDR_W-1:0] aw_addr_i,
    input logic [             7:0] aw_len_i,
    input logic [             2:0] aw_size_i,
    input logic [             1:0] aw_burst_i,
    // Responses at the tracker point
    input logic                    r_valid_i,
    input logic                    r_ready_i,
    input logic [       FID_W-1:0] r_id_i,
    input logic                    r_last_i,
    input logic                    b_valid_i,
    input logic                    b_ready_i,
    input logic [       FID_W-1:0] b_id_i,
    // Outputs
    input logic                    rd_full_o,
    input logic                    wr_full_o,
    input logic [      TRK_RD-1:0] rd_free_o,
    input logic [      TRK_WR-1:0] wr_free_o,
    // Query ports
    input logic [NUM_Q*ADDR_W-1:0] q_addr_i,
    input logic [     NUM_Q*8-1:0] q_len_i,
    input logic [     NUM_Q*3-1:0] q_size_i,
    input logic [     NUM_Q*2-1:0] q_burst_i,
    input logic [ NUM_Q*FID_W-1:0] q_fid_i,
    input logic [NUM_Q*TRK_RD-1:0] q_rd_ovl_o,
    input logic [NUM_Q*TRK_WR-1:0] q_wr_ovl_o,
    input logic [NUM_Q*TRK_RD-1:0] q_rd_fid_o,
    input logic [NUM_Q*TRK_WR-1:0] q_wr_fid_o
);
  localparam integer PAGE_W = ADDR_W - 12;
  localparam bit EXACT_TAG = (TAG_W >= PAGE_W);
  localparam integer TRK_MAX = (TRK_RD > TRK_WR) ? TRK_RD : TRK_WR;

  // A request's range in the tracker's granule (subordinate node page, "Range of a request").
  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic [5:0]        first;
    logic [5:0]        last;
    logic              wild;
  } range_t;

  function automatic range_t range_of(input logic [ADDR_W-1:0] a, input logic [7:0] len,
                                      input logic [2:0] size, input logic [1:0] burst);
    range_t r;
    logic [ADDR_W:0] lo;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ADDR_W:0] hi;  // bits 5:0 (inside a line) are not needed
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ADDR_W:0] total;
    logic [ADDR_W:0] nb;
    nb = (ADDR_W + 1)'(1) << size;
    total = nb * ((ADDR_W + 1)'(len) + 1);
    case (burst)
      2'b00: begin
        lo = {1'b0, a} & ~(nb - 1);
        hi = lo + nb - 1;
      end
      2'b10: begin
        lo = {1'b0, a} & ~(total - 1);
        hi = lo + total - 1;
      end
      default: begin
        lo = {1'b0, a} & ~(nb - 1);
        hi = lo + total - 1;
      end
    endcase
    r.page  = lo[ADDR_W-1:12];
    r.first = lo[11:6];
    r.wild  = (hi[ADDR_W:12] != lo[ADDR_W:12]);
    r.last  = r.wild ? 6'h3f : hi[11:6];
    return r;
  endfunction

  function automatic logic overlaps(input range_t a, input range_t b);
    return a.wild || b.wild || (a.page == b.page && a.first <= b.last && b.first <= a.last);
  endfunction

  // ------------------------------------------------------------------------------------------
  // The checker's copy of the entries
  // ------------------------------------------------------------------------------------------
  logic            [TRK_RD-1:0] rd_v_q;
  logic            [ FID_W-1:0] rd_fid_q     [TRK_RD];
  range_t                       rd_rng_q     [TRK_RD];
  longint unsigned              rd_age_q     [TRK_RD];
  logic            [TRK_WR-1:0] wr_v_q;
  logic            [ FID_W-1:0] wr_fid_q     [TRK_WR];
  range_t                       wr_rng_q     [TRK_WR];
  longint unsigned              wr_age_q     [TRK_WR];
  longint unsigned              seq_q;

  // Combinational view of this cycle: the entry each response retires and each handshake
  // takes, from the copy.
  logic                         ar_hs;
  logic                         aw_hs;
  logic                         r_ret;
  logic                         b_ret;
  logic            [TRK_RD-1:0] rd_exp_free;
  logic            [TRK_WR-1:0] wr_exp_free;
  integer                       rd_alloc;
  integer                       wr_alloc;
  logic            [TRK_RD-1:0] rd_older_bad;
  logic            [TRK_WR-1:0] wr_older_bad;

  assign ar_hs = ar_valid_i && ar_ready_i;
  assign aw_hs = aw_valid_i && aw_ready_i;
  assign r_ret = r_valid_i && r_ready_i && r_last_i;
  assign b_ret = b_valid_i && b_ready_i;

  always_comb begin : p_expect
    integer          oi;
    longint unsigned oa;
    rd_exp_free = '0;
    wr_exp_free = '0;
    oi = -1;
    oa = 0;
    for (int i = 0; i < TRK_RD; i++) begin
      if (r_ret && rd_v_q[i] && rd_fid_q[i] == r_id_i && (oi < 0 || rd_age_q[i] < oa)) begin
        oi = i;
        oa = rd_age_q[i];
      end
    end
    if (oi >= 0) rd_exp_free[oi] = 1'b1;
    oi = -1;
    oa = 0;
    for (int i = 0; i < TRK_WR; i++) begin
      if (b_ret && wr_v_q[i] && wr_fid_q[i] == b_id_i && (oi < 0 || wr_age_q[i] < oa)) begin
        oi = i;
        oa = wr_age_q[i];
      end
    end
    if (oi >= 0) wr_exp_free[oi] = 1'b1;
    rd_alloc = -1;
    for (int i = TRK_RD - 1; i >= 0; i--) if (!rd_v_q[i]) rd_alloc = i;
    wr_alloc = -1;
    for (int i = TRK_WR - 1; i >= 0; i--) if (!wr_v_q[i]) wr_alloc = i;
    // Freed entries (as the tracker reports them) that have an older valid entry of their ID.
    rd_older_bad = '0;
    for (int i = 0; i < TRK_RD; i++)
    for (int j = 0; j < TRK_RD; j++)
    if (rd_free_o[i] && rd_v_q[i] && rd_v_q[j] && j != i && rd_fid_q[j] == rd_fid_q[i] &&
        rd_age_q[j] < rd_age_q[i])
      rd_older_bad[i] = 1'b1;
    wr_older_bad = '0;
    for (int i = 0; i < TRK_WR; i++)
    for (int j = 0; j < TRK_WR; j++)
    if (wr_free_o[i] && wr_v_q[i] && wr_v_q[j] && j != i && wr_fid_q[j] == wr_fid_q[i] &&
        wr_age_q[j] < wr_age_q[i])
      wr_older_bad[i] = 1'b1;
  end

  // The copy follows the spec's allocation and retirement (the checker's own expectation, not
  // the tracker's free vectors).
  always_ff @(posedge clk_i) begin : p_copy
    if (!rst_ni) begin
      rd_v_q <= '0;
      wr_v_q <= '0;
      seq_q  <= 0;
    end else begin
      for (int i = 0; i < TRK_RD; i++) if (rd_exp_free[i]) rd_v_q[i] <= 1'b0;
      for (int i = 0; i < TRK_WR; i++) if (wr_exp_free[i]) wr_v_q[i] <= 1'b0;
      if (ar_hs && rd_alloc >= 0) begin
        rd_v_q[rd_alloc]   <= 1'b1;
        rd_fid_q[rd_alloc] <= ar_id_i;
        rd_rng_q[rd_alloc] <= range_of(ar_addr_i, ar_len_i, ar_size_i, ar_burst_i);
        rd_age_q[rd_alloc] <= seq_q;
      end
      if (aw_hs && wr_alloc >= 0) begin
        wr_v_q[wr_alloc]   <= 1'b1;
        wr_fid_q[wr_alloc] <= aw_id_i;
        wr_rng_q[wr_alloc] <= range_of(aw_addr_i, aw_len_i, aw_size_i, aw_burst_i);
        wr_age_q[wr_alloc] <= seq_q;
      end
      seq_q <= seq_q + 1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Full flags, capacity, allocation
  // ------------------------------------------------------------------------------------------
  a_rd_full_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> rd_full_o == (&rd_v_q))
  else
    $error(
        "hk_sub_track_chk: rd_full_o %0b, %0d of %0d read entries valid",
        rd_full_o,
        $countones(
            rd_v_q
        ),
        TRK_RD
    );
  a_wr_full_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> wr_full_o == (&wr_v_q))
  else
    $error(
        "hk_sub_track_chk: wr_full_o %0b, %0d of %0d write entries valid",
        wr_full_o,
        $countones(
            wr_v_q
        ),
        TRK_WR
    );
  a_rd_no_alloc_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_hs |-> !rd_full_o && rd_alloc >= 0)
  else $error("hk_sub_track_chk: a read was accepted at the tracker point with no free entry");
  a_wr_no_alloc_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_hs |-> !wr_full_o && wr_alloc >= 0)
  else $error("hk_sub_track_chk: a write was accepted at the tracker point with no free entry");
  // After a handshake the entry it took is valid in the next cycle (no lost allocation).
  a_rd_alloc_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_hs |=> rd_v_q[$past(rd_alloc)])
  else $error("hk_sub_track_chk: read allocation lost");

  // ------------------------------------------------------------------------------------------
  // Free pulses and retirement
  // ------------------------------------------------------------------------------------------
  a_rd_free_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> $onehot0(rd_free_o))
  else $error("hk_sub_track_chk: rd_free_o 0x%0h is not one-hot or zero", rd_free_o);
  a_wr_free_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> $onehot0(wr_free_o))
  else $error("hk_sub_track_chk: wr_free_o 0x%0h is not one-hot or zero", wr_free_o);
  a_rd_free_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> (rd_free_o & ~rd_v_q) == '0)
  else
    $error(
        "hk_sub_track_chk: rd_free_o 0x%0h frees an invalid entry (valid 0x%0h)", rd_free_o, rd_v_q
    );
  a_wr_free_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> (wr_free_o & ~wr_v_q) == '0)
  else
    $error(
        "hk_sub_track_chk: wr_free_o 0x%0h frees an invalid entry (valid 0x%0h)", wr_free_o, wr_v_q
    );
  a_rd_free_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> rd_free_o == rd_exp_free)
  else
    $error(
        {
          "hk_sub_track_chk: R (ID 0x%0h, RLAST %0b, handshake %0b) freed",
          " 0x%0h, the oldest read entry of that ID is 0x%0h"
        },
        r_id_i,
        r_last_i,
        r_valid_i && r_ready_i,
        rd_free_o,
        rd_exp_free
    );
  a_wr_free_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> wr_free_o == wr_exp_free)
  else
    $error(
        {
          "hk_sub_track_chk: B (ID 0x%0h, handshake %0b) freed 0x%0h,",
          " the oldest write entry of that ID is 0x%0h"
        },
        b_id_i,
        b_valid_i && b_ready_i,
        wr_free_o,
        wr_exp_free
    );
  a_rd_no_older :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> rd_older_bad == '0)
  else
    $error(
        "hk_sub_track_chk: read entry 0x%0h retired while an older entry of its ID is valid",
        rd_older_bad
    );
  a_wr_no_older :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> wr_older_bad == '0)
  else
    $error(
        "hk_sub_track_chk: write entry 0x%0h retired while an older entry of its ID is valid",
        wr_older_bad
    );
  // A retired entry is free in the next cycle unless a request takes it again.
  a_rd_free_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |rd_free_o |=> (rd_v_q & $past(
      rd_free_o
  )) == '0)
  else $error("hk_sub_track_chk: a freed read entry stayed valid");

  // ------------------------------------------------------------------------------------------
  // Query ports
  // ------------------------------------------------------------------------------------------
  for (genvar q = 0; q < NUM_Q; q++) begin : g_q
    range_t              q_rng;
    logic   [TRK_RD-1:0] rd_live;
    logic   [TRK_WR-1:0] wr_live;
    logic   [TRK_RD-1:0] rd_fid_exp;
    logic   [TRK_WR-1:0] wr_fid_exp;
    logic   [TRK_RD-1:0] rd_ovl_exp;
    logic   [TRK_WR-1:0] wr_ovl_exp;
    logic   [TRK_RD-1:0] rd_ovl;
    logic   [TRK_WR-1:0] wr_ovl;
    logic   [TRK_RD-1:0] rd_fid;
    logic   [TRK_WR-1:0] wr_fid;
    logic   [ FID_W-1:0] fid;
    assign q_rng = range_of(
        q_addr_i[q*ADDR_W+:ADDR_W], q_len_i[q*8+:8], q_size_i[q*3+:3], q_burst_i[q*2+:2]
    );
    assign fid = q_fid_i[q*FID_W+:FID_W];
    assign rd_ovl = q_rd_ovl_o[q*TRK_RD+:TRK_RD];
    assign wr_ovl = q_wr_ovl_o[q*TRK_WR+:TRK_WR];
    assign rd_fid = q_rd_fid_o[q*TRK_RD+:TRK_RD];
    assign wr_fid = q_wr_fid_o[q*TRK_WR+:TRK_WR];
    // Valid entries that do not retire in this cycle (by the checker's own expectation).
    assign rd_live = rd_v_q & ~rd_exp_free;
    assign wr_live = wr_v_q & ~wr_exp_free;
    always_comb begin : p_qexp
      for (int i = 0; i < TRK_RD; i++) begin
        rd_fid_exp[i] = rd_live[i] && rd_fid_q[i] == fid;
        rd_ovl_exp[i] = rd_live[i] && overlaps(rd_rng_q[i], q_rng);
      end
      for (int i = 0; i < TRK_WR; i++) begin
        wr_fid_exp[i] = wr_live[i] && wr_fid_q[i] == fid;
        wr_ovl_exp[i] = wr_live[i] && overlaps(wr_rng_q[i], q_rng);
      end
    end
    a_q_rd_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |->
                     ((rd_ovl | rd_fid) & ~rd_live) == '0)
    else
      $error(
          "hk_sub_track_chk: query %0d names read entries 0x%0h that are invalid or retiring",
          q,
          (rd_ovl | rd_fid) & ~rd_live
      );
    a_q_wr_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |->
                     ((wr_ovl | wr_fid) & ~wr_live) == '0)
    else
      $error(
          "hk_sub_track_chk: query %0d names write entries 0x%0h that are invalid or retiring",
          q,
          (wr_ovl | wr_fid) & ~wr_live
      );
    a_q_rd_fid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> rd_fid == rd_fid_exp)
    else
      $error(
          "hk_sub_track_chk: query %0d fabric ID 0x%0h: read entries 0x%0h, expected 0x%0h",
          q,
          fid,
          rd_fid,
          rd_fid_exp
      );
    a_q_wr_fid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> wr_fid == wr_fid_exp)
    else
      $error(
          "hk_sub_track_chk: query %0d fabric ID 0x%0h: write entries 0x%0h, expected 0x%0h",
          q,
          fid,
          wr_fid,
          wr_fid_exp
      );
    a_q_rd_ovl_miss :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> (rd_ovl_exp & ~rd_ovl) == '0)
    else
      $error(
          "hk_sub_track_chk: query %0d misses overlapping read entries 0x%0h",
          q,
          rd_ovl_exp & ~rd_ovl
      );
    a_q_wr_ovl_miss :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> (wr_ovl_exp & ~wr_ovl) == '0)
    else
      $error(
          "hk_sub_track_chk: query %0d misses overlapping write entries 0x%0h",
          q,
          wr_ovl_exp & ~wr_ovl
      );
    if (EXACT_TAG) begin : g_exact
      a_q_rd_ovl_exact :
      assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> rd_ovl == rd_ovl_exp)
      else
        $error(
            "hk_sub_track_chk: query %0d: overlapping read entries 0x%0h, expected 0x%0h",
            q,
            rd_ovl,
            rd_ovl_exp
        );
      a_q_wr_ovl_exact :
      assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> wr_ovl == wr_ovl_exp)
      else
        $error(
            "hk_sub_track_chk: query %0d: overlapping write entries 0x%0h, expected 0x%0h",
            q,
            wr_ovl,
            wr_ovl_exp
        );
    end
  end

  // Parameters the checker needs.
  initial begin : p_params
    if (TRK_RD < 1 || TRK_WR < 1 || TAG_W < 1 || NUM_Q < 1 || TRK_MAX > 256)
      $fatal(1, "hk_sub_track_chk: unsupported parameters");
  end
endmodule

`endif
