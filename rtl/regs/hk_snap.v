// hk_snap: outstanding-transaction snapshot, the register-bus block at 0x4000-0x7FFF
// (Hickory-AXI registers, "Snapshot registers"; the snapshot page).
// Function: a write of SNAP_CMD with CAPTURE = 1 (strobe lane 0) captures in one cycle C every
// fabric manager's remapper totals and reorder occupancy (the nodes' obs_* outputs) and the
// time base into copy registers, and starts the age scan: one hk_snap_age per manager and
// direction finds the oldest transaction in flight in C by reading its acceptance-time store
// one tag per cycle (shared index, cycles C+2 .. C+NMAX+1). SNAP_STATUS.SCAN is 1 in cycles
// C+1 .. C+NMAX+2; ages read 0 meanwhile. The remapper table entries are not copied: a read
// returns the entry's table registers of the cycle after the request (live).
// Latency: request in cycle r; stage A (decode, capture strobe C = r+1), stage B (per-manager
// word and age-unit selects, live entries of cycle r+1), stage C (manager select, 64-bit age
// subtraction), stage D (read data with rb_ack_o): every access is acknowledged in r+4.
// Handshakes: rb_req_i is a one-cycle pulse with its fields, stable until the acknowledge; one
// request at a time. rb_ack_o, rb_rdata_o, rb_err_o are registers, zero outside the
// acknowledge cycle. rb_err_o: an offset of the range that is no register. Writes to read-only
// registers are ignored; PPROT is not checked. The block never stalls traffic.
// Inputs per fabric manager m (debug manager last) at [m*W +: W]; entry e of m at
// [(m*2**RID_W+e)*W +: W].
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
  // The per-manager word select is one-hot over the manager's words: OUT, ROB, then the read
  // entries, then the write entries (the ages take their own path).
  localparam integer SEL_RD = 2;
  localparam integer SEL_WR = 2 + NE;
  localparam integer NSEL = 2 + 2 * NE;
  // Entry register fields.
  localparam integer ENT_MID_LSB = 8;
  localparam integer ENT_DEST_LSB = 16;
  localparam integer ENT_DERR_BIT = 20;
  localparam integer ENT_VALID_BIT = 31;
  // SNAP_STATUS bits.
  localparam integer ST_VALID_BIT = 0;
  localparam integer ST_SCAN_BIT = 1;
  // Times: the 32-bit time base and its epoch (wrap count) make the 64-bit acceptance and
  // capture times (snapshot page, "Time"), which do not wrap in the life of a device.
  localparam integer EPOCH_W = 32;
  localparam integer TIME_W = 32 + EPOCH_W;
  localparam [31:0] TIME32_MAX = 32'hFFFF_FFFF;
  localparam [EPOCH_W-1:0] EPOCH_ONE = {{(EPOCH_W - 1) {1'b0}}, 1'b1};
  // Scan: the largest tag count of the age units, the index width and its last value.
  function integer max_tags;
    input [NUM_FMGR*8-1:0] rd_m;
    input [NUM_FMGR*8-1:0] wr_m;
    integer k;
    reg [31:0] n;
    begin
      n = 32'd1;
      for (k = 0; k < NUM_FMGR; k = k + 1) begin
        if ({24'd0, rd_m[8*k+:8]} > n) begin
          n = {24'd0, rd_m[8*k+:8]};
        end
        if ({24'd0, wr_m[8*k+:8]} > n) begin
          n = {24'd0, wr_m[8*k+:8]};
        end
      end
      max_tags = $signed(n);
    end
  endfunction
  localparam integer NMAX = max_tags(MAX_OUT_RD_M, MAX_OUT_WR_M);
  localparam integer IDX_W = (NMAX > 1) ? $clog2(NMAX) : 1;
  localparam integer NMAX_M1 = NMAX - 1;
  localparam [IDX_W-1:0] IDX_LAST = NMAX_M1[IDX_W-1:0];
  localparam [IDX_W-1:0] IDX_ONE = {{(IDX_W - 1) {1'b0}}, 1'b1};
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
  // Time: the 32-bit time base extended by an epoch count of its wraps to TIME_W bits; the
  // value of the previous cycle (written with a registered acceptance) and of the capture.
  // ---------------------------------------------------------------------------------------
  reg  [EPOCH_W-1:0] snp_epoch_q;
  reg  [ TIME_W-1:0] snp_time_d1_q;
  reg  [ TIME_W-1:0] snp_tc_q;  // time of the capture cycle C
  wire [ TIME_W-1:0] snp_time = {snp_epoch_q, time_i};
  wire               snp_wrap = (time_i == TIME32_MAX);

  always @(posedge clk_i or negedge rst_ni) begin : p_epoch_reg
    if (!rst_ni) begin
      snp_epoch_q <= {EPOCH_W{1'b0}};
    end else if (snp_wrap) begin
      snp_epoch_q <= snp_epoch_q + EPOCH_ONE;
    end
  end

  always @(posedge clk_i) begin : p_time_d1_reg
    snp_time_d1_q <= snp_time;
  end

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
  // Captured registers (they read 0 before the first capture): SNAP_TIME, SNAP_OUT, SNAP_ROB.
  wire            snp_cpy = (snp_glob_page && (snp_word == WORD_TIME)) ||
      (!snp_glob_page && ((snp_word == WORD_OUT) || (snp_word == WORD_ROB)));
  wire snp_age = !snp_glob_page && ((snp_word == WORD_AGE_RD) || (snp_word == WORD_AGE_WR));
  wire [NSEL-1:0] snp_sel;  // one-hot register of the manager block (ages excluded)
  wire [NF-1:0] snp_mgr_hit;  // one-hot manager
  // The other write-data bits, strobe lanes, PPROT and the byte offset are not read here.
  (* unused *)
  wire [38:0] snp_unused_fields;

  assign snp_unused_fields = {rb_wdata_i[31:1], rb_strb_i[3:1], rb_prot_i, rb_addr_i[1:0]};

  assign snp_sel[0] = (snp_word == WORD_OUT);
  assign snp_sel[1] = (snp_word == WORD_ROB);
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
  reg            snp_cpy_a_q;
  reg            snp_age_a_q;
  reg            snp_ent_a_q;
  reg [     1:0] snp_glob_word_a_q;
  reg [NSEL-1:0] snp_sel_a_q;
  reg [  NF-1:0] snp_mgr_a_q;
  reg [2*NF-1:0] snp_unit_a_q;  // one-hot age unit: read unit of m at 2m, write unit at 2m+1
  // Capture strobe in C, one per manager (the copy enables' fanout), and its successor in C+1
  // (the age units' start).
  reg [  NF-1:0] snp_cap_q;
  reg [  NF-1:0] snp_start_q;
  reg            snp_valid_q;  // SNAP_STATUS.VALID

  always @(posedge clk_i or negedge rst_ni) begin : p_a_ctrl_regs
    if (!rst_ni) begin
      snp_req_a_q <= 1'b0;
      snp_cap_q   <= {NF{1'b0}};
      snp_start_q <= {NF{1'b0}};
      snp_valid_q <= 1'b0;
    end else begin
      snp_req_a_q <= snp_req;
      snp_cap_q   <= {NF{snp_cap}};
      snp_start_q <= snp_cap_q;
      snp_valid_q <= snp_valid_q || snp_cap_q[0];
    end
  end

  always @(posedge clk_i) begin : p_a_data_regs
    integer m;
    if (snp_req) begin
      snp_write_a_q     <= rb_write_i;
      snp_ok_a_q        <= snp_glob_ok || snp_mgr_ok;
      snp_glob_a_q      <= snp_glob_page;
      snp_cpy_a_q       <= snp_cpy;
      snp_age_a_q       <= snp_age;
      snp_ent_a_q       <= !snp_glob_page && (snp_ent_rd || snp_ent_wr);
      snp_glob_word_a_q <= snp_word[1:0];
      snp_sel_a_q       <= snp_sel;
      snp_mgr_a_q       <= snp_mgr_hit;
      for (m = 0; m < NF; m = m + 1) begin
        snp_unit_a_q[2*m]   <= snp_mgr_hit[m] && (snp_word == WORD_AGE_RD);
        snp_unit_a_q[2*m+1] <= snp_mgr_hit[m] && (snp_word == WORD_AGE_WR);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Scan control, shared by every age unit: the index runs over 0 .. NMAX-1 in cycles C+2 ..
  // C+NMAX+1 (started by the capture strobe's successor; a new capture abandons a running
  // scan). SCAN covers the start cycle, the reads and the last compare.
  // ---------------------------------------------------------------------------------------
  reg              snp_run_q;
  reg  [IDX_W-1:0] snp_idx_q;
  reg              snp_run_d1_q;
  wire             snp_idx_last = (snp_idx_q == IDX_LAST);
  wire             snp_scan = snp_start_q[0] || snp_run_q || snp_run_d1_q;

  always @(posedge clk_i or negedge rst_ni) begin : p_scan_regs
    if (!rst_ni) begin
      snp_run_q    <= 1'b0;
      snp_idx_q    <= {IDX_W{1'b0}};
      snp_run_d1_q <= 1'b0;
    end else begin
      snp_run_d1_q <= snp_run_q && !snp_cap_q[0];
      if (snp_cap_q[0]) begin
        snp_run_q <= 1'b0;
      end else if (snp_start_q[0]) begin
        snp_run_q <= 1'b1;
        snp_idx_q <= {IDX_W{1'b0}};
      end else if (snp_run_q) begin
        snp_run_q <= !snp_idx_last;
        snp_idx_q <= snp_idx_q + IDX_ONE;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per fabric manager: copy registers, age units, stage B word select.
  // ---------------------------------------------------------------------------------------
  wire [      NF*32-1:0] snp_mgr_word_b;  // stage B register of each manager
  wire [       2*NF-1:0] snp_unit_found;  // age unit results, unit u = 2m (read), 2m+1 (write)
  wire [2*NF*TIME_W-1:0] snp_unit_min;

  generate
    for (gm = 0; gm < NF; gm = gm + 1) begin : g_mgr
      localparam integer MO_RD = {24'd0, MAX_OUT_RD_M[8*gm+:8]};
      localparam integer MO_WR = {24'd0, MAX_OUT_WR_M[8*gm+:8]};
      localparam integer TW_RD = (MO_RD > 1) ? $clog2(MO_RD) : 1;
      localparam integer TW_WR = (MO_WR > 1) ? $clog2(MO_WR) : 1;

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
          .TAG_W  (TW_RD),
          .IDX_W  (IDX_W),
          .TIME_W (TIME_W)
      ) u_age_rd (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .time_d1_i   (snp_time_d1_q),
          .acc_valid_i (rd_acc_i[gm]),
          .acc_tag_i   (snp_rd_acc_tag),
          .cpl_valid_i (rd_cpl_i[gm]),
          .cpl_tag_i   (snp_rd_cpl_tag),
          .start_i     (snp_start_q[gm]),
          .scan_valid_i(snp_run_q),
          .scan_idx_i  (snp_idx_q),
          .found_o     (snp_unit_found[2*gm]),
          .min_o       (snp_unit_min[2*gm*TIME_W+:TIME_W])
      );

      hk_snap_age #(
          .MAX_OUT(MO_WR),
          .TAG_W  (TW_WR),
          .IDX_W  (IDX_W),
          .TIME_W (TIME_W)
      ) u_age_wr (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .time_d1_i   (snp_time_d1_q),
          .acc_valid_i (wr_acc_i[gm]),
          .acc_tag_i   (snp_wr_acc_tag),
          .cpl_valid_i (wr_cpl_i[gm]),
          .cpl_tag_i   (snp_wr_cpl_tag),
          .start_i     (snp_start_q[gm]),
          .scan_valid_i(snp_run_q),
          .scan_idx_i  (snp_idx_q),
          .found_o     (snp_unit_found[2*gm+1]),
          .min_o       (snp_unit_min[(2*gm+1)*TIME_W+:TIME_W])
      );

      // Copy registers: loaded in the capture cycle; no reset.
      reg [SCW-1:0] snp_rd_total_q;
      reg [SBW-1:0] snp_rd_beats_q;
      reg [SCW-1:0] snp_wr_total_q;
      reg [SCW-1:0] snp_wr_held_q;

      always @(posedge clk_i) begin : p_copy_regs
        if (snp_cap_q[gm]) begin
          snp_rd_total_q <= rd_total_i[gm*SCW+:SCW];
          snp_rd_beats_q <= rd_beats_i[gm*SBW+:SBW];
          snp_wr_total_q <= wr_total_i[gm*SCW+:SCW];
          snp_wr_held_q  <= wr_held_i[gm*SCW+:SCW];
        end
      end

      // The manager's register words, in select order: the copies and the live entries.
      reg [NSEL*32-1:0] snp_words;

      always @(*) begin : p_words
        integer e;
        snp_words = {(NSEL * 32) {1'b0}};
        snp_words[0*32+:SCW] = snp_rd_total_q;
        snp_words[0*32+16+:SCW] = snp_wr_total_q;
        snp_words[1*32+:SBW] = snp_rd_beats_q;
        snp_words[1*32+16+:SCW] = snp_wr_held_q;
        for (e = 0; e < NE; e = e + 1) begin
          snp_words[(SEL_RD+e)*32+:SCW] = rd_cnt_i[(gm*NE+e)*SCW+:SCW];
          snp_words[(SEL_RD+e)*32+ENT_MID_LSB+:MGR_ID_W] = rd_id_i[(gm*NE+e)*MGR_ID_W+:MGR_ID_W];
          snp_words[(SEL_RD+e)*32+ENT_DEST_LSB+:SUB_IDX_W] = rd_dest_i[(gm*NE+e)*DEST_W+:SUB_IDX_W];
          snp_words[(SEL_RD+e)*32+ENT_DERR_BIT] = rd_dest_i[(gm*NE+e)*DEST_W+SUB_IDX_W];
          snp_words[(SEL_RD+e)*32+ENT_VALID_BIT] = rd_valid_i[gm*NE+e];
          snp_words[(SEL_WR+e)*32+:SCW] = wr_cnt_i[(gm*NE+e)*SCW+:SCW];
          snp_words[(SEL_WR+e)*32+ENT_MID_LSB+:MGR_ID_W] = wr_id_i[(gm*NE+e)*MGR_ID_W+:MGR_ID_W];
          snp_words[(SEL_WR+e)*32+ENT_DEST_LSB+:SUB_IDX_W] = wr_dest_i[(gm*NE+e)*DEST_W+:SUB_IDX_W];
          snp_words[(SEL_WR+e)*32+ENT_DERR_BIT] = wr_dest_i[(gm*NE+e)*DEST_W+SUB_IDX_W];
          snp_words[(SEL_WR+e)*32+ENT_VALID_BIT] = wr_valid_i[gm*NE+e];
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

  // Global registers: SNAP_TIME's copy (the low 32 bits of the capture time) and the capture
  // time for the ages.
  always @(posedge clk_i) begin : p_copy_time_reg
    if (snp_cap_q[0]) begin
      snp_tc_q <= snp_time;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage B: the global word, the addressed age unit's result, the request's flags.
  // ---------------------------------------------------------------------------------------
  reg              snp_req_b_q;
  reg              snp_write_b_q;
  reg              snp_ok_b_q;
  reg              snp_glob_b_q;
  reg              snp_cpy_b_q;
  reg              snp_age_b_q;
  reg              snp_ent_b_q;
  reg [      31:0] snp_glob_word_b_q;
  reg [    NF-1:0] snp_mgr_b_q;
  reg              snp_found_b_q;
  reg [TIME_W-1:0] snp_min_b_q;
  reg [      31:0] snp_glob_word;
  reg              snp_unit_found_sel;
  reg [TIME_W-1:0] snp_unit_min_sel;

  always @(*) begin : p_glob_word
    case (snp_glob_word_a_q)
      WORD_STATUS[1:0]: begin
        snp_glob_word = 32'd0;
        snp_glob_word[ST_VALID_BIT] = snp_valid_q;
        snp_glob_word[ST_SCAN_BIT] = snp_scan;
      end
      WORD_TIME[1:0]: snp_glob_word = snp_tc_q[31:0];
      default:        snp_glob_word = 32'd0;  // SNAP_CMD reads 0
    endcase
  end

  // AND-OR select of the addressed age unit; no result while the scan runs.
  always @(*) begin : p_unit_sel
    integer u;
    snp_unit_found_sel = 1'b0;
    snp_unit_min_sel   = {TIME_W{1'b0}};
    for (u = 0; u < 2 * NF; u = u + 1) begin
      snp_unit_found_sel = snp_unit_found_sel | (snp_unit_found[u] && snp_unit_a_q[u]);
      snp_unit_min_sel = snp_unit_min_sel |
          (snp_unit_min[u*TIME_W+:TIME_W] & {TIME_W{snp_unit_a_q[u]}});
    end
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
      snp_cpy_b_q       <= snp_cpy_a_q;
      snp_age_b_q       <= snp_age_a_q;
      snp_ent_b_q       <= snp_ent_a_q;
      snp_glob_word_b_q <= snp_glob_word;
      snp_mgr_b_q       <= snp_mgr_a_q;
      snp_found_b_q     <= snp_unit_found_sel && !snp_scan;
      snp_min_b_q       <= snp_unit_min_sel;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage C: manager select (AND-OR by the one-hot manager), an entry not in use cleared; the
  // age Tc - A_min and its saturation.
  // ---------------------------------------------------------------------------------------
  reg  [    31:0] snp_mgr_sel;
  // A minimum above the capture time is a transaction accepted after the capture: none.
  wire [TIME_W:0] snp_age_diff = {1'b0, snp_tc_q} - {1'b0, snp_min_b_q};
  reg             snp_req_c_q;
  reg             snp_write_c_q;
  reg             snp_ok_c_q;
  reg             snp_cpy_c_q;
  reg             snp_age_c_q;
  reg             snp_found_c_q;
  reg             snp_sat_c_q;
  reg  [    31:0] snp_word_c_q;

  always @(*) begin : p_mgr_sel
    integer m;
    snp_mgr_sel = 32'd0;
    for (m = 0; m < NF; m = m + 1) begin
      snp_mgr_sel = snp_mgr_sel | (snp_mgr_word_b[m*32+:32] & {32{snp_mgr_b_q[m]}});
    end
  end

  wire snp_ent_free = snp_ent_b_q && !snp_mgr_sel[ENT_VALID_BIT];
  wire [31:0] snp_word_c_d = snp_glob_b_q ? snp_glob_word_b_q :
      (snp_age_b_q ? snp_age_diff[31:0] : (snp_ent_free ? 32'd0 : snp_mgr_sel));

  always @(posedge clk_i or negedge rst_ni) begin : p_c_ctrl_regs
    if (!rst_ni) begin
      snp_req_c_q <= 1'b0;
    end else begin
      snp_req_c_q <= snp_req_b_q;
    end
  end

  always @(posedge clk_i) begin : p_c_data_regs
    if (snp_req_b_q) begin
      snp_write_c_q <= snp_write_b_q;
      snp_ok_c_q    <= snp_ok_b_q;
      snp_cpy_c_q   <= snp_cpy_b_q;
      snp_age_c_q   <= snp_age_b_q;
      snp_found_c_q <= snp_found_b_q && !snp_age_diff[TIME_W];
      snp_sat_c_q   <= |snp_age_diff[TIME_W-1:32];
      snp_word_c_q  <= snp_word_c_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage D: read data and acknowledge. Before the first capture the captured registers read
  // 0 (the reset values); an age reads 0 when none was found, 2**32-1 when saturated.
  // ---------------------------------------------------------------------------------------
  reg snp_ack_q;
  reg snp_err_q;
  reg [31:0] snp_rdata_q;
  wire snp_rd_ok = snp_req_c_q && snp_ok_c_q && !snp_write_c_q;
  wire snp_zero = (snp_cpy_c_q && !snp_valid_q) || (snp_age_c_q && !snp_found_c_q);
  wire [31:0] snp_rdata_d = (!snp_rd_ok || snp_zero) ? 32'd0 :
      ((snp_age_c_q && snp_sat_c_q) ? 32'hFFFF_FFFF : snp_word_c_q);

  always @(posedge clk_i or negedge rst_ni) begin : p_d_regs
    if (!rst_ni) begin
      snp_ack_q   <= 1'b0;
      snp_err_q   <= 1'b0;
      snp_rdata_q <= 32'd0;
    end else begin
      snp_ack_q   <= snp_req_c_q;
      snp_err_q   <= snp_req_c_q && !snp_ok_c_q;
      snp_rdata_q <= snp_rdata_d;
    end
  end

  assign rb_ack_o   = snp_ack_q;
  assign rb_err_o   = snp_err_q;
  assign rb_rdata_o = snp_rdata_q;

endmodule

`default_nettype wire
