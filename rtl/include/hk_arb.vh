// Hickory-AXI: arbiter configuration bus and slot-table fields (arbiter page, "Ports"; register
// map, "Arbiter registers"). Included inside a module body; the including module must declare
// the parameters NUM_MGR (the fabric managers the arbiter serves) and ARB_SLOTS.
//
// Field widths fixed by the register map.
localparam integer HK_ARB_FRAME_W = 7;  // frame length in slots, 0 .. ARB_SLOTS
localparam integer HK_ARB_SLOT_LEN_W = 8;  // slot length in beats minus 1
localparam integer HK_ARB_LIMIT_W = 12;  // send limit in beats
// Slot entry: 0 = unreserved, m + 1 = reserved for fabric manager m; a value above NUM_MGR
// names no manager (BAD_SLOT at the commit, loaded as unreserved).
localparam integer HK_ARB_ENTRY_W = 4;
localparam [HK_ARB_ENTRY_W-1:0] HK_ARB_ENTRY_FREE = 4'd0;  // unreserved slot
localparam integer HK_ARB_POS_W = 6;  // slot position, 0 .. 63
localparam integer HK_ARB_QOS_W = 4;  // AxQOS
localparam integer HK_ARB_BEAT_W = 9;  // beats of one burst, 1 .. 256
localparam integer HK_ARB_SEQ_W = 13;  // beats of one grant sequence, < 4096 + 256

// Configuration bus of one subordinate, least significant field first.
localparam integer HK_ARB_CFG_QOS_EN_BIT = 0;
localparam integer HK_ARB_CFG_FRAME_LSB = HK_ARB_CFG_QOS_EN_BIT + 1;
localparam integer HK_ARB_CFG_SLOT_LEN_LSB = HK_ARB_CFG_FRAME_LSB + HK_ARB_FRAME_W;
localparam integer HK_ARB_CFG_LIMIT_LSB = HK_ARB_CFG_SLOT_LEN_LSB + HK_ARB_SLOT_LEN_W;
localparam integer HK_ARB_CFG_TABLE_LSB = HK_ARB_CFG_LIMIT_LSB + NUM_MGR * HK_ARB_LIMIT_W;
localparam integer HK_ARB_CFG_W = HK_ARB_CFG_TABLE_LSB + ARB_SLOTS * HK_ARB_ENTRY_W;

// Reset values of the programming registers.
localparam [HK_ARB_FRAME_W-1:0] HK_ARB_FRAME_RESET = 7'd0;  // TDMA off
localparam [HK_ARB_SLOT_LEN_W-1:0] HK_ARB_SLOT_LEN_RESET = 8'd7;  // 8 beats

// Response crossbar R burst hold (crossbar page, "R arbitration policy"): the most beats one
// source keeps a manager's R channel in one hold; 0 selects per-beat round robin.
localparam integer HK_XBAR_R_HOLD_BEATS = 0;
