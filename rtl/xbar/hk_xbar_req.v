// hk_xbar_req: request crossbar. Per subordinate s: an hk_sub_arb for AW and one for AR over
// the managers whose request names s, the W-order FIFO and the W mux.
// AW/AR: manager m requests s when mgr_*_valid_i[m] and mgr_*_sub_i[m] == s; the fabric ID is
// {m, write-table bit, rid}, the bit 1 on AW and 0 on AR; mgr_*_ready_o[m] is the OR over s.
// Arbiters: per s one TDMA frame (hk_arb_slot) read by both of its two-level arbiters (TDMA,
// AxQOS, round-robin, send limit); arb_* configure and observe them (events are registers).
// W order: the W-order FIFO of s (hk_fifo_sync, W_ORDER_DEPTH entries of a manager index) is
// written in the cycle of the AW handshake at s; the AW grant is offered (sub_aw_valid_o) and
// taken only while that FIFO has room; a full FIFO stalls new AW grants at s, never W data.
// The W mux of s passes beats only from the head manager whose W stream targets s, and pops
// the head on the beat with the W last bit.
// Latency: zero cycles, combinational from mgr_* to sub_*. A W beat moves at the earliest in
// the cycle after its AW handshake; first-word fall-through presents the next burst's manager
// in the cycle after WLAST, so bursts follow without an idle cycle.
// Handshakes: AXI valid/ready; grants are held until taken (hk_sub_arb); sub_aw_valid_o cannot
// fall once high, because FIFO room only shrinks by an AW handshake. aw_hold_i / ar_hold_i
// [s*NUM_MGR+m] (s's firewall, registered): s's arbiter starts no grant to m.
// Timing: all selects are decoded one-hot and muxed AND-OR; the arbiters run in parallel.
// Parameters: NUM_MGR 1..9 fabric managers, NUM_SUB 1..8; MGR_IDX_W, SUB_IDX_W = max(1,
// clog2(count)); FID_W = MGR_IDX_W+1+RID_W; AX_W >= 1; W_W >= 2 (last bit most significant);
// W_ORDER_DEPTH >= 1; AX_LEN_LSB, AX_QOS_LSB: AxLEN, AxQOS in the AX payload; ARB_SLOTS 8..64.
`default_nettype none

module hk_xbar_req #(
    parameter integer NUM_MGR       = 2,
    parameter integer NUM_SUB       = 3,
    parameter integer MGR_IDX_W     = 1,
    parameter integer SUB_IDX_W     = 2,
    parameter integer RID_W         = 2,
    parameter integer FID_W         = 3,
    parameter integer AX_W          = 1,
    parameter integer W_W           = 2,
    parameter integer W_ORDER_DEPTH = 4,
    // Arbiters: AxLEN and AxQOS positions in the AX payload, slots of the frame table and the
    // configuration bus width (HK_ARB_CFG_W of hk_arb.vh, checked)
    parameter integer AX_LEN_LSB    = 0,
    parameter integer AX_QOS_LSB    = 8,
    parameter integer ARB_SLOTS     = 16,
    parameter integer ARB_CFG_W     = 1 + 7 + 8 + NUM_MGR * 12 + ARB_SLOTS * 4
) (
    // Clock and reset
    input  wire                         clk_i,               // fabric clock
    input  wire                         rst_ni,              // asynchronous reset, active low
    // AW from the manager nodes
    input  wire [          NUM_MGR-1:0] mgr_aw_valid_i,      // AW request valid
    output wire [          NUM_MGR-1:0] mgr_aw_ready_o,      // AW request taken
    input  wire [    NUM_MGR*RID_W-1:0] mgr_aw_rid_i,        // remapped ID
    input  wire [NUM_MGR*SUB_IDX_W-1:0] mgr_aw_sub_i,        // destination subordinate
    input  wire [     NUM_MGR*AX_W-1:0] mgr_aw_payload_i,    // AX payload
    // W from the manager nodes
    input  wire [          NUM_MGR-1:0] mgr_w_valid_i,       // W beat valid
    output wire [          NUM_MGR-1:0] mgr_w_ready_o,       // W beat taken
    input  wire [NUM_MGR*SUB_IDX_W-1:0] mgr_w_sub_i,         // destination of the W beat
    input  wire [      NUM_MGR*W_W-1:0] mgr_w_payload_i,     // W payload
    // AR from the manager nodes
    input  wire [          NUM_MGR-1:0] mgr_ar_valid_i,      // AR request valid
    output wire [          NUM_MGR-1:0] mgr_ar_ready_o,      // AR request taken
    input  wire [    NUM_MGR*RID_W-1:0] mgr_ar_rid_i,        // remapped ID
    input  wire [NUM_MGR*SUB_IDX_W-1:0] mgr_ar_sub_i,        // destination subordinate
    input  wire [     NUM_MGR*AX_W-1:0] mgr_ar_payload_i,    // AX payload
    // AW to the subordinate ports
    output wire [          NUM_SUB-1:0] sub_aw_valid_o,      // granted AW valid
    input  wire [          NUM_SUB-1:0] sub_aw_ready_i,      // subordinate port takes the AW
    output wire [    NUM_SUB*FID_W-1:0] sub_aw_id_o,         // fabric ID {manager, 1, rid}
    output wire [     NUM_SUB*AX_W-1:0] sub_aw_payload_o,    // AX payload
    // W to the subordinate ports
    output wire [          NUM_SUB-1:0] sub_w_valid_o,       // W beat valid
    input  wire [          NUM_SUB-1:0] sub_w_ready_i,       // subordinate port takes the beat
    output wire [      NUM_SUB*W_W-1:0] sub_w_payload_o,     // W payload
    // AR to the subordinate ports
    output wire [          NUM_SUB-1:0] sub_ar_valid_o,      // granted AR valid
    input  wire [          NUM_SUB-1:0] sub_ar_ready_i,      // subordinate port takes the AR
    output wire [    NUM_SUB*FID_W-1:0] sub_ar_id_o,         // fabric ID {manager, 0, rid}
    output wire [     NUM_SUB*AX_W-1:0] sub_ar_payload_o,    // AX payload
    // Hold masks from the subordinates' firewalls, bit s*NUM_MGR+m: grant m nothing at s
    input  wire [  NUM_SUB*NUM_MGR-1:0] aw_hold_i,           // on AW
    input  wire [  NUM_SUB*NUM_MGR-1:0] ar_hold_i,           // on AR
    // Arbiter configuration, per subordinate, from the register block
    input  wire [NUM_SUB*ARB_CFG_W-1:0] arb_cfg_i,           // configuration bus of s
    input  wire [        2*NUM_SUB-1:0] arb_swap_req_i,      // bit 2s: AW of s, 2s+1: AR of s
    output wire [        2*NUM_SUB-1:0] arb_swap_ack_o,      // swap done, same bit order
    // Arbitration events for the performance monitor, registers (the previous cycle's
    // values), bit 2s: AW of s, 2s+1: AR of s
    output wire [2*NUM_SUB*NUM_MGR-1:0] arb_evt_req_o,       // bit (2s+c)*NUM_MGR+m: m requests
    output wire [2*NUM_SUB*NUM_MGR-1:0] arb_evt_take_o,      // m's request is taken
    output wire [        2*NUM_SUB-1:0] arb_evt_lvl1_o,      // the grant is first-level
    output wire [2*NUM_SUB*NUM_MGR-1:0] arb_evt_owner_o,     // m owns the slot (s's frame)
    output wire [        2*NUM_SUB-1:0] arb_evt_reserved_o,  // the slot is reserved
    // W-order wait, bit s*NUM_MGR+m: m's W beat for s waits behind another manager's burst
    output wire [  NUM_SUB*NUM_MGR-1:0] w_order_wait_o
);

  `include "hk_arb.vh"

  localparam integer MGR_IDX_W_EXP = (NUM_MGR > 1) ? $clog2(NUM_MGR) : 1;
  localparam integer SUB_IDX_W_EXP = (NUM_SUB > 1) ? $clog2(NUM_SUB) : 1;
  // Arbitrated payload: AX payload in the low bits (AxQOS keeps its hk_fabric.vh position for
  // the priority level), remapped ID above it.
  localparam integer ARB_AX_LSB = 0;
  localparam integer ARB_RID_LSB = ARB_AX_LSB + AX_W;
  localparam integer ARB_W = ARB_RID_LSB + RID_W;
  // W payload: the last bit is the most significant field.
  localparam integer W_LAST_BIT = W_W - 1;
  localparam integer W_ORDER_CNT_W = $clog2(W_ORDER_DEPTH + 1);
  // Write-table bit of the fabric ID: which remapper table the rid indexes.
  localparam [0:0] FID_TABLE_WR = 1'b1;
  localparam [0:0] FID_TABLE_RD = 1'b0;

  // Parameter checks.
  generate
    if ((NUM_MGR < 1) || (NUM_MGR > 9)) begin : g_err_num_mgr
      initial begin
        $display("ERROR: hk_xbar_req: NUM_MGR = %0d must be 1..9", NUM_MGR);
        $finish;
      end
    end
    if ((NUM_SUB < 1) || (NUM_SUB > 8)) begin : g_err_num_sub
      initial begin
        $display("ERROR: hk_xbar_req: NUM_SUB = %0d must be 1..8", NUM_SUB);
        $finish;
      end
    end
    if (MGR_IDX_W != MGR_IDX_W_EXP) begin : g_err_mgr_idx_w
      initial begin
        $display("ERROR: hk_xbar_req: MGR_IDX_W = %0d must be max(1, clog2(NUM_MGR)) = %0d",
                 MGR_IDX_W, MGR_IDX_W_EXP);
        $finish;
      end
    end
    if (SUB_IDX_W != SUB_IDX_W_EXP) begin : g_err_sub_idx_w
      initial begin
        $display("ERROR: hk_xbar_req: SUB_IDX_W = %0d must be max(1, clog2(NUM_SUB)) = %0d",
                 SUB_IDX_W, SUB_IDX_W_EXP);
        $finish;
      end
    end
    if (RID_W < 1) begin : g_err_rid_w
      initial begin
        $display("ERROR: hk_xbar_req: RID_W = %0d must be at least 1", RID_W);
        $finish;
      end
    end
    if (FID_W != MGR_IDX_W + 1 + RID_W) begin : g_err_fid_w
      initial begin
        $display("ERROR: hk_xbar_req: FID_W = %0d must be MGR_IDX_W + 1 + RID_W = %0d", FID_W,
                 MGR_IDX_W + 1 + RID_W);
        $finish;
      end
    end
    if (AX_W < 1) begin : g_err_ax_w
      initial begin
        $display("ERROR: hk_xbar_req: AX_W = %0d must be at least 1", AX_W);
        $finish;
      end
    end
    if (W_W < 2) begin : g_err_w_w
      initial begin
        $display("ERROR: hk_xbar_req: W_W = %0d must be at least 2", W_W);
        $finish;
      end
    end
    if (ARB_CFG_W != HK_ARB_CFG_W) begin : g_err_arb_cfg_w
      initial begin
        $display("ERROR: hk_xbar_req: ARB_CFG_W = %0d must be %0d", ARB_CFG_W, HK_ARB_CFG_W);
        $finish;
      end
    end
    if (W_ORDER_DEPTH < 1) begin : g_err_w_order_depth
      initial begin
        $display("ERROR: hk_xbar_req: W_ORDER_DEPTH = %0d must be at least 1", W_ORDER_DEPTH);
        $finish;
      end
    end
  endgenerate

  // Per-manager decode, shared by all subordinates.
  wire [        NUM_MGR*ARB_W-1:0] xrq_aw_arb_payload;  // {rid, AX payload} per manager
  wire [        NUM_MGR*ARB_W-1:0] xrq_ar_arb_payload;
  wire [      NUM_MGR*NUM_SUB-1:0] xrq_aw_sub_oh;  // bit m*NUM_SUB+s: AW of m names s
  wire [      NUM_MGR*NUM_SUB-1:0] xrq_ar_sub_oh;
  wire [      NUM_MGR*NUM_SUB-1:0] xrq_w_sub_oh;  // bit m*NUM_SUB+s: W of m targets s
  // Per-subordinate signals.
  wire [      NUM_SUB*NUM_MGR-1:0] xrq_aw_req;  // bit s*NUM_MGR+m: m requests s
  wire [      NUM_SUB*NUM_MGR-1:0] xrq_ar_req;
  wire [      NUM_SUB*NUM_MGR-1:0] xrq_aw_arb_ready;  // bit s*NUM_MGR+m: s takes m's AW
  wire [      NUM_SUB*NUM_MGR-1:0] xrq_ar_arb_ready;
  wire [              NUM_SUB-1:0] xrq_aw_gnt_valid;
  wire [              NUM_SUB-1:0] xrq_aw_gnt_ready;
  wire [    NUM_SUB*MGR_IDX_W-1:0] xrq_aw_gnt_mgr;
  wire [        NUM_SUB*ARB_W-1:0] xrq_aw_gnt_payload;
  wire [    NUM_SUB*MGR_IDX_W-1:0] xrq_ar_gnt_mgr;
  wire [        NUM_SUB*ARB_W-1:0] xrq_ar_gnt_payload;
  wire [              NUM_SUB-1:0] xrq_aw_fire;  // AW handshake at s
  wire [              NUM_SUB-1:0] xrq_w_order_room;  // W-order FIFO of s can take an entry
  wire [              NUM_SUB-1:0] xrq_w_order_valid;  // W-order FIFO of s holds an entry
  wire [    NUM_SUB*MGR_IDX_W-1:0] xrq_w_order_mgr;  // manager at the head of the FIFO
  wire [              NUM_SUB-1:0] xrq_w_order_pop;  // WLAST handshake at s
  // W-order FIFO fill level: not needed, room and head come from the flags (the name and the
  // attribute mark it unused for Verilator and slang).
  (* unused *)
  wire [NUM_SUB*W_ORDER_CNT_W-1:0] xrq_unused_w_order_count;
  wire [      NUM_SUB*NUM_MGR-1:0] xrq_w_head_oh;  // bit s*NUM_MGR+m: m heads s's FIFO
  wire [      NUM_SUB*NUM_MGR-1:0] xrq_w_sel;  // bit s*NUM_MGR+m: s passes m's W
  wire [              NUM_SUB-1:0] xrq_w_fire;  // W handshake at s

  genvar m;
  genvar s;

  // Subordinate decode per manager: one comparator per (manager, subordinate) pair, in
  // parallel. An index >= NUM_SUB matches no subordinate; the address decoder never sends one.
  generate
    for (m = 0; m < NUM_MGR; m = m + 1) begin : g_mgr_dec
      assign xrq_aw_arb_payload[m*ARB_W+ARB_AX_LSB+:AX_W]   = mgr_aw_payload_i[m*AX_W+:AX_W];
      assign xrq_aw_arb_payload[m*ARB_W+ARB_RID_LSB+:RID_W] = mgr_aw_rid_i[m*RID_W+:RID_W];
      assign xrq_ar_arb_payload[m*ARB_W+ARB_AX_LSB+:AX_W]   = mgr_ar_payload_i[m*AX_W+:AX_W];
      assign xrq_ar_arb_payload[m*ARB_W+ARB_RID_LSB+:RID_W] = mgr_ar_rid_i[m*RID_W+:RID_W];
      for (s = 0; s < NUM_SUB; s = s + 1) begin : g_sub_dec
        assign xrq_aw_sub_oh[m*NUM_SUB+s] = (mgr_aw_sub_i[m*SUB_IDX_W+:SUB_IDX_W] == s);
        assign xrq_ar_sub_oh[m*NUM_SUB+s] = (mgr_ar_sub_i[m*SUB_IDX_W+:SUB_IDX_W] == s);
        assign xrq_w_sub_oh[m*NUM_SUB+s]  = (mgr_w_sub_i[m*SUB_IDX_W+:SUB_IDX_W] == s);
        assign xrq_aw_req[s*NUM_MGR+m]    = mgr_aw_valid_i[m] && xrq_aw_sub_oh[m*NUM_SUB+s];
        assign xrq_ar_req[s*NUM_MGR+m]    = mgr_ar_valid_i[m] && xrq_ar_sub_oh[m*NUM_SUB+s];
      end
    end
  endgenerate

  // Ready back to the managers: a manager requests one subordinate at a time, so at most one
  // term of each OR is high.
  generate
    for (m = 0; m < NUM_MGR; m = m + 1) begin : g_mgr_ready
      wire [NUM_SUB-1:0] xrq_aw_ready_terms;
      wire [NUM_SUB-1:0] xrq_ar_ready_terms;
      wire [NUM_SUB-1:0] xrq_w_ready_terms;
      for (s = 0; s < NUM_SUB; s = s + 1) begin : g_sub_term
        assign xrq_aw_ready_terms[s] = xrq_aw_arb_ready[s*NUM_MGR+m];
        assign xrq_ar_ready_terms[s] = xrq_ar_arb_ready[s*NUM_MGR+m];
        // m's W beat is taken at s when m heads s's W-order FIFO, m's W stream targets s
        // and s is ready.
        assign xrq_w_ready_terms[s] = xrq_w_head_oh[s*NUM_MGR+m] &&
            xrq_w_sub_oh[m*NUM_SUB+s] && sub_w_ready_i[s];
      end
      assign mgr_aw_ready_o[m] = |xrq_aw_ready_terms;
      assign mgr_ar_ready_o[m] = |xrq_ar_ready_terms;
      assign mgr_w_ready_o[m]  = |xrq_w_ready_terms;
    end
  endgenerate

  generate
    for (s = 0; s < NUM_SUB; s = s + 1) begin : g_sub
      reg  [    W_W-1:0] xrq_w_payload;

      wire [NUM_MGR-1:0] xrq_slot_owner;  // owner of s's current slot, one-hot
      wire               xrq_swap_ack;
      wire [NUM_MGR-1:0] xrq_evt_owner;
      wire               xrq_evt_reserved;

      // The TDMA frame of s, shared by its AW and AR arbiters: one slot owner in every cycle,
      // one swap for both channels (the register block requests it on both; either request
      // starts it, and the acknowledge answers both in the same cycle).
      hk_arb_slot #(
          .NUM_MGR  (NUM_MGR),
          .MGR_IDX_W(MGR_IDX_W),
          .ARB_SLOTS(ARB_SLOTS)
      ) u_frame (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .frame_i       (arb_cfg_i[s*ARB_CFG_W+HK_ARB_CFG_FRAME_LSB+:HK_ARB_FRAME_W]),
          .slot_len_i    (arb_cfg_i[s*ARB_CFG_W+HK_ARB_CFG_SLOT_LEN_LSB+:HK_ARB_SLOT_LEN_W]),
          .table_i       (arb_cfg_i[s*ARB_CFG_W+HK_ARB_CFG_TABLE_LSB+:ARB_SLOTS*HK_ARB_ENTRY_W]),
          .swap_req_i    (arb_swap_req_i[2*s] || arb_swap_req_i[2*s+1]),
          .swap_ack_o    (xrq_swap_ack),
          .owner_oh_o    (xrq_slot_owner),
          .evt_owner_o   (xrq_evt_owner),
          .evt_reserved_o(xrq_evt_reserved)
      );

      assign arb_swap_ack_o[2*s]                       = xrq_swap_ack;
      assign arb_swap_ack_o[2*s+1]                     = xrq_swap_ack;
      assign arb_evt_owner_o[2*s*NUM_MGR+:NUM_MGR]     = xrq_evt_owner;
      assign arb_evt_owner_o[(2*s+1)*NUM_MGR+:NUM_MGR] = xrq_evt_owner;
      assign arb_evt_reserved_o[2*s]                   = xrq_evt_reserved;
      assign arb_evt_reserved_o[2*s+1]                 = xrq_evt_reserved;

      // AW arbiter. The grant is taken only when the subordinate port is ready and the
      // W-order FIFO has room, and the handshake writes the FIFO in the same cycle, so the
      // FIFO order is the AW grant order at s.
      hk_sub_arb #(
          .NUM_MGR  (NUM_MGR),
          .MGR_IDX_W(MGR_IDX_W),
          .PAYLOAD_W(ARB_W),
          .LEN_LSB  (ARB_AX_LSB + AX_LEN_LSB),
          .QOS_LSB  (ARB_AX_LSB + AX_QOS_LSB),
          .ARB_SLOTS(ARB_SLOTS),
          .ARB_CFG_W(ARB_CFG_W)
      ) u_aw_arb (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .req_valid_i  (xrq_aw_req[s*NUM_MGR+:NUM_MGR]),
          .req_ready_o  (xrq_aw_arb_ready[s*NUM_MGR+:NUM_MGR]),
          .req_payload_i(xrq_aw_arb_payload),
          .hold_i       (aw_hold_i[s*NUM_MGR+:NUM_MGR]),
          .gnt_valid_o  (xrq_aw_gnt_valid[s]),
          .gnt_ready_i  (xrq_aw_gnt_ready[s]),
          .gnt_mgr_o    (xrq_aw_gnt_mgr[s*MGR_IDX_W+:MGR_IDX_W]),
          .gnt_payload_o(xrq_aw_gnt_payload[s*ARB_W+:ARB_W]),
          .cfg_i        (arb_cfg_i[s*ARB_CFG_W+:ARB_CFG_W]),
          .slot_owner_i (xrq_slot_owner),
          .evt_req_o    (arb_evt_req_o[2*s*NUM_MGR+:NUM_MGR]),
          .evt_take_o   (arb_evt_take_o[2*s*NUM_MGR+:NUM_MGR]),
          .evt_lvl1_o   (arb_evt_lvl1_o[2*s])
      );

      assign xrq_aw_gnt_ready[s] = sub_aw_ready_i[s] && xrq_w_order_room[s];
      assign xrq_aw_fire[s] = xrq_aw_gnt_valid[s] && xrq_aw_gnt_ready[s];
      // Offered only with FIFO room, so that the subordinate port never takes an AW whose
      // W-order entry is not written.
      assign sub_aw_valid_o[s] = xrq_aw_gnt_valid[s] && xrq_w_order_room[s];
      assign sub_aw_id_o[s*FID_W+:FID_W] = {
        xrq_aw_gnt_mgr[s*MGR_IDX_W+:MGR_IDX_W],
        FID_TABLE_WR,
        xrq_aw_gnt_payload[s*ARB_W+ARB_RID_LSB+:RID_W]
      };
      assign sub_aw_payload_o[s*AX_W+:AX_W] = xrq_aw_gnt_payload[s*ARB_W+ARB_AX_LSB+:AX_W];

      // W-order FIFO: manager index of every AW granted at s, in grant order.
      hk_fifo_sync #(
          .W    (MGR_IDX_W),
          .DEPTH(W_ORDER_DEPTH)
      ) u_w_order_fifo (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (xrq_aw_fire[s]),
          .in_ready_o (xrq_w_order_room[s]),
          .in_data_i  (xrq_aw_gnt_mgr[s*MGR_IDX_W+:MGR_IDX_W]),
          .out_valid_o(xrq_w_order_valid[s]),
          .out_ready_i(xrq_w_order_pop[s]),
          .out_data_o (xrq_w_order_mgr[s*MGR_IDX_W+:MGR_IDX_W]),
          .count_o    (xrq_unused_w_order_count[s*W_ORDER_CNT_W+:W_ORDER_CNT_W])
      );

      // W mux: the FIFO head decoded one-hot; a beat passes only from the head manager and
      // only while that manager's W stream targets s.
      for (m = 0; m < NUM_MGR; m = m + 1) begin : g_mgr_sel
        assign xrq_w_head_oh[s*NUM_MGR+m] = xrq_w_order_valid[s] &&
            (xrq_w_order_mgr[s*MGR_IDX_W+:MGR_IDX_W] == m);
        assign xrq_w_sel[s*NUM_MGR+m] = xrq_w_head_oh[s*NUM_MGR+m] && xrq_w_sub_oh[m*NUM_SUB+s];
        // Observation: m's beat for s waits because another manager heads s's W-order FIFO.
        assign w_order_wait_o[s*NUM_MGR+m] = mgr_w_valid_i[m] && xrq_w_sub_oh[m*NUM_SUB+s] &&
            xrq_w_order_valid[s] && !xrq_w_head_oh[s*NUM_MGR+m];
      end

      always @(*) begin : p_w_mux
        integer k;
        xrq_w_payload = {W_W{1'b0}};
        for (k = 0; k < NUM_MGR; k = k + 1) begin
          xrq_w_payload = xrq_w_payload |
              (mgr_w_payload_i[k*W_W+:W_W] & {W_W{xrq_w_head_oh[s*NUM_MGR+k]}});
        end
      end

      assign sub_w_valid_o[s] = |(xrq_w_sel[s*NUM_MGR+:NUM_MGR] & mgr_w_valid_i);
      assign sub_w_payload_o[s*W_W+:W_W] = xrq_w_payload;
      assign xrq_w_fire[s] = sub_w_valid_o[s] && sub_w_ready_i[s];
      // Pop on the WLAST beat; the next entry is at the head in the following cycle.
      assign xrq_w_order_pop[s] = xrq_w_fire[s] && xrq_w_payload[W_LAST_BIT];

      // AR arbiter.
      hk_sub_arb #(
          .NUM_MGR  (NUM_MGR),
          .MGR_IDX_W(MGR_IDX_W),
          .PAYLOAD_W(ARB_W),
          .LEN_LSB  (ARB_AX_LSB + AX_LEN_LSB),
          .QOS_LSB  (ARB_AX_LSB + AX_QOS_LSB),
          .ARB_SLOTS(ARB_SLOTS),
          .ARB_CFG_W(ARB_CFG_W)
      ) u_ar_arb (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .req_valid_i  (xrq_ar_req[s*NUM_MGR+:NUM_MGR]),
          .req_ready_o  (xrq_ar_arb_ready[s*NUM_MGR+:NUM_MGR]),
          .req_payload_i(xrq_ar_arb_payload),
          .hold_i       (ar_hold_i[s*NUM_MGR+:NUM_MGR]),
          .gnt_valid_o  (sub_ar_valid_o[s]),
          .gnt_ready_i  (sub_ar_ready_i[s]),
          .gnt_mgr_o    (xrq_ar_gnt_mgr[s*MGR_IDX_W+:MGR_IDX_W]),
          .gnt_payload_o(xrq_ar_gnt_payload[s*ARB_W+:ARB_W]),
          .cfg_i        (arb_cfg_i[s*ARB_CFG_W+:ARB_CFG_W]),
          .slot_owner_i (xrq_slot_owner),
          .evt_req_o    (arb_evt_req_o[(2*s+1)*NUM_MGR+:NUM_MGR]),
          .evt_take_o   (arb_evt_take_o[(2*s+1)*NUM_MGR+:NUM_MGR]),
          .evt_lvl1_o   (arb_evt_lvl1_o[2*s+1])
      );

      assign sub_ar_id_o[s*FID_W+:FID_W] = {
        xrq_ar_gnt_mgr[s*MGR_IDX_W+:MGR_IDX_W],
        FID_TABLE_RD,
        xrq_ar_gnt_payload[s*ARB_W+ARB_RID_LSB+:RID_W]
      };
      assign sub_ar_payload_o[s*AX_W+:AX_W] = xrq_ar_gnt_payload[s*ARB_W+ARB_AX_LSB+:AX_W];
    end
  endgenerate

endmodule

`default_nettype wire
