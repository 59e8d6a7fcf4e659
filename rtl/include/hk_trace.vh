// Hickory-AXI transaction trace: packet fields, event types, register offsets and fields
// (trace unit page, "Packet format"; Hickory-AXI registers, "Trace registers"). Included inside
// a module body.

// Packet: one 128-bit ring entry, bit positions in the entry (word k = bits [32k+31:32k]).
localparam integer HK_TRC_PKT_W = 128;
localparam integer HK_TRC_TIME_W = 32;
localparam integer HK_TRC_TIME_LSB = 0;
localparam integer HK_TRC_TYPE_W = 3;
localparam integer HK_TRC_TYPE_LSB = 32;
localparam integer HK_TRC_DERR_BIT = 35;
localparam integer HK_TRC_MGR_W = 3;
localparam integer HK_TRC_MGR_LSB = 36;
localparam integer HK_TRC_LATV_BIT = 39;
localparam integer HK_TRC_SUB_W = 3;
localparam integer HK_TRC_SUB_LSB = 40;
localparam integer HK_TRC_RESP_LSB = 44;
localparam integer HK_TRC_BURST_LSB = 46;
localparam integer HK_TRC_ID_W = 8;
localparam integer HK_TRC_ID_LSB = 48;
localparam integer HK_TRC_LEN_LSB = 56;
localparam integer HK_TRC_ADDR_W = 40;
localparam integer HK_TRC_ADDR_LSB = 64;
localparam integer HK_TRC_COUNT_LSB = 64;  // marker: lost count, in the ADDR[31:0] word
localparam integer HK_TRC_COUNT_W = 32;
localparam integer HK_TRC_SIZE_LSB = 104;
localparam integer HK_TRC_LAT_W = 16;
localparam integer HK_TRC_LAT_LSB = 112;

// Record: the compact form of an admitted event in the source queues and the merge slices
// (trace unit page, "Queues, merge and loss"); the ring writer forms the packet from it. Bit
// positions at the widest parameters (ADDR 40, ID 8, SUB 3 bits); narrower fields leave
// constant-zero bits. Requests use ADDR .. DERR, responses LAT, RESP and LATV in the same bits.
localparam integer HK_TRC_TLO_W = 10;  // low bits of the observation time (TLO)
localparam integer HK_TRC_REC_ADDR_LSB = 0;  // requests: AxADDR, 40 bits
localparam integer HK_TRC_REC_LAT_LSB = 0;  // responses: LATENCY, 16 bits
localparam integer HK_TRC_REC_RESP_LSB = 16;  // responses: BRESP / RRESP
localparam integer HK_TRC_REC_LATV_BIT = 18;  // responses: LAT_VALID
localparam integer HK_TRC_REC_LEN_LSB = 40;  // requests: AxLEN
localparam integer HK_TRC_REC_SIZE_LSB = 48;  // requests: AxSIZE
localparam integer HK_TRC_REC_BURST_LSB = 51;  // requests: AxBURST
localparam integer HK_TRC_REC_SUB_LSB = 53;  // requests: subordinate index, 3 bits
localparam integer HK_TRC_REC_DERR_BIT = 56;  // requests: decode error
localparam integer HK_TRC_REC_ID_LSB = 57;  // manager ID, 8 bits
localparam integer HK_TRC_REC_TLO_LSB = 65;  // TLO
localparam integer HK_TRC_REC_SRC_LSB = 75;  // source (HK_TRC_SRC_*), 2 bits
localparam integer HK_TRC_REC_SRC_W = 2;
localparam integer HK_TRC_REC_W = 77;  // record of one manager
localparam integer HK_TRC_REC_MGR_LSB = 77;  // manager index, added by the merge
localparam integer HK_TRC_RECM_W = 80;  // record with the manager index

// Packet types (TYPE field).
localparam [HK_TRC_TYPE_W-1:0] HK_TRC_TYPE_WR_REQ = 3'd1;
localparam [HK_TRC_TYPE_W-1:0] HK_TRC_TYPE_RD_REQ = 3'd2;
localparam [HK_TRC_TYPE_W-1:0] HK_TRC_TYPE_WR_RSP = 3'd3;
localparam [HK_TRC_TYPE_W-1:0] HK_TRC_TYPE_RD_RSP = 3'd4;
localparam [HK_TRC_TYPE_W-1:0] HK_TRC_TYPE_LOST = 3'd7;

