// hk_atomic_slot: one atomic in progress in the atomic engine.
// Function: the atomic's state, fields and buffers from its reservation to its B. A legal
// atomic is reserved (alloc_i: fields and lock range loaded, lock on from the next cycle), then
// taken (take_i: the tracker's overlap vectors and the overlapping reads parked in the
// exclusive monitor registered as its snapshot; a tracker bit is cleared as its entry retires,
// a park bit at its read's forward, which sets the read's tracker entry one cycle later); it
// requests the engine's AR when the snapshot is zero, takes its R beats
// into the value buffer (V), requests the shared ALU when V and all W beats (container buffer)
// are in, requests the engine's AW with the result, sends its W beats and ends with the
// write's B, which the engine forwards. A read error or a failed compare ends it without a
// write (the slot's own B); an illegal atomic drops its W beats, presents its R beats (the
// R-beat rule: rn_m1 + 1 beats, data 0, SLVERR) if it returns data, then its own B (SLVERR).
// The lock ends with the write's B, or when the read ends the atomic.
// Latency: see the unit page, "Read-modify-write sequence" and "Pipeline".
// Handshakes: the *_req_o / *_valid_o outputs are levels held until their *_ack_i; the engine
// arbitrates them among the slots.
// Parameters: as hk_atomic_eng; NCH container chunks of DATA_W bits (1 when DATA_W >= 256),
// VCH value chunks (1 when DATA_W >= 128).
`default_nettype none

module hk_atomic_slot #(
    parameter integer FID_W    = 4,
    parameter integer ADDR_W   = 32,
    parameter integer DATA_W   = 64,
    parameter integer USER_W   = 2,
    parameter integer MGR_ID_W = 4,
    parameter integer TRK_RD   = 8,
    parameter integer TRK_WR   = 8,
    parameter integer MPARK    = 4,
    parameter integer NCH      = 4,
    parameter integer VCH      = 2,
    parameter integer AX_W     = 64
) (
    // Clock and reset
    input  wire               clk_i,           // fabric clock
    input  wire               rst_ni,          // asynchronous reset, active low
    // Allocation (reservation of a legal atomic, take of an illegal one)
    input  wire               alloc_i,         // the atomic at s_aw goes into this slot
    input  wire               alloc_legal_i,   // it is legal
    input  wire [  FID_W-1:0] alloc_fid_i,     // its fabric ID
    input  wire [   AX_W-1:0] alloc_ax_i,      // its AX payload
    input  wire [        2:0] alloc_isz_i,     // log2 of its inbound bytes
    input  wire [        2:0] alloc_osz_i,     // log2 of its outbound bytes
    input  wire               alloc_nb2_i,     // its read and write take two beats
    input  wire [        7:0] alloc_rn_m1_i,   // R beats of an illegal atomic - 1
    input  wire [       11:0] alloc_lk_lo_i,   // lock: first byte offset in the page
    input  wire [       11:0] alloc_lk_hi_i,   // lock: last byte offset
    input  wire               take_i,          // the legal atomic is accepted at s_aw
    // In-flight tracker
    input  wire [ TRK_RD-1:0] trk_rd_ovl_i,    // overlapping read entries (at the take)
    input  wire [ TRK_WR-1:0] trk_wr_ovl_i,    // overlapping write entries (at the take)
    input  wire [ TRK_RD-1:0] trk_rd_free_i,   // read entry retiring
    input  wire [ TRK_WR-1:0] trk_wr_free_i,   // write entry retiring
    input  wire [ TRK_RD-1:0] trk_rd_prev_i,   // read entry allocated in the previous cycle
    // Exclusive monitor's park
    input  wire [  MPARK-1:0] mpk_ovl_i,       // parked reads overlapping it (at the take)
    input  wire [  MPARK-1:0] mpk_fwd_i,       // parked read forwarded (one-hot or zero)
    // W beats of the atomic
    input  wire               wcap_i,          // a W beat of this atomic is taken
    input  wire               wcap_last_i,     // it is the last
    input  wire [      255:0] wcap_data_i,     // container bytes from it (lane-shifted)
    input  wire [    NCH-1:0] wcap_chunk_i,    // container chunks it writes
    // The engine's read
    output wire               ar_req_o,        // request m_ar
    input  wire               ar_ack_i,        // the engine's AR is taken
    output wire               rd_wait_o,       // waiting for the read's R beats
    output wire               rbeat_o,         // index of the read's next R beat
    input  wire               rcap_i,          // an R beat of the read is taken
    input  wire               rcap_last_i,     // RLAST
    input  wire [        1:0] rcap_resp_i,     // its RRESP
    input  wire [      127:0] rcap_data_i,     // V bytes from it (lane-shifted)
    input  wire [    VCH-1:0] rcap_chunk_i,    // V chunks it writes
    // The shared ALU
    output wire               alu_req_o,       // V and the container are in
    input  wire               alu_issue_i,     // this slot enters the ALU
    input  wire               alu_match_i,     // AtomicCompare: V equals the compare value
    input  wire [      127:0] alu_imm_data_i,  // swap / compare result, written at the issue
    input  wire               alu_wb_i,        // arithmetic result written back
    input  wire [      127:0] alu_wb_data_i,   // the result
    // The engine's write
    output wire               aw_req_o,        // request m_aw
    input  wire               aw_ack_i,        // the engine's AW is taken
    input  wire               wout_last_i,     // the last W beat of the write is taken
    output wire               b_wait_o,        // waiting for the write's B
    input  wire               b_fwd_i,         // the write's B is forwarded to the fabric
    // The slot's own responses
    output wire               rgen_valid_o,    // an illegal atomic's R beat
    output wire               rgen_last_o,     // it is the last
    input  wire               rgen_ack_i,      // the R beat is taken
    output wire               bgen_valid_o,    // the slot's own B
    output wire [        1:0] bgen_resp_o,     // its BRESP
    input  wire               bgen_ack_i,      // the B is taken
    // State for the engine
    output wire               free_o,          // no atomic
    output wire               rsv_o,           // reserved, not yet taken
    output wire               lock_on_o,       // the lock is held
    output wire [ADDR_W-13:0] lock_page_o,     // its 4 KiB page
    output wire [       11:0] lock_lo_o,       // its first byte offset
    output wire [       11:0] lock_hi_o,       // its last byte offset
    output wire [  FID_W-1:0] fid_o,           // the atomic's fabric ID
    output wire               ret_o,           // it returns R data
    output reg  [   AX_W-1:0] eng_ax_o,        // the engine's AR / AW payload
    output wire [        5:0] op_o,            // AWATOP
    output wire [        2:0] isz_o,           // log2 of the inbound bytes
    output wire [        2:0] osz_o,           // log2 of the outbound bytes
    output wire [       11:0] addr_lo_o,       // AWADDR[11:0]
    output wire               nb2_o,           // two-beat read and write
    output wire [      255:0] cbuf_o,          // container buffer
    output wire [      127:0] vbuf_o           // V, then the result
);

  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"

  localparam integer BB_SZ = $clog2(DATA_W / 8);
  localparam [2:0] BB_SZ3 = BB_SZ[2:0];
  localparam integer CH_W = (DATA_W < 256) ? DATA_W : 256;  // container chunk bits
  localparam integer VC_W = (DATA_W < 128) ? DATA_W : 128;  // value chunk bits

  // States.
  localparam integer ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'd0;  // no atomic
  localparam [ST_W-1:0] ST_RSV = 4'd1;  // reserved at s_aw, lock on, not yet taken
  localparam [ST_W-1:0] ST_OLDER = 4'd2;  // snapshot not zero, or the engine's AR requested
  localparam [ST_W-1:0] ST_RDATA = 4'd3;  // the read's R beats are awaited
  localparam [ST_W-1:0] ST_CALC = 4'd4;  // the ALU is requested (once the W beats are in)
  localparam [ST_W-1:0] ST_EXEC = 4'd5;  // arithmetic in the ALU
  localparam [ST_W-1:0] ST_WRREQ = 4'd6;  // the engine's AW is requested
  localparam [ST_W-1:0] ST_WDATA = 4'd7;  // its W beats leave
  localparam [ST_W-1:0] ST_BWAIT = 4'd8;  // its B is awaited
  localparam [ST_W-1:0] ST_ILLW = 4'd9;  // illegal atomic: its W beats are dropped
  localparam [ST_W-1:0] ST_ILLR = 4'd10;  // illegal atomic: its R beats
  localparam [ST_W-1:0] ST_RSPB = 4'd11;  // the slot's own B (no write)

  // ---------------------------------------------------------------------------------------
  // Fields (datapath, loaded at the allocation).
  // ---------------------------------------------------------------------------------------
  reg [FID_W-1:0] sl_fid_q;
  reg [AX_W-1:0] sl_ax_q;
  reg [2:0] sl_isz_q;
  reg [2:0] sl_osz_q;
  reg sl_nb2_q;
  reg sl_one_q;  // AtomicSwap or AtomicCompare: the ALU result is ready at the issue
  reg sl_cmp_q;
  reg [7:0] sl_rn_m1_q;
  reg [11:0] sl_lk_lo_q;
  reg [11:0] sl_lk_hi_q;
  wire [5:0] sl_op = sl_ax_q[HK_AX_ATOP_LSB+:HK_ATOP_W];
  wire [5:0] sl_alloc_op = alloc_ax_i[HK_AX_ATOP_LSB+:HK_ATOP_W];

  always @(posedge clk_i) begin
    if (alloc_i) begin
      sl_fid_q   <= alloc_fid_i;
      sl_ax_q    <= alloc_ax_i;
      sl_isz_q   <= alloc_isz_i;
      sl_osz_q   <= alloc_osz_i;
      sl_nb2_q   <= alloc_nb2_i;
      sl_one_q   <= (sl_alloc_op == HK_ATOP_SWAP) || (sl_alloc_op == HK_ATOP_COMPARE);
      sl_cmp_q   <= (sl_alloc_op == HK_ATOP_COMPARE);
      sl_rn_m1_q <= alloc_rn_m1_i;
      sl_lk_lo_q <= alloc_lk_lo_i;
      sl_lk_hi_q <= alloc_lk_hi_i;
    end
  end

  // The engine's AR and AW: the atomic's fields with the read/write geometry, lock 0, atop 0.
  always @(*) begin
    eng_ax_o = sl_ax_q;
    eng_ax_o[HK_AX_LEN_LSB+:HK_LEN_W] = {7'd0, sl_nb2_q};
    eng_ax_o[HK_AX_SIZE_LSB+:HK_SIZE_W] = (sl_isz_q > BB_SZ3) ? BB_SZ3 : sl_isz_q;
    eng_ax_o[HK_AX_BURST_LSB+:HK_BURST_W] = HK_BURST_INCR;
    eng_ax_o[HK_AX_LOCK_LSB] = HK_LOCK_NORMAL;
    eng_ax_o[HK_AX_ATOP_LSB+:HK_ATOP_W] = {HK_ATOP_W{1'b0}};
  end

  // ---------------------------------------------------------------------------------------
  // Buffers (datapath): container (W beats), V (R beats), then the result in V's place.
  // ---------------------------------------------------------------------------------------
  reg [255:0] sl_cbuf_q;
  reg [127:0] sl_vbuf_q;

  integer c;
  always @(posedge clk_i) begin
    for (c = 0; c < NCH; c = c + 1) begin
      if (wcap_i && wcap_chunk_i[c]) begin
        sl_cbuf_q[c*CH_W+:CH_W] <= wcap_data_i[c*CH_W+:CH_W];
      end
    end
  end

  wire sl_imm_wr = alu_issue_i && sl_one_q;

  integer v;
  always @(posedge clk_i) begin
    if (alu_wb_i) begin
      sl_vbuf_q <= alu_wb_data_i;
    end else if (sl_imm_wr) begin
      sl_vbuf_q <= alu_imm_data_i;
    end else begin
      for (v = 0; v < VCH; v = v + 1) begin
        if (rcap_i && rcap_chunk_i[v]) begin
          sl_vbuf_q[v*VC_W+:VC_W] <= rcap_data_i[v*VC_W+:VC_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Control.
  // ---------------------------------------------------------------------------------------
  reg [ST_W-1:0] sl_st_d;
  reg [ST_W-1:0] sl_st_q;
  reg sl_lock_d;
  reg sl_lock_q;
  reg sl_wdone_d;  // all W beats of the atomic are in
  reg sl_wdone_q;
  reg sl_rerr_d;  // a read beat had an error
  reg sl_rerr_q;
  reg [HK_RESP_W-1:0] sl_bresp_d;  // the slot's own B
  reg [HK_RESP_W-1:0] sl_bresp_q;
  reg sl_rbeat_d;  // R beats of the read taken (the second one is index 1)
  reg sl_rbeat_q;
  reg [7:0] sl_ridx_d;  // R beats of an illegal atomic sent
  reg [7:0] sl_ridx_q;
  reg [TRK_RD-1:0] sl_snap_rd_d;
  reg [TRK_RD-1:0] sl_snap_rd_q;
  reg [TRK_WR-1:0] sl_snap_wr_d;
  reg [TRK_WR-1:0] sl_snap_wr_q;
  reg [MPARK-1:0] sl_snap_pk_d;
  reg [MPARK-1:0] sl_snap_pk_q;
  reg sl_move_q;  // a snapshot's parked read was forwarded in the previous cycle

  wire sl_snap_zero = (sl_snap_rd_q == {TRK_RD{1'b0}}) && (sl_snap_wr_q == {TRK_WR{1'b0}}) &&
       (sl_snap_pk_q == {MPARK{1'b0}}) && !sl_move_q;
  wire sl_rd_end = (sl_st_q == ST_RDATA) && rcap_i && rcap_last_i;
  wire sl_rd_err = sl_rerr_q || rcap_resp_i[1];
  wire sl_cmp_fail = (sl_st_q == ST_CALC) && alu_issue_i && sl_cmp_q && !alu_match_i;

  always @(*) begin
    sl_st_d = sl_st_q;
    case (sl_st_q)
      ST_IDLE:  if (alloc_i) sl_st_d = alloc_legal_i ? ST_RSV : ST_ILLW;
      ST_RSV:   if (take_i) sl_st_d = ST_OLDER;
      ST_OLDER: if (ar_ack_i) sl_st_d = ST_RDATA;
      ST_RDATA: if (sl_rd_end) sl_st_d = sl_rd_err ? ST_RSPB : ST_CALC;
      ST_CALC: begin
        if (alu_issue_i) begin
          if (!sl_one_q) sl_st_d = ST_EXEC;
          else sl_st_d = sl_cmp_fail ? ST_RSPB : ST_WRREQ;
        end
      end
      ST_EXEC:  if (alu_wb_i) sl_st_d = ST_WRREQ;
      ST_WRREQ: if (aw_ack_i) sl_st_d = ST_WDATA;
      ST_WDATA: if (wout_last_i) sl_st_d = ST_BWAIT;
      ST_BWAIT: if (b_fwd_i) sl_st_d = ST_IDLE;
      ST_ILLW:  if (sl_wdone_q) sl_st_d = sl_ax_q[HK_AX_ATOP_LSB+5] ? ST_ILLR : ST_RSPB;
      ST_ILLR:  if (rgen_ack_i && rgen_last_o) sl_st_d = ST_RSPB;
      ST_RSPB:  if (bgen_ack_i) sl_st_d = ST_IDLE;
      default:  sl_st_d = ST_IDLE;
    endcase
  end

  // The lock: from the reservation of a legal atomic to the write's B, or to the end of the
  // read that ends the atomic (read error, failed compare).
  always @(*) begin
    sl_lock_d = sl_lock_q;
    if (alloc_i) begin
      sl_lock_d = alloc_legal_i;
    end else if (b_fwd_i || (sl_rd_end && sl_rd_err) || sl_cmp_fail) begin
      sl_lock_d = 1'b0;
    end
  end

  always @(*) begin
    sl_wdone_d = sl_wdone_q;
    if (alloc_i) begin
      sl_wdone_d = 1'b0;
    end else if (wcap_i && wcap_last_i) begin
      sl_wdone_d = 1'b1;
    end
  end

  // The snapshot: the overlapping tracker entries and monitor park entries at the take, each
  // tracker bit cleared as its entry retires; a park bit moves to the tracker entry that its
  // read is allocated at its forward. The forward is the AR handshake at the tracker point,
  // the latest signal of the node's request path, so the move is registered (sl_move_q) and
  // the entry is taken in the next cycle from the tracker's register of the previous cycle's
  // allocation; sl_move_q keeps the snapshot non-zero in between.
  wire [MPARK-1:0] sl_pk_base = take_i ? mpk_ovl_i : sl_snap_pk_q;
  wire sl_pk_moves = |(sl_pk_base & mpk_fwd_i);

  always @(*) begin
    if (take_i) begin
      sl_snap_rd_d = trk_rd_ovl_i & ~trk_rd_free_i;
      sl_snap_wr_d = trk_wr_ovl_i & ~trk_wr_free_i;
    end else begin
      sl_snap_rd_d = sl_snap_rd_q & ~trk_rd_free_i;
      sl_snap_wr_d = sl_snap_wr_q & ~trk_wr_free_i;
    end
    if (sl_move_q) begin
      sl_snap_rd_d = sl_snap_rd_d | (trk_rd_prev_i & ~trk_rd_free_i);
    end
    sl_snap_pk_d = sl_pk_base & ~mpk_fwd_i;
  end

  // The slot's own B: SLVERR for an illegal atomic, else the first read error, else OKAY.
  always @(*) begin
    sl_rerr_d  = sl_rerr_q;
    sl_bresp_d = sl_bresp_q;
    if (alloc_i) begin
      sl_rerr_d  = 1'b0;
      sl_bresp_d = alloc_legal_i ? HK_RESP_OKAY : HK_RESP_SLVERR;
    end else if (rcap_i && rcap_resp_i[1] && !sl_rerr_q) begin
      sl_rerr_d  = 1'b1;
      sl_bresp_d = rcap_resp_i;
    end
  end

  always @(*) begin
    sl_rbeat_d = sl_rbeat_q;
    if (alloc_i) begin
      sl_rbeat_d = 1'b0;
    end else if (rcap_i) begin
      sl_rbeat_d = !sl_rbeat_q;
    end
  end

  always @(*) begin
    sl_ridx_d = sl_ridx_q;
    if (alloc_i) begin
      sl_ridx_d = 8'd0;
    end else if (rgen_ack_i) begin
      sl_ridx_d = sl_ridx_q + 8'd1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sl_st_q      <= ST_IDLE;
      sl_lock_q    <= 1'b0;
      sl_wdone_q   <= 1'b0;
      sl_rerr_q    <= 1'b0;
      sl_bresp_q   <= HK_RESP_OKAY;
      sl_ridx_q    <= 8'd0;
      sl_rbeat_q   <= 1'b0;
      sl_snap_rd_q <= {TRK_RD{1'b0}};
      sl_snap_wr_q <= {TRK_WR{1'b0}};
      sl_snap_pk_q <= {MPARK{1'b0}};
      sl_move_q    <= 1'b0;
    end else begin
      sl_st_q      <= sl_st_d;
      sl_lock_q    <= sl_lock_d;
      sl_wdone_q   <= sl_wdone_d;
      sl_rerr_q    <= sl_rerr_d;
      sl_bresp_q   <= sl_bresp_d;
      sl_ridx_q    <= sl_ridx_d;
      sl_rbeat_q   <= sl_rbeat_d;
      sl_snap_rd_q <= sl_snap_rd_d;
      sl_snap_wr_q <= sl_snap_wr_d;
      sl_snap_pk_q <= sl_snap_pk_d;
      sl_move_q    <= sl_pk_moves;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs.
  // ---------------------------------------------------------------------------------------
  assign ar_req_o     = (sl_st_q == ST_OLDER) && sl_snap_zero;
  assign rd_wait_o    = (sl_st_q == ST_RDATA);
  assign rbeat_o      = sl_rbeat_q;
  assign alu_req_o    = (sl_st_q == ST_CALC) && sl_wdone_q;
  assign aw_req_o     = (sl_st_q == ST_WRREQ);
  assign b_wait_o     = (sl_st_q == ST_BWAIT);
  assign rgen_valid_o = (sl_st_q == ST_ILLR);
  assign rgen_last_o  = (sl_ridx_q == sl_rn_m1_q);
  assign bgen_valid_o = (sl_st_q == ST_RSPB) && sl_wdone_q;
  assign bgen_resp_o  = sl_bresp_q;
  assign free_o       = (sl_st_q == ST_IDLE);
  assign rsv_o        = (sl_st_q == ST_RSV);
  assign lock_on_o    = sl_lock_q;
  assign lock_page_o  = sl_ax_q[HK_AX_ADDR_LSB+12+:ADDR_W-12];
  assign lock_lo_o    = sl_lk_lo_q;
  assign lock_hi_o    = sl_lk_hi_q;
  assign fid_o        = sl_fid_q;
  assign ret_o        = sl_op[5];
  assign op_o         = sl_op;
  assign isz_o        = sl_isz_q;
  assign osz_o        = sl_osz_q;
  assign addr_lo_o    = sl_ax_q[HK_AX_ADDR_LSB+:12];
  assign nb2_o        = sl_nb2_q;
  assign cbuf_o       = sl_cbuf_q;
  assign vbuf_o       = sl_vbuf_q;

endmodule

`default_nettype wire
