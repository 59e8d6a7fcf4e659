// Hickory-AXI: QoS regulator widths, configuration and status bus fields, register offsets
// (QoS regulator page; register map, "QoS regulator registers"). Included inside a module body;
// needs no parameter of the including module.
//
// Field widths fixed by the register map.
localparam integer HK_QOS_RATE_W = 24;  // tokens per cycle, unsigned fixed point 8.16
localparam integer HK_QOS_FRAC_W = 16;  // fraction bits of a rate
localparam integer HK_QOS_RATE_INT_W = HK_QOS_RATE_W - HK_QOS_FRAC_W;
localparam integer HK_QOS_INC_W = HK_QOS_RATE_INT_W + 1;  // integer refill, RATE_INT + carry
localparam integer HK_QOS_BYTES_DEPTH_W = 20;  // byte bucket depth
localparam integer HK_QOS_TXNS_DEPTH_W = 8;  // transaction bucket depth
localparam integer HK_QOS_BYTES_LVL_W = HK_QOS_BYTES_DEPTH_W + 2;  // signed byte level
localparam integer HK_QOS_TXNS_LVL_W = HK_QOS_TXNS_DEPTH_W + 2;  // signed transaction level
localparam integer HK_QOS_OUT_W = 8;  // outstanding count and limit
localparam integer HK_QOS_TARGET_W = 16;  // latency target in cycles
localparam integer HK_QOS_LEVEL_W = 4;  // elevation level, an AxQOS value
localparam integer HK_QOS_OCC_W = 24;  // occupancy sum of one window
localparam integer HK_QOS_TSUM_W = 32;  // target sum of one window
localparam integer HK_QOS_AVG_W = 34;  // signed window difference and moving average
localparam integer HK_QOS_WC_W = 16;  // window counter
localparam integer HK_QOS_WIN_LOG2_W = 5;  // QOS_LAT_CFG.WIN_LOG2
localparam integer HK_QOS_WIN_LOG2_MIN = 4;
localparam integer HK_QOS_WIN_LOG2_MAX = 16;
localparam integer HK_QOS_WIN_LOG2_RESET = 10;
localparam integer HK_QOS_SHIFT_W = 3;  // QOS_LAT_CFG.AVG_SHIFT
// Largest byte cost of a request, 256 << 7 = 2^15: a level at or above it covers any request.
localparam integer HK_QOS_COST_MAX_LOG2 = 15;
// Elevation hysteresis: consecutive met windows before the level steps down (or the elevation
// is released), the counter's width, and the largest level step of one missed window.
localparam integer HK_QOS_RELEASE_WINDOWS = 4;
localparam integer HK_QOS_MET_W = 3;
localparam integer HK_QOS_STEP_MAX = 4;

