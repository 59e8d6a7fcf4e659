// Hickory-AXI: performance monitor and latency unit definitions (doc/units/perf.rst; register
// map: doc/registers.rst, "Performance monitor registers"). Included inside a module body.
//
// Widths.
localparam integer HK_PERF_CNT_W = 32;  // event counters
localparam integer HK_PERF_SUM_W = 48;  // latency sum
localparam integer HK_PERF_LAT_W = 16;  // latency in cycles, saturating
localparam integer HK_PERF_TIME_W = 32;  // shared time base
localparam integer HK_PERF_ID_W = 16;  // filter ID register fields (ID_W bits held)
localparam integer HK_PERF_BINS = 8;  // histogram bins between HIST_0 and HIST_9
localparam integer HK_PERF_SHIFT_W = 4;  // HIST_CFG.SHIFT
localparam integer HK_PERF_LAT_FIFO_DEPTH = 2;  // manager-port slice entries (full mode)
// Counter storage: a RAM-backed counter keeps its low LO_W bits in flops and its upper
// 32 - LO_W bits in the counter RAM; a RAM word holds HK_PERF_LANES counters of one group,
// HK_PERF_WORDS words per group at address {group, word} (HK_PERF_WORD_AW bits of word).
localparam integer HK_PERF_RAM_N = 25;  // RAM-backed counters of a group
localparam integer HK_PERF_LANES = 4;
localparam integer HK_PERF_WORDS = 7;
localparam integer HK_PERF_WORD_AW = 3;
localparam integer HK_PERF_RAM_MIN_DEPTH = 64;  // the tile's depth

// Register bus decode (byte offsets of the whole map).
localparam [15:0] HK_PERF_GRP_BASE = 16'h2000;  // group g at + 0x100 x g
localparam [15:0] HK_PERF_GLB_BASE = 16'h3000;  // global block, 0x3000 - 0x30FF
localparam integer HK_PERF_GRP_SPAN_W = 8;  // 0x100 bytes per group
localparam integer HK_PERF_RB_ACK_CYCLES = 3;  // acknowledge in cycle T+3

// Global block offsets (within 0x3000).
localparam [7:0] HK_PERF_CTRL = 8'h00;
localparam [7:0] HK_PERF_CMD = 8'h04;
localparam [7:0] HK_PERF_STATUS = 8'h08;
localparam [7:0] HK_PERF_OVF = 8'h0C;
localparam [7:0] HK_PERF_INFO = 8'h10;
localparam [7:0] HK_PERF_ELAPSED = 8'h14;
localparam [7:0] HK_PERF_THR_SEL = 8'h20;
localparam [7:0] HK_PERF_THR_STATUS = 8'h28;
// PERF_CTRL fields.
localparam integer HK_PERF_CTRL_RUN = 0;
localparam integer HK_PERF_CTRL_FREEZE = 1;
localparam integer HK_PERF_CTRL_SAT = 2;
localparam integer HK_PERF_CTRL_FREEZE_ON_OVF = 3;
localparam integer HK_PERF_CTRL_W = 4;
// PERF_CMD fields (bit 0 is reserved).
localparam integer HK_PERF_CMD_CLEAR = 1;
// PERF_STATUS fields.
localparam integer HK_PERF_STATUS_COUNTING = 0;
localparam integer HK_PERF_STATUS_OVF_FROZEN = 1;
localparam integer HK_PERF_STATUS_ELAPSED_OVF = 2;
// PERF_THR_SEL fields (other bits read 0), PERF_THR_STATUS fields.
localparam integer HK_PERF_TS_GRP_LSB = 0;
localparam integer HK_PERF_TS_GRP_W = 4;
localparam integer HK_PERF_TS_CNT_LSB = 8;
localparam integer HK_PERF_TS_CNT_W = 5;
localparam integer HK_PERF_TS_EN = 31;
localparam [31:0] HK_PERF_TS_MASK = 32'h8000_1F0F;
localparam integer HK_PERF_THR_HIT = 0;

// Group block offsets (within 0x100).
localparam [7:0] HK_PERF_GRP_CTRL = 8'h00;
localparam [7:0] HK_PERF_GRP_STATUS = 8'h04;
localparam [7:0] HK_PERF_GRP_OVF = 8'h08;
localparam [7:0] HK_PERF_FLT_ID = 8'h10;
localparam [7:0] HK_PERF_FLT_QOS = 8'h14;
localparam [7:0] HK_PERF_FLT_BASE_LO = 8'h18;
localparam [7:0] HK_PERF_FLT_BASE_HI = 8'h1C;
localparam [7:0] HK_PERF_FLT_LIMIT_LO = 8'h20;
localparam [7:0] HK_PERF_FLT_LIMIT_HI = 8'h24;
localparam [7:0] HK_PERF_HIST_CFG = 8'h28;
localparam [7:0] HK_PERF_CNT_BASE = 8'h40;  // counter k at + 4k
// GRP_CTRL fields.
localparam integer HK_PERF_GC_EN = 0;
localparam integer HK_PERF_GC_DIR = 1;  // 0 read, 1 write
localparam integer HK_PERF_GC_SUB = 2;  // 0 manager port, 1 subordinate port
localparam integer HK_PERF_GC_PORT_LSB = 4;
localparam integer HK_PERF_GC_PORT_W = 3;
localparam integer HK_PERF_GC_FLT_LSB = 8;
localparam integer HK_PERF_GC_FLT_W = 2;
localparam integer HK_PERF_GC_W = 10;
// GRP_CTRL bits that hold a field (bits 3 and 7 are none: they read 0).
localparam [HK_PERF_GC_W-1:0] HK_PERF_GC_MASK = (1 << HK_PERF_GC_EN) | (1 << HK_PERF_GC_DIR) |
    (1 << HK_PERF_GC_SUB) | (((1 << HK_PERF_GC_PORT_W) - 1) << HK_PERF_GC_PORT_LSB) |
    (((1 << HK_PERF_GC_FLT_W) - 1) << HK_PERF_GC_FLT_LSB);
