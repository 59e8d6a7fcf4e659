// hk_snap_age: age of the oldest transaction in flight of one manager node and direction, for
// the outstanding-transaction snapshot (snapshot page, "Captured state").
// Function: acc_valid_i/acc_tag_i (the remapper accepts a transaction; its reorder tag) and
// cpl_valid_i/cpl_tag_i (it completes: last R beat or B into the manager-port slice) update
// per tag {in flight, wraps, acceptance time A = time_i of the acceptance cycle}, wraps = time
// base wraps since acceptance, saturating at 2. A tree of 4-input maximum stages (LEVELS =
// max(1, ceil(log4(MAX_OUT))), one register each) picks the oldest by the key {in flight,
// wraps, ~A}; the last stage forms time_i - A modulo 2**32, 2**32-1 when wraps = 2 or wraps = 1
// with time_i >= A (saturation), 0 when nothing is in flight.
// Latency: age_o in cycle c+1 is the age in cycle c (time_i of cycle c) of the oldest of the
// transactions in flight after the events of cycle c-L (accepted by then, not completed by
// then), L = LEVELS + 1 (the tag registers and LEVELS tree stages): L = 2 for MAX_OUT <= 4,
// 3 for <= 16, 4 for <= 64. The age is exact when no event occurs in cycles c-L+1 to c.
// Handshakes: none; observation only. At most one acceptance and one completion per cycle; a
// tag is accepted only while free (the reorder unit's lowest free tag). time_i is the
// free-running time base (one count per cycle).
// Timing: a tree stage is two levels of a 35-bit compare and a 2:1 select (three compares per
// node); the last stage is one 33-bit subtraction.
// Parameters: MAX_OUT 1..64 (tags); TAG_W = max(1, clog2(MAX_OUT)).
`default_nettype none

module hk_snap_age #(
    parameter integer MAX_OUT = 4,  // tags: transactions in flight of the direction
    parameter integer TAG_W   = 2   // tag width: max(1, clog2(MAX_OUT)) (checked)
) (
    // Clock and reset
    input  wire             clk_i,        // fabric clock
    input  wire             rst_ni,       // asynchronous reset, active low
    // Time base
    input  wire [     31:0] time_i,       // fabric cycles, modulo 2**32
    // Transaction events of the node (reorder tags)
    input  wire             acc_valid_i,  // the remapper accepts a transaction
    input  wire [TAG_W-1:0] acc_tag_i,    // the tag it takes
    input  wire             cpl_valid_i,  // a transaction completes
    input  wire [TAG_W-1:0] cpl_tag_i,    // its tag
    // Age
    output wire [     31:0] age_o         // age of the oldest in flight (see Latency), or 0
);

  localparam integer TAG_W_EXP = (MAX_OUT > 1) ? $clog2(MAX_OUT) : 1;
  // Key of a candidate: {in flight, wraps[1:0], ~A[31:0]}; the larger key is the older one.
  localparam integer TIME_W = 32;
  localparam integer WRAP_W = 2;
  localparam integer CTL_W = 1 + WRAP_W;  // {in flight, wraps}
  localparam integer KEY_W = CTL_W + TIME_W;
  localparam integer KEY_VLD_BIT = KEY_W - 1;
  localparam integer KEY_WRAP_LSB = TIME_W;
  localparam [TIME_W-1:0] TIME_MAX = {TIME_W{1'b1}};
  localparam [WRAP_W-1:0] WRAP_SAT = 2'd2;

  // Nodes of tree level l (level 0: the tags), levels, and each level's offset in the
  // flattened stage registers.
  function integer lvl_nodes;
    input integer l;
    integer k;
    reg [31:0] n;
    begin
      n = MAX_OUT;
      for (k = 0; k < l; k = k + 1) begin
        n = (n + 32'd3) >> 2;
      end
      lvl_nodes = $signed(n);
    end
  endfunction

  function integer num_levels;
    input integer tags;
    reg [31:0] n;
    integer k;
    begin
      n = $unsigned(tags);
      n = (n + 32'd3) >> 2;
      k = 1;
      while (n > 32'd1) begin
        n = (n + 32'd3) >> 2;
        k = k + 1;
      end
      num_levels = k;
    end
  endfunction

  localparam integer LEVELS = num_levels(MAX_OUT);

  function integer lvl_off;
    input integer l;
    integer k;
    integer s;
    begin
      s = 0;
      for (k = 1; k < l; k = k + 1) begin
        s = s + lvl_nodes(k);
      end
      lvl_off = s;
    end
  endfunction

  localparam integer NODES = lvl_off(LEVELS + 1);
  localparam integer ROOT = lvl_off(LEVELS);

  // Parameter checks.
  generate
    if ((MAX_OUT < 1) || (MAX_OUT > 64)) begin : g_err_max_out
      initial begin
        $display("ERROR: hk_snap_age: MAX_OUT = %0d must be 1..64 (lag at most 4)", MAX_OUT);
        $finish;
      end
    end
    if (TAG_W != TAG_W_EXP) begin : g_err_tag_w
      initial begin
        $display("ERROR: hk_snap_age: TAG_W = %0d must be max(1, clog2(MAX_OUT)) = %0d", TAG_W,
                 TAG_W_EXP);
        $finish;
      end
    end
  endgenerate

  // Wrap count plus one wrap, saturating at WRAP_SAT.
  function [WRAP_W-1:0] wrap_inc;
    input [WRAP_W-1:0] wraps;
    input wrap;
    begin
      wrap_inc = (wrap && (wraps != WRAP_SAT)) ? (wraps + 2'd1) : wraps;
    end
  endfunction

  genvar gt;
  genvar gl;
  genvar gj;
  genvar gi;

  // The time base wraps to 0 at the next edge: every wrap count of a transaction accepted in
  // or before this cycle counts one more.
  wire                      agu_wrap_now = (time_i == TIME_MAX);

  // ---------------------------------------------------------------------------------------
  // Per tag: in flight and wraps (control), acceptance time (datapath, written at acceptance
  // with time_i of the acceptance cycle). A tag is never accepted and completed in one cycle
  // (it is accepted only while free). The node's events enable these registers directly, as
  // they do the reorder unit's tag registers, so that the lag stays within four cycles.
  // ---------------------------------------------------------------------------------------
  reg  [       MAX_OUT-1:0] agu_act_q;
  reg  [       MAX_OUT-1:0] agu_act_d;
  reg  [MAX_OUT*WRAP_W-1:0] agu_wrap_q;
  wire [MAX_OUT*WRAP_W-1:0] agu_wrap_d;
  reg  [MAX_OUT*TIME_W-1:0] agu_time_q;
  wire [       MAX_OUT-1:0] agu_acc_oh;
  wire [       MAX_OUT-1:0] agu_cpl_oh;
  wire [ MAX_OUT*KEY_W-1:0] agu_leaf_key;

  generate
    for (gt = 0; gt < MAX_OUT; gt = gt + 1) begin : g_tag
      localparam [TAG_W-1:0] TAG = gt;
      assign agu_acc_oh[gt] = acc_valid_i && (acc_tag_i == TAG);
      assign agu_cpl_oh[gt] = cpl_valid_i && (cpl_tag_i == TAG);
      assign agu_leaf_key[gt*KEY_W+:KEY_W] = {
        agu_act_q[gt], agu_wrap_q[gt*WRAP_W+:WRAP_W], ~agu_time_q[gt*TIME_W+:TIME_W]
      };
      // A newly accepted tag counts the wrap at the edge that ends its acceptance cycle.
      wire [WRAP_W-1:0] agu_wrap_up = wrap_inc(agu_wrap_q[gt*WRAP_W+:WRAP_W], agu_wrap_now);
      assign agu_wrap_d[gt*WRAP_W+:WRAP_W] = agu_acc_oh[gt] ? {1'b0, agu_wrap_now} : agu_wrap_up;
    end
  endgenerate

  always @(*) begin : p_act_next
    agu_act_d = (agu_act_q & ~agu_cpl_oh) | agu_acc_oh;
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_tag_ctrl_regs
    if (!rst_ni) begin
      agu_act_q  <= {MAX_OUT{1'b0}};
      agu_wrap_q <= {(MAX_OUT * WRAP_W) {1'b0}};
    end else begin
      agu_act_q  <= agu_act_d;
      agu_wrap_q <= agu_wrap_d;
    end
  end

  always @(posedge clk_i) begin : p_tag_time_regs
    integer t;
    for (t = 0; t < MAX_OUT; t = t + 1) begin
      if (agu_acc_oh[t]) begin
        agu_time_q[t*TIME_W+:TIME_W] <= time_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Maximum tree: node j of level l takes inputs 4j..4j+3 of level l-1 (absent inputs are
  // keys of 0, not in flight). The node's key register: {in flight, wraps} control (reset),
  // ~A datapath loaded while an input is in flight. A node's wraps count the wrap at the edge
  // that loads it, like the tags'.
  // ---------------------------------------------------------------------------------------
  reg  [ NODES*CTL_W-1:0] agu_node_ctl_q;
  wire [ NODES*CTL_W-1:0] agu_node_ctl_d;
  reg  [NODES*TIME_W-1:0] agu_node_na_q;
  wire [NODES*TIME_W-1:0] agu_node_na_d;
  wire [       NODES-1:0] agu_node_en;

  generate
    for (gl = 1; gl <= LEVELS; gl = gl + 1) begin : g_lvl
      localparam integer N_IN = lvl_nodes(gl - 1);
      localparam integer N_OUT = lvl_nodes(gl);
      localparam integer OFF_IN = lvl_off(gl - 1);
      localparam integer OFF_OUT = lvl_off(gl);
      for (gj = 0; gj < N_OUT; gj = gj + 1) begin : g_node
        wire [4*KEY_W-1:0] agu_in;
        wire [        3:0] agu_in_vld;
        wire [  KEY_W-1:0] agu_win;
        // Inputs.
        for (gi = 0; gi < 4; gi = gi + 1) begin : g_in
          localparam integer SRC = 4 * gj + gi;
          if (SRC >= N_IN) begin : g_absent
            assign agu_in[gi*KEY_W+:KEY_W] = {KEY_W{1'b0}};
          end else if (gl == 1) begin : g_tag_in
            assign agu_in[gi*KEY_W+:KEY_W] = agu_leaf_key[SRC*KEY_W+:KEY_W];
          end else begin : g_node_in
            assign agu_in[gi*KEY_W+:KEY_W] = {
              agu_node_ctl_q[(OFF_IN+SRC)*CTL_W+:CTL_W], agu_node_na_q[(OFF_IN+SRC)*TIME_W+:TIME_W]
            };
          end
          assign agu_in_vld[gi] = agu_in[gi*KEY_W+KEY_VLD_BIT];
        end
        // Two compare levels: inputs 0/1 and 2/3 in parallel, then the two winners; a tie goes
        // to the lower input (the lower pair), so the result is the lowest input of largest key.
        wire [KEY_W-1:0] agu_k0 = agu_in[0*KEY_W+:KEY_W];
        wire [KEY_W-1:0] agu_k1 = agu_in[1*KEY_W+:KEY_W];
        wire [KEY_W-1:0] agu_k2 = agu_in[2*KEY_W+:KEY_W];
        wire [KEY_W-1:0] agu_k3 = agu_in[3*KEY_W+:KEY_W];
        wire [KEY_W-1:0] agu_w01 = (agu_k0 >= agu_k1) ? agu_k0 : agu_k1;
        wire [KEY_W-1:0] agu_w23 = (agu_k2 >= agu_k3) ? agu_k2 : agu_k3;
        assign agu_win = (agu_w01 >= agu_w23) ? agu_w01 : agu_w23;

        assign agu_node_ctl_d[(OFF_OUT+gj)*CTL_W+:CTL_W] = {
          agu_win[KEY_VLD_BIT], wrap_inc(agu_win[KEY_WRAP_LSB+:WRAP_W], agu_wrap_now)
        };
        assign agu_node_na_d[(OFF_OUT+gj)*TIME_W+:TIME_W] = agu_win[0+:TIME_W];
        assign agu_node_en[OFF_OUT+gj] = |agu_in_vld;
      end
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin : p_node_ctrl_regs
    if (!rst_ni) begin
      agu_node_ctl_q <= {(NODES * CTL_W) {1'b0}};
    end else begin
      agu_node_ctl_q <= agu_node_ctl_d;
    end
  end

  always @(posedge clk_i) begin : p_node_data_regs
    integer n;
    for (n = 0; n < NODES; n = n + 1) begin
      if (agu_node_en[n]) begin
        agu_node_na_q[n*TIME_W+:TIME_W] <= agu_node_na_d[n*TIME_W+:TIME_W];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Age of the root's transaction in this cycle: time_i - A = time_i + ~A + 1, whose carry
  // says time_i >= A. With one wrap since acceptance that means 2**32 cycles or more.
  // ---------------------------------------------------------------------------------------
  wire              agu_root_vld = agu_node_ctl_q[ROOT*CTL_W+CTL_W-1];
  wire [WRAP_W-1:0] agu_root_wrap = agu_node_ctl_q[ROOT*CTL_W+:WRAP_W];
  wire [TIME_W-1:0] agu_root_na = agu_node_na_q[ROOT*TIME_W+:TIME_W];
  wire [  TIME_W:0] agu_diff = {1'b0, time_i} + {1'b0, agu_root_na} + {{TIME_W{1'b0}}, 1'b1};
  wire              agu_sat = agu_root_wrap[1] || (agu_root_wrap[0] && agu_diff[TIME_W]);
  reg               agu_age_vld_q;
  reg  [TIME_W-1:0] agu_age_q;

  always @(posedge clk_i or negedge rst_ni) begin : p_age_ctrl_reg
    if (!rst_ni) begin
      agu_age_vld_q <= 1'b0;
    end else begin
      agu_age_vld_q <= agu_root_vld;
    end
  end

  always @(posedge clk_i) begin : p_age_reg
    if (agu_root_vld) begin
      agu_age_q <= agu_sat ? TIME_MAX : agu_diff[TIME_W-1:0];
    end
  end

  assign age_o = agu_age_q & {TIME_W{agu_age_vld_q}};

endmodule

`default_nettype wire
