// hk_err_sub: decode-error responder of one manager node (an AXI subordinate without memory).
// Writes: each AW enters a 2-entry FIFO. W beats of the head AW are accepted and dropped; the
// handshake of the beat with w_last_i pops the AW and pushes its rid into a 2-entry B FIFO, so B
// comes only after the last beat. w_last_i is the manager node's counted last beat (beat AWLEN),
// not the manager's WLAST, so the drain takes exactly AWLEN+1 beats; an atomic with read data (AWATOP[5]) also pushes {rid, R beats - 1} into a 2-entry
// atomic-read FIFO (AtomicLoad/AtomicSwap AWLEN+1 beats, AtomicCompare (AWLEN+1)/2, at least 1).
// Reads: each AR enters a 2-entry FIFO {len, rid}. The R generator serves one burst at a time
// from the AR FIFO (ID {0, rid}) or the atomic-read FIFO (ID {1, rid}), AR first, and returns
// len+1 beats, RLAST on the last, counted by a beat counter. The manager node forms the
// payloads: DECERR on B and R, R data zero.
// Latency: one cycle from the AW handshake to wready, from the WLAST handshake to bvalid and
// from the AR handshake to rvalid (FIFO registers). W beats and R beats move one per cycle.
// Handshakes: valid/ready streams. aw_ready_o, ar_ready_o: FIFO not full. w_ready_o: an AW is
// held and the B FIFO (and for an atomic the atomic-read FIFO) has room (registered signals
// only). b_valid_o, r_valid_o: FIFO not empty; the R source is held from the first cycle a
// burst is offered to its RLAST handshake, so r_rid_o and r_last_o are stable until taken.
// Ordering: the manager node routes W beats here only after their AW was taken here, and in AW
// order; W beats that arrive before any AW wait (w_ready_o low) while the AW channel stays
// open, so neither order of AW and W can hang. Writes and reads are independent.
// Parameters: RID_W >= 1; DATA_W 32..1024, a power of two (the payload width of the node).
`default_nettype none

module hk_err_sub #(
    parameter integer RID_W  = 2,
    parameter integer DATA_W = 64
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // AW in
    aw_valid_i,
    aw_ready_o,
    aw_rid_i,
    aw_len_i,
    aw_atop_i,
    // W in
    w_valid_i,
    w_ready_o,
    w_last_i,
    // B out
    b_valid_o,
    b_ready_i,
    b_rid_o,
    // AR in
    ar_valid_i,
    ar_ready_o,
    ar_rid_i,
    ar_len_i,
    // R out
    r_valid_o,
    r_ready_i,
    r_rid_o,
    r_last_o
);

  `include "hk_axi_defs.vh"

  // FIFO depths: enough to keep AW/AR accepted while a previous burst drains; error traffic has
  // no throughput target.
  localparam integer AW_DEPTH = 2;
  localparam integer B_DEPTH = 2;
  localparam integer AR_DEPTH = 2;
  localparam integer AW_CNT_W = $clog2(AW_DEPTH + 1);
  localparam integer B_CNT_W = $clog2(B_DEPTH + 1);
  localparam integer AR_CNT_W = $clog2(AR_DEPTH + 1);
  localparam integer ATR_DEPTH = 2;
  localparam integer ATR_CNT_W = $clog2(ATR_DEPTH + 1);
  // AR FIFO and atomic-read FIFO entry {len, rid}.
  localparam integer AR_RID_LSB = 0;
  localparam integer AR_LEN_LSB = AR_RID_LSB + RID_W;
  localparam integer AR_ENTRY_W = AR_LEN_LSB + HK_LEN_W;
  // AW FIFO entry {read len, atomic with read data, rid}.
  localparam integer AW_RID_LSB = 0;
  localparam integer AW_ATR_BIT = AW_RID_LSB + RID_W;
  localparam integer AW_RLEN_LSB = AW_ATR_BIT + 1;
  localparam integer AW_ENTRY_W = AW_RLEN_LSB + HK_LEN_W;
  localparam [HK_LEN_W-1:0] BEAT_ZERO = {HK_LEN_W{1'b0}};
  localparam [HK_LEN_W-1:0] BEAT_ONE = {{(HK_LEN_W - 1) {1'b0}}, 1'b1};

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // AW in: decode-error writes from the write remapper
  input wire aw_valid_i;  // AW valid
  output wire aw_ready_o;  // AW taken
  input wire [RID_W-1:0] aw_rid_i;  // remapped ID
  input wire [HK_LEN_W-1:0] aw_len_i;  // AWLEN
  input wire [HK_ATOP_W-1:0] aw_atop_i;  // AWATOP
  // W in: beats of the decode-error writes, in AW order
  input wire w_valid_i;  // W beat valid
  output wire w_ready_o;  // W beat taken (and dropped)
  input wire w_last_i;  // the burst's counted last beat (the manager node's WLAST)
  // B out: towards the response crossbar
  output wire b_valid_o;  // B valid (response DECERR)
  input wire b_ready_i;  // B taken
  output wire [RID_W-1:0] b_rid_o;  // remapped ID
  // AR in: decode-error reads from the read remapper
  input wire ar_valid_i;  // AR valid
  output wire ar_ready_o;  // AR taken
  input wire [RID_W-1:0] ar_rid_i;  // remapped ID
  input wire [HK_LEN_W-1:0] ar_len_i;  // ARLEN: beats - 1
  // R out: towards the response crossbar
  output wire r_valid_o;  // R beat valid (data zero, response DECERR)
  input wire r_ready_i;  // R beat taken
  output wire [RID_W:0] r_rid_o;  // {write-table bit, remapped ID}
  output wire r_last_o;  // RLAST

  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  generate
    if (RID_W < 1) begin : g_err_rid_w
      initial begin
        $display("ERROR: hk_err_sub: RID_W = %0d must be at least 1", RID_W);
        $finish;
      end
    end
    if ((DATA_W < 32) || (DATA_W > 1024) || ((DATA_W & (DATA_W - 1)) != 0)) begin : g_err_data_w
      initial begin
        $display("ERROR: hk_err_sub: DATA_W = %0d must be a power of two, 32..1024", DATA_W);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Write path: AW FIFO, W drain, B FIFO.
  // ---------------------------------------------------------------------------------------
  wire [AW_ENTRY_W-1:0] esb_aw_entry;
  wire                  esb_aw_head_valid;  // an AW waits for its W beats
  wire [AW_ENTRY_W-1:0] esb_aw_head;
  wire [     RID_W-1:0] esb_aw_head_rid;
  wire                  esb_aw_head_atr;  // the head AW is an atomic with read data
  wire                  esb_aw_rdata;  // the incoming AW is an atomic with read data
  wire [  HK_LEN_W-1:0] esb_aw_rlen;  // its R beats - 1
  wire                  esb_b_room;  // the B FIFO can take a response
  wire                  esb_atr_room;  // the atomic-read FIFO can take an entry
  wire                  esb_w_fire;  // W beat handshake
  wire                  esb_wlast_fire;  // WLAST handshake: the head write is complete
  (* unused *)
  wire [  AW_CNT_W-1:0] esb_aw_count_unused;  // fill level, not needed
  (* unused *)
  wire [   B_CNT_W-1:0] esb_b_count_unused;  // fill level, not needed

  // Atomics with read data: AtomicLoad and AtomicSwap return AWLEN+1 beats, AtomicCompare half
  // its outbound data, (AWLEN+1)/2 beats and at least one: AWLEN >> 1 as a length.
  assign esb_aw_rdata = aw_atop_i[HK_ATOP_W-1];
  assign esb_aw_rlen = (aw_atop_i == HK_ATOP_COMPARE) ? (aw_len_i >> 1) : aw_len_i;
  assign esb_aw_entry[AW_RID_LSB+:RID_W] = aw_rid_i;
  assign esb_aw_entry[AW_ATR_BIT] = esb_aw_rdata;
  assign esb_aw_entry[AW_RLEN_LSB+:HK_LEN_W] = esb_aw_rlen;

  hk_fifo_sync #(
      .W    (AW_ENTRY_W),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_valid_i),
      .in_ready_o (aw_ready_o),
      .in_data_i  (esb_aw_entry),
      .out_valid_o(esb_aw_head_valid),
      .out_ready_i(esb_wlast_fire),
      .out_data_o (esb_aw_head),
      .count_o    (esb_aw_count_unused)
  );

  assign esb_aw_head_rid = esb_aw_head[AW_RID_LSB+:RID_W];
  assign esb_aw_head_atr = esb_aw_head[AW_ATR_BIT];

  // W beats are taken only for a held AW and only while the B FIFO (and, for an atomic with
  // read data, the atomic-read FIFO) could take the response, so a WLAST never completes
  // without its entries. All terms are FIFO registers.
  assign w_ready_o       = esb_aw_head_valid && esb_b_room && (esb_atr_room || !esb_aw_head_atr);
  assign esb_w_fire      = w_valid_i && w_ready_o;
  assign esb_wlast_fire  = esb_w_fire && w_last_i;

  hk_fifo_sync #(
      .W    (RID_W),
      .DEPTH(B_DEPTH)
  ) u_b_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (esb_wlast_fire),
      .in_ready_o (esb_b_room),
      .in_data_i  (esb_aw_head_rid),
      .out_valid_o(b_valid_o),
      .out_ready_i(b_ready_i),
      .out_data_o (b_rid_o),
      .count_o    (esb_b_count_unused)
  );

  // Atomic-read FIFO: written on the WLAST of an atomic with read data.
  wire [AR_ENTRY_W-1:0] esb_atr_entry;
  wire                  esb_atr_head_valid;
  wire [AR_ENTRY_W-1:0] esb_atr_head;
  wire                  esb_atr_pop;
  (* unused *)
  wire [ ATR_CNT_W-1:0] esb_atr_count_unused;  // fill level, not needed

  assign esb_atr_entry[AR_RID_LSB+:RID_W] = esb_aw_head_rid;
  assign esb_atr_entry[AR_LEN_LSB+:HK_LEN_W] = esb_aw_head[AW_RLEN_LSB+:HK_LEN_W];

  hk_fifo_sync #(
      .W    (AR_ENTRY_W),
      .DEPTH(ATR_DEPTH)
  ) u_atr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (esb_wlast_fire && esb_aw_head_atr),
      .in_ready_o (esb_atr_room),
      .in_data_i  (esb_atr_entry),
      .out_valid_o(esb_atr_head_valid),
      .out_ready_i(esb_atr_pop),
      .out_data_o (esb_atr_head),
      .count_o    (esb_atr_count_unused)
  );

  // ---------------------------------------------------------------------------------------
  // Read path: AR FIFO, source select and beat counter.
  // ---------------------------------------------------------------------------------------
  wire [AR_ENTRY_W-1:0] esb_ar_entry;
  wire                  esb_ar_head_valid;
  wire [AR_ENTRY_W-1:0] esb_ar_head;
  wire                  esb_ar_pop;
  wire                  esb_sel_atr;  // the burst on R is an atomic's
  wire [AR_ENTRY_W-1:0] esb_r_head;  // entry of the burst on R
  wire [  HK_LEN_W-1:0] esb_r_head_len;
  wire                  esb_r_fire;  // R beat handshake
  wire                  esb_rlast_fire;  // RLAST handshake: the burst is complete
  reg  [  HK_LEN_W-1:0] esb_beat_d;  // beats of the burst already sent
  reg  [  HK_LEN_W-1:0] esb_beat_q;
  reg                   esb_hold_d;  // a burst is on R: keep its source
  reg                   esb_hold_q;
  reg                   esb_src_atr_q;  // source held while esb_hold_q
  (* unused *)
  wire [  AR_CNT_W-1:0] esb_ar_count_unused;  // fill level, not needed

  assign esb_ar_entry[AR_RID_LSB+:RID_W]    = ar_rid_i;
  assign esb_ar_entry[AR_LEN_LSB+:HK_LEN_W] = ar_len_i;

  hk_fifo_sync #(
      .W    (AR_ENTRY_W),
      .DEPTH(AR_DEPTH)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_valid_i),
      .in_ready_o (ar_ready_o),
      .in_data_i  (esb_ar_entry),
      .out_valid_o(esb_ar_head_valid),
      .out_ready_i(esb_ar_pop),
      .out_data_o (esb_ar_head),
      .count_o    (esb_ar_count_unused)
  );

  // Source: held from the first cycle a burst is offered to its RLAST handshake; otherwise
  // the AR FIFO when it holds a read, else the atomic-read FIFO.
  assign esb_sel_atr = esb_hold_q ? esb_src_atr_q : !esb_ar_head_valid;
  assign esb_r_head = esb_sel_atr ? esb_atr_head : esb_ar_head;
  assign esb_r_head_len = esb_r_head[AR_LEN_LSB+:HK_LEN_W];
  assign r_valid_o = esb_sel_atr ? esb_atr_head_valid : esb_ar_head_valid;
  assign r_rid_o = {esb_sel_atr, esb_r_head[AR_RID_LSB+:RID_W]};
  assign r_last_o = (esb_beat_q == esb_r_head_len);
  assign esb_r_fire = r_valid_o && r_ready_i;
  assign esb_rlast_fire = esb_r_fire && r_last_o;
  assign esb_ar_pop = esb_rlast_fire && !esb_sel_atr;
  assign esb_atr_pop = esb_rlast_fire && esb_sel_atr;

  always @(*) begin : p_hold_next
    esb_hold_d = r_valid_o && !esb_rlast_fire;
  end

  // Beat counter: counts the beats of the head read, back to zero with its RLAST.
  always @(*) begin : p_beat_next
    esb_beat_d = esb_beat_q;
    if (esb_rlast_fire) begin
      esb_beat_d = BEAT_ZERO;
    end else if (esb_r_fire) begin
      esb_beat_d = esb_beat_q + BEAT_ONE;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_beat_reg
    if (!rst_ni) begin
      esb_beat_q    <= BEAT_ZERO;
      esb_hold_q    <= 1'b0;
      esb_src_atr_q <= 1'b0;
    end else begin
      esb_beat_q    <= esb_beat_d;
      esb_hold_q    <= esb_hold_d;
      esb_src_atr_q <= esb_sel_atr;
    end
  end

endmodule

`default_nettype wire
