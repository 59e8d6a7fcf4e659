// hk_perf_store: the counter RAM of the performance monitor (doc/units/perf.rst, "Counter
// storage"): one hk_ram_2p of words of HK_PERF_LANES x HI_W bits, the upper bits of the
// RAM-backed counters, word w of group g at address 8 g + w; its flush pointer, the commit
// stage, and the counter reads and loads of the register block.
// Function: a pointer walks the HK_PERF_WORDS x GROUPS words and reads one per cycle; in the
// next cycle (commit, cm_v_o with cm_g_o, cm_w_o) the word is written back with each lane's
// upper bits (z ? 0 : old) + cp, from the committed group's cp and z (cm_cp_i, cm_z_i, ORed
// over the groups, which gate them), and cm_f1_o tells the group which lanes are now all
// ones. A register access to a counter reads its word in place of the pointer (steal_i, the
// cycle after the request) and its commit cycle returns the word's four values
// (cm_val_o: {upper bits, the group's lo}); a load replaces one lane's upper bits in that
// commit. A word is never read in the cycle of its own commit: the pointer does not read in
// the request cycle (steal_next_i), in the steal cycle, nor when its word was read in the
// cycle before.
// Latency: read in cycle c, commit and values in c+1. Handshakes: none.
// Timing: the commit is one HI_W-bit increment per lane from the RAM's output register (the
// group's cp and z from registers) into the RAM's write port and the groups' f1 registers.
// Parameters: GROUPS 1..16; LO_W 4..16.
`default_nettype none

module hk_perf_store #(
    parameter integer GROUPS = 4,
    parameter integer LO_W   = 8
) (
    input  wire               clk_i,         // fabric clock
    input  wire               rst_ni,        // asynchronous reset, active low
    // Register accesses to counters (hk_perf_regs)
    input  wire               steal_next_i,  // a counter access is requested now
    input  wire               steal_i,       // read its word now
    input  wire [        3:0] steal_g_i,     // its group
    input  wire [        2:0] steal_w_i,     // its word
    input  wire               load_i,        // load a lane in this cycle's commit
    input  wire [        1:0] load_lane_i,   // the lane
    input  wire [32-LO_W-1:0] load_hi_i,     // its upper bits
    // Commit, to and from the groups
    output wire               cm_v_o,        // a word is committed in this cycle
    output wire [        3:0] cm_g_o,        // its group
    output wire [        2:0] cm_w_o,        // its word
    input  wire [        3:0] cm_cp_i,       // OR of the groups: cp per lane
    input  wire               cm_z_i,        // OR of the groups: z of the word
    input  wire [ 4*LO_W-1:0] cm_lo_i,       // OR of the groups: lo per lane
    output wire [        3:0] cm_f1_o,       // per lane: written bits all ones
    output wire [   4*32-1:0] cm_val_o       // per lane: the counter's value
);

  `include "hk_perf.vh"

  localparam integer HI_W = 32 - LO_W;
  localparam integer W = HK_PERF_LANES * HI_W;
  localparam integer DEPTH_G = GROUPS * (1 << HK_PERF_WORD_AW);
  localparam integer DEPTH = (DEPTH_G > HK_PERF_RAM_MIN_DEPTH) ? DEPTH_G : HK_PERF_RAM_MIN_DEPTH;
  localparam integer AW = $clog2(DEPTH);
  localparam [HI_W-1:0] HI_ONES = {HI_W{1'b1}};
  localparam [31:0] LAST_G_W = GROUPS - 1;
  localparam [31:0] LAST_W_W = HK_PERF_WORDS - 1;
  localparam [3:0] LAST_G = LAST_G_W[3:0];
  localparam [2:0] LAST_W = LAST_W_W[2:0];

  generate
    if ((GROUPS < 1) || (GROUPS > 16)) begin : g_err_groups
      initial begin
        $display("ERROR: hk_perf_store: GROUPS = %0d must be 1..16", GROUPS);
        $finish;
      end
    end
    if ((LO_W < 4) || (LO_W > 16) || (HK_PERF_LANES != 4)) begin : g_err_lo_w
      initial begin
        $display("ERROR: hk_perf_store: LO_W = %0d must be 4..16 (4 lanes)", LO_W);
        $finish;
      end
    end
  endgenerate


  // ---------------------------------------------------------------------------------------
  // Flush pointer and read port.
  // ---------------------------------------------------------------------------------------
  reg [3:0] pst_ptr_g_q;
  reg [2:0] pst_ptr_w_q;
  reg pst_cm_v_q;  // commit stage: a word was read in the cycle before
  reg [3:0] pst_cm_g_q;
  reg [2:0] pst_cm_w_q;
  wire pst_ptr_same = pst_cm_v_q && (pst_cm_g_q == pst_ptr_g_q) && (pst_cm_w_q == pst_ptr_w_q);
  wire pst_ptr_re = !steal_i && !steal_next_i && !pst_ptr_same;
  wire pst_re = pst_ptr_re || steal_i;
  wire [3:0] pst_rd_g = steal_i ? steal_g_i : pst_ptr_g_q;
  wire [2:0] pst_rd_w = steal_i ? steal_w_i : pst_ptr_w_q;
  // Word addresses 8 g + w (AW >= 6; the group's bits above GROUPS - 1 are 0).
  wire [10:0] pst_raddr_full = {4'd0, pst_rd_g, pst_rd_w};
  wire [10:0] pst_waddr_full = {4'd0, pst_cm_g_q, pst_cm_w_q};
  (* unused *)
  wire pst_unused_addr = ^{pst_raddr_full[10:AW], pst_waddr_full[10:AW]};

  always @(posedge clk_i or negedge rst_ni) begin : p_ptr
    if (!rst_ni) begin
      pst_ptr_g_q <= 4'd0;
      pst_ptr_w_q <= 3'd0;
      pst_cm_v_q  <= 1'b0;
      pst_cm_g_q  <= 4'd0;
      pst_cm_w_q  <= 3'd0;
    end else begin
      if (pst_ptr_re) begin
        if (pst_ptr_w_q == LAST_W) begin
          pst_ptr_w_q <= 3'd0;
          pst_ptr_g_q <= (pst_ptr_g_q == LAST_G) ? 4'd0 : (pst_ptr_g_q + 4'd1);
        end else begin
          pst_ptr_w_q <= pst_ptr_w_q + 3'd1;
        end
      end
      pst_cm_v_q <= pst_re;
      if (pst_re) begin
        pst_cm_g_q <= pst_rd_g;
        pst_cm_w_q <= pst_rd_w;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Commit: upper bits plus the pending carry (0 plus it for a word marked zero), or the load.
  // ---------------------------------------------------------------------------------------
  wire [W-1:0] pst_rdata;
  reg  [W-1:0] pst_wdata;
  reg  [  3:0] pst_f1;

  always @(*) begin : p_commit
    integer i;
    reg [HI_W-1:0] old;
    reg [HI_W-1:0] nxt;
    for (i = 0; i < HK_PERF_LANES; i = i + 1) begin
      old = cm_z_i ? {HI_W{1'b0}} : pst_rdata[i*HI_W+:HI_W];
      nxt = old + {{(HI_W - 1) {1'b0}}, cm_cp_i[i]};
      if (load_i && (load_lane_i == i[1:0])) begin
        nxt = load_hi_i;
      end
      pst_wdata[i*HI_W+:HI_W] = nxt;
      pst_f1[i] = (nxt == HI_ONES);
    end
  end

  hk_ram_2p #(
      .DEPTH(DEPTH),
      .W    (W)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (pst_cm_v_q),
      .waddr_i(pst_waddr_full[AW-1:0]),
      .wdata_i(pst_wdata),
      .re_i   (pst_re),
      .raddr_i(pst_raddr_full[AW-1:0]),
      .rdata_o(pst_rdata)
  );

  genvar gi;
  generate
    for (gi = 0; gi < HK_PERF_LANES; gi = gi + 1) begin : g_val
      assign cm_val_o[gi*32+:32] = {pst_wdata[gi*HI_W+:HI_W], cm_lo_i[gi*LO_W+:LO_W]};
    end
  endgenerate

  assign cm_v_o  = pst_cm_v_q;
  assign cm_g_o  = pst_cm_g_q;
  assign cm_w_o  = pst_cm_w_q;
  assign cm_f1_o = pst_f1;

endmodule

`default_nettype wire
