// Hickory-AXI checker: hk_sub_arb (two-level arbiter of one address channel of one subordinate
// port), bound to every instance; ports only. The owner of the current slot is the arbiter's
// input slot_owner_i (a register of the port's frame, hk_arb_slot); the frame itself, its swap
// and the registered event outputs are not checked here.
//
// Rules (arbiter page; architecture specification, "Request crossbar"):
//   - req_ready_o is one-hot or zero, and only the granted manager's, in the cycle of the
//     handshake at the output;
//   - the grant names a requesting manager and carries its payload; a grant is shown whenever
//     some manager requests; a grant not taken is held with its payload (stream rules);
//   - the slot owner wins: a fresh decision (no grant held from the cycle before) while the
//     current slot's owner requests grants the owner;
//   - second level: a fresh decision that is not a slot-owner grant goes to a requester at the
//     highest requesting AxQOS (QoS on); an open grant sequence continues while its manager
//     requests at the highest AxQOS; a sequence that has reached its send limit is not
//     continued while another candidate requests; a sequence never carries more than
//     max(SEND_LIMIT, 1) - 1 + 256 beats;
//   - no starvation with QoS off in cycles without a reserved slot: a requester that is not
//     held waits for at most NUM_MGR - 1 grant sequences of other managers (arbiter page,
//     "Starvation bound"; the count restarts while the manager is held or a slot is reserved);
//   - hold mask (arbiter page, "Hold mask"): every decision rule above reads the requests that
//     the arbiter sees, req_valid_i & (~hold_i | the held grant's manager): a held manager is
//     not granted at a new decision and does not count as the slot owner requesting, while a
//     grant already presented stays until taken;
//   - the requesters' side keeps the handshake rules (held until taken, stable).

`ifndef HK_SUB_ARB_CHK_SV
`define HK_SUB_ARB_CHK_SV

module hk_sub_arb_chk #(
    parameter integer NUM_MGR   = 2,
    parameter integer MGR_IDX_W = 1,
    parameter integer PAYLOAD_W = 1,
    parameter integer LEN_LSB   = 0,
    parameter integer QOS_LSB   = 0,
    parameter integer ARB_SLOTS = 16,
    parameter integer ARB_CFG_W = 1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [          NUM_MGR-1:0] req_valid_i,
    input logic [          NUM_MGR-1:0] req_ready_o,
    input logic [NUM_MGR*PAYLOAD_W-1:0] req_payload_i,
    input logic [          NUM_MGR-1:0] hold_i,
    input logic                         gnt_valid_o,
    input logic                         gnt_ready_i,
    input logic [        MGR_IDX_W-1:0] gnt_mgr_o,
    input logic [        PAYLOAD_W-1:0] gnt_payload_o,
    input logic [        ARB_CFG_W-1:0] cfg_i,
    input logic [          NUM_MGR-1:0] slot_owner_i
);

  `include "hk_arb.vh"

  localparam integer MIN_IDX_W = (NUM_MGR > 1) ? $clog2(NUM_MGR) : 1;

  if (NUM_MGR < 1 || NUM_MGR > 9) begin : g_bad_num_mgr
    initial $fatal(1, "ERROR: hk_sub_arb_chk: NUM_MGR = %0d is not supported", NUM_MGR);
  end
  if (MGR_IDX_W < MIN_IDX_W) begin : g_bad_mgr_idx_w
    initial $fatal(1, "ERROR: hk_sub_arb_chk: MGR_IDX_W = %0d is not supported", MGR_IDX_W);
  end
  if (ARB_CFG_W != HK_ARB_CFG_W) begin : g_bad_cfg_w
    initial
      $fatal(
          1, "ERROR: hk_sub_arb_chk: ARB_CFG_W = %0d, hk_arb.vh gives %0d", ARB_CFG_W, HK_ARB_CFG_W
      );
  end

  // The rules apply from the second rising edge that samples the reset asserted.
  logic reset_seen;
`ifdef FORMAL
  assign reset_seen = 1'b1;
