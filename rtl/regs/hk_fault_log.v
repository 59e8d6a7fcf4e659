// hk_fault_log: fault log of decode errors and firewall denials (firewall and fault log page,
// section "Fault log").
// Function: NUM_EVT = 3*NUM_MGR + 2*NUM_SUB one-cycle event inputs (2m: decode error of a read
// of fabric manager m, 2m+1: of a write; 2*NUM_MGR + 2s: firewall denial of a read at
// subordinate s, +1: of a write; 2*NUM_MGR + 2*NUM_SUB + m: WLAST fault of fabric manager m, a
// write), each with a source record (hk_fw.vh). Of one cycle's events one, chosen round-robin
// over the sources (per group of 8, then over the groups), is written with its direction,
// subordinate index and time into a FIFO of DEPTH records if the FIFO has room or is popped in
// the same cycle; every other event, and the selected one when it finds no room, is lost:
// counted in a 32-bit saturating counter with a sticky flag, its source marked in a lost-event
// bitmap. The first record after reset or a first-fault clear is kept until the next clear.
// Latency: L1 per-group pick and popcount, L2 group pick and count, L3 FIFO write, losses,
// first fault, L4 counter and bitmap: head_*, count_o, first_* show an event three cycles after
// it arrives, lost_o and lost_map_o four; logged_o, lost_evt_o pulse three after (registers).
// Handshakes: events are never stalled. pop_i removes the head (ignored when empty) and frees
// its entry for a record written in the same cycle (DEPTH + 1 entries, at most DEPTH used).
// clr_lost_i zeroes the counter, flag and bitmap (losses of the same cycle count after it);
// clr_first_i empties the first-fault register (a record of that cycle becomes the new one).
// Parameters: NUM_MGR 1..9 (fabric managers), NUM_SUB 1..8, ADDR_W 16..64, MGR_ID_W 1..16,
// DEPTH 1..254.
`default_nettype none

module hk_fault_log #(
    parameter integer NUM_MGR    = 2,
    parameter integer NUM_SUB    = 3,
    parameter integer ADDR_W     = 32,
    parameter integer MGR_ID_W   = 4,
    parameter integer FW_REGIONS = 4,
    parameter integer DEPTH      = 4
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Events
    evt_valid_i,
    evt_rec_i,
    time_i,
    // Head record and first fault
    head_valid_o,
    head_o,
    pop_i,
    first_valid_o,
    first_o,
    clr_first_i,
    // Status
    count_o,
    lost_o,
    lost_map_o,
    ovf_o,
    clr_lost_i,
    logged_o,
    lost_evt_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fw.vh"

  localparam integer NUM_EVT = 3 * NUM_MGR + 2 * NUM_SUB;
  localparam integer NUM_EVT_MGR_I = 2 * NUM_MGR;  // index of the first firewall event
  localparam integer NUM_EVT_PROTO_I = 2 * NUM_MGR + 2 * NUM_SUB;  // first WLAST-fault event
  localparam [7:0] NUM_EVT_MGR = NUM_EVT_MGR_I[7:0];
  localparam integer GRP = 8;  // events per L1 group
  localparam integer NUM_GRP = (NUM_EVT + GRP - 1) / GRP;
  localparam integer GCNT_W = 4;  // 0..8 events of a group
  localparam integer TCNT_W = 7;  // 0..64 events of a cycle (at most 8 groups)
  localparam integer FIFO_DEPTH = DEPTH + 1;
  localparam integer FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam [FIFO_CNT_W-1:0] LOG_FULL = DEPTH[FIFO_CNT_W-1:0];
  localparam integer LOST_W = 32;
  localparam integer SRC_W = HK_FLT_SRC_W;
  localparam integer ENT_W = HK_FLT_ENTRY_W;

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Events
  input wire [NUM_EVT-1:0] evt_valid_i;  // one-cycle event per source
  input wire [NUM_EVT*SRC_W-1:0] evt_rec_i;  // source record per event (hk_fw.vh)
  input wire [HK_FLT_TIME_W-1:0] time_i;  // top_time
  // Head record and first fault
  output wire head_valid_o;  // the FIFO is not empty
  output wire [ENT_W-1:0] head_o;  // head record (log entry, hk_fw.vh)
  input wire pop_i;  // remove the head record
  output wire first_valid_o;  // the first-fault register holds a record
  output wire [ENT_W-1:0] first_o;  // first-fault record
  input wire clr_first_i;  // empty the first-fault register
  // Status
  output wire [7:0] count_o;  // records in the FIFO
  output wire [LOST_W-1:0] lost_o;  // events not logged, saturating
  output wire [NUM_EVT-1:0] lost_map_o;  // bit e: an event of source e was not logged
  output wire ovf_o;  // an event was lost since the last clear
  input wire clr_lost_i;  // zero lost_o and ovf_o
  output wire logged_o;  // one cycle: a record entered the FIFO
  output wire lost_evt_o;  // one cycle: events were lost

  generate
    if ((NUM_MGR < 1) || (NUM_MGR > 9) || (NUM_SUB < 1) || (NUM_SUB > 8)) begin : g_err_num
      initial begin
        $display("ERROR: hk_fault_log: NUM_MGR = %0d must be 1..9, NUM_SUB = %0d 1..8", NUM_MGR,
                 NUM_SUB);
        $finish;
      end
    end
    if ((ADDR_W < 16) || (ADDR_W > 64)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_fault_log: ADDR_W = %0d must be 16..64", ADDR_W);
        $finish;
      end
    end
    if ((MGR_ID_W < 1) || (MGR_ID_W > 16)) begin : g_err_mgr_id_w
      initial begin
        $display("ERROR: hk_fault_log: MGR_ID_W = %0d must be 1..16", MGR_ID_W);
        $finish;
      end
    end
    if ((DEPTH < 1) || (DEPTH > 254)) begin : g_err_depth
      initial begin
        $display("ERROR: hk_fault_log: DEPTH = %0d must be 1..254", DEPTH);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Log entries per source: the source record with the direction and subordinate index that
  // the source index gives (constants). Events are padded to whole groups with invalid ones.
  // ---------------------------------------------------------------------------------------
  localparam integer NUM_PAD = NUM_GRP * GRP;
  reg [      NUM_PAD-1:0] flg_v;
  reg [NUM_PAD*ENT_W-1:0] flg_ent;

  always @(*) begin : p_ent
    integer e;
    // Offset of a firewall event from the first one: bit 0 is the direction, the bits above
    // the subordinate index (at most 8 subordinates).
    /* verilator lint_off UNUSEDSIGNAL */
    reg [7:0] sub;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [ENT_W-1:0] ent;
    flg_v   = {NUM_PAD{1'b0}};
    flg_ent = {(NUM_PAD * ENT_W) {1'b0}};
    for (e = 0; e < NUM_EVT; e = e + 1) begin
      sub = (e >= NUM_EVT_MGR_I) ? (e[7:0] - NUM_EVT_MGR) : 8'd0;
      ent = {ENT_W{1'b0}};
      ent[0+:SRC_W] = evt_rec_i[e*SRC_W+:SRC_W];
      ent[HK_FLT_WRITE_BIT] = e[0];
      ent[HK_FLT_SUB_LSB+:HK_FLT_IDX_W] = sub[HK_FLT_IDX_W:1];
      // A WLAST fault: a write, no subordinate.
      if (e >= NUM_EVT_PROTO_I) begin
        ent[HK_FLT_WRITE_BIT] = 1'b1;
        ent[HK_FLT_SUB_LSB+:HK_FLT_IDX_W] = {HK_FLT_IDX_W{1'b0}};
      end
      flg_ent[e*ENT_W+:ENT_W] = ent;
      flg_v[e] = evt_valid_i[e];
    end
  end

  // ---------------------------------------------------------------------------------------
  // L1: per group, the first valid event at or after the group's pointer (hk_rr_pick, AND-OR
  // select) and the number of valid events (a three-level adder tree).
  // ---------------------------------------------------------------------------------------
  reg  [       NUM_PAD-1:0] flg_gptr_q;  // per group: sources at or above its pointer
  wire [       NUM_PAD-1:0] flg_pick_s0;  // per group: the picked source, one-hot
  wire [       NUM_PAD-1:0] flg_above_s0;  // per group: sources strictly above the pick
  reg  [       NUM_GRP-1:0] flg_gv_s0;
  reg  [ NUM_GRP*ENT_W-1:0] flg_gent_s0;
  reg  [NUM_GRP*GCNT_W-1:0] flg_gcnt_s0;

  genvar gg;
  generate
    for (gg = 0; gg < NUM_GRP; gg = gg + 1) begin : g_l1_pick
      hk_rr_pick #(
          .N(GRP)
      ) u_pick (
          .req_i  (flg_v[gg*GRP+:GRP]),
          .mask_i (flg_gptr_q[gg*GRP+:GRP]),
          .gnt_o  (flg_pick_s0[gg*GRP+:GRP]),
          .above_o(flg_above_s0[gg*GRP+:GRP])
      );
    end
  endgenerate

  always @(*) begin : p_l1
    integer g;
    integer k;
    reg [GRP-1:0] v;
    reg [ENT_W-1:0] sel;
    reg [1:0] c2[0:3];
    reg [2:0] c4[0:1];
    for (g = 0; g < NUM_GRP; g = g + 1) begin
      v   = flg_v[g*GRP+:GRP];
      sel = {ENT_W{1'b0}};
      for (k = 0; k < GRP; k = k + 1) begin
        sel = sel | (flg_ent[(g*GRP+k)*ENT_W+:ENT_W] & {ENT_W{flg_pick_s0[g*GRP+k]}});
      end
      for (k = 0; k < 4; k = k + 1) begin
        c2[k] = {1'b0, v[2*k]} + {1'b0, v[2*k+1]};
      end
      for (k = 0; k < 2; k = k + 1) begin
        c4[k] = {1'b0, c2[2*k]} + {1'b0, c2[2*k+1]};
      end
      flg_gv_s0[g] = |v;
      flg_gent_s0[g*ENT_W+:ENT_W] = sel;
      flg_gcnt_s0[g*GCNT_W+:GCNT_W] = {1'b0, c4[0]} + {1'b0, c4[1]};
    end
  end

  reg [NUM_GRP-1:0] flg_gv_l1_q;
  reg [NUM_GRP*ENT_W-1:0] flg_gent_l1_q;
  reg [NUM_GRP*GCNT_W-1:0] flg_gcnt_l1_q;
  reg [HK_FLT_TIME_W-1:0] flg_time_l1_q;
  reg [NUM_EVT-1:0] flg_v_l1_q;  // the cycle's events
  reg [NUM_PAD-1:0] flg_pick_l1_q;  // per group: the picked source
  reg [NUM_PAD-1:0] flg_above_l1_q;  // per group: the pointer past the pick

  always @(posedge clk_i) begin : p_l1_data
    integer g;
    for (g = 0; g < NUM_GRP; g = g + 1) begin
      if (flg_gv_s0[g]) begin
        flg_gent_l1_q[g*ENT_W+:ENT_W] <= flg_gent_s0[g*ENT_W+:ENT_W];
      end
    end
    if (|flg_gv_s0) begin
      flg_time_l1_q <= time_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // L2: the first valid group at or after the group pointer (groups padded to 8) and the
  // total count (three-level tree). The group pointer moves past the selected group, and that
  // group's pointer past its pick.
  // ---------------------------------------------------------------------------------------
  reg                flg_v_s1;
  reg  [  ENT_W-1:0] flg_ent_s1;
  reg  [ TCNT_W-1:0] flg_cnt_s1;
  reg  [    GRP-1:0] flg_gv_pad;
  reg  [    GRP-1:0] flg_grp_mask_q;  // groups at or above the group pointer
  wire [    GRP-1:0] flg_grp_pick;
  wire [    GRP-1:0] flg_grp_above;
  reg  [NUM_EVT-1:0] flg_sel_s1;  // the selected source, one-hot

  always @(*) begin : p_gv_pad
    integer g;
    flg_gv_pad = {GRP{1'b0}};
    for (g = 0; g < NUM_GRP; g = g + 1) begin
      flg_gv_pad[g] = flg_gv_l1_q[g];
    end
  end

  hk_rr_pick #(
      .N(GRP)
  ) u_grp_pick (
      .req_i  (flg_gv_pad),
      .mask_i (flg_grp_mask_q),
      .gnt_o  (flg_grp_pick),
      .above_o(flg_grp_above)
  );

  always @(*) begin : p_l2
    integer g;
    integer e;
    reg [GCNT_W-1:0] c1[0:7];
    reg [GCNT_W:0] c2[0:3];
    reg [GCNT_W+1:0] c4[0:1];
    for (g = 0; g < GRP; g = g + 1) begin
      c1[g] = {GCNT_W{1'b0}};
    end
    for (g = 0; g < NUM_GRP; g = g + 1) begin
      c1[g] = flg_gcnt_l1_q[g*GCNT_W+:GCNT_W];
    end
    flg_ent_s1 = {ENT_W{1'b0}};
    // Source g * GRP + k is the k-th of group g.
    for (g = 0; g < NUM_GRP; g = g + 1) begin
      for (e = 0; e < GRP; e = e + 1) begin
        if (g * GRP + e < NUM_EVT) begin
          flg_sel_s1[g*GRP+e] = flg_pick_l1_q[g*GRP+e] && flg_grp_pick[g];
        end
      end
    end
    for (g = 0; g < NUM_GRP; g = g + 1) begin
      flg_ent_s1 = flg_ent_s1 | (flg_gent_l1_q[g*ENT_W+:ENT_W] & {ENT_W{flg_grp_pick[g]}});
    end
    flg_ent_s1[HK_FLT_TIME_LSB+:HK_FLT_TIME_W] = flg_time_l1_q;
    for (g = 0; g < 4; g = g + 1) begin
      c2[g] = {1'b0, c1[2*g]} + {1'b0, c1[2*g+1]};
    end
    for (g = 0; g < 2; g = g + 1) begin
      c4[g] = {1'b0, c2[2*g]} + {1'b0, c2[2*g+1]};
    end
    flg_v_s1   = |flg_gv_pad;
    flg_cnt_s1 = {1'b0, c4[0]} + {1'b0, c4[1]};
  end

  // Pointers: the selected group's pointer takes its registered "above" mask.
  reg [NUM_PAD-1:0] flg_gptr_d;

  always @(*) begin : p_gptr
    integer g;
    flg_gptr_d = flg_gptr_q;
    for (g = 0; g < NUM_GRP; g = g + 1) begin
      if (flg_grp_pick[g]) begin
        flg_gptr_d[g*GRP+:GRP] = flg_above_l1_q[g*GRP+:GRP];
      end
    end
  end

  reg               flg_v_l2_q;
  reg [  ENT_W-1:0] flg_ent_l2_q;
  reg [ TCNT_W-1:0] flg_cnt_l2_q;
  reg [NUM_EVT-1:0] flg_vv_l2_q;  // the cycle's events
  reg [NUM_EVT-1:0] flg_sel_l2_q;  // the selected source

  always @(posedge clk_i) begin
    if (flg_v_s1) begin
      flg_ent_l2_q <= flg_ent_s1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // L3: FIFO write, the number lost, the first fault.
  // ---------------------------------------------------------------------------------------
  wire                  flg_fifo_ready;
  wire                  flg_head_valid;
  wire [FIFO_CNT_W-1:0] flg_fifo_count;
  wire                  flg_pop = pop_i && flg_head_valid;
  wire                  flg_room = (flg_fifo_count != LOG_FULL) || flg_pop;
  wire                  flg_push = flg_v_l2_q && flg_room && flg_fifo_ready;
  wire [    TCNT_W-1:0] flg_lost_s2 = flg_cnt_l2_q - {{(TCNT_W - 1) {1'b0}}, flg_push};

  hk_fifo_sync #(
      .W    (ENT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (flg_push),
      .in_ready_o (flg_fifo_ready),
      .in_data_i  (flg_ent_l2_q),
      .out_valid_o(flg_head_valid),
      .out_ready_i(flg_pop),
      .out_data_o (head_o),
      .count_o    (flg_fifo_count)
  );

  reg              flg_first_v_d;
  reg              flg_first_v_q;
  reg  [ENT_W-1:0] flg_first_q;
  wire             flg_first_take = flg_v_l2_q && (!flg_first_v_q || clr_first_i);

  always @(*) begin
    flg_first_v_d = flg_first_v_q;
    if (clr_first_i) begin
      flg_first_v_d = 1'b0;
    end
    if (flg_first_take) begin
      flg_first_v_d = 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (flg_first_take) begin
      flg_first_q <= flg_ent_l2_q;
    end
  end

  reg [TCNT_W-1:0] flg_lost_l3_q;
  reg flg_logged_q;
  reg flg_clr_l3_q;
  // Lost sources of the L3 cycle: every event but the pushed one.
  wire [NUM_EVT-1:0] flg_lostv_s2 = flg_vv_l2_q & ~(flg_sel_l2_q &{NUM_EVT{flg_push}});
  reg [NUM_EVT-1:0] flg_lostv_l3_q;
  reg [NUM_EVT-1:0] flg_map_d;
  reg [NUM_EVT-1:0] flg_map_q;

  always @(*) begin
    if (flg_clr_l3_q) begin
      flg_map_d = flg_lostv_l3_q;
    end else begin
      flg_map_d = flg_map_q | flg_lostv_l3_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // L4: the lost counter (one add on registered operands), saturating at all ones. A clear
  // in L3 restarts it with the losses of its own cycle.
  // ---------------------------------------------------------------------------------------
  reg [LOST_W-1:0] flg_lost_d;
  reg [LOST_W-1:0] flg_lost_q;
  reg flg_ovf_d;
  reg flg_ovf_q;
  wire [  LOST_W:0] flg_lost_sum = {1'b0, flg_lost_q} +
      {{(LOST_W + 1 - TCNT_W) {1'b0}}, flg_lost_l3_q};
  wire flg_lost_any = (flg_lost_l3_q != {TCNT_W{1'b0}});

  always @(*) begin
    if (flg_clr_l3_q) begin
      flg_lost_d = {{(LOST_W - TCNT_W) {1'b0}}, flg_lost_l3_q};
      flg_ovf_d  = flg_lost_any;
    end else begin
      flg_lost_d = flg_lost_sum[LOST_W] ? {LOST_W{1'b1}} : flg_lost_sum[LOST_W-1:0];
      flg_ovf_d  = flg_ovf_q || flg_lost_any;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flg_gv_l1_q    <= {NUM_GRP{1'b0}};
      flg_v_l1_q     <= {NUM_EVT{1'b0}};
      flg_pick_l1_q  <= {NUM_PAD{1'b0}};
      flg_above_l1_q <= {NUM_PAD{1'b0}};
      flg_gptr_q     <= {NUM_PAD{1'b1}};
      flg_grp_mask_q <= {GRP{1'b1}};
      flg_vv_l2_q    <= {NUM_EVT{1'b0}};
      flg_sel_l2_q   <= {NUM_EVT{1'b0}};
      flg_lostv_l3_q <= {NUM_EVT{1'b0}};
      flg_map_q      <= {NUM_EVT{1'b0}};
      flg_gcnt_l1_q  <= {(NUM_GRP * GCNT_W) {1'b0}};
      flg_v_l2_q     <= 1'b0;
      flg_cnt_l2_q   <= {TCNT_W{1'b0}};
      flg_first_v_q  <= 1'b0;
      flg_lost_l3_q  <= {TCNT_W{1'b0}};
      flg_logged_q   <= 1'b0;
      flg_clr_l3_q   <= 1'b0;
      flg_lost_q     <= {LOST_W{1'b0}};
      flg_ovf_q      <= 1'b0;
    end else begin
      flg_gv_l1_q   <= flg_gv_s0;
      flg_v_l1_q    <= flg_v[NUM_EVT-1:0];
      flg_pick_l1_q <= flg_pick_s0;
      flg_above_l1_q <= flg_above_s0;
      flg_gptr_q    <= flg_gptr_d;
      if (flg_v_s1) begin
        flg_grp_mask_q <= flg_grp_above;
      end
      flg_vv_l2_q    <= flg_v_l1_q;
      flg_sel_l2_q   <= flg_sel_s1;
      flg_lostv_l3_q <= flg_v_l2_q ? flg_lostv_s2 : {NUM_EVT{1'b0}};
      flg_map_q      <= flg_map_d;
      flg_gcnt_l1_q  <= flg_gcnt_s0;
      flg_v_l2_q     <= flg_v_s1;
      flg_cnt_l2_q   <= flg_cnt_s1;
      flg_first_v_q  <= flg_first_v_d;
      flg_lost_l3_q  <= flg_v_l2_q ? flg_lost_s2 : {TCNT_W{1'b0}};
      flg_logged_q   <= flg_push;
      flg_clr_l3_q   <= clr_lost_i;
      flg_lost_q     <= flg_lost_d;
      flg_ovf_q      <= flg_ovf_d;
    end
  end

  assign head_valid_o = flg_head_valid;
  assign first_valid_o = flg_first_v_q;
  assign first_o = flg_first_q;
  assign count_o = {{(8 - FIFO_CNT_W) {1'b0}}, flg_fifo_count};
  assign lost_o = flg_lost_q;
  assign lost_map_o = flg_map_q;
  assign ovf_o = flg_ovf_q;
  assign logged_o = flg_logged_q;
  assign lost_evt_o = flg_lost_any;

endmodule

`default_nettype wire