// Configuration bus of one manager, least significant field first: the read direction's
// fields, then the write direction's (same layout at HK_QOS_CFG_WR_LSB), then the shared ones.
// Offsets within one direction:
localparam integer HK_QOS_D_BYTES_ACT = 0;  // byte bucket enabled and rate not 0
localparam integer HK_QOS_D_BYTES_RATE = HK_QOS_D_BYTES_ACT + 1;
localparam integer HK_QOS_D_BYTES_DEPTH = HK_QOS_D_BYTES_RATE + HK_QOS_RATE_W;
localparam integer HK_QOS_D_TXNS_ACT = HK_QOS_D_BYTES_DEPTH + HK_QOS_BYTES_DEPTH_W;
localparam integer HK_QOS_D_TXNS_RATE = HK_QOS_D_TXNS_ACT + 1;
localparam integer HK_QOS_D_TXNS_DEPTH = HK_QOS_D_TXNS_RATE + HK_QOS_RATE_W;
localparam integer HK_QOS_D_OUT_EN = HK_QOS_D_TXNS_DEPTH + HK_QOS_TXNS_DEPTH_W;
localparam integer HK_QOS_D_OUT_LIM = HK_QOS_D_OUT_EN + 1;  // effective limit, at least 1
localparam integer HK_QOS_D_OUT_LIM_M1 = HK_QOS_D_OUT_LIM + HK_QOS_OUT_W;  // effective - 1
localparam integer HK_QOS_D_LAT_EN = HK_QOS_D_OUT_LIM_M1 + HK_QOS_OUT_W;
localparam integer HK_QOS_D_TARGET = HK_QOS_D_LAT_EN + 1;
localparam integer HK_QOS_D_ELEV_MIN = HK_QOS_D_TARGET + HK_QOS_TARGET_W;
localparam integer HK_QOS_D_ELEV_MAX = HK_QOS_D_ELEV_MIN + HK_QOS_LEVEL_W;  // effective max
localparam integer HK_QOS_D_OVR_EN = HK_QOS_D_ELEV_MAX + HK_QOS_LEVEL_W;
localparam integer HK_QOS_D_OVR = HK_QOS_D_OVR_EN + 1;
localparam integer HK_QOS_DIR_W = HK_QOS_D_OVR + HK_QOS_LEVEL_W;
localparam integer HK_QOS_CFG_RD_LSB = 0;
localparam integer HK_QOS_CFG_WR_LSB = HK_QOS_DIR_W;
localparam integer HK_QOS_CFG_WIN_MASK = 2 * HK_QOS_DIR_W;  // 2^WIN_LOG2 - 1, clamped
localparam integer HK_QOS_CFG_SHIFT = HK_QOS_CFG_WIN_MASK + HK_QOS_WC_W;
localparam integer HK_QOS_CFG_W = HK_QOS_CFG_SHIFT + HK_QOS_SHIFT_W;

// Status bus of one manager, least significant field first.
localparam integer HK_QOS_ST_RD_COUNT = 0;
localparam integer HK_QOS_ST_WR_COUNT = HK_QOS_ST_RD_COUNT + HK_QOS_OUT_W;
localparam integer HK_QOS_ST_RD_BYTES_LVL = HK_QOS_ST_WR_COUNT + HK_QOS_OUT_W;
localparam integer HK_QOS_ST_RD_TXNS_LVL = HK_QOS_ST_RD_BYTES_LVL + HK_QOS_BYTES_LVL_W;
localparam integer HK_QOS_ST_WR_BYTES_LVL = HK_QOS_ST_RD_TXNS_LVL + HK_QOS_TXNS_LVL_W;
localparam integer HK_QOS_ST_WR_TXNS_LVL = HK_QOS_ST_WR_BYTES_LVL + HK_QOS_BYTES_LVL_W;
localparam integer HK_QOS_ST_RD_ELEV = HK_QOS_ST_WR_TXNS_LVL + HK_QOS_TXNS_LVL_W;
localparam integer HK_QOS_ST_WR_ELEV = HK_QOS_ST_RD_ELEV + 1;
localparam integer HK_QOS_ST_RD_LEVEL = HK_QOS_ST_WR_ELEV + 1;
localparam integer HK_QOS_ST_WR_LEVEL = HK_QOS_ST_RD_LEVEL + HK_QOS_LEVEL_W;
localparam integer HK_QOS_ST_RD_START = HK_QOS_ST_WR_LEVEL + HK_QOS_LEVEL_W;  // one-cycle pulse
localparam integer HK_QOS_ST_WR_START = HK_QOS_ST_RD_START + 1;  // one-cycle pulse
localparam integer HK_QOS_ST_RD_AVG = HK_QOS_ST_WR_START + 1;
localparam integer HK_QOS_ST_WR_AVG = HK_QOS_ST_RD_AVG + HK_QOS_AVG_W;
localparam integer HK_QOS_ST_W = HK_QOS_ST_WR_AVG + HK_QOS_AVG_W;