// Filter modes.
localparam [1:0] HK_PERF_FLT_NONE = 2'd0;
localparam [1:0] HK_PERF_FLT_ID_RANGE = 2'd1;
localparam [1:0] HK_PERF_FLT_QOS_RANGE = 2'd2;
localparam [1:0] HK_PERF_FLT_ADDR = 2'd3;
// GRP_STATUS fields.
localparam integer HK_PERF_GS_BAD_PORT = 0;
// FLT_ID fields: ID_LO at bit 0, ID_HI at bit 16 (ID_W bits each held).
localparam integer HK_PERF_FI_HI_LSB = 16;
// Reset values (FLT_ID: ID_LO 0, ID_HI all ones; the address limit all ones).
localparam [31:0] HK_PERF_FLT_QOS_RESET = 32'h0000_0F00;
localparam [HK_PERF_SHIFT_W-1:0] HK_PERF_SHIFT_RESET = 4'd0;

// Counter indices (register offset HK_PERF_CNT_BASE + 4k; bit k of GRP_OVF).
localparam integer HK_PERF_C_IDLE = 0;
localparam integer HK_PERF_C_ARB = 1;
localparam integer HK_PERF_C_XFER = 2;
localparam integer HK_PERF_C_TXNS = 3;
localparam integer HK_PERF_C_TXN_BEATS = 4;
localparam integer HK_PERF_C_STALL_ADDR = 5;
localparam integer HK_PERF_C_STALL_DATA = 6;
localparam integer HK_PERF_C_STALL_ARB = 7;
localparam integer HK_PERF_C_STALL_WORDER = 8;
localparam integer HK_PERF_C_STALL_REMAP = 9;
localparam integer HK_PERF_C_STALL_ROB = 10;
localparam integer HK_PERF_C_STALL_QOS = 11;
localparam integer HK_PERF_C_STALL_FW = 12;
localparam integer HK_PERF_C_OWN_USED = 13;
localparam integer HK_PERF_C_OWN_UNUSED = 14;
localparam integer HK_PERF_C_OTHER_USED = 15;
localparam integer HK_PERF_C_LAT_COUNT = 16;
localparam integer HK_PERF_C_LAT_SUM_LO = 17;
localparam integer HK_PERF_C_LAT_SUM_HI = 18;
localparam integer HK_PERF_C_LAT_MINMAX = 19;
localparam integer HK_PERF_C_HIST_0 = 20;  // then HIST_1 .. HIST_9
localparam integer HK_PERF_C_HIST_9 = 29;
localparam integer HK_PERF_C_NUM = 30;  // register slots of a group
localparam integer HK_PERF_HIST_NUM = HK_PERF_BINS + 2;  // histogram counters
// Counters with an overflow (GRP_OVF bit k): all but CYC_IDLE (derived), LAT_SUM_HI and
// LAT_MINMAX.
localparam [31:0] HK_PERF_OVF_MASK = 32'h3FF3_FFFE;
// RAM slots: slot j holds counter k = j + 1 (j 0..2: CYC_ARB, CYC_XFER, TXNS), j + 2 (j 3..14:
// the stalls, slot use, LAT_COUNT), j + 5 (j 15..24: the histogram).
localparam integer HK_PERF_J_STALL = 3;
localparam integer HK_PERF_J_HIST = 15;

// Observation bundle of one source (port and direction), stage 0: the condition bits of the
// unit page's table, least significant first, then the transaction and latency fields.
localparam integer HK_PERF_E_BEAT = 0;
localparam integer HK_PERF_E_REQ = 1;
localparam integer HK_PERF_E_ADDR_V = 2;
localparam integer HK_PERF_E_DATA_V = 3;
localparam integer HK_PERF_E_LOST = 4;
localparam integer HK_PERF_E_WORDER = 5;
localparam integer HK_PERF_E_REMAP = 6;
localparam integer HK_PERF_E_ROB = 7;
localparam integer HK_PERF_E_QOS = 8;
localparam integer HK_PERF_E_FW = 9;
localparam integer HK_PERF_E_OWN_USED = 10;
localparam integer HK_PERF_E_OWN_UNUSED = 11;
localparam integer HK_PERF_E_OTHER = 12;
localparam integer HK_PERF_E_TXN = 13;
localparam integer HK_PERF_E_LAT = 14;
localparam integer HK_PERF_E_NUM = 15;
