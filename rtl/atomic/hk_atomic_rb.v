// hk_atomic_rb: R and B response paths of the atomic engine (hk_atomic_eng).
// Function: an R beat from below whose ID is that of a slot waiting for its read is the slot's
// (slot_rcap_o; r_*_o give the slot's fields for the data path's capture): forwarded to s_r
// for Load, Swap and Compare (EXOKAY as OKAY), consumed for Store. A B from below with the ID
// of a slot waiting for its write's B is the atomic's (slot_b_fwd_o, EXOKAY as OKAY). The
// slots' own responses (an illegal atomic's R burst, kept whole; a B without a write) are
// chosen round-robin and merged with the responses from below (hk_atomic_rsp: output register
// with R_REG / B_REG 1, grant-held select with 0). Every other response passes unchanged.
// Latency: zero cycles (R_REG, B_REG 0) or one. Handshakes: valid/ready streams.
// Parameters: FID_W, ADDR_W, DATA_W, USER_W, MGR_ID_W as hk_atomic_eng (the packing),
// NUM_SLOTS, R_REG, B_REG (checked by hk_atomic_eng).
`default_nettype none

module hk_atomic_rb #(
    parameter integer FID_W     = 4,
    parameter integer ADDR_W    = 32,
    parameter integer DATA_W    = 64,
    parameter integer USER_W    = 2,
    parameter integer MGR_ID_W  = 4,
    parameter integer NUM_SLOTS = 2,
    parameter integer R_REG     = 1,
    parameter integer B_REG     = 1
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Upstream B and R
    s_b_valid_o,
    s_b_ready_i,
    s_b_id_o,
    s_b_resp_o,
    s_r_valid_o,
    s_r_ready_i,
    s_r_id_o,
    s_r_payload_o,
    // Downstream B and R
    m_b_valid_i,
    m_b_ready_o,
    m_b_id_i,
    m_b_resp_i,
    m_r_valid_i,
    m_r_ready_o,
    m_r_id_i,
    m_r_payload_i,
    // Slots
    slot_fid_i,
    slot_addr_lo_i,
    slot_isz_i,
    slot_rd_wait_i,
    slot_rbeat_i,
    slot_ret_i,
    slot_rcap_o,
    slot_rgen_valid_i,
    slot_rgen_last_i,
    slot_rgen_ack_o,
    slot_b_wait_i,
    slot_b_fwd_o,
    slot_bgen_valid_i,
    slot_bgen_resp_i,
    slot_bgen_ack_o,
    // The capturing slot's fields, for the data path
    r_addr_lo_o,
    r_isz_o,
    r_idx_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"

  localparam integer BB_SZ = $clog2(DATA_W / 8);
  localparam integer LO_W = (BB_SZ > 5) ? BB_SZ : 5;
  localparam integer SLOT_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam integer B_SLC_W = HK_B_W + FID_W;
  localparam integer R_SLC_W = HK_R_W + FID_W;

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Upstream B and R
  output wire s_b_valid_o;  // B valid
  input wire s_b_ready_i;  // B taken
  output wire [FID_W-1:0] s_b_id_o;  // fabric ID
  output wire [HK_RESP_W-1:0] s_b_resp_o;  // BRESP
  output wire s_r_valid_o;  // R beat valid
  input wire s_r_ready_i;  // R beat taken
  output wire [FID_W-1:0] s_r_id_o;  // fabric ID
  output wire [HK_R_W-1:0] s_r_payload_o;  // R payload
  // Downstream B and R
  input wire m_b_valid_i;  // B valid
  output wire m_b_ready_o;  // B taken
  input wire [FID_W-1:0] m_b_id_i;  // fabric ID
  input wire [HK_RESP_W-1:0] m_b_resp_i;  // BRESP
  input wire m_r_valid_i;  // R beat valid
  output wire m_r_ready_o;  // R beat taken
  input wire [FID_W-1:0] m_r_id_i;  // fabric ID
  input wire [HK_R_W-1:0] m_r_payload_i;  // R payload
  // Slots
  input wire [NUM_SLOTS*FID_W-1:0] slot_fid_i;  // slot k's fabric ID
  input wire [NUM_SLOTS*12-1:0] slot_addr_lo_i;  // its AWADDR[11:0]
  input wire [NUM_SLOTS*3-1:0] slot_isz_i;  // log2 of its inbound bytes
  input wire [NUM_SLOTS-1:0] slot_rd_wait_i;  // it waits for its read's R beats
  input wire [NUM_SLOTS-1:0] slot_rbeat_i;  // index of its next R beat
  input wire [NUM_SLOTS-1:0] slot_ret_i;  // its R beats go on to the fabric
  output reg [NUM_SLOTS-1:0] slot_rcap_o;  // an R beat of its read is taken
  input wire [NUM_SLOTS-1:0] slot_rgen_valid_i;  // its own R beat is presented
  input wire [NUM_SLOTS-1:0] slot_rgen_last_i;  // it is the last of the burst
  output wire [NUM_SLOTS-1:0] slot_rgen_ack_o;  // its own R beat is taken
  input wire [NUM_SLOTS-1:0] slot_b_wait_i;  // it waits for its write's B
  output reg [NUM_SLOTS-1:0] slot_b_fwd_o;  // its write's B is forwarded
  input wire [NUM_SLOTS-1:0] slot_bgen_valid_i;  // its own B is presented
  input wire [NUM_SLOTS*2-1:0] slot_bgen_resp_i;  // its own BRESP
  output wire [NUM_SLOTS-1:0] slot_bgen_ack_o;  // its own B is taken
  // The capturing slot's fields
  output reg [LO_W-1:0] r_addr_lo_o;  // AWADDR bits of the slot whose read returns
  output reg [2:0] r_isz_o;  // its inbound size
  output reg r_idx_o;  // its beat index

  reg     [NUM_SLOTS-1:0] rb_r_match;

  integer                 rm;
  always @(*) begin
    r_addr_lo_o = {LO_W{1'b0}};
    r_isz_o     = 3'd0;
    r_idx_o     = 1'b0;
    for (rm = 0; rm < NUM_SLOTS; rm = rm + 1) begin
      rb_r_match[rm] = slot_rd_wait_i[rm] && (m_r_id_i == slot_fid_i[rm*FID_W+:FID_W]);
      if (rb_r_match[rm]) begin
        r_addr_lo_o = r_addr_lo_o | slot_addr_lo_i[rm*12+:LO_W];
        r_isz_o     = r_isz_o | slot_isz_i[rm*3+:3];
        r_idx_o     = r_idx_o | slot_rbeat_i[rm];
      end
    end
  end

  wire rb_r_eng = (rb_r_match != {NUM_SLOTS{1'b0}});
  wire rb_r_fwd = ((rb_r_match & slot_ret_i) != {NUM_SLOTS{1'b0}});
  wire rb_r_consume = rb_r_eng && !rb_r_fwd;
  wire [HK_RESP_W-1:0] rb_r_resp = m_r_payload_i[HK_R_RESP_LSB+:HK_RESP_W];
  reg [HK_R_W-1:0] rb_r_pt;
  wire [NUM_SLOTS-1:0] rb_rg_gnt;
  (* unused *)
  wire [SLOT_W-1:0] rb_rg_gnt_idx_unused;
  wire rb_rg_gnt_valid;
  wire rb_r_eng_ready;
  wire rb_r_pt_ready;
  reg [FID_W-1:0] rb_rg_id;
  reg rb_rg_last;

  always @(*) begin
    rb_r_pt = m_r_payload_i;
    if (rb_r_eng) begin
      rb_r_pt[HK_R_RESP_LSB] = rb_r_resp[0] && rb_r_resp[1];
    end
  end

  integer rg;
  always @(*) begin
    rb_rg_id   = {FID_W{1'b0}};
    rb_rg_last = 1'b0;
    for (rg = 0; rg < NUM_SLOTS; rg = rg + 1) begin
      if (rb_rg_gnt[rg]) begin
        rb_rg_id   = rb_rg_id | slot_fid_i[rg*FID_W+:FID_W];
        rb_rg_last = rb_rg_last | slot_rgen_last_i[rg];
      end
    end
  end

  wire rb_rg_hs = rb_rg_gnt_valid && rb_r_eng_ready;
  wire [HK_R_W-1:0] rb_rg_beat = {rb_rg_last, HK_RESP_SLVERR, {DATA_W{1'b0}}};

  hk_rr_arb #(
      .N    (NUM_SLOTS),
      .IDX_W(SLOT_W)
  ) u_rg_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (slot_rgen_valid_i),
      .gnt_o      (rb_rg_gnt),
      .gnt_idx_o  (rb_rg_gnt_idx_unused),
      .gnt_valid_o(rb_rg_gnt_valid),
      .ack_i      (rb_rg_hs && rb_rg_last)
  );

  hk_atomic_rsp #(
      .W  (R_SLC_W),
      .REG(R_REG)
  ) u_r_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .eng_valid_i(rb_rg_gnt_valid),
      .eng_ready_o(rb_r_eng_ready),
      .eng_data_i ({rb_rg_id, rb_rg_beat}),
      .pt_valid_i (m_r_valid_i && !rb_r_consume),
      .pt_ready_o (rb_r_pt_ready),
      .pt_data_i  ({m_r_id_i, rb_r_pt}),
      .out_valid_o(s_r_valid_o),
      .out_ready_i(s_r_ready_i),
      .out_data_o ({s_r_id_o, s_r_payload_o})
  );

  assign m_r_ready_o = rb_r_consume || rb_r_pt_ready;
  assign slot_rgen_ack_o = rb_rg_hs ? rb_rg_gnt : {NUM_SLOTS{1'b0}};

  always @(*) begin
    slot_rcap_o = (m_r_valid_i && m_r_ready_o) ? rb_r_match : {NUM_SLOTS{1'b0}};
  end

  // ---------------------------------------------------------------------------------------
  // B: the B from below with a writing slot's ID is the atomic's B (EXOKAY as OKAY); a slot
  // without a write presents its own.
  // ---------------------------------------------------------------------------------------
  reg [NUM_SLOTS-1:0] rb_b_match;
  wire [NUM_SLOTS-1:0] rb_bg_gnt;
  (* unused *)
  wire [SLOT_W-1:0] rb_bg_gnt_idx_unused;
  wire rb_bg_gnt_valid;
  wire rb_b_eng_ready;
  reg [FID_W-1:0] rb_bg_id;
  reg [HK_RESP_W-1:0] rb_bg_resp;

  integer bm;
  always @(*) begin
    rb_bg_id   = {FID_W{1'b0}};
    rb_bg_resp = HK_RESP_OKAY;
    for (bm = 0; bm < NUM_SLOTS; bm = bm + 1) begin
      rb_b_match[bm] = slot_b_wait_i[bm] && (m_b_id_i == slot_fid_i[bm*FID_W+:FID_W]);
      if (rb_bg_gnt[bm]) begin
        rb_bg_id   = rb_bg_id | slot_fid_i[bm*FID_W+:FID_W];
        rb_bg_resp = rb_bg_resp | slot_bgen_resp_i[bm*2+:2];
      end
    end
  end

  wire rb_b_eng = (rb_b_match != {NUM_SLOTS{1'b0}});
  wire [HK_RESP_W-1:0] rb_b_pt = {m_b_resp_i[1], m_b_resp_i[0] && (m_b_resp_i[1] || !rb_b_eng)};
  wire rb_bg_hs = rb_bg_gnt_valid && rb_b_eng_ready;

  hk_rr_arb #(
      .N    (NUM_SLOTS),
      .IDX_W(SLOT_W)
  ) u_bg_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (slot_bgen_valid_i),
      .gnt_o      (rb_bg_gnt),
      .gnt_idx_o  (rb_bg_gnt_idx_unused),
      .gnt_valid_o(rb_bg_gnt_valid),
      .ack_i      (rb_bg_hs)
  );

  hk_atomic_rsp #(
      .W  (B_SLC_W),
      .REG(B_REG)
  ) u_b_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .eng_valid_i(rb_bg_gnt_valid),
      .eng_ready_o(rb_b_eng_ready),
      .eng_data_i ({rb_bg_id, rb_bg_resp}),
      .pt_valid_i (m_b_valid_i),
      .pt_ready_o (m_b_ready_o),
      .pt_data_i  ({m_b_id_i, rb_b_pt}),
      .out_valid_o(s_b_valid_o),
      .out_ready_i(s_b_ready_i),
      .out_data_o ({s_b_id_o, s_b_resp_o})
  );

  assign slot_bgen_ack_o = rb_bg_hs ? rb_bg_gnt : {NUM_SLOTS{1'b0}};

  always @(*) begin
    slot_b_fwd_o = (m_b_valid_i && m_b_ready_o) ? rb_b_match : {NUM_SLOTS{1'b0}};
  end


endmodule

`default_nettype wire
