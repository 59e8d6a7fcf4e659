// hk_rob_rd: read reorder buffer of one manager node. Returns R data in per-ID order: each
// read's beats contiguously, the reads of one manager ID in issue order, different IDs
// interleaved by beat. Order per ID comes from hk_rob_ord (tags, per-rid arrival queues,
// predecessor links); buffered reads land in one hk_ram_2p of DEPTH x DATA_W (a RAM macro
// under a technology mapping) with RRESP in a DEPTH x 2 side array, allocated for the whole
// burst when the remapper accepts the read (space_ok_o: AxLEN+1 beats and a slot are free),
// and freed in allocation order.
// Stage 1 (after an input register slice): a beat of a direct read, or of a buffered read
// whose predecessor is delivered by its first beat (it converts), or an atomic's beat (write-
// table bit 1), requests the output; any other beat is written to the RAM and taken at once.
// The scheduler reads fully received reads whose predecessor is delivered, one beat per cycle.
// Latency: in_* to out_* one cycle for a direct beat (the input slice); a buffered read leaves
// from three cycles after its last beat is stored. One beat in and one out per cycle.
// Handshakes: in_ready_o is the input slice's register; out_* from a two-input round-robin
// with grant hold (hk_rr_arb) over stage 1 and the read register, stable until out_ready_i.
// obs_beats_o: beats allocated (DEPTH minus the free-count register), observation only.
// Parameters: RID_W >= 1; MAX_OUT >= 1 (tags, = MAX_OUT_RD); DEPTH a power of two >= 2 (beats);
// DATA_W >= 1 (R payload: data, resp, last).
`default_nettype none

module hk_rob_rd #(
    parameter integer RID_W   = 4,    // remapped ID width
    parameter integer MAX_OUT = 32,   // reads in flight: tags
    parameter integer DEPTH   = 256,  // buffer beats
    parameter integer DATA_W  = 256,  // fabric data width
    parameter integer TAG_W   = 5     // tag width: max(1, clog2(MAX_OUT)) (checked)
) (
    // Clock and reset
    input  wire                       clk_i,               // fabric clock
    input  wire                       rst_ni,              // asynchronous reset, active low
    // Space query for the request at the remapper input
    input  wire [                7:0] req_len_i,           // its ARLEN
    output wire                       space_ok_o,          // ARLEN+1 beats and a slot are free
    // Allocation: the remapper accepts the request
    input  wire                       alloc_valid_i,       // request accepted this cycle
    input  wire [          RID_W-1:0] alloc_rid_i,         // its rid
    input  wire                       alloc_buf_i,         // it is buffered
    input  wire                       alloc_pred_valid_i,  // its ID has an undelivered read
    input  wire [          RID_W-1:0] alloc_pred_rid_i,    // rid of the ID's youngest read
    // R in, from the response crossbar
    input  wire                       in_valid_i,          // R beat valid
    output wire                       in_ready_o,          // R beat taken
    input  wire [            RID_W:0] in_rid_i,            // {write-table bit, rid}
    input  wire [         DATA_W+2:0] in_payload_i,        // R payload {last, resp, data}
    // R out, towards the ID restore and the manager-port slice
    output wire                       out_valid_o,         // R beat valid
    input  wire                       out_ready_i,         // R beat taken
    output wire [            RID_W:0] out_rid_o,           // {write-table bit, rid}
    output wire [         DATA_W+2:0] out_payload_o,       // R payload {last, resp, data}
    // Status
    output wire                       idle_o,              // no read in flight, no space allocated
    // Tags for the latency unit (observation only)
    output wire [          TAG_W-1:0] alloc_tag_o,         // tag taken by this cycle's allocation
    output wire                       dlv_valid_o,         // a read's last beat leaves on out_*
    output wire [          TAG_W-1:0] dlv_tag_o,           // that read's tag
    // Observation for the outstanding-transaction snapshot
    output wire [$clog2(DEPTH+1)-1:0] obs_beats_o          // beats allocated: DEPTH - free count
);

  `include "hk_axi_defs.vh"

  localparam integer TAG_W_EXP = (MAX_OUT > 1) ? $clog2(MAX_OUT) : 1;
  localparam integer ADR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer FREE_W = $clog2(DEPTH + 1);
  // Allocation sizes fit the free count's width: a burst is allocated only when its AxLEN+1
  // beats are free, so at most DEPTH.
  localparam integer SIZE_W = FREE_W;
  localparam integer CMP_W = (FREE_W > HK_LEN_W) ? FREE_W : HK_LEN_W;
  localparam integer SCNT_W = $clog2(MAX_OUT + 1);
  // R payload packing (hk_fabric.vh): data, resp, last (most significant). The data RAM word is
  // the fabric data width exactly; resp sits in a side array of the same depth (flops, below
  // the RAM wrapper's threshold); last is rebuilt from the length.
  localparam integer R_W = DATA_W + HK_RESP_W + 1;
  localparam integer R_LAST_BIT = R_W - 1;
  localparam integer R_RESP_LSB = DATA_W;
  localparam integer S1_W = RID_W + 1 + R_W;
  localparam [ADR_W-1:0] ADR_ONE = {{(ADR_W - 1) {1'b0}}, 1'b1};
  localparam [HK_LEN_W-1:0] LEN_ZERO = {HK_LEN_W{1'b0}};
  localparam [HK_LEN_W-1:0] LEN_ONE = {{(HK_LEN_W - 1) {1'b0}}, 1'b1};
  localparam integer MAX_OUT_M1 = MAX_OUT - 1;
  localparam [TAG_W-1:0] SLOT_LAST = MAX_OUT_M1[TAG_W-1:0];
  localparam [TAG_W-1:0] SLOT_ONE = {{(TAG_W - 1) {1'b0}}, 1'b1};
  localparam [SCNT_W-1:0] SCNT_ONE = {{(SCNT_W - 1) {1'b0}}, 1'b1};
  localparam [SCNT_W-1:0] SCNT_MAX = MAX_OUT[SCNT_W-1:0];
  localparam [FREE_W-1:0] FREE_ALL = DEPTH[FREE_W-1:0];
  localparam [31:0] ADR_W_U = ADR_W;  // field widths for the indexed selects
  localparam [31:0] LEN_W_U = HK_LEN_W;
  localparam [31:0] RID_W_U = RID_W;

  // Parameter checks.
  generate
    if ((DEPTH < 2) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_err_depth
      initial begin
        $display("ERROR: hk_rob_rd: DEPTH = %0d must be a power of two, at least 2", DEPTH);
        $finish;
      end
    end
    if (TAG_W != TAG_W_EXP) begin : g_err_tag_w
      initial begin
        $display("ERROR: hk_rob_rd: TAG_W = %0d must be max(1, clog2(MAX_OUT)) = %0d", TAG_W,
                 TAG_W_EXP);
        $finish;
      end
    end
    if (MAX_OUT < 1) begin : g_err_max_out
      initial begin
        $display("ERROR: hk_rob_rd: MAX_OUT = %0d must be at least 1", MAX_OUT);
        $finish;
      end
    end
    if (RID_W < 1) begin : g_err_rid_w
      initial begin
        $display("ERROR: hk_rob_rd: RID_W = %0d must be at least 1", RID_W);
        $finish;
      end
    end
    if (DATA_W < 1) begin : g_err_data_w
      initial begin
        $display("ERROR: hk_rob_rd: DATA_W = %0d must be at least 1", DATA_W);
        $finish;
      end
    end
  endgenerate

  genvar gt;

  // ---------------------------------------------------------------------------------------
  // Order table.
  // ---------------------------------------------------------------------------------------
  wire [      MAX_OUT-1:0] rdb_alloc_oh;  // the allocated tag, one-hot
  wire [        TAG_W-1:0] rdb_alloc_tag;  // exported for the latency unit
  wire [        RID_W-1:0] rdb_s1_rid;
  wire                     rdb_hv;  // the beat's rid has a read waiting for beats
  wire [        TAG_W-1:0] rdb_h;  // that read's tag
  wire                     rdb_hbuf;
  wire                     rdb_hpred;
  wire                     rdb_h_started;
  (* unused *)
  wire                     rdb_usr_unused;  // the user flag serves the write side
  (* unused *)
  wire [      MAX_OUT-1:0] rdb_tag_usr_unused;  // a beat of the head read has arrived
  wire                     rdb_beat;  // a beat of the head read is taken
  wire                     rdb_pop;
  wire                     rdb_arr_dlv;  // the head's last response is delivered directly
  wire                     rdb_conv;
  wire                     rdb_dlv;
  wire [        TAG_W-1:0] rdb_dlv_tag;
  wire [      MAX_OUT-1:0] rdb_tag_valid;
  wire [      MAX_OUT-1:0] rdb_tag_buf;
  wire [      MAX_OUT-1:0] rdb_tag_pvld;
  wire [MAX_OUT*TAG_W-1:0] rdb_tag_pred;
  (* unused *)
  wire [      MAX_OUT-1:0] rdb_tag_wake_unused;  // not used: it would lengthen the load path
  wire [      MAX_OUT-1:0] rdb_tag_chain;  // predecessor is the read being read out
  wire [MAX_OUT*RID_W-1:0] rdb_tag_rid;
  wire                     rdb_ord_idle;
  (* unused *)
  wire [        TAG_W-1:0] rdb_tail_unused;  // tail lookup: used by the write side only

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
      .alloc_usr_i       (1'b0),
      .alloc_tag_o       (rdb_alloc_tag),
      .alloc_oh_o        (rdb_alloc_oh),
      .arr_rid_i         (rdb_s1_rid),
      .arr_valid_o       (rdb_hv),
      .arr_tag_o         (rdb_h),
      .arr_buf_o         (rdb_hbuf),
      .arr_pred_valid_o  (rdb_hpred),
      .arr_started_o     (rdb_h_started),
      .arr_usr_o         (rdb_usr_unused),
      .arr_beat_i        (rdb_beat),
      .arr_pop_i         (rdb_pop),
      .arr_dlv_i         (rdb_arr_dlv),
      .arr_conv_i        (rdb_conv),
      .tail_rid_i        (rdb_s1_rid),
      .tail_tag_o        (rdb_tail_unused),
      .usr_clr_i         (1'b0),
      .dlv_valid_i       (rdb_dlv),
      .dlv_tag_i         (rdb_dlv_tag),
      .tag_valid_o       (rdb_tag_valid),
      .tag_buf_o         (rdb_tag_buf),
      .tag_pred_valid_o  (rdb_tag_pvld),
      .tag_pred_o        (rdb_tag_pred),
      .tag_wake_o        (rdb_tag_wake_unused),
      .tag_usr_o         (rdb_tag_usr_unused),
      .tag_rid_o         (rdb_tag_rid),
      .idle_o            (rdb_ord_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Per-tag buffer state. received is control (reset); base, write pointer,
  // length and slot are written at allocation (no reset; read only while the tag is valid).
  // ---------------------------------------------------------------------------------------

  reg  [         MAX_OUT-1:0] rdb_rcvd_q;  // all beats stored, not yet taken by the scheduler
  reg  [         MAX_OUT-1:0] rdb_rcvd_d;
  reg  [   MAX_OUT*ADR_W-1:0] rdb_base_q;
  reg  [   MAX_OUT*ADR_W-1:0] rdb_wptr_q;
  reg  [MAX_OUT*HK_LEN_W-1:0] rdb_len_q;
  reg  [   MAX_OUT*TAG_W-1:0] rdb_slot_q;
  wire [         MAX_OUT-1:0] rdb_h_oh;
  wire [         MAX_OUT-1:0] rdb_rd_oh;  // tag of the beat in the read register
  // Read-out: scheduler, read-out registers, RAM read register.
  wire [         MAX_OUT-1:0] rdb_elig;  // buffered, received, predecessor delivered
  reg                         rdb_cur_act_q;  // a read is being read out
  reg                         rdb_cur_act_d;
  reg  [           TAG_W-1:0] rdb_cur_tag_q;
  reg  [           ADR_W-1:0] rdb_cur_ptr_q;
  reg  [        HK_LEN_W-1:0] rdb_cur_rem_q;  // beats still to read after the next one
  reg  [           RID_W-1:0] rdb_cur_rid_q;
  reg                         rdb_rdv_q;  // the read register holds a beat
  reg                         rdb_rdv_d;
  reg                         rdb_rd_last_q;
  reg  [           TAG_W-1:0] rdb_rd_tag_q;
  reg  [           RID_W-1:0] rdb_rd_rid_q;
  wire [          DATA_W-1:0] rdb_rd_data;  // read register: data RAM output
  wire [       HK_RESP_W-1:0] rdb_rd_resp;  // read register: side array output
  wire                        rdb_rd_fire;  // read register taken by the output
  wire                        rdb_rd_issue;  // RAM read this cycle
  wire                        rdb_cur_done;  // the last beat of the current read is read
  wire [         MAX_OUT-1:0] rdb_pick_oh;
  wire                        rdb_load;
  wire [           TAG_W-1:0] rdb_pick_tag;
  wire                        rdb_pick_any;
  wire [                31:0] rdb_pick_idx;  // the picked tag as a select index
  wire [           TAG_W-1:0] rdb_rd_slot;

  generate
    for (gt = 0; gt < MAX_OUT; gt = gt + 1) begin : g_tag_dec
      localparam [TAG_W-1:0] TAG = gt;
      assign rdb_h_oh[gt]  = (rdb_h == TAG);
      assign rdb_rd_oh[gt] = (rdb_rd_tag_q == TAG);
    end
  endgenerate

  // AND-OR select of one tag's field by a one-hot vector.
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

  function [ADR_W-1:0] sel_adr;
    input [MAX_OUT*ADR_W-1:0] vec;
    input [MAX_OUT-1:0] onehot;
    integer t;
    begin
      sel_adr = {ADR_W{1'b0}};
      for (t = 0; t < MAX_OUT; t = t + 1) begin
        sel_adr = sel_adr | (vec[t*ADR_W+:ADR_W] & {ADR_W{onehot[t]}});
      end
    end
  endfunction

  function [TAG_W-1:0] sel_tag;
    input [MAX_OUT*TAG_W-1:0] vec;
    input [MAX_OUT-1:0] onehot;
    integer t;
    begin
      sel_tag = {TAG_W{1'b0}};
      for (t = 0; t < MAX_OUT; t = t + 1) begin
        sel_tag = sel_tag | (vec[t*TAG_W+:TAG_W] & {TAG_W{onehot[t]}});
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Space: ring of DEPTH beats in allocation order, and the slot ring that frees it.
  // ---------------------------------------------------------------------------------------
  reg  [         ADR_W-1:0] rdb_ring_tail_q;  // base of the next allocation
  reg  [         ADR_W-1:0] rdb_ring_tail_d;
  reg  [        FREE_W-1:0] rdb_free_q;  // free beats
  reg  [        FREE_W-1:0] rdb_free_d;
  reg  [MAX_OUT*SIZE_W-1:0] rdb_slot_size_q;  // beats of each allocation
  reg  [       MAX_OUT-1:0] rdb_slot_done_q;  // allocation no longer needed
  reg  [       MAX_OUT-1:0] rdb_slot_done_d;
  reg  [         TAG_W-1:0] rdb_slot_head_q;
  reg  [         TAG_W-1:0] rdb_slot_head_d;
  reg  [         TAG_W-1:0] rdb_slot_tail_q;
  reg  [         TAG_W-1:0] rdb_slot_tail_d;
  reg  [        SCNT_W-1:0] rdb_slot_cnt_q;
  reg  [        SCNT_W-1:0] rdb_slot_cnt_d;
  wire                      rdb_alloc_buf;  // a buffered read takes space this cycle
  wire [         CMP_W-1:0] rdb_req_len;  // ARLEN, zero-extended for the compare
  wire [        SIZE_W-1:0] rdb_req_size;  // ARLEN + 1 (meaningful when it fits)
  wire                      rdb_reclaim;  // the oldest allocation frees this cycle
  wire [        SIZE_W-1:0] rdb_head_size;
  reg  [        SIZE_W-1:0] rdb_head_size_sel;
  wire                      rdb_slot_free_valid;  // a slot is marked done this cycle
  wire [         TAG_W-1:0] rdb_slot_free_idx;

  assign rdb_req_len = {{(CMP_W - HK_LEN_W) {1'b0}}, req_len_i};
  assign rdb_req_size = rdb_req_len[SIZE_W-1:0] + {{(SIZE_W - 1) {1'b0}}, 1'b1};
  // ARLEN + 1 <= free  <=>  ARLEN < free: a compare of registers and the slice's ARLEN.
  assign space_ok_o = (rdb_req_len < {{(CMP_W - FREE_W) {1'b0}}, rdb_free_q}) &&
      (rdb_slot_cnt_q != SCNT_MAX);
  assign rdb_alloc_buf = alloc_valid_i && alloc_buf_i;

  always @(*) begin : p_head_size
    integer k;
    rdb_head_size_sel = {SIZE_W{1'b0}};
    for (k = 0; k < MAX_OUT; k = k + 1) begin
      rdb_head_size_sel = rdb_head_size_sel |
          (rdb_slot_size_q[k*SIZE_W+:SIZE_W] & {SIZE_W{rdb_slot_head_q == k[TAG_W-1:0]}});
    end
  end
  assign rdb_head_size = rdb_head_size_sel;
  assign rdb_reclaim   = (rdb_slot_cnt_q != {SCNT_W{1'b0}}) && rdb_slot_done_q[rdb_slot_head_q];

  // Free count: minus the new allocation, plus the reclaimed one, in the same cycle. Both sums
  // are formed from registers and the slice's ARLEN in parallel; the late allocation strobe
  // (the remapper's accept) only selects between them.
  wire [FREE_W-1:0] rdb_free_rcl;  // free count after this cycle's reclaim
  wire [FREE_W-1:0] rdb_free_alloc;  // ... and after an allocation
  wire [ ADR_W-1:0] rdb_ring_tail_alloc;  // ring tail after an allocation

  assign rdb_free_rcl = rdb_reclaim ? (rdb_free_q + rdb_head_size) : rdb_free_q;
  assign rdb_free_alloc = rdb_free_rcl - rdb_req_size;
  // Modulo DEPTH (a power of two) by truncation.
  assign rdb_ring_tail_alloc = rdb_ring_tail_q + rdb_req_size[ADR_W-1:0];

  always @(*) begin : p_free_next
    rdb_free_d = rdb_alloc_buf ? rdb_free_alloc : rdb_free_rcl;
  end

  always @(*) begin : p_ring_next
    rdb_ring_tail_d = rdb_ring_tail_q;
    rdb_slot_tail_d = rdb_slot_tail_q;
    rdb_slot_head_d = rdb_slot_head_q;
    rdb_slot_cnt_d  = rdb_slot_cnt_q;
    if (rdb_alloc_buf) begin
      rdb_ring_tail_d = rdb_ring_tail_alloc;
      rdb_slot_tail_d = (rdb_slot_tail_q == SLOT_LAST) ? {TAG_W{1'b0}} : rdb_slot_tail_q + SLOT_ONE;
    end
    if (rdb_reclaim) begin
      rdb_slot_head_d = (rdb_slot_head_q == SLOT_LAST) ? {TAG_W{1'b0}} : rdb_slot_head_q + SLOT_ONE;
    end
    if (rdb_alloc_buf && !rdb_reclaim) begin
      rdb_slot_cnt_d = rdb_slot_cnt_q + SCNT_ONE;
    end else if (rdb_reclaim && !rdb_alloc_buf) begin
      rdb_slot_cnt_d = rdb_slot_cnt_q - SCNT_ONE;
    end
  end

  // Done flags: cleared when the slot is written, set when its read is delivered or converts.
  // The slot being allocated is never the one being freed (it is not in use).
  always @(*) begin : p_slot_done_next
    integer k;
    rdb_slot_done_d = rdb_slot_done_q;
    for (k = 0; k < MAX_OUT; k = k + 1) begin
      if (rdb_alloc_buf && (rdb_slot_tail_q == k[TAG_W-1:0])) begin
        rdb_slot_done_d[k] = 1'b0;
      end
      if (rdb_slot_free_valid && (rdb_slot_free_idx == k[TAG_W-1:0])) begin
        rdb_slot_done_d[k] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: input slice and the beat's class.
  // ---------------------------------------------------------------------------------------
  wire             rdb_s1_valid;
  wire             rdb_s1_ready;
  wire [ S1_W-1:0] rdb_s1_word;
  wire             rdb_s1_tbl;  // write-table bit: an atomic's beat
  wire [  R_W-1:0] rdb_s1_payload;
  wire             rdb_s1_last;

  wire             rdb_h_conv;  // first beat of a buffered read whose predecessor is done
  wire             rdb_s1_stored;  // beat goes to the RAM
  wire             rdb_s1_drop;  // no read waits on this rid: a fault, taken and dropped
  wire             rdb_s1_req;  // beat requests the output
  wire             rdb_s1_fire;
  wire             rdb_s1_out_fire;  // beat taken by the output
  wire [ADR_W-1:0] rdb_h_wptr;
  wire [TAG_W-1:0] rdb_h_slot;
  wire [      1:0] rdb_arb_req;
  wire [      1:0] rdb_arb_gnt;
  wire             rdb_arb_gnt_valid;
  (* unused *)
  wire             rdb_arb_idx_unused;  // the one-hot grant drives the mux

  hk_reg_slice #(
      .W   (S1_W),
      .MODE(HK_SLICE_FULL)
  ) u_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  ({in_rid_i, in_payload_i}),
      .out_valid_o(rdb_s1_valid),
      .out_ready_i(rdb_s1_ready),
      .out_data_o (rdb_s1_word)
  );

  assign rdb_s1_payload = rdb_s1_word[0+:R_W];
  assign rdb_s1_rid = rdb_s1_word[R_W+:RID_W];
  assign rdb_s1_tbl = rdb_s1_word[R_W+RID_W];
  assign rdb_s1_last = rdb_s1_payload[R_LAST_BIT];

  assign rdb_h_wptr = sel_adr(rdb_wptr_q, rdb_h_oh);
  assign rdb_h_slot = sel_tag(rdb_slot_q, rdb_h_oh);
  // The decision is stable while a direct beat waits: the predecessor flag only clears, and a
  // beat that would be stored never waits.
  assign rdb_h_conv = rdb_hbuf && !rdb_h_started && !rdb_hpred;
  assign rdb_s1_stored = !rdb_s1_tbl && rdb_hv && rdb_hbuf && !rdb_h_conv;
  assign rdb_s1_drop = !rdb_s1_tbl && !rdb_hv;
  assign rdb_s1_req = rdb_s1_valid && !rdb_s1_stored && !rdb_s1_drop;
  assign rdb_s1_ready = rdb_s1_stored || rdb_s1_drop || (rdb_arb_gnt[0] && out_ready_i);
  assign rdb_s1_fire = rdb_s1_valid && rdb_s1_ready;
  assign rdb_s1_out_fire = rdb_s1_valid && rdb_arb_gnt[0] && out_ready_i;
  // Arrival-queue pop on the last beat of the rid's head read, and conversion on its first.
  assign rdb_pop = rdb_s1_fire && !rdb_s1_tbl && rdb_hv && rdb_s1_last;
  assign rdb_conv = rdb_s1_out_fire && !rdb_s1_tbl && rdb_h_conv;
  assign rdb_arr_dlv = rdb_s1_out_fire;

  // Per-tag received flag: set by the last stored beat, cleared at allocation and when the
  // scheduler takes the read. A beat of the rid's head read marks the head started.
  assign rdb_beat = rdb_s1_fire && !rdb_s1_tbl && rdb_hv;

  always @(*) begin : p_tag_flags_next
    rdb_rcvd_d = rdb_rcvd_q & ~rdb_alloc_oh & ~(rdb_pick_oh &{MAX_OUT{rdb_load}});
    if (rdb_s1_valid && rdb_s1_stored && rdb_s1_last) begin
      rdb_rcvd_d = rdb_rcvd_d | rdb_h_oh;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read-out: scheduler, read-out registers, RAM read register.
  // ---------------------------------------------------------------------------------------

  // Eligible: buffered and received, and the predecessor is delivered or is the read whose
  // beats are being read out (its beats leave the read register
  // before this one's, so the order holds and the reads follow back to back).
  generate
    for (gt = 0; gt < MAX_OUT; gt = gt + 1) begin : g_chain
      assign rdb_tag_chain[gt] = rdb_cur_act_q && (rdb_tag_pred[gt*TAG_W+:TAG_W] == rdb_cur_tag_q);
    end
  endgenerate
  assign rdb_elig = rdb_tag_valid & rdb_tag_buf & rdb_rcvd_q & (~rdb_tag_pvld | rdb_tag_chain);

  // Lowest eligible tag (parallel priority encode) and its index.
  generate
    for (gt = 0; gt < MAX_OUT; gt = gt + 1) begin : g_pick
      localparam [TAG_W-1:0] TAG = gt;
      assign rdb_pick_oh[gt] = rdb_pick_any && (rdb_pick_tag == TAG);
    end
  endgenerate
  assign {rdb_pick_any, rdb_pick_tag} = lowest_set(rdb_elig);
  assign rdb_pick_idx = {{(32 - TAG_W) {1'b0}}, rdb_pick_tag};

  assign rdb_rd_fire = rdb_rdv_q && rdb_arb_gnt[1] && out_ready_i;
  assign rdb_rd_issue = rdb_cur_act_q && (!rdb_rdv_q || rdb_rd_fire);
  assign rdb_cur_done = rdb_rd_issue && (rdb_cur_rem_q == LEN_ZERO);
  assign rdb_load = (|rdb_elig) && (!rdb_cur_act_q || rdb_cur_done);

  always @(*) begin : p_cur_next
    rdb_cur_act_d = rdb_cur_act_q;
    if (rdb_load) begin
      rdb_cur_act_d = 1'b1;
    end else if (rdb_cur_done) begin
      rdb_cur_act_d = 1'b0;
    end
  end

  always @(*) begin : p_rdv_next
    rdb_rdv_d = rdb_rdv_q;
    if (rdb_rd_issue) begin
      rdb_rdv_d = 1'b1;
    end else if (rdb_rd_fire) begin
      rdb_rdv_d = 1'b0;
    end
  end

  // Data RAM: always a RAM macro under a technology mapping, whatever its size (the
  // requirements make the reorder buffers RAMs in every configuration).
  hk_ram_2p #(
      .DEPTH(DEPTH),
      .W    (DATA_W),
      .MACRO(1)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (rdb_s1_valid && rdb_s1_stored),
      .waddr_i(rdb_h_wptr),
      .wdata_i(rdb_s1_payload[0+:DATA_W]),
      .re_i   (rdb_rd_issue),
      .raddr_i(rdb_cur_ptr_q),
      .rdata_o(rdb_rd_data)
  );

  // RRESP side array: the same addresses and enables, so its output register holds the
  // response of the beat in the data RAM's output register. 2 x DEPTH bits stay in flops.
  hk_ram_2p #(
      .DEPTH(DEPTH),
      .W    (HK_RESP_W),
      .MACRO(0)
  ) u_resp_ram (
      .clk_i  (clk_i),
      .we_i   (rdb_s1_valid && rdb_s1_stored),
      .waddr_i(rdb_h_wptr),
      .wdata_i(rdb_s1_payload[R_RESP_LSB+:HK_RESP_W]),
      .re_i   (rdb_rd_issue),
      .raddr_i(rdb_cur_ptr_q),
      .rdata_o(rdb_rd_resp)
  );

  // ---------------------------------------------------------------------------------------
  // Output: round-robin between stage 1 and the read register, grant held until taken.
  // ---------------------------------------------------------------------------------------
  assign rdb_arb_req = {rdb_rdv_q, rdb_s1_req};

  hk_rr_arb #(
      .N    (2),
      .IDX_W(1)
  ) u_out_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rdb_arb_req),
      .gnt_o      (rdb_arb_gnt),
      .gnt_idx_o  (rdb_arb_idx_unused),
      .gnt_valid_o(rdb_arb_gnt_valid),
      .ack_i      (rdb_arb_gnt_valid && out_ready_i)
  );

  assign out_valid_o = rdb_arb_gnt_valid;
  assign out_payload_o = rdb_arb_gnt[1] ? {rdb_rd_last_q, rdb_rd_resp, rdb_rd_data} :
      rdb_s1_payload;
  assign out_rid_o = rdb_arb_gnt[1] ? {1'b0, rdb_rd_rid_q} : {rdb_s1_tbl, rdb_s1_rid};

  // Delivery: the last beat of a read leaves (at most one source per cycle).
  assign rdb_dlv = (rdb_s1_out_fire && !rdb_s1_tbl && rdb_hv && rdb_s1_last) ||
      (rdb_rd_fire && rdb_rd_last_q);
  assign rdb_dlv_tag = rdb_arb_gnt[1] ? rdb_rd_tag_q : rdb_h;
  assign alloc_tag_o = rdb_alloc_tag;
  assign dlv_valid_o = rdb_dlv;
  assign dlv_tag_o = rdb_dlv_tag;
  // Space release: a stored read delivered, or a buffered read converting.
  assign rdb_rd_slot = sel_tag(rdb_slot_q, rdb_rd_oh);
  assign rdb_slot_free_valid = (rdb_rd_fire && rdb_rd_last_q) || rdb_conv;
  assign rdb_slot_free_idx = rdb_arb_gnt[1] ? rdb_rd_slot : rdb_h_slot;

  // ---------------------------------------------------------------------------------------
  // Registers.
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin

      rdb_rcvd_q      <= {MAX_OUT{1'b0}};
      rdb_ring_tail_q <= {ADR_W{1'b0}};
      rdb_free_q      <= FREE_ALL;
      rdb_slot_done_q <= {MAX_OUT{1'b0}};
      rdb_slot_head_q <= {TAG_W{1'b0}};
      rdb_slot_tail_q <= {TAG_W{1'b0}};
      rdb_slot_cnt_q  <= {SCNT_W{1'b0}};
      rdb_cur_act_q   <= 1'b0;
      rdb_rdv_q       <= 1'b0;
    end else begin

      rdb_rcvd_q      <= rdb_rcvd_d;
      rdb_ring_tail_q <= rdb_ring_tail_d;
      rdb_free_q      <= rdb_free_d;
      rdb_slot_done_q <= rdb_slot_done_d;
      rdb_slot_head_q <= rdb_slot_head_d;
      rdb_slot_tail_q <= rdb_slot_tail_d;
      rdb_slot_cnt_q  <= rdb_slot_cnt_d;
      rdb_cur_act_q   <= rdb_cur_act_d;
      rdb_rdv_q       <= rdb_rdv_d;
    end
  end

  // Per-tag fields: base, length and slot at allocation; write pointer at allocation and on
  // every stored beat of the tag (one increment per cycle).
  always @(posedge clk_i) begin : p_tag_regs
    integer t;
    for (t = 0; t < MAX_OUT; t = t + 1) begin
      if (rdb_alloc_oh[t]) begin
        rdb_base_q[t*ADR_W+:ADR_W] <= rdb_ring_tail_q;
        rdb_wptr_q[t*ADR_W+:ADR_W] <= rdb_ring_tail_q;
        rdb_len_q[t*HK_LEN_W+:HK_LEN_W] <= req_len_i;
        rdb_slot_q[t*TAG_W+:TAG_W] <= rdb_slot_tail_q;
      end else if (rdb_s1_valid && rdb_s1_stored && rdb_h_oh[t]) begin
        rdb_wptr_q[t*ADR_W+:ADR_W] <= rdb_h_wptr + ADR_ONE;
      end
    end
  end

  // Slot sizes: written at allocation.
  always @(posedge clk_i) begin : p_slot_regs
    integer k;
    for (k = 0; k < MAX_OUT; k = k + 1) begin
      if (rdb_alloc_buf && (rdb_slot_tail_q == k[TAG_W-1:0])) begin
        rdb_slot_size_q[k*SIZE_W+:SIZE_W] <= rdb_req_size;
      end
    end
  end

  // Read-out registers: loaded by the scheduler, advanced by each RAM read.
  always @(posedge clk_i) begin : p_cur_regs
    if (rdb_load) begin
      rdb_cur_tag_q <= rdb_pick_tag;
      // Selected by the tree's index (a mux tree), in parallel with the one-hot decode.
      rdb_cur_ptr_q <= rdb_base_q[rdb_pick_idx*ADR_W_U+:ADR_W];
      rdb_cur_rem_q <= rdb_len_q[rdb_pick_idx*LEN_W_U+:HK_LEN_W];
      rdb_cur_rid_q <= rdb_tag_rid[rdb_pick_idx*RID_W_U+:RID_W];
    end else if (rdb_rd_issue) begin
      rdb_cur_ptr_q <= rdb_cur_ptr_q + ADR_ONE;
      rdb_cur_rem_q <= rdb_cur_rem_q - LEN_ONE;
    end
  end

  // Read register tags: the RAM output register holds the data of the same read.
  always @(posedge clk_i) begin : p_rd_regs
    if (rdb_rd_issue) begin
      rdb_rd_last_q <= (rdb_cur_rem_q == LEN_ZERO);
      rdb_rd_tag_q  <= rdb_cur_tag_q;
      rdb_rd_rid_q  <= rdb_cur_rid_q;
    end
  end

  assign idle_o = rdb_ord_idle && (rdb_slot_cnt_q == {SCNT_W{1'b0}}) && !rdb_rdv_q &&
      !rdb_cur_act_q;

  // Observation only: the complement of the free-count register (no load on any path).
  assign obs_beats_o = FREE_ALL - rdb_free_q;

endmodule

`default_nettype wire
