// hk_snap: outstanding-transaction snapshot, the register-bus block at 0x4000-0x7FFF
// (Hickory-AXI registers, "Snapshot registers"; the snapshot page).
// Function: a write of SNAP_CMD with CAPTURE = 1 (strobe lane 0) copies, in one cycle C, every
// fabric manager m's remapper tables, totals and reorder occupancy (the nodes' obs_* outputs)
// and the time base into copy registers (one register per bit, datapath with enables), and in
// cycle C+1 the ages of cycle C from one hk_snap_age per manager and direction (its age output
// lags one cycle). SNAP_STATUS.VALID is set by the first capture; until then every register
// reads 0 (the copies have no reset; the read path gates them with VALID).
// Latency: request in cycle r: cycle r+1 decodes it (registered), a capture takes effect in
// C = r+1; r+2 per-manager word select (registered), r+3 the manager select (registered) with
// rb_ack_o: every access is acknowledged three cycles after rb_req_i, the ages of a capture
// are loaded by then.
// Handshakes: rb_req_i is a one-cycle pulse with its fields, stable until the acknowledge; one
// request at a time. rb_ack_o, rb_rdata_o, rb_err_o are registers, zero outside the
// acknowledge cycle. rb_err_o: an offset of the range that is no register. Writes to read-only
// registers are ignored; PPROT is not checked. The block never stalls traffic.
// Inputs per fabric manager m (debug manager last) at [m*W +: W]; entry e of m at
// [(m*2**RID_W+e)*W +: W]. Ages: see hk_snap_age (lag L at most 4).
// Parameters: NUM_FMGR 1..63, MGR_ID_W 1..8, SUB_IDX_W 1..4, RID_W 1..4, TAG_*_W 1..6; the
// per-manager tag counts MAX_OUT_*_M[8m +: 8] 1..64 and at most 2**TAG_*_W.
`default_nettype none

module hk_snap #(
    parameter integer NUM_FMGR = 3,  // fabric managers
    parameter integer MGR_ID_W = 4,  // manager ID width
    parameter integer SUB_IDX_W = 2,  // subordinate index width
    parameter integer RID_W = 2,  // remapper entries 2**RID_W
    parameter integer TAG_RD_W = 2,  // read tag port width
    parameter integer TAG_WR_W = 2,  // write tag port width
    parameter [NUM_FMGR*8-1:0] MAX_OUT_RD_M = {NUM_FMGR{8'd4}},  // read tags of m
    parameter [NUM_FMGR*8-1:0] MAX_OUT_WR_M = {NUM_FMGR{8'd4}}  // write tags of m
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Register bus
    rb_req_i,
    rb_write_i,
    rb_addr_i,
    rb_wdata_i,
    rb_strb_i,
    rb_prot_i,
    rb_ack_o,
    rb_rdata_o,
    rb_err_o,
    // Time base
    time_i,
    // Read remappers, read reorder buffers
    rd_valid_i,
    rd_id_i,
    rd_dest_i,
    rd_cnt_i,
    rd_total_i,
    rd_beats_i,
    // Write remappers, write-response reorder tables
    wr_valid_i,
    wr_id_i,
    wr_dest_i,
    wr_cnt_i,
    wr_total_i,
    wr_held_i,
    // Transaction events (reorder tags)
    rd_acc_i,
    rd_acc_tag_i,
    rd_cpl_i,
    rd_cpl_tag_i,
    wr_acc_i,
    wr_acc_tag_i,
    wr_cpl_i,
    wr_cpl_tag_i
);

  `include "hk_regs.vh"

  localparam integer NF = NUM_FMGR;
  localparam integer NE = 1 << RID_W;  // remapper entries per manager and direction
  localparam integer DEST_W = SUB_IDX_W + 1;  // {decode error, subordinate index}
  localparam integer SCW = HK_SNAP_CNT_W;
  localparam integer SBW = HK_SNAP_BEATS_W;
  // Word offsets (byte offset / 4) inside the block: globals in page 0x40, manager m in page
  // 0x41 + m.
  localparam [5:0] WORD_CMD = 6'd0;
  localparam [5:0] WORD_STATUS = 6'd1;
  localparam [5:0] WORD_TIME = 6'd2;
  localparam [5:0] WORD_OUT = 6'd0;
  localparam [5:0] WORD_ROB = 6'd1;
  localparam [5:0] WORD_AGE_RD = 6'd2;
  localparam [5:0] WORD_AGE_WR = 6'd3;
  localparam [5:0] WORD_RD_ENTRY = 6'd16;  // SNAP_RD_ENTRY_e at 0x40 + 4e
  localparam [5:0] WORD_WR_ENTRY = 6'd32;  // SNAP_WR_ENTRY_e at 0x80 + 4e
  // The per-manager word select is one-hot over the manager's registers: OUT, ROB, AGE_RD,
  // AGE_WR, then the read entries, then the write entries.
  localparam integer SEL_RD = 4;
  localparam integer SEL_WR = 4 + NE;
  localparam integer NSEL = 4 + 2 * NE;
  // Entry register fields.
  localparam integer ENT_MID_LSB = 8;
  localparam integer ENT_DEST_LSB = 16;
  localparam integer ENT_DERR_BIT = 20;
  localparam integer ENT_VALID_BIT = 31;
  localparam [31:0] NF_U = NF;  // unsigned copies for the address compares
  localparam [31:0] NE_U = NE;

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Register bus
  input wire rb_req_i;  // one-cycle request
  input wire rb_write_i;  // 1 = write
  input wire [15:0] rb_addr_i;  // byte address, [1:0] = 0
  input wire [31:0] rb_wdata_i;  // write data
  input wire [3:0] rb_strb_i;  // byte strobes
  input wire [2:0] rb_prot_i;  // PPROT: not checked by this block
  output wire rb_ack_o;  // one-cycle acknowledge
  output wire [31:0] rb_rdata_o;  // read data, 0 outside the acknowledge
  output wire rb_err_o;  // PSLVERR, with the acknowledge
  // Time base
  input wire [31:0] time_i;  // hk_timestamp: fabric cycles, modulo 2**32
  // Read remappers (table registers), read reorder buffers
  input wire [NF*NE-1:0] rd_valid_i;  // entry in use
  input wire [NF*NE*MGR_ID_W-1:0] rd_id_i;  // entry's manager ID
  input wire [NF*NE*DEST_W-1:0] rd_dest_i;  // entry's {decode error, subordinate index}
  input wire [NF*NE*SCW-1:0] rd_cnt_i;  // entry's reads in flight
  input wire [NF*SCW-1:0] rd_total_i;  // reads in flight (remapper total)
  input wire [NF*SBW-1:0] rd_beats_i;  // read reorder buffer beats allocated
  // Write remappers (table registers), write-response reorder tables
  input wire [NF*NE-1:0] wr_valid_i;  // entry in use
  input wire [NF*NE*MGR_ID_W-1:0] wr_id_i;  // entry's manager ID
  input wire [NF*NE*DEST_W-1:0] wr_dest_i;  // entry's {decode error, subordinate index}
  input wire [NF*NE*SCW-1:0] wr_cnt_i;  // entry's writes in flight
  input wire [NF*SCW-1:0] wr_total_i;  // writes in flight (remapper total)
  input wire [NF*SCW-1:0] wr_held_i;  // B responses held in the reorder table
  // Transaction events: acceptance by the remapper, completion into the manager-port slice
  input wire [NF-1:0] rd_acc_i;  // a read is accepted (its tag allocated)
  input wire [NF*TAG_RD_W-1:0] rd_acc_tag_i;  // its tag (zero-extended)
  input wire [NF-1:0] rd_cpl_i;  // a read completes (its last R beat; not an atomic's)
  input wire [NF*TAG_RD_W-1:0] rd_cpl_tag_i;  // its tag (zero-extended)
  input wire [NF-1:0] wr_acc_i;  // a write is accepted (its tag allocated)
  input wire [NF*TAG_WR_W-1:0] wr_acc_tag_i;  // its tag (zero-extended)
  input wire [NF-1:0] wr_cpl_i;  // a write completes (its B)
  input wire [NF*TAG_WR_W-1:0] wr_cpl_tag_i;  // its tag (zero-extended)

  // ---------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------
  genvar gm;
  genvar ge;

  generate
    if ((NUM_FMGR < 1) || (NUM_FMGR > 63)) begin : g_err_num_fmgr
      initial begin
        $display("ERROR: hk_snap: NUM_FMGR = %0d must be 1..63", NUM_FMGR);
        $finish;
      end
    end
    if ((MGR_ID_W < 1) || (MGR_ID_W > 8)) begin : g_err_mgr_id_w
      initial begin
        $display("ERROR: hk_snap: MGR_ID_W = %0d must be 1..8 (SNAP_*_ENTRY.MID)", MGR_ID_W);
        $finish;
      end
    end
    if ((SUB_IDX_W < 1) || (SUB_IDX_W > 4)) begin : g_err_sub_idx_w
      initial begin
        $display("ERROR: hk_snap: SUB_IDX_W = %0d must be 1..4 (SNAP_*_ENTRY.DEST)", SUB_IDX_W);
        $finish;
      end
    end
    if ((RID_W < 1) || (RID_W > 4)) begin : g_err_rid_w
      initial begin
        $display("ERROR: hk_snap: RID_W = %0d must be 1..4 (16 entries per block)", RID_W);
        $finish;
      end
    end
    if ((TAG_RD_W < 1) || (TAG_RD_W > 6) || (TAG_WR_W < 1) || (TAG_WR_W > 6)) begin : g_err_tag_w
      initial begin
        $display("ERROR: hk_snap: TAG_RD_W = %0d, TAG_WR_W = %0d must be 1..6", TAG_RD_W, TAG_WR_W);
        $finish;
      end
    end
    for (gm = 0; gm < NF; gm = gm + 1) begin : g_chk_mgr
      localparam integer MO_RD = {24'd0, MAX_OUT_RD_M[8*gm+:8]};
      localparam integer MO_WR = {24'd0, MAX_OUT_WR_M[8*gm+:8]};
      if ((MO_RD < 1) || (MO_RD > 64) || (MO_RD > (1 << TAG_RD_W))) begin : g_err_mo_rd
        initial begin
          $display("ERROR: hk_snap: MAX_OUT_RD_M[%0d] = %0d must be 1..64 and <= 2**TAG_RD_W", gm,
                   MO_RD);
          $finish;
        end
      end
      if ((MO_WR < 1) || (MO_WR > 64) || (MO_WR > (1 << TAG_WR_W))) begin : g_err_mo_wr
        initial begin
          $display("ERROR: hk_snap: MAX_OUT_WR_M[%0d] = %0d must be 1..64 and <= 2**TAG_WR_W", gm,
                   MO_WR);
          $finish;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Stage A: the request decoded into registers. The block owns pages 0x40-0x7F: page 0x40
  // the global registers, page 0x41 + m fabric manager m.
  // ---------------------------------------------------------------------------------------
  wire [5:0] snp_page = rb_addr_i[13:8];  // page - 0x40 inside the range
  wire [5:0] snp_word = rb_addr_i[7:2];
  wire snp_in_range = (rb_addr_i[15:8] >= HK_RB_SNAP_FIRST) && (rb_addr_i[15:8] <= HK_RB_SNAP_LAST);
  wire snp_req = rb_req_i && snp_in_range;
  wire snp_glob_page = (snp_page == 6'd0);
  wire snp_glob_ok = snp_glob_page && (snp_word <= WORD_TIME);
  wire snp_mgr_page = (snp_page != 6'd0) && ({26'd0, snp_page} <= NF_U);
  wire snp_ent_rd = (snp_word[5:4] == WORD_RD_ENTRY[5:4]) && ({28'd0, snp_word[3:0]} < NE_U);
  wire snp_ent_wr = (snp_word[5:4] == WORD_WR_ENTRY[5:4]) && ({28'd0, snp_word[3:0]} < NE_U);
  wire snp_mgr_ok = snp_mgr_page && ((snp_word <= WORD_AGE_WR) || snp_ent_rd || snp_ent_wr);
  wire            snp_cap = snp_req && rb_write_i && snp_glob_page && (snp_word == WORD_CMD) &&
      rb_strb_i[0] && rb_wdata_i[0];
  wire [NSEL-1:0] snp_sel;  // one-hot register of the manager block
  wire [NF-1:0] snp_mgr_hit;  // one-hot manager
  // The other write-data bits, strobe lanes, PPROT and the byte offset are not read here.
  (* unused *)
  wire [38:0] snp_unused_fields;

  assign snp_unused_fields = {rb_wdata_i[31:1], rb_strb_i[3:1], rb_prot_i, rb_addr_i[1:0]};

  assign snp_sel[0] = (snp_word == WORD_OUT);
  assign snp_sel[1] = (snp_word == WORD_ROB);
  assign snp_sel[2] = (snp_word == WORD_AGE_RD);
  assign snp_sel[3] = (snp_word == WORD_AGE_WR);
  generate
    for (ge = 0; ge < NE; ge = ge + 1) begin : g_sel_entry
      localparam [5:0] RD_WORD = WORD_RD_ENTRY + ge;
      localparam [5:0] WR_WORD = WORD_WR_ENTRY + ge;
      assign snp_sel[SEL_RD+ge] = (snp_word == RD_WORD);
      assign snp_sel[SEL_WR+ge] = (snp_word == WR_WORD);
    end
    for (gm = 0; gm < NF; gm = gm + 1) begin : g_mgr_hit
      localparam [5:0] PAGE = gm + 1;
      assign snp_mgr_hit[gm] = (snp_page == PAGE);
    end
  endgenerate

  reg            snp_req_a_q;
  reg            snp_write_a_q;
  reg            snp_ok_a_q;
  reg            snp_glob_a_q;
  reg [     1:0] snp_glob_word_a_q;
  reg [NSEL-1:0] snp_sel_a_q;
  reg [  NF-1:0] snp_mgr_a_q;
  // Capture strobes, one per manager (the copy enables' fanout), and one cycle later for the
  // ages.
  reg [  NF-1:0] snp_cap_q;
  reg [  NF-1:0] snp_cap_age_q;
  reg            snp_valid_q;  // SNAP_STATUS.VALID

  always @(posedge clk_i or negedge rst_ni) begin : p_a_ctrl_regs
    if (!rst_ni) begin
      snp_req_a_q   <= 1'b0;
      snp_cap_q     <= {NF{1'b0}};
      snp_cap_age_q <= {NF{1'b0}};
      snp_valid_q   <= 1'b0;
    end else begin
      snp_req_a_q   <= snp_req;
      snp_cap_q     <= {NF{snp_cap}};
      snp_cap_age_q <= snp_cap_q;
      snp_valid_q   <= snp_valid_q || snp_cap_q[0];
    end
  end

  always @(posedge clk_i) begin : p_a_data_regs
    if (snp_req) begin
      snp_write_a_q     <= rb_write_i;
      snp_ok_a_q        <= snp_glob_ok || snp_mgr_ok;
      snp_glob_a_q      <= snp_glob_page;
      snp_glob_word_a_q <= snp_word[1:0];
      snp_sel_a_q       <= snp_sel;
      snp_mgr_a_q       <= snp_mgr_hit;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per fabric manager: copy registers, ages, stage B word select.
  // ---------------------------------------------------------------------------------------
  wire [NF*32-1:0] snp_mgr_word_b;  // stage B register of each manager

  generate
    for (gm = 0; gm < NF; gm = gm + 1) begin : g_mgr
      localparam integer MO_RD = {24'd0, MAX_OUT_RD_M[8*gm+:8]};
      localparam integer MO_WR = {24'd0, MAX_OUT_WR_M[8*gm+:8]};
      localparam integer TW_RD = (MO_RD > 1) ? $clog2(MO_RD) : 1;
      localparam integer TW_WR = (MO_WR > 1) ? $clog2(MO_WR) : 1;

      // Ages (register outputs: the age of the previous cycle).
      wire [31:0] snp_age_rd;
      wire [31:0] snp_age_wr;
      wire [TW_RD-1:0] snp_rd_acc_tag = rd_acc_tag_i[gm*TAG_RD_W+:TW_RD];
      wire [TW_RD-1:0] snp_rd_cpl_tag = rd_cpl_tag_i[gm*TAG_RD_W+:TW_RD];
      wire [TW_WR-1:0] snp_wr_acc_tag = wr_acc_tag_i[gm*TAG_WR_W+:TW_WR];
      wire [TW_WR-1:0] snp_wr_cpl_tag = wr_cpl_tag_i[gm*TAG_WR_W+:TW_WR];

      // Tag bits above this node's tag width are zero.
      if (TW_RD < TAG_RD_W) begin : g_rd_tag_hi
        (* unused *)
        wire [2*(TAG_RD_W-TW_RD)-1:0] snp_unused_rd_tag_hi;
        assign snp_unused_rd_tag_hi = {
          rd_acc_tag_i[gm*TAG_RD_W+TW_RD+:TAG_RD_W-TW_RD],
          rd_cpl_tag_i[gm*TAG_RD_W+TW_RD+:TAG_RD_W-TW_RD]
        };
      end
      if (TW_WR < TAG_WR_W) begin : g_wr_tag_hi
        (* unused *)
        wire [2*(TAG_WR_W-TW_WR)-1:0] snp_unused_wr_tag_hi;
        assign snp_unused_wr_tag_hi = {
          wr_acc_tag_i[gm*TAG_WR_W+TW_WR+:TAG_WR_W-TW_WR],
          wr_cpl_tag_i[gm*TAG_WR_W+TW_WR+:TAG_WR_W-TW_WR]
        };
      end

      hk_snap_age #(
          .MAX_OUT(MO_RD),
          .TAG_W  (TW_RD)
      ) u_age_rd (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .time_i     (time_i),
          .acc_valid_i(rd_acc_i[gm]),
          .acc_tag_i  (snp_rd_acc_tag),
          .cpl_valid_i(rd_cpl_i[gm]),
          .cpl_tag_i  (snp_rd_cpl_tag),
          .age_o      (snp_age_rd)
      );

      hk_snap_age #(
          .MAX_OUT(MO_WR),
          .TAG_W  (TW_WR)
      ) u_age_wr (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .time_i     (time_i),
          .acc_valid_i(wr_acc_i[gm]),
          .acc_tag_i  (snp_wr_acc_tag),
          .cpl_valid_i(wr_cpl_i[gm]),
          .cpl_tag_i  (snp_wr_cpl_tag),
          .age_o      (snp_age_wr)
      );

      // Copy registers: loaded in the capture cycle (ages one cycle later); no reset.
      reg [         NE-1:0] snp_rd_valid_q;
      reg [NE*MGR_ID_W-1:0] snp_rd_id_q;
      reg [  NE*DEST_W-1:0] snp_rd_dest_q;
      reg [     NE*SCW-1:0] snp_rd_cnt_q;
      reg [        SCW-1:0] snp_rd_total_q;
      reg [        SBW-1:0] snp_rd_beats_q;
      reg [         NE-1:0] snp_wr_valid_q;
      reg [NE*MGR_ID_W-1:0] snp_wr_id_q;
      reg [  NE*DEST_W-1:0] snp_wr_dest_q;
      reg [     NE*SCW-1:0] snp_wr_cnt_q;
      reg [        SCW-1:0] snp_wr_total_q;
      reg [        SCW-1:0] snp_wr_held_q;
      reg [           31:0] snp_age_rd_q;
      reg [           31:0] snp_age_wr_q;

      always @(posedge clk_i) begin : p_copy_regs
        if (snp_cap_q[gm]) begin
          snp_rd_valid_q <= rd_valid_i[gm*NE+:NE];
          snp_rd_id_q    <= rd_id_i[gm*NE*MGR_ID_W+:NE*MGR_ID_W];
          snp_rd_dest_q  <= rd_dest_i[gm*NE*DEST_W+:NE*DEST_W];
          snp_rd_cnt_q   <= rd_cnt_i[gm*NE*SCW+:NE*SCW];
          snp_rd_total_q <= rd_total_i[gm*SCW+:SCW];
          snp_rd_beats_q <= rd_beats_i[gm*SBW+:SBW];
          snp_wr_valid_q <= wr_valid_i[gm*NE+:NE];
          snp_wr_id_q    <= wr_id_i[gm*NE*MGR_ID_W+:NE*MGR_ID_W];
          snp_wr_dest_q  <= wr_dest_i[gm*NE*DEST_W+:NE*DEST_W];
          snp_wr_cnt_q   <= wr_cnt_i[gm*NE*SCW+:NE*SCW];
          snp_wr_total_q <= wr_total_i[gm*SCW+:SCW];
          snp_wr_held_q  <= wr_held_i[gm*SCW+:SCW];
        end
      end

      always @(posedge clk_i) begin : p_copy_age_regs
        if (snp_cap_age_q[gm]) begin
          snp_age_rd_q <= snp_age_rd;
          snp_age_wr_q <= snp_age_wr;
        end
      end

      // The manager's register words, in select order.
      reg [NSEL*32-1:0] snp_words;

      always @(*) begin : p_words
        integer e;
        snp_words = {(NSEL * 32) {1'b0}};
        snp_words[0*32+:SCW] = snp_rd_total_q;
        snp_words[0*32+16+:SCW] = snp_wr_total_q;
        snp_words[1*32+:SBW] = snp_rd_beats_q;
        snp_words[1*32+16+:SCW] = snp_wr_held_q;
        snp_words[2*32+:32] = snp_age_rd_q;
        snp_words[3*32+:32] = snp_age_wr_q;
        for (e = 0; e < NE; e = e + 1) begin
          snp_words[(SEL_RD+e)*32+:SCW] = snp_rd_cnt_q[e*SCW+:SCW];
          snp_words[(SEL_RD+e)*32+ENT_MID_LSB+:MGR_ID_W] = snp_rd_id_q[e*MGR_ID_W+:MGR_ID_W];
          snp_words[(SEL_RD+e)*32+ENT_DEST_LSB+:SUB_IDX_W] = snp_rd_dest_q[e*DEST_W+:SUB_IDX_W];
          snp_words[(SEL_RD+e)*32+ENT_DERR_BIT] = snp_rd_dest_q[e*DEST_W+SUB_IDX_W];
          snp_words[(SEL_RD+e)*32+ENT_VALID_BIT] = snp_rd_valid_q[e];
          snp_words[(SEL_WR+e)*32+:SCW] = snp_wr_cnt_q[e*SCW+:SCW];
          snp_words[(SEL_WR+e)*32+ENT_MID_LSB+:MGR_ID_W] = snp_wr_id_q[e*MGR_ID_W+:MGR_ID_W];
          snp_words[(SEL_WR+e)*32+ENT_DEST_LSB+:SUB_IDX_W] = snp_wr_dest_q[e*DEST_W+:SUB_IDX_W];
          snp_words[(SEL_WR+e)*32+ENT_DERR_BIT] = snp_wr_dest_q[e*DEST_W+SUB_IDX_W];
          snp_words[(SEL_WR+e)*32+ENT_VALID_BIT] = snp_wr_valid_q[e];
        end
      end

      // Stage B: AND-OR select by the registered one-hot word select.
      reg [31:0] snp_word_sel;
      reg [31:0] snp_word_b_q;

      always @(*) begin : p_word_sel
        integer k;
        snp_word_sel = 32'd0;
        for (k = 0; k < NSEL; k = k + 1) begin
          snp_word_sel = snp_word_sel | (snp_words[k*32+:32] & {32{snp_sel_a_q[k]}});
        end
      end

      always @(posedge clk_i) begin : p_word_b_reg
        if (snp_req_a_q) begin
          snp_word_b_q <= snp_word_sel;
        end
      end

      assign snp_mgr_word_b[gm*32+:32] = snp_word_b_q;
    end
  endgenerate

  // Global registers: SNAP_TIME's copy; SNAP_CMD reads 0, SNAP_STATUS is VALID.
  reg [31:0] snp_time_q;

  always @(posedge clk_i) begin : p_copy_time_reg
    if (snp_cap_q[0]) begin
      snp_time_q <= time_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage B: the global word and the request's flags.
  // ---------------------------------------------------------------------------------------
  reg          snp_req_b_q;
  reg          snp_write_b_q;
  reg          snp_ok_b_q;
  reg          snp_glob_b_q;
  reg [  31:0] snp_glob_word_b_q;
  reg [NF-1:0] snp_mgr_b_q;
  reg [  31:0] snp_glob_word;

  always @(*) begin : p_glob_word
    case (snp_glob_word_a_q)
      WORD_STATUS[1:0]: snp_glob_word = {31'd0, snp_valid_q};
      WORD_TIME[1:0]:   snp_glob_word = snp_time_q;
      default:          snp_glob_word = 32'd0;  // SNAP_CMD reads 0
    endcase
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_b_ctrl_regs
    if (!rst_ni) begin
      snp_req_b_q <= 1'b0;
    end else begin
      snp_req_b_q <= snp_req_a_q;
    end
  end

  always @(posedge clk_i) begin : p_b_data_regs
    if (snp_req_a_q) begin
      snp_write_b_q     <= snp_write_a_q;
      snp_ok_b_q        <= snp_ok_a_q;
      snp_glob_b_q      <= snp_glob_a_q;
      snp_glob_word_b_q <= snp_glob_word;
      snp_mgr_b_q       <= snp_mgr_a_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage C: manager select (AND-OR by the one-hot manager), acknowledge. Before the first
  // capture every register reads 0 (the reset values).
  // ---------------------------------------------------------------------------------------
  reg  [31:0] snp_mgr_sel;
  wire [31:0] snp_data;
  wire        snp_rd_data = snp_req_b_q && snp_ok_b_q && !snp_write_b_q && snp_valid_q;
  reg         snp_ack_q;
  reg         snp_err_q;
  reg  [31:0] snp_rdata_q;

  always @(*) begin : p_mgr_sel
    integer m;
    snp_mgr_sel = 32'd0;
    for (m = 0; m < NF; m = m + 1) begin
      snp_mgr_sel = snp_mgr_sel | (snp_mgr_word_b[m*32+:32] & {32{snp_mgr_b_q[m]}});
    end
  end

  assign snp_data = snp_glob_b_q ? snp_glob_word_b_q : snp_mgr_sel;

  always @(posedge clk_i or negedge rst_ni) begin : p_c_regs
    if (!rst_ni) begin
      snp_ack_q   <= 1'b0;
      snp_err_q   <= 1'b0;
      snp_rdata_q <= 32'd0;
    end else begin
      snp_ack_q   <= snp_req_b_q;
      snp_err_q   <= snp_req_b_q && !snp_ok_b_q;
      snp_rdata_q <= snp_rd_data ? snp_data : 32'd0;
    end
  end

  assign rb_ack_o   = snp_ack_q;
  assign rb_err_o   = snp_err_q;
  assign rb_rdata_o = snp_rdata_q;

endmodule

`default_nettype wire
