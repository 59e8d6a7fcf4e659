// hk_fw_shadow: firewall registers of one subordinate (register map, "Firewall registers"):
// the shadow table, the commit sequence with its configuration check, and the status.
// Function: the block's words are read and written through acc_i (one cycle per access, from
// hk_fw_regs). A FW_COMMIT write sets PENDING and starts the check: FW_REGIONS^2 steps, one
// ordered region pair (i, j) per cycle on two registered multiplexers (stage c1) and the page
// comparators (stage c2), accumulating the overlap and bad maps. Then commit_req_o rises and
// stays high until hk_fw's commit_ack_i (the commit point); in that cycle the maps become the
// status of the table in force, COMMIT_DONE is set and cfg_evt_o pulses if OVERLAP or BAD.
// cfg_o is the shadow table in its loaded form (bad-input rules of the firewall page): a base
// past the address space disables the region, a limit past it becomes the last page.
// Latency: a write takes effect at the end of its acc_i cycle; rdata_o and err_o are
// combinational in that cycle. commit_req_o rises FW_REGIONS^2 + 2 cycles after the cycle of
// the FW_COMMIT write.
// Handshakes: acc_i one cycle per access; commit_req_o level until commit_ack_i.
// Refusals (err_o, no effect): any write without prot_ok_i; writes of FW_CTRL, FW_COMMIT and
// the region words while lock_i or PENDING; unmapped words.
// Parameters: NUM_MGR 1..9 fabric managers, ADDR_W 16..44, FW_REGIONS a power of two 2..16;
// RESET_ALLOW 0 or 1: the reset value of FW_CTRL.DEFAULT_ALLOW
// (checked by hk_fw).
`default_nettype none

module hk_fw_shadow #(
    parameter integer NUM_MGR     = 2,
    parameter integer ADDR_W      = 32,
    parameter integer MGR_ID_W    = 4,
    parameter integer FW_REGIONS  = 4,
    parameter integer RESET_ALLOW = 1
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Register access (from hk_fw_regs)
    acc_i,
    write_i,
    word_i,
    wdata_i,
    strb_i,
    prot_ok_i,
    lock_i,
    rdata_o,
    err_o,
    // Firewall of this subordinate
    cfg_o,
    commit_req_o,
    commit_ack_i,
    // Status
    pending_o,
    overlap_o,
    bad_o,
    cfg_evt_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fw.vh"

  localparam integer IDX_W = (FW_REGIONS > 1) ? $clog2(FW_REGIONS) : 1;
  localparam integer PAIR_W = 2 * IDX_W;
  localparam [PAIR_W-1:0] PAIR_LAST = {PAIR_W{1'b1}};
  localparam [PAIR_W-1:0] PAIR_ONE = {{(PAIR_W - 1) {1'b0}}, 1'b1};
  localparam integer RPW = HK_FW_REG_PAGE_W;
  // Register page bits at or above the fabric's page width: "past the address space".
  localparam [RPW-1:0] BEYOND_MASK = (HK_FW_PAGE_W >= RPW) ? {RPW{1'b0}} :
      ~(({{(RPW - 1) {1'b0}}, 1'b1} << HK_FW_PAGE_W) - {{(RPW - 1) {1'b0}}, 1'b1});
  // Word offsets in the block (byte offset / 4).
  localparam [6:0] WORD_CTRL = 7'h00;
  localparam [6:0] WORD_COMMIT = 7'h01;
  localparam [6:0] WORD_STATUS = 7'h02;
  localparam [6:0] WORD_OVL_MAP = 7'h03;
  localparam [6:0] WORD_BAD_MAP = 7'h04;
  localparam [6:0] WORD_CFG = 7'h05;
  localparam integer WORD_REGION_BIT = 6;  // words 0x40-0x7F: region r = word[5:2]
  localparam [1:0] RWORD_BASE = 2'd0;
  localparam [1:0] RWORD_LIMIT = 2'd1;
  localparam [1:0] RWORD_PERM = 2'd2;
  localparam [1:0] RWORD_CTRL = 2'd3;
  localparam [7:0] CFG_REGIONS = FW_REGIONS[7:0];
  localparam [4:0] NR_5 = FW_REGIONS[4:0];
  localparam [7:0] CFG_ADDR_W = ADDR_W[7:0];
  localparam [7:0] CFG_NUM_FMGR = NUM_MGR[7:0];  // FW_CFG.NUM_FMGR

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Register access
  input wire acc_i;  // an access to this block in this cycle
  input wire write_i;  // 1 = write
  input wire [6:0] word_i;  // word offset in the block
  input wire [31:0] wdata_i;  // write data
  input wire [3:0] strb_i;  // byte strobes
  input wire prot_ok_i;  // the access's PPROT permits writes (SECURE_CFG rule)
  input wire lock_i;  // FW_GLOBAL.LOCK
  output reg [31:0] rdata_o;  // read data, 0 unless a read access
  output wire err_o;  // the access is refused or unmapped
  // Firewall of this subordinate
  output reg [HK_FW_CFG_W-1:0] cfg_o;  // shadow table, loaded form
  output wire commit_req_o;  // load cfg_o (level, until commit_ack_i)
  input wire commit_ack_i;  // the commit point
  // Status
  output wire pending_o;  // FW_STATUS.PENDING
  output wire overlap_o;  // FW_STATUS.OVERLAP
  output wire bad_o;  // FW_STATUS.BAD
  output wire cfg_evt_o;  // one cycle: a commit point with OVERLAP or BAD

  // ---------------------------------------------------------------------------------------
  // Access decode.
  // ---------------------------------------------------------------------------------------
  wire fsh_region_word = word_i[WORD_REGION_BIT];
  wire [IDX_W-1:0] fsh_r = word_i[2+:IDX_W];
  wire [1:0] fsh_k = word_i[1:0];
  // Region words: r < FW_REGIONS (word bits [5:2] above the region index must be zero).
  wire fsh_r_ok = fsh_region_word && ({1'b0, word_i[5:2]} < NR_5);
  wire fsh_ctl_word = !fsh_region_word && (word_i <= WORD_CFG);
  wire fsh_mapped = fsh_r_ok || fsh_ctl_word;
  wire             fsh_cfg_word = fsh_r_ok || (fsh_ctl_word && ((word_i == WORD_CTRL) ||
                                                                (word_i == WORD_COMMIT)));
  reg fsh_pend_q;
  wire fsh_wr = acc_i && write_i;
  wire fsh_refused = fsh_wr && (!prot_ok_i || (fsh_cfg_word && (lock_i || fsh_pend_q)));
  wire fsh_wr_ok = fsh_wr && fsh_mapped && !fsh_refused;

  assign err_o = acc_i && (!fsh_mapped || fsh_refused);

  // Byte-lane merge of a read-write register.
  function [31:0] fsh_merge;
    input [31:0] old;
    input [31:0] wdata;
    input [3:0] strb;
    integer b;
    begin
      fsh_merge = old;
      for (b = 0; b < 4; b = b + 1) begin
        if (strb[b]) begin
          fsh_merge[8*b+:8] = wdata[8*b+:8];
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Shadow registers (reset: every region disabled and zero, default action RESET_ALLOW).
  // ---------------------------------------------------------------------------------------
  reg  [          FW_REGIONS*RPW-1:0] fsh_base_q;
  reg  [          FW_REGIONS*RPW-1:0] fsh_limit_q;
  reg  [      FW_REGIONS*NUM_MGR-1:0] fsh_rmask_q;
  reg  [      FW_REGIONS*NUM_MGR-1:0] fsh_wmask_q;
  reg  [FW_REGIONS*HK_FW_RCTRL_W-1:0] fsh_rctrl_q;
  reg                                 fsh_def_q;
  wire                                fsh_wr_region = fsh_wr_ok && fsh_r_ok;
  reg  [                        31:0] fsh_old_word;
  wire [                        31:0] fsh_new_word;
  reg  [          FW_REGIONS*RPW-1:0] fsh_base_d;
  reg  [          FW_REGIONS*RPW-1:0] fsh_limit_d;
  reg  [      FW_REGIONS*NUM_MGR-1:0] fsh_rmask_d;
  reg  [      FW_REGIONS*NUM_MGR-1:0] fsh_wmask_d;
  reg  [FW_REGIONS*HK_FW_RCTRL_W-1:0] fsh_rctrl_d;
  reg                                 fsh_def_d;

  // The addressed region word as it reads, merged with the write's byte lanes.
  always @(*) begin : p_old_word
    integer r;
    fsh_old_word = 32'd0;
    for (r = 0; r < FW_REGIONS; r = r + 1) begin
      if (fsh_r == r[IDX_W-1:0]) begin
        case (fsh_k)
          RWORD_BASE: fsh_old_word = fsh_base_q[r*RPW+:RPW];
          RWORD_LIMIT: fsh_old_word = fsh_limit_q[r*RPW+:RPW];
          RWORD_PERM: begin
            fsh_old_word[HK_FW_PERM_RD_LSB+:NUM_MGR] = fsh_rmask_q[r*NUM_MGR+:NUM_MGR];
            fsh_old_word[HK_FW_PERM_WR_LSB+:NUM_MGR] = fsh_wmask_q[r*NUM_MGR+:NUM_MGR];
          end
          default: fsh_old_word[HK_FW_RCTRL_W-1:0] = fsh_rctrl_q[r*HK_FW_RCTRL_W+:HK_FW_RCTRL_W];
        endcase
      end
    end
  end

  assign fsh_new_word = fsh_merge(fsh_old_word, wdata_i, strb_i);

  always @(*) begin : p_shadow_d
    integer r;
    fsh_base_d  = fsh_base_q;
    fsh_limit_d = fsh_limit_q;
    fsh_rmask_d = fsh_rmask_q;
    fsh_wmask_d = fsh_wmask_q;
    fsh_rctrl_d = fsh_rctrl_q;
    fsh_def_d   = fsh_def_q;
    if (fsh_wr_ok && fsh_ctl_word && (word_i == WORD_CTRL) && strb_i[0]) begin
      fsh_def_d = wdata_i[HK_FW_CFG_DEFAULT_BIT];
    end
    for (r = 0; r < FW_REGIONS; r = r + 1) begin
      if (fsh_wr_region && (fsh_r == r[IDX_W-1:0])) begin
        case (fsh_k)
          RWORD_BASE: fsh_base_d[r*RPW+:RPW] = fsh_new_word;
          RWORD_LIMIT: fsh_limit_d[r*RPW+:RPW] = fsh_new_word;
          RWORD_PERM: begin
            fsh_rmask_d[r*NUM_MGR+:NUM_MGR] = fsh_new_word[HK_FW_PERM_RD_LSB+:NUM_MGR];
            fsh_wmask_d[r*NUM_MGR+:NUM_MGR] = fsh_new_word[HK_FW_PERM_WR_LSB+:NUM_MGR];
          end
          default: fsh_rctrl_d[r*HK_FW_RCTRL_W+:HK_FW_RCTRL_W] = fsh_new_word[HK_FW_RCTRL_W-1:0];
        endcase
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsh_base_q  <= {(FW_REGIONS * RPW) {1'b0}};
      fsh_limit_q <= {(FW_REGIONS * RPW) {1'b0}};
      fsh_rmask_q <= {(FW_REGIONS * NUM_MGR) {1'b0}};
      fsh_wmask_q <= {(FW_REGIONS * NUM_MGR) {1'b0}};
      fsh_rctrl_q <= {(FW_REGIONS * HK_FW_RCTRL_W) {1'b0}};
      fsh_def_q   <= (RESET_ALLOW != 0);
    end else begin
      fsh_base_q  <= fsh_base_d;
      fsh_limit_q <= fsh_limit_d;
      fsh_rmask_q <= fsh_rmask_d;
      fsh_wmask_q <= fsh_wmask_d;
      fsh_rctrl_q <= fsh_rctrl_d;
      fsh_def_q   <= fsh_def_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Loaded form of the shadow table.
  // ---------------------------------------------------------------------------------------

  always @(*) begin : p_cfg
    integer r;
    reg [RPW-1:0] base;
    reg [RPW-1:0] limit;
    reg [HK_FW_RCTRL_W-1:0] rctrl;
    cfg_o = {HK_FW_CFG_W{1'b0}};
    cfg_o[HK_FW_CFG_DEFAULT_BIT] = fsh_def_q;
    for (r = 0; r < FW_REGIONS; r = r + 1) begin
      base = fsh_base_q[r*RPW+:RPW];
      limit = fsh_limit_q[r*RPW+:RPW];
      rctrl = fsh_rctrl_q[r*HK_FW_RCTRL_W+:HK_FW_RCTRL_W];
      cfg_o[HK_FW_CFG_REGION_LSB+r*HK_FW_ENT_W+HK_FW_ENT_EN_BIT] =
          rctrl[HK_FW_RCTRL_EN_BIT] && !(|(base & BEYOND_MASK));
      cfg_o[HK_FW_CFG_REGION_LSB+r*HK_FW_ENT_W+HK_FW_ENT_ADM_LSB+:HK_FW_ADM_W] =
          rctrl[HK_FW_RCTRL_ADM_LSB+:HK_FW_ADM_W];
      cfg_o[HK_FW_CFG_REGION_LSB+r*HK_FW_ENT_W+HK_FW_ENT_RMASK_LSB+:NUM_MGR] =
          fsh_rmask_q[r*NUM_MGR+:NUM_MGR];
      cfg_o[HK_FW_CFG_REGION_LSB+r*HK_FW_ENT_W+HK_FW_ENT_WMASK_LSB+:NUM_MGR] =
          fsh_wmask_q[r*NUM_MGR+:NUM_MGR];
      cfg_o[HK_FW_CFG_REGION_LSB+r*HK_FW_ENT_W+HK_FW_ENT_BASE_LSB+:HK_FW_PAGE_W] =
          base[HK_FW_PAGE_W-1:0];
      cfg_o[HK_FW_CFG_REGION_LSB+r*HK_FW_ENT_W+HK_FW_ENT_LIMIT_LSB+:HK_FW_PAGE_W] =
          (|(limit & BEYOND_MASK)) ? {HK_FW_PAGE_W{1'b1}} : limit[HK_FW_PAGE_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Commit sequence and configuration check.
  // ---------------------------------------------------------------------------------------
  reg [PAIR_W-1:0] fsh_pair_d;
  reg [PAIR_W-1:0] fsh_pair_q;
  reg fsh_chk_d;  // the check steps through the pairs
  reg fsh_chk_q;
  reg fsh_pend_d;
  reg fsh_done_d;
  reg fsh_done_q;
  reg fsh_v1_q;  // stage c1 holds a pair
  reg [FW_REGIONS-1:0] fsh_acc_ovl_d;
  reg [FW_REGIONS-1:0] fsh_acc_ovl_q;
  reg [FW_REGIONS-1:0] fsh_acc_bad_d;
  reg [FW_REGIONS-1:0] fsh_acc_bad_q;
  reg [FW_REGIONS-1:0] fsh_ovl_map_q;
  reg [FW_REGIONS-1:0] fsh_bad_map_q;
  wire fsh_commit = fsh_wr_ok && fsh_ctl_word && (word_i == WORD_COMMIT) && strb_i[0] && wdata_i[0];
  wire [IDX_W-1:0] fsh_i = fsh_pair_q[IDX_W+:IDX_W];
  wire [IDX_W-1:0] fsh_j = fsh_pair_q[0+:IDX_W];

  always @(*) begin
    fsh_chk_d  = fsh_chk_q;
    fsh_pair_d = fsh_pair_q;
    if (fsh_commit) begin
      fsh_chk_d  = 1'b1;
      fsh_pair_d = {PAIR_W{1'b0}};
    end else if (fsh_chk_q) begin
      fsh_pair_d = fsh_pair_q + PAIR_ONE;
      if (fsh_pair_q == PAIR_LAST) begin
        fsh_chk_d = 1'b0;
      end
    end
  end

  assign commit_req_o = fsh_pend_q && !fsh_chk_q && !fsh_v1_q;

  always @(*) begin
    fsh_pend_d = fsh_pend_q;
    if (fsh_commit) begin
      fsh_pend_d = 1'b1;
    end else if (commit_ack_i) begin
      fsh_pend_d = 1'b0;
    end
  end

  // COMMIT_DONE: W1C, a set in the same cycle wins.
  wire fsh_done_clr = fsh_wr_ok && fsh_ctl_word && (word_i == WORD_STATUS) && strb_i[0] &&
      wdata_i[HK_FW_ST_DONE_BIT];

  always @(*) begin
    fsh_done_d = fsh_done_q;
    if (fsh_done_clr) begin
      fsh_done_d = 1'b0;
    end
    if (commit_ack_i) begin
      fsh_done_d = 1'b1;
    end
  end

  // c1: the fields of regions i and j.
  reg [  RPW-1:0] fsh_bi_c1_q;
  reg [  RPW-1:0] fsh_li_c1_q;
  reg             fsh_ei_c1_q;
  reg [  RPW-1:0] fsh_bj_c1_q;
  reg [  RPW-1:0] fsh_lj_c1_q;
  reg             fsh_ej_c1_q;
  reg [IDX_W-1:0] fsh_i_c1_q;
  reg             fsh_same_c1_q;

  reg [  RPW-1:0] fsh_bi_s0;
  reg [  RPW-1:0] fsh_li_s0;
  reg             fsh_ei_s0;
  reg [  RPW-1:0] fsh_bj_s0;
  reg [  RPW-1:0] fsh_lj_s0;
  reg             fsh_ej_s0;

  // Two region multiplexers (AND-OR on the pair counter's halves).
  always @(*) begin : p_pair_mux
    integer r;
    fsh_bi_s0 = {RPW{1'b0}};
    fsh_li_s0 = {RPW{1'b0}};
    fsh_ei_s0 = 1'b0;
    fsh_bj_s0 = {RPW{1'b0}};
    fsh_lj_s0 = {RPW{1'b0}};
    fsh_ej_s0 = 1'b0;
    for (r = 0; r < FW_REGIONS; r = r + 1) begin
      if (fsh_i == r[IDX_W-1:0]) begin
        fsh_bi_s0 = fsh_base_q[r*RPW+:RPW];
        fsh_li_s0 = fsh_limit_q[r*RPW+:RPW];
        fsh_ei_s0 = fsh_rctrl_q[r*HK_FW_RCTRL_W+HK_FW_RCTRL_EN_BIT];
      end
      if (fsh_j == r[IDX_W-1:0]) begin
        fsh_bj_s0 = fsh_base_q[r*RPW+:RPW];
        fsh_lj_s0 = fsh_limit_q[r*RPW+:RPW];
        fsh_ej_s0 = fsh_rctrl_q[r*HK_FW_RCTRL_W+HK_FW_RCTRL_EN_BIT];
      end
    end
  end

  always @(posedge clk_i) begin
    if (fsh_chk_q) begin
      fsh_bi_c1_q   <= fsh_bi_s0;
      fsh_li_c1_q   <= fsh_li_s0;
      fsh_ei_c1_q   <= fsh_ei_s0;
      fsh_bj_c1_q   <= fsh_bj_s0;
      fsh_lj_c1_q   <= fsh_lj_s0;
      fsh_ej_c1_q   <= fsh_ej_s0;
      fsh_i_c1_q    <= fsh_i;
      fsh_same_c1_q <= (fsh_i == fsh_j);
    end
  end

  // c2: bad region i; overlap of the loaded ranges of i and j.
  wire fsh_bbey_i = (|(fsh_bi_c1_q & BEYOND_MASK));
  wire fsh_lbey_i = (|(fsh_li_c1_q & BEYOND_MASK));
  wire fsh_bbey_j = (|(fsh_bj_c1_q & BEYOND_MASK));
  wire fsh_lbey_j = (|(fsh_lj_c1_q & BEYOND_MASK));
  wire [HK_FW_PAGE_W-1:0] fsh_eb_i = fsh_bi_c1_q[HK_FW_PAGE_W-1:0];
  wire [HK_FW_PAGE_W-1:0] fsh_eb_j = fsh_bj_c1_q[HK_FW_PAGE_W-1:0];
  wire [HK_FW_PAGE_W-1:0] fsh_el_i = fsh_lbey_i ? {HK_FW_PAGE_W{1'b1}} :
      fsh_li_c1_q[HK_FW_PAGE_W-1:0];
  wire [HK_FW_PAGE_W-1:0] fsh_el_j = fsh_lbey_j ? {HK_FW_PAGE_W{1'b1}} :
      fsh_lj_c1_q[HK_FW_PAGE_W-1:0];
  wire fsh_bad_c2 = fsh_ei_c1_q && ((fsh_li_c1_q < fsh_bi_c1_q) || fsh_bbey_i || fsh_lbey_i);
  wire fsh_ovl_c2 = !fsh_same_c1_q && fsh_ei_c1_q && !fsh_bbey_i && fsh_ej_c1_q && !fsh_bbey_j &&
      (fsh_eb_i <= fsh_el_i) && (fsh_eb_j <= fsh_el_j) && (fsh_eb_i <= fsh_el_j) &&
      (fsh_eb_j <= fsh_el_i);

  always @(*) begin : p_acc
    integer r;
    fsh_acc_ovl_d = fsh_acc_ovl_q;
    fsh_acc_bad_d = fsh_acc_bad_q;
    if (fsh_commit) begin
      fsh_acc_ovl_d = {FW_REGIONS{1'b0}};
      fsh_acc_bad_d = {FW_REGIONS{1'b0}};
    end
    for (r = 0; r < FW_REGIONS; r = r + 1) begin
      if (!fsh_commit && fsh_v1_q && (fsh_i_c1_q == r[IDX_W-1:0])) begin
        fsh_acc_ovl_d[r] = fsh_acc_ovl_q[r] || fsh_ovl_c2;
        fsh_acc_bad_d[r] = fsh_acc_bad_q[r] || fsh_bad_c2;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsh_ovl_map_q <= {FW_REGIONS{1'b0}};
      fsh_bad_map_q <= {FW_REGIONS{1'b0}};
    end else if (commit_ack_i) begin
      fsh_ovl_map_q <= fsh_acc_ovl_q;
      fsh_bad_map_q <= fsh_acc_bad_q;
    end
  end

  assign pending_o = fsh_pend_q;
  assign overlap_o = |fsh_ovl_map_q;
  assign bad_o = |fsh_bad_map_q;
  assign cfg_evt_o = commit_ack_i && ((|fsh_acc_ovl_q) || (|fsh_acc_bad_q));

  // ---------------------------------------------------------------------------------------
  // Read multiplexer.
  // ---------------------------------------------------------------------------------------
  always @(*) begin : p_rdata
    reg [31:0] val;
    val = 32'd0;
    if (fsh_r_ok) begin
      val = fsh_old_word;
    end else begin
      case (word_i)
        WORD_CTRL:    val[HK_FW_CFG_DEFAULT_BIT] = fsh_def_q;
        WORD_STATUS: begin
          val[HK_FW_ST_PENDING_BIT] = fsh_pend_q;
          val[HK_FW_ST_DONE_BIT]    = fsh_done_q;
          val[HK_FW_ST_OVERLAP_BIT] = overlap_o;
          val[HK_FW_ST_BAD_BIT]     = bad_o;
        end
        WORD_OVL_MAP: val[FW_REGIONS-1:0] = fsh_ovl_map_q;
        WORD_BAD_MAP: val[FW_REGIONS-1:0] = fsh_bad_map_q;
        WORD_CFG:     val = {8'd0, CFG_NUM_FMGR, CFG_ADDR_W, CFG_REGIONS};
        default:      val = 32'd0;
      endcase
    end
    rdata_o = (acc_i && !write_i) ? val : 32'd0;
  end

  // ---------------------------------------------------------------------------------------
  // Control registers.
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsh_pair_q    <= {PAIR_W{1'b0}};
      fsh_chk_q     <= 1'b0;
      fsh_pend_q    <= 1'b0;
      fsh_done_q    <= 1'b0;
      fsh_v1_q      <= 1'b0;
      fsh_acc_ovl_q <= {FW_REGIONS{1'b0}};
      fsh_acc_bad_q <= {FW_REGIONS{1'b0}};
    end else begin
      fsh_pair_q    <= fsh_pair_d;
      fsh_chk_q     <= fsh_chk_d;
      fsh_pend_q    <= fsh_pend_d;
      fsh_done_q    <= fsh_done_d;
      fsh_v1_q      <= fsh_chk_q;
      fsh_acc_ovl_q <= fsh_acc_ovl_d;
      fsh_acc_bad_q <= fsh_acc_bad_d;
    end
  end

endmodule

`default_nettype wire