// Event sources of one manager, in their round-robin order.
localparam integer HK_TRC_SRC_WR_REQ = 0;
localparam integer HK_TRC_SRC_RD_REQ = 1;
localparam integer HK_TRC_SRC_WR_RSP = 2;
localparam integer HK_TRC_SRC_RD_RSP = 3;
localparam integer HK_TRC_SRCS = 4;

// Packet format version (TRACE_INFO) and entries between markers under continuing loss.
localparam [7:0] HK_TRC_FORMAT_VERSION = 8'd1;
localparam integer HK_TRC_MARK_GAP = 8;

// Register range: HK_RB_TRACE_FIRST .. HK_RB_TRACE_LAST of hk_regs.vh (0x3100 - 0x33FF); word
// offsets in the range (byte address bits [9:2] relative to 0x3100).
localparam integer HK_TRC_OFF_W = 8;
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_CTRL = 8'h00;  // 0x3100
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_CMD = 8'h01;  // 0x3104
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_STATUS = 8'h02;  // 0x3108
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_WR_PTR = 8'h03;  // 0x310C
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_RD_PTR = 8'h04;  // 0x3110
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_LOST = 8'h05;  // 0x3114
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_INFO = 8'h06;  // 0x3118
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_TRIG = 8'h08;  // 0x3120
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_FILT_CTRL = 8'h10;  // 0x3140
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_FILT_MGR = 8'h11;  // 0x3144
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_FILT_SUB = 8'h12;  // 0x3148
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_FILT_ID = 8'h13;  // 0x314C
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_ADDR_LO = 8'h14;  // 0x3150
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_ADDR_LO_HI = 8'h15;  // 0x3154
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_ADDR_HI = 8'h16;  // 0x3158
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_ADDR_HI_HI = 8'h17;  // 0x315C
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_DATA0 = 8'h20;  // 0x3180
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_DATA1 = 8'h21;  // 0x3184
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_DATA2 = 8'h22;  // 0x3188
localparam [HK_TRC_OFF_W-1:0] HK_TRC_REG_DATA3 = 8'h23;  // 0x318C

// TRACE_CMD bits.
localparam integer HK_TRC_CMD_START_BIT = 0;
localparam integer HK_TRC_CMD_STOP_BIT = 1;
localparam integer HK_TRC_CMD_CLEAR_BIT = 2;
// TRACE_STATUS bits.
localparam integer HK_TRC_ST_ACTIVE_BIT = 0;
localparam integer HK_TRC_ST_BUSY_BIT = 1;
localparam integer HK_TRC_ST_FULL_BIT = 2;
localparam integer HK_TRC_ST_WRAPPED_BIT = 3;
localparam integer HK_TRC_ST_STOP_FULL_BIT = 8;
localparam integer HK_TRC_ST_STOP_TRIG_BIT = 9;
localparam integer HK_TRC_ST_START_TRIG_BIT = 10;
// TRACE_WR_PTR: WRAPPED bit.
localparam integer HK_TRC_WRP_WRAPPED_BIT = 31;
// TRACE_TRIG fields and action bits.
localparam integer HK_TRC_TRIG_ACT_W = 2;
localparam integer HK_TRC_TRIG_FAULT_LSB = 0;
localparam integer HK_TRC_TRIG_PERF_LSB = 4;
localparam integer HK_TRC_ACT_START_BIT = 0;  // the trigger starts the trace
localparam integer HK_TRC_ACT_STOP_BIT = 1;  // the trigger stops it (wins over START)
// FILT_CTRL bits and reset value.
localparam integer HK_TRC_FC_W = 6;
localparam integer HK_TRC_FC_REQ_EN_BIT = 0;
localparam integer HK_TRC_FC_RSP_EN_BIT = 1;
localparam integer HK_TRC_FC_WR_EN_BIT = 2;
localparam integer HK_TRC_FC_RD_EN_BIT = 3;
localparam integer HK_TRC_FC_ERR_ONLY_BIT = 4;
localparam integer HK_TRC_FC_ADDR_EN_BIT = 5;
localparam [HK_TRC_FC_W-1:0] HK_TRC_FC_RESET = 6'h0F;
// FILT_SUB: decode-error bit; FILT_ID fields.
localparam integer HK_TRC_FS_DERR_BIT = 8;
localparam integer HK_TRC_FID_MATCH_LSB = 0;
localparam integer HK_TRC_FID_MASK_LSB = 16;
