// hk_qos_regs_mgr: the QoS registers of one manager (register map, "QoS regulator
// registers"): QOS_CTRL, the rates, depths, limits, latency target, window, elevation clamps
// and override (RW, byte strobes honoured), QOS_STATUS (W1C start bits, RO state) and the RO
// state words, and the configuration bus of the manager's regulator.
// Function: a write updates its register at the end of the access cycle; the derived values of
// the configuration bus (bucket active = enable and rate not 0, effective limit and limit - 1,
// effective ELEV_MAX, window mask) are registered from the same next values, so the regulator
// uses them from the next cycle on, straight from flops.
// Latency: rdata_o is combinational from word_i (the caller registers it).
// Handshakes: sel_i is one access cycle decoded by hk_qos_regs; the start pulses of status_i
// set QOS_STATUS bits 0 and 1 (a set wins over a W1C clear in the same cycle). irq_o pulses for
// a start whose status bit is clear: software re-arms the interrupt by clearing the bit.
// Parameters: QOS_CFG_W and QOS_ST_W must equal HK_QOS_CFG_W and HK_QOS_ST_W.
`default_nettype none

module hk_qos_regs_mgr #(
    parameter integer QOS_CFG_W = 269,
    parameter integer QOS_ST_W  = 160
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Register access, decoded by hk_qos_regs
    sel_i,
    write_i,
    word_i,
    wdata_i,
    strb_i,
    rdata_o,
    mapped_o,
    // Regulator configuration and status
    cfg_o,
    status_i,
    irq_o
);

  `include "hk_qos.vh"

  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  input wire sel_i;  // access cycle to this manager's block
  input wire write_i;  // 1 = write
  input wire [4:0] word_i;  // word offset within the block
  input wire [31:0] wdata_i;  // write data
  input wire [3:0] strb_i;  // write byte strobes
  output wire [31:0] rdata_o;  // read data (0 unless a mapped read)
  output wire mapped_o;  // the offset is a register of the block
  output wire [QOS_CFG_W-1:0] cfg_o;  // configuration bus of the regulator
  input wire [QOS_ST_W-1:0] status_i;  // status bus of the regulator
  output wire irq_o;  // an elevation started while its status bit was clear (re-armed)

  // Parameter checks.
  generate
    if (QOS_CFG_W != HK_QOS_CFG_W) begin : g_err_cfg_w
      initial begin
        $display("ERROR: hk_qos_regs_mgr: QOS_CFG_W = %0d must be %0d", QOS_CFG_W, HK_QOS_CFG_W);
        $finish;
      end
    end
    if (QOS_ST_W != HK_QOS_ST_W) begin : g_err_st_w
      initial begin
        $display("ERROR: hk_qos_regs_mgr: QOS_ST_W = %0d must be %0d", QOS_ST_W, HK_QOS_ST_W);
        $finish;
      end
    end
  endgenerate

  // Read-write words, as 32-bit images with their field masks. Index = order below.
  localparam integer NRW = 14;
  localparam integer W_CTRL = 0;
  localparam integer W_LIMIT = 1;
  localparam integer W_RB_RATE = 2;
  localparam integer W_RB_DEPTH = 3;
  localparam integer W_RT_RATE = 4;
  localparam integer W_RT_DEPTH = 5;
  localparam integer W_WB_RATE = 6;
  localparam integer W_WB_DEPTH = 7;
  localparam integer W_WT_RATE = 8;
  localparam integer W_WT_DEPTH = 9;
  localparam integer W_TARGET = 10;
  localparam integer W_LAT_CFG = 11;
  localparam integer W_ELEV = 12;
  localparam integer W_OVR = 13;
  localparam [NRW*5-1:0] RW_OFS = {
    HK_QOS_OFS_OVR,
    HK_QOS_OFS_ELEV,
    HK_QOS_OFS_LAT_CFG,
    HK_QOS_OFS_LAT_TARGET,
    HK_QOS_OFS_WR_TXNS_DEPTH,
    HK_QOS_OFS_WR_TXNS_RATE,
    HK_QOS_OFS_WR_BYTES_DEPTH,
    HK_QOS_OFS_WR_BYTES_RATE,
    HK_QOS_OFS_RD_TXNS_DEPTH,
    HK_QOS_OFS_RD_TXNS_RATE,
    HK_QOS_OFS_RD_BYTES_DEPTH,
    HK_QOS_OFS_RD_BYTES_RATE,
    HK_QOS_OFS_OUT_LIMIT,
    HK_QOS_OFS_CTRL
  };
  localparam [NRW*32-1:0] RW_MASK = {
    32'h0000_00FF,  // QOS_OVR
    32'h0000_FFFF,  // QOS_ELEV
    32'h0000_071F,  // QOS_LAT_CFG
    32'hFFFF_FFFF,  // QOS_LAT_TARGET
    32'h0000_00FF,  // QOS_WR_TXNS_DEPTH
    32'h00FF_FFFF,  // QOS_WR_TXNS_RATE
    32'h000F_FFFF,  // QOS_WR_BYTES_DEPTH
    32'h00FF_FFFF,  // QOS_WR_BYTES_RATE
    32'h0000_00FF,  // QOS_RD_TXNS_DEPTH
    32'h00FF_FFFF,  // QOS_RD_TXNS_RATE
    32'h000F_FFFF,  // QOS_RD_BYTES_DEPTH
    32'h00FF_FFFF,  // QOS_RD_BYTES_RATE
    32'h00FF_00FF,  // QOS_OUT_LIMIT
    HK_QOS_CTRL_MASK  // QOS_CTRL
  };
  localparam [31:0] LAT_CFG_RESET = HK_QOS_WIN_LOG2_RESET;
  localparam [NRW*32-1:0] RW_RESET = {
    {((NRW - 1 - W_LAT_CFG) * 32) {1'b0}}, LAT_CFG_RESET, {(W_LAT_CFG * 32) {1'b0}}
  };
  // Configuration bus at reset: what the reset words give (limits act as 1, window 2^10).
  localparam [QOS_CFG_W-1:0] CFG_ONE = {{(QOS_CFG_W - 1) {1'b0}}, 1'b1};
  localparam [HK_QOS_WC_W-1:0] WIN_MASK_RESET = (1 << HK_QOS_WIN_LOG2_RESET) - 1;
  localparam [QOS_CFG_W-1:0] CFG_RESET = (CFG_ONE << (HK_QOS_CFG_RD_LSB + HK_QOS_D_OUT_LIM)) |
      (CFG_ONE << (HK_QOS_CFG_WR_LSB + HK_QOS_D_OUT_LIM)) |
      ({{(QOS_CFG_W - HK_QOS_WC_W) {1'b0}}, WIN_MASK_RESET} << HK_QOS_CFG_WIN_MASK);
  localparam [4:0] WIN_MIN = HK_QOS_WIN_LOG2_MIN[4:0];
  localparam [4:0] WIN_MAX = HK_QOS_WIN_LOG2_MAX[4:0];

  reg  [   NRW*32-1:0] rqm_word_d;
  reg  [   NRW*32-1:0] rqm_word_q;
  reg  [          1:0] rqm_start_d;  // QOS_STATUS RD_ELEV_START, WR_ELEV_START
  reg  [          1:0] rqm_start_q;
  reg  [QOS_CFG_W-1:0] rqm_cfg_d;  // configuration bus, with its derived values
  reg  [QOS_CFG_W-1:0] rqm_cfg_q;

  wire                 rqm_wr = sel_i && write_i;
  wire [         31:0] rqm_lane = {{8{strb_i[3]}}, {8{strb_i[2]}}, {8{strb_i[1]}}, {8{strb_i[0]}}};

  // Read-write words: byte lanes by strobe, unused bits kept 0.
  always @(*) begin : p_words_next
    integer k;
    reg [31:0] mask;
    rqm_word_d = rqm_word_q;
    for (k = 0; k < NRW; k = k + 1) begin
      mask = RW_MASK[k*32+:32] & rqm_lane;
      if (rqm_wr && (word_i == RW_OFS[k*5+:5])) begin
        rqm_word_d[k*32+:32] = (rqm_word_q[k*32+:32] & ~mask) | (wdata_i & mask);
      end
    end
  end

  // QOS_STATUS start bits: W1C with strobe lane 0; a set in the same cycle wins.
  always @(*) begin : p_start_next
    reg [1:0] clear;
    reg [1:0] set;
    clear = 2'b00;
    if (rqm_wr && (word_i == HK_QOS_OFS_STATUS) && strb_i[0]) begin
      clear = wdata_i[1:0];
    end
    set = {status_i[HK_QOS_ST_WR_START], status_i[HK_QOS_ST_RD_START]};
    rqm_start_d = (rqm_start_q & ~clear) | set;
  end

  // Interrupt: only the first start after software cleared the direction's status bit.
  assign irq_o = |({status_i[HK_QOS_ST_WR_START], status_i[HK_QOS_ST_RD_START]} & ~rqm_start_q);

  // Configuration bus from the next register values: one direction's fields.
  function automatic [HK_QOS_DIR_W-1:0] dir_cfg;
    input [4:0] ctrl;  // the direction's QOS_CTRL bits
    input [7:0] limit;
    input [HK_QOS_RATE_W-1:0] bytes_rate;
    input [HK_QOS_BYTES_DEPTH_W-1:0] bytes_depth;
    input [HK_QOS_RATE_W-1:0] txns_rate;
    input [HK_QOS_TXNS_DEPTH_W-1:0] txns_depth;
    input [15:0] target;
    input [3:0] elev_min;
    input [3:0] elev_max;
    input [3:0] ovr;
    reg [HK_QOS_DIR_W-1:0] d;
    reg [7:0] lim_eff;
    begin
      lim_eff = (limit == 8'd0) ? 8'd1 : limit;
      d = {HK_QOS_DIR_W{1'b0}};
      d[HK_QOS_D_BYTES_ACT] = ctrl[HK_QOS_CTRL_BYTES_EN] && (|bytes_rate);
      d[HK_QOS_D_BYTES_RATE+:HK_QOS_RATE_W] = bytes_rate;
      d[HK_QOS_D_BYTES_DEPTH+:HK_QOS_BYTES_DEPTH_W] = bytes_depth;
      d[HK_QOS_D_TXNS_ACT] = ctrl[HK_QOS_CTRL_TXNS_EN] && (|txns_rate);
      d[HK_QOS_D_TXNS_RATE+:HK_QOS_RATE_W] = txns_rate;
      d[HK_QOS_D_TXNS_DEPTH+:HK_QOS_TXNS_DEPTH_W] = txns_depth;
      d[HK_QOS_D_OUT_EN] = ctrl[HK_QOS_CTRL_OUT_EN];
      d[HK_QOS_D_OUT_LIM+:HK_QOS_OUT_W] = lim_eff;
      d[HK_QOS_D_OUT_LIM_M1+:HK_QOS_OUT_W] = lim_eff - 8'd1;
      d[HK_QOS_D_LAT_EN] = ctrl[HK_QOS_CTRL_LAT_EN];
      d[HK_QOS_D_TARGET+:HK_QOS_TARGET_W] = target;
      d[HK_QOS_D_ELEV_MIN+:HK_QOS_LEVEL_W] = elev_min;
      d[HK_QOS_D_ELEV_MAX+:HK_QOS_LEVEL_W] = (elev_max < elev_min) ? elev_min : elev_max;
      d[HK_QOS_D_OVR_EN] = ctrl[HK_QOS_CTRL_OVR_EN];
      d[HK_QOS_D_OVR+:HK_QOS_LEVEL_W] = ovr;
      dir_cfg = d;
    end
  endfunction

  // Window mask 2^k - 1 with k = WIN_LOG2 clamped to 4 .. 16: a thermometer decode.
  function automatic [HK_QOS_WC_W-1:0] win_mask;
    input [4:0] log2;
    reg [4:0] k;
    integer i;
    begin
      k = (log2 < WIN_MIN) ? WIN_MIN : ((log2 > WIN_MAX) ? WIN_MAX : log2);
      for (i = 0; i < HK_QOS_WC_W; i = i + 1) begin
        win_mask[i] = (i[4:0] < k);
      end
    end
  endfunction

  // Word base positions in the images.
  localparam integer B_CTRL = W_CTRL * 32;
  localparam integer B_LIMIT = W_LIMIT * 32;
  localparam integer B_TARGET = W_TARGET * 32;
  localparam integer B_LAT_CFG = W_LAT_CFG * 32;
  localparam integer B_ELEV = W_ELEV * 32;
  localparam integer B_OVR = W_OVR * 32;

  always @(*) begin : p_cfg_next
    rqm_cfg_d = {QOS_CFG_W{1'b0}};
    rqm_cfg_d[HK_QOS_CFG_RD_LSB+:HK_QOS_DIR_W] = dir_cfg(
      rqm_word_d[B_CTRL+:5],
      rqm_word_d[B_LIMIT+:8],
      rqm_word_d[W_RB_RATE*32+:HK_QOS_RATE_W],
      rqm_word_d[W_RB_DEPTH*32+:HK_QOS_BYTES_DEPTH_W],
      rqm_word_d[W_RT_RATE*32+:HK_QOS_RATE_W],
      rqm_word_d[W_RT_DEPTH*32+:HK_QOS_TXNS_DEPTH_W],
      rqm_word_d[B_TARGET+:16],
      rqm_word_d[B_ELEV+:4],
      rqm_word_d[B_ELEV+4+:4],
      rqm_word_d[B_OVR+:4]
    );
    rqm_cfg_d[HK_QOS_CFG_WR_LSB+:HK_QOS_DIR_W] = dir_cfg(
      rqm_word_d[B_CTRL+HK_QOS_CTRL_WR_LSB+:5],
      rqm_word_d[B_LIMIT+16+:8],
      rqm_word_d[W_WB_RATE*32+:HK_QOS_RATE_W],
      rqm_word_d[W_WB_DEPTH*32+:HK_QOS_BYTES_DEPTH_W],
      rqm_word_d[W_WT_RATE*32+:HK_QOS_RATE_W],
      rqm_word_d[W_WT_DEPTH*32+:HK_QOS_TXNS_DEPTH_W],
      rqm_word_d[B_TARGET+16+:16],
      rqm_word_d[B_ELEV+8+:4],
      rqm_word_d[B_ELEV+12+:4],
      rqm_word_d[B_OVR+4+:4]
    );
    rqm_cfg_d[HK_QOS_CFG_WIN_MASK+:HK_QOS_WC_W] = win_mask(rqm_word_d[B_LAT_CFG+:5]);
    rqm_cfg_d[HK_QOS_CFG_SHIFT+:HK_QOS_SHIFT_W] = rqm_word_d[B_LAT_CFG+8+:HK_QOS_SHIFT_W];
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rqm_word_q  <= RW_RESET;
      rqm_start_q <= 2'b00;
      rqm_cfg_q   <= CFG_RESET;
    end else begin
      rqm_word_q  <= rqm_word_d;
      rqm_start_q <= rqm_start_d;
      rqm_cfg_q   <= rqm_cfg_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read multiplexer.
  function automatic [31:0] sext_level;
    input [HK_QOS_BYTES_LVL_W-1:0] v;
    begin
      sext_level = {{(32 - HK_QOS_BYTES_LVL_W) {v[HK_QOS_BYTES_LVL_W-1]}}, v};
    end
  endfunction

  // A 34-bit signed average saturated to 32 bits.
  function automatic [31:0] sat_avg;
    input [HK_QOS_AVG_W-1:0] v;
    begin
      if (v[HK_QOS_AVG_W-1:31] == {(HK_QOS_AVG_W - 31) {1'b0}}) begin
        sat_avg = v[31:0];
      end else if (v[HK_QOS_AVG_W-1:31] == {(HK_QOS_AVG_W - 31) {1'b1}}) begin
        sat_avg = v[31:0];
      end else begin
        sat_avg = v[HK_QOS_AVG_W-1] ? 32'h8000_0000 : 32'h7FFF_FFFF;
      end
    end
  endfunction

  reg [31:0] rqm_rdata;
  reg        rqm_mapped;
  reg [31:0] rqm_rw_rdata;  // the read-write word at word_i
  reg        rqm_rw_hit;  // word_i is a read-write word

  always @(*) begin : p_read_rw
    integer k;
    rqm_rw_rdata = 32'd0;
    rqm_rw_hit   = 1'b0;
    for (k = 0; k < NRW; k = k + 1) begin
      if (word_i == RW_OFS[k*5+:5]) begin
        rqm_rw_hit   = 1'b1;
        rqm_rw_rdata = rqm_rw_rdata | rqm_word_q[k*32+:32];
      end
    end
  end

  always @(*) begin : p_read
    reg [31:0] sts;
    sts = 32'd0;
    sts[HK_QOS_STS_RD_START] = rqm_start_q[0];
    sts[HK_QOS_STS_WR_START] = rqm_start_q[1];
    sts[HK_QOS_STS_RD_ELEV] = status_i[HK_QOS_ST_RD_ELEV];
    sts[HK_QOS_STS_WR_ELEV] = status_i[HK_QOS_ST_WR_ELEV];
    sts[HK_QOS_STS_RD_LEVEL+:4] = status_i[HK_QOS_ST_RD_LEVEL+:HK_QOS_LEVEL_W];
    sts[HK_QOS_STS_WR_LEVEL+:4] = status_i[HK_QOS_ST_WR_LEVEL+:HK_QOS_LEVEL_W];
    sts[HK_QOS_STS_RD_BYTES_RATE0] = rqm_word_q[B_CTRL+HK_QOS_CTRL_BYTES_EN] &&
        (rqm_word_q[W_RB_RATE*32+:32] == 32'd0);
    sts[HK_QOS_STS_RD_TXNS_RATE0] = rqm_word_q[B_CTRL+HK_QOS_CTRL_TXNS_EN] &&
        (rqm_word_q[W_RT_RATE*32+:32] == 32'd0);
    sts[HK_QOS_STS_RD_OUT_LIMIT0] = rqm_word_q[B_CTRL+HK_QOS_CTRL_OUT_EN] &&
        (rqm_word_q[B_LIMIT+:8] == 8'd0);
    sts[HK_QOS_STS_WR_BYTES_RATE0] = rqm_word_q[B_CTRL+HK_QOS_CTRL_WR_LSB+HK_QOS_CTRL_BYTES_EN] &&
        (rqm_word_q[W_WB_RATE*32+:32] == 32'd0);
    sts[HK_QOS_STS_WR_TXNS_RATE0] = rqm_word_q[B_CTRL+HK_QOS_CTRL_WR_LSB+HK_QOS_CTRL_TXNS_EN] &&
        (rqm_word_q[W_WT_RATE*32+:32] == 32'd0);
    sts[HK_QOS_STS_WR_OUT_LIMIT0] = rqm_word_q[B_CTRL+HK_QOS_CTRL_WR_LSB+HK_QOS_CTRL_OUT_EN] &&
        (rqm_word_q[B_LIMIT+16+:8] == 8'd0);

    rqm_rdata = 32'd0;
    rqm_mapped = 1'b1;
    case (word_i)
      HK_QOS_OFS_STATUS: rqm_rdata = sts;
      HK_QOS_OFS_OUT_COUNT: begin
        rqm_rdata[7:0]   = status_i[HK_QOS_ST_RD_COUNT+:HK_QOS_OUT_W];
        rqm_rdata[23:16] = status_i[HK_QOS_ST_WR_COUNT+:HK_QOS_OUT_W];
      end
      HK_QOS_OFS_RD_BYTES_LEVEL:
      rqm_rdata = sext_level(status_i[HK_QOS_ST_RD_BYTES_LVL+:HK_QOS_BYTES_LVL_W]);
      HK_QOS_OFS_RD_TXNS_LEVEL:
      rqm_rdata = sext_level(
        {
          {(HK_QOS_BYTES_LVL_W - HK_QOS_TXNS_LVL_W) {
          status_i[HK_QOS_ST_RD_TXNS_LVL+HK_QOS_TXNS_LVL_W-1]
        }},
          status_i[HK_QOS_ST_RD_TXNS_LVL+:HK_QOS_TXNS_LVL_W]
        }
      );
      HK_QOS_OFS_WR_BYTES_LEVEL:
      rqm_rdata = sext_level(status_i[HK_QOS_ST_WR_BYTES_LVL+:HK_QOS_BYTES_LVL_W]);
      HK_QOS_OFS_WR_TXNS_LEVEL:
      rqm_rdata = sext_level(
        {
          {(HK_QOS_BYTES_LVL_W - HK_QOS_TXNS_LVL_W) {
          status_i[HK_QOS_ST_WR_TXNS_LVL+HK_QOS_TXNS_LVL_W-1]
        }},
          status_i[HK_QOS_ST_WR_TXNS_LVL+:HK_QOS_TXNS_LVL_W]
        }
      );
      HK_QOS_OFS_RD_LAT_AVG: rqm_rdata = sat_avg(status_i[HK_QOS_ST_RD_AVG+:HK_QOS_AVG_W]);
      HK_QOS_OFS_WR_LAT_AVG: rqm_rdata = sat_avg(status_i[HK_QOS_ST_WR_AVG+:HK_QOS_AVG_W]);
      default: begin
        rqm_mapped = rqm_rw_hit;
        rqm_rdata  = rqm_rw_rdata;
      end
    endcase
  end

  assign rdata_o  = (sel_i && !write_i && rqm_mapped) ? rqm_rdata : 32'd0;
  assign mapped_o = rqm_mapped;
  assign cfg_o    = rqm_cfg_q;

endmodule

`default_nettype wire
