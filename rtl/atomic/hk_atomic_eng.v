// hk_atomic_eng: atomic engine for a subordinate without native atomics (AWATOP != 0).
// Function: up to NUM_SLOTS atomics in progress (hk_atomic_slot), each with its own lock on its
// container, its snapshot of the older overlapping transactions in the node's in-flight
// tracker, and its operand and result buffers; one shared pipelined ALU (hk_atomic_dp). An
// atomic is reserved into a free slot at s_aw (lock on), taken one cycle later (snapshot: the
// overlapping tracker entries and the overlapping reads parked in the exclusive monitor below,
// each followed into its tracker entry at its forward), read when its snapshot is zero,
// computed, written; its R beats (Load, Swap, Compare) and the
// write's B are forwarded from below; an illegal atomic gets SLVERR without any request below.
// Pass-through AW, AR, W: wires from s_ to m_, valid gated by the lock: an AR that overlaps a
// lock (or has the ID of a parked AR) is parked (hk_atomic_park) so that later ARs pass; an AW
// that overlaps a lock stays at the head of AW. W bursts follow AW order through an input and
// an output W-order FIFO. The engine's own R and B merged with the responses from below
// (hk_atomic_rsp): output register (R_REG, B_REG = 1) or grant-held select (0).
// Latency: zero cycles on every pass-through channel (R, B: one with R_REG, B_REG 1); an atomic:
// see the unit page, "Pipeline".
// Handshakes: valid/ready streams; a request presented on m_ar or m_aw is held until taken.
// Parameters: FID_W = MGR_IDX_W + 1 + RID_W; MGR_ID_W 1..32; ADDR_W 16..64; DATA_W a power of
// two 64..1024; USER_W 1..64; NUM_SLOTS 1..8; TRK_RD, TRK_WR 1..64; PARK 1..4; MPARK (the
// exclusive monitor's park entries) 1..16; WQ_DEPTH >= 1; R_REG, B_REG 0 or 1.
`default_nettype none

module hk_atomic_eng #(
    parameter integer FID_W     = 4,
    parameter integer MGR_IDX_W = 1,
    parameter integer RID_W     = 2,
    parameter integer MGR_ID_W  = 4,
    parameter integer ADDR_W    = 32,
    parameter integer DATA_W    = 64,
    parameter integer USER_W    = 2,
    parameter integer NUM_SLOTS = 2,
    parameter integer TRK_RD    = 8,
    parameter integer TRK_WR    = 8,
    parameter integer PARK      = 2,
    parameter integer MPARK     = 4,
    parameter integer WQ_DEPTH  = 8,
    parameter integer R_REG     = 1,
    parameter integer B_REG     = 1
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Upstream AW
    s_aw_valid_i,
    s_aw_ready_o,
    s_aw_id_i,
    s_aw_payload_i,
    // Upstream W
    s_w_valid_i,
    s_w_ready_o,
    s_w_payload_i,
    // Upstream B
    s_b_valid_o,
    s_b_ready_i,
    s_b_id_o,
    s_b_resp_o,
    // Upstream AR
    s_ar_valid_i,
    s_ar_ready_o,
    s_ar_id_i,
    s_ar_payload_i,
    // Upstream R
    s_r_valid_o,
    s_r_ready_i,
    s_r_id_o,
    s_r_payload_o,
    // Downstream AW
    m_aw_valid_o,
    m_aw_ready_i,
    m_aw_id_o,
    m_aw_payload_o,
    // Downstream W
    m_w_valid_o,
    m_w_ready_i,
    m_w_payload_o,
    // Downstream B
    m_b_valid_i,
    m_b_ready_o,
    m_b_id_i,
    m_b_resp_i,
    // Downstream AR
    m_ar_valid_o,
    m_ar_ready_i,
    m_ar_id_o,
    m_ar_payload_o,
    // Downstream R
    m_r_valid_i,
    m_r_ready_o,
    m_r_id_i,
    m_r_payload_i,
    // In-flight tracker (query port HK_TRK_Q_ATOMIC on the s_aw request)
    trk_rd_ovl_i,
    trk_wr_ovl_i,
    trk_rd_free_i,
    trk_wr_free_i,
    trk_rd_prev_i,
    // Exclusive monitor's park (reads that passed the engine, not yet at the tracker point)
    mon_pk_wait_i,
    mon_pk_fwd_i,
    mon_pk_page_i,
    mon_pk_lo_i,
    mon_pk_hi_i,
    mon_pk_wild_i
);

  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"

  localparam integer BB = DATA_W / 8;  // bytes per beat
  localparam integer BB_SZ = $clog2(BB);
  localparam integer NCH = (DATA_W >= 256) ? 1 : 256 / DATA_W;  // container chunks
  localparam integer VCH = (DATA_W >= 128) ? 1 : 128 / DATA_W;  // value chunks
  localparam integer LO_W = (BB_SZ > 5) ? BB_SZ : 5;
  localparam integer SLOT_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam integer PG_W = ADDR_W - 12;  // 4 KiB page number
  localparam integer WQ_W = SLOT_W + 1;  // W-order entry: {slot, atomic / engine}
  localparam integer B_SLC_W = HK_B_W + FID_W;
  localparam integer R_SLC_W = HK_R_W + FID_W;


  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Upstream AW
  input wire s_aw_valid_i;  // AW valid
  output wire s_aw_ready_o;  // AW taken
  input wire [FID_W-1:0] s_aw_id_i;  // fabric ID
  input wire [HK_AX_W-1:0] s_aw_payload_i;  // AX payload
  // Upstream W
  input wire s_w_valid_i;  // W beat valid
  output wire s_w_ready_o;  // W beat taken
  input wire [HK_W_W-1:0] s_w_payload_i;  // W payload
  // Upstream B
  output wire s_b_valid_o;  // B valid
  input wire s_b_ready_i;  // B taken
  output wire [FID_W-1:0] s_b_id_o;  // fabric ID
  output wire [HK_RESP_W-1:0] s_b_resp_o;  // BRESP
  // Upstream AR
  input wire s_ar_valid_i;  // AR valid
  output wire s_ar_ready_o;  // AR taken
  input wire [FID_W-1:0] s_ar_id_i;  // fabric ID
  input wire [HK_AX_W-1:0] s_ar_payload_i;  // AX payload
  // Upstream R
  output wire s_r_valid_o;  // R beat valid
  input wire s_r_ready_i;  // R beat taken
  output wire [FID_W-1:0] s_r_id_o;  // fabric ID
  output wire [HK_R_W-1:0] s_r_payload_o;  // R payload
  // Downstream AW
  output wire m_aw_valid_o;  // AW valid
  input wire m_aw_ready_i;  // AW taken
  output wire [FID_W-1:0] m_aw_id_o;  // fabric ID
  output wire [HK_AX_W-1:0] m_aw_payload_o;  // AX payload
  // Downstream W
  output wire m_w_valid_o;  // W beat valid
  input wire m_w_ready_i;  // W beat taken
  output wire [HK_W_W-1:0] m_w_payload_o;  // W payload
  // Downstream B
  input wire m_b_valid_i;  // B valid
  output wire m_b_ready_o;  // B taken
  input wire [FID_W-1:0] m_b_id_i;  // fabric ID
  input wire [HK_RESP_W-1:0] m_b_resp_i;  // BRESP
  // Downstream AR
  output wire m_ar_valid_o;  // AR valid
  input wire m_ar_ready_i;  // AR taken
  output wire [FID_W-1:0] m_ar_id_o;  // fabric ID
  output wire [HK_AX_W-1:0] m_ar_payload_o;  // AX payload
  // Downstream R
  input wire m_r_valid_i;  // R beat valid
  output wire m_r_ready_o;  // R beat taken
  input wire [FID_W-1:0] m_r_id_i;  // fabric ID
  input wire [HK_R_W-1:0] m_r_payload_i;  // R payload
  // In-flight tracker
  input wire [TRK_RD-1:0] trk_rd_ovl_i;  // read entries overlapping the request at s_aw
  input wire [TRK_WR-1:0] trk_wr_ovl_i;  // write entries overlapping the request at s_aw
  input wire [TRK_RD-1:0] trk_rd_free_i;  // read entry retiring (one-hot or zero)
  input wire [TRK_WR-1:0] trk_wr_free_i;  // write entry retiring (one-hot or zero)
  input wire [TRK_RD-1:0] trk_rd_prev_i;  // read entry allocated in the previous cycle
  // Exclusive monitor's park
  input wire [MPARK-1:0] mon_pk_wait_i;  // entries holding a read not yet forwarded
  input wire [MPARK-1:0] mon_pk_fwd_i;  // entry forwarded in this cycle (one-hot or zero)
  input wire [MPARK*(ADDR_W-12)-1:0] mon_pk_page_i;  // per entry: its read's 4 KiB page
  input wire [MPARK*12-1:0] mon_pk_lo_i;  // per entry: first byte offset in the page
  input wire [MPARK*12-1:0] mon_pk_hi_i;  // per entry: last byte offset in the page
  input wire [MPARK-1:0] mon_pk_wild_i;  // per entry: the read's range leaves its page
  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  generate
    if ((MGR_IDX_W < 1) || (RID_W < 1) || (FID_W != MGR_IDX_W + 1 + RID_W)) begin : g_err_fid_w
      initial begin
        $display("ERROR: hk_atomic_eng: FID_W = %0d must be MGR_IDX_W + 1 + RID_W (%0d, %0d >= 1)",
                 FID_W, MGR_IDX_W, RID_W);
        $finish;
      end
    end
    if ((MGR_ID_W < 1) || (MGR_ID_W > 32)) begin : g_err_mgr_id_w
      initial begin
        $display("ERROR: hk_atomic_eng: MGR_ID_W = %0d must be 1..32", MGR_ID_W);
        $finish;
      end
    end
    if ((ADDR_W < 16) || (ADDR_W > 64)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_atomic_eng: ADDR_W = %0d must be 16..64", ADDR_W);
        $finish;
      end
    end
    if ((DATA_W < 64) || (DATA_W > 1024) || ((DATA_W & (DATA_W - 1)) != 0)) begin : g_err_data_w
      initial begin
        $display("ERROR: hk_atomic_eng: DATA_W = %0d must be a power of two, 64..1024", DATA_W);
        $finish;
      end
    end
    if ((USER_W < 1) || (USER_W > 64)) begin : g_err_user_w
      initial begin
        $display("ERROR: hk_atomic_eng: USER_W = %0d must be 1..64", USER_W);
        $finish;
      end
    end
    if ((NUM_SLOTS < 1) || (NUM_SLOTS > 8)) begin : g_err_num_slots
      initial begin
        $display("ERROR: hk_atomic_eng: NUM_SLOTS = %0d must be 1..8", NUM_SLOTS);
        $finish;
      end
    end
    if ((TRK_RD < 1) || (TRK_RD > 64) || (TRK_WR < 1) || (TRK_WR > 64)) begin : g_err_trk
      initial begin
        $display("ERROR: hk_atomic_eng: TRK_RD %0d, TRK_WR %0d must be 1..64", TRK_RD, TRK_WR);
        $finish;
      end
    end
    if ((MPARK < 1) || (MPARK > 16)) begin : g_err_mpark
      initial begin
        $display("ERROR: hk_atomic_eng: MPARK = %0d must be 1..16", MPARK);
        $finish;
      end
    end
    if ((PARK < 1) || (PARK > 4)) begin : g_err_park
      initial begin
        $display("ERROR: hk_atomic_eng: PARK = %0d must be 1..4", PARK);
        $finish;
      end
    end
    if ((R_REG < 0) || (R_REG > 1) || (B_REG < 0) || (B_REG > 1)) begin : g_err_reg
      initial begin
        $display("ERROR: hk_atomic_eng: R_REG %0d, B_REG %0d must be 0 or 1", R_REG, B_REG);
        $finish;
      end
    end
    if (WQ_DEPTH < 1) begin : g_err_depth
      initial begin
        $display("ERROR: hk_atomic_eng: WQ_DEPTH %0d must be >= 1", WQ_DEPTH);
        $finish;
      end
    end
  endgenerate

  // Index of the set bit of a one-hot vector (0 for zero).
  function [SLOT_W-1:0] ae_idx;
    input [NUM_SLOTS-1:0] oh;
    integer k;
    begin
      ae_idx = {SLOT_W{1'b0}};
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        if (oh[k]) ae_idx = ae_idx | k[SLOT_W-1:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Slot outputs and inputs.
  // ---------------------------------------------------------------------------------------
  wire [        NUM_SLOTS-1:0] sl_free;
  wire [        NUM_SLOTS-1:0] sl_rsv;
  wire [        NUM_SLOTS-1:0] sl_lock_on;
  wire [   NUM_SLOTS*PG_W-1:0] sl_lock_page;
  wire [     NUM_SLOTS*12-1:0] sl_lock_lo;
  wire [     NUM_SLOTS*12-1:0] sl_lock_hi;
  wire [  NUM_SLOTS*FID_W-1:0] sl_fid;
  wire [        NUM_SLOTS-1:0] sl_ret;
  wire [NUM_SLOTS*HK_AX_W-1:0] sl_eng_ax;
  wire [      NUM_SLOTS*6-1:0] sl_op;
  wire [      NUM_SLOTS*3-1:0] sl_isz;
  wire [      NUM_SLOTS*3-1:0] sl_osz;
  wire [     NUM_SLOTS*12-1:0] sl_addr_lo;
  wire [        NUM_SLOTS-1:0] sl_nb2;
  wire [    NUM_SLOTS*256-1:0] sl_cbuf;
  wire [    NUM_SLOTS*128-1:0] sl_vbuf;
  wire [        NUM_SLOTS-1:0] sl_ar_req;
  wire [        NUM_SLOTS-1:0] sl_rd_wait;
  wire [        NUM_SLOTS-1:0] sl_rbeat;
  wire [        NUM_SLOTS-1:0] sl_alu_req;
  wire [        NUM_SLOTS-1:0] sl_aw_req;
  wire [        NUM_SLOTS-1:0] sl_b_wait;
  wire [        NUM_SLOTS-1:0] sl_rgen_valid;
  wire [        NUM_SLOTS-1:0] sl_rgen_last;
  wire [        NUM_SLOTS-1:0] sl_bgen_valid;
  wire [      NUM_SLOTS*2-1:0] sl_bgen_resp;
  reg  [        NUM_SLOTS-1:0] sl_alloc;
  reg  [        NUM_SLOTS-1:0] sl_take;
  wire [        NUM_SLOTS-1:0] sl_wcap;
  wire [        NUM_SLOTS-1:0] sl_rcap;
  reg  [        NUM_SLOTS-1:0] sl_alu_wb;
  wire [        NUM_SLOTS-1:0] sl_wout_last;
  wire [        NUM_SLOTS-1:0] sl_b_fwd;
  wire [        NUM_SLOTS-1:0] sl_ar_ack;
  wire [        NUM_SLOTS-1:0] sl_aw_ack;
  wire [        NUM_SLOTS-1:0] sl_alu_issue;
  wire [        NUM_SLOTS-1:0] sl_rgen_ack;
  wire [        NUM_SLOTS-1:0] sl_bgen_ack;

  // ---------------------------------------------------------------------------------------
  // The request at s_aw: class, legality, lock range, overlap with the locks.
  // ---------------------------------------------------------------------------------------
  wire [           ADDR_W-1:0] ae_aw_addr = s_aw_payload_i[HK_AX_ADDR_LSB+:ADDR_W];
  wire [         HK_LEN_W-1:0] ae_aw_len = s_aw_payload_i[HK_AX_LEN_LSB+:HK_LEN_W];
  wire [        HK_SIZE_W-1:0] ae_aw_size = s_aw_payload_i[HK_AX_SIZE_LSB+:HK_SIZE_W];
  wire [       HK_BURST_W-1:0] ae_aw_burst = s_aw_payload_i[HK_AX_BURST_LSB+:HK_BURST_W];
  wire [        HK_ATOP_W-1:0] ae_aw_atop = s_aw_payload_i[HK_AX_ATOP_LSB+:HK_ATOP_W];
  wire                         ae_aw_atomic = (ae_aw_atop != {HK_ATOP_W{1'b0}});
  wire [                 11:0] ae_aw_start;
  wire [                 11:0] ae_aw_end;
  wire                         ae_aw_wild;
  wire [        NUM_SLOTS-1:0] ae_aw_hitv;
  wire [                  2:0] ae_t_osz;
  wire [                  2:0] ae_t_isz;
  wire                         ae_t_legal;
  wire                         ae_t_nb2;
  wire [         HK_LEN_W-1:0] ae_t_rn_m1;
  (* unused *)
  wire                         ae_t_cmp_unused;
  wire [                 11:0] ae_t_lk_lo;
  wire [                 11:0] ae_t_lk_hi;

  hk_atomic_rng u_aw_rng (
      .addr_lo_i(ae_aw_addr[11:0]),
      .len_i    (ae_aw_len),
      .size_i   (ae_aw_size),
      .burst_i  (ae_aw_burst),
      .start_o  (ae_aw_start),
      .end_o    (ae_aw_end),
      .wild_o   (ae_aw_wild)
  );

  hk_atomic_ovl #(
      .ADDR_W(ADDR_W),
      .N     (NUM_SLOTS)
  ) u_aw_ovl (
      .page_i     (ae_aw_addr[ADDR_W-1:12]),
      .start_i    (ae_aw_start),
      .end_i      (ae_aw_end),
      .wild_i     (ae_aw_wild),
      .lock_on_i  (sl_lock_on),
      .lock_page_i(sl_lock_page),
      .lock_lo_i  (sl_lock_lo),
      .lock_hi_i  (sl_lock_hi),
      .hit_o      (ae_aw_hitv)
  );

  hk_atomic_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .addr_lo_i(ae_aw_addr[11:0]),
      .len_i    (ae_aw_len),
      .size_i   (ae_aw_size),
      .burst_i  (ae_aw_burst),
      .atop_i   (ae_aw_atop),
      .osz_o    (ae_t_osz),
      .isz_o    (ae_t_isz),
      .legal_o  (ae_t_legal),
      .nb2_o    (ae_t_nb2),
      .rn_m1_o  (ae_t_rn_m1),
      .cmp_o    (ae_t_cmp_unused),
      .lk_lo_o  (ae_t_lk_lo),
      .lk_hi_o  (ae_t_lk_hi)
  );

  wire             ae_aw_hit = (ae_aw_hitv != {NUM_SLOTS{1'b0}});

  // The exclusive monitor's parked reads that overlap the atomic's container (the lock range):
  // older than the atomic, not yet in the tracker; taken into the snapshot at the take.
  reg  [MPARK-1:0] ae_mpk_ovl;

  always @(*) begin : p_mpk_ovl
    integer p;
    for (p = 0; p < MPARK; p = p + 1) begin
      ae_mpk_ovl[p] = mon_pk_wait_i[p] && (mon_pk_wild_i[p] ||
          ((mon_pk_page_i[p*PG_W+:PG_W] == ae_aw_addr[ADDR_W-1:12]) &&
           (mon_pk_lo_i[p*12+:12] <= ae_t_lk_hi) && (ae_t_lk_lo <= mon_pk_hi_i[p*12+:12])));
    end
  end
  // ---------------------------------------------------------------------------------------
  // W-order FIFO pushes (AW section) and the W path's fields for the data path.
  // ---------------------------------------------------------------------------------------
  wire                    ae_wqi_in_valid;
  wire    [     WQ_W-1:0] ae_wqi_in_data;
  wire                    ae_wqi_in_ready;
  wire                    ae_wqo_in_valid;
  wire    [     WQ_W-1:0] ae_wqo_in_data;
  wire                    ae_wqo_in_ready;
  wire    [     LO_W-1:0] ae_w_addr_lo;
  wire    [          2:0] ae_w_osz;
  wire    [          1:0] ae_wcap_idx;
  wire    [        127:0] ae_o_res;
  wire    [     LO_W-1:0] ae_o_addr_lo;
  wire    [          2:0] ae_o_isz;
  wire                    ae_o_nb2;
  wire                    ae_wout_idx;
  wire    [   DATA_W-1:0] ae_eng_w_data;
  wire    [       BB-1:0] ae_eng_w_strb;
  wire    [        255:0] ae_wcap_data;
  wire    [      NCH-1:0] ae_wcap_chunk;
  wire                    ae_s_w_last = s_w_payload_i[HK_W_LAST_LSB];

  // ---------------------------------------------------------------------------------------
  // AW: reserve a legal atomic into the lowest free slot (lock on from the next cycle), take it
  // one cycle later or when the AR that was waiting on m_ar at the reservation has left; take
  // an illegal atomic at once. Forward other AWs unless they overlap a lock; a slot's AW takes
  // the port when no pass-through AW is presented and waiting.
  // ---------------------------------------------------------------------------------------
  reg     [NUM_SLOTS-1:0] ae_free_low;  // lowest free slot
  reg                     ae_aw_pend_d;  // a pass-through AW was presented and not taken
  reg                     ae_aw_pend_q;
  wire                    ae_ar_old;  // an AR presented at the reservation is not yet taken
  wire    [NUM_SLOTS-1:0] ae_aw_gnt;
  wire    [   SLOT_W-1:0] ae_aw_gnt_idx;
  wire                    ae_aw_gnt_valid;
  wire                    ae_eng_aw_hs;

  integer                 f;
  always @(*) begin
    ae_free_low = {NUM_SLOTS{1'b0}};
    for (f = NUM_SLOTS - 1; f >= 0; f = f - 1) begin
      if (sl_free[f]) begin
        ae_free_low = {NUM_SLOTS{1'b0}};
        ae_free_low[f] = 1'b1;
      end
    end
  end

  wire ae_rsv_any = (sl_rsv != {NUM_SLOTS{1'b0}});
  wire ae_alloc = s_aw_valid_i && ae_aw_atomic && !ae_aw_hit && !ae_rsv_any && !ae_aw_pend_q &&
       (sl_free != {NUM_SLOTS{1'b0}}) && ae_wqi_in_ready;
  wire ae_take_ill = ae_alloc && !ae_t_legal;
  wire ae_take_leg = s_aw_valid_i && ae_rsv_any && !ae_ar_old;
  wire [NUM_SLOTS-1:0] ae_take_slot = ae_take_ill ? ae_free_low : sl_rsv;

  always @(*) begin
    sl_alloc = ae_alloc ? ae_free_low : {NUM_SLOTS{1'b0}};
    sl_take  = ae_take_leg ? sl_rsv : {NUM_SLOTS{1'b0}};
  end

  hk_rr_arb #(
      .N    (NUM_SLOTS),
      .IDX_W(SLOT_W)
  ) u_aw_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (sl_aw_req),
      .gnt_o      (ae_aw_gnt),
      .gnt_idx_o  (ae_aw_gnt_idx),
      .gnt_valid_o(ae_aw_gnt_valid),
      .ack_i      (ae_eng_aw_hs)
  );

  reg [FID_W-1:0] ae_eng_aw_id;
  reg [HK_AX_W-1:0] ae_eng_aw_ax;

  integer ga;
  always @(*) begin
    ae_eng_aw_id = {FID_W{1'b0}};
    ae_eng_aw_ax = {HK_AX_W{1'b0}};
    for (ga = 0; ga < NUM_SLOTS; ga = ga + 1) begin
      if (ae_aw_gnt[ga]) begin
        ae_eng_aw_id = ae_eng_aw_id | sl_fid[ga*FID_W+:FID_W];
        ae_eng_aw_ax = ae_eng_aw_ax | sl_eng_ax[ga*HK_AX_W+:HK_AX_W];
      end
    end
  end

  wire ae_eng_aw_cand = ae_aw_gnt_valid && ae_wqo_in_ready;
  wire ae_eng_aw_valid = ae_eng_aw_cand && !ae_aw_pend_q;
  wire ae_pt_aw_ok = s_aw_valid_i && !ae_aw_atomic && !ae_aw_hit && ae_wqi_in_ready &&
       ae_wqo_in_ready;
  wire ae_pt_aw_valid = ae_pt_aw_ok && (ae_aw_pend_q || !ae_eng_aw_cand);
  wire ae_pt_aw_hs = ae_pt_aw_valid && m_aw_ready_i;

  assign ae_eng_aw_hs = ae_eng_aw_valid && m_aw_ready_i;
  assign sl_aw_ack = ae_eng_aw_hs ? ae_aw_gnt : {NUM_SLOTS{1'b0}};
  assign s_aw_ready_o = ae_pt_aw_hs || ae_take_ill || ae_take_leg;
  assign m_aw_valid_o = ae_eng_aw_valid || ae_pt_aw_valid;
  assign m_aw_id_o = ae_eng_aw_valid ? ae_eng_aw_id : s_aw_id_i;
  assign m_aw_payload_o = ae_eng_aw_valid ? ae_eng_aw_ax : s_aw_payload_i;
  assign ae_wqi_in_valid = ae_pt_aw_hs || ae_take_ill || ae_take_leg;
  assign ae_wqi_in_data = ae_pt_aw_hs ? {WQ_W{1'b0}} : {ae_idx(ae_take_slot), 1'b1};
  assign ae_wqo_in_valid = ae_pt_aw_hs || ae_eng_aw_hs;
  assign ae_wqo_in_data = ae_eng_aw_hs ? {ae_aw_gnt_idx, 1'b1} : {WQ_W{1'b0}};

  always @(*) begin
    ae_aw_pend_d = ae_pt_aw_valid && !m_aw_ready_i;
  end

  // ---------------------------------------------------------------------------------------
  // AR: a slot's read first, then a parked AR that may leave, then the AR at s_ar unless it
  // must be parked (it overlaps a lock or has a parked AR's ID); a presented AR keeps m_ar.
  // ---------------------------------------------------------------------------------------
  hk_atomic_arp #(
      .FID_W    (FID_W),
      .ADDR_W   (ADDR_W),
      .DATA_W   (DATA_W),
      .USER_W   (USER_W),
      .MGR_ID_W (MGR_ID_W),
      .NUM_SLOTS(NUM_SLOTS),
      .PARK     (PARK)
  ) u_arp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_ar_valid_i  (s_ar_valid_i),
      .s_ar_ready_o  (s_ar_ready_o),
      .s_ar_id_i     (s_ar_id_i),
      .s_ar_payload_i(s_ar_payload_i),
      .m_ar_valid_o  (m_ar_valid_o),
      .m_ar_ready_i  (m_ar_ready_i),
      .m_ar_id_o     (m_ar_id_o),
      .m_ar_payload_o(m_ar_payload_o),
      .lock_on_i     (sl_lock_on),
      .lock_page_i   (sl_lock_page),
      .lock_lo_i     (sl_lock_lo),
      .lock_hi_i     (sl_lock_hi),
      .slot_fid_i    (sl_fid),
      .slot_ax_i     (sl_eng_ax),
      .slot_req_i    (sl_ar_req),
      .slot_ack_o    (sl_ar_ack),
      .rsv_i         (ae_alloc && ae_t_legal),
      .old_o         (ae_ar_old)
  );

  // ---------------------------------------------------------------------------------------
  // W: atomic bursts into their slot; pass-through bursts when both W-order heads say so; a
  // slot's beats when the output head names it.
  // ---------------------------------------------------------------------------------------
  hk_atomic_wp #(
      .ADDR_W   (ADDR_W),
      .DATA_W   (DATA_W),
      .USER_W   (USER_W),
      .MGR_ID_W (MGR_ID_W),
      .NUM_SLOTS(NUM_SLOTS),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_wp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wqi_push_i      (ae_wqi_in_valid),
      .wqi_data_i      (ae_wqi_in_data),
      .wqi_ready_o     (ae_wqi_in_ready),
      .wqo_push_i      (ae_wqo_in_valid),
      .wqo_data_i      (ae_wqo_in_data),
      .wqo_ready_o     (ae_wqo_in_ready),
      .s_w_valid_i     (s_w_valid_i),
      .s_w_ready_o     (s_w_ready_o),
      .s_w_payload_i   (s_w_payload_i),
      .m_w_valid_o     (m_w_valid_o),
      .m_w_ready_i     (m_w_ready_i),
      .m_w_payload_o   (m_w_payload_o),
      .slot_addr_lo_i  (sl_addr_lo),
      .slot_osz_i      (sl_osz),
      .slot_isz_i      (sl_isz),
      .slot_nb2_i      (sl_nb2),
      .slot_vbuf_i     (sl_vbuf),
      .slot_wcap_o     (sl_wcap),
      .slot_wout_last_o(sl_wout_last),
      .w_addr_lo_o     (ae_w_addr_lo),
      .w_osz_o         (ae_w_osz),
      .w_idx_o         (ae_wcap_idx),
      .o_res_o         (ae_o_res),
      .o_addr_lo_o     (ae_o_addr_lo),
      .o_isz_o         (ae_o_isz),
      .o_nb2_o         (ae_o_nb2),
      .o_idx_o         (ae_wout_idx),
      .eng_w_data_i    (ae_eng_w_data),
      .eng_w_strb_i    (ae_eng_w_strb)
  );

  // ---------------------------------------------------------------------------------------
  // R and B: the slots' reads' beats and writes' B from below, the slots' own responses, the
  // merges with the pass-through responses.
  // ---------------------------------------------------------------------------------------
  wire [     LO_W-1:0] ae_r_addr_lo;
  wire [          2:0] ae_r_isz;
  wire                 ae_r_idx;
  wire [        127:0] ae_rcap_data;
  wire [      VCH-1:0] ae_rcap_chunk;
  wire [HK_RESP_W-1:0] ae_r_resp = m_r_payload_i[HK_R_RESP_LSB+:HK_RESP_W];

  hk_atomic_rb #(
      .FID_W    (FID_W),
      .ADDR_W   (ADDR_W),
      .DATA_W   (DATA_W),
      .USER_W   (USER_W),
      .MGR_ID_W (MGR_ID_W),
      .NUM_SLOTS(NUM_SLOTS),
      .R_REG    (R_REG),
      .B_REG    (B_REG)
  ) u_rb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_b_valid_o      (s_b_valid_o),
      .s_b_ready_i      (s_b_ready_i),
      .s_b_id_o         (s_b_id_o),
      .s_b_resp_o       (s_b_resp_o),
      .s_r_valid_o      (s_r_valid_o),
      .s_r_ready_i      (s_r_ready_i),
      .s_r_id_o         (s_r_id_o),
      .s_r_payload_o    (s_r_payload_o),
      .m_b_valid_i      (m_b_valid_i),
      .m_b_ready_o      (m_b_ready_o),
      .m_b_id_i         (m_b_id_i),
      .m_b_resp_i       (m_b_resp_i),
      .m_r_valid_i      (m_r_valid_i),
      .m_r_ready_o      (m_r_ready_o),
      .m_r_id_i         (m_r_id_i),
      .m_r_payload_i    (m_r_payload_i),
      .slot_fid_i       (sl_fid),
      .slot_addr_lo_i   (sl_addr_lo),
      .slot_isz_i       (sl_isz),
      .slot_rd_wait_i   (sl_rd_wait),
      .slot_rbeat_i     (sl_rbeat),
      .slot_ret_i       (sl_ret),
      .slot_rcap_o      (sl_rcap),
      .slot_rgen_valid_i(sl_rgen_valid),
      .slot_rgen_last_i (sl_rgen_last),
      .slot_rgen_ack_o  (sl_rgen_ack),
      .slot_b_wait_i    (sl_b_wait),
      .slot_b_fwd_o     (sl_b_fwd),
      .slot_bgen_valid_i(sl_bgen_valid),
      .slot_bgen_resp_i (sl_bgen_resp),
      .slot_bgen_ack_o  (sl_bgen_ack),
      .r_addr_lo_o      (ae_r_addr_lo),
      .r_isz_o          (ae_r_isz),
      .r_idx_o          (ae_r_idx)
  );

  // ---------------------------------------------------------------------------------------
  // The shared ALU: one slot enters per cycle (round-robin).
  // ---------------------------------------------------------------------------------------
  wire [NUM_SLOTS-1:0] ae_alu_gnt;
  wire [   SLOT_W-1:0] ae_alu_gnt_idx;
  wire                 ae_alu_gnt_valid;
  reg  [          5:0] ae_alu_op;
  reg  [          2:0] ae_alu_isz;
  reg  [          2:0] ae_alu_osz;
  reg  [     LO_W-1:0] ae_alu_addr_lo;
  reg  [        255:0] ae_alu_cbuf;
  reg  [        127:0] ae_alu_vbuf;
  wire                 ae_alu_match;
  wire [        127:0] ae_alu_imm;
  wire                 ae_alu_wb_valid;
  wire [   SLOT_W-1:0] ae_alu_wb_slot;
  wire [        127:0] ae_alu_wb_data;

  hk_rr_arb #(
      .N    (NUM_SLOTS),
      .IDX_W(SLOT_W)
  ) u_alu_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (sl_alu_req),
      .gnt_o      (ae_alu_gnt),
      .gnt_idx_o  (ae_alu_gnt_idx),
      .gnt_valid_o(ae_alu_gnt_valid),
      .ack_i      (ae_alu_gnt_valid)
  );

  integer al;
  always @(*) begin
    ae_alu_op      = 6'd0;
    ae_alu_isz     = 3'd0;
    ae_alu_osz     = 3'd0;
    ae_alu_addr_lo = {LO_W{1'b0}};
    ae_alu_cbuf    = 256'd0;
    ae_alu_vbuf    = 128'd0;
    for (al = 0; al < NUM_SLOTS; al = al + 1) begin
      if (ae_alu_gnt[al]) begin
        ae_alu_op      = ae_alu_op | sl_op[al*6+:6];
        ae_alu_isz     = ae_alu_isz | sl_isz[al*3+:3];
        ae_alu_osz     = ae_alu_osz | sl_osz[al*3+:3];
        ae_alu_addr_lo = ae_alu_addr_lo | sl_addr_lo[al*12+:LO_W];
        ae_alu_cbuf    = ae_alu_cbuf | sl_cbuf[al*256+:256];
        ae_alu_vbuf    = ae_alu_vbuf | sl_vbuf[al*128+:128];
      end
    end
  end

  assign sl_alu_issue = ae_alu_gnt_valid ? ae_alu_gnt : {NUM_SLOTS{1'b0}};

  integer wb;
  always @(*) begin
    for (wb = 0; wb < NUM_SLOTS; wb = wb + 1) begin
      sl_alu_wb[wb] = ae_alu_wb_valid && (ae_alu_wb_slot == wb[SLOT_W-1:0]);
    end
  end

  hk_atomic_dp #(
      .DATA_W(DATA_W),
      .NCH   (NCH),
      .VCH   (VCH),
      .LO_W  (LO_W),
      .SLOT_W(SLOT_W)
  ) u_dp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .w_data_i    (s_w_payload_i[HK_W_DATA_LSB+:DATA_W]),
      .w_addr_lo_i (ae_w_addr_lo),
      .w_osz_i     (ae_w_osz),
      .w_idx_i     (ae_wcap_idx),
      .wcap_data_o (ae_wcap_data),
      .wcap_chunk_o(ae_wcap_chunk),
      .r_data_i    (m_r_payload_i[HK_R_DATA_LSB+:DATA_W]),
      .r_addr_lo_i (ae_r_addr_lo),
      .r_isz_i     (ae_r_isz),
      .r_idx_i     (ae_r_idx),
      .rcap_data_o (ae_rcap_data),
      .rcap_chunk_o(ae_rcap_chunk),
      .issue_i     (ae_alu_gnt_valid),
      .issue_slot_i(ae_alu_gnt_idx),
      .op_i        (ae_alu_op),
      .isz_i       (ae_alu_isz),
      .osz_i       (ae_alu_osz),
      .addr_lo_i   (ae_alu_addr_lo),
      .cbuf_i      (ae_alu_cbuf),
      .vbuf_i      (ae_alu_vbuf),
      .match_o     (ae_alu_match),
      .imm_data_o  (ae_alu_imm),
      .wb_valid_o  (ae_alu_wb_valid),
      .wb_slot_o   (ae_alu_wb_slot),
      .wb_data_o   (ae_alu_wb_data),
      .o_res_i     (ae_o_res),
      .o_addr_lo_i (ae_o_addr_lo),
      .o_isz_i     (ae_o_isz),
      .o_nb2_i     (ae_o_nb2),
      .o_idx_i     (ae_wout_idx),
      .o_data_o    (ae_eng_w_data),
      .o_strb_o    (ae_eng_w_strb)
  );

  // ---------------------------------------------------------------------------------------
  // The slots.
  // ---------------------------------------------------------------------------------------
  genvar s;
  generate
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin : g_slot
      hk_atomic_slot #(
          .FID_W   (FID_W),
          .ADDR_W  (ADDR_W),
          .DATA_W  (DATA_W),
          .USER_W  (USER_W),
          .MGR_ID_W(MGR_ID_W),
          .TRK_RD  (TRK_RD),
          .TRK_WR  (TRK_WR),
          .MPARK   (MPARK),
          .NCH     (NCH),
          .VCH     (VCH),
          .AX_W    (HK_AX_W)
      ) u_slot (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .alloc_i       (sl_alloc[s]),
          .alloc_legal_i (ae_t_legal),
          .alloc_fid_i   (s_aw_id_i),
          .alloc_ax_i    (s_aw_payload_i),
          .alloc_isz_i   (ae_t_isz),
          .alloc_osz_i   (ae_t_osz),
          .alloc_nb2_i   (ae_t_nb2),
          .alloc_rn_m1_i (ae_t_rn_m1),
          .alloc_lk_lo_i (ae_t_lk_lo),
          .alloc_lk_hi_i (ae_t_lk_hi),
          .take_i        (sl_take[s]),
          .trk_rd_ovl_i  (trk_rd_ovl_i),
          .trk_wr_ovl_i  (trk_wr_ovl_i),
          .trk_rd_free_i (trk_rd_free_i),
          .trk_wr_free_i (trk_wr_free_i),
          .trk_rd_prev_i (trk_rd_prev_i),
          .mpk_ovl_i     (ae_mpk_ovl),
          .mpk_fwd_i     (mon_pk_fwd_i),
          .wcap_i        (sl_wcap[s]),
          .wcap_last_i   (ae_s_w_last),
          .wcap_data_i   (ae_wcap_data),
          .wcap_chunk_i  (ae_wcap_chunk),
          .ar_req_o      (sl_ar_req[s]),
          .ar_ack_i      (sl_ar_ack[s]),
          .rd_wait_o     (sl_rd_wait[s]),
          .rbeat_o       (sl_rbeat[s]),
          .rcap_i        (sl_rcap[s]),
          .rcap_last_i   (m_r_payload_i[HK_R_LAST_LSB]),
          .rcap_resp_i   (ae_r_resp),
          .rcap_data_i   (ae_rcap_data),
          .rcap_chunk_i  (ae_rcap_chunk),
          .alu_req_o     (sl_alu_req[s]),
          .alu_issue_i   (sl_alu_issue[s]),
          .alu_match_i   (ae_alu_match),
          .alu_imm_data_i(ae_alu_imm),
          .alu_wb_i      (sl_alu_wb[s]),
          .alu_wb_data_i (ae_alu_wb_data),
          .aw_req_o      (sl_aw_req[s]),
          .aw_ack_i      (sl_aw_ack[s]),
          .wout_last_i   (sl_wout_last[s]),
          .b_wait_o      (sl_b_wait[s]),
          .b_fwd_i       (sl_b_fwd[s]),
          .rgen_valid_o  (sl_rgen_valid[s]),
          .rgen_last_o   (sl_rgen_last[s]),
          .rgen_ack_i    (sl_rgen_ack[s]),
          .bgen_valid_o  (sl_bgen_valid[s]),
          .bgen_resp_o   (sl_bgen_resp[s*2+:2]),
          .bgen_ack_i    (sl_bgen_ack[s]),
          .free_o        (sl_free[s]),
          .rsv_o         (sl_rsv[s]),
          .lock_on_o     (sl_lock_on[s]),
          .lock_page_o   (sl_lock_page[s*PG_W+:PG_W]),
          .lock_lo_o     (sl_lock_lo[s*12+:12]),
          .lock_hi_o     (sl_lock_hi[s*12+:12]),
          .fid_o         (sl_fid[s*FID_W+:FID_W]),
          .ret_o         (sl_ret[s]),
          .eng_ax_o      (sl_eng_ax[s*HK_AX_W+:HK_AX_W]),
          .op_o          (sl_op[s*6+:6]),
          .isz_o         (sl_isz[s*3+:3]),
          .osz_o         (sl_osz[s*3+:3]),
          .addr_lo_o     (sl_addr_lo[s*12+:12]),
          .nb2_o         (sl_nb2[s]),
          .cbuf_o        (sl_cbuf[s*256+:256]),
          .vbuf_o        (sl_vbuf[s*128+:128])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Control registers.
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ae_aw_pend_q <= 1'b0;
    end else begin
      ae_aw_pend_q <= ae_aw_pend_d;
    end
  end

endmodule

`default_nettype wire
