// Hickory-AXI debug manager: register offsets, field positions and transfer limits
// (Hickory-AXI registers, "Debug manager registers"; the debug manager page). Included inside a
// module body (localparams, no include guard).

// Windows of the range 0x3400-0x3FFF: byte address bits [11:10].
localparam integer HK_DBG_WIN_W = 2;
localparam [HK_DBG_WIN_W-1:0] HK_DBG_WIN_CTRL = 2'b01;  // 0x3400-0x37FF: control registers
localparam [HK_DBG_WIN_W-1:0] HK_DBG_WIN_WBUF = 2'b10;  // 0x3800-0x3BFF: DBG_WBUF_w
localparam [HK_DBG_WIN_W-1:0] HK_DBG_WIN_RBUF = 2'b11;  // 0x3C00-0x3FFF: DBG_RBUF_w
// Word index inside a window: byte address bits [9:2].
localparam integer HK_DBG_IDX_W = 8;

// Control registers: word index inside the control window.
localparam [HK_DBG_IDX_W-1:0] HK_DBG_REG_ADDR_LO = 8'h00;  // 0x3400
localparam [HK_DBG_IDX_W-1:0] HK_DBG_REG_ADDR_HI = 8'h01;  // 0x3404
localparam [HK_DBG_IDX_W-1:0] HK_DBG_REG_CFG = 8'h02;  // 0x3408
localparam [HK_DBG_IDX_W-1:0] HK_DBG_REG_CMD = 8'h03;  // 0x340C
localparam [HK_DBG_IDX_W-1:0] HK_DBG_REG_STATUS = 8'h04;  // 0x3410
localparam [HK_DBG_IDX_W-1:0] HK_DBG_REG_TIMEOUT = 8'h05;  // 0x3414

// DBG_CFG fields.
localparam integer HK_DBG_LEN_W = 4;  // AxLEN[3:0]: 1 to 16 beats
localparam integer HK_DBG_CFG_LEN_LSB = 0;
localparam integer HK_DBG_CFG_SIZE_LSB = 4;
localparam integer HK_DBG_CFG_BURST_LSB = 8;
localparam integer HK_DBG_CFG_WRITE_BIT = 12;
localparam integer HK_DBG_CFG_PROT_LSB = 16;
localparam integer HK_DBG_CFG_QOS_LSB = 20;
localparam integer HK_DBG_CFG_CACHE_LSB = 24;
// Stored DBG_CFG bits and their reset value (BURST = INCR).
localparam [31:0] HK_DBG_CFG_MASK = 32'h0FF7_137F;
localparam [31:0] HK_DBG_CFG_RESET = 32'h0000_0100;

// DBG_CMD fields.
localparam integer HK_DBG_CMD_START_BIT = 0;
localparam integer HK_DBG_CMD_ABORT_BIT = 1;

// DBG_STATUS fields; DONE, REFUSED, BAD_PROG, RESP_ERR and ABORTED are W1C in byte lane 0,
// TIMEOUT in byte lane 1.
localparam integer HK_DBG_ST_BUSY_BIT = 0;
localparam integer HK_DBG_ST_DONE_BIT = 1;
localparam integer HK_DBG_ST_REFUSED_BIT = 2;
localparam integer HK_DBG_ST_BAD_PROG_BIT = 3;
localparam integer HK_DBG_ST_RESP_LSB = 4;
localparam integer HK_DBG_ST_RESP_ERR_BIT = 6;
localparam integer HK_DBG_ST_RBEATS_LSB = 8;
localparam integer HK_DBG_RBEATS_W = 5;  // 0 to 16 beats (saturates at 31)
localparam integer HK_DBG_ST_ABORTED_BIT = 7;
localparam integer HK_DBG_ST_TIMEOUT_BIT = 13;
localparam integer HK_DBG_ST_DRAIN_BIT = 14;  // an abandoned transfer owes handshakes
localparam integer HK_DBG_ST_NONSEC_BIT = 15;  // the last START was a non-secure write

// DBG_TIMEOUT: the cycle limit of a transfer, 0 = none.
localparam integer HK_DBG_TMO_W = 32;

// PPROT / AxPROT bit 1: 1 = non-secure.
localparam integer HK_DBG_PROT_NS_BIT = 1;

// Buffers: 16 beats each.
localparam integer HK_DBG_BEATS = 16;
localparam integer HK_DBG_BEAT_IDX_W = 4;

// AXI 4 KB address boundary: an INCR burst must not cross it.
localparam integer HK_DBG_PAGE_W = 12;
