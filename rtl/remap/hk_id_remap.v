// hk_id_remap: ID remapper of one manager port and one direction (writes or reads).
// Function: a table of 2**RID_W entries {valid, manager ID, destination, count, young, ybuf}
// maps each {manager ID, destination {decode error, subordinate}} in flight to a remapped ID
// (rid, the entry index). A request hits the entry of its ID and destination (count + 1) or
// takes the lowest free entry. It is buffered (alloc_buf_o) when its ID has an undelivered
// transaction at another destination or the ID's youngest transaction is buffered; a buffered
// request stalls while req_space_i is low. A total counter limits the transactions to MAX_OUT.
// rsp_id_o / rsp2_id_o: manager ID of entry rsp_rid_i / rsp2_rid_i; cpl_valid_i retires one
// transaction of entry cpl_rid_i.
// Latency: one cycle, the output register. One request per cycle at full throughput.
// Handshakes: req_ready_o = (!out_valid_o || out_ready_i) && !stall, combinational from
// out_ready_i, req_id_i, req_sub_i, req_err_i and req_space_i, never from req_valid_i. alloc_*
// describe the request in the cycle it is accepted. A completion frees count, entry and total
// from the next cycle on; a hit on the same entry in the completion cycle keeps the entry.
// obs_*: the table and total registers, unchanged (observation only, no load on the paths).
// Parameters: MGR_ID_W, RID_W, MAX_OUT, SUB_IDX_W, PAYLOAD_W, each >= 1.
`default_nettype none

module hk_id_remap #(
    parameter integer MGR_ID_W  = 8,   // manager ID width
    parameter integer RID_W     = 4,   // remapped ID width: 2**RID_W table entries
    parameter integer MAX_OUT   = 32,  // transactions in flight, all entries together
    parameter integer SUB_IDX_W = 3,   // subordinate index width
    parameter integer PAYLOAD_W = 1    // request payload width (AX payload)
) (
    // Clock and reset
    input wire clk_i,  // fabric clock
    input wire rst_ni,  // asynchronous reset, active low
    // Request in: from the address decoder behind the manager-port slice
    input wire req_valid_i,  // request valid
    output wire req_ready_o,  // request taken into the output register
    input wire [MGR_ID_W-1:0] req_id_i,  // manager ID
    input wire [SUB_IDX_W-1:0] req_sub_i,  // destination subordinate index
    input wire req_err_i,  // decode error: destination is the error responder
    input wire [PAYLOAD_W-1:0] req_payload_i,  // request payload
    // Request out: the output register, towards the request crossbar or the error responder
    output wire out_valid_o,  // request valid
    input wire out_ready_i,  // request taken downstream
    output wire [RID_W-1:0] out_rid_o,  // remapped ID: table entry index
    output wire [SUB_IDX_W-1:0] out_sub_o,  // destination subordinate index
    output wire out_err_o,  // decode error
    output wire [PAYLOAD_W-1:0] out_payload_o,  // request payload
    // Response side: ID restore and completion
    input wire [RID_W-1:0] rsp_rid_i,  // remapped ID of the response on B or R
    output wire [MGR_ID_W-1:0] rsp_id_o,  // manager ID held by entry rsp_rid_i
    input wire cpl_valid_i,  // a transaction of entry cpl_rid_i completes
    input wire [RID_W-1:0] cpl_rid_i,  // remapped ID of the completion
    input wire [RID_W-1:0] rsp2_rid_i,  // second lookup: remapped ID
    output wire [MGR_ID_W-1:0] rsp2_id_o,  // second lookup: manager ID of that entry
    // Reorder: space query and the accepted request's order information
    input wire req_space_i,  // reorder space for the request is free
    output wire alloc_buf_o,  // the request is buffered
    output wire [RID_W-1:0] alloc_rid_o,  // the entry the request takes
    output wire alloc_pred_valid_o,  // its ID has an undelivered transaction
    output wire [RID_W-1:0] alloc_pred_rid_o,  // entry of the ID's youngest transaction
    // Status
    output wire idle_o,  // no transaction outstanding
    output wire stall_full_o,  // request held: no entry or MAX_OUT in flight
    output wire stall_dest_o,  // held: ID elsewhere, no reorder space
    output wire stall_space_o,  // held: behind a buffered one, no space
    // Observation (outputs of the table registers, for the outstanding-transaction snapshot)
    output wire [(1<<RID_W)-1:0] obs_valid_o,  // entry e in use
    output wire [(1<<RID_W)*MGR_ID_W-1:0] obs_id_o,  // entry e's manager ID at [e*MGR_ID_W +:]
    output wire [(1<<RID_W)*(SUB_IDX_W+1)-1:0] obs_dest_o,  // entry e's {decode error, sub}
    output wire [(1<<RID_W)*$clog2(MAX_OUT+1)-1:0] obs_cnt_o,  // entry e's count
    output wire [$clog2(MAX_OUT+1)-1:0] obs_total_o  // transactions in flight (total count)
);

  // Table size, count width and the destination field {decode error, subordinate index}.
  localparam integer NUM_RID = 1 << RID_W;
  localparam integer CNT_W = (MAX_OUT > 1) ? $clog2(MAX_OUT + 1) : 1;
  localparam integer DEST_W = SUB_IDX_W + 1;
  localparam integer DEST_SUB_LSB = 0;
  localparam integer DEST_ERR_BIT = SUB_IDX_W;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_MAX = MAX_OUT[CNT_W-1:0];

  // Parameter checks.
  generate
    if (MGR_ID_W < 1) begin : g_err_mgr_id_w
      initial begin
        $display("ERROR: hk_id_remap: MGR_ID_W = %0d must be at least 1", MGR_ID_W);
        $finish;
      end
    end
    if (RID_W < 1) begin : g_err_rid_w
      initial begin
        $display("ERROR: hk_id_remap: RID_W = %0d must be at least 1", RID_W);
        $finish;
      end
    end
    if (MAX_OUT < 1) begin : g_err_max_out
      initial begin
        $display("ERROR: hk_id_remap: MAX_OUT = %0d must be at least 1", MAX_OUT);
        $finish;
      end
    end
    if (SUB_IDX_W < 1) begin : g_err_sub_idx_w
      initial begin
        $display("ERROR: hk_id_remap: SUB_IDX_W = %0d must be at least 1", SUB_IDX_W);
        $finish;
      end
    end
    if (PAYLOAD_W < 1) begin : g_err_payload_w
      initial begin
        $display("ERROR: hk_id_remap: PAYLOAD_W = %0d must be at least 1", PAYLOAD_W);
        $finish;
      end
    end
  endgenerate

  // Table, flattened: entry e holds its field at [e*W +: W]. valid, count and young are
  // control state (reset); manager ID and destination are written only on allocation, ybuf on
  // every request the entry takes (no reset; read only while the entry is valid and young).
  reg  [         NUM_RID-1:0] rmp_valid_q;
  reg  [         NUM_RID-1:0] rmp_valid_d;
  reg  [         NUM_RID-1:0] rmp_young_q;
  reg  [         NUM_RID-1:0] rmp_young_d;
  reg  [         NUM_RID-1:0] rmp_ybuf_q;
  reg  [   NUM_RID*CNT_W-1:0] rmp_cnt_q;
  reg  [   NUM_RID*CNT_W-1:0] rmp_cnt_d;
  reg  [NUM_RID*MGR_ID_W-1:0] rmp_id_q;
  reg  [  NUM_RID*DEST_W-1:0] rmp_dest_q;
  reg  [           CNT_W-1:0] rmp_total_q;
  reg  [           CNT_W-1:0] rmp_total_d;
  // Output register.
  reg                         rmp_out_valid_q;
  reg                         rmp_out_valid_d;
  reg  [           RID_W-1:0] rmp_out_rid_q;
  reg  [       SUB_IDX_W-1:0] rmp_out_sub_q;
  reg                         rmp_out_err_q;
  reg  [       PAYLOAD_W-1:0] rmp_out_payload_q;
  // Request-side lookup.
  wire [          DEST_W-1:0] rmp_req_dest;
  wire [         NUM_RID-1:0] rmp_idm;  // valid entry with the request's manager ID
  wire [         NUM_RID-1:0] rmp_hit;  // ... and the request's destination
  wire                        rmp_any_hit;
  wire [         NUM_RID-1:0] rmp_yng;  // the ID's youngest entry (one-hot or zero)
  wire                        rmp_any_yng;
  wire [   RID_W*NUM_RID-1:0] rmp_yng_t;
  wire [           RID_W-1:0] rmp_yng_rid;
  wire                        rmp_yng_is_hit;  // the youngest entry is the hit entry
  wire                        rmp_yng_direct;  // ... and its youngest transaction is direct
  wire                        rmp_need_buf;
  wire [         NUM_RID-1:0] rmp_free;
  wire [         NUM_RID-1:0] rmp_free_onehot;
  wire                        rmp_no_free;
  wire [         NUM_RID-1:0] rmp_sel;
  wire [   RID_W*NUM_RID-1:0] rmp_sel_t;
  wire [           RID_W-1:0] rmp_sel_rid;
  // Stall conditions.
  wire                        rmp_space_stall;
  wire                        rmp_table_stall;
  wire                        rmp_total_stall;
  wire                        rmp_full_stall;
  wire                        rmp_stall;
  wire                        rmp_held;  // a request is valid and the output can take it
  // Handshake and table enables.
  wire                        rmp_in_ready;
  wire                        rmp_accept;
  wire                        rmp_out_load;
  wire [         NUM_RID-1:0] rmp_inc;
  wire [         NUM_RID-1:0] rmp_alloc;
  // Response side.
  wire [         NUM_RID-1:0] rmp_rsp_onehot;
  wire [MGR_ID_W*NUM_RID-1:0] rmp_rsp_id_t;
  wire [         NUM_RID-1:0] rmp_rsp2_onehot;
  wire [MGR_ID_W*NUM_RID-1:0] rmp_rsp2_id_t;
  wire [         NUM_RID-1:0] rmp_dec;
  wire                        rmp_any_dec;

  genvar ge;
  genvar gb;

  // ---------------------------------------------------------------------------------------
  // Request-side lookup. All per-entry terms are parallel: the manager-ID compare, the
  // youngest-entry select and the free-entry pick depend only on table registers and req_id_i
  // (which comes straight from the manager-port slice register), so they settle while the
  // decoder computes the destination. The late decoder output then passes one destination
  // comparator per entry, the hit OR and the stall OR.
  // ---------------------------------------------------------------------------------------
  assign rmp_req_dest[DEST_SUB_LSB+:SUB_IDX_W] = req_sub_i;
  assign rmp_req_dest[DEST_ERR_BIT] = req_err_i;

  // {manager ID, destination} compare against every valid entry. No two valid entries hold the
  // same pair (a pair allocates only on a miss), so rmp_hit is one-hot or zero; the valid
  // entries of one ID have exactly one young flag, so rmp_yng is one-hot or zero.
  generate
    for (ge = 0; ge < NUM_RID; ge = ge + 1) begin : g_cam
      assign rmp_idm[ge] = rmp_valid_q[ge] && (rmp_id_q[ge*MGR_ID_W+:MGR_ID_W] == req_id_i);
      assign rmp_hit[ge] = rmp_idm[ge] && (rmp_dest_q[ge*DEST_W+:DEST_W] == rmp_req_dest);
      assign rmp_yng[ge] = rmp_idm[ge] && rmp_young_q[ge];
    end
  endgenerate
  assign rmp_any_hit = |rmp_hit;
  assign rmp_any_yng = |rmp_yng;

  // Index of the youngest entry: the predecessor's rid for the reorder buffer.
  generate
    for (gb = 0; gb < RID_W; gb = gb + 1) begin : g_yng_enc
      for (ge = 0; ge < NUM_RID; ge = ge + 1) begin : g_entry
        localparam [RID_W-1:0] ENTRY_RID = ge;
        assign rmp_yng_t[gb*NUM_RID+ge] = rmp_yng[ge] && ENTRY_RID[gb];
      end
      assign rmp_yng_rid[gb] = |rmp_yng_t[gb*NUM_RID+:NUM_RID];
    end
  endgenerate

  // Reorder decision: direct only when the ID is not in flight, or its youngest transaction
  // is direct on the request's own entry (then every older one is, by the same rule applied at
  // their acceptance, and all of them return in order on this rid before the request).
  assign rmp_yng_is_hit = |(rmp_yng & rmp_hit);
  assign rmp_yng_direct = |(rmp_yng & rmp_hit & ~rmp_ybuf_q);
  assign rmp_need_buf = rmp_any_yng && !rmp_yng_direct;

  // Lowest free entry, one-hot: entry e is picked when it is free and no lower entry is.
  assign rmp_free = ~rmp_valid_q;
  generate
    for (ge = 0; ge < NUM_RID; ge = ge + 1) begin : g_free_pick
      localparam [NUM_RID-1:0] LOWER_MASK = ~({NUM_RID{1'b1}} << ge);
      assign rmp_free_onehot[ge] = rmp_free[ge] && !(|(rmp_free & LOWER_MASK));
    end
  endgenerate
  assign rmp_no_free = &rmp_valid_q;

  // Entry the request goes to: the hit entry, else the lowest free entry. rid encoding:
  // bit b of rid is the OR of the selected entries whose index has bit b set.
  assign rmp_sel = rmp_any_hit ? rmp_hit : rmp_free_onehot;
  generate
    for (gb = 0; gb < RID_W; gb = gb + 1) begin : g_rid_enc
      for (ge = 0; ge < NUM_RID; ge = ge + 1) begin : g_entry
        localparam [RID_W-1:0] ENTRY_RID = ge;
        assign rmp_sel_t[gb*NUM_RID+ge] = rmp_sel[ge] && ENTRY_RID[gb];
      end
      assign rmp_sel_rid[gb] = |rmp_sel_t[gb*NUM_RID+:NUM_RID];
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Stall conditions. None of them looks at cpl_valid_i: capacity that a completion frees is
  // usable from the next cycle, which keeps the response path out of req_ready_o.
  // ---------------------------------------------------------------------------------------
  // A buffered request needs reorder space for its whole response before it is issued.
  assign rmp_space_stall = rmp_need_buf && !req_space_i;
  // New {manager ID, destination} and no free entry.
  assign rmp_table_stall = !rmp_any_hit && rmp_no_free;
  // MAX_OUT transactions in flight. An entry count never exceeds the total count (the total
  // is the sum of the entry counts), so this limit also keeps every entry count within MAX_OUT.
  assign rmp_total_stall = (rmp_total_q == CNT_MAX);
  assign rmp_full_stall = rmp_table_stall || rmp_total_stall;
  assign rmp_stall = rmp_space_stall || rmp_full_stall;

  // ---------------------------------------------------------------------------------------
  // Handshake. The output register takes a request while it is empty or being emptied.
  // ---------------------------------------------------------------------------------------
  assign rmp_in_ready = !rmp_out_valid_q || out_ready_i;
  assign req_ready_o = rmp_in_ready && !rmp_stall;
  assign rmp_accept = req_valid_i && req_ready_o;
  assign rmp_out_load = req_valid_i && rmp_in_ready;
  assign rmp_inc = rmp_sel & {NUM_RID{rmp_accept}};
  assign rmp_alloc = rmp_free_onehot & {NUM_RID{rmp_accept && !rmp_any_hit}};

  // Order information of the request (used by the reorder unit in the accept cycle).
  assign alloc_buf_o = rmp_need_buf;
  assign alloc_rid_o = rmp_sel_rid;
  assign alloc_pred_valid_o = rmp_any_yng;
  assign alloc_pred_rid_o = rmp_yng_rid;

  // Stall causes, one per held cycle, by priority full, destination, space.
  assign rmp_held = req_valid_i && rmp_in_ready;
  assign stall_full_o = rmp_held && rmp_full_stall;
  assign stall_dest_o = rmp_held && !rmp_full_stall && rmp_space_stall && !rmp_yng_is_hit;
  assign stall_space_o = rmp_held && !rmp_full_stall && rmp_space_stall && rmp_yng_is_hit;

  // ---------------------------------------------------------------------------------------
  // Response side. rsp_id_o is an AND-OR select of the entry's manager ID. A completion on a
  // free entry is ignored (it is a fault of the surrounding logic, not a transaction).
  // ---------------------------------------------------------------------------------------
  generate
    for (ge = 0; ge < NUM_RID; ge = ge + 1) begin : g_rsp_dec
      localparam [RID_W-1:0] ENTRY_RID = ge;
      assign rmp_rsp_onehot[ge] = (rsp_rid_i == ENTRY_RID);
      assign rmp_dec[ge] = cpl_valid_i && (cpl_rid_i == ENTRY_RID) && rmp_valid_q[ge];
    end
    for (ge = 0; ge < NUM_RID; ge = ge + 1) begin : g_rsp2_dec
      localparam [RID_W-1:0] ENTRY_RID = ge;
      assign rmp_rsp2_onehot[ge] = (rsp2_rid_i == ENTRY_RID);
    end
    for (gb = 0; gb < MGR_ID_W; gb = gb + 1) begin : g_rsp_id
      for (ge = 0; ge < NUM_RID; ge = ge + 1) begin : g_entry
        assign rmp_rsp_id_t[gb*NUM_RID+ge]  = rmp_rsp_onehot[ge] && rmp_id_q[ge*MGR_ID_W+gb];
        assign rmp_rsp2_id_t[gb*NUM_RID+ge] = rmp_rsp2_onehot[ge] && rmp_id_q[ge*MGR_ID_W+gb];
      end
      assign rsp_id_o[gb]  = |rmp_rsp_id_t[gb*NUM_RID+:NUM_RID];
      assign rsp2_id_o[gb] = |rmp_rsp2_id_t[gb*NUM_RID+:NUM_RID];
    end
  endgenerate
  assign rmp_any_dec = |rmp_dec;

  // ---------------------------------------------------------------------------------------
  // Entry next state. An increment and a decrement of the same entry in one cycle cancel: a
  // hit in the cycle of the entry's last completion keeps the entry valid with its count.
  // An entry frees when a decrement without increment takes its count from one to zero.
  // ---------------------------------------------------------------------------------------
  always @(*) begin : p_entry_next
    integer e;
    rmp_cnt_d   = rmp_cnt_q;
    rmp_valid_d = rmp_valid_q;
    for (e = 0; e < NUM_RID; e = e + 1) begin
      if (rmp_inc[e] && !rmp_dec[e]) begin
        rmp_cnt_d[e*CNT_W+:CNT_W] = rmp_cnt_q[e*CNT_W+:CNT_W] + CNT_ONE;
        rmp_valid_d[e] = 1'b1;
      end else if (rmp_dec[e] && !rmp_inc[e]) begin
        rmp_cnt_d[e*CNT_W+:CNT_W] = rmp_cnt_q[e*CNT_W+:CNT_W] - CNT_ONE;
        rmp_valid_d[e] = (rmp_cnt_q[e*CNT_W+:CNT_W] != CNT_ONE);
      end
    end
  end

  // Young flags: the entry that takes a request holds the youngest transaction of its ID; the
  // other valid entries of that ID no longer do. A freed entry's flag is not read (rmp_idm
  // needs valid) and is set again when the entry takes a request.
  always @(*) begin : p_young_next
    rmp_young_d = rmp_young_q;
    if (rmp_accept) begin
      rmp_young_d = (rmp_young_q & ~rmp_idm) | rmp_sel;
    end
  end

  // Total count: +1 per accepted request, -1 per completion.
  always @(*) begin : p_total_next
    rmp_total_d = rmp_total_q;
    if (rmp_accept && !rmp_any_dec) begin
      rmp_total_d = rmp_total_q + CNT_ONE;
    end else if (rmp_any_dec && !rmp_accept) begin
      rmp_total_d = rmp_total_q - CNT_ONE;
    end
  end

  // Output register valid: loads the accepted request, or empties when taken.
  always @(*) begin : p_out_valid_next
    rmp_out_valid_d = rmp_out_valid_q;
    if (rmp_in_ready) begin
      rmp_out_valid_d = rmp_accept;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers.
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      rmp_valid_q     <= {NUM_RID{1'b0}};
      rmp_young_q     <= {NUM_RID{1'b0}};
      rmp_cnt_q       <= {(NUM_RID * CNT_W) {1'b0}};
      rmp_total_q     <= CNT_ZERO;
      rmp_out_valid_q <= 1'b0;
    end else begin
      rmp_valid_q     <= rmp_valid_d;
      rmp_young_q     <= rmp_young_d;
      rmp_cnt_q       <= rmp_cnt_d;
      rmp_total_q     <= rmp_total_d;
      rmp_out_valid_q <= rmp_out_valid_d;
    end
  end

  // Entry manager ID and destination: written when the entry is allocated. ybuf: the reorder
  // decision of the newest request the entry took.
  always @(posedge clk_i) begin : p_entry_regs
    integer e;
    for (e = 0; e < NUM_RID; e = e + 1) begin
      if (rmp_alloc[e]) begin
        rmp_id_q[e*MGR_ID_W+:MGR_ID_W] <= req_id_i;
        rmp_dest_q[e*DEST_W+:DEST_W]   <= rmp_req_dest;
      end
      if (rmp_inc[e]) begin
        rmp_ybuf_q[e] <= rmp_need_buf;
      end
    end
  end

  // Output register datapath. It loads whenever a request is presented and the register is
  // free or being emptied, stalled or not: out_valid_o alone says whether the contents are a
  // request. Leaving the stall terms out of this enable keeps the wide payload load off the
  // table's stall and enable logic, so out_ready_i reaches the payload enables through one gate.
  always @(posedge clk_i) begin : p_out_regs
    if (rmp_out_load) begin
      rmp_out_rid_q     <= rmp_sel_rid;
      rmp_out_sub_q     <= req_sub_i;
      rmp_out_err_q     <= req_err_i;
      rmp_out_payload_q <= req_payload_i;
    end
  end

  assign out_valid_o   = rmp_out_valid_q;
  assign out_rid_o     = rmp_out_rid_q;
  assign out_sub_o     = rmp_out_sub_q;
  assign out_err_o     = rmp_out_err_q;
  assign out_payload_o = rmp_out_payload_q;
  assign idle_o        = (rmp_total_q == CNT_ZERO);

  // Observation: the table registers themselves. The manager ID and destination of an entry
  // that is not valid are the values of its last allocation (never written after reset).
  assign obs_valid_o   = rmp_valid_q;
  assign obs_id_o      = rmp_id_q;
  assign obs_dest_o    = rmp_dest_q;
  assign obs_cnt_o     = rmp_cnt_q;
  assign obs_total_o   = rmp_total_q;

endmodule

`default_nettype wire
