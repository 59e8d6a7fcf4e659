// hk_trace_src_req: one request event source of the trace (the AW or the AR of one manager).
// Function: captures a request issued to the request crossbar (req_valid_i) or taken by the
// decode-error responder (derr_valid_i; the two never coincide, both leave the one remapper
// output) together with ACTIVE of that cycle, applies the trace filter (class, direction,
// manager, ID match, subordinate mask or DERR bit, address window) and pushes the admitted
// event into a source queue of DEPTH entries. An admitted event that finds the queue full is
// dropped and reported on drop_o.
// Latency: capture register (stage 1), filter register (stage 2), queue (visible one cycle
// after the push): the queue head is valid three cycles after the event at the earliest.
// Handshakes: the event inputs are one-cycle qualifiers (no ready: the source never stalls
// the fabric); the queue head is a valid/ready stream (q_valid_o, q_ready_i).
// drop_o: one-cycle pulse, combinational from the stage-2 register and the queue's registered
// ready. busy_o: an admitted event is in stage 1, stage 2 or the queue.
// Parameters: NUM_SUB 1..8, SUB_IDX_W >= 1, ADDR_W 1..40, MGR_ID_W 1..8, DEPTH >= 1 (checked
// by hk_trace).
`default_nettype none

module hk_trace_src_req #(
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
    time_i,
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
    q_time_o,
    q_derr_o,
    q_sub_o,
    q_addr_o,
    q_len_o,
    q_size_o,
    q_burst_o,
    q_id_o,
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
  localparam integer E_TIME_LSB = E_DERR_BIT + 1;
  localparam integer E_W = E_TIME_LSB + 32;
  localparam integer CNT_W = $clog2(DEPTH + 1);

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Time base and trace state
  input wire [31:0] time_i;  // top_time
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
  output wire q_valid_o;  // a packet is queued
  input wire q_ready_i;  // the head is taken
  output wire [31:0] q_time_o;  // TIME
  output wire q_derr_o;  // DERR
  output wire [SUB_IDX_W-1:0] q_sub_o;  // SUB (0 with DERR)
  output wire [ADDR_W-1:0] q_addr_o;  // ADDR
  output wire [HK_LEN_W-1:0] q_len_o;  // LEN (0 with DERR)
  output wire [HK_SIZE_W-1:0] q_size_o;  // SIZE (0 with DERR)
  output wire [HK_BURST_W-1:0] q_burst_o;  // BURST (0 with DERR)
  output wire [MGR_ID_W-1:0] q_id_o;  // manager ID
  // Status
  output wire drop_o;  // an admitted event found the queue full
  output wire busy_o;  // an admitted event is in this source

  // ---------------------------------------------------------------------------------------
  // Stage 1: capture. The valid is control state; the fields load with an event.
  // ---------------------------------------------------------------------------------------
  wire tsq_evt = req_valid_i || derr_valid_i;
  reg tsq_valid_s1_q;
  reg [E_W-1:0] tsq_entry_s1_d;
  reg [E_W-1:0] tsq_entry_s1_q;

  always @(*) begin : p_capture
    tsq_entry_s1_d = {E_W{1'b0}};
    tsq_entry_s1_d[E_TIME_LSB+:32] = time_i;
    tsq_entry_s1_d[E_DERR_BIT] = derr_valid_i;
    if (derr_valid_i) begin
      tsq_entry_s1_d[E_ADDR_LSB+:ADDR_W] = derr_addr_i;
      tsq_entry_s1_d[E_ID_LSB+:MGR_ID_W] = derr_id_i;
    end else begin
      tsq_entry_s1_d[E_SUB_LSB+:SUB_IDX_W] = req_sub_i;
      tsq_entry_s1_d[E_ADDR_LSB+:ADDR_W] = req_addr_i;
      tsq_entry_s1_d[E_LEN_LSB+:HK_LEN_W] = req_len_i;
      tsq_entry_s1_d[E_SIZE_LSB+:HK_SIZE_W] = req_size_i;
      tsq_entry_s1_d[E_BURST_LSB+:HK_BURST_W] = req_burst_i;
      tsq_entry_s1_d[E_ID_LSB+:MGR_ID_W] = req_id_i;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tsq_valid_s1_q <= 1'b0;
    end else begin
      tsq_valid_s1_q <= tsq_evt && active_i;
    end
  end

  always @(posedge clk_i) begin
    if (tsq_evt) begin
      tsq_entry_s1_q <= tsq_entry_s1_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: filter.
  // ---------------------------------------------------------------------------------------
  wire                 tsq_derr_s1 = tsq_entry_s1_q[E_DERR_BIT];
  wire [SUB_IDX_W-1:0] tsq_sub_s1 = tsq_entry_s1_q[E_SUB_LSB+:SUB_IDX_W];
  wire [   ADDR_W-1:0] tsq_addr_s1 = tsq_entry_s1_q[E_ADDR_LSB+:ADDR_W];
  wire [ MGR_ID_W-1:0] tsq_id_s1 = tsq_entry_s1_q[E_ID_LSB+:MGR_ID_W];
  reg                  tsq_sub_hit_s1;

  // Subordinate mask bit of the decoded subordinate (an index past NUM_SUB selects none).
  always @(*) begin : p_sub_hit
    integer s;
    tsq_sub_hit_s1 = 1'b0;
    for (s = 0; s < NUM_SUB; s = s + 1) begin
      if (tsq_sub_s1 == s[SUB_IDX_W-1:0]) begin
        tsq_sub_hit_s1 = cfg_sub_mask_i[s];
      end
    end
  end

  wire tsq_id_ok_s1 = ((tsq_id_s1 ^ cfg_id_match_i) & cfg_id_mask_i) == {MGR_ID_W{1'b0}};
  wire tsq_sub_ok_s1 = tsq_derr_s1 ? cfg_derr_en_i : tsq_sub_hit_s1;
  // The window compares the address zero-extended to the 40 bits of the bounds.
  reg [HK_TRC_ADDR_W-1:0] tsq_addr40_s1;
  always @(*) begin : p_addr40
    tsq_addr40_s1 = {HK_TRC_ADDR_W{1'b0}};
    tsq_addr40_s1[ADDR_W-1:0] = tsq_addr_s1;
  end
  wire tsq_addr_ok_s1 = !cfg_addr_en_i ||
      ((tsq_addr40_s1 >= cfg_addr_lo_i) && (tsq_addr40_s1 <= cfg_addr_hi_i));
  wire tsq_pass_s1 = cfg_cls_en_i && cfg_dir_en_i && cfg_mgr_en_i && tsq_id_ok_s1 &&
      tsq_sub_ok_s1 && tsq_addr_ok_s1;

  reg tsq_valid_s2_q;
  reg [E_W-1:0] tsq_entry_s2_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tsq_valid_s2_q <= 1'b0;
    end else begin
      tsq_valid_s2_q <= tsq_valid_s1_q && tsq_pass_s1;
    end
  end

  always @(posedge clk_i) begin
    if (tsq_valid_s1_q) begin
      tsq_entry_s2_q <= tsq_entry_s1_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Source queue. The push never waits: an event that finds the queue full is dropped.
  // ---------------------------------------------------------------------------------------
  wire tsq_q_in_ready;
  wire [E_W-1:0] tsq_q_entry;
  (* unused *)
  wire [CNT_W-1:0] tsq_q_count_unused;  // fill level, not needed

  hk_fifo_sync #(
      .W    (E_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tsq_valid_s2_q),
      .in_ready_o (tsq_q_in_ready),
      .in_data_i  (tsq_entry_s2_q),
      .out_valid_o(q_valid_o),
      .out_ready_i(q_ready_i),
      .out_data_o (tsq_q_entry),
      .count_o    (tsq_q_count_unused)
  );

  assign drop_o    = tsq_valid_s2_q && !tsq_q_in_ready;
  assign busy_o    = tsq_valid_s1_q || tsq_valid_s2_q || q_valid_o;

  assign q_time_o  = tsq_q_entry[E_TIME_LSB+:32];
  assign q_derr_o  = tsq_q_entry[E_DERR_BIT];
  assign q_sub_o   = tsq_q_entry[E_SUB_LSB+:SUB_IDX_W];
  assign q_addr_o  = tsq_q_entry[E_ADDR_LSB+:ADDR_W];
  assign q_len_o   = tsq_q_entry[E_LEN_LSB+:HK_LEN_W];
  assign q_size_o  = tsq_q_entry[E_SIZE_LSB+:HK_SIZE_W];
  assign q_burst_o = tsq_q_entry[E_BURST_LSB+:HK_BURST_W];
  assign q_id_o    = tsq_q_entry[E_ID_LSB+:MGR_ID_W];

endmodule

`default_nettype wire
