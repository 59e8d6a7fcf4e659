// hk_trace_src_req: one request event source of the trace (the AW or the AR of one manager).
// Function: in the observation cycle of a request issued to the request crossbar (req_valid_i)
// or taken by the decode-error responder (derr_valid_i; the two never coincide, both leave the
// one remapper output) applies the trace filter (ACTIVE, class, direction, manager, ID match,
// subordinate mask or DERR bit, address window) to the observed fields and writes an admitted
// event, with the low HK_TRC_TLO_W bits of the time, into the source queue of DEPTH entries
// (its entries are the capture registers). An admitted event that finds the queue full is
// dropped and reported on drop_o. The queue head is given as a record (hk_trace.vh).
// Latency: the queue head is valid in the cycle after the event at the earliest.
// Handshakes: the event inputs are one-cycle qualifiers (no ready: the source never stalls
// the fabric); with the filter result they drive only the queue's push. The queue head is a
// valid/ready stream (q_valid_o, q_ready_i). drop_o: one-cycle pulse in the observation
// cycle, from the push and the queue's registered ready. busy_o: an admitted event is in the
// queue.
// Parameters: SRC (HK_TRC_SRC_WR_REQ or _RD_REQ), NUM_SUB 1..8, SUB_IDX_W 1..3, ADDR_W 1..40,
// MGR_ID_W 1..8, DEPTH >= 1 (checked by hk_trace).
`default_nettype none

module hk_trace_src_req #(
    parameter integer SRC       = 0,
    parameter integer NUM_SUB   = 1,
    parameter integer SUB_IDX_W = 1,
    parameter integer ADDR_W    = 32,
    parameter integer MGR_ID_W  = 4,
    parameter integer DEPTH     = 2
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Time base and trace state
    time_lo_i,
    active_i,
    // Filter configuration
    cfg_cls_en_i,
    cfg_dir_en_i,
    cfg_mgr_en_i,
    cfg_sub_mask_i,
    cfg_derr_en_i,
    cfg_id_match_i,
    cfg_id_mask_i,
    cfg_addr_en_i,
    cfg_addr_lo_i,
    cfg_addr_hi_i,
    // Request issued to the request crossbar
    req_valid_i,
    req_sub_i,
    req_addr_i,
    req_len_i,
    req_size_i,
    req_burst_i,
    req_id_i,
    // Request taken by the decode-error responder
    derr_valid_i,
    derr_addr_i,
    derr_id_i,
    // Source queue head
    q_valid_o,
    q_ready_i,
    q_rec_o,
    // Status
    drop_o,
    busy_o
);

  `include "hk_axi_defs.vh"
  `include "hk_trace.vh"

  // Queue entry, least significant field first.
  localparam integer E_BURST_LSB = 0;
  localparam integer E_SIZE_LSB = E_BURST_LSB + HK_BURST_W;
  localparam integer E_LEN_LSB = E_SIZE_LSB + HK_SIZE_W;
  localparam integer E_ADDR_LSB = E_LEN_LSB + HK_LEN_W;
  localparam integer E_ID_LSB = E_ADDR_LSB + ADDR_W;
  localparam integer E_SUB_LSB = E_ID_LSB + MGR_ID_W;
  localparam integer E_DERR_BIT = E_SUB_LSB + SUB_IDX_W;
  localparam integer E_TLO_LSB = E_DERR_BIT + 1;
  localparam integer E_W = E_TLO_LSB + HK_TRC_TLO_W;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam [HK_TRC_REC_SRC_W-1:0] SRC_FIELD = SRC[HK_TRC_REC_SRC_W-1:0];

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Time base and trace state
  input wire [HK_TRC_TLO_W-1:0] time_lo_i;  // top_time, low bits (TLO)
  input wire active_i;  // the trace admits events in this cycle
  // Filter configuration
  input wire cfg_cls_en_i;  // FILT_CTRL.REQ_EN
  input wire cfg_dir_en_i;  // FILT_CTRL.WR_EN or RD_EN, for this source's direction
  input wire cfg_mgr_en_i;  // FILT_MGR bit of this manager
  input wire [NUM_SUB-1:0] cfg_sub_mask_i;  // FILT_SUB subordinate bits
  input wire cfg_derr_en_i;  // FILT_SUB.DERR
  input wire [MGR_ID_W-1:0] cfg_id_match_i;  // FILT_ID.ID_MATCH
  input wire [MGR_ID_W-1:0] cfg_id_mask_i;  // FILT_ID.ID_MASK
  input wire cfg_addr_en_i;  // FILT_CTRL.ADDR_EN
  input wire [HK_TRC_ADDR_W-1:0] cfg_addr_lo_i;  // address window low bound (included)
  input wire [HK_TRC_ADDR_W-1:0] cfg_addr_hi_i;  // address window high bound (included)
  // Request issued to the request crossbar
  input wire req_valid_i;  // handshake at the crossbar input
  input wire [SUB_IDX_W-1:0] req_sub_i;  // decoded subordinate
  input wire [ADDR_W-1:0] req_addr_i;  // AxADDR
  input wire [HK_LEN_W-1:0] req_len_i;  // AxLEN
  input wire [HK_SIZE_W-1:0] req_size_i;  // AxSIZE
  input wire [HK_BURST_W-1:0] req_burst_i;  // AxBURST
  input wire [MGR_ID_W-1:0] req_id_i;  // manager ID
  // Request taken by the decode-error responder
  input wire derr_valid_i;  // the error responder takes the request
  input wire [ADDR_W-1:0] derr_addr_i;  // AxADDR
  input wire [MGR_ID_W-1:0] derr_id_i;  // manager ID
  // Source queue head
  output wire q_valid_o;  // a record is queued
  input wire q_ready_i;  // the head is taken
  output reg [HK_TRC_REC_W-1:0] q_rec_o;  // the head as a record
  // Status
  output wire drop_o;  // an admitted event found the queue full
  output wire busy_o;  // an admitted event is in this source

  // ---------------------------------------------------------------------------------------
  // Filter on the observed fields (the observation cycle).
  // ---------------------------------------------------------------------------------------
  wire                tsq_evt = req_valid_i || derr_valid_i;
  wire [  ADDR_W-1:0] tsq_addr = derr_valid_i ? derr_addr_i : req_addr_i;
  wire [MGR_ID_W-1:0] tsq_id = derr_valid_i ? derr_id_i : req_id_i;
  reg                 tsq_sub_hit;

  // Subordinate mask bit of the decoded subordinate (an index past NUM_SUB selects none).
  always @(*) begin : p_sub_hit
    integer s;
    tsq_sub_hit = 1'b0;
    for (s = 0; s < NUM_SUB; s = s + 1) begin
      if (req_sub_i == s[SUB_IDX_W-1:0]) begin
        tsq_sub_hit = cfg_sub_mask_i[s];
      end
    end
  end

  // The window compares the address zero-extended to the 40 bits of the bounds.
  reg [HK_TRC_ADDR_W-1:0] tsq_addr40;

  always @(*) begin : p_addr40
    tsq_addr40 = {HK_TRC_ADDR_W{1'b0}};
    tsq_addr40[ADDR_W-1:0] = tsq_addr;
  end

  wire tsq_id_ok = ((tsq_id ^ cfg_id_match_i) & cfg_id_mask_i) == {MGR_ID_W{1'b0}};
  wire tsq_sub_ok = derr_valid_i ? cfg_derr_en_i : tsq_sub_hit;
  wire tsq_addr_ok = !cfg_addr_en_i ||
      ((tsq_addr40 >= cfg_addr_lo_i) && (tsq_addr40 <= cfg_addr_hi_i));
  wire tsq_pass = active_i && cfg_cls_en_i && cfg_dir_en_i && cfg_mgr_en_i && tsq_id_ok &&
      tsq_sub_ok && tsq_addr_ok;

  // ---------------------------------------------------------------------------------------
  // Queue entry of the event, from the observed fields.
  // ---------------------------------------------------------------------------------------
  wire tsq_push = tsq_evt && tsq_pass;
  reg [E_W-1:0] tsq_entry;

  always @(*) begin : p_entry
    tsq_entry = {E_W{1'b0}};
    tsq_entry[E_TLO_LSB+:HK_TRC_TLO_W] = time_lo_i;
    tsq_entry[E_DERR_BIT] = derr_valid_i;
    tsq_entry[E_ADDR_LSB+:ADDR_W] = tsq_addr;
    tsq_entry[E_ID_LSB+:MGR_ID_W] = tsq_id;
    if (!derr_valid_i) begin
      tsq_entry[E_SUB_LSB+:SUB_IDX_W] = req_sub_i;
      tsq_entry[E_LEN_LSB+:HK_LEN_W] = req_len_i;
      tsq_entry[E_SIZE_LSB+:HK_SIZE_W] = req_size_i;
      tsq_entry[E_BURST_LSB+:HK_BURST_W] = req_burst_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Source queue. The push never waits: an event that finds the queue full is dropped.
  // ---------------------------------------------------------------------------------------
  wire             tsq_q_in_ready;
  wire [  E_W-1:0] tsq_q_entry;
  (* unused *)
  wire [CNT_W-1:0] tsq_q_count_unused;  // fill level, not needed

  hk_fifo_sync #(
      .W    (E_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tsq_push),
      .in_ready_o (tsq_q_in_ready),
      .in_data_i  (tsq_entry),
      .out_valid_o(q_valid_o),
      .out_ready_i(q_ready_i),
      .out_data_o (tsq_q_entry),
      .count_o    (tsq_q_count_unused)
  );

  assign drop_o = tsq_push && !tsq_q_in_ready;
  assign busy_o = q_valid_o;

  // The head as a record (fields a request does not have are 0).
  always @(*) begin : p_rec
    q_rec_o = {HK_TRC_REC_W{1'b0}};
    q_rec_o[HK_TRC_REC_SRC_LSB+:HK_TRC_REC_SRC_W] = SRC_FIELD;
    q_rec_o[HK_TRC_REC_TLO_LSB+:HK_TRC_TLO_W] = tsq_q_entry[E_TLO_LSB+:HK_TRC_TLO_W];
    q_rec_o[HK_TRC_REC_ID_LSB+:MGR_ID_W] = tsq_q_entry[E_ID_LSB+:MGR_ID_W];
    q_rec_o[HK_TRC_REC_DERR_BIT] = tsq_q_entry[E_DERR_BIT];
    q_rec_o[HK_TRC_REC_SUB_LSB+:SUB_IDX_W] = tsq_q_entry[E_SUB_LSB+:SUB_IDX_W];
    q_rec_o[HK_TRC_REC_BURST_LSB+:HK_BURST_W] = tsq_q_entry[E_BURST_LSB+:HK_BURST_W];
    q_rec_o[HK_TRC_REC_SIZE_LSB+:HK_SIZE_W] = tsq_q_entry[E_SIZE_LSB+:HK_SIZE_W];
    q_rec_o[HK_TRC_REC_LEN_LSB+:HK_LEN_W] = tsq_q_entry[E_LEN_LSB+:HK_LEN_W];
    q_rec_o[HK_TRC_REC_ADDR_LSB+:ADDR_W] = tsq_q_entry[E_ADDR_LSB+:ADDR_W];
  end

endmodule

`default_nettype wire