// Register bus range of the QoS block and the layout of one manager's 0x80-byte block.
localparam [5:0] HK_QOS_RB_PAGE = 6'b000010;  // rb_addr[15:10]: 0x0800 - 0x0BFF
localparam integer HK_QOS_RB_MGR_LSB = 7;  // rb_addr[9:7]: manager index
localparam integer HK_QOS_RB_WORD_LSB = 2;  // rb_addr[6:2]: word offset in the block
// Word offsets (byte offset / 4) within a manager's block.
localparam [4:0] HK_QOS_OFS_CTRL = 5'h00;
localparam [4:0] HK_QOS_OFS_STATUS = 5'h01;
localparam [4:0] HK_QOS_OFS_OUT_LIMIT = 5'h02;
localparam [4:0] HK_QOS_OFS_OUT_COUNT = 5'h03;
localparam [4:0] HK_QOS_OFS_RD_BYTES_RATE = 5'h04;
localparam [4:0] HK_QOS_OFS_RD_BYTES_DEPTH = 5'h05;
localparam [4:0] HK_QOS_OFS_RD_TXNS_RATE = 5'h06;
localparam [4:0] HK_QOS_OFS_RD_TXNS_DEPTH = 5'h07;
localparam [4:0] HK_QOS_OFS_WR_BYTES_RATE = 5'h08;
localparam [4:0] HK_QOS_OFS_WR_BYTES_DEPTH = 5'h09;
localparam [4:0] HK_QOS_OFS_WR_TXNS_RATE = 5'h0A;
localparam [4:0] HK_QOS_OFS_WR_TXNS_DEPTH = 5'h0B;
localparam [4:0] HK_QOS_OFS_LAT_TARGET = 5'h0C;
localparam [4:0] HK_QOS_OFS_LAT_CFG = 5'h0D;
localparam [4:0] HK_QOS_OFS_ELEV = 5'h0E;
localparam [4:0] HK_QOS_OFS_OVR = 5'h0F;
localparam [4:0] HK_QOS_OFS_RD_BYTES_LEVEL = 5'h10;
localparam [4:0] HK_QOS_OFS_RD_TXNS_LEVEL = 5'h11;
localparam [4:0] HK_QOS_OFS_WR_BYTES_LEVEL = 5'h12;
localparam [4:0] HK_QOS_OFS_WR_TXNS_LEVEL = 5'h13;
localparam [4:0] HK_QOS_OFS_RD_LAT_AVG = 5'h14;
localparam [4:0] HK_QOS_OFS_WR_LAT_AVG = 5'h15;

// QOS_CTRL bits: read direction in [4:0], write direction in [12:8].
localparam integer HK_QOS_CTRL_WR_LSB = 8;
localparam integer HK_QOS_CTRL_BYTES_EN = 0;
localparam integer HK_QOS_CTRL_TXNS_EN = 1;
localparam integer HK_QOS_CTRL_OUT_EN = 2;
localparam integer HK_QOS_CTRL_LAT_EN = 3;
localparam integer HK_QOS_CTRL_OVR_EN = 4;
localparam [31:0] HK_QOS_CTRL_MASK = 32'h0000_1F1F;

// QOS_STATUS bits.
localparam integer HK_QOS_STS_RD_START = 0;  // W1C
localparam integer HK_QOS_STS_WR_START = 1;  // W1C
localparam integer HK_QOS_STS_RD_ELEV = 4;
localparam integer HK_QOS_STS_WR_ELEV = 5;
localparam integer HK_QOS_STS_RD_LEVEL = 8;
localparam integer HK_QOS_STS_WR_LEVEL = 12;
localparam integer HK_QOS_STS_RD_BYTES_RATE0 = 16;
localparam integer HK_QOS_STS_RD_TXNS_RATE0 = 17;
localparam integer HK_QOS_STS_RD_OUT_LIMIT0 = 18;
localparam integer HK_QOS_STS_WR_BYTES_RATE0 = 20;
localparam integer HK_QOS_STS_WR_TXNS_RATE0 = 21;
localparam integer HK_QOS_STS_WR_OUT_LIMIT0 = 22;

// AWATOP[5] = 1: AtomicLoad, AtomicSwap, AtomicCompare, whose R beats end with an RLAST.
localparam integer HK_QOS_ATOP_RDATA_BIT = 5;
