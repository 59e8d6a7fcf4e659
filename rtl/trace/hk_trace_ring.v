// hk_trace_ring: ring writer of the trace, with the trace RAM and the lost-packet counters.
// Function: writes one entry per cycle into the one-port RAM (hk_ram_1p, ENTRIES x 128) at the
// write pointer: a software read (rd_req_i) has the port first, then a marker packet (TYPE
// LOST, with the drops since the previous marker) when drops are pending and either no record
// waits or HK_TRC_MARK_GAP packets were written since the last marker, then the packet formed
// from the input record (hk_trace.vh) in the cycle it is taken: TIME from the record's TLO and
// time_i of that cycle (the observation time when the record waited under 2**HK_TRC_TLO_W
// cycles, which the trace unit page shows it always does).
// The write into entry ENTRIES-1 sets WRAPPED; in stop mode it fills the ring (fill_o), and a
// full ring discards its input packets as drops. Drops (drop_i, one bit per source, and the
// discards) are counted by a pipelined population count into the saturating 32-bit counters
// TRACE_LOST and the pending marker count.
// Latency: the RAM request register takes the port decision; the RAM writes or reads at the
// next edge; read data is valid with rd_valid_o two cycles after rd_req_i. A drop reaches the
// counters three cycles after its pulse.
// Handshakes: in_valid_i/in_ready_o valid/ready (in_ready_o is combinational from in_valid_i,
// rd_req_i, the mode and the registers; the input is the merge's held grant on registered
// queue heads, stable until taken); rd_req_i is a one-cycle request
// that is always served. clear_i (one cycle, only while the trace is idle) empties the ring.
// Parameters: ENTRIES a power of two >= 4, PTR_W = clog2(ENTRIES), NDROP 1..40.
`default_nettype none

module hk_trace_ring #(
    parameter integer ENTRIES = 256,
    parameter integer PTR_W   = 8,
    parameter integer NDROP   = 8
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Time base and control
    time_i,
    mode_stop_i,
    clear_i,
    // Packets from the merge
    in_valid_i,
    in_ready_o,
    in_data_i,
    // Drops of the source queues
    drop_i,
    // Software read port
    rd_req_i,
    rd_addr_i,
    rd_valid_o,
    rd_data_o,
    // Status
    wr_ptr_o,
    wrapped_o,
    fill_o,
    lost_o,
    busy_o
);

  `include "hk_trace.vh"

  localparam integer NDROP_ALL = NDROP + 1;  // the sources and the full-ring discard
  localparam integer GRP = 8;  // drops summed per group in the first count stage
  localparam integer NGRP = (NDROP_ALL + GRP - 1) / GRP;
  localparam integer GRP_CNT_W = 4;  // 0 .. 8
  localparam integer SUM_W = 6;  // 0 .. 40
  localparam integer GAP_W = 4;
  localparam [GAP_W-1:0] GAP_FULL = HK_TRC_MARK_GAP[GAP_W-1:0];
  localparam [PTR_W-1:0] PTR_LAST = ENTRIES[PTR_W-1:0] - {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Time base and control
  input wire [31:0] time_i;  // top_time (TIME of a marker)
  input wire mode_stop_i;  // TRACE_CTRL.MODE: 1 = stop when full
  input wire clear_i;  // CLEAR command (one cycle)
  // Packets from the merge
  input wire in_valid_i;  // a packet waits
  output wire in_ready_o;  // the packet is written or discarded this cycle
  input wire [HK_TRC_RECM_W-1:0] in_data_i;  // record with the manager index
  // Drops of the source queues
  input wire [NDROP-1:0] drop_i;  // one-cycle pulses
  // Software read port
  input wire rd_req_i;  // read the entry at rd_addr_i (one cycle)
  input wire [PTR_W-1:0] rd_addr_i;  // entry index
  output wire rd_valid_o;  // rd_data_o holds the entry read
  output wire [HK_TRC_PKT_W-1:0] rd_data_o;  // entry read
  // Status
  output wire [PTR_W-1:0] wr_ptr_o;  // next entry written
  output wire wrapped_o;  // the ring wrapped since the last clear
  output wire fill_o;  // stop mode: this cycle's write fills the ring
  output wire [31:0] lost_o;  // TRACE_LOST
  output wire busy_o;  // a packet waits or a drop is being counted

  // ---------------------------------------------------------------------------------------
  // Port decision: software read, marker, packet; a full ring in stop mode discards.
  // ---------------------------------------------------------------------------------------
  reg [PTR_W-1:0] trg_wr_ptr_q;
  reg trg_wrapped_q;
  reg [31:0] trg_pend_q;  // drops since the last marker
  reg [GAP_W-1:0] trg_gap_q;  // packets since the last marker, saturating at GAP_FULL
  wire trg_can_write = !(mode_stop_i && trg_wrapped_q);
  wire trg_pend_nz = |trg_pend_q;
  wire trg_gap_done = (trg_gap_q == GAP_FULL);
  wire trg_mark_go = !rd_req_i && trg_can_write && trg_pend_nz && (!in_valid_i || trg_gap_done);
  wire trg_pkt_go = !rd_req_i && trg_can_write && !trg_mark_go && in_valid_i;
  wire trg_discard = in_valid_i && !trg_can_write;
  wire trg_wr_go = trg_mark_go || trg_pkt_go;
  wire trg_last = (trg_wr_ptr_q == PTR_LAST);

  assign in_ready_o = trg_pkt_go || trg_discard;
  assign fill_o = trg_wr_go && trg_last && mode_stop_i;

  // Marker packet.
  reg [HK_TRC_PKT_W-1:0] trg_marker;
  reg [HK_TRC_PKT_W-1:0] trg_packet;

  always @(*) begin : p_marker
    trg_marker = {HK_TRC_PKT_W{1'b0}};
    trg_marker[HK_TRC_TIME_LSB+:HK_TRC_TIME_W] = time_i;
    trg_marker[HK_TRC_TYPE_LSB+:HK_TRC_TYPE_W] = HK_TRC_TYPE_LOST;
    trg_marker[HK_TRC_COUNT_LSB+:HK_TRC_COUNT_W] = trg_pend_q;
  end

  // Packet of the input record (trace unit page, "Packet format"). TIME: the record's TLO as
  // the low bits, the high bits of time_i less one when TLO is ahead of time_i's low bits.
  wire [HK_TRC_TLO_W-1:0] trg_tlo = in_data_i[HK_TRC_REC_TLO_LSB+:HK_TRC_TLO_W];
  wire [HK_TRC_REC_SRC_W-1:0] trg_src = in_data_i[HK_TRC_REC_SRC_LSB+:HK_TRC_REC_SRC_W];
  wire trg_rsp = trg_src[1];  // WR_RSP or RD_RSP
  wire trg_borrow = (trg_tlo > time_i[HK_TRC_TLO_W-1:0]);
  wire [31-HK_TRC_TLO_W:0] trg_time_hi = time_i[31:HK_TRC_TLO_W] - {{(31 - HK_TRC_TLO_W) {1'b0}},
      trg_borrow};

  always @(*) begin : p_packet
    trg_packet = {HK_TRC_PKT_W{1'b0}};
    trg_packet[HK_TRC_TIME_LSB+:HK_TRC_TIME_W] = {trg_time_hi, trg_tlo};
    trg_packet[HK_TRC_TYPE_LSB+:HK_TRC_TYPE_W] = {1'b0, trg_src} + 3'd1;
    trg_packet[HK_TRC_MGR_LSB+:HK_TRC_MGR_W] = in_data_i[HK_TRC_REC_MGR_LSB+:HK_TRC_MGR_W];
    trg_packet[HK_TRC_ID_LSB+:HK_TRC_ID_W] = in_data_i[HK_TRC_REC_ID_LSB+:HK_TRC_ID_W];
    if (trg_rsp) begin
      trg_packet[HK_TRC_LATV_BIT] = in_data_i[HK_TRC_REC_LATV_BIT];
      trg_packet[HK_TRC_RESP_LSB+:2] = in_data_i[HK_TRC_REC_RESP_LSB+:2];
      trg_packet[HK_TRC_LAT_LSB+:HK_TRC_LAT_W] = in_data_i[HK_TRC_REC_LAT_LSB+:HK_TRC_LAT_W];
    end else begin
      trg_packet[HK_TRC_DERR_BIT] = in_data_i[HK_TRC_REC_DERR_BIT];
      trg_packet[HK_TRC_SUB_LSB+:HK_TRC_SUB_W] = in_data_i[HK_TRC_REC_SUB_LSB+:HK_TRC_SUB_W];
      trg_packet[HK_TRC_BURST_LSB+:2] = in_data_i[HK_TRC_REC_BURST_LSB+:2];
      trg_packet[HK_TRC_LEN_LSB+:8] = in_data_i[HK_TRC_REC_LEN_LSB+:8];
      trg_packet[HK_TRC_ADDR_LSB+:HK_TRC_ADDR_W] = in_data_i[HK_TRC_REC_ADDR_LSB+:HK_TRC_ADDR_W];
      trg_packet[HK_TRC_SIZE_LSB+:3] = in_data_i[HK_TRC_REC_SIZE_LSB+:3];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write pointer, wrap flag, marker spacing.
  // ---------------------------------------------------------------------------------------
  reg [PTR_W-1:0] trg_wr_ptr_d;
  reg             trg_wrapped_d;
  reg [GAP_W-1:0] trg_gap_d;

  always @(*) begin : p_pointer
    trg_wr_ptr_d  = trg_wr_ptr_q;
    trg_wrapped_d = trg_wrapped_q;
    if (clear_i) begin
      trg_wr_ptr_d  = {PTR_W{1'b0}};
      trg_wrapped_d = 1'b0;
    end else if (trg_wr_go) begin
      trg_wr_ptr_d = trg_wr_ptr_q + PTR_ONE;
      if (trg_last) begin
        trg_wrapped_d = 1'b1;
      end
    end
  end

  always @(*) begin : p_gap
    trg_gap_d = trg_gap_q;
    if (clear_i || trg_mark_go) begin
      trg_gap_d = {GAP_W{1'b0}};
    end else if (trg_pkt_go && !trg_gap_done) begin
      trg_gap_d = trg_gap_q + {{(GAP_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ---------------------------------------------------------------------------------------
  // RAM request register and the RAM. Read data is valid in the cycle after the RAM cycle.
  // ---------------------------------------------------------------------------------------
  reg                    trg_ram_req_q;
  reg                    trg_ram_we_q;
  reg                    trg_rd_valid_q;
  reg [       PTR_W-1:0] trg_ram_addr_q;
  reg [HK_TRC_PKT_W-1:0] trg_ram_wdata_q;

  always @(posedge clk_i) begin
    if (rd_req_i || trg_wr_go) begin
      trg_ram_addr_q <= rd_req_i ? rd_addr_i : trg_wr_ptr_q;
    end
  end

  always @(posedge clk_i) begin
    if (trg_wr_go) begin
      trg_ram_wdata_q <= trg_mark_go ? trg_marker : trg_packet;
    end
  end

  hk_ram_1p #(
      .DEPTH(ENTRIES),
      .W    (HK_TRC_PKT_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (trg_ram_req_q),
      .we_i   (trg_ram_we_q),
      .addr_i (trg_ram_addr_q),
      .wdata_i(trg_ram_wdata_q),
      .rdata_o(rd_data_o)
  );

  assign rd_valid_o = trg_rd_valid_q;

  // ---------------------------------------------------------------------------------------
  // Drop count: register the drop vector, sum groups of 8, sum the groups, add.
  // ---------------------------------------------------------------------------------------
  reg  [NDROP_ALL-1:0] trg_drop_q;
  reg  [ GRP*NGRP-1:0] trg_drop_pad;
  reg  [GRP_CNT_W-1:0] trg_grp_d                                              [0:NGRP-1];
  reg  [GRP_CNT_W-1:0] trg_grp_q                                              [0:NGRP-1];
  reg  [     NGRP-1:0] trg_grp_nz_q;
  reg  [    SUM_W-1:0] trg_sum_d;
  reg  [    SUM_W-1:0] trg_sum_q;
  reg  [         31:0] trg_lost_q;
  reg  [         31:0] trg_lost_d;
  reg  [         31:0] trg_pend_d;
  wire [         32:0] trg_lost_add = {1'b0, trg_lost_q} + {27'd0, trg_sum_q};
  wire [         32:0] trg_pend_add = {1'b0, trg_pend_q} + {27'd0, trg_sum_q};
  wire [         31:0] trg_pend_new = {26'd0, trg_sum_q};

  // Balanced sum of 8 one-bit values.
  function [GRP_CNT_W-1:0] popcount8;
    input [GRP-1:0] b;
    begin
      popcount8 = (({3'd0, b[0]} + {3'd0, b[1]}) + ({3'd0, b[2]} + {3'd0, b[3]})) +
          (({3'd0, b[4]} + {3'd0, b[5]}) + ({3'd0, b[6]} + {3'd0, b[7]}));
    end
  endfunction

  always @(*) begin : p_group
    integer g;
    trg_drop_pad = {(GRP * NGRP) {1'b0}};
    trg_drop_pad[NDROP_ALL-1:0] = trg_drop_q;
    for (g = 0; g < NGRP; g = g + 1) begin
      trg_grp_d[g] = popcount8(trg_drop_pad[g*GRP+:GRP]);
    end
  end

  always @(*) begin : p_sum
    integer g;
    trg_sum_d = {SUM_W{1'b0}};
    for (g = 0; g < NGRP; g = g + 1) begin
      trg_sum_d = trg_sum_d + {{(SUM_W - GRP_CNT_W) {1'b0}}, trg_grp_q[g]};
    end
  end

  // Saturating counters; a marker restarts the pending count with this cycle's drops.
  always @(*) begin : p_lost
    trg_lost_d = trg_lost_add[32] ? 32'hFFFF_FFFF : trg_lost_add[31:0];
    trg_pend_d = trg_pend_add[32] ? 32'hFFFF_FFFF : trg_pend_add[31:0];
    if (trg_mark_go) begin
      trg_pend_d = trg_pend_new;
    end
    if (clear_i) begin
      trg_lost_d = 32'd0;
      trg_pend_d = 32'd0;
    end
  end

  // The group counts are datapath registers (loaded every cycle); their non-zero flags and
  // everything else here are control state.
  always @(posedge clk_i) begin : p_grp_regs
    integer g;
    for (g = 0; g < NGRP; g = g + 1) begin
      trg_grp_q[g] <= trg_grp_d[g];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_grp_nz
    integer g;
    if (!rst_ni) begin
      trg_grp_nz_q <= {NGRP{1'b0}};
    end else begin
      for (g = 0; g < NGRP; g = g + 1) begin
        trg_grp_nz_q[g] <= |trg_grp_d[g];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trg_wr_ptr_q   <= {PTR_W{1'b0}};
      trg_wrapped_q  <= 1'b0;
      trg_gap_q      <= {GAP_W{1'b0}};
      trg_ram_req_q  <= 1'b0;
      trg_ram_we_q   <= 1'b0;
      trg_rd_valid_q <= 1'b0;
      trg_drop_q     <= {NDROP_ALL{1'b0}};
      trg_sum_q      <= {SUM_W{1'b0}};
      trg_lost_q     <= 32'd0;
      trg_pend_q     <= 32'd0;
    end else begin
      trg_wr_ptr_q   <= trg_wr_ptr_d;
      trg_wrapped_q  <= trg_wrapped_d;
      trg_gap_q      <= trg_gap_d;
      trg_ram_req_q  <= rd_req_i || trg_wr_go;
      trg_ram_we_q   <= trg_wr_go && !rd_req_i;
      trg_rd_valid_q <= trg_ram_req_q && !trg_ram_we_q;
      trg_drop_q     <= {trg_discard, drop_i};
      trg_sum_q      <= (|trg_grp_nz_q) ? trg_sum_d : {SUM_W{1'b0}};
      trg_lost_q     <= trg_lost_d;
      trg_pend_q     <= trg_pend_d;
    end
  end

  assign wr_ptr_o = trg_wr_ptr_q;
  assign wrapped_o = trg_wrapped_q;
  assign lost_o = trg_lost_q;
  assign busy_o    = in_valid_i || (|trg_drop_q) || (|trg_grp_nz_q) || (|trg_sum_q) ||
      (trg_ram_req_q && trg_ram_we_q);

endmodule

`default_nettype wire
