// hk_rob_wr: write-response reorder table of one manager node. Returns B in per-ID order: the
// writes of one manager ID in issue order. Order per ID comes from hk_rob_ord; each write in
// flight has a tag (MAX_OUT tags) that can store its BRESP, so no write waits for space.
// Stage 1 (after an input register slice): the B's rid selects the rid's head write. The B is
// direct when that write is not buffered or its predecessor is delivered, and it is not an
// atomic with read data whose last R beat is still to come; otherwise it is stored. Stored
// responses whose predecessor is delivered (and, for an atomic, whose read is done) leave
// through an output register, lowest tag first.
// Atomic read done (atom_done_i): the write with rid atom_rid_i (the rid's tail: an atomic's ID
// is unique among outstanding transactions) has delivered its last R beat.
// Latency: in_* to out_* one cycle for a direct B (the input slice); a stored B leaves from one
// cycle after it becomes eligible. One B in and one out per cycle.
// Handshakes: in_ready_o is the input slice's register; out_* from a two-input round-robin
// with grant hold (hk_rr_arb), stable until out_ready_i.
// obs_held_o: B responses stored and not yet delivered (observation only, from registers).
// Parameters: RID_W >= 1; MAX_OUT >= 1 (tags, = MAX_OUT_WR).
`default_nettype none

module hk_rob_wr #(
    parameter integer RID_W   = 4,   // remapped ID width
    parameter integer MAX_OUT = 32,  // writes in flight: tags
    parameter integer TAG_W   = 5    // tag width: max(1, clog2(MAX_OUT)) (checked)
) (
    // Clock and reset
    input wire clk_i,  // fabric clock
    input wire rst_ni,  // asynchronous reset, active low
    // Allocation: the remapper accepts the write
    input wire alloc_valid_i,  // write accepted this cycle
    input wire [RID_W-1:0] alloc_rid_i,  // its rid
    input wire alloc_buf_i,  // it is buffered
    input wire alloc_atom_i,  // it is an atomic with read data
    input wire alloc_pred_valid_i,  // its ID has an undelivered write
    input wire [RID_W-1:0] alloc_pred_rid_i,  // rid of the ID's youngest write
    // B in, from the response crossbar
    input wire in_valid_i,  // B valid
    output wire in_ready_o,  // B taken
    input wire [RID_W-1:0] in_rid_i,  // rid
    input wire [1:0] in_resp_i,  // BRESP
    // B out, towards the ID restore and the manager-port slice
    output wire out_valid_o,  // B valid
    input wire out_ready_i,  // B taken
    output wire [RID_W-1:0] out_rid_o,  // rid
    output wire [1:0] out_resp_o,  // BRESP
    // Atomic read done
    input wire atom_done_i,  // last R beat of an atomic delivered
    input wire [RID_W-1:0] atom_rid_i,  // its write rid
    // Status
    output wire idle_o,  // no write in flight
    // Tags for the latency unit (observation only)
    output wire [TAG_W-1:0] alloc_tag_o,  // tag taken by this cycle's allocation
    output wire dlv_valid_o,  // a B leaves on out_*
    output wire [TAG_W-1:0] dlv_tag_o,  // that write's tag
    // Observation for the outstanding-transaction snapshot
    output wire [$clog2(MAX_OUT+1)-1:0] obs_held_o  // B responses held: stored or in out reg
);

  `include "hk_axi_defs.vh"

  localparam integer TAG_W_EXP = (MAX_OUT > 1) ? $clog2(MAX_OUT) : 1;
  localparam integer S1_W = RID_W + HK_RESP_W;

  // Parameter checks.
  generate
    if (TAG_W != TAG_W_EXP) begin : g_err_tag_w
      initial begin
        $display("ERROR: hk_rob_wr: TAG_W = %0d must be max(1, clog2(MAX_OUT)) = %0d", TAG_W,
                 TAG_W_EXP);
        $finish;
      end
    end
    if (MAX_OUT < 1) begin : g_err_max_out
      initial begin
        $display("ERROR: hk_rob_wr: MAX_OUT = %0d must be at least 1", MAX_OUT);
        $finish;
      end
    end
    if (RID_W < 1) begin : g_err_rid_w
      initial begin
        $display("ERROR: hk_rob_wr: RID_W = %0d must be at least 1", RID_W);
        $finish;
      end
    end
  endgenerate

  genvar gt;

  // Order table.
  wire [          MAX_OUT-1:0] rwb_alloc_oh;  // the allocated tag, one-hot
  wire [            TAG_W-1:0] rwb_alloc_tag;  // exported for the latency unit
  wire [            RID_W-1:0] rwb_s1_rid;
  wire                         rwb_hv;  // the B's rid has a write waiting for its B
  wire [            TAG_W-1:0] rwb_h;
  wire                         rwb_hbuf;
  wire                         rwb_hpred;
  (* unused *)
  wire                         rwb_started_unused;  // a B is a single beat
  wire                         rwb_pop;
  wire                         rwb_arr_dlv;  // the head's last response is delivered directly
  wire                         rwb_dlv;
  wire [            TAG_W-1:0] rwb_dlv_tag;
  (* unused *)
  wire [            TAG_W-1:0] rwb_atom_tag_unused;  // the table clears the flag itself
  wire [          MAX_OUT-1:0] rwb_tag_pend;  // atomic whose last R beat is still to come
  wire [          MAX_OUT-1:0] rwb_tag_valid;
  (* unused *)
  wire [          MAX_OUT-1:0] rwb_tag_buf_unused;  // the decision uses the head's flag only
  wire [          MAX_OUT-1:0] rwb_tag_pvld;
  wire [    MAX_OUT*TAG_W-1:0] rwb_tag_pred;
  wire [          MAX_OUT-1:0] rwb_tag_chain;  // predecessor is the B in the output register
  (* unused *)
  wire [          MAX_OUT-1:0] rwb_tag_wake_unused;
  wire [    MAX_OUT*RID_W-1:0] rwb_tag_rid;
  wire                         rwb_ord_idle;
  // Per tag: received is control (reset); BRESP is written at arrival (no reset; read only
  // while the tag is valid). The order table keeps the atomic's "read pending" user flag.
  reg  [          MAX_OUT-1:0] rwb_rcvd_q;  // B stored, not yet in the output register
  reg  [          MAX_OUT-1:0] rwb_rcvd_d;

  reg  [MAX_OUT*HK_RESP_W-1:0] rwb_resp_q;
  wire [          MAX_OUT-1:0] rwb_h_oh;

  // Stage 1.
  wire                         rwb_s1_valid;
  wire                         rwb_s1_ready;
  wire [             S1_W-1:0] rwb_s1_word;
  wire [        HK_RESP_W-1:0] rwb_s1_resp;
  wire                         rwb_hold;  // atomic whose read is not done
  wire                         rwb_s1_direct;
  wire                         rwb_s1_stored;
  wire                         rwb_s1_drop;
  wire                         rwb_s1_req;
  wire                         rwb_s1_out_fire;
  // Output register and scheduler.
  wire [          MAX_OUT-1:0] rwb_elig;
  wire [          MAX_OUT-1:0] rwb_pick_oh;
  wire                         rwb_pick_any;
  wire [            TAG_W-1:0] rwb_pick_tag;
  reg  [        HK_RESP_W-1:0] rwb_pick_resp;
  wire                         rwb_load;
  reg                          rwb_obv_q;
  reg                          rwb_obv_d;
  reg  [            TAG_W-1:0] rwb_ob_tag_q;
  reg  [            RID_W-1:0] rwb_ob_rid_q;
  reg  [        HK_RESP_W-1:0] rwb_ob_resp_q;
  reg  [            RID_W-1:0] rwb_pick_rid;
  wire                         rwb_ob_fire;
  wire [                  1:0] rwb_arb_req;
  wire [                  1:0] rwb_arb_gnt;
  wire                         rwb_arb_gnt_valid;
  (* unused *)
  wire                         rwb_arb_idx_unused;  // the one-hot grant drives the mux

  hk_rob_ord #(
      .MAX_OUT(MAX_OUT),
      .RID_W  (RID_W),
      .TAG_W  (TAG_W)
  ) u_ord (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (alloc_valid_i),
      .alloc_rid_i       (alloc_rid_i),
      .alloc_buf_i       (alloc_buf_i),
      .alloc_pred_valid_i(alloc_pred_valid_i),
      .alloc_pred_rid_i  (alloc_pred_rid_i),
      .alloc_usr_i       (alloc_atom_i),
      .alloc_tag_o       (rwb_alloc_tag),
      .alloc_oh_o        (rwb_alloc_oh),
      .arr_rid_i         (rwb_s1_rid),
      .arr_valid_o       (rwb_hv),
      .arr_tag_o         (rwb_h),
      .arr_buf_o         (rwb_hbuf),
      .arr_pred_valid_o  (rwb_hpred),
      .arr_started_o     (rwb_started_unused),
      .arr_usr_o         (rwb_hold),
      .arr_beat_i        (1'b0),
      .arr_pop_i         (rwb_pop),
      .arr_dlv_i         (rwb_arr_dlv),
      .arr_conv_i        (1'b0),
      .tail_rid_i        (atom_rid_i),
      .tail_tag_o        (rwb_atom_tag_unused),
      .usr_clr_i         (atom_done_i),
      .dlv_valid_i       (rwb_dlv),
      .dlv_tag_i         (rwb_dlv_tag),
      .tag_valid_o       (rwb_tag_valid),
      .tag_buf_o         (rwb_tag_buf_unused),
      .tag_pred_valid_o  (rwb_tag_pvld),
      .tag_pred_o        (rwb_tag_pred),
      .tag_wake_o        (rwb_tag_wake_unused),
      .tag_usr_o         (rwb_tag_pend),
      .tag_rid_o         (rwb_tag_rid),
      .idle_o            (rwb_ord_idle)
  );

  generate
    for (gt = 0; gt < MAX_OUT; gt = gt + 1) begin : g_tag_dec
      localparam [TAG_W-1:0] TAG = gt;
      assign rwb_h_oh[gt] = (rwb_h == TAG);

    end
  endgenerate

  localparam [TAG_W-1:0] TAG_ONE = {{(TAG_W - 1) {1'b0}}, 1'b1};

  // Index of the lowest set bit of req and whether any is set, by a binary tree (log2 levels
  // of a 2-input OR and a select), not a chain.
  function [TAG_W:0] lowest_set;
    input [MAX_OUT-1:0] req;
    reg [(1<<TAG_W)-1:0] lv_v;
    reg [(1<<TAG_W)*TAG_W-1:0] lv_i;
    integer l;
    integer j;
    begin
      lv_v = {(1 << TAG_W) {1'b0}};
      lv_v[MAX_OUT-1:0] = req;
      lv_i = {((1 << TAG_W) * TAG_W) {1'b0}};
      for (l = 0; l < TAG_W; l = l + 1) begin
        for (j = 0; j < ((1 << TAG_W) >> (l + 1)); j = j + 1) begin
          if (lv_v[2*j]) begin
            lv_i[j*TAG_W+:TAG_W] = lv_i[(2*j)*TAG_W+:TAG_W];
          end else begin
            lv_i[j*TAG_W+:TAG_W] = lv_i[(2*j+1)*TAG_W+:TAG_W] | (TAG_ONE << l);
          end
          lv_v[j] = lv_v[2*j] | lv_v[2*j+1];
        end
      end
      lowest_set = {lv_v[0], lv_i[0+:TAG_W]};
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stage 1.
  // ---------------------------------------------------------------------------------------
  hk_reg_slice #(
      .W   (S1_W),
      .MODE(HK_SLICE_FULL)
  ) u_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  ({in_rid_i, in_resp_i}),
      .out_valid_o(rwb_s1_valid),
      .out_ready_i(rwb_s1_ready),
      .out_data_o (rwb_s1_word)
  );

  assign rwb_s1_resp = rwb_s1_word[0+:HK_RESP_W];
  assign rwb_s1_rid = rwb_s1_word[HK_RESP_W+:RID_W];

  // The decision is stable while a direct B waits: the predecessor flag only clears, the
  // read-done flag only sets, and a B that would be stored never waits.
  assign rwb_s1_direct = rwb_hv && (!rwb_hbuf || !rwb_hpred) && !rwb_hold;
  assign rwb_s1_stored = rwb_hv && !rwb_s1_direct;
  assign rwb_s1_drop = !rwb_hv;
  assign rwb_s1_req = rwb_s1_valid && rwb_s1_direct;
  assign rwb_s1_ready = rwb_s1_stored || rwb_s1_drop || (rwb_arb_gnt[0] && out_ready_i);
  assign rwb_s1_out_fire = rwb_s1_valid && rwb_arb_gnt[0] && out_ready_i;
  assign rwb_pop = rwb_s1_valid && rwb_s1_ready && rwb_hv;
  assign rwb_arr_dlv = rwb_s1_out_fire;

  // ---------------------------------------------------------------------------------------
  // Scheduler: lowest eligible stored B into the output register.
  // ---------------------------------------------------------------------------------------
  // Eligible: received, no read pending (atomic), and the predecessor delivered or held in the
  // output register (it leaves first: stored Bs of one ID follow each other back to back).
  generate
    for (gt = 0; gt < MAX_OUT; gt = gt + 1) begin : g_chain
      assign rwb_tag_chain[gt] = rwb_obv_q && (rwb_tag_pred[gt*TAG_W+:TAG_W] == rwb_ob_tag_q);
    end
  endgenerate
  assign rwb_elig = rwb_tag_valid & rwb_rcvd_q & ~rwb_tag_pend & (~rwb_tag_pvld | rwb_tag_chain);

  generate
    for (gt = 0; gt < MAX_OUT; gt = gt + 1) begin : g_pick
      localparam [TAG_W-1:0] TAG = gt;
      assign rwb_pick_oh[gt] = rwb_pick_any && (rwb_pick_tag == TAG);
    end
  endgenerate
  assign {rwb_pick_any, rwb_pick_tag} = lowest_set(rwb_elig);

  always @(*) begin : p_pick_fields
    integer t;
    rwb_pick_resp = {HK_RESP_W{1'b0}};
    rwb_pick_rid  = {RID_W{1'b0}};
    for (t = 0; t < MAX_OUT; t = t + 1) begin
      rwb_pick_resp = rwb_pick_resp | (rwb_resp_q[t*HK_RESP_W+:HK_RESP_W] &
                                       {HK_RESP_W{rwb_pick_oh[t]}});
      rwb_pick_rid = rwb_pick_rid | (rwb_tag_rid[t*RID_W+:RID_W] & {RID_W{rwb_pick_oh[t]}});
    end
  end

  assign rwb_ob_fire = rwb_obv_q && rwb_arb_gnt[1] && out_ready_i;
  assign rwb_load = (|rwb_elig) && (!rwb_obv_q || rwb_ob_fire);

  always @(*) begin : p_obv_next
    rwb_obv_d = rwb_obv_q;
    if (rwb_load) begin
      rwb_obv_d = 1'b1;
    end else if (rwb_ob_fire) begin
      rwb_obv_d = 1'b0;
    end
  end

  // Received: set by a stored B, cleared at allocation and when the B enters the output
  // register.
  always @(*) begin : p_tag_flags_next
    rwb_rcvd_d = rwb_rcvd_q & ~rwb_alloc_oh & ~(rwb_pick_oh &{MAX_OUT{rwb_load}});
    if (rwb_s1_valid && rwb_s1_stored) begin
      rwb_rcvd_d = rwb_rcvd_d | rwb_h_oh;
    end

  end

  // ---------------------------------------------------------------------------------------
  // Output: round-robin between stage 1 and the output register, grant held until taken.
  // ---------------------------------------------------------------------------------------
  assign rwb_arb_req = {rwb_obv_q, rwb_s1_req};

  hk_rr_arb #(
      .N    (2),
      .IDX_W(1)
  ) u_out_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rwb_arb_req),
      .gnt_o      (rwb_arb_gnt),
      .gnt_idx_o  (rwb_arb_idx_unused),
      .gnt_valid_o(rwb_arb_gnt_valid),
      .ack_i      (rwb_arb_gnt_valid && out_ready_i)
  );

  assign out_valid_o = rwb_arb_gnt_valid;
  assign out_rid_o   = rwb_arb_gnt[1] ? rwb_ob_rid_q : rwb_s1_rid;
  assign out_resp_o  = rwb_arb_gnt[1] ? rwb_ob_resp_q : rwb_s1_resp;
  assign rwb_dlv     = rwb_s1_out_fire || rwb_ob_fire;
  assign rwb_dlv_tag = rwb_arb_gnt[1] ? rwb_ob_tag_q : rwb_h;
  assign alloc_tag_o = rwb_alloc_tag;
  assign dlv_valid_o = rwb_dlv;
  assign dlv_tag_o   = rwb_dlv_tag;

  // ---------------------------------------------------------------------------------------
  // Registers.
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      rwb_rcvd_q <= {MAX_OUT{1'b0}};

      rwb_obv_q  <= 1'b0;
    end else begin
      rwb_rcvd_q <= rwb_rcvd_d;

      rwb_obv_q  <= rwb_obv_d;
    end
  end

  always @(posedge clk_i) begin : p_tag_regs
    integer t;
    for (t = 0; t < MAX_OUT; t = t + 1) begin

      if (rwb_s1_valid && rwb_s1_stored && rwb_h_oh[t]) begin
        rwb_resp_q[t*HK_RESP_W+:HK_RESP_W] <= rwb_s1_resp;
      end
    end
  end

  always @(posedge clk_i) begin : p_ob_regs
    if (rwb_load) begin
      rwb_ob_tag_q  <= rwb_pick_tag;
      rwb_ob_rid_q  <= rwb_pick_rid;
      rwb_ob_resp_q <= rwb_pick_resp;
    end
  end

  assign idle_o = rwb_ord_idle && !rwb_obv_q;

  // ---------------------------------------------------------------------------------------
  // Observation only: B responses held, the received flags plus the output register (a tag
  // leaves the received set when it enters the output register, so none is counted twice).
  // An adder tree over registers; nothing on the B path reads it.
  // ---------------------------------------------------------------------------------------
  localparam integer HELD_W = $clog2(MAX_OUT + 1);
  localparam integer HELD_N = 1 << $clog2(MAX_OUT + 1);  // leaves: a power of two > MAX_OUT

  function [HELD_W-1:0] count_held;
    input [MAX_OUT-1:0] flags;
    input extra;
    reg [HELD_N*HELD_W-1:0] lv;
    integer l;
    integer j;
    begin
      lv = {(HELD_N * HELD_W) {1'b0}};
      for (j = 0; j < MAX_OUT; j = j + 1) begin
        lv[j*HELD_W+:HELD_W] = {{(HELD_W - 1) {1'b0}}, flags[j]};
      end
      lv[MAX_OUT*HELD_W+:HELD_W] = {{(HELD_W - 1) {1'b0}}, extra};
      for (l = 1; l < HELD_N; l = l * 2) begin
        for (j = 0; j < HELD_N; j = j + 2 * l) begin
          lv[j*HELD_W+:HELD_W] = lv[j*HELD_W+:HELD_W] + lv[(j+l)*HELD_W+:HELD_W];
        end
      end
      count_held = lv[0+:HELD_W];
    end
  endfunction

  assign obs_held_o = count_held(rwb_rcvd_q, rwb_obv_q);

endmodule

`default_nettype wire
