// hk_sub_arb: two-level AW or AR arbiter of one subordinate port over NUM_MGR managers.
// Function: candidates in order: (1) a grant offered and not taken is offered again; (2) the
// owner of the current TDMA slot (slot_owner_i, a register of the port's hk_arb_slot) wins
// while it requests; (3) the grant-sequence owner under its send limit (hk_arb_limit)
// continues while it is among the highest AxQOS requesters; (4) the highest-AxQOS requesters
// (hk_arb_prio) go to a round-robin pick (hk_rr_pick) whose pointer moves on second-level
// grants only.
// Latency: zero cycles, combinational from req_* to gnt_*; the subordinate-port slice is the
// register. The hold, pointer and sequence registers update in the cycle of the handshake.
// The event outputs are registers: the previous cycle's requests, takes and grant level.
// Handshakes: req_valid_i[m]/req_ready_o[m] and gnt_valid_o/gnt_ready_i are AXI valid/ready;
// req_ready_o[m] = grant[m] && gnt_ready_i. A grant not taken is held, whatever the slot,
// AxQOS, limits or hold mask do meanwhile, so gnt_* stay stable until the handshake.
// Requesters must not withdraw a request (AXI). Hold mask: no grant starts to a manager whose
// hold_i bit is set (registered at its source; one AND on each request).
// Timing: requests come from registers; AxQOS priority is a parallel pairwise compare; the slot
// owner and sequence owner are registers; the grant is one-hot and selects the payload and the
// sequence update through AND-OR muxes; only flops load the grant for the events.
// Parameters: NUM_MGR 1..9; MGR_IDX_W = max(1, clog2(NUM_MGR)); PAYLOAD_W >= 1; LEN_LSB and
// QOS_LSB place the 8-bit AxLEN and 4-bit AxQOS in the payload; ARB_SLOTS 8..64, multiple of 8.
`default_nettype none

module hk_sub_arb #(
    parameter integer NUM_MGR   = 2,
    parameter integer MGR_IDX_W = 1,
    parameter integer PAYLOAD_W = 12,
    parameter integer LEN_LSB   = 0,
    parameter integer QOS_LSB   = 8,
    parameter integer ARB_SLOTS = 16,
    // Configuration bus width: HK_ARB_CFG_W of hk_arb.vh (checked)
    parameter integer ARB_CFG_W = 1 + 7 + 8 + NUM_MGR * 12 + ARB_SLOTS * 4
) (
    // Clock and reset
    input  wire                         clk_i,          // fabric clock
    input  wire                         rst_ni,         // asynchronous reset, active low
    // Requests, one per manager
    input  wire [          NUM_MGR-1:0] req_valid_i,    // manager m requests this channel
    output wire [          NUM_MGR-1:0] req_ready_o,    // manager m's request is taken
    input  wire [NUM_MGR*PAYLOAD_W-1:0] req_payload_i,  // payload of manager m's request
    input  wire [          NUM_MGR-1:0] hold_i,         // start no grant to manager m
    // Granted request towards the subordinate port
    output wire                         gnt_valid_o,    // a request is granted
    input  wire                         gnt_ready_i,    // the granted request is taken
    output wire [        MGR_IDX_W-1:0] gnt_mgr_o,      // index of the granted manager
    output wire [        PAYLOAD_W-1:0] gnt_payload_o,  // payload of the granted request
    // Configuration from the register block and the port's frame
    input  wire [        ARB_CFG_W-1:0] cfg_i,          // subordinate's configuration bus
    input  wire [          NUM_MGR-1:0] slot_owner_i,   // owner of the current slot, one-hot
    // Events for the performance monitor: the previous cycle's values (registers)
    output wire [          NUM_MGR-1:0] evt_req_o,      // request vector (req_valid_i)
    output wire [          NUM_MGR-1:0] evt_take_o,     // request taken, one-hot or zero
    output wire                         evt_lvl1_o      // the grant was first-level
);

  `include "hk_arb.vh"

  localparam integer MGR_IDX_W_EXP = (NUM_MGR > 1) ? $clog2(NUM_MGR) : 1;

  // Parameter checks.
  generate
    if ((NUM_MGR < 1) || (NUM_MGR > 9)) begin : g_err_num_mgr
      initial begin
        $display("ERROR: hk_sub_arb: NUM_MGR = %0d must be 1..9", NUM_MGR);
        $finish;
      end
    end
    if (MGR_IDX_W != MGR_IDX_W_EXP) begin : g_err_mgr_idx_w
      initial begin
        $display("ERROR: hk_sub_arb: MGR_IDX_W = %0d must be max(1, clog2(NUM_MGR)) = %0d",
                 MGR_IDX_W, MGR_IDX_W_EXP);
        $finish;
      end
    end
    if ((LEN_LSB < 0) || (LEN_LSB + 8 > PAYLOAD_W) || (QOS_LSB < 0) ||
        (QOS_LSB + 4 > PAYLOAD_W)) begin : g_err_fields
      initial begin
        $display("ERROR: hk_sub_arb: LEN_LSB = %0d or QOS_LSB = %0d outside PAYLOAD_W = %0d",
                 LEN_LSB, QOS_LSB, PAYLOAD_W);
        $finish;
      end
    end
    if (ARB_CFG_W != HK_ARB_CFG_W) begin : g_err_cfg_w
      initial begin
        $display("ERROR: hk_sub_arb: ARB_CFG_W = %0d must be %0d", ARB_CFG_W, HK_ARB_CFG_W);
        $finish;
      end
    end
  endgenerate

  // Grant hold state (declared here: the hold mask exempts the grant already presented).
  reg                  sarb_hold_d;
  reg                  sarb_hold_q;
  reg  [  NUM_MGR-1:0] sarb_hold_oh_d;
  reg  [  NUM_MGR-1:0] sarb_hold_oh_q;
  reg                  sarb_hold_lvl1_d;
  reg                  sarb_hold_lvl1_q;

  // Hold mask: a held manager's request takes part in no candidate case, except the grant
  // already presented and not taken, which stays offered until its handshake. The mask is
  // from registers only.
  wire [  NUM_MGR-1:0] sarb_hold_pass = ~hold_i | (sarb_hold_oh_q & {NUM_MGR{sarb_hold_q}});
  wire [  NUM_MGR-1:0] sarb_req = req_valid_i & sarb_hold_pass;

  // Request fields.
  reg  [NUM_MGR*8-1:0] sarb_len;  // AxLEN per manager
  reg  [NUM_MGR*4-1:0] sarb_qos;  // AxQOS per manager

  always @(*) begin : p_fields
    integer m;
    for (m = 0; m < NUM_MGR; m = m + 1) begin
      sarb_len[m*8+:8] = req_payload_i[m*PAYLOAD_W+LEN_LSB+:8];
      sarb_qos[m*4+:4] = req_payload_i[m*PAYLOAD_W+QOS_LSB+:4];
    end
  end

  wire [  NUM_MGR-1:0] sarb_owner;  // owner of the current slot, one-hot or zero
  wire [  NUM_MGR-1:0] sarb_top;  // requesters at the highest AxQOS
  wire [  NUM_MGR-1:0] sarb_seq;  // grant-sequence owner that may continue
  wire [  NUM_MGR-1:0] sarb_owner_req;  // the slot owner's request
  wire [  NUM_MGR-1:0] sarb_seq_cont;  // the sequence owner's request, if it may continue
  wire                 sarb_lvl1;  // the grant of this cycle is a first-level grant
  wire [  NUM_MGR-1:0] sarb_lvl1_gnt;  // first-level grant, one-hot
  wire [  NUM_MGR-1:0] sarb_rr_gnt;  // round-robin pick among the highest AxQOS
  // The pick's own next mask is not used: the pointer follows the final second-level grant.
  (* unused *)
  wire [  NUM_MGR-1:0] sarb_unused_rr_above;
  reg  [  NUM_MGR-1:0] sarb_lvl2_gnt;  // second-level grant, one-hot
  reg  [  NUM_MGR-1:0] sarb_rr_above;  // pointer past the second-level grant
  reg  [  NUM_MGR-1:0] sarb_rr_mask_d;  // candidates at or above the round-robin pointer
  reg  [  NUM_MGR-1:0] sarb_rr_mask_q;
  wire [  NUM_MGR-1:0] sarb_gnt;  // final grant, one-hot or zero
  wire                 sarb_gnt_valid;
  wire                 sarb_take;  // grant handshake
  reg  [MGR_IDX_W-1:0] sarb_gnt_idx;
  reg  [PAYLOAD_W-1:0] sarb_payload;
  // Event registers.
  reg  [  NUM_MGR-1:0] sarb_evt_req_q;
  reg  [  NUM_MGR-1:0] sarb_evt_take_q;
  reg                  sarb_evt_lvl1_q;

  // First level: the owner of the current slot is a register of the port's frame.
  assign sarb_owner = slot_owner_i;

  // The frame's fields of the configuration bus are read by hk_arb_slot, not here.
  (* unused *)
  wire [HK_ARB_FRAME_W+HK_ARB_SLOT_LEN_W-1:0] sarb_unused_cfg_frame =
      cfg_i[HK_ARB_CFG_FRAME_LSB+:HK_ARB_FRAME_W+HK_ARB_SLOT_LEN_W];
  (* unused *)
  wire [ARB_SLOTS*HK_ARB_ENTRY_W-1:0] sarb_unused_cfg_table =
      cfg_i[HK_ARB_CFG_TABLE_LSB+:ARB_SLOTS*HK_ARB_ENTRY_W];

  // Second level: AxQOS priority and send limit.
  hk_arb_prio #(
      .NUM_MGR(NUM_MGR)
  ) u_prio (
      .req_valid_i(sarb_req),
      .req_qos_i  (sarb_qos),
      .qos_en_i   (cfg_i[HK_ARB_CFG_QOS_EN_BIT]),
      .top_o      (sarb_top)
  );

  hk_arb_limit #(
      .NUM_MGR(NUM_MGR)
  ) u_limit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .limit_i  (cfg_i[HK_ARB_CFG_LIMIT_LSB+:NUM_MGR*HK_ARB_LIMIT_W]),
      .req_len_i(sarb_len),
      .take_i   (sarb_take && !sarb_lvl1),
      .gnt_oh_i (sarb_gnt),
      .seq_oh_o (sarb_seq)
  );

  // Candidate selection. A held grant keeps its manager and level; otherwise a requesting slot
  // owner wins at the first level; otherwise the round-robin core picks among the continuing
  // sequence owner alone, or the highest-AxQOS requesters.
  assign sarb_owner_req = sarb_req & sarb_owner;
  assign sarb_seq_cont  = sarb_seq & sarb_req & sarb_top;
  assign sarb_lvl1      = sarb_hold_q ? sarb_hold_lvl1_q : (|sarb_owner_req);
  assign sarb_lvl1_gnt  = sarb_hold_q ? (sarb_hold_oh_q & sarb_req) : sarb_owner_req;

  // Round-robin pick over the highest-AxQOS requesters, in parallel with the other cases (a
  // held grant, the slot owner and a continuing sequence are one-hot and need no pick), so the
  // pick does not wait for the case decision. The arbiter keeps the pointer itself (hk_rr_arb's
  // contract forbids a candidate set that shrinks between grants).
  hk_rr_pick #(
      .N(NUM_MGR)
  ) u_rr_pick (
      .req_i  (sarb_top),
      .mask_i (sarb_rr_mask_q),
      .gnt_o  (sarb_rr_gnt),
      .above_o(sarb_unused_rr_above)
  );

  // Second-level grant: held, continuing sequence, or the pick.
  always @(*) begin : p_lvl2_gnt
    if (sarb_hold_q) begin
      sarb_lvl2_gnt = sarb_hold_oh_q & sarb_req;
    end else if (|sarb_seq_cont) begin
      sarb_lvl2_gnt = sarb_seq_cont;
    end else begin
      sarb_lvl2_gnt = sarb_rr_gnt;
    end
  end

  // Pointer past the granted manager (requesters strictly above it), loaded on a second-level
  // grant taken; first-level grants leave it alone.
  always @(*) begin : p_rr_above
    integer i;
    integer j;
    for (i = 0; i < NUM_MGR; i = i + 1) begin
      sarb_rr_above[i] = 1'b0;
      for (j = 0; j < i; j = j + 1) begin
        sarb_rr_above[i] = sarb_rr_above[i] | sarb_lvl2_gnt[j];
      end
    end
  end

  always @(*) begin : p_rr_mask_next
    sarb_rr_mask_d = sarb_rr_mask_q;
    if (sarb_take && !sarb_lvl1) begin
      sarb_rr_mask_d = sarb_rr_above;
    end
  end

  assign sarb_gnt       = sarb_lvl1 ? sarb_lvl1_gnt : sarb_lvl2_gnt;
  // Every case grants a requester whenever one requests (requesters never withdraw), so the
  // valid is the OR of the (unheld) requests, off the candidate path.
  assign sarb_gnt_valid = |sarb_req;
  assign sarb_take      = sarb_gnt_valid && gnt_ready_i;

  // Grant hold, and its level, for the next cycle.
  always @(*) begin : p_hold_next
    sarb_hold_d      = sarb_gnt_valid && !gnt_ready_i;
    sarb_hold_oh_d   = sarb_gnt;
    sarb_hold_lvl1_d = sarb_lvl1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sarb_hold_q      <= 1'b0;
      sarb_hold_oh_q   <= {NUM_MGR{1'b0}};
      sarb_hold_lvl1_q <= 1'b0;
      sarb_rr_mask_q   <= {NUM_MGR{1'b1}};
    end else begin
      sarb_hold_q      <= sarb_hold_d;
      sarb_hold_oh_q   <= sarb_hold_oh_d;
      sarb_hold_lvl1_q <= sarb_hold_lvl1_d;
      sarb_rr_mask_q   <= sarb_rr_mask_d;
    end
  end

  // Index of the one-hot grant: OR of the indices of the set bits.
  always @(*) begin : p_index
    integer m;
    sarb_gnt_idx = {MGR_IDX_W{1'b0}};
    for (m = 0; m < NUM_MGR; m = m + 1) begin
      if (sarb_gnt[m]) begin
        sarb_gnt_idx = sarb_gnt_idx | m[MGR_IDX_W-1:0];
      end
    end
  end

  // Payload select: AND-OR over the one-hot grant.
  always @(*) begin : p_payload_mux
    integer m;
    sarb_payload = {PAYLOAD_W{1'b0}};
    for (m = 0; m < NUM_MGR; m = m + 1) begin
      sarb_payload = sarb_payload |
          (req_payload_i[m*PAYLOAD_W+:PAYLOAD_W] & {PAYLOAD_W{sarb_gnt[m]}});
    end
  end

  assign req_ready_o   = sarb_gnt & {NUM_MGR{gnt_ready_i}};
  assign gnt_valid_o   = sarb_gnt_valid;
  assign gnt_mgr_o     = sarb_gnt_idx;
  assign gnt_payload_o = sarb_payload;

  // Events: registered, so that no observer loads the request-to-grant path.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sarb_evt_req_q  <= {NUM_MGR{1'b0}};
      sarb_evt_take_q <= {NUM_MGR{1'b0}};
      sarb_evt_lvl1_q <= 1'b0;
    end else begin
      sarb_evt_req_q  <= req_valid_i;
      sarb_evt_take_q <= req_ready_o;
      sarb_evt_lvl1_q <= sarb_lvl1;
    end
  end

  assign evt_req_o  = sarb_evt_req_q;
  assign evt_take_o = sarb_evt_take_q;
  assign evt_lvl1_o = sarb_evt_lvl1_q;

endmodule

`default_nettype wire
