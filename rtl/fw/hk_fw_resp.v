// hk_fw_resp: response merge of one firewall: downstream B and R towards the crossbar, and
// the DECERR responses of denied requests of every fabric manager.
// Function: B: the due DECERR B's (b_due_i, one per manager, round-robin pick) and the
// downstream B share s_b; when both wait, the source alternates. R: a burst generator of
// DECERR beats (zero data, RLAST on beat len) for the due denials (r_due_i: bit 2m a read of
// manager m, 2m+1 an atomic with read data of m; round-robin pick). A burst starts only in a
// cycle after which no downstream beat is left presented and not taken, and runs to its RLAST
// handshake, during which the downstream R is not taken. IDs: {m, write-table bit, rid}, the
// bit 1 for B and atomic R beats, 0 for a read's.
// Latency: zero cycles for downstream responses (a 2:1 multiplexer); a DECERR burst's first
// beat one cycle after its due flag is seen; a DECERR B in the cycle its due flag is seen.
// Handshakes: valid/ready streams; s_b and s_r keep the AXI stability rule (the B source is
// held while presented and not taken; the R source changes only when no beat is presented and
// not taken). b_done_o / r_done_o pulse, one-hot, in the cycle of the last handshake of the
// corresponding DECERR response.
// Parameters: NUM_MGR 1..9, MGR_IDX_W, RID_W >= 1, FID_W = MGR_IDX_W + 1 + RID_W, DATA_W a
// power of two 32..1024 (checked by hk_fw).
`default_nettype none

module hk_fw_resp #(
    parameter integer NUM_MGR   = 2,
    parameter integer MGR_IDX_W = 1,
    parameter integer RID_W     = 2,
    parameter integer FID_W     = 4,
    parameter integer DATA_W    = 64
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // DECERR requests from the denial state of hk_fw, per fabric manager
    b_due_i,
    b_rid_i,
    b_done_o,
    r_due_i,
    r_rid_i,
    r_len_i,
    r_done_o,
    // Upstream B and R (towards the response crossbar)
    s_b_valid_o,
    s_b_ready_i,
    s_b_id_o,
    s_b_resp_o,
    s_r_valid_o,
    s_r_ready_i,
    s_r_id_o,
    s_r_payload_o,
    // Downstream B and R (from the atomic engine)
    m_b_valid_i,
    m_b_ready_o,
    m_b_id_i,
    m_b_resp_i,
    m_r_valid_i,
    m_r_ready_o,
    m_r_id_i,
    m_r_payload_i
);

  `include "hk_axi_defs.vh"

  // R payload packing of hk_fabric.vh (data, resp, last), without its other parameters.
  localparam integer R_DATA_LSB = 0;
  localparam integer R_RESP_LSB = R_DATA_LSB + DATA_W;
  localparam integer R_LAST_LSB = R_RESP_LSB + HK_RESP_W;
  localparam integer R_W = R_LAST_LSB + 1;
  localparam integer NSRC_R = 2 * NUM_MGR;
  localparam [HK_LEN_W-1:0] LEN_ONE = {{(HK_LEN_W - 1) {1'b0}}, 1'b1};

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // DECERR requests
  input wire [NUM_MGR-1:0] b_due_i;  // bit m: a denied write's B is due (until b_done_o[m])
  input wire [NUM_MGR*RID_W-1:0] b_rid_i;  // its rid
  output wire [NUM_MGR-1:0] b_done_o;  // bit m: that B was taken
  input wire [NSRC_R-1:0] r_due_i;  // bit 2m: read, 2m+1: atomic of m, beats due
  input wire [NSRC_R*RID_W-1:0] r_rid_i;  // its rid
  input wire [NSRC_R*HK_LEN_W-1:0] r_len_i;  // its beats - 1
  output wire [NSRC_R-1:0] r_done_o;  // bit k: that burst's RLAST was taken
  // Upstream B and R
  output wire s_b_valid_o;  // B valid
  input wire s_b_ready_i;  // B taken
  output wire [FID_W-1:0] s_b_id_o;  // fabric ID
  output wire [HK_RESP_W-1:0] s_b_resp_o;  // BRESP
  output wire s_r_valid_o;  // R beat valid
  input wire s_r_ready_i;  // R beat taken
  output wire [FID_W-1:0] s_r_id_o;  // fabric ID
  output wire [R_W-1:0] s_r_payload_o;  // R payload
  // Downstream B and R
  input wire m_b_valid_i;  // B valid
  output wire m_b_ready_o;  // B taken
  input wire [FID_W-1:0] m_b_id_i;  // fabric ID
  input wire [HK_RESP_W-1:0] m_b_resp_i;  // BRESP
  input wire m_r_valid_i;  // R beat valid
  output wire m_r_ready_o;  // R beat taken
  input wire [FID_W-1:0] m_r_id_i;  // fabric ID
  input wire [R_W-1:0] m_r_payload_i;  // R payload

  // ---------------------------------------------------------------------------------------
  // B merge.
  // ---------------------------------------------------------------------------------------
  wire [  NUM_MGR-1:0] frb_pick;  // round-robin pick among the due DECERR B's
  wire [  NUM_MGR-1:0] frb_above;
  reg  [  NUM_MGR-1:0] frb_mask_q;  // round-robin pointer (thermometer)
  reg                  frb_lock_q;  // s_b was presented and not taken: keep the source
  reg                  frb_lock_dec_q;  // the held source is a DECERR B
  reg  [  NUM_MGR-1:0] frb_lock_oh_q;  // the held DECERR B's manager
  reg                  frb_prio_dec_q;  // a DECERR B goes first when both wait
  wire                 frb_sel_dec;  // s_b shows a DECERR B
  wire [  NUM_MGR-1:0] frb_sel_oh;  // its manager, one-hot
  reg  [MGR_IDX_W-1:0] frb_sel_idx;
  reg  [    RID_W-1:0] frb_sel_rid;

  hk_rr_pick #(
      .N(NUM_MGR)
  ) u_b_pick (
      .req_i  (b_due_i),
      .mask_i (frb_mask_q),
      .gnt_o  (frb_pick),
      .above_o(frb_above)
  );

  assign frb_sel_dec = frb_lock_q ? frb_lock_dec_q :
      ((|b_due_i) && (frb_prio_dec_q || !m_b_valid_i));
  assign frb_sel_oh = frb_lock_q ? frb_lock_oh_q : frb_pick;

  always @(*) begin : p_b_sel
    integer m;
    frb_sel_idx = {MGR_IDX_W{1'b0}};
    frb_sel_rid = {RID_W{1'b0}};
    for (m = 0; m < NUM_MGR; m = m + 1) begin
      if (frb_sel_oh[m]) begin
        frb_sel_idx = frb_sel_idx | m[MGR_IDX_W-1:0];
        frb_sel_rid = frb_sel_rid | b_rid_i[m*RID_W+:RID_W];
      end
    end
  end

  wire frb_dec_take = frb_sel_dec && s_b_ready_i;
  wire frb_down_take = !frb_sel_dec && m_b_valid_i && s_b_ready_i;

  assign s_b_valid_o = frb_sel_dec || m_b_valid_i;
  assign s_b_id_o = frb_sel_dec ? {frb_sel_idx, 1'b1, frb_sel_rid} : m_b_id_i;
  assign s_b_resp_o = frb_sel_dec ? HK_RESP_DECERR : m_b_resp_i;
  assign m_b_ready_o = s_b_ready_i && !frb_sel_dec;
  assign b_done_o = frb_sel_oh & {NUM_MGR{frb_dec_take}};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frb_mask_q     <= {NUM_MGR{1'b1}};
      frb_lock_q     <= 1'b0;
      frb_lock_dec_q <= 1'b0;
      frb_lock_oh_q  <= {NUM_MGR{1'b0}};
      frb_prio_dec_q <= 1'b1;
    end else begin
      frb_lock_q     <= s_b_valid_o && !s_b_ready_i;
      frb_lock_dec_q <= frb_sel_dec;
      frb_lock_oh_q  <= frb_sel_oh;
      // The pointer moves when a DECERR B is first presented (it stays presented until
      // taken, so that is its grant).
      if (!frb_lock_q && frb_sel_dec) begin
        frb_mask_q <= frb_above;
      end
      if (frb_dec_take) begin
        frb_prio_dec_q <= 1'b0;
      end else if (frb_down_take) begin
        frb_prio_dec_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // R burst generator.
  // ---------------------------------------------------------------------------------------
  wire [  NSRC_R-1:0] frs_pick;
  wire [  NSRC_R-1:0] frs_above;
  reg  [  NSRC_R-1:0] frs_mask_q;
  reg                 frs_active_d;
  reg                 frs_active_q;
  reg  [  NSRC_R-1:0] frs_src_q;  // the source being answered, one-hot
  reg  [   FID_W-1:0] frs_fid_q;
  reg  [HK_LEN_W-1:0] frs_len_q;
  reg  [HK_LEN_W-1:0] frs_cnt_d;
  reg  [HK_LEN_W-1:0] frs_cnt_q;
  reg  [   FID_W-1:0] frs_pick_fid;
  reg  [HK_LEN_W-1:0] frs_pick_len;
  wire                frs_start;
  wire                frs_last;
  wire                frs_hs;
  wire                frs_down_open;

  hk_rr_pick #(
      .N(NSRC_R)
  ) u_r_pick (
      .req_i  (r_due_i),
      .mask_i (frs_mask_q),
      .gnt_o  (frs_pick),
      .above_o(frs_above)
  );

  // ID and length of the picked source: source 2m + t is manager m, write-table bit t.
  always @(*) begin : p_r_sel
    integer k;
    reg [MGR_IDX_W-1:0] idx;
    reg [RID_W-1:0] rid;
    reg tbit;
    idx = {MGR_IDX_W{1'b0}};
    rid = {RID_W{1'b0}};
    tbit = 1'b0;
    frs_pick_len = {HK_LEN_W{1'b0}};
    for (k = 0; k < NSRC_R; k = k + 1) begin
      if (frs_pick[k]) begin
        idx = idx | k[MGR_IDX_W:1];
        tbit = tbit | k[0];
        rid = rid | r_rid_i[k*RID_W+:RID_W];
        frs_pick_len = frs_pick_len | r_len_i[k*HK_LEN_W+:HK_LEN_W];
      end
    end
    frs_pick_fid = {idx, tbit, rid};
  end

  // A downstream beat presented and not taken in this cycle must stay on s_r in the next.
  assign frs_down_open = m_r_valid_i && !s_r_ready_i;
  assign frs_start = !frs_active_q && (|r_due_i) && !frs_down_open;
  assign frs_last = (frs_cnt_q == frs_len_q);
  assign frs_hs = frs_active_q && s_r_ready_i;

  always @(*) begin
    frs_active_d = frs_active_q;
    if (frs_start) begin
      frs_active_d = 1'b1;
    end else if (frs_hs && frs_last) begin
      frs_active_d = 1'b0;
    end
  end

  always @(*) begin
    frs_cnt_d = frs_cnt_q;
    if (frs_start) begin
      frs_cnt_d = {HK_LEN_W{1'b0}};
    end else if (frs_hs) begin
      frs_cnt_d = frs_cnt_q + LEN_ONE;
    end
  end

  always @(posedge clk_i) begin
    if (frs_start) begin
      frs_fid_q <= frs_pick_fid;
      frs_len_q <= frs_pick_len;
    end
  end

  assign r_done_o = frs_src_q & {NSRC_R{frs_hs && frs_last}};

  assign s_r_valid_o = frs_active_q || m_r_valid_i;
  assign s_r_id_o = frs_active_q ? frs_fid_q : m_r_id_i;
  assign s_r_payload_o[R_DATA_LSB+:DATA_W] =
      m_r_payload_i[R_DATA_LSB+:DATA_W] & {DATA_W{!frs_active_q}};
  assign s_r_payload_o[R_RESP_LSB+:HK_RESP_W] =
      frs_active_q ? HK_RESP_DECERR : m_r_payload_i[R_RESP_LSB+:HK_RESP_W];
  assign s_r_payload_o[R_LAST_LSB] = frs_active_q ? frs_last : m_r_payload_i[R_LAST_LSB];
  assign m_r_ready_o = s_r_ready_i && !frs_active_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frs_active_q <= 1'b0;
      frs_cnt_q    <= {HK_LEN_W{1'b0}};
      frs_src_q    <= {NSRC_R{1'b0}};
      frs_mask_q   <= {NSRC_R{1'b1}};
    end else begin
      frs_active_q <= frs_active_d;
      frs_cnt_q    <= frs_cnt_d;
      if (frs_start) begin
        frs_src_q  <= frs_pick;
        frs_mask_q <= frs_above;
      end
    end
  end

endmodule

`default_nettype wire
