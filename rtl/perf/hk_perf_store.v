// hk_perf_store: the counter RAM of the performance monitor (doc/units/perf.rst, "Counter
// storage"): one hk_ram_2p word per counter slot {group, counter index} holding the upper
// HK_PERF_HI_W bits of the live value and of the snapshot copy, the round-robin flush that adds
// each counter's pending carry (and writes a pending snapshot) in turn, the side reads of the
// register block, and the live upper bits of the threshold trigger's counter.
// Function: flush pipeline F0 (read slot ptr), F1 (word, word + 1 and its compares into the F2
// register), F2 (commit: hk_perf_bank returns the new word, written here). A side read takes
// the read port instead of F0: a register read of a counter (request cycle T), a write to
// PERF_THR_SEL (T), a counter load (the cycle before its stage-3 cycle S). In the stage-3 cycle
// of a command or a load F2 holds (no commit; F0 does not read in the cycle before), the load
// writes its word, and an F2 entry of the loaded slot is dropped (the load replaces it). Read
// data is forwarded from the write of the cycle before (the RAM returns the old word then).
// Latency: side data in the cycle after the side read; thr_hi_o is the selected counter's RAM
// live bits of this cycle, registered (stage A of the trigger).
// Handshakes: none. Timing: F1 one HK_PERF_HI_W-bit increment and compares from the RAM
// output; F2 the groups' selects and an OR of their words into the RAM's write port.
// Parameters: GROUPS 1..16.
`default_nettype none

module hk_perf_store #(
    parameter integer GROUPS = 4
) (
    input  wire                 clk_i,           // fabric clock
    input  wire                 rst_ni,          // asynchronous reset, active low
    // Register-bus request (cycle T)
    input  wire                 rb_req_i,        // request pulse
    input  wire                 rb_write_i,      // write
    input  wire [         15:0] rb_addr_i,       // byte address
    input  wire                 thr_sel_wr_i,    // write to PERF_THR_SEL
    input  wire [          3:0] thr_sel_grp_i,   // its new GRP
    input  wire [          4:0] thr_sel_cnt_i,   // its new CNT
    // Threshold selection (PERF_THR_SEL, registered)
    input  wire [          3:0] thr_grp_i,       // GRP
    input  wire [          4:0] thr_cnt_i,       // CNT
    input  wire                 thr_en_i,        // EN
    // Commands and loads: stage 2 (the cycle before stage 3) and stage 3
    input  wire                 op_s2_i,         // a command or a load at stage 2
    input  wire                 ld_s2_i,         // a group counter load at stage 2
    input  wire [          3:0] ld_grp_s2_i,     // its group
    input  wire [          4:0] ld_idx_s2_i,     // its counter index
    input  wire                 op_s3_i,         // a command or a load at stage 3
    input  wire                 ld_s3_i,         // a group counter load at stage 3
    input  wire [          3:0] ld_grp_s3_i,     // its group
    input  wire [          4:0] ld_idx_s3_i,     // its counter index
    // Side word to the groups (the cycle after a side read)
    output wire [         21:0] side_live_o,     // live upper bits
    output wire [         21:0] side_live_p1_o,  // plus one
    output wire [         21:0] side_snap_o,     // snapshot upper bits
    // Commit (F2) to the groups
    output wire [   GROUPS-1:0] cm_o,            // commit in group g
    output wire [          4:0] cm_idx_o,        // counter index
    output wire [         21:0] cm_live_o,       // RAM live bits
    output wire [         21:0] cm_live_p1_o,    // plus one
    output wire                 cm_ones_o,       // live bits all ones
    output wire                 cm_m1_o,         // live bits all ones minus one
    output wire [         21:0] cm_snap_o,       // RAM snapshot bits
    // RAM writes from the groups (commit or load)
    input  wire [   GROUPS-1:0] wr_i,            // group g writes
    input  wire [GROUPS*44-1:0] wr_word_i,       // its word (0 without wr)
    // Threshold trigger, stage A
    output wire [         21:0] thr_hi_o         // the selected counter's RAM live bits
);

  `include "hk_perf.vh"

  localparam integer HW = HK_PERF_HI_W;
  localparam integer WW = 2 * HK_PERF_HI_W;  // RAM word: {live, snapshot} upper bits
  localparam integer GW = (GROUPS > 1) ? $clog2(GROUPS) : 1;  // group bits of a slot
  localparam integer AW = GW + 5;  // slot address: {group, counter index}
  localparam integer DEPTH = 32 << GW;
  localparam [HW-1:0] HI_ONES = {HW{1'b1}};
  localparam [4:0] GROUPS_U = GROUPS[4:0];
  localparam [5:0] CNT_WORD_END = 6'd16 + HK_PERF_C_NUM[5:0];

  generate
    if ((GROUPS < 1) || (GROUPS > 16)) begin : g_err_groups
      initial begin
        $display("ERROR: hk_perf_store: GROUPS = %0d must be 1..16", GROUPS);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Side reads.
  // ---------------------------------------------------------------------------------------
  wire [3:0] pst_rb_grp = rb_addr_i[11:8];
  wire [7:0] pst_rb_off = rb_addr_i[7:0];
  wire [5:0] pst_rb_word = pst_rb_off[7:2] - 6'd16;
  wire pst_rb_cnt = rb_req_i && !rb_write_i && (rb_addr_i[15:12] == HK_PERF_GRP_BASE[15:12]) &&
      ({1'b0, pst_rb_grp} < GROUPS_U) && (pst_rb_off >= HK_PERF_CNT_BASE) &&
      (pst_rb_off[7:2] < CNT_WORD_END);
  wire pst_thr_rd = thr_sel_wr_i && ({1'b0, thr_sel_grp_i} < GROUPS_U);
  wire pst_ld_rd = ld_s2_i && ({1'b0, ld_grp_s2_i} < GROUPS_U);
  wire pst_side = pst_rb_cnt || pst_thr_rd || pst_ld_rd;
  reg [AW-1:0] pst_side_addr;
  (* unused *)
  wire pst_unused_rb_word = pst_rb_word[5];  // counter indices below 32

  always @(*) begin : p_side_addr
    if (pst_ld_rd) begin
      pst_side_addr = {ld_grp_s2_i[GW-1:0], ld_idx_s2_i};
    end else if (pst_thr_rd) begin
      pst_side_addr = {thr_sel_grp_i[GW-1:0], thr_sel_cnt_i};
    end else begin
      pst_side_addr = {pst_rb_grp[GW-1:0], pst_rb_word[4:0]};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Flush pointer and F0.
  // ---------------------------------------------------------------------------------------
  reg [AW-1:0] pst_ptr_q;
  wire pst_f0 = !pst_side && !op_s2_i;

  always @(posedge clk_i or negedge rst_ni) begin : p_ptr
    if (!rst_ni) begin
      pst_ptr_q <= {AW{1'b0}};
    end else if (pst_f0) begin
      pst_ptr_q <= (pst_ptr_q == DEPTH[AW-1:0] - 1'b1) ? {AW{1'b0}} : pst_ptr_q + 1'b1;
    end
  end

  // The RAM.
  wire          pst_we;
  wire [AW-1:0] pst_waddr;
  wire [WW-1:0] pst_wdata;
  wire [AW-1:0] pst_raddr = pst_side ? pst_side_addr : pst_ptr_q;
  wire [WW-1:0] pst_rdata;

  hk_ram_2p #(
      .DEPTH(DEPTH),
      .W    (WW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (pst_we),
      .waddr_i(pst_waddr),
      .wdata_i(pst_wdata),
      .re_i   (pst_side || pst_f0),
      .raddr_i(pst_raddr),
      .rdata_o(pst_rdata)
  );

  // Read address of the cycle before, and the write of the cycle before (forwarded).
  reg          pst_f1_v_q;
  reg          pst_sd_thr_q;
  reg [AW-1:0] pst_ra_q;
  reg          pst_lw_v_q;
  reg [AW-1:0] pst_lw_addr_q;
  reg [WW-1:0] pst_lw_word_q;

  always @(posedge clk_i or negedge rst_ni) begin : p_rd_ctrl
    if (!rst_ni) begin
      pst_f1_v_q   <= 1'b0;
      pst_sd_thr_q <= 1'b0;
      pst_lw_v_q   <= 1'b0;
    end else begin
      pst_f1_v_q   <= pst_f0;
      pst_sd_thr_q <= pst_thr_rd;
      pst_lw_v_q   <= pst_we;
    end
  end

  always @(posedge clk_i) begin : p_rd_addr
    if (pst_side || pst_f0) begin
      pst_ra_q <= pst_raddr;
    end
    if (pst_we) begin
      pst_lw_addr_q <= pst_waddr;
      pst_lw_word_q <= pst_wdata;
    end
  end

  wire [WW-1:0] pst_word = (pst_lw_v_q && (pst_lw_addr_q == pst_ra_q)) ? pst_lw_word_q : pst_rdata;
  wire [HW-1:0] pst_live = pst_word[WW-1:HW];
  wire [HW-1:0] pst_live_p1 = pst_live + 1'b1;

  assign side_live_o    = pst_live;
  assign side_live_p1_o = pst_live_p1;
  assign side_snap_o    = pst_word[HW-1:0];

  // ---------------------------------------------------------------------------------------
  // F1 -> F2 register, F2 commit.
  // ---------------------------------------------------------------------------------------
  reg           pst_f2_v_q;
  reg  [AW-1:0] pst_f2_addr_q;
  reg  [HW-1:0] pst_f2_live_q;
  reg  [HW-1:0] pst_f2_live_p1_q;
  reg           pst_f2_ones_q;
  reg           pst_f2_m1_q;
  reg  [HW-1:0] pst_f2_snap_q;
  wire [AW-1:0] pst_ld_addr_s3 = {ld_grp_s3_i[GW-1:0], ld_idx_s3_i};
  wire          pst_f2_drop = ld_s3_i && (pst_ld_addr_s3 == pst_f2_addr_q);
  wire          pst_cm = pst_f2_v_q && !op_s3_i;

  always @(posedge clk_i or negedge rst_ni) begin : p_f2_ctrl
    if (!rst_ni) begin
      pst_f2_v_q <= 1'b0;
    end else if (!op_s3_i) begin
      pst_f2_v_q <= pst_f1_v_q;
    end else if (pst_f2_drop) begin
      pst_f2_v_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin : p_f2_data
    if (!op_s3_i && pst_f1_v_q) begin
      pst_f2_addr_q    <= pst_ra_q;
      pst_f2_live_q    <= pst_live;
      pst_f2_live_p1_q <= pst_live_p1;
      pst_f2_ones_q    <= (pst_live == HI_ONES);
      pst_f2_m1_q      <= (pst_live == HI_ONES - 1'b1);
      pst_f2_snap_q    <= pst_word[HW-1:0];
    end
  end

  genvar gg;
  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_cm
      assign cm_o[gg] = pst_cm && (pst_f2_addr_q[AW-1:5] == gg);
    end
  endgenerate
  assign cm_idx_o     = pst_f2_addr_q[4:0];
  assign cm_live_o    = pst_f2_live_q;
  assign cm_live_p1_o = pst_f2_live_p1_q;
  assign cm_ones_o    = pst_f2_ones_q;
  assign cm_m1_o      = pst_f2_m1_q;
  assign cm_snap_o    = pst_f2_snap_q;

  // Write port: the groups' words (one group writes at a time), at the load's slot in its
  // stage-3 cycle, else at the committed slot.
  reg [WW-1:0] pst_wor;

  always @(*) begin : p_wor
    integer g;
    pst_wor = {WW{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      pst_wor = pst_wor | wr_word_i[g*WW+:WW];
    end
  end

  assign pst_we    = |wr_i;
  assign pst_waddr = op_s3_i ? pst_ld_addr_s3 : pst_f2_addr_q;
  assign pst_wdata = pst_wor;

  // ---------------------------------------------------------------------------------------
  // Threshold trigger: the selected slot's RAM live bits, from the side read after a
  // PERF_THR_SEL write, then from every write to that slot.
  // ---------------------------------------------------------------------------------------
  reg  [HW-1:0] pst_thr_hi_q;
  reg  [HW-1:0] pst_thr_a_q;
  wire [AW-1:0] pst_thr_addr = {thr_grp_i[GW-1:0], thr_cnt_i};
  wire [HW-1:0] pst_thr_cur = pst_sd_thr_q ? pst_live : pst_thr_hi_q;

  // Datapath, loaded while the trigger is enabled (a write that sets EN reads the word).
  always @(posedge clk_i) begin : p_thr
    if (thr_en_i) begin
      pst_thr_hi_q <= (pst_we && (pst_waddr == pst_thr_addr)) ? pst_wdata[WW-1:HW] : pst_thr_cur;
      pst_thr_a_q  <= pst_thr_cur;
    end
  end

  assign thr_hi_o = pst_thr_a_q;

  // Group fields above GW bits name no group: the side reads check them, the others never
  // see such a group.
  (* unused *)
  wire [11:0] pst_unused_grp = {thr_grp_i, ld_grp_s2_i, ld_grp_s3_i};

endmodule

`default_nettype wire
