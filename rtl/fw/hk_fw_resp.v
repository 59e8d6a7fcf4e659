// hk_fw_resp: response merge of one firewall: downstream B and R towards the crossbar, and
// the DECERR responses of denied requests.
// Function: B: while b_req_i is high (a denied write's B is due and no forwarded write awaits
// its B), s_b shows {b_fid_i, DECERR} and the downstream B is not taken; otherwise s_b is the
// downstream B. R: a burst generator of DECERR beats (zero data, RLAST on beat len) for a
// denied read (r_ar_req_i) or a denied atomic with read data (r_aw_req_i), read first. A burst
// starts only in a cycle after which no downstream beat is left presented and not taken, and
// runs to its RLAST handshake, during which the downstream R is not taken.
// Latency: zero cycles for downstream responses (a 2:1 multiplexer on a registered select);
// a DECERR burst's first beat one cycle after its request is seen.
// Handshakes: valid/ready streams; s_r and s_b keep the AXI stability rule (the select changes
// only when no beat is presented and not taken). b_done_o, r_ar_done_o, r_aw_done_o pulse in
// the cycle of the last handshake of the corresponding DECERR response.
// Parameters: FID_W >= 1, DATA_W a power of two 32..1024 (checked by hk_fw).
`default_nettype none

module hk_fw_resp #(
    parameter integer FID_W  = 4,
    parameter integer DATA_W = 64
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // DECERR requests from the denial state of hk_fw
    b_req_i,
    b_fid_i,
    b_done_o,
    r_ar_req_i,
    r_ar_fid_i,
    r_ar_len_i,
    r_ar_done_o,
    r_aw_req_i,
    r_aw_fid_i,
    r_aw_len_i,
    r_aw_done_o,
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
  localparam [HK_LEN_W-1:0] LEN_ONE = {{(HK_LEN_W - 1) {1'b0}}, 1'b1};

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // DECERR requests
  input wire b_req_i;  // a denied write's B is due (level, until b_done_o)
  input wire [FID_W-1:0] b_fid_i;  // its fabric ID
  output wire b_done_o;  // its B was taken
  input wire r_ar_req_i;  // a denied read's beats are due (level, until r_ar_done_o)
  input wire [FID_W-1:0] r_ar_fid_i;  // its fabric ID
  input wire [HK_LEN_W-1:0] r_ar_len_i;  // its beats - 1
  output wire r_ar_done_o;  // its RLAST was taken
  input wire r_aw_req_i;  // a denied atomic's R beats are due (level, until r_aw_done_o)
  input wire [FID_W-1:0] r_aw_fid_i;  // its fabric ID
  input wire [HK_LEN_W-1:0] r_aw_len_i;  // its R beats - 1
  output wire r_aw_done_o;  // its RLAST was taken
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
  // B: the denial's B is requested only while no forwarded write awaits its B, so no
  // downstream B is presented when the select changes; b_req_i stays high until taken.
  // ---------------------------------------------------------------------------------------
  assign s_b_valid_o = b_req_i ? 1'b1 : m_b_valid_i;
  assign s_b_id_o = b_req_i ? b_fid_i : m_b_id_i;
  assign s_b_resp_o = b_req_i ? HK_RESP_DECERR : m_b_resp_i;
  assign m_b_ready_o = s_b_ready_i && !b_req_i;
  assign b_done_o = b_req_i && s_b_ready_i;

  // ---------------------------------------------------------------------------------------
  // R burst generator.
  // ---------------------------------------------------------------------------------------
  reg                 frs_active_d;
  reg                 frs_active_q;
  reg                 frs_src_aw_q;  // the burst answers the denied atomic (else the read)
  reg  [   FID_W-1:0] frs_fid_q;
  reg  [HK_LEN_W-1:0] frs_len_q;
  reg  [HK_LEN_W-1:0] frs_cnt_d;
  reg  [HK_LEN_W-1:0] frs_cnt_q;
  wire                frs_start;
  wire                frs_last;
  wire                frs_hs;
  wire                frs_down_open;

  // A downstream beat presented and not taken in this cycle must stay on s_r in the next.
  assign frs_down_open = m_r_valid_i && !s_r_ready_i;
  assign frs_start = !frs_active_q && (r_ar_req_i || r_aw_req_i) && !frs_down_open;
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
      frs_src_aw_q <= !r_ar_req_i;
      frs_fid_q    <= r_ar_req_i ? r_ar_fid_i : r_aw_fid_i;
      frs_len_q    <= r_ar_req_i ? r_ar_len_i : r_aw_len_i;
    end
  end

  assign r_ar_done_o = frs_hs && frs_last && !frs_src_aw_q;
  assign r_aw_done_o = frs_hs && frs_last && frs_src_aw_q;

  assign s_r_valid_o = frs_active_q ? 1'b1 : m_r_valid_i;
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
    end else begin
      frs_active_q <= frs_active_d;
      frs_cnt_q    <= frs_cnt_d;
    end
  end

endmodule

`default_nettype wire
