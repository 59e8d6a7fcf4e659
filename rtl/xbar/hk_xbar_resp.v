// hk_xbar_resp: response crossbar. Per manager m: a B arbiter and an R arbiter (hk_rr_arb,
// NUM_SUB + 1 requesters): source s < NUM_SUB is subordinate s while the manager-index field
// (upper MGR_IDX_W bits) of its fabric ID equals m; source NUM_SUB is m's error responder.
// B is arbitrated per response, R per beat: every accepted beat starts a new round-robin
// arbitration, so beats of different IDs interleave; beats of one ID come from one source
// (the remapper keeps an ID at one destination) and keep their order.
// Fabric ID {manager index, write-table bit, rid}. The output R ID is {write-table bit, rid}
// (RID_W + 1 bits: atomics return R beats with the write table's rid); the output B ID is the
// rid. The error responder's IDs pass as they are.
// A response whose manager index is >= NUM_MGR matches no manager, and a B whose write-table
// bit is 0 is malformed; either is accepted and dropped (sub_*_ready_o high), so a faulty
// subordinate cannot hang the crossbar.
// Latency: zero cycles, combinational from input to output; the slices on either side are the
// registers. Consecutive responses or beats from different sources move without idle cycles.
// Handshakes: AXI valid/ready on every stream; a grant that is not taken is held (hk_rr_arb),
// so an output beat stays stable until mgr_*_ready_i. sub_*_ready_o[s] is the ready of the
// manager that s's response names, through the grant.
// Timing: destination decode one-hot per source, arbiters in parallel, AND-OR muxes.
// Parameters: NUM_MGR 1..9 (fabric managers), NUM_SUB 1..8; MGR_IDX_W = max(1,
// clog2(NUM_MGR)); RID_W >= 1; FID_W = MGR_IDX_W + 1 + RID_W; R_W >= 1.
`default_nettype none

module hk_xbar_resp #(
    parameter integer NUM_MGR      = 2,
    parameter integer NUM_SUB      = 3,
    parameter integer MGR_IDX_W    = 1,
    parameter integer RID_W        = 2,
    parameter integer FID_W        = 3,
    parameter integer R_W          = 1,
    // R burst hold: position of the last bit in the R payload, and the most beats one source
    // keeps the R channel of a manager in one hold (0: per-beat round robin)
    parameter integer R_LAST_BIT   = 0,
    parameter integer R_HOLD_BEATS = 0
) (
    // Clock and reset
    input  wire                         clk_i,            // fabric clock
    input  wire                         rst_ni,           // asynchronous reset, active low
    // B from the subordinate ports
    input  wire [          NUM_SUB-1:0] sub_b_valid_i,    // B response valid
    output wire [          NUM_SUB-1:0] sub_b_ready_o,    // B response taken (or dropped)
    input  wire [    NUM_SUB*FID_W-1:0] sub_b_id_i,       // fabric ID {manager, table, rid}
    input  wire [        NUM_SUB*2-1:0] sub_b_resp_i,     // BRESP
    // R from the subordinate ports
    input  wire [          NUM_SUB-1:0] sub_r_valid_i,    // R beat valid
    output wire [          NUM_SUB-1:0] sub_r_ready_o,    // R beat taken (or dropped)
    input  wire [    NUM_SUB*FID_W-1:0] sub_r_id_i,       // fabric ID {manager, table, rid}
    input  wire [      NUM_SUB*R_W-1:0] sub_r_payload_i,  // R payload
    // B from the error responders, one per manager
    input  wire [          NUM_MGR-1:0] err_b_valid_i,    // error B valid
    output wire [          NUM_MGR-1:0] err_b_ready_o,    // error B taken
    input  wire [    NUM_MGR*RID_W-1:0] err_b_rid_i,      // remapped ID
    input  wire [        NUM_MGR*2-1:0] err_b_resp_i,     // BRESP
    // R from the error responders, one per manager
    input  wire [          NUM_MGR-1:0] err_r_valid_i,    // error R beat valid
    output wire [          NUM_MGR-1:0] err_r_ready_o,    // error R beat taken
    input  wire [NUM_MGR*(RID_W+1)-1:0] err_r_rid_i,      // {write-table bit, remapped ID}
    input  wire [      NUM_MGR*R_W-1:0] err_r_payload_i,  // R payload
    // B to the manager nodes
    output wire [          NUM_MGR-1:0] mgr_b_valid_o,    // B response valid
    input  wire [          NUM_MGR-1:0] mgr_b_ready_i,    // manager node takes the B response
    output wire [    NUM_MGR*RID_W-1:0] mgr_b_rid_o,      // remapped ID
    output wire [        NUM_MGR*2-1:0] mgr_b_resp_o,     // BRESP
    // R to the manager nodes
    output wire [          NUM_MGR-1:0] mgr_r_valid_o,    // R beat valid
    input  wire [          NUM_MGR-1:0] mgr_r_ready_i,    // manager node takes the R beat
    output wire [NUM_MGR*(RID_W+1)-1:0] mgr_r_rid_o,      // {write-table bit, remapped ID}
    output wire [      NUM_MGR*R_W-1:0] mgr_r_payload_o   // R payload
);

  `include "hk_axi_defs.vh"

  localparam integer MGR_IDX_W_EXP = (NUM_MGR > 1) ? $clog2(NUM_MGR) : 1;
  // Sources per manager: the subordinates, then the error responder.
  localparam integer NUM_SRC = NUM_SUB + 1;
  localparam integer SRC_IDX_W = $clog2(NUM_SRC);
  localparam integer SRC_ERR = NUM_SUB;
  // Fabric ID fields.
  localparam integer FID_RID_LSB = 0;
  localparam integer FID_TBL_BIT = FID_RID_LSB + RID_W;
  localparam integer FID_MGR_LSB = FID_TBL_BIT + 1;
  // R ID towards the manager node: {write-table bit, rid}.
  localparam integer RRID_W = RID_W + 1;
  // Arbitrated B and R payloads: {rid, response payload}.
  localparam integer BSEL_RESP_LSB = 0;
  localparam integer BSEL_RID_LSB = BSEL_RESP_LSB + HK_RESP_W;
  localparam integer BSEL_W = BSEL_RID_LSB + RID_W;
  localparam integer RSEL_DATA_LSB = 0;
  localparam integer RSEL_RID_LSB = RSEL_DATA_LSB + R_W;
  localparam integer RSEL_W = RSEL_RID_LSB + RRID_W;
  // R burst hold: beats of one hold, 1 .. R_HOLD_BEATS.
  localparam integer HOLD_W = (R_HOLD_BEATS > 1) ? $clog2(R_HOLD_BEATS + 1) : 1;
  localparam [HOLD_W-1:0] HOLD_ONE = 1;
  localparam integer HOLD_LAST_INT = (R_HOLD_BEATS > 0) ? R_HOLD_BEATS - 1 : 0;
  localparam [HOLD_W-1:0] HOLD_LAST = HOLD_LAST_INT[HOLD_W-1:0];

  // Parameter checks.
  generate
    if ((NUM_MGR < 1) || (NUM_MGR > 9)) begin : g_err_num_mgr
      initial begin
        $display("ERROR: hk_xbar_resp: NUM_MGR = %0d must be 1..9", NUM_MGR);
        $finish;
      end
    end
    if ((NUM_SUB < 1) || (NUM_SUB > 8)) begin : g_err_num_sub
      initial begin
        $display("ERROR: hk_xbar_resp: NUM_SUB = %0d must be 1..8", NUM_SUB);
        $finish;
      end
    end
    if (MGR_IDX_W != MGR_IDX_W_EXP) begin : g_err_mgr_idx_w
      initial begin
        $display("ERROR: hk_xbar_resp: MGR_IDX_W = %0d must be max(1, clog2(NUM_MGR)) = %0d",
                 MGR_IDX_W, MGR_IDX_W_EXP);
        $finish;
      end
    end
    if (RID_W < 1) begin : g_err_rid_w
      initial begin
        $display("ERROR: hk_xbar_resp: RID_W = %0d must be at least 1", RID_W);
        $finish;
      end
    end
    if (FID_W != MGR_IDX_W + 1 + RID_W) begin : g_err_fid_w
      initial begin
        $display("ERROR: hk_xbar_resp: FID_W = %0d must be MGR_IDX_W + 1 + RID_W = %0d", FID_W,
                 MGR_IDX_W + 1 + RID_W);
        $finish;
      end
    end
    if (R_W < 1) begin : g_err_r_w
      initial begin
        $display("ERROR: hk_xbar_resp: R_W = %0d must be at least 1", R_W);
        $finish;
      end
    end
    if ((R_LAST_BIT < 0) || (R_LAST_BIT >= R_W)) begin : g_err_r_last_bit
      initial begin
        $display("ERROR: hk_xbar_resp: R_LAST_BIT = %0d must be below R_W = %0d", R_LAST_BIT, R_W);
        $finish;
      end
    end
    if ((R_HOLD_BEATS == 1) || (R_HOLD_BEATS < 0) || (R_HOLD_BEATS > 256)) begin : g_err_hold
      initial begin
        $display("ERROR: hk_xbar_resp: R_HOLD_BEATS = %0d must be 0 or 2..256", R_HOLD_BEATS);
        $finish;
      end
    end
  endgenerate

  // Per-subordinate decode, shared by all managers.
  wire [  NUM_SUB*NUM_MGR-1:0] xrs_b_dst_oh;  // bit s*NUM_MGR+m: s's B names manager m
  wire [  NUM_SUB*NUM_MGR-1:0] xrs_r_dst_oh;  // bit s*NUM_MGR+m: s's R names manager m
  wire [          NUM_SUB-1:0] xrs_b_drop;  // s's B names no manager or the read table: drop
  wire [          NUM_SUB-1:0] xrs_r_drop;  // s's R names no manager: drop it
  wire [   NUM_SUB*BSEL_W-1:0] xrs_sub_bsel;  // {rid, BRESP} per subordinate
  wire [   NUM_SUB*RSEL_W-1:0] xrs_sub_rsel;  // {rid, R payload} per subordinate
  // Per-manager grants.
  wire [  NUM_MGR*NUM_SRC-1:0] xrs_b_gnt;  // bit m*NUM_SRC+k: m's B arbiter grants k
  wire [  NUM_MGR*NUM_SRC-1:0] xrs_r_gnt;  // bit m*NUM_SRC+k: m's R arbiter grants k
  // Grant indices: not needed, the muxes use the one-hot grants (the names and the attribute
  // mark them unused for Verilator and slang).
  (* unused *)
  wire [NUM_MGR*SRC_IDX_W-1:0] xrs_unused_b_gnt_idx;
  (* unused *)
  wire [NUM_MGR*SRC_IDX_W-1:0] xrs_unused_r_gnt_idx;

  genvar m;
  genvar s;

  // Destination decode: one comparator per (subordinate, manager) pair, in parallel.
  generate
    for (s = 0; s < NUM_SUB; s = s + 1) begin : g_sub
      for (m = 0; m < NUM_MGR; m = m + 1) begin : g_mgr_dec
        // A B belongs to the write table: table bit 0 matches no manager.
        assign xrs_b_dst_oh[s*NUM_MGR+m] = sub_b_id_i[s*FID_W+FID_TBL_BIT] &&
            (sub_b_id_i[s*FID_W+FID_MGR_LSB+:MGR_IDX_W] == m);
        assign xrs_r_dst_oh[s*NUM_MGR+m] = (sub_r_id_i[s*FID_W+FID_MGR_LSB+:MGR_IDX_W] == m);
      end
      // Manager index >= NUM_MGR (R and B) or table bit 0 (B): accepted and dropped. The R
      // term is constant 0 when NUM_MGR is a power of two.
      assign xrs_b_drop[s] = !(|xrs_b_dst_oh[s*NUM_MGR+:NUM_MGR]);
      assign xrs_r_drop[s] = !(|xrs_r_dst_oh[s*NUM_MGR+:NUM_MGR]);
      assign xrs_sub_bsel[s*BSEL_W+BSEL_RESP_LSB+:HK_RESP_W] = sub_b_resp_i[s*HK_RESP_W+:HK_RESP_W];
      assign xrs_sub_bsel[s*BSEL_W+BSEL_RID_LSB+:RID_W] = sub_b_id_i[s*FID_W+FID_RID_LSB+:RID_W];
      assign xrs_sub_rsel[s*RSEL_W+RSEL_DATA_LSB+:R_W] = sub_r_payload_i[s*R_W+:R_W];
      assign xrs_sub_rsel[s*RSEL_W+RSEL_RID_LSB+:RRID_W] = sub_r_id_i[s*FID_W+FID_RID_LSB+:RRID_W];
    end
  endgenerate

  // Ready back to the subordinates: a response names one manager, so at most one term of
  // each OR is high.
  generate
    for (s = 0; s < NUM_SUB; s = s + 1) begin : g_sub_ready
      wire [NUM_MGR-1:0] xrs_b_ready_terms;
      wire [NUM_MGR-1:0] xrs_r_ready_terms;
      for (m = 0; m < NUM_MGR; m = m + 1) begin : g_mgr_term
        assign xrs_b_ready_terms[m] = xrs_b_gnt[m*NUM_SRC+s] && mgr_b_ready_i[m];
        assign xrs_r_ready_terms[m] = xrs_r_gnt[m*NUM_SRC+s] && mgr_r_ready_i[m];
      end
      assign sub_b_ready_o[s] = xrs_b_drop[s] || (|xrs_b_ready_terms);
      assign sub_r_ready_o[s] = xrs_r_drop[s] || (|xrs_r_ready_terms);
    end
  endgenerate

  generate
    for (m = 0; m < NUM_MGR; m = m + 1) begin : g_mgr
      wire [NUM_SRC-1:0] xrs_b_req;
      wire [NUM_SRC-1:0] xrs_r_req;
      wire               xrs_b_gnt_valid;
      wire               xrs_r_gnt_valid;
      wire               xrs_b_ack;
      wire               xrs_r_ack;
      wire [ BSEL_W-1:0] xrs_err_bsel;
      wire [ RSEL_W-1:0] xrs_err_rsel;
      reg  [ BSEL_W-1:0] xrs_bsel;
      reg  [ RSEL_W-1:0] xrs_rsel;

      for (s = 0; s < NUM_SUB; s = s + 1) begin : g_sub_req
        assign xrs_b_req[s] = sub_b_valid_i[s] && xrs_b_dst_oh[s*NUM_MGR+m];
        assign xrs_r_req[s] = sub_r_valid_i[s] && xrs_r_dst_oh[s*NUM_MGR+m];
      end
      assign xrs_b_req[SRC_ERR] = err_b_valid_i[m];
      assign xrs_r_req[SRC_ERR] = err_r_valid_i[m];

      // B arbiter: one arbitration per response.
      hk_rr_arb #(
          .N    (NUM_SRC),
          .IDX_W(SRC_IDX_W)
      ) u_b_arb (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .req_i      (xrs_b_req),
          .gnt_o      (xrs_b_gnt[m*NUM_SRC+:NUM_SRC]),
          .gnt_idx_o  (xrs_unused_b_gnt_idx[m*SRC_IDX_W+:SRC_IDX_W]),
          .gnt_valid_o(xrs_b_gnt_valid),
          .ack_i      (xrs_b_ack)
      );

      // R burst hold: after an accepted beat without the last bit, the source keeps the R
      // channel while it has a beat ready, for at most R_HOLD_BEATS beats of the burst; the
      // hold ends at once when the source pauses (no valid), at its last beat or at the cap.
      // Only the held source is shown to the round-robin arbiter while it requests, so a grant
      // the arbiter holds (manager not ready) is always for a source it still sees.
      wire [NUM_SRC-1:0] xrs_r_req_arb;  // requests shown to the R arbiter
      if (R_HOLD_BEATS > 0) begin : g_r_hold
        reg  [NUM_SRC-1:0] xrs_hold_oh_d;  // held source, one-hot (zero: no hold)
        reg  [NUM_SRC-1:0] xrs_hold_oh_q;
        reg  [ HOLD_W-1:0] xrs_hold_cnt_d;  // beats accepted in the hold so far
        reg  [ HOLD_W-1:0] xrs_hold_cnt_q;
        wire               xrs_hold_on;  // the held source has a beat ready
        wire               xrs_r_last;  // the accepted beat is its burst's last

        assign xrs_hold_on = |(xrs_hold_oh_q & xrs_r_req);
        assign xrs_r_req_arb = xrs_hold_on ? xrs_hold_oh_q : xrs_r_req;
        assign xrs_r_last = xrs_rsel[RSEL_DATA_LSB+R_LAST_BIT];

        always @(*) begin : p_hold_next
          xrs_hold_oh_d  = xrs_hold_on ? xrs_hold_oh_q : {NUM_SRC{1'b0}};
          xrs_hold_cnt_d = xrs_hold_cnt_q;
          if (xrs_r_ack) begin
            if (xrs_r_last || (xrs_hold_on && (xrs_hold_cnt_q == HOLD_LAST))) begin
              xrs_hold_oh_d = {NUM_SRC{1'b0}};
            end else if (xrs_hold_on) begin
              xrs_hold_cnt_d = xrs_hold_cnt_q + HOLD_ONE;
            end else begin
              // A beat of a new hold: its first beat is counted.
              xrs_hold_oh_d  = xrs_r_gnt[m*NUM_SRC+:NUM_SRC];
              xrs_hold_cnt_d = HOLD_ONE;
            end
          end
        end

        always @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            xrs_hold_oh_q  <= {NUM_SRC{1'b0}};
            xrs_hold_cnt_q <= {HOLD_W{1'b0}};
          end else begin
            xrs_hold_oh_q  <= xrs_hold_oh_d;
            xrs_hold_cnt_q <= xrs_hold_cnt_d;
          end
        end
      end else begin : g_r_per_beat
        assign xrs_r_req_arb = xrs_r_req;
      end

      // R arbiter: the priority moves past the source of every accepted beat; with the burst
      // hold it sees only the held source while that source requests.
      hk_rr_arb #(
          .N    (NUM_SRC),
          .IDX_W(SRC_IDX_W)
      ) u_r_arb (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .req_i      (xrs_r_req_arb),
          .gnt_o      (xrs_r_gnt[m*NUM_SRC+:NUM_SRC]),
          .gnt_idx_o  (xrs_unused_r_gnt_idx[m*SRC_IDX_W+:SRC_IDX_W]),
          .gnt_valid_o(xrs_r_gnt_valid),
          .ack_i      (xrs_r_ack)
      );

      assign xrs_b_ack = xrs_b_gnt_valid && mgr_b_ready_i[m];
      assign xrs_r_ack = xrs_r_gnt_valid && mgr_r_ready_i[m];

      // The error responder's {rid, response payload}, the last source of the muxes.
      assign xrs_err_bsel[BSEL_RESP_LSB+:HK_RESP_W] = err_b_resp_i[m*HK_RESP_W+:HK_RESP_W];
      assign xrs_err_bsel[BSEL_RID_LSB+:RID_W] = err_b_rid_i[m*RID_W+:RID_W];
      assign xrs_err_rsel[RSEL_DATA_LSB+:R_W] = err_r_payload_i[m*R_W+:R_W];
      assign xrs_err_rsel[RSEL_RID_LSB+:RRID_W] = err_r_rid_i[m*RRID_W+:RRID_W];

      // AND-OR muxes over the one-hot grants.
      always @(*) begin : p_b_mux
        integer k;
        xrs_bsel = xrs_err_bsel & {BSEL_W{xrs_b_gnt[m*NUM_SRC+SRC_ERR]}};
        for (k = 0; k < NUM_SUB; k = k + 1) begin
          xrs_bsel = xrs_bsel | (xrs_sub_bsel[k*BSEL_W+:BSEL_W] & {BSEL_W{xrs_b_gnt[m*NUM_SRC+k]}});
        end
      end

      always @(*) begin : p_r_mux
        integer k;
        xrs_rsel = xrs_err_rsel & {RSEL_W{xrs_r_gnt[m*NUM_SRC+SRC_ERR]}};
        for (k = 0; k < NUM_SUB; k = k + 1) begin
          xrs_rsel = xrs_rsel | (xrs_sub_rsel[k*RSEL_W+:RSEL_W] & {RSEL_W{xrs_r_gnt[m*NUM_SRC+k]}});
        end
      end

      assign err_b_ready_o[m] = xrs_b_gnt[m*NUM_SRC+SRC_ERR] && mgr_b_ready_i[m];
      assign err_r_ready_o[m] = xrs_r_gnt[m*NUM_SRC+SRC_ERR] && mgr_r_ready_i[m];

      assign mgr_b_valid_o[m] = xrs_b_gnt_valid;
      assign mgr_b_rid_o[m*RID_W+:RID_W] = xrs_bsel[BSEL_RID_LSB+:RID_W];
      assign mgr_b_resp_o[m*HK_RESP_W+:HK_RESP_W] = xrs_bsel[BSEL_RESP_LSB+:HK_RESP_W];
      assign mgr_r_valid_o[m] = xrs_r_gnt_valid;
      assign mgr_r_rid_o[m*RRID_W+:RRID_W] = xrs_rsel[RSEL_RID_LSB+:RRID_W];
      assign mgr_r_payload_o[m*R_W+:R_W] = xrs_rsel[RSEL_DATA_LSB+:R_W];
    end
  endgenerate

endmodule

`default_nettype wire
