// hk_perf_sel: source select, filter and classification of one counter group (doc/units/
// perf.rst, "Source binding", "Filter", "Cycle accounting", "Latency histogram and
// statistics").
// Function: the group's candidate sources are the ports p (of either kind) with p mod BIND =
// GRP mod BIND, both directions. Stage 1 (cycle t of the events): a select of the candidates'
// fields (transaction, latency) by the binding, the filter compares, into the stage-1
// register with the selected TXN and LAT handshakes of cycle t as its load enable. Stage 2
// (cycle t+1): a select of the candidates' stage-0 condition registers, gated by the bad
// binding and the group's counting state (count_i: counting and EN, both registers), the cycle
// class, the leading-one detect of the latency and its bin, into the stage-2 register: one
// increment bit per RAM-backed counter (RAM slot order, hk_perf.vh), AxLEN + 1 of a matching
// transaction, a counted latency and its value.
// Latency: the stage-2 outputs hold the events of cycle t in cycle t+2.
// Handshakes: none; observation only.
// Timing: stage 1: a select over at most 2 (NUM_MGR + NUM_SUB) / BIND sources and one
// ADDR_W-bit compare pair; stage 2: a select of the same size, a 16-bit leading-one detect, a
// 5-bit subtract.
// Parameters: NUM_MGR, NUM_SUB 1..8; GRP 0..15; BIND 1, 2, 4 or 8; ADDR_W 32..63; ID_W;
// E_W = HK_PERF_E_NUM; F_W the source field width (hk_perf_src, checked).
`default_nettype none

module hk_perf_sel #(
    parameter integer NUM_MGR = 2,
    parameter integer NUM_SUB = 3,
    parameter integer GRP     = 0,
    parameter integer BIND    = 1,
    parameter integer ADDR_W  = 32,
    parameter integer BND_W   = 33,                          // window bounds: max(ADDR_W, 33)
    parameter integer ID_W    = 5,
    parameter integer E_W     = 15,
    parameter integer F_W     = 2 + 5 + 4 + 32 + 8 + 16 + 5
) (
    input  wire                               clk_i,     // fabric clock
    input  wire                               rst_ni,    // asynchronous reset, active low
    // Sources (hk_perf_src)
    input  wire [2*(NUM_MGR+NUM_SUB)*E_W-1:0] evt_i,     // stage-0 condition registers
    input  wire [2*(NUM_MGR+NUM_SUB)*F_W-1:0] fld_i,     // fields and handshakes (wires)
    // Configuration (registers of hk_perf_grp)
    input  wire                               sub_i,     // GRP_CTRL.SUB
    input  wire [                        2:0] port_i,    // GRP_CTRL.PORT
    input  wire                               dir_i,     // GRP_CTRL.DIR
    input  wire                               bad_i,     // the binding names no source
    input  wire [                        1:0] mode_i,    // GRP_CTRL.FLT_MODE
    input  wire [                   ID_W-1:0] id_lo_i,   // FLT_ID.ID_LO
    input  wire [                   ID_W-1:0] id_hi_i,   // FLT_ID.ID_HI
    input  wire [                        3:0] qos_lo_i,  // FLT_QOS.QOS_LO
    input  wire [                        3:0] qos_hi_i,  // FLT_QOS.QOS_HI
    input  wire [                  BND_W-1:0] base_i,    // window base
    input  wire [                  BND_W-1:0] limit_i,   // window limit
    input  wire [                        3:0] shift_i,   // HIST_CFG.SHIFT
    input  wire                               count_i,   // counting and EN (for cycle t+1)
    // Stage 2
    output wire [                       24:0] inc_o,     // per RAM slot: +1
    output wire [                        8:0] beats_o,   // TXN_BEATS increment
    output wire                               lat_v_o,   // a counted latency
    output wire [                       15:0] lat_o      // its cycles
);

  `include "hk_perf.vh"

  localparam integer NSRC = 2 * (NUM_MGR + NUM_SUB);
  localparam integer RES = GRP % BIND;  // the port residue of this group
  localparam integer NMC = (NUM_MGR > RES) ? ((NUM_MGR - RES + BIND - 1) / BIND) : 0;
  localparam integer NSC = (NUM_SUB > RES) ? ((NUM_SUB - RES + BIND - 1) / BIND) : 0;
  localparam integer NCAND = 2 * (NMC + NSC);  // candidate sources (at least 0)
  localparam integer SEL_W = (NCAND > 1) ? $clog2(NCAND) : 1;
  localparam integer NPAD = 1 << SEL_W;
  localparam integer BIND_W = (BIND > 1) ? $clog2(BIND) : 0;
  localparam [31:0] SUB_C_W = 2 * NMC;
  localparam [5:0] SUB_C = SUB_C_W[5:0];  // the first subordinate candidate
  // Field layout (hk_perf_src): {lid, lat, len, addr, qos, id} above two handshake bits.
  localparam integer F_TXN = 0;
  localparam integer F_LAT = 1;
  localparam integer F_ID = 2;
  localparam integer F_QOS = F_ID + ID_W;
  localparam integer F_ADDR = F_QOS + 4;
  localparam integer F_LEN = F_ADDR + ADDR_W;
  localparam integer F_LATV = F_LEN + 8;
  localparam integer F_LID = F_LATV + 16;
  localparam integer F_W_EXP = F_LID + ID_W;

  generate
    if ((BIND != 1) && (BIND != 2) && (BIND != 4) && (BIND != 8)) begin : g_err_bind
      initial begin
        $display("ERROR: hk_perf_sel: BIND = %0d must be 1, 2, 4 or 8", BIND);
        $finish;
      end
    end
    if (F_W != F_W_EXP) begin : g_err_f_w
      initial begin
        $display("ERROR: hk_perf_sel: F_W = %0d must be %0d", F_W, F_W_EXP);
        $finish;
      end
    end
    if (E_W != HK_PERF_E_NUM) begin : g_err_e_w
      initial begin
        $display("ERROR: hk_perf_sel: E_W = %0d must be %0d", E_W, HK_PERF_E_NUM);
        $finish;
      end
    end
    if ((NCAND < 2) || (HK_PERF_RAM_N != 25)) begin : g_err_cand
      initial begin
        $display("ERROR: hk_perf_sel: group %0d has %0d candidate sources", GRP, NCAND);
        $finish;
      end
    end
  endgenerate

  // The sources of other residues are not this group's (BIND > 1).
  (* unused *)
  wire psl_unused_src = ^{evt_i, fld_i};

  // Candidate c: managers first (c = 2q + d for port RES + BIND q), then subordinates.
  wire [NPAD*E_W-1:0] psl_cand_evt;
  wire [NPAD*F_W-1:0] psl_cand_fld;

  genvar gc;
  generate
    for (gc = 0; gc < NPAD; gc = gc + 1) begin : g_cand
      if (gc < 2 * NMC) begin : g_mgr
        localparam integer SRC = 2 * (RES + BIND * (gc / 2)) + (gc % 2);
        assign psl_cand_evt[gc*E_W+:E_W] = evt_i[SRC*E_W+:E_W];
        assign psl_cand_fld[gc*F_W+:F_W] = fld_i[SRC*F_W+:F_W];
      end else if (gc < NCAND) begin : g_sub
        localparam integer SRC = 2 * (NUM_MGR + RES + BIND * ((gc - 2 * NMC) / 2)) + (gc % 2);
        assign psl_cand_evt[gc*E_W+:E_W] = evt_i[SRC*E_W+:E_W];
        assign psl_cand_fld[gc*F_W+:F_W] = fld_i[SRC*F_W+:F_W];
      end else begin : g_pad
        assign psl_cand_evt[gc*E_W+:E_W] = {E_W{1'b0}};
        assign psl_cand_fld[gc*F_W+:F_W] = {F_W{1'b0}};
      end
    end
  endgenerate

  // Candidate index of the binding: port p = RES + BIND q, so q = p >> log2(BIND).
  wire [5:0] psl_port_w = {3'd0, port_i};
  wire [5:0] psl_q = psl_port_w >> BIND_W;
  wire [5:0] psl_mgr_c = {psl_q[4:0], dir_i};
  (* unused *)
  wire psl_unused_q = psl_q[5];
  wire [5:0] psl_cand_c = sub_i ? (psl_mgr_c + SUB_C) : psl_mgr_c;
  wire [SEL_W-1:0] psl_c = psl_cand_c[SEL_W-1:0];
  (* unused *)
  wire [5:0] psl_unused_c = psl_cand_c;  // bits above SEL_W: a bad binding only

  // One-hot selects by the registered binding (a 2:1 select costs two cells on ASAP7, an
  // AND-OR of one-hot terms about one per three inputs): the one-hot candidate vector is a
  // decode of the configuration, zero for a bad binding.
  reg [NPAD-1:0] psl_oh;
  reg [E_W-1:0] psl_sel_evt;
  reg [F_W-1:0] psl_sel_fld;

  always @(*) begin : p_oh
    integer c;
    for (c = 0; c < NPAD; c = c + 1) begin
      psl_oh[c] = !bad_i && (psl_c == c[SEL_W-1:0]);
    end
  end

  always @(*) begin : p_sel
    integer c;
    psl_sel_evt = {E_W{1'b0}};
    psl_sel_fld = {F_W{1'b0}};
    for (c = 0; c < NCAND; c = c + 1) begin
      psl_sel_evt = psl_sel_evt | (psl_cand_evt[c*E_W+:E_W] & {E_W{psl_oh[c]}});
      psl_sel_fld = psl_sel_fld | (psl_cand_fld[c*F_W+:F_W] & {F_W{psl_oh[c]}});
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1 (cycle t): filter on the selected fields.
  // ---------------------------------------------------------------------------------------
  wire [ID_W-1:0] psl_id = psl_sel_fld[F_ID+:ID_W];
  wire [3:0] psl_qos = psl_sel_fld[F_QOS+:4];
  wire [ADDR_W-1:0] psl_addr = psl_sel_fld[F_ADDR+:ADDR_W];
  wire [ID_W-1:0] psl_lid = psl_sel_fld[F_LID+:ID_W];
  wire [BND_W-1:0] psl_addr_ext = {{(BND_W - ADDR_W) {1'b0}}, psl_addr};
  reg psl_match;

  always @(*) begin : p_match
    case (mode_i)
      HK_PERF_FLT_ID_RANGE: psl_match = (psl_id >= id_lo_i) && (psl_id <= id_hi_i);
      HK_PERF_FLT_QOS_RANGE: psl_match = (psl_qos >= qos_lo_i) && (psl_qos <= qos_hi_i);
      HK_PERF_FLT_ADDR: psl_match = (psl_addr_ext >= base_i) && (psl_addr_ext <= limit_i);
      default: psl_match = 1'b1;
    endcase
  end

  wire psl_lat_ok = (mode_i != HK_PERF_FLT_ID_RANGE) || ((psl_lid >= id_lo_i) &&
      (psl_lid <= id_hi_i));

  reg psl_s1_match_q;
  reg [7:0] psl_s1_len_q;
  reg psl_s1_lat_ok_q;
  reg [15:0] psl_s1_lat_q;

  // Datapath: loaded with the handshake of the selected source, read only with its stage-0
  // condition bit in the next cycle.
  always @(posedge clk_i) begin : p_s1
    if (psl_sel_fld[F_TXN]) begin
      psl_s1_match_q <= psl_match;
      psl_s1_len_q   <= psl_sel_fld[F_LEN+:8];
    end
    if (psl_sel_fld[F_LAT]) begin
      psl_s1_lat_ok_q <= psl_lat_ok;
      psl_s1_lat_q    <= psl_sel_fld[F_LATV+:16];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2 (cycle t+1): conditions, class, bin.
  // ---------------------------------------------------------------------------------------
  wire [E_W-1:0] psl_c_evt = psl_sel_evt & {E_W{count_i}};
  wire psl_txn = psl_c_evt[HK_PERF_E_TXN] && psl_s1_match_q;
  wire psl_lat = psl_c_evt[HK_PERF_E_LAT] && psl_s1_lat_ok_q;

  // Leading one of the latency: p = its position plus 1, 0 for a latency of 0.
  reg [4:0] psl_p;

  always @(*) begin : p_lod
    integer b;
    psl_p = 5'd0;
    for (b = 0; b < 16; b = b + 1) begin
      if (psl_s1_lat_q[b]) begin
        psl_p = b[4:0] + 5'd1;
      end
    end
  end

  // Bin: 0 when p <= S, else min(p - S, 9).
  wire [4:0] psl_p_minus_s = psl_p - {1'b0, shift_i};
  reg  [3:0] psl_bin;

  always @(*) begin : p_bin
    if (psl_p <= {1'b0, shift_i}) begin
      psl_bin = 4'd0;
    end else if (psl_p_minus_s >= 5'd9) begin
      psl_bin = 4'd9;
    end else begin
      psl_bin = psl_p_minus_s[3:0];
    end
  end

  reg [24:0] psl_inc;

  always @(*) begin : p_inc
    integer h;
    psl_inc     = 25'd0;
    psl_inc[0]  = !psl_c_evt[HK_PERF_E_BEAT] && psl_c_evt[HK_PERF_E_REQ];  // CYC_ARB
    psl_inc[1]  = psl_c_evt[HK_PERF_E_BEAT];  // CYC_XFER
    psl_inc[2]  = psl_txn;  // TXNS
    psl_inc[3]  = psl_c_evt[HK_PERF_E_ADDR_V];
    psl_inc[4]  = psl_c_evt[HK_PERF_E_DATA_V];
    psl_inc[5]  = psl_c_evt[HK_PERF_E_LOST];
    psl_inc[6]  = psl_c_evt[HK_PERF_E_WORDER];
    psl_inc[7]  = psl_c_evt[HK_PERF_E_REMAP];
    psl_inc[8]  = psl_c_evt[HK_PERF_E_ROB];
    psl_inc[9]  = psl_c_evt[HK_PERF_E_QOS];
    psl_inc[10] = psl_c_evt[HK_PERF_E_FW];
    psl_inc[11] = psl_c_evt[HK_PERF_E_OWN_USED];
    psl_inc[12] = psl_c_evt[HK_PERF_E_OWN_UNUSED];
    psl_inc[13] = psl_c_evt[HK_PERF_E_OTHER];
    psl_inc[14] = psl_lat;  // LAT_COUNT
    for (h = 0; h < HK_PERF_HIST_NUM; h = h + 1) begin
      psl_inc[HK_PERF_J_HIST+h] = psl_lat && (psl_bin == h[3:0]);
    end
  end

  reg [24:0] psl_s2_inc_q;
  reg        psl_s2_txn_q;
  reg        psl_s2_lat_q;
  reg [ 8:0] psl_s2_beats_q;
  reg [15:0] psl_s2_latv_q;

  always @(posedge clk_i or negedge rst_ni) begin : p_s2_ctrl
    if (!rst_ni) begin
      psl_s2_inc_q <= 25'd0;
      psl_s2_txn_q <= 1'b0;
      psl_s2_lat_q <= 1'b0;
    end else begin
      psl_s2_inc_q <= psl_inc;
      psl_s2_txn_q <= psl_txn;
      psl_s2_lat_q <= psl_lat;
    end
  end

  always @(posedge clk_i) begin : p_s2_data
    if (psl_txn) begin
      psl_s2_beats_q <= {1'b0, psl_s1_len_q} + 9'd1;
    end
    if (psl_lat) begin
      psl_s2_latv_q <= psl_s1_lat_q;
    end
  end

  assign inc_o   = psl_s2_inc_q;
  assign beats_o = psl_s2_txn_q ? psl_s2_beats_q : 9'd0;
  assign lat_v_o = psl_s2_lat_q;
  assign lat_o   = psl_s2_latv_q;

endmodule

`default_nettype wire
