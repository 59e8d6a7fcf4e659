// hk_excl_mon: exclusive monitor for a subordinate without native exclusive support.
// Function: NUM_MON monitors {pair, start, span, age, failed}. A legal exclusive read is parked
// (PARK entries) with the tracker's snapshot of the older overlapping writes, forwarded when
// they have retired, and arms its pair's monitor at that forward; later reads pass it except
// those of its fabric ID; its R beats (the first burst of its ID after the older ones) get
// EXOKAY. An exclusive write is decided when no clear is pending: a passing one is forwarded
// and gets EXOKAY on its B; a failing one is not forwarded, its W beats are drained and its
// OKAY B is made here in per-ID order (hk_excl_wrec). Every forwarded write clears the
// monitors and parked exclusive reads it overlaps (hk_excl_clr). Replacement spares monitors
// armed less than PROT cycles ago; the liveness rule orders failed pairs by first failure and
// holds a failing B while an earlier pair's claim lasts, up to a cap. clr_evt_o: a reservation
// lost to another manager. pk_*_o: the parked reads not yet forwarded, their page ranges and
// the entry forwarded in each cycle, for the atomic engine (atomics wait for older parked reads).
// Latency: AW, AR, W combinational; B one cycle (register after the merge); R wires (R_REG 0)
// or one cycle; a write's clear applies two cycles after its forward.
// Handshakes: valid/ready streams; m_aw and m_ar requests stay presented until taken.
// Requests leave with AxLOCK 0: the subordinate sees normal accesses.
// Parameters: FID_W = MGR_IDX_W + 1 + RID_W; MGR_ID_W 1..32; ADDR_W 16..64; DATA_W a power of
// two 32..1024; USER_W 1..64; NUM_MGR 1..2^MGR_IDX_W; NUM_MON 1..64; TRK_RD, TRK_WR 1..64;
// PARK, XW_MAX 1..16; WQ_DEPTH >= 1; PROT, HOLD 1..65535; R_REG 0 or 1.
`default_nettype none

module hk_excl_mon #(
    parameter integer FID_W     = 4,
    parameter integer MGR_IDX_W = 1,
    parameter integer RID_W     = 2,
    parameter integer MGR_ID_W  = 4,
    parameter integer ADDR_W    = 32,
    parameter integer DATA_W    = 64,
    parameter integer USER_W    = 2,
    parameter integer NUM_MGR   = 2,
    parameter integer NUM_MON   = 2,
    parameter integer TRK_RD    = 8,
    parameter integer TRK_WR    = 8,
    parameter integer PARK      = 4,
    parameter integer XW_MAX    = 4,
    parameter integer WQ_DEPTH  = 8,
    parameter integer PROT      = 512,
    parameter integer HOLD      = 512,
    parameter integer R_REG     = 0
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
    // In-flight tracker
    trk_ar_wr_ovl_i,
    trk_ar_rd_fid_i,
    trk_aw_wr_fid_i,
    trk_wr_free_i,
    // Park, for the atomic engine
    pk_wait_o,
    pk_fwd_o,
    pk_page_o,
    pk_lo_o,
    pk_hi_o,
    pk_wild_o,
    // Events
    clr_evt_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"

  // Derived widths. Values from legal parameters, so that an illegal one reaches its check.
  localparam integer NUM_MON_C = (NUM_MON > 1) ? NUM_MON : 1;
  localparam integer PARK_C = (PARK > 1) ? PARK : 1;
  localparam integer XW_MAX_C = (XW_MAX > 1) ? XW_MAX : 1;
  localparam integer TRK_RD_C = (TRK_RD > 1) ? TRK_RD : 1;
  localparam integer TRK_WR_C = (TRK_WR > 1) ? TRK_WR : 1;
  localparam integer NUM_MGR_C = (NUM_MGR > 1) ? NUM_MGR : 1;
  localparam integer MON_IDX_W = (NUM_MON_C > 1) ? $clog2(NUM_MON_C) : 1;
  localparam integer XW_IDX_W = (XW_MAX_C > 1) ? $clog2(XW_MAX_C) : 1;
  localparam integer AHEAD_W = $clog2(TRK_RD_C + PARK_C + 1);
  localparam integer XW_CNT_W = $clog2(TRK_WR_C + 1);
  localparam integer SPAN_W = 15;  // bytes - 1 of a burst: 256 beats of up to 128 bytes
  localparam integer MSPAN_W = 7;  // bytes - 1 of an exclusive: up to 128 bytes
  localparam integer FID_MGR_LSB = RID_W + 1;  // manager index field of the fabric ID
  localparam integer WQ_W = 1 + XW_IDX_W;  // W-order entry: {record, drop}
  localparam integer R_SLC_W = HK_R_W + FID_W;
  localparam integer R_MODE = (R_REG != 0) ? HK_SLICE_FULL : HK_SLICE_BYPASS;
  localparam [AHEAD_W-1:0] AHEAD_ONE = {{(AHEAD_W - 1) {1'b0}}, 1'b1};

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
  output wire [HK_AX_W-1:0] m_aw_payload_o;  // AX payload (AxLOCK 0)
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
  output wire [HK_AX_W-1:0] m_ar_payload_o;  // AX payload (AxLOCK 0)
  // Downstream R
  input wire m_r_valid_i;  // R beat valid
  output wire m_r_ready_o;  // R beat taken
  input wire [FID_W-1:0] m_r_id_i;  // fabric ID
  input wire [HK_R_W-1:0] m_r_payload_i;  // R payload
  // In-flight tracker (query results for the requests at s_ar and s_aw; retiring entries)
  input wire [TRK_WR_C-1:0] trk_ar_wr_ovl_i;  // write entries overlapping the s_ar read
  input wire [TRK_RD_C-1:0] trk_ar_rd_fid_i;  // read entries with the s_ar read's fabric ID
  input wire [TRK_WR_C-1:0] trk_aw_wr_fid_i;  // write entries with the s_aw write's fabric ID
  input wire [TRK_WR_C-1:0] trk_wr_free_i;  // write entries retiring in this cycle
  // Park, for the atomic engine
  output wire [PARK_C-1:0] pk_wait_o;  // entries holding a read not yet forwarded (registers)
  output wire [PARK_C-1:0] pk_fwd_o;  // entry forwarded in this cycle (one-hot or zero)
  output wire [PARK_C*(ADDR_W-12)-1:0] pk_page_o;  // per entry: its read's 4 KiB page
  output wire [PARK_C*12-1:0] pk_lo_o;  // per entry: first byte offset of its range
  output wire [PARK_C*12-1:0] pk_hi_o;  // per entry: last byte offset of its range
  output wire [PARK_C-1:0] pk_wild_o;  // per entry: its range leaves its page
  // Events
  output wire [NUM_MGR_C-1:0] clr_evt_o;  // one cycle: that manager's reservation was lost

  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  generate
    if ((MGR_IDX_W < 1) || (RID_W < 1) || (FID_W != MGR_IDX_W + 1 + RID_W)) begin : g_err_fid_w
      initial begin
        $display("ERROR: hk_excl_mon: FID_W = %0d must be MGR_IDX_W + 1 + RID_W (%0d, %0d >= 1)",
                 FID_W, MGR_IDX_W, RID_W);
        $finish;
      end
    end
    if ((MGR_ID_W < 1) || (MGR_ID_W > 32)) begin : g_err_mgr_id_w
      initial begin
        $display("ERROR: hk_excl_mon: MGR_ID_W = %0d must be 1..32", MGR_ID_W);
        $finish;
      end
    end
    if ((ADDR_W < 16) || (ADDR_W > 64)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_excl_mon: ADDR_W = %0d must be 16..64", ADDR_W);
        $finish;
      end
    end
    if ((DATA_W < 32) || (DATA_W > 1024) || ((DATA_W & (DATA_W - 1)) != 0)) begin : g_err_data_w
      initial begin
        $display("ERROR: hk_excl_mon: DATA_W = %0d must be a power of two, 32..1024", DATA_W);
        $finish;
      end
    end
    if ((USER_W < 1) || (USER_W > 64)) begin : g_err_user_w
      initial begin
        $display("ERROR: hk_excl_mon: USER_W = %0d must be 1..64", USER_W);
        $finish;
      end
    end
    if ((NUM_MGR < 1) || (NUM_MGR > (1 << MGR_IDX_W))) begin : g_err_num_mgr
      initial begin
        $display("ERROR: hk_excl_mon: NUM_MGR = %0d must be 1..2^MGR_IDX_W", NUM_MGR);
        $finish;
      end
    end
    if ((NUM_MON < 1) || (NUM_MON > 64)) begin : g_err_num_mon
      initial begin
        $display("ERROR: hk_excl_mon: NUM_MON = %0d must be 1..64", NUM_MON);
        $finish;
      end
    end
    if ((TRK_RD < 1) || (TRK_RD > 64) || (TRK_WR < 1) || (TRK_WR > 64)) begin : g_err_trk
      initial begin
        $display("ERROR: hk_excl_mon: TRK_RD %0d, TRK_WR %0d must be 1..64", TRK_RD, TRK_WR);
        $finish;
      end
    end
    if ((PARK < 1) || (PARK > 16) || (XW_MAX < 1) || (XW_MAX > 16) || (WQ_DEPTH < 1))
    begin : g_err_depths
      initial begin
        $display("ERROR: hk_excl_mon: PARK %0d, XW_MAX %0d must be 1..16, WQ_DEPTH %0d >= 1", PARK,
                 XW_MAX, WQ_DEPTH);
        $finish;
      end
    end
    if ((PROT < 1) || (PROT > 65535) || (HOLD < 1) || (HOLD > 65535)) begin : g_err_times
      initial begin
        $display("ERROR: hk_excl_mon: PROT %0d, HOLD %0d must be 1..65535", PROT, HOLD);
        $finish;
      end
    end
    if ((R_REG != 0) && (R_REG != 1)) begin : g_err_r_reg
      initial begin
        $display("ERROR: hk_excl_mon: R_REG = %0d must be 0 or 1", R_REG);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Burst geometry (a case table and a shift).
  // ---------------------------------------------------------------------------------------
  function [SPAN_W-1:0] xm_size_mask;
    input [HK_SIZE_W-1:0] size;
    begin
      case (size)
        3'd0: xm_size_mask = 15'h0000;
        3'd1: xm_size_mask = 15'h0001;
        3'd2: xm_size_mask = 15'h0003;
        3'd3: xm_size_mask = 15'h0007;
        3'd4: xm_size_mask = 15'h000F;
        3'd5: xm_size_mask = 15'h001F;
        3'd6: xm_size_mask = 15'h003F;
        default: xm_size_mask = 15'h007F;
      endcase
    end
  endfunction

  // Total bytes - 1 of a burst: (len + 1) * 2^size - 1 = (len << size) | (2^size - 1).
  function [SPAN_W-1:0] xm_burst_span;
    input [HK_LEN_W-1:0] len;
    input [HK_SIZE_W-1:0] size;
    begin
      xm_burst_span = ({7'd0, len} << size) | xm_size_mask(size);
    end
  endfunction

  // The rules for an exclusive access: 1, 2, 4, 8 or 16 beats, a power of two bytes up to 128,
  // the address aligned to the bytes, not FIXED with more than one beat.
  function xm_excl_legal;
    input [SPAN_W-1:0] addr_lo;
    input [HK_LEN_W-1:0] len;
    input [HK_SIZE_W-1:0] size;
    input [HK_BURST_W-1:0] burst;
    reg [SPAN_W-1:0] span;
    reg len_ok;
    begin
      span = xm_burst_span(len, size);
      len_ok = (len == 8'd0) || (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
      xm_excl_legal = len_ok && (span[SPAN_W-1:MSPAN_W] == 8'd0) && ((addr_lo & span) == 15'd0) &&
          !((burst == HK_BURST_FIXED) && (len != 8'd0));
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Request fields. Every function is called unconditionally into a wire (read_slang makes
  // latches of the variables of a function called under a condition).
  // ---------------------------------------------------------------------------------------
  wire [SPAN_W-1:0] xm_ar_addr_lo = s_ar_payload_i[HK_AX_ADDR_LSB+:SPAN_W];
  wire [HK_LEN_W-1:0] xm_ar_len = s_ar_payload_i[HK_AX_LEN_LSB+:HK_LEN_W];
  wire [HK_SIZE_W-1:0] xm_ar_size = s_ar_payload_i[HK_AX_SIZE_LSB+:HK_SIZE_W];
  wire [HK_BURST_W-1:0] xm_ar_burst = s_ar_payload_i[HK_AX_BURST_LSB+:HK_BURST_W];
  wire xm_ar_legal = xm_excl_legal(xm_ar_addr_lo, xm_ar_len, xm_ar_size, xm_ar_burst);
  wire xm_ar_xarm = s_ar_payload_i[HK_AX_LOCK_LSB] && xm_ar_legal;
  wire [SPAN_W-1:0] xm_ar_span_unused = xm_burst_span(xm_ar_len, xm_ar_size);

  wire [ADDR_W-1:0] xm_aw_addr = s_aw_payload_i[HK_AX_ADDR_LSB+:ADDR_W];
  wire [HK_LEN_W-1:0] xm_aw_len = s_aw_payload_i[HK_AX_LEN_LSB+:HK_LEN_W];
  wire [HK_SIZE_W-1:0] xm_aw_size = s_aw_payload_i[HK_AX_SIZE_LSB+:HK_SIZE_W];
  wire [HK_BURST_W-1:0] xm_aw_burst = s_aw_payload_i[HK_AX_BURST_LSB+:HK_BURST_W];
  wire [MGR_IDX_W-1:0] xm_aw_mgr = s_aw_id_i[FID_MGR_LSB+:MGR_IDX_W];
  wire [MGR_ID_W-1:0] xm_aw_mid = s_aw_payload_i[HK_AX_MID_LSB+:MGR_ID_W];
  wire xm_aw_x = s_aw_payload_i[HK_AX_LOCK_LSB];
  wire xm_aw_legal = xm_excl_legal(xm_aw_addr[SPAN_W-1:0], xm_aw_len, xm_aw_size, xm_aw_burst);
  wire [SPAN_W-1:0] xm_aw_span_unused = xm_burst_span(xm_aw_len, xm_aw_size);
  wire [MSPAN_W-1:0] xm_aw_span = xm_aw_span_unused[MSPAN_W-1:0];

  // ---------------------------------------------------------------------------------------
  // Monitor registers (flattened, monitor i at [i*W +: W]) and park registers (entry e).
  // ---------------------------------------------------------------------------------------
  // Monitor outputs (hk_excl_mons) and the park entries' pairs.
  wire [NUM_MON_C*ADDR_W-1:0] xm_mon_start;
  wire [NUM_MON_C*MSPAN_W-1:0] xm_mon_span;
  wire [PARK_C-1:0] xm_pk_mon_ok;  // a monitor can be armed for entry e
  wire [NUM_MON_C-1:0] xm_xw_pair;  // monitors holding the s_aw write's pair
  wire [NUM_MON_C-1:0] xm_xw_ahead;  // claims ahead of it that overlap it
  wire [NUM_MON_C-1:0] xm_mon_claim;  // monitors that claim (liveness rule)
  reg [PARK_C-1:0] xm_pk_wait;  // exclusive entries parked, not forwarded, not lost
  wire xm_xw_pass_now;  // the s_aw exclusive write would pass
  wire xm_xw_leave_now;  // its pair's armed monitor does not match it (the pair leaves)
  wire xm_epoch;  // hold epoch boundary (paces the cap of a held failing B)
  wire [MON_IDX_W-1:0] xm_arm_idx;  // monitor armed by the forwarded entry
  wire [NUM_MGR_C-1:0] xm_mon_evt;  // monitor events (combinational)
  reg [PARK_C*MGR_IDX_W-1:0] xm_pk_mgr;
  reg [PARK_C*MGR_ID_W-1:0] xm_pk_mid;


  wire xm_arm;  // a parked exclusive read is forwarded: it arms a monitor
  reg xm_arm_lost;  // ... and was overlapped by a younger write
  reg [MSPAN_W-1:0] xm_arm_span;  // ... its bytes - 1

  reg [PARK_C-1:0] xm_pk_v_q;  // entry in use
  reg [PARK_C-1:0] xm_pk_v_d;
  reg [PARK_C-1:0] xm_pk_fwd_q;  // exclusive entry forwarded, its R beats awaited
  reg [PARK_C-1:0] xm_pk_fwd_d;
  reg [PARK_C-1:0] xm_pk_x_q;  // legal exclusive read
  reg [PARK_C-1:0] xm_pk_x_d;
  reg [PARK_C-1:0] xm_pk_fresh_q;  // first cycle in the park: clears are of older writes
  reg [PARK_C-1:0] xm_pk_fresh_d;
  reg [PARK_C-1:0] xm_pk_lost_q;  // overlapped by a younger write while parked
  reg [PARK_C-1:0] xm_pk_lost_d;
  reg [PARK_C*FID_W-1:0] xm_pk_fid_q;
  reg [PARK_C*HK_AX_W-1:0] xm_pk_ax_q;
  reg [PARK_C*MSPAN_W-1:0] xm_pk_span_q;
  reg [PARK_C*MON_IDX_W-1:0] xm_pk_mon_q;  // monitor armed at the forward
  reg [PARK_C*TRK_WR_C-1:0] xm_pk_swr_q;  // older overlapping writes not yet retired
  reg [PARK_C*TRK_WR_C-1:0] xm_pk_swr_d;
  reg [PARK_C*PARK_C-1:0] xm_pk_dep_q;  // older parked entries of its ID
  reg [PARK_C*PARK_C-1:0] xm_pk_dep_d;
  reg [PARK_C*AHEAD_W-1:0] xm_pk_ahead_q;  // bursts of its ID that return before its own
  reg [PARK_C*12-1:0] xm_pk_lo_q;  // range in the page, for the atomic engine
  reg [PARK_C*12-1:0] xm_pk_hi_q;
  reg [PARK_C-1:0] xm_pk_wild_q;
  reg [PARK_C*AHEAD_W-1:0] xm_pk_ahead_d;
  reg [PARK_C-1:0] xm_pk_rr_q;  // forward pointer: entries at or above it
  reg [PARK_C-1:0] xm_pk_rr_d;
  reg xm_pk_pres_q;  // a park entry is presented on m_ar and not taken
  reg [PARK_C-1:0] xm_pk_pres_1h_q;  // that entry
  reg xm_ar_pres_q;  // a pass-through read is presented on m_ar and not taken

  // ---------------------------------------------------------------------------------------
  // Clear pipeline.
  // ---------------------------------------------------------------------------------------
  wire xm_aw_fwd;
  wire xm_clr_busy;
  wire [NUM_MON_C-1:0] xm_clr_mon;
  wire [PARK_C-1:0] xm_clr_park_raw;
  wire [MGR_IDX_W-1:0] xm_clr_mgr;
  reg [PARK_C*ADDR_W-1:0] xm_pk_start;

  always @(*) begin : p_pk_start
    integer e;
    for (e = 0; e < PARK_C; e = e + 1) begin
      xm_pk_start[e*ADDR_W+:ADDR_W] = xm_pk_ax_q[e*HK_AX_W+HK_AX_ADDR_LSB+:ADDR_W];
    end
  end

  hk_excl_clr #(
      .MGR_IDX_W(MGR_IDX_W),
      .ADDR_W   (ADDR_W),
      .NUM_MON  (NUM_MON_C),
      .PARK     (PARK_C)
  ) u_clr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .aw_fwd_i    (xm_aw_fwd),
      .aw_addr_i   (xm_aw_addr),
      .aw_len_i    (xm_aw_len),
      .aw_size_i   (xm_aw_size),
      .aw_burst_i  (xm_aw_burst),
      .aw_mgr_i    (xm_aw_mgr),
      .mon_start_i (xm_mon_start),
      .mon_span_i  (xm_mon_span),
      .park_start_i(xm_pk_start),
      .park_span_i (xm_pk_span_q),
      .busy_o      (xm_clr_busy),
      .hit_mon_o   (xm_clr_mon),
      .hit_park_o  (xm_clr_park_raw),
      .wr_mgr_o    (xm_clr_mgr)
  );

  // A clear marks a parked, not yet forwarded exclusive read lost, except in its first cycle.
  wire [PARK_C-1:0] xm_clr_park = xm_clr_park_raw & xm_pk_v_q & xm_pk_x_q & ~xm_pk_fwd_q &
      ~xm_pk_fresh_q;

  // ---------------------------------------------------------------------------------------
  // AW: normal writes pass combinationally; an exclusive write is decided (registered), then
  // forwarded (pass) or accepted and dropped (fail) in a later cycle.
  // ---------------------------------------------------------------------------------------
  reg xm_xd_q;  // decision registered for the exclusive write at s_aw
  reg xm_xd_d;
  reg xm_xd_pass_q;
  reg xm_xd_leave_q;  // its decision: its pair leaves the failed pairs
  reg [NUM_MON_C-1:0] xm_xd_pair_q;
  reg [NUM_MON_C-1:0] xm_xd_blk_q;  // its decision: the claims ahead of it (fail)
  wire xm_pk_x_pres;  // an exclusive park entry is presented on m_ar and not taken
  wire xm_wq_in_ready;
  wire xm_xw_room;
  wire [XW_IDX_W-1:0] xm_xw_idx;
  reg xm_xw_acted_q;  // an exclusive write acted in the previous cycle
  // Not in the cycle after an act, so that a ready exclusive read gets a cycle to be forwarded
  // between back-to-back exclusive writes. Not in a cycle in which an exclusive read may be
  // taken into the park, and no exclusive read is taken from the decision to the act: a
  // decision sees the claims of every read taken before the write is ordered (liveness rule).
  wire xm_ar_lock = s_ar_valid_i && s_ar_payload_i[HK_AX_LOCK_LSB];
  wire xm_ar_x_take = xm_ar_lock && !(&xm_pk_v_q);
  wire xm_xw_decide = s_aw_valid_i && xm_aw_x && !xm_xd_q && !xm_clr_busy && !xm_pk_x_pres &&
      !xm_xw_acted_q && !xm_ar_x_take;
  wire xm_aw_norm_go = !xm_aw_x && xm_wq_in_ready;
  wire xm_aw_pass_go = xm_aw_x && xm_xd_q && xm_xd_pass_q && xm_wq_in_ready && xm_xw_room;
  wire xm_aw_fail_go = xm_aw_x && xm_xd_q && !xm_xd_pass_q && xm_wq_in_ready && xm_xw_room;
  reg [HK_AX_W-1:0] xm_m_aw_payload;

  assign m_aw_valid_o = s_aw_valid_i && (xm_aw_norm_go || xm_aw_pass_go);
  assign s_aw_ready_o = ((xm_aw_norm_go || xm_aw_pass_go) && m_aw_ready_i) || xm_aw_fail_go;
  assign m_aw_id_o = s_aw_id_i;
  always @(*) begin
    xm_m_aw_payload = s_aw_payload_i;
    xm_m_aw_payload[HK_AX_LOCK_LSB] = HK_LOCK_NORMAL;
  end
  assign m_aw_payload_o = xm_m_aw_payload;

  wire xm_aw_hs = s_aw_valid_i && s_aw_ready_o;
  assign xm_aw_fwd = m_aw_valid_o && m_aw_ready_i;
  wire xm_xw_act = xm_aw_hs && xm_aw_x;  // the exclusive write passes or fails now

  always @(*) begin
    xm_xd_d = xm_xd_q;
    if (xm_xw_decide) begin
      xm_xd_d = 1'b1;
    end else if (xm_xw_act) begin
      xm_xd_d = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (xm_xw_decide) begin
      xm_xd_pass_q  <= xm_xw_pass_now;
      xm_xd_leave_q <= xm_xw_leave_now;
      xm_xd_pair_q  <= xm_xw_pair;
      xm_xd_blk_q   <= xm_xw_ahead;
    end
  end

  // ---------------------------------------------------------------------------------------
  // W: in AW order; a failing exclusive write's beats are taken and dropped.
  // ---------------------------------------------------------------------------------------
  wire xm_wq_valid;
  wire [WQ_W-1:0] xm_wq_head;
  wire xm_wq_drop = xm_wq_head[0];
  wire [XW_IDX_W-1:0] xm_wq_rec = xm_wq_head[1+:XW_IDX_W];
  wire xm_w_last = s_w_payload_i[HK_W_LAST_LSB];
  wire xm_w_hs = s_w_valid_i && s_w_ready_o;
  wire xm_wq_pop = xm_w_hs && xm_w_last;
  (* unused *)
  wire [$clog2(WQ_DEPTH+1)-1:0] xm_wq_count_unused;  // fill level, not needed

  hk_fifo_sync #(
      .W    (WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (xm_aw_hs),
      .in_ready_o (xm_wq_in_ready),
      .in_data_i  ({xm_xw_idx, xm_aw_x && !xm_xd_pass_q}),
      .out_valid_o(xm_wq_valid),
      .out_ready_i(xm_wq_pop),
      .out_data_o (xm_wq_head),
      .count_o    (xm_wq_count_unused)
  );

  assign s_w_ready_o   = xm_wq_valid && (xm_wq_drop || m_w_ready_i);
  assign m_w_valid_o   = s_w_valid_i && xm_wq_valid && !xm_wq_drop;
  assign m_w_payload_o = s_w_payload_i;

  // ---------------------------------------------------------------------------------------
  // Exclusive-write records and the B merge.
  // ---------------------------------------------------------------------------------------
  hk_excl_wrec #(
      .FID_W  (FID_W),
      .TRK_WR (TRK_WR_C),
      .XW_MAX (XW_MAX_C),
      .NUM_MON(NUM_MON_C),
      .IDX_W  (XW_IDX_W),
      .CNT_W  (XW_CNT_W)
  ) u_wrec (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (xm_xw_act),
      .alloc_pass_i(xm_xd_pass_q),
      .alloc_fid_i (s_aw_id_i),
      .alloc_snap_i(trk_aw_wr_fid_i),
      .alloc_blk_i (xm_xd_blk_q),
      .room_o      (xm_xw_room),
      .alloc_idx_o (xm_xw_idx),
      .wdone_i     (xm_wq_pop && xm_wq_drop),
      .wdone_idx_i (xm_wq_rec),
      .claim_i     (xm_mon_claim),
      .epoch_i     (xm_epoch),
      .m_b_valid_i (m_b_valid_i),
      .m_b_ready_o (m_b_ready_o),
      .m_b_id_i    (m_b_id_i),
      .m_b_resp_i  (m_b_resp_i),
      .s_b_valid_o (s_b_valid_o),
      .s_b_ready_i (s_b_ready_i),
      .s_b_id_o    (s_b_id_o),
      .s_b_resp_o  (s_b_resp_o)
  );

  // ---------------------------------------------------------------------------------------
  // AR: park or pass. A read parks when it is a legal exclusive or has the fabric ID of a
  // parked entry not yet forwarded.
  // ---------------------------------------------------------------------------------------
  reg [ PARK_C-1:0] xm_pk_same;  // parked, not forwarded, with the s_ar read's fabric ID
  reg [ PARK_C-1:0] xm_pk_ins_1h;  // lowest free entry
  reg [AHEAD_W-1:0] xm_pk_same_cnt;
  reg [ PARK_C-1:0] xm_pk_ready;  // may be forwarded

  always @(*) begin : p_pk_same
    integer e;
    integer j;
    reg lower;
    xm_pk_same_cnt = {AHEAD_W{1'b0}};
    for (e = 0; e < PARK_C; e = e + 1) begin
      xm_pk_same[e] = xm_pk_v_q[e] && !xm_pk_fwd_q[e] && (xm_pk_fid_q[e*FID_W+:FID_W] == s_ar_id_i);
      if (xm_pk_same[e]) begin
        xm_pk_same_cnt = xm_pk_same_cnt + AHEAD_ONE;
      end
      lower = 1'b0;
      for (j = 0; j < e; j = j + 1) begin
        lower = lower || !xm_pk_v_q[j];
      end
      xm_pk_ins_1h[e] = !xm_pk_v_q[e] && !lower;
    end
  end

  // Reads of the s_ar read's fabric ID below (the tracker's query result; an entry that retires
  // in this cycle is not in it).
  reg [AHEAD_W-1:0] xm_ar_rd_cnt;

  always @(*) begin : p_ar_rd_cnt
    integer i;
    xm_ar_rd_cnt = {AHEAD_W{1'b0}};
    for (i = 0; i < TRK_RD_C; i = i + 1) begin
      xm_ar_rd_cnt = xm_ar_rd_cnt + {{(AHEAD_W - 1) {1'b0}}, trk_ar_rd_fid_i[i]};
    end
  end

  // Ready entries, from registers only: an exclusive entry is not ready while a decision is
  // registered (xm_xd_q); in the cycle of a decision, below, a picked exclusive entry is not
  // presented. So the choice of the m_ar source and the entry (and the m_ar payload select)
  // does not wait for the s_aw write's decision, which comes through the atomic engine's AW
  // lock compare; only the valid of a picked exclusive entry does.
  always @(*) begin : p_pk_ready
    integer e;
    for (e = 0; e < PARK_C; e = e + 1) begin
      xm_pk_ready[e] = xm_pk_v_q[e] && !xm_pk_fwd_q[e] &&
          (xm_pk_swr_q[e*TRK_WR_C+:TRK_WR_C] == {TRK_WR_C{1'b0}}) &&
          (xm_pk_dep_q[e*PARK_C+:PARK_C] == {PARK_C{1'b0}}) &&
          (!xm_pk_x_q[e] || (xm_pk_mon_ok[e] && !xm_xd_q));
    end
  end

  wire [PARK_C-1:0] xm_pk_pick_1h;
  (* unused *)
  wire [PARK_C-1:0] xm_pk_pick_above_unused;  // the pointer follows the forwarded entry

  hk_rr_pick #(
      .N(PARK_C)
  ) u_park_pick (
      .req_i  (xm_pk_ready),
      .mask_i (xm_pk_rr_q),
      .gnt_o  (xm_pk_pick_1h),
      .above_o(xm_pk_pick_above_unused)
  );

  // The park is the m_ar source with a held entry, else with a ready one unless a pass-through
  // read is held (xm_pk_src, from registers). It presents its entry unless that is a picked
  // exclusive entry in the cycle of an exclusive write's decision: a forward arms a monitor,
  // and a decision must see every arm before it (liveness rule); the entry waits for the cycle
  // after the act, and no pass-through read takes m_ar in the blocked cycle.
  wire xm_pk_src = xm_pk_pres_q || (!xm_ar_pres_q && (|xm_pk_ready));
  wire [PARK_C-1:0] xm_pk_sel_1h = xm_pk_pres_q ? xm_pk_pres_1h_q : xm_pk_pick_1h;
  wire xm_pk_pick_x = |(xm_pk_pick_1h & xm_pk_x_q);
  wire xm_pk_sel_valid = xm_pk_pres_q ||
      (!xm_ar_pres_q && (|xm_pk_ready) && !(xm_pk_pick_x && xm_xw_decide));
  wire xm_ar_park = xm_ar_xarm || (|xm_pk_same);
  wire xm_pk_room = !(&xm_pk_v_q) && !(xm_ar_lock && xm_xd_q);
  wire xm_ar_ins = s_ar_valid_i && xm_ar_park && xm_pk_room;
  wire xm_pk_fwd_hs = xm_pk_sel_valid && m_ar_ready_i;
  reg [FID_W-1:0] xm_pk_sel_fid;
  reg [HK_AX_W-1:0] xm_pk_sel_ax;
  reg [PARK_C-1:0] xm_pk_sel_above;

  always @(*) begin : p_pk_sel
    integer e;
    integer j;
    xm_pk_sel_fid = {FID_W{1'b0}};
    xm_pk_sel_ax  = {HK_AX_W{1'b0}};
    for (e = 0; e < PARK_C; e = e + 1) begin
      if (xm_pk_sel_1h[e]) begin
        xm_pk_sel_fid = xm_pk_sel_fid | xm_pk_fid_q[e*FID_W+:FID_W];
        xm_pk_sel_ax  = xm_pk_sel_ax | xm_pk_ax_q[e*HK_AX_W+:HK_AX_W];
      end
      xm_pk_sel_above[e] = 1'b0;
      for (j = 0; j < e; j = j + 1) begin
        xm_pk_sel_above[e] = xm_pk_sel_above[e] | xm_pk_sel_1h[j];
      end
    end
  end

  reg [HK_AX_W-1:0] xm_m_ar_payload;

  assign m_ar_valid_o = xm_pk_sel_valid || (s_ar_valid_i && !xm_ar_park && !xm_pk_src);
  assign s_ar_ready_o = xm_ar_park ? xm_pk_room : (m_ar_ready_i && !xm_pk_src);
  assign m_ar_id_o = xm_pk_src ? xm_pk_sel_fid : s_ar_id_i;
  always @(*) begin
    xm_m_ar_payload = xm_pk_src ? xm_pk_sel_ax : s_ar_payload_i;
    xm_m_ar_payload[HK_AX_LOCK_LSB] = HK_LOCK_NORMAL;
  end
  assign m_ar_payload_o = xm_m_ar_payload;
  assign xm_pk_x_pres   = xm_pk_pres_q && (|(xm_pk_pres_1h_q & xm_pk_x_q));

  // ---------------------------------------------------------------------------------------
  // R: the beats of a forwarded exclusive entry (first burst of its ID after the older ones)
  // get EXOKAY for OKAY; an error beat clears its monitor; its RLAST frees the entry.
  // ---------------------------------------------------------------------------------------
  wire [HK_RESP_W-1:0] xm_r_resp = m_r_payload_i[HK_R_RESP_LSB+:HK_RESP_W];
  wire xm_r_last = m_r_payload_i[HK_R_LAST_LSB];
  wire xm_r_hs = m_r_valid_i && m_r_ready_o;
  reg [PARK_C-1:0] xm_r_fid_hit;  // entry with the beat's fabric ID
  reg [PARK_C-1:0] xm_r_own;  // the beat is the entry's
  reg [MON_IDX_W-1:0] xm_r_mon;
  reg [HK_R_W-1:0] xm_r_beat;
  wire [R_SLC_W-1:0] xm_r_slc_out;

  always @(*) begin : p_r_own
    integer e;
    xm_r_mon = {MON_IDX_W{1'b0}};
    for (e = 0; e < PARK_C; e = e + 1) begin
      xm_r_fid_hit[e] = xm_pk_v_q[e] && (xm_pk_fid_q[e*FID_W+:FID_W] == m_r_id_i);
      xm_r_own[e] = xm_r_fid_hit[e] && xm_pk_x_q[e] && xm_pk_fwd_q[e] &&
          (xm_pk_ahead_q[e*AHEAD_W+:AHEAD_W] == {AHEAD_W{1'b0}});
      if (xm_r_own[e]) begin
        xm_r_mon = xm_r_mon | xm_pk_mon_q[e*MON_IDX_W+:MON_IDX_W];
      end
    end
  end

  wire xm_r_is_x = |xm_r_own;
  wire xm_r_err_clr = xm_r_hs && xm_r_is_x && xm_r_resp[1];

  always @(*) begin
    xm_r_beat = m_r_payload_i;
    if (xm_r_is_x && (xm_r_resp == HK_RESP_OKAY)) begin
      xm_r_beat[HK_R_RESP_LSB+:HK_RESP_W] = HK_RESP_EXOKAY;
    end
  end

  hk_reg_slice #(
      .W   (R_SLC_W),
      .MODE(R_MODE)
  ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_r_valid_i),
      .in_ready_o (m_r_ready_o),
      .in_data_i  ({m_r_id_i, xm_r_beat}),
      .out_valid_o(s_r_valid_o),
      .out_ready_i(s_r_ready_i),
      .out_data_o (xm_r_slc_out)
  );

  assign s_r_payload_o = xm_r_slc_out[0+:HK_R_W];
  assign s_r_id_o      = xm_r_slc_out[HK_R_W+:FID_W];

  // ---------------------------------------------------------------------------------------
  // Monitors: availability per park entry, the exclusive write's check, arming, next state.
  // ---------------------------------------------------------------------------------------
  always @(*) begin : p_pk_pair
    integer e;
    xm_pk_wait = xm_pk_v_q & xm_pk_x_q & ~xm_pk_fwd_q & ~xm_pk_lost_q;
    for (e = 0; e < PARK_C; e = e + 1) begin
      xm_pk_mgr[e*MGR_IDX_W+:MGR_IDX_W] = xm_pk_fid_q[e*FID_W+FID_MGR_LSB+:MGR_IDX_W];
      xm_pk_mid[e*MGR_ID_W+:MGR_ID_W]   = xm_pk_ax_q[e*HK_AX_W+HK_AX_MID_LSB+:MGR_ID_W];
    end
  end

  hk_excl_mons #(
      .MGR_IDX_W(MGR_IDX_W),
      .MGR_ID_W (MGR_ID_W),
      .ADDR_W   (ADDR_W),
      .NUM_MGR  (NUM_MGR_C),
      .NUM_MON  (NUM_MON_C),
      .PARK     (PARK_C),
      .PROT     (PROT),
      .HOLD     (HOLD)
  ) u_mons (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pk_mgr_i   (xm_pk_mgr),
      .pk_mid_i   (xm_pk_mid),
      .pk_wait_i  (xm_pk_wait),
      .pk_mon_ok_o(xm_pk_mon_ok),
      .aw_legal_i (xm_aw_legal),
      .aw_mgr_i   (xm_aw_mgr),
      .aw_mid_i   (xm_aw_mid),
      .aw_addr_i  (xm_aw_addr),
      .aw_span_i  (xm_aw_span),
      .xw_pair_o  (xm_xw_pair),
      .xw_ahead_o (xm_xw_ahead),
      .xw_pass_o  (xm_xw_pass_now),
      .xw_leave_o (xm_xw_leave_now),
      .xw_act_i   (xm_xw_act),
      .xd_pass_i  (xm_xd_pass_q),
      .xd_leave_i (xm_xd_leave_q),
      .xd_pair_i  (xm_xd_pair_q),
      .arm_i      (xm_arm),
      .arm_sel_i  (xm_pk_sel_1h),
      .arm_lost_i (xm_arm_lost),
      .arm_mgr_i  (xm_pk_sel_fid[FID_MGR_LSB+:MGR_IDX_W]),
      .arm_mid_i  (xm_pk_sel_ax[HK_AX_MID_LSB+:MGR_ID_W]),
      .arm_start_i(xm_pk_sel_ax[HK_AX_ADDR_LSB+:ADDR_W]),
      .arm_span_i (xm_arm_span),
      .arm_idx_o  (xm_arm_idx),
      .clr_mon_i  (xm_clr_mon),
      .clr_mgr_i  (xm_clr_mgr),
      .err_clr_i  (xm_r_err_clr),
      .err_mon_i  (xm_r_mon),
      .mon_start_o(xm_mon_start),
      .mon_span_o (xm_mon_span),
      .mon_claim_o(xm_mon_claim),
      .mon_evt_o  (xm_mon_evt),
      .epoch_o    (xm_epoch)
  );

  // The forwarded exclusive entry's span and whether a younger write overlapped it.
  assign xm_arm = xm_pk_fwd_hs && (|(xm_pk_sel_1h & xm_pk_x_q));

  always @(*) begin : p_arm_sel
    integer e;
    xm_arm_lost = 1'b0;
    xm_arm_span = {MSPAN_W{1'b0}};
    for (e = 0; e < PARK_C; e = e + 1) begin
      if (xm_pk_sel_1h[e]) begin
        xm_arm_lost = xm_arm_lost | xm_pk_lost_q[e] | xm_clr_park[e];
        xm_arm_span = xm_arm_span | xm_pk_span_q[e*MSPAN_W+:MSPAN_W];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Park next state.
  // ---------------------------------------------------------------------------------------
  wire [PARK_C-1:0] xm_pk_leave = xm_pk_fwd_hs ? xm_pk_sel_1h : {PARK_C{1'b0}};
  wire [PARK_C-1:0] xm_pk_rdone = (xm_r_hs && xm_r_last) ? xm_r_own : {PARK_C{1'b0}};
  wire [PARK_C-1:0] xm_pk_ins = xm_ar_ins ? xm_pk_ins_1h : {PARK_C{1'b0}};

  always @(*) begin : p_pk_next
    integer e;
    reg [AHEAD_W-1:0] ahead;
    xm_pk_v_d     = (xm_pk_v_q & ~(xm_pk_leave & ~xm_pk_x_q) & ~xm_pk_rdone) | xm_pk_ins;
    xm_pk_fwd_d   = ((xm_pk_fwd_q | (xm_pk_leave & xm_pk_x_q)) & ~xm_pk_rdone) & ~xm_pk_ins;
    xm_pk_x_d     = (xm_pk_x_q & ~xm_pk_ins) | (xm_ar_xarm ? xm_pk_ins : {PARK_C{1'b0}});
    xm_pk_fresh_d = xm_pk_ins;
    xm_pk_lost_d  = (xm_pk_lost_q | xm_clr_park) & ~xm_pk_ins;
    xm_pk_swr_d   = xm_pk_swr_q;
    xm_pk_dep_d   = xm_pk_dep_q;
    xm_pk_ahead_d = xm_pk_ahead_q;
    for (e = 0; e < PARK_C; e = e + 1) begin
      xm_pk_swr_d[e*TRK_WR_C+:TRK_WR_C] = xm_pk_swr_q[e*TRK_WR_C+:TRK_WR_C] & ~trk_wr_free_i;
      xm_pk_dep_d[e*PARK_C+:PARK_C] = xm_pk_dep_q[e*PARK_C+:PARK_C] & ~xm_pk_leave;
      // An RLAST of its ID while bursts are counted ahead of it ends one of them (per-ID order).
      ahead = xm_pk_ahead_q[e*AHEAD_W+:AHEAD_W];
      if (xm_r_hs && xm_r_last && xm_r_fid_hit[e] && (ahead != {AHEAD_W{1'b0}})) begin
        xm_pk_ahead_d[e*AHEAD_W+:AHEAD_W] = ahead - AHEAD_ONE;
      end
      if (xm_pk_ins[e]) begin
        xm_pk_swr_d[e*TRK_WR_C+:TRK_WR_C] =
            xm_ar_xarm ? (trk_ar_wr_ovl_i & ~trk_wr_free_i) : {TRK_WR_C{1'b0}};
        xm_pk_dep_d[e*PARK_C+:PARK_C] = xm_pk_same & ~xm_pk_leave;
        xm_pk_ahead_d[e*AHEAD_W+:AHEAD_W] = xm_pk_same_cnt + xm_ar_rd_cnt;
      end
    end
  end

  // The s_ar read's range in its page (the atomic engine's lock geometry), kept with a park
  // entry for the atomic engine.
  wire [11:0] xm_ar_rng_lo;
  wire [11:0] xm_ar_rng_hi;
  wire xm_ar_rng_wild;

  hk_atomic_rng u_ar_rng (
      .addr_lo_i(s_ar_payload_i[HK_AX_ADDR_LSB+:12]),
      .len_i    (xm_ar_len),
      .size_i   (s_ar_payload_i[HK_AX_SIZE_LSB+:HK_SIZE_W]),
      .burst_i  (s_ar_payload_i[HK_AX_BURST_LSB+:HK_BURST_W]),
      .start_o  (xm_ar_rng_lo),
      .end_o    (xm_ar_rng_hi),
      .wild_o   (xm_ar_rng_wild)
  );

  genvar g;
  generate
    for (g = 0; g < PARK_C; g = g + 1) begin : g_pk
      always @(posedge clk_i) begin
        if (xm_pk_ins[g]) begin
          xm_pk_lo_q[g*12+:12]             <= xm_ar_rng_lo;
          xm_pk_hi_q[g*12+:12]             <= xm_ar_rng_hi;
          xm_pk_wild_q[g]                  <= xm_ar_rng_wild;
          xm_pk_fid_q[g*FID_W+:FID_W]      <= s_ar_id_i;
          xm_pk_ax_q[g*HK_AX_W+:HK_AX_W]   <= s_ar_payload_i;
          xm_pk_span_q[g*MSPAN_W+:MSPAN_W] <= xm_ar_span_unused[MSPAN_W-1:0];
        end
        if (xm_arm && xm_pk_sel_1h[g]) begin
          xm_pk_mon_q[g*MON_IDX_W+:MON_IDX_W] <= xm_arm_idx;
        end
      end
    end
  endgenerate

  // Park state for the atomic engine.
  assign pk_wait_o = xm_pk_v_q & ~xm_pk_fwd_q;
  assign pk_fwd_o  = xm_pk_leave;
  assign pk_lo_o   = xm_pk_lo_q;
  assign pk_hi_o   = xm_pk_hi_q;
  assign pk_wild_o = xm_pk_wild_q;
  generate
    for (g = 0; g < PARK_C; g = g + 1) begin : g_pk_page
      assign pk_page_o[g*(ADDR_W-12)+:ADDR_W-12] =
          xm_pk_ax_q[g*HK_AX_W+HK_AX_ADDR_LSB+12+:ADDR_W-12];
    end
  endgenerate

  // Presented requests on m_ar stay presented until taken.
  always @(*) begin
    xm_pk_rr_d = xm_pk_rr_q;
    if (xm_pk_fwd_hs) begin
      xm_pk_rr_d = xm_pk_sel_above;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Events: a reservation lost to another manager (clear of an armed monitor or a parked
  // exclusive read, replacement of an armed monitor).
  // ---------------------------------------------------------------------------------------
  reg [NUM_MGR_C-1:0] xm_evt_d;
  reg [NUM_MGR_C-1:0] xm_evt_q;

  always @(*) begin : p_evt
    integer k;
    integer e;
    reg [MGR_IDX_W-1:0] own;
    xm_evt_d = xm_mon_evt;
    for (k = 0; k < NUM_MGR_C; k = k + 1) begin
      for (e = 0; e < PARK_C; e = e + 1) begin
        own = xm_pk_fid_q[e*FID_W+FID_MGR_LSB+:MGR_IDX_W];
        if ((own == k[MGR_IDX_W-1:0]) && xm_clr_park[e] && !xm_pk_lost_q[e] &&
            (xm_clr_mgr != own)) begin
          xm_evt_d[k] = 1'b1;
        end
      end
    end
  end

  assign clr_evt_o = xm_evt_q;

  // ---------------------------------------------------------------------------------------
  // Control registers.
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xm_pk_v_q       <= {PARK_C{1'b0}};
      xm_pk_fwd_q     <= {PARK_C{1'b0}};
      xm_pk_x_q       <= {PARK_C{1'b0}};
      xm_pk_fresh_q   <= {PARK_C{1'b0}};
      xm_pk_lost_q    <= {PARK_C{1'b0}};
      xm_pk_swr_q     <= {(PARK_C * TRK_WR_C) {1'b0}};
      xm_pk_dep_q     <= {(PARK_C * PARK_C) {1'b0}};
      xm_pk_ahead_q   <= {(PARK_C * AHEAD_W) {1'b0}};
      xm_pk_rr_q      <= {PARK_C{1'b1}};
      xm_pk_pres_q    <= 1'b0;
      xm_pk_pres_1h_q <= {PARK_C{1'b0}};
      xm_ar_pres_q    <= 1'b0;
      xm_xd_q         <= 1'b0;
      xm_xw_acted_q   <= 1'b0;
      xm_evt_q        <= {NUM_MGR_C{1'b0}};
    end else begin
      xm_pk_v_q       <= xm_pk_v_d;
      xm_pk_fwd_q     <= xm_pk_fwd_d;
      xm_pk_x_q       <= xm_pk_x_d;
      xm_pk_fresh_q   <= xm_pk_fresh_d;
      xm_pk_lost_q    <= xm_pk_lost_d;
      xm_pk_swr_q     <= xm_pk_swr_d;
      xm_pk_dep_q     <= xm_pk_dep_d;
      xm_pk_ahead_q   <= xm_pk_ahead_d;
      xm_pk_rr_q      <= xm_pk_rr_d;
      xm_pk_pres_q    <= xm_pk_sel_valid && !m_ar_ready_i;
      xm_pk_pres_1h_q <= xm_pk_sel_1h;
      xm_ar_pres_q    <= s_ar_valid_i && !xm_ar_park && !xm_pk_src && !m_ar_ready_i;
      xm_xd_q         <= xm_xd_d;
      xm_xw_acted_q   <= xm_xw_act;
      xm_evt_q        <= xm_evt_d;
    end
  end

endmodule

`default_nettype wire
