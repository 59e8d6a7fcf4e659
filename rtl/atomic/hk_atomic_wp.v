// hk_atomic_wp: W path of the atomic engine (hk_atomic_eng).
// Function: two W-order FIFOs (hk_fifo_sync, WQ_DEPTH entries of {slot, atomic / engine}): the
// input one pushed at each s_aw handshake (wqi_*), the output one at each m_aw handshake
// (wqo_*). A W burst at s_w goes to its slot's container buffer (slot_wcap_o) when the input
// head says atomic; a pass-through burst leaves on m_w when both heads say pass-through; a
// slot's result beats (from the data path, eng_w_*_i) leave when the output head names it. Both
// FIFOs pop on WLAST. Gives the data path the fields of the slot at each head and the beat
// indices.
// Latency: zero cycles from s_w to m_w. Handshakes: valid/ready; a full FIFO drops its ready.
// Parameters: FID_W, ADDR_W, DATA_W, USER_W, MGR_ID_W as hk_atomic_eng (the packing),
// NUM_SLOTS, WQ_DEPTH (checked by hk_atomic_eng).
`default_nettype none

module hk_atomic_wp #(
    parameter integer ADDR_W    = 32,
    parameter integer DATA_W    = 64,
    parameter integer USER_W    = 2,
    parameter integer MGR_ID_W  = 4,
    parameter integer NUM_SLOTS = 2,
    parameter integer WQ_DEPTH  = 8
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // W-order pushes
    wqi_push_i,
    wqi_data_i,
    wqi_ready_o,
    wqo_push_i,
    wqo_data_i,
    wqo_ready_o,
    // Upstream and downstream W
    s_w_valid_i,
    s_w_ready_o,
    s_w_payload_i,
    m_w_valid_o,
    m_w_ready_i,
    m_w_payload_o,
    // Slots
    slot_addr_lo_i,
    slot_osz_i,
    slot_isz_i,
    slot_nb2_i,
    slot_vbuf_i,
    slot_wcap_o,
    slot_wout_last_o,
    // Data path: capture of an atomic's W beat, the slot's result beats
    w_addr_lo_o,
    w_osz_o,
    w_idx_o,
    o_res_o,
    o_addr_lo_o,
    o_isz_o,
    o_nb2_o,
    o_idx_o,
    eng_w_data_i,
    eng_w_strb_i
);

  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"

  localparam integer BB = DATA_W / 8;  // bytes per beat
  localparam integer BB_SZ = $clog2(BB);
  localparam integer LO_W = (BB_SZ > 5) ? BB_SZ : 5;
  localparam integer SLOT_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam integer WQ_W = SLOT_W + 1;  // W-order entry: {slot, atomic / engine}

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // W-order pushes
  input wire wqi_push_i;  // s_aw handshake
  input wire [WQ_W-1:0] wqi_data_i;  // {slot, atomic}
  output wire wqi_ready_o;  // the input FIFO has room
  input wire wqo_push_i;  // m_aw handshake
  input wire [WQ_W-1:0] wqo_data_i;  // {slot, engine}
  output wire wqo_ready_o;  // the output FIFO has room
  // Upstream and downstream W
  input wire s_w_valid_i;  // W beat valid
  output wire s_w_ready_o;  // W beat taken
  input wire [HK_W_W-1:0] s_w_payload_i;  // W payload
  output wire m_w_valid_o;  // W beat valid
  input wire m_w_ready_i;  // W beat taken
  output wire [HK_W_W-1:0] m_w_payload_o;  // W payload
  // Slots
  input wire [NUM_SLOTS*12-1:0] slot_addr_lo_i;  // slot k's AWADDR[11:0]
  input wire [NUM_SLOTS*3-1:0] slot_osz_i;  // log2 of its outbound bytes
  input wire [NUM_SLOTS*3-1:0] slot_isz_i;  // log2 of its inbound bytes
  input wire [NUM_SLOTS-1:0] slot_nb2_i;  // its write takes two beats
  input wire [NUM_SLOTS*128-1:0] slot_vbuf_i;  // its result
  output reg [NUM_SLOTS-1:0] slot_wcap_o;  // a W beat of its atomic is taken
  output reg [NUM_SLOTS-1:0] slot_wout_last_o;  // the last beat of its write leaves
  // Data path
  output wire [LO_W-1:0] w_addr_lo_o;  // AWADDR bits of the atomic at the input head
  output wire [2:0] w_osz_o;  // its outbound size
  output wire [1:0] w_idx_o;  // index of its W beat
  output wire [127:0] o_res_o;  // result of the slot at the output head
  output wire [LO_W-1:0] o_addr_lo_o;  // its AWADDR bits
  output wire [2:0] o_isz_o;  // its inbound size
  output wire o_nb2_o;  // its write takes two beats
  output wire o_idx_o;  // index of its W beat
  input wire [DATA_W-1:0] eng_w_data_i;  // the slot's W data
  input wire [BB-1:0] eng_w_strb_i;  // the slot's W strobes

  wire                          wp_wqi_valid;
  wire [              WQ_W-1:0] wp_wqi_data;
  wire                          wp_wqi_pop;
  wire                          wp_wqo_valid;
  wire [              WQ_W-1:0] wp_wqo_data;
  wire                          wp_wqo_pop;
  (* unused *)
  wire [$clog2(WQ_DEPTH+1)-1:0] wp_wqi_count_unused;
  (* unused *)
  wire [$clog2(WQ_DEPTH+1)-1:0] wp_wqo_count_unused;

  hk_fifo_sync #(
      .W    (WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wqi_push_i),
      .in_ready_o (wqi_ready_o),
      .in_data_i  (wqi_data_i),
      .out_valid_o(wp_wqi_valid),
      .out_ready_i(wp_wqi_pop),
      .out_data_o (wp_wqi_data),
      .count_o    (wp_wqi_count_unused)
  );

  hk_fifo_sync #(
      .W    (WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wqo_push_i),
      .in_ready_o (wqo_ready_o),
      .in_data_i  (wqo_data_i),
      .out_valid_o(wp_wqo_valid),
      .out_ready_i(wp_wqo_pop),
      .out_data_o (wp_wqo_data),
      .count_o    (wp_wqo_count_unused)
  );

  wire                 wp_wqi_atomic = wp_wqi_data[0];
  wire    [SLOT_W-1:0] wp_wqi_slot = wp_wqi_data[1+:SLOT_W];
  wire                 wp_wqo_eng = wp_wqo_data[0];
  wire    [SLOT_W-1:0] wp_wqo_slot = wp_wqo_data[1+:SLOT_W];
  wire                 wp_w_cap = wp_wqi_valid && wp_wqi_atomic;
  wire                 wp_pt_w_go = wp_wqi_valid && !wp_wqi_atomic && wp_wqo_valid && !wp_wqo_eng;
  wire                 wp_eng_w_go = wp_wqo_valid && wp_wqo_eng;
  wire                 wp_s_w_last = s_w_payload_i[HK_W_LAST_LSB];
  wire                 wp_w_cap_hs = s_w_valid_i && wp_w_cap;
  reg     [       1:0] wp_wcap_idx_d;  // beat index of the atomic W burst being taken
  reg     [       1:0] wp_wcap_idx_q;
  reg                  wp_wout_idx_d;  // beat index of the slot's W burst leaving
  reg                  wp_wout_idx_q;
  reg     [  LO_W-1:0] wp_w_addr_lo;
  reg     [       2:0] wp_w_osz;
  reg     [     127:0] wp_o_res;
  reg     [  LO_W-1:0] wp_o_addr_lo;
  reg     [       2:0] wp_o_isz;
  reg                  wp_o_nb2;

  integer              wf;
  always @(*) begin
    wp_w_addr_lo = {LO_W{1'b0}};
    wp_w_osz     = 3'd0;
    wp_o_res     = 128'd0;
    wp_o_addr_lo = {LO_W{1'b0}};
    wp_o_isz     = 3'd0;
    wp_o_nb2     = 1'b0;
    for (wf = 0; wf < NUM_SLOTS; wf = wf + 1) begin
      if (wp_wqi_slot == wf[SLOT_W-1:0]) begin
        wp_w_addr_lo = slot_addr_lo_i[wf*12+:LO_W];
        wp_w_osz     = slot_osz_i[wf*3+:3];
      end
      if (wp_wqo_slot == wf[SLOT_W-1:0]) begin
        wp_o_res     = slot_vbuf_i[wf*128+:128];
        wp_o_addr_lo = slot_addr_lo_i[wf*12+:LO_W];
        wp_o_isz     = slot_isz_i[wf*3+:3];
        wp_o_nb2     = slot_nb2_i[wf];
      end
    end
  end

  wire wp_eng_w_last = !wp_o_nb2 || wp_wout_idx_q;
  wire [HK_W_W-1:0] wp_eng_w = {wp_eng_w_last, eng_w_strb_i, eng_w_data_i};

  assign s_w_ready_o = wp_w_cap || (wp_pt_w_go && m_w_ready_i);
  assign m_w_valid_o = wp_eng_w_go || (wp_pt_w_go && s_w_valid_i);
  assign m_w_payload_o = wp_eng_w_go ? wp_eng_w : s_w_payload_i;
  assign wp_wqi_pop = s_w_valid_i && s_w_ready_o && wp_s_w_last;
  assign wp_wqo_pop = m_w_valid_o && m_w_ready_i && m_w_payload_o[HK_W_LAST_LSB];

  integer wc;
  always @(*) begin
    for (wc = 0; wc < NUM_SLOTS; wc = wc + 1) begin
      slot_wcap_o[wc] = wp_w_cap_hs && (wp_wqi_slot == wc[SLOT_W-1:0]);
      slot_wout_last_o[wc] = wp_eng_w_go && m_w_ready_i && wp_eng_w_last &&
          (wp_wqo_slot == wc[SLOT_W-1:0]);
    end
  end

  always @(*) begin
    wp_wcap_idx_d = wp_wcap_idx_q;
    if (wp_w_cap_hs) begin
      wp_wcap_idx_d = wp_s_w_last ? 2'd0 : wp_wcap_idx_q + 2'd1;
    end
  end

  always @(*) begin
    wp_wout_idx_d = wp_wout_idx_q;
    if (wp_eng_w_go && m_w_ready_i) begin
      wp_wout_idx_d = !wp_eng_w_last;
    end
  end


  assign w_addr_lo_o = wp_w_addr_lo;
  assign w_osz_o     = wp_w_osz;
  assign w_idx_o     = wp_wcap_idx_q;
  assign o_res_o     = wp_o_res;
  assign o_addr_lo_o = wp_o_addr_lo;
  assign o_isz_o     = wp_o_isz;
  assign o_nb2_o     = wp_o_nb2;
  assign o_idx_o     = wp_wout_idx_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wp_wcap_idx_q <= 2'd0;
      wp_wout_idx_q <= 1'b0;
    end else begin
      wp_wcap_idx_q <= wp_wcap_idx_d;
      wp_wout_idx_q <= wp_wout_idx_d;
    end
  end

endmodule

`default_nettype wire
