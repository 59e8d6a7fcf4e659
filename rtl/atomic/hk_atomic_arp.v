// hk_atomic_arp: AR path of the atomic engine (hk_atomic_eng).
// Function: m_ar takes, in this order, a request presented and not yet taken, a slot's read
// (round-robin among the slots), a parked AR that may leave (hk_atomic_park), the AR at s_ar.
// An AR at s_ar that overlaps a slot's lock (hk_atomic_rng, hk_atomic_ovl) or has the fabric
// ID of a parked AR is parked, so that later ARs pass it; any other AR passes on wires.
// old_o: an AR presented on m_ar (not a slot's read) in the cycle of a legal atomic's
// reservation (rsv_i) has not yet been taken; the engine's take waits for it.
// Latency: zero cycles from s_ar to m_ar; a parked AR leaves one cycle after it was parked at
// the earliest. Handshakes: valid/ready; a request presented on m_ar stays until taken.
// Parameters: FID_W, ADDR_W, DATA_W, USER_W, MGR_ID_W as hk_atomic_eng (the AX packing),
// NUM_SLOTS, PARK (checked by hk_atomic_eng).
`default_nettype none

module hk_atomic_arp #(
    parameter integer FID_W     = 4,
    parameter integer ADDR_W    = 32,
    parameter integer DATA_W    = 64,
    parameter integer USER_W    = 2,
    parameter integer MGR_ID_W  = 4,
    parameter integer NUM_SLOTS = 2,
    parameter integer PARK      = 2
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Upstream AR
    s_ar_valid_i,
    s_ar_ready_o,
    s_ar_id_i,
    s_ar_payload_i,
    // Downstream AR
    m_ar_valid_o,
    m_ar_ready_i,
    m_ar_id_o,
    m_ar_payload_o,
    // Slots: locks, reads
    lock_on_i,
    lock_page_i,
    lock_lo_i,
    lock_hi_i,
    slot_fid_i,
    slot_ax_i,
    slot_req_i,
    slot_ack_o,
    // Reservation of a legal atomic
    rsv_i,
    old_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"

  localparam integer SLOT_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam integer PG_W = ADDR_W - 12;  // 4 KiB page number

  // Sources of m_ar.
  localparam [1:0] ARS_PT = 2'd0;  // the AR at s_ar
  localparam [1:0] ARS_PARK = 2'd1;  // a parked AR
  localparam [1:0] ARS_ENG = 2'd2;  // a slot's read

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Upstream AR
  input wire s_ar_valid_i;  // AR valid
  output wire s_ar_ready_o;  // AR taken
  input wire [FID_W-1:0] s_ar_id_i;  // fabric ID
  input wire [HK_AX_W-1:0] s_ar_payload_i;  // AX payload
  // Downstream AR
  output wire m_ar_valid_o;  // AR valid
  input wire m_ar_ready_i;  // AR taken
  output wire [FID_W-1:0] m_ar_id_o;  // fabric ID
  output wire [HK_AX_W-1:0] m_ar_payload_o;  // AX payload
  // Slots
  input wire [NUM_SLOTS-1:0] lock_on_i;  // slot k's lock is held
  input wire [NUM_SLOTS*PG_W-1:0] lock_page_i;  // its 4 KiB page
  input wire [NUM_SLOTS*12-1:0] lock_lo_i;  // its first byte offset
  input wire [NUM_SLOTS*12-1:0] lock_hi_i;  // its last byte offset
  input wire [NUM_SLOTS*FID_W-1:0] slot_fid_i;  // slot k's fabric ID
  input wire [NUM_SLOTS*HK_AX_W-1:0] slot_ax_i;  // slot k's read request
  input wire [NUM_SLOTS-1:0] slot_req_i;  // slot k requests its read
  output wire [NUM_SLOTS-1:0] slot_ack_o;  // slot k's read is taken
  // Reservation
  input wire rsv_i;  // a legal atomic is reserved in this cycle
  output wire old_o;  // an AR presented at the reservation is not yet taken

  // ---------------------------------------------------------------------------------------
  wire [   ADDR_W-1:0] ap_addr = s_ar_payload_i[HK_AX_ADDR_LSB+:ADDR_W];
  wire [         11:0] ap_ar_start;
  wire [         11:0] ap_ar_end;
  wire                 ap_ar_wild;
  wire [NUM_SLOTS-1:0] ap_ar_hitv;
  wire                 ap_pk_id_hit;
  wire                 ap_pk_in_ready;
  wire                 ap_pk_out_valid;
  wire [    FID_W-1:0] ap_pk_out_id;
  wire [  HK_AX_W-1:0] ap_pk_out_ax;
  wire [NUM_SLOTS-1:0] ap_ar_gnt;
  (* unused *)
  wire [   SLOT_W-1:0] ap_ar_gnt_idx_unused;
  wire                 ap_ar_gnt_valid;
  reg                  ap_ar_pend_d;  // the AR presented on m_ar was not taken
  reg                  ap_ar_pend_q;
  reg  [          1:0] ap_ar_src_d;
  reg  [          1:0] ap_ar_src_q;
  reg  [          1:0] ap_ar_src;

  hk_atomic_rng u_ar_rng (
      .addr_lo_i(ap_addr[11:0]),
      .len_i    (s_ar_payload_i[HK_AX_LEN_LSB+:HK_LEN_W]),
      .size_i   (s_ar_payload_i[HK_AX_SIZE_LSB+:HK_SIZE_W]),
      .burst_i  (s_ar_payload_i[HK_AX_BURST_LSB+:HK_BURST_W]),
      .start_o  (ap_ar_start),
      .end_o    (ap_ar_end),
      .wild_o   (ap_ar_wild)
  );

  hk_atomic_ovl #(
      .ADDR_W(ADDR_W),
      .N     (NUM_SLOTS)
  ) u_ar_ovl (
      .page_i     (ap_addr[ADDR_W-1:12]),
      .start_i    (ap_ar_start),
      .end_i      (ap_ar_end),
      .wild_i     (ap_ar_wild),
      .lock_on_i  (lock_on_i),
      .lock_page_i(lock_page_i),
      .lock_lo_i  (lock_lo_i),
      .lock_hi_i  (lock_hi_i),
      .hit_o      (ap_ar_hitv)
  );

  wire ap_ar_park_need = (ap_ar_hitv != {NUM_SLOTS{1'b0}}) || ap_pk_id_hit;
  wire ap_ar_pt_pend = ap_ar_pend_q && (ap_ar_src_q == ARS_PT);
  wire ap_pk_go = s_ar_valid_i && ap_ar_park_need && !ap_ar_pt_pend;
  wire ap_pk_hs = ap_pk_go && ap_pk_in_ready;

  always @(*) begin
    if (ap_ar_pend_q) begin
      ap_ar_src = ap_ar_src_q;
    end else if (ap_ar_gnt_valid) begin
      ap_ar_src = ARS_ENG;
    end else if (ap_pk_out_valid) begin
      ap_ar_src = ARS_PARK;
    end else begin
      ap_ar_src = ARS_PT;
    end
  end

  reg [FID_W-1:0] ap_eng_ar_id;
  reg [HK_AX_W-1:0] ap_eng_ar_ax;

  integer gr;
  always @(*) begin
    ap_eng_ar_id = {FID_W{1'b0}};
    ap_eng_ar_ax = {HK_AX_W{1'b0}};
    for (gr = 0; gr < NUM_SLOTS; gr = gr + 1) begin
      if (ap_ar_gnt[gr]) begin
        ap_eng_ar_id = ap_eng_ar_id | slot_fid_i[gr*FID_W+:FID_W];
        ap_eng_ar_ax = ap_eng_ar_ax | slot_ax_i[gr*HK_AX_W+:HK_AX_W];
      end
    end
  end

  wire ap_pt_ar_valid = (ap_ar_src == ARS_PT) && s_ar_valid_i && (ap_ar_pend_q || !ap_ar_park_need);
  wire ap_eng_ar_valid = (ap_ar_src == ARS_ENG) && ap_ar_gnt_valid;
  wire ap_pk_ar_valid = (ap_ar_src == ARS_PARK) && ap_pk_out_valid;
  wire ap_m_ar_hs = m_ar_valid_o && m_ar_ready_i;
  wire ap_eng_ar_hs = ap_eng_ar_valid && m_ar_ready_i;

  hk_rr_arb #(
      .N    (NUM_SLOTS),
      .IDX_W(SLOT_W)
  ) u_ar_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (slot_req_i),
      .gnt_o      (ap_ar_gnt),
      .gnt_idx_o  (ap_ar_gnt_idx_unused),
      .gnt_valid_o(ap_ar_gnt_valid),
      .ack_i      (ap_eng_ar_hs)
  );

  hk_atomic_park #(
      .FID_W (FID_W),
      .ADDR_W(ADDR_W),
      .AX_W  (HK_AX_W),
      .N_LOCK(NUM_SLOTS),
      .PARK  (PARK)
  ) u_park (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_id_i    (s_ar_id_i),
      .id_hit_o   (ap_pk_id_hit),
      .in_valid_i (ap_pk_go),
      .in_ready_o (ap_pk_in_ready),
      .in_ax_i    (s_ar_payload_i),
      .in_start_i (ap_ar_start),
      .in_end_i   (ap_ar_end),
      .in_wild_i  (ap_ar_wild),
      .lock_on_i  (lock_on_i),
      .lock_page_i(lock_page_i),
      .lock_lo_i  (lock_lo_i),
      .lock_hi_i  (lock_hi_i),
      .out_valid_o(ap_pk_out_valid),
      .out_pres_i (ap_ar_src == ARS_PARK),
      .out_ready_i(m_ar_ready_i),
      .out_id_o   (ap_pk_out_id),
      .out_ax_o   (ap_pk_out_ax)
  );

  assign slot_ack_o = ap_eng_ar_hs ? ap_ar_gnt : {NUM_SLOTS{1'b0}};
  assign m_ar_valid_o = ap_pt_ar_valid || ap_eng_ar_valid || ap_pk_ar_valid;
  assign m_ar_id_o = (ap_ar_src == ARS_ENG) ? ap_eng_ar_id :
                     (ap_ar_src == ARS_PARK) ? ap_pk_out_id : s_ar_id_i;
  assign m_ar_payload_o = (ap_ar_src == ARS_ENG) ? ap_eng_ar_ax :
                          (ap_ar_src == ARS_PARK) ? ap_pk_out_ax : s_ar_payload_i;
  assign s_ar_ready_o = (ap_pt_ar_valid && m_ar_ready_i) || ap_pk_hs;

  always @(*) begin
    ap_ar_pend_d = m_ar_valid_o && !m_ar_ready_i;
    ap_ar_src_d  = ap_ar_src;
  end


  // An AR presented and not taken in the reservation cycle is older than the lock and is not
  // withdrawn: the engine's take waits until it has been taken (and so allocated in the
  // tracker). A slot's own read overlaps no other lock and is not waited for.
  reg ap_old_d;
  reg ap_old_q;

  always @(*) begin
    ap_old_d = ap_old_q;
    if (rsv_i) begin
      ap_old_d = m_ar_valid_o && !m_ar_ready_i && (ap_ar_src != ARS_ENG);
    end else if (ap_m_ar_hs) begin
      ap_old_d = 1'b0;
    end
  end

  assign old_o = ap_old_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ap_ar_pend_q <= 1'b0;
      ap_ar_src_q  <= ARS_PT;
      ap_old_q     <= 1'b0;
    end else begin
      ap_ar_pend_q <= ap_ar_pend_d;
      ap_ar_src_q  <= ap_ar_src_d;
      ap_old_q     <= ap_old_d;
    end
  end

endmodule

`default_nettype wire
