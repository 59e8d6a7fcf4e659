// hk_qos_lat: latency monitor and AxQOS elevation of one direction of a QoS regulator (QoS
// regulator page, "Latency, moving average and AxQOS elevation").
// Function: per window, S = sum of the outstanding count over its cycles and T = TARGET added
// once per completion (Little's law: S is the sum of the latencies); at the window's end
// AVG <= AVG + (((S - T) - AVG) >>> AVG_SHIFT); AVG > 0 is a miss. A miss raises the level by a
// step proportional to the miss, ceil(4 x AVG / T) capped at 4 (T of the last window), from
// ELEV_MIN - 1 when the elevation starts, up to the effective ELEV_MAX; HK_QOS_RELEASE_WINDOWS
// consecutive met windows lower the level by one, or release the elevation at ELEV_MIN.
// Latency: the window ends in cycle e (win_end_i); S and T are registered at the end of e, S - T
// at the end of e + 1, X at e + 2, AVG at e + 3, the elevation state at e + 4; elev_o, level_o
// and the start_o pulse change in cycle e + 5. A completion counts in T one cycle after its
// handshake (cpl_i is registered first).
// Handshakes: none. en_i = 0 holds the sums, AVG and the elevation at 0.
`default_nettype none

module hk_qos_lat (
    // Clock and reset
    clk_i,
    rst_ni,
    // Configuration
    en_i,
    target_i,
    elev_min_i,
    elev_max_i,
    shift_i,
    // Window and observations
    win_end_i,
    count_i,
    cpl_i,
    // Elevation and status
    elev_o,
    level_o,
    start_o,
    avg_o
);

  `include "hk_qos.vh"

  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  input wire en_i;  // LAT_EN of this direction
  input wire [HK_QOS_TARGET_W-1:0] target_i;  // latency target in cycles
  input wire [HK_QOS_LEVEL_W-1:0] elev_min_i;  // ELEV_MIN
  input wire [HK_QOS_LEVEL_W-1:0] elev_max_i;  // effective ELEV_MAX (>= ELEV_MIN)
  input wire [HK_QOS_SHIFT_W-1:0] shift_i;  // AVG_SHIFT
  input wire win_end_i;  // last cycle of a window
  input wire [HK_QOS_OUT_W-1:0] count_i;  // outstanding count register of the direction
  input wire cpl_i;  // a completion handshake in this cycle
  output wire elev_o;  // elevation state ELEV
  output wire [HK_QOS_LEVEL_W-1:0] level_o;  // elevation level
  output wire start_o;  // one-cycle pulse: the elevation started (first elevated cycle)
  output wire [HK_QOS_AVG_W-1:0] avg_o;  // moving average, signed

  localparam [HK_QOS_LEVEL_W-1:0] LEVEL_ONE = {{(HK_QOS_LEVEL_W - 1) {1'b0}}, 1'b1};

  // Control state.
  reg                       lat_cpl_q;  // completion of the previous cycle
  reg  [  HK_QOS_OCC_W-1:0] lat_occ_d;
  reg  [  HK_QOS_OCC_W-1:0] lat_occ_q;
  reg  [ HK_QOS_TSUM_W-1:0] lat_tsum_d;
  reg  [ HK_QOS_TSUM_W-1:0] lat_tsum_q;
  reg  [               3:0] lat_vld_d;  // pipeline step valid: [0] snapshot, [1] difference,
  reg  [               3:0] lat_vld_q;  // [2] X, [3] average
  reg  [  HK_QOS_AVG_W-1:0] lat_avg_d;
  reg  [  HK_QOS_AVG_W-1:0] lat_avg_q;
  reg                       lat_elev_d;
  reg                       lat_elev_q;
  reg  [HK_QOS_LEVEL_W-1:0] lat_level_d;
  reg  [HK_QOS_LEVEL_W-1:0] lat_level_q;
  reg                       lat_start_d;
  reg                       lat_start_q;
  reg  [  HK_QOS_MET_W-1:0] lat_met_d;  // consecutive met windows while elevated
  reg  [  HK_QOS_MET_W-1:0] lat_met_q;
  // Datapath registers of the window pipeline (loaded when their step runs).
  reg  [  HK_QOS_OCC_W-1:0] lat_snap_occ_s1;
  reg  [ HK_QOS_TSUM_W-1:0] lat_snap_tsum_s1;
  reg  [  HK_QOS_AVG_W-1:0] lat_diff_s2;
  reg  [  HK_QOS_AVG_W-1:0] lat_x_s3;
  reg  [  HK_QOS_AVG_W-1:0] lat_t3_s2;  // 3 x T of the window, for the step thresholds

  wire [  HK_QOS_OCC_W-1:0] lat_occ_sum;
  wire [ HK_QOS_TSUM_W-1:0] lat_tsum_sum;
  wire [  HK_QOS_AVG_W-1:0] lat_x_shifted;
  wire                      lat_miss;
  wire [  HK_QOS_AVG_W+1:0] lat_avg_x4;  // 4 x AVG (AVG > 0 where it is used)
  wire [  HK_QOS_AVG_W+1:0] lat_t1;  // T, 2 x T and 3 x T of the window, widened
  wire [  HK_QOS_AVG_W+1:0] lat_t2;
  wire [  HK_QOS_AVG_W+1:0] lat_t3;
  wire [               2:0] lat_step;  // level step of a missed window, 1 .. 4
  wire [  HK_QOS_LEVEL_W:0] lat_level_up;  // level plus step, before the clamp
  wire [  HK_QOS_LEVEL_W:0] lat_level_first;  // ELEV_MIN + step - 1, before the clamp
  wire                      lat_met_last;  // this met window completes the run

  // Sums of the current cycle: this cycle's count and the previous cycle's completion.
  assign lat_occ_sum = lat_occ_q + {{(HK_QOS_OCC_W - HK_QOS_OUT_W) {1'b0}}, count_i};
  assign lat_tsum_sum = lat_tsum_q +
      (lat_cpl_q ? {{(HK_QOS_TSUM_W - HK_QOS_TARGET_W) {1'b0}}, target_i} : {HK_QOS_TSUM_W{1'b0}});

  always @(*) begin : p_sums_next
    if (!en_i || win_end_i) begin
      lat_occ_d  = {HK_QOS_OCC_W{1'b0}};
      lat_tsum_d = {HK_QOS_TSUM_W{1'b0}};
    end else begin
      lat_occ_d  = lat_occ_sum;
      lat_tsum_d = lat_tsum_sum;
    end
  end

  always @(*) begin : p_valid_next
    lat_vld_d = en_i ? {lat_vld_q[2:0], win_end_i} : 4'd0;
  end

  // Moving average: AVG + (X >>> shift), X = (S - T) - AVG.
  assign lat_x_shifted = $unsigned($signed(lat_x_s3) >>> shift_i);

  always @(*) begin : p_avg_next
    lat_avg_d = lat_avg_q;
    if (!en_i) begin
      lat_avg_d = {HK_QOS_AVG_W{1'b0}};
    end else if (lat_vld_q[2]) begin
      lat_avg_d = lat_avg_q + lat_x_shifted;
    end
  end

  // Elevation state, once per window from the new average.
  assign lat_miss = !lat_avg_q[HK_QOS_AVG_W-1] && (|lat_avg_q);

  // Step proportional to the miss: 1 + [4 AVG > T] + [4 AVG > 2 T] + [4 AVG > 3 T], with T the
  // window's target sum; compares only (no divide). With T = 0 any miss takes the largest step.
  assign lat_avg_x4 = {lat_avg_q, 2'b00};
  assign lat_t1 = {{(HK_QOS_AVG_W + 2 - HK_QOS_TSUM_W) {1'b0}}, lat_snap_tsum_s1};
  assign lat_t2 = {lat_t1[HK_QOS_AVG_W:0], 1'b0};
  assign lat_t3 = {2'b00, lat_t3_s2};
  assign lat_step = 3'd1 + {2'b00, (lat_avg_x4 > lat_t1)} + {2'b00, (lat_avg_x4 > lat_t2)} +
      {2'b00, (lat_avg_x4 > lat_t3)};
  assign lat_level_up = {1'b0, lat_level_q} + {2'b00, lat_step};
  assign lat_level_first = {1'b0, elev_min_i} + {2'b00, lat_step} - 5'd1;
  assign lat_met_last = (lat_met_q == HK_QOS_RELEASE_WINDOWS[HK_QOS_MET_W-1:0] - 3'd1);

  always @(*) begin : p_elev_next
    lat_elev_d  = lat_elev_q;
    lat_level_d = lat_level_q;
    lat_met_d   = lat_met_q;
    lat_start_d = 1'b0;
    if (!en_i) begin
      lat_elev_d  = 1'b0;
      lat_level_d = {HK_QOS_LEVEL_W{1'b0}};
      lat_met_d   = {HK_QOS_MET_W{1'b0}};
    end else if (lat_vld_q[3]) begin
      lat_met_d = {HK_QOS_MET_W{1'b0}};
      if (lat_miss && !lat_elev_q) begin
        lat_elev_d = 1'b1;
        lat_level_d = (lat_level_first > {1'b0, elev_max_i}) ? elev_max_i :
            lat_level_first[HK_QOS_LEVEL_W-1:0];
        lat_start_d = 1'b1;
      end else if (lat_miss) begin
        lat_level_d = (lat_level_up > {1'b0, elev_max_i}) ? elev_max_i :
            lat_level_up[HK_QOS_LEVEL_W-1:0];
      end else if (lat_elev_q && !lat_met_last) begin
        lat_met_d = lat_met_q + 3'd1;
      end else if (lat_elev_q && (lat_level_q > elev_min_i)) begin
        lat_level_d = lat_level_q - LEVEL_ONE;
      end else if (lat_elev_q) begin
        lat_elev_d  = 1'b0;
        lat_level_d = {HK_QOS_LEVEL_W{1'b0}};
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_cpl_q   <= 1'b0;
      lat_occ_q   <= {HK_QOS_OCC_W{1'b0}};
      lat_tsum_q  <= {HK_QOS_TSUM_W{1'b0}};
      lat_vld_q   <= 4'd0;
      lat_avg_q   <= {HK_QOS_AVG_W{1'b0}};
      lat_elev_q  <= 1'b0;
      lat_level_q <= {HK_QOS_LEVEL_W{1'b0}};
      lat_start_q <= 1'b0;
      lat_met_q   <= {HK_QOS_MET_W{1'b0}};
    end else begin
      lat_cpl_q   <= cpl_i && en_i;
      lat_occ_q   <= lat_occ_d;
      lat_tsum_q  <= lat_tsum_d;
      lat_vld_q   <= lat_vld_d;
      lat_avg_q   <= lat_avg_d;
      lat_elev_q  <= lat_elev_d;
      lat_level_q <= lat_level_d;
      lat_start_q <= lat_start_d;
      lat_met_q   <= lat_met_d;
    end
  end

  // Window pipeline datapath: snapshot, difference, X.
  always @(posedge clk_i) begin
    if (en_i && win_end_i) begin
      lat_snap_occ_s1  <= lat_occ_sum;
      lat_snap_tsum_s1 <= lat_tsum_sum;
    end
  end

  always @(posedge clk_i) begin
    if (lat_vld_q[0]) begin
      lat_diff_s2 <= {{(HK_QOS_AVG_W - HK_QOS_OCC_W) {1'b0}}, lat_snap_occ_s1} -
          {{(HK_QOS_AVG_W - HK_QOS_TSUM_W) {1'b0}}, lat_snap_tsum_s1};
    end
  end

  always @(posedge clk_i) begin
    if (lat_vld_q[1]) begin
      lat_x_s3 <= lat_diff_s2 - lat_avg_q;
    end
  end

  // 3 x T for the step thresholds, next to the difference step.
  always @(posedge clk_i) begin
    if (lat_vld_q[0]) begin
      lat_t3_s2 <= {{(HK_QOS_AVG_W - HK_QOS_TSUM_W) {1'b0}}, lat_snap_tsum_s1} +
          {{(HK_QOS_AVG_W - HK_QOS_TSUM_W - 1) {1'b0}}, lat_snap_tsum_s1, 1'b0};
    end
  end

  assign elev_o  = lat_elev_q;
  assign level_o = lat_level_q;
  assign start_o = lat_start_q;
  assign avg_o   = lat_avg_q;

endmodule

`default_nettype wire
