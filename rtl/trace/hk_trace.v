// hk_trace: filtered transaction trace into a ring in the trace RAM (trace unit page).
// Function: per manager an hk_trace_mgr (request, decode-error and response events: filter in
// the observation cycle, source queues, round-robin pick of compact records); a round-robin
// merge over the managers (hk_rr_arb), which adds the manager index, into the ring writer;
// hk_trace_ring (packet format with the full TIME, marker packets, write pointer, wrap
// and stop modes, the one-port trace RAM, lost-packet counters); hk_trace_regs (register
// block on the register bus, ACTIVE, triggers, interrupt pulse).
// Latency: an event that does not wait is in the RAM 3 cycles after its observation cycle
// (LAT_DELAY more for a response). Throughput: one ring entry per cycle.
// Handshakes: the request and response inputs are the observed channels' valid and ready (and
// RLAST), the handshake is formed in hk_trace_mgr; the decode-error and latency inputs are
// one-cycle qualifiers. The unit drives no ready towards the fabric and never stalls it.
// Register bus: rb_req_i pulse, rb_ack_o two cycles later (four for TRACE_DATA0). irq_o:
// one-cycle pulse for IRQ_STATUS bit HK_IRQ_TRACE.
// Parameters: NUM_MGR 1..8, NUM_SUB 1..8, SUB_IDX_W 1..3, ADDR_W 1..40, MGR_ID_W 1..8, ENTRIES
// a power of two 4..65536, ENTRY_W 128, SRC_DEPTH 1..8, LAT_DELAY 0..3; checked here.
// Vectors index manager m as vec[m*W +: W].
`default_nettype none

module hk_trace #(
    parameter integer NUM_MGR   = 2,
    parameter integer NUM_SUB   = 3,
    parameter integer SUB_IDX_W = 2,
    parameter integer ADDR_W    = 32,
    parameter integer MGR_ID_W  = 4,
    parameter integer ENTRIES   = 256,
    parameter integer ENTRY_W   = 128,
    parameter integer SRC_DEPTH = 2,
    parameter integer LAT_DELAY = 0
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Time base
    time_i,
    // Requests issued to the request crossbar
    req_aw_valid_i,
    req_aw_ready_i,
    req_aw_sub_i,
    req_aw_addr_i,
    req_aw_len_i,
    req_aw_size_i,
    req_aw_burst_i,
    req_aw_id_i,
    req_ar_valid_i,
    req_ar_ready_i,
    req_ar_sub_i,
    req_ar_addr_i,
    req_ar_len_i,
    req_ar_size_i,
    req_ar_burst_i,
    req_ar_id_i,
    // Decode-error requests
    derr_aw_valid_i,
    derr_aw_addr_i,
    derr_aw_id_i,
    derr_ar_valid_i,
    derr_ar_addr_i,
    derr_ar_id_i,
    // Responses at the manager nodes' fabric-side AXI
    rsp_b_valid_i,
    rsp_b_ready_i,
    rsp_b_id_i,
    rsp_b_resp_i,
    rsp_r_valid_i,
    rsp_r_ready_i,
    rsp_r_last_i,
    rsp_r_id_i,
    rsp_r_resp_i,
    // Latency unit
    lat_wr_valid_i,
    lat_wr_cycles_i,
    lat_rd_valid_i,
    lat_rd_cycles_i,
    // Triggers
    trig_fault_i,
    trig_perf_i,
    // Register bus
    rb_req_i,
    rb_write_i,
    rb_addr_i,
    rb_wdata_i,
    rb_strb_i,
    rb_prot_i,
    rb_ack_o,
    rb_rdata_o,
    rb_err_o,
    // Interrupt event
    irq_o
);

  `include "hk_axi_defs.vh"
  `include "hk_trace.vh"

  localparam integer NM = NUM_MGR;
  localparam integer LAT_W = 16;
  localparam integer PTR_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam integer MIDX_W = (NM > 1) ? $clog2(NM) : 1;
  localparam integer NDROP = HK_TRC_SRCS * NM;

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Time base
  input wire [31:0] time_i;  // top_time
  // Requests issued to the request crossbar (valid and ready of the observed channel)
  input wire [NM-1:0] req_aw_valid_i;  // AWVALID at the crossbar input
  input wire [NM-1:0] req_aw_ready_i;  // AWREADY at the crossbar input
  input wire [NM*SUB_IDX_W-1:0] req_aw_sub_i;  // decoded subordinate
  input wire [NM*ADDR_W-1:0] req_aw_addr_i;  // AWADDR
  input wire [NM*HK_LEN_W-1:0] req_aw_len_i;  // AWLEN
  input wire [NM*HK_SIZE_W-1:0] req_aw_size_i;  // AWSIZE
  input wire [NM*HK_BURST_W-1:0] req_aw_burst_i;  // AWBURST
  input wire [NM*MGR_ID_W-1:0] req_aw_id_i;  // manager ID
  input wire [NM-1:0] req_ar_valid_i;  // ARVALID at the crossbar input
  input wire [NM-1:0] req_ar_ready_i;  // ARREADY at the crossbar input
  input wire [NM*SUB_IDX_W-1:0] req_ar_sub_i;  // decoded subordinate
  input wire [NM*ADDR_W-1:0] req_ar_addr_i;  // ARADDR
  input wire [NM*HK_LEN_W-1:0] req_ar_len_i;  // ARLEN
  input wire [NM*HK_SIZE_W-1:0] req_ar_size_i;  // ARSIZE
  input wire [NM*HK_BURST_W-1:0] req_ar_burst_i;  // ARBURST
  input wire [NM*MGR_ID_W-1:0] req_ar_id_i;  // manager ID
  // Decode-error requests
  input wire [NM-1:0] derr_aw_valid_i;  // the error responder takes an AW
  input wire [NM*ADDR_W-1:0] derr_aw_addr_i;  // AWADDR
  input wire [NM*MGR_ID_W-1:0] derr_aw_id_i;  // manager ID
  input wire [NM-1:0] derr_ar_valid_i;  // the error responder takes an AR
  input wire [NM*ADDR_W-1:0] derr_ar_addr_i;  // ARADDR
  input wire [NM*MGR_ID_W-1:0] derr_ar_id_i;  // manager ID
  // Responses at the manager nodes' fabric-side AXI (valid, ready, RLAST of the channel)
  input wire [NM-1:0] rsp_b_valid_i;  // BVALID
  input wire [NM-1:0] rsp_b_ready_i;  // BREADY
  input wire [NM*MGR_ID_W-1:0] rsp_b_id_i;  // BID
  input wire [NM*HK_RESP_W-1:0] rsp_b_resp_i;  // BRESP
  input wire [NM-1:0] rsp_r_valid_i;  // RVALID
  input wire [NM-1:0] rsp_r_ready_i;  // RREADY
  input wire [NM-1:0] rsp_r_last_i;  // RLAST
  input wire [NM*MGR_ID_W-1:0] rsp_r_id_i;  // RID
  input wire [NM*HK_RESP_W-1:0] rsp_r_resp_i;  // RRESP of the last beat
  // Latency unit (LAT_DELAY cycles after the response handshake)
  input wire [NM-1:0] lat_wr_valid_i;  // write latency pulse
  input wire [NM*LAT_W-1:0] lat_wr_cycles_i;  // write latency
  input wire [NM-1:0] lat_rd_valid_i;  // read latency pulse
  input wire [NM*LAT_W-1:0] lat_rd_cycles_i;  // read latency
  // Triggers (one-cycle pulses)
  input wire trig_fault_i;  // a fault was logged
  input wire trig_perf_i;  // a performance counter crossed its threshold
  // Register bus
  input wire rb_req_i;  // one-cycle request
  input wire rb_write_i;  // 1 = write
  input wire [15:0] rb_addr_i;  // byte address
  input wire [31:0] rb_wdata_i;  // write data
  input wire [3:0] rb_strb_i;  // byte strobes
  input wire [2:0] rb_prot_i;  // PPROT (not checked)
  output wire rb_ack_o;  // acknowledge
  output wire [31:0] rb_rdata_o;  // read data
  output wire rb_err_o;  // PSLVERR
  // Interrupt event
  output wire irq_o;  // HK_IRQ_TRACE pulse

  // ---------------------------------------------------------------------------------------
  // Parameter checks (the packet fields bound the widths).
  // ---------------------------------------------------------------------------------------
  generate
    if (NUM_MGR < 1 || NUM_MGR > 8) begin : g_err_mgr
      initial begin
        $display("ERROR: hk_trace: NUM_MGR = %0d outside 1..8 (3-bit MGR field)", NUM_MGR);
        $finish;
      end
    end
    if (NUM_SUB < 1 || NUM_SUB > 8 || SUB_IDX_W < 1 || SUB_IDX_W > HK_TRC_SUB_W) begin : g_err_sub
      initial begin
        $display("ERROR: hk_trace: NUM_SUB = %0d / SUB_IDX_W = %0d outside 1..8 / 1..3", NUM_SUB,
                 SUB_IDX_W);
        $finish;
      end
    end
    if (ADDR_W < 1 || ADDR_W > HK_TRC_ADDR_W) begin : g_err_addr
      initial begin
        $display("ERROR: hk_trace: ADDR_W = %0d outside 1..40 (40-bit ADDR field)", ADDR_W);
        $finish;
      end
    end
    if (MGR_ID_W < 1 || MGR_ID_W > HK_TRC_ID_W) begin : g_err_id
      initial begin
        $display("ERROR: hk_trace: MGR_ID_W = %0d outside 1..8 (8-bit ID field)", MGR_ID_W);
        $finish;
      end
    end
    if (ENTRIES < 4 || ENTRIES > 65536 || (ENTRIES & (ENTRIES - 1)) != 0) begin : g_err_entries
      initial begin
        $display("ERROR: hk_trace: ENTRIES = %0d is not a power of two in 4..65536", ENTRIES);
        $finish;
      end
    end
    if (ENTRY_W != HK_TRC_PKT_W) begin : g_err_entry_w
      initial begin
        $display("ERROR: hk_trace: ENTRY_W = %0d, the packet format needs 128", ENTRY_W);
        $finish;
      end
    end
    if (SRC_DEPTH < 1 || SRC_DEPTH > 8) begin : g_err_depth
      initial begin
        $display("ERROR: hk_trace: SRC_DEPTH = %0d outside 1..8", SRC_DEPTH);
        $finish;
      end
    end
    if (LAT_DELAY < 0 || LAT_DELAY > 3) begin : g_err_lat
      initial begin
        $display("ERROR: hk_trace: LAT_DELAY = %0d outside 0..3", LAT_DELAY);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Control and filter configuration from the register block
  // ---------------------------------------------------------------------------------------
  wire                       trc_active;
  wire                       trc_mode_stop;
  wire                       trc_clear;
  wire [    HK_TRC_FC_W-1:0] trc_fctrl;
  wire [             NM-1:0] trc_mgr_mask;
  wire [        NUM_SUB-1:0] trc_sub_mask;
  wire                       trc_derr_en;
  wire [       MGR_ID_W-1:0] trc_id_match;
  wire [       MGR_ID_W-1:0] trc_id_mask;
  wire [  HK_TRC_ADDR_W-1:0] trc_addr_lo;
  wire [  HK_TRC_ADDR_W-1:0] trc_addr_hi;

  // ---------------------------------------------------------------------------------------
  // Per-manager sources
  // ---------------------------------------------------------------------------------------
  wire [             NM-1:0] trc_mgr_valid;
  wire [             NM-1:0] trc_mgr_ready;
  wire [NM*HK_TRC_REC_W-1:0] trc_mgr_rec;
  wire [          NDROP-1:0] trc_drop;
  wire [             NM-1:0] trc_mgr_busy;

  genvar gm;
  generate
    for (gm = 0; gm < NM; gm = gm + 1) begin : g_mgr
      hk_trace_mgr #(
          .NUM_SUB  (NUM_SUB),
          .SUB_IDX_W(SUB_IDX_W),
          .ADDR_W   (ADDR_W),
          .MGR_ID_W (MGR_ID_W),
          .SRC_DEPTH(SRC_DEPTH),
          .LAT_DELAY(LAT_DELAY)
      ) u_mgr (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .time_lo_i      (time_i[HK_TRC_TLO_W-1:0]),
          .active_i       (trc_active),
          .cfg_fctrl_i    (trc_fctrl),
          .cfg_mgr_en_i   (trc_mgr_mask[gm]),
          .cfg_sub_mask_i (trc_sub_mask),
          .cfg_derr_en_i  (trc_derr_en),
          .cfg_id_match_i (trc_id_match),
          .cfg_id_mask_i  (trc_id_mask),
          .cfg_addr_lo_i  (trc_addr_lo),
          .cfg_addr_hi_i  (trc_addr_hi),
          .req_aw_valid_i (req_aw_valid_i[gm]),
          .req_aw_ready_i (req_aw_ready_i[gm]),
          .req_aw_sub_i   (req_aw_sub_i[gm*SUB_IDX_W+:SUB_IDX_W]),
          .req_aw_addr_i  (req_aw_addr_i[gm*ADDR_W+:ADDR_W]),
          .req_aw_len_i   (req_aw_len_i[gm*HK_LEN_W+:HK_LEN_W]),
          .req_aw_size_i  (req_aw_size_i[gm*HK_SIZE_W+:HK_SIZE_W]),
          .req_aw_burst_i (req_aw_burst_i[gm*HK_BURST_W+:HK_BURST_W]),
          .req_aw_id_i    (req_aw_id_i[gm*MGR_ID_W+:MGR_ID_W]),
          .req_ar_valid_i (req_ar_valid_i[gm]),
          .req_ar_ready_i (req_ar_ready_i[gm]),
          .req_ar_sub_i   (req_ar_sub_i[gm*SUB_IDX_W+:SUB_IDX_W]),
          .req_ar_addr_i  (req_ar_addr_i[gm*ADDR_W+:ADDR_W]),
          .req_ar_len_i   (req_ar_len_i[gm*HK_LEN_W+:HK_LEN_W]),
          .req_ar_size_i  (req_ar_size_i[gm*HK_SIZE_W+:HK_SIZE_W]),
          .req_ar_burst_i (req_ar_burst_i[gm*HK_BURST_W+:HK_BURST_W]),
          .req_ar_id_i    (req_ar_id_i[gm*MGR_ID_W+:MGR_ID_W]),
          .derr_aw_valid_i(derr_aw_valid_i[gm]),
          .derr_aw_addr_i (derr_aw_addr_i[gm*ADDR_W+:ADDR_W]),
          .derr_aw_id_i   (derr_aw_id_i[gm*MGR_ID_W+:MGR_ID_W]),
          .derr_ar_valid_i(derr_ar_valid_i[gm]),
          .derr_ar_addr_i (derr_ar_addr_i[gm*ADDR_W+:ADDR_W]),
          .derr_ar_id_i   (derr_ar_id_i[gm*MGR_ID_W+:MGR_ID_W]),
          .rsp_b_valid_i  (rsp_b_valid_i[gm]),
          .rsp_b_ready_i  (rsp_b_ready_i[gm]),
          .rsp_b_id_i     (rsp_b_id_i[gm*MGR_ID_W+:MGR_ID_W]),
          .rsp_b_resp_i   (rsp_b_resp_i[gm*HK_RESP_W+:HK_RESP_W]),
          .rsp_r_valid_i  (rsp_r_valid_i[gm]),
          .rsp_r_ready_i  (rsp_r_ready_i[gm]),
          .rsp_r_last_i   (rsp_r_last_i[gm]),
          .rsp_r_id_i     (rsp_r_id_i[gm*MGR_ID_W+:MGR_ID_W]),
          .rsp_r_resp_i   (rsp_r_resp_i[gm*HK_RESP_W+:HK_RESP_W]),
          .lat_wr_valid_i (lat_wr_valid_i[gm]),
          .lat_wr_cycles_i(lat_wr_cycles_i[gm*LAT_W+:LAT_W]),
          .lat_rd_valid_i (lat_rd_valid_i[gm]),
          .lat_rd_cycles_i(lat_rd_cycles_i[gm*LAT_W+:LAT_W]),
          .rec_valid_o    (trc_mgr_valid[gm]),
          .rec_ready_i    (trc_mgr_ready[gm]),
          .rec_o          (trc_mgr_rec[gm*HK_TRC_REC_W+:HK_TRC_REC_W]),
          .drop_o         (trc_drop[gm*HK_TRC_SRCS+:HK_TRC_SRCS]),
          .busy_o         (trc_mgr_busy[gm])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Merge over the managers towards the ring writer; the merge adds the manager index to the
  // record.
  // ---------------------------------------------------------------------------------------
  wire [           NM-1:0] trc_gnt;
  (* unused *)
  wire [       MIDX_W-1:0] trc_gnt_idx_unused;  // the one-hot grant selects the record
  wire                     trc_gnt_valid;
  wire                     trc_wr_slice_ready;  // the writer takes the record
  reg  [HK_TRC_RECM_W-1:0] trc_sel;
  wire                     trc_ring_valid;
  wire                     trc_ring_ready;
  wire [HK_TRC_RECM_W-1:0] trc_ring_rec;

  hk_rr_arb #(
      .N    (NM),
      .IDX_W(MIDX_W)
  ) u_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (trc_mgr_valid),
      .gnt_o      (trc_gnt),
      .gnt_idx_o  (trc_gnt_idx_unused),
      .gnt_valid_o(trc_gnt_valid),
      .ack_i      (trc_gnt_valid && trc_wr_slice_ready)
  );

  assign trc_mgr_ready = trc_gnt & {NM{trc_wr_slice_ready}};

  // AND-OR multiplexer on the one-hot grant.
  always @(*) begin : p_merge_sel
    integer m;
    reg [HK_TRC_RECM_W-1:0] rec;
    trc_sel = {HK_TRC_RECM_W{1'b0}};
    for (m = 0; m < NM; m = m + 1) begin
      rec = {HK_TRC_RECM_W{1'b0}};
      rec[0+:HK_TRC_REC_W] = trc_mgr_rec[m*HK_TRC_REC_W+:HK_TRC_REC_W];
      rec[HK_TRC_REC_MGR_LSB+:HK_TRC_MGR_W] = m[HK_TRC_MGR_W-1:0];
      trc_sel = trc_sel | (rec & {HK_TRC_RECM_W{trc_gnt[m]}});
    end
  end

  // The ring writer takes the offered record directly: the queue heads are registers and both
  // arbiters hold an untaken grant, so valid and record stay stable until taken.
  assign trc_ring_valid     = trc_gnt_valid;
  assign trc_ring_rec       = trc_sel;
  assign trc_wr_slice_ready = trc_ring_ready;


  // ---------------------------------------------------------------------------------------
  // Ring writer and RAM
  // ---------------------------------------------------------------------------------------
  wire                    trc_rd_req;
  wire [       PTR_W-1:0] trc_rd_addr;
  wire                    trc_rd_valid;
  wire [HK_TRC_PKT_W-1:0] trc_rd_data;
  wire [       PTR_W-1:0] trc_wr_ptr;
  wire                    trc_wrapped;
  wire                    trc_fill;
  wire [            31:0] trc_lost;
  wire                    trc_ring_busy;

  hk_trace_ring #(
      .ENTRIES(ENTRIES),
      .PTR_W  (PTR_W),
      .NDROP  (NDROP)
  ) u_ring (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .time_i     (time_i),
      .mode_stop_i(trc_mode_stop),
      .clear_i    (trc_clear),
      .in_valid_i (trc_ring_valid),
      .in_ready_o (trc_ring_ready),
      .in_data_i  (trc_ring_rec),
      .drop_i     (trc_drop),
      .rd_req_i   (trc_rd_req),
      .rd_addr_i  (trc_rd_addr),
      .rd_valid_o (trc_rd_valid),
      .rd_data_o  (trc_rd_data),
      .wr_ptr_o   (trc_wr_ptr),
      .wrapped_o  (trc_wrapped),
      .fill_o     (trc_fill),
      .lost_o     (trc_lost),
      .busy_o     (trc_ring_busy)
  );

  // BUSY, registered: every admitted packet is visible in some stage's valid in every cycle
  // from the cycle after its observation until it is written or counted, so this OR shows it
  // from the second cycle after its observation on; hk_trace_regs covers the first with
  // ACTIVE of the previous cycle (a packet is admitted only while ACTIVE is 1).
  reg trc_busy_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trc_busy_q <= 1'b0;
    end else begin
      trc_busy_q <= (|trc_mgr_busy) || trc_ring_busy;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------------------
  hk_trace_regs #(
      .NUM_MGR (NM),
      .NUM_SUB (NUM_SUB),
      .ADDR_W  (ADDR_W),
      .MGR_ID_W(MGR_ID_W),
      .ENTRIES (ENTRIES),
      .PTR_W   (PTR_W)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rb_req_i    (rb_req_i),
      .rb_write_i  (rb_write_i),
      .rb_addr_i   (rb_addr_i),
      .rb_wdata_i  (rb_wdata_i),
      .rb_strb_i   (rb_strb_i),
      .rb_prot_i   (rb_prot_i),
      .rb_ack_o    (rb_ack_o),
      .rb_rdata_o  (rb_rdata_o),
      .rb_err_o    (rb_err_o),
      .trig_fault_i(trig_fault_i),
      .trig_perf_i (trig_perf_i),
      .busy_i      (trc_busy_q),
      .wr_ptr_i    (trc_wr_ptr),
      .wrapped_i   (trc_wrapped),
      .fill_i      (trc_fill),
      .lost_i      (trc_lost),
      .rd_req_o    (trc_rd_req),
      .rd_addr_o   (trc_rd_addr),
      .rd_valid_i  (trc_rd_valid),
      .rd_data_i   (trc_rd_data),
      .active_o    (trc_active),
      .mode_stop_o (trc_mode_stop),
      .clear_o     (trc_clear),
      .fctrl_o     (trc_fctrl),
      .mgr_mask_o  (trc_mgr_mask),
      .sub_mask_o  (trc_sub_mask),
      .derr_en_o   (trc_derr_en),
      .id_match_o  (trc_id_match),
      .id_mask_o   (trc_id_mask),
      .addr_lo_o   (trc_addr_lo),
      .addr_hi_o   (trc_addr_hi),
      .irq_o       (irq_o)
  );

endmodule

`default_nettype wire
