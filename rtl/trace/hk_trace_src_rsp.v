// hk_trace_src_rsp: one response event source of the trace (the B or the RLAST handshake of
// one manager at its node's fabric-side AXI).
// Function: delays the response event (with ACTIVE, ID, response and the low HK_TRC_TLO_W bits
// of the time of its cycle) by LAT_DELAY cycles; there the trace filter (class, direction,
// manager, ID match, errors only) decides on it, and an admitted event is written with the
// latency unit's pulse of that cycle (LAT_VALID, LATENCY; 0 without a pulse) into the source
// queue of DEPTH entries; an admitted event that finds the queue full is dropped and reported
// on drop_o. The queue head is given as a record.
// Latency: LAT_DELAY delay registers, queue: the head is valid LAT_DELAY + 1 cycles after the
// event at the earliest.
// Handshakes: the event and latency inputs are one-cycle qualifiers (no ready); the queue head
// is a valid/ready stream (q_valid_o, q_ready_i).
// drop_o: one-cycle pulse. busy_o: an event is in the delay line or an admitted one in the
// queue.
// Parameters: SRC (HK_TRC_SRC_WR_RSP or _RD_RSP), MGR_ID_W 1..8, DEPTH >= 1, LAT_DELAY 0..3
// (checked by hk_trace).
`default_nettype none

module hk_trace_src_rsp #(
    parameter integer SRC       = 2,
    parameter integer MGR_ID_W  = 4,
    parameter integer DEPTH     = 2,
    parameter integer LAT_DELAY = 0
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
    cfg_id_match_i,
    cfg_id_mask_i,
    cfg_err_only_i,
    // Response handshake
    rsp_valid_i,
    rsp_id_i,
    rsp_resp_i,
    // Latency of the completed transaction
    lat_valid_i,
    lat_cycles_i,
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

  localparam integer LAT_W = 16;
  // Delay-line entry (TLO, ID, response), least significant field first.
  localparam integer D_RESP_LSB = 0;
  localparam integer D_ID_LSB = D_RESP_LSB + HK_RESP_W;
  localparam integer D_TLO_LSB = D_ID_LSB + MGR_ID_W;
  localparam integer D_W = D_TLO_LSB + HK_TRC_TLO_W;
  // Queue entry: the delay-line entry and the latency.
  localparam integer E_LAT_LSB = D_W;
  localparam integer E_LATV_BIT = E_LAT_LSB + LAT_W;
  localparam integer E_W = E_LATV_BIT + 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  // Error responses: SLVERR and DECERR have RESP[1] set.
  localparam integer RESP_ERR_BIT = 1;
  localparam [HK_TRC_REC_SRC_W-1:0] SRC_FIELD = SRC[HK_TRC_REC_SRC_W-1:0];

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Time base and trace state
  input wire [HK_TRC_TLO_W-1:0] time_lo_i;  // top_time, low bits (TLO)
  input wire active_i;  // the trace admits events in this cycle
  // Filter configuration
  input wire cfg_cls_en_i;  // FILT_CTRL.RSP_EN
  input wire cfg_dir_en_i;  // FILT_CTRL.WR_EN or RD_EN, for this source's direction
  input wire cfg_mgr_en_i;  // FILT_MGR bit of this manager
  input wire [MGR_ID_W-1:0] cfg_id_match_i;  // FILT_ID.ID_MATCH
  input wire [MGR_ID_W-1:0] cfg_id_mask_i;  // FILT_ID.ID_MASK
  input wire cfg_err_only_i;  // FILT_CTRL.ERR_ONLY
  // Response handshake
  input wire rsp_valid_i;  // B handshake, or R handshake with RLAST
  input wire [MGR_ID_W-1:0] rsp_id_i;  // BID / RID (manager ID)
  input wire [HK_RESP_W-1:0] rsp_resp_i;  // BRESP / RRESP of the last beat
  // Latency of the completed transaction, LAT_DELAY cycles after the handshake
  input wire lat_valid_i;  // latency pulse
  input wire [LAT_W-1:0] lat_cycles_i;  // latency in fabric cycles (saturating)
  // Source queue head
  output wire q_valid_o;  // a record is queued
  input wire q_ready_i;  // the head is taken
  output reg [HK_TRC_REC_W-1:0] q_rec_o;  // the head as a record
  // Status
  output wire drop_o;  // an admitted event found the queue full
  output wire busy_o;  // an admitted event is in this source

  // ---------------------------------------------------------------------------------------
  // Delay line: aligns the response with the latency unit's pulse for it. Stage 0 is the
  // live handshake; stage k is registered k times.
  // ---------------------------------------------------------------------------------------
  localparam integer DLY_N = (LAT_DELAY > 0) ? LAT_DELAY : 1;
  wire [          LAT_DELAY:0] tsp_dly_valid;
  wire [(LAT_DELAY+1)*D_W-1:0] tsp_dly_entry;
  wire                         tsp_dly_busy;

  assign tsp_dly_valid[0] = rsp_valid_i && active_i;
  assign tsp_dly_entry[D_RESP_LSB+:HK_RESP_W] = rsp_resp_i;
  assign tsp_dly_entry[D_ID_LSB+:MGR_ID_W] = rsp_id_i;
  assign tsp_dly_entry[D_TLO_LSB+:HK_TRC_TLO_W] = time_lo_i;

  genvar gk;
  generate
    if (LAT_DELAY > 0) begin : g_dly
      reg [DLY_N-1:0] tsp_dly_valid_q;
      reg [  D_W-1:0] tsp_dly_entry_q [0:DLY_N-1];
      for (gk = 0; gk < LAT_DELAY; gk = gk + 1) begin : g_stage
        always @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            tsp_dly_valid_q[gk] <= 1'b0;
          end else begin
            tsp_dly_valid_q[gk] <= tsp_dly_valid[gk];
          end
        end
        always @(posedge clk_i) begin
          if (tsp_dly_valid[gk]) begin
            tsp_dly_entry_q[gk] <= tsp_dly_entry[gk*D_W+:D_W];
          end
        end
        assign tsp_dly_valid[gk+1] = tsp_dly_valid_q[gk];
        assign tsp_dly_entry[(gk+1)*D_W+:D_W] = tsp_dly_entry_q[gk];
      end
      assign tsp_dly_busy = |tsp_dly_valid_q;
    end else begin : g_nodly
      assign tsp_dly_busy = 1'b0;
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Filter at the end of the delay line and the queue entry with the latency pulse of the
  // same cycle.
  // ---------------------------------------------------------------------------------------
  wire tsp_evt = tsp_dly_valid[LAT_DELAY];
  wire [D_W-1:0] tsp_dly_out = tsp_dly_entry[LAT_DELAY*D_W+:D_W];
  wire [MGR_ID_W-1:0] tsp_id = tsp_dly_out[D_ID_LSB+:MGR_ID_W];
  wire tsp_err = tsp_dly_out[D_RESP_LSB+RESP_ERR_BIT];
  wire tsp_id_ok = ((tsp_id ^ cfg_id_match_i) & cfg_id_mask_i) == {MGR_ID_W{1'b0}};
  wire tsp_pass = cfg_cls_en_i && cfg_dir_en_i && cfg_mgr_en_i && tsp_id_ok &&
      (!cfg_err_only_i || tsp_err);
  wire tsp_push = tsp_evt && tsp_pass;
  reg [E_W-1:0] tsp_entry;

  always @(*) begin : p_entry
    tsp_entry = {E_W{1'b0}};
    tsp_entry[0+:D_W] = tsp_dly_out;
    tsp_entry[E_LATV_BIT] = lat_valid_i;
    if (lat_valid_i) begin
      tsp_entry[E_LAT_LSB+:LAT_W] = lat_cycles_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Source queue. The push never waits: an event that finds the queue full is dropped.
  // ---------------------------------------------------------------------------------------
  wire             tsp_q_in_ready;
  wire [  E_W-1:0] tsp_q_entry;
  (* unused *)
  wire [CNT_W-1:0] tsp_q_count_unused;  // fill level, not needed

  hk_fifo_sync #(
      .W    (E_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tsp_push),
      .in_ready_o (tsp_q_in_ready),
      .in_data_i  (tsp_entry),
      .out_valid_o(q_valid_o),
      .out_ready_i(q_ready_i),
      .out_data_o (tsp_q_entry),
      .count_o    (tsp_q_count_unused)
  );

  assign drop_o = tsp_push && !tsp_q_in_ready;
  assign busy_o = tsp_dly_busy || q_valid_o;

  // The head as a record (fields a response does not have are 0).
  always @(*) begin : p_rec
    q_rec_o = {HK_TRC_REC_W{1'b0}};
    q_rec_o[HK_TRC_REC_SRC_LSB+:HK_TRC_REC_SRC_W] = SRC_FIELD;
    q_rec_o[HK_TRC_REC_TLO_LSB+:HK_TRC_TLO_W] = tsp_q_entry[D_TLO_LSB+:HK_TRC_TLO_W];
    q_rec_o[HK_TRC_REC_ID_LSB+:MGR_ID_W] = tsp_q_entry[D_ID_LSB+:MGR_ID_W];
    q_rec_o[HK_TRC_REC_RESP_LSB+:HK_RESP_W] = tsp_q_entry[D_RESP_LSB+:HK_RESP_W];
    q_rec_o[HK_TRC_REC_LATV_BIT] = tsp_q_entry[E_LATV_BIT];
    q_rec_o[HK_TRC_REC_LAT_LSB+:LAT_W] = tsp_q_entry[E_LAT_LSB+:LAT_W];
  end

endmodule

`default_nettype wire