`else
  initial begin : p_reset_seen
    reset_seen = 1'b0;
    @(posedge clk_i iff !rst_ni);
    @(posedge clk_i);
    reset_seen = 1'b1;
  end
`endif
  logic in_reset;
  assign in_reset = !rst_ni || !reset_seen;

  logic gnt_hs;
  assign gnt_hs = gnt_valid_o && gnt_ready_i;

  // The requests that the arbiter sees (arbiter page, "Hold mask"): a held manager's request is
  // removed, except the one of the grant presented in the cycle before and not taken.
  logic                 held_q;  // the grant offered now was offered and not taken before
  logic [MGR_IDX_W-1:0] held_mgr_q;  // its manager
  logic [  NUM_MGR-1:0] held_oh;
  logic [  NUM_MGR-1:0] req_eff;
  always_comb begin
    for (int m = 0; m < NUM_MGR; m++) held_oh[m] = held_q && 32'(held_mgr_q) == m;
  end
  assign req_eff = req_valid_i & (~hold_i | held_oh);

  // ------------------------------------------------------------------------------------------
  // Requests: AxLEN + 1 and AxQOS per manager, the highest requesting AxQOS.
  // ------------------------------------------------------------------------------------------
  logic [8:0] beats[NUM_MGR];
  logic [3:0] qos[NUM_MGR];
  logic [4:0] top_qos;  // highest requesting AxQOS, 16 when nobody requests
  always_comb begin
    top_qos = 5'd16;
    for (int m = 0; m < NUM_MGR; m++) begin
      beats[m] = 9'(req_payload_i[m*PAYLOAD_W+LEN_LSB+:8]) + 9'd1;
      qos[m]   = req_payload_i[m*PAYLOAD_W+QOS_LSB+:4];
      if (req_eff[m] && (top_qos == 5'd16 || 5'(qos[m]) > top_qos)) top_qos = 5'(qos[m]);
    end
  end

  logic                 granted_valid;
  logic [PAYLOAD_W-1:0] granted_payload;
  logic [          8:0] granted_beats;
  logic [          3:0] granted_qos;
  always_comb begin
    granted_valid   = 1'b0;
    granted_payload = '0;
    granted_beats   = '0;
    granted_qos     = '0;
    for (int m = 0; m < NUM_MGR; m++) begin
      if (32'(gnt_mgr_o) == m) begin
        granted_valid   = req_eff[m];
        granted_payload = req_payload_i[m*PAYLOAD_W+:PAYLOAD_W];
        granted_beats   = beats[m];
        granted_qos     = qos[m];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Configuration bus
  // ------------------------------------------------------------------------------------------
  logic qos_en;
  logic [HK_ARB_LIMIT_W-1:0] limit[NUM_MGR];
  assign qos_en = cfg_i[HK_ARB_CFG_QOS_EN_BIT];
  always_comb begin
    for (int m = 0; m < NUM_MGR; m++) limit[m] = cfg_i[HK_ARB_CFG_LIMIT_LSB+m*HK_ARB_LIMIT_W+:12];
  end

  // ------------------------------------------------------------------------------------------
  // Owner of the current slot: the port's frame (hk_arb_slot) presents it as slot_owner_i.
  // ------------------------------------------------------------------------------------------
  logic       own_valid;
  logic [3:0] own_mgr;
  always_comb begin
    own_valid = 1'b0;
    own_mgr   = '0;
    for (int m = 0; m < NUM_MGR; m++) begin
      if (slot_owner_i[m]) begin
        own_valid = 1'b1;
        own_mgr   = 4'(m);
      end
    end
  end
  logic own_req;
  always_comb begin
    own_req = 1'b0;
    for (int m = 0; m < NUM_MGR; m++) if (own_valid && 32'(own_mgr) == m) own_req = req_eff[m];
  end

  // ------------------------------------------------------------------------------------------
  // Decisions: held grants, level of the offer
  // ------------------------------------------------------------------------------------------
  logic lvl1_q;  // level of the held grant
  logic fresh;
  logic lvl1;
  assign fresh = gnt_valid_o && !held_q;
  assign lvl1  = held_q ? lvl1_q : (own_req && 32'(gnt_mgr_o) == 32'(own_mgr));

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_hold
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_mgr_q <= '0;
      lvl1_q <= 1'b0;
    end else begin
      held_q <= gnt_valid_o && !gnt_ready_i;
      held_mgr_q <= gnt_mgr_o;
      lvl1_q <= lvl1;
    end
  end

  // Grant sequence (second level only). QOS_EN and the send limits act at the next
  // arbitration (arbiter page, "Hazards"): after a change, the sequence rules wait for the next
  // taken grant (live_chg).
  logic                 seq_valid_q;  // a second-level grant has been taken since reset
  logic                 seq_open_q;  // its sequence may continue (below the send limit)
  logic [MGR_IDX_W-1:0] seq_mgr_q;
  logic [         13:0] seq_beats_q;
  logic [         11:0] granted_limit;
  logic [         11:0] seq_limit_q;  // send limit of the sequence's manager at its last grant
  always_comb begin
    granted_limit = '0;
    for (int m = 0; m < NUM_MGR; m++) if (32'(gnt_mgr_o) == m) granted_limit = limit[m];
  end
  logic        cont;  // this grant continues the open sequence
  logic [13:0] seq_beats_next;
  assign cont = seq_valid_q && seq_open_q && seq_mgr_q == gnt_mgr_o;
  assign seq_beats_next = (cont ? seq_beats_q : 14'd0) + 14'(granted_beats);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_seq
    if (!rst_ni) begin
      seq_valid_q <= 1'b0;
      seq_open_q  <= 1'b0;
      seq_mgr_q   <= '0;
      seq_beats_q <= '0;
      seq_limit_q <= '0;
    end else if (gnt_hs && !lvl1) begin
      seq_valid_q <= 1'b1;
      seq_mgr_q   <= gnt_mgr_o;
      seq_beats_q <= seq_beats_next;
      seq_open_q  <= seq_beats_next < 14'(granted_limit);
      seq_limit_q <= granted_limit;
    end
  end

  logic [NUM_MGR*HK_ARB_LIMIT_W:0] live;
  logic [NUM_MGR*HK_ARB_LIMIT_W:0] live_q;
  logic live_chg_q;
  logic live_chg;
  assign live = {cfg_i[HK_ARB_CFG_LIMIT_LSB+:NUM_MGR*HK_ARB_LIMIT_W], qos_en};
  assign live_chg = live_chg_q || live != live_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_live
    if (!rst_ni) begin
      live_q <= '0;
      live_chg_q <= 1'b1;
    end else begin
      live_q <= live;
      live_chg_q <= live_chg && !gnt_hs;
    end
  end

  // Requesters at the highest requesting AxQOS other than manager i.
  function automatic logic other_top(input int i);
    other_top = 1'b0;
    for (int m = 0; m < NUM_MGR; m++) begin
      if (m != i && req_eff[m] && (!qos_en || 5'(qos[m]) == top_qos)) other_top = 1'b1;
    end
  endfunction

  logic seq_mgr_top;  // the open sequence's manager requests at the highest AxQOS
  always_comb begin
    seq_mgr_top = 1'b0;
    for (int m = 0; m < NUM_MGR; m++) begin
      if (32'(seq_mgr_q) == m && req_eff[m] && (!qos_en || 5'(qos[m]) == top_qos))
        seq_mgr_top = 1'b1;
    end
  end

  // Starvation with QoS off in cycles without a reserved slot: sequences started by others
  // while m waits (the count restarts in a reserved slot's cycle).
  logic rr_only;
  assign rr_only = !own_valid && !qos_en;
  logic new_seq;
  assign new_seq = gnt_hs && !lvl1 && !cont;

  for (genvar m = 0; m < NUM_MGR; m++) begin : g_mgr
    hk_stream_chk #(
        .W(PAYLOAD_W),
        .QUIET_IN_RESET(1'b0)
    ) u_req_stream (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (req_valid_i[m]),
        .ready_i  (req_ready_o[m]),
        .payload_i(req_payload_i[m*PAYLOAD_W+:PAYLOAD_W])
    );

    logic [7:0] waited_q;
    always @(posedge clk_i) begin : p_wait
      if (!rst_ni || !rr_only || hold_i[m]) waited_q <= 8'd0;
      else if (!req_valid_i[m] || (gnt_hs && 32'(gnt_mgr_o) == m)) waited_q <= 8'd0;
      else if (new_seq && waited_q != 8'hFF) waited_q <= waited_q + 8'd1;
    end

    a_no_starvation :
    assert property (@(posedge clk_i) disable iff (in_reset) 32'(waited_q) <= NUM_MGR - 1)
    else $error("%m: manager %0d waited for %0d grant sequences of others", m, waited_q);

  end

  hk_stream_chk #(
      .W(MGR_IDX_W + PAYLOAD_W),
      .QUIET_IN_RESET(1'b0)
  ) u_gnt_stream (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (gnt_valid_o),
      .ready_i  (gnt_ready_i),
      .payload_i({gnt_mgr_o, gnt_payload_o})
  );

  // ------------------------------------------------------------------------------------------
  // Rules
  // ------------------------------------------------------------------------------------------
  a_ready_onehot0 :
  assert property (@(posedge clk_i) disable iff (in_reset)
      (req_ready_o & (req_ready_o - 1'b1)) == '0)
  else $error("%m: req_ready_o 0x%0h is not one-hot", req_ready_o);

  a_ready_only_for_granted :
  assert property (@(posedge clk_i) disable iff (in_reset)
      req_ready_o == (gnt_hs ? (NUM_MGR'(1) << gnt_mgr_o) : '0))
  else
    $error(
        "%m: req_ready_o 0x%0h, but grant handshake %b to manager %0d",
        req_ready_o,
        gnt_hs,
        gnt_mgr_o
    );

  a_grant_is_a_request :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !gnt_valid_o || (32'(gnt_mgr_o) < NUM_MGR && granted_valid))
  else $error("%m: grant to manager %0d, which does not request", gnt_mgr_o);

  a_grant_payload_from_granted :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !gnt_valid_o || gnt_payload_o == granted_payload)
  else $error("%m: gnt_payload_o is not the payload of granted manager %0d", gnt_mgr_o);

  a_grant_when_requested :
  assert property (@(posedge clk_i) disable iff (in_reset) gnt_valid_o == (req_eff != '0))
  else
    $error("%m: gnt_valid_o %b with requests 0x%0h, hold 0x%0h", gnt_valid_o, req_valid_i, hold_i);

  a_held_not_granted :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !(fresh && 32'(gnt_mgr_o) < NUM_MGR) || !hold_i[gnt_mgr_o])
  else $error("%m: new grant to manager %0d, whose hold bit is set", gnt_mgr_o);

  a_slot_owner_wins :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !(fresh && own_req) || 32'(gnt_mgr_o) == 32'(own_mgr))
  else
    $error(
        "%m: the current slot belongs to requesting manager %0d, grant to %0d", own_mgr, gnt_mgr_o
    );

  a_qos_top :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !(fresh && !lvl1 && qos_en && !live_chg) || 5'(granted_qos) == top_qos)
  else
    $error(
        "%m: grant to manager %0d at AxQOS %0d, the highest requesting is %0d",
        gnt_mgr_o,
        granted_qos,
        top_qos
    );

  a_sequence_continues :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !(fresh && !lvl1 && !live_chg && seq_valid_q && seq_open_q && seq_mgr_top) ||
      gnt_mgr_o == seq_mgr_q)
  else
    $error(
        "%m: open sequence of manager %0d (%0d beats) not continued, grant to %0d",
        seq_mgr_q,
        seq_beats_q,
        gnt_mgr_o
    );

  a_limit_ends_sequence :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !(fresh && !lvl1 && !live_chg && seq_valid_q && !seq_open_q && gnt_mgr_o == seq_mgr_q) ||
      !other_top(
      32'(seq_mgr_q)
  ))
  else $error("%m: manager %0d granted again after its sequence reached the send limit", gnt_mgr_o);

  a_limit_bound :
  assert property (@(posedge clk_i) disable iff (in_reset)
      32'(seq_beats_q) <= ((32'(seq_limit_q) > 1) ? 32'(seq_limit_q) : 1) - 1 + 256)
  else $error("%m: grant sequence of manager %0d carries %0d beats", seq_mgr_q, seq_beats_q);

endmodule

`endif  // HK_SUB_ARB_CHK_SV
