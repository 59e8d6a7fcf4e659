// Hickory-AXI: firewall table and fault-record fields (firewall and fault log page; register
// map, "Fault log and firewall global registers", "Firewall registers").
// Included inside a module body after hk_axi_defs.vh. The including module must declare the
// parameters NUM_MGR (the fabric managers), ADDR_W, MGR_ID_W and FW_REGIONS.

// Page numbers: regions are whole 4 KB pages.
localparam integer HK_FW_PAGE_LSB = 12;  // address bit of page bit 0
localparam integer HK_FW_PAGE_W = ADDR_W - HK_FW_PAGE_LSB;  // page bits of the fabric
localparam integer HK_FW_REG_PAGE_W = 32;  // page bits held by a BASE or LIMIT register

// AxPROT admission bits of a region, in REGION_CTRL bits [6:1] and in the loaded table.
localparam integer HK_FW_ADM_W = 6;
localparam integer HK_FW_ADM_SECURE = 0;  // admits AxPROT[1] = 0
localparam integer HK_FW_ADM_NONSECURE = 1;  // admits AxPROT[1] = 1
localparam integer HK_FW_ADM_PRIV = 2;  // admits AxPROT[0] = 1
localparam integer HK_FW_ADM_UNPRIV = 3;  // admits AxPROT[0] = 0
localparam integer HK_FW_ADM_DATA = 4;  // admits AxPROT[2] = 0
localparam integer HK_FW_ADM_INSTR = 5;  // admits AxPROT[2] = 1

// One region of the loaded table (the configuration bus to hk_fw), least significant first:
// effective enable, admission bits, read mask, write mask, first page, last page (effective).
localparam integer HK_FW_ENT_EN_BIT = 0;
localparam integer HK_FW_ENT_ADM_LSB = HK_FW_ENT_EN_BIT + 1;
localparam integer HK_FW_ENT_RMASK_LSB = HK_FW_ENT_ADM_LSB + HK_FW_ADM_W;
localparam integer HK_FW_ENT_WMASK_LSB = HK_FW_ENT_RMASK_LSB + NUM_MGR;
localparam integer HK_FW_ENT_BASE_LSB = HK_FW_ENT_WMASK_LSB + NUM_MGR;
localparam integer HK_FW_ENT_LIMIT_LSB = HK_FW_ENT_BASE_LSB + HK_FW_PAGE_W;
localparam integer HK_FW_ENT_W = HK_FW_ENT_LIMIT_LSB + HK_FW_PAGE_W;

// The loaded table of one subordinate: the default action, then region r at
// HK_FW_CFG_REGION_LSB + r * HK_FW_ENT_W.
localparam integer HK_FW_CFG_DEFAULT_BIT = 0;  // 1 = allow an address in no enabled region
localparam integer HK_FW_CFG_REGION_LSB = HK_FW_CFG_DEFAULT_BIT + 1;
localparam integer HK_FW_CFG_W = HK_FW_CFG_REGION_LSB + FW_REGIONS * HK_FW_ENT_W;

// REGION_CTRL register bits.
localparam integer HK_FW_RCTRL_EN_BIT = 0;
localparam integer HK_FW_RCTRL_ADM_LSB = 1;
localparam integer HK_FW_RCTRL_W = HK_FW_RCTRL_ADM_LSB + HK_FW_ADM_W;
// REGION_PERM register fields: RD_MASK at [NUM_MGR-1:0], WR_MASK at [16 +: NUM_MGR], bit m for
// fabric manager m.
localparam integer HK_FW_PERM_RD_LSB = 0;
localparam integer HK_FW_PERM_WR_LSB = 16;
// FW_STATUS register bits.
localparam integer HK_FW_ST_PENDING_BIT = 0;
localparam integer HK_FW_ST_DONE_BIT = 1;
localparam integer HK_FW_ST_OVERLAP_BIT = 2;
localparam integer HK_FW_ST_BAD_BIT = 3;
// FW_GLOBAL register bits.
localparam integer HK_FW_GLB_LOCK_BIT = 0;
localparam integer HK_FW_GLB_SECURE_BIT = 1;
// PPROT of a secure privileged access (PPROT[1] = 0 secure, PPROT[0] = 1 privileged).
localparam [1:0] HK_FW_PPROT_SECURE_PRIV = 2'b01;

// Fault cause.
localparam integer HK_FLT_CAUSE_W = 2;
localparam [HK_FLT_CAUSE_W-1:0] HK_FLT_CAUSE_DECERR = 2'd0;  // no subordinate's range
localparam [HK_FLT_CAUSE_W-1:0] HK_FLT_CAUSE_FW_REGION = 2'd1;  // a region denied it
localparam [HK_FLT_CAUSE_W-1:0] HK_FLT_CAUSE_FW_NONE = 2'd2;  // no region, default deny
localparam [HK_FLT_CAUSE_W-1:0] HK_FLT_CAUSE_PROTO = 2'd3;  // protocol fault, PROTO field

// The permission that failed (CAUSE FW_REGION): the check of the lowest denying region.
localparam integer HK_FLT_PERM_W = 3;
localparam [HK_FLT_PERM_W-1:0] HK_FLT_PERM_NONE = 3'd0;  // not a region denial
localparam [HK_FLT_PERM_W-1:0] HK_FLT_PERM_MASK = 3'd1;  // the manager's read or write mask
localparam [HK_FLT_PERM_W-1:0] HK_FLT_PERM_SECURE = 3'd2;  // AxPROT[1] admission
localparam [HK_FLT_PERM_W-1:0] HK_FLT_PERM_PRIV = 3'd3;  // AxPROT[0] admission
localparam [HK_FLT_PERM_W-1:0] HK_FLT_PERM_INSTR = 3'd4;  // AxPROT[2] admission

// The protocol fault (CAUSE PROTO).
localparam integer HK_FLT_PROTO_W = 3;
localparam [HK_FLT_PROTO_W-1:0] HK_FLT_PROTO_NONE = 3'd0;  // not a protocol fault
localparam [HK_FLT_PROTO_W-1:0] HK_FLT_PROTO_MGR_4K = 3'd1;  // burst crosses 4 KB, manager port
localparam [HK_FLT_PROTO_W-1:0] HK_FLT_PROTO_WLAST = 3'd2;  // W beats differ from AWLEN + 1
localparam [HK_FLT_PROTO_W-1:0] HK_FLT_PROTO_FW_4K = 3'd3;  // burst crosses 4 KB, firewall

// Source record of a fault event (from a manager node or a firewall), least significant first.
localparam integer HK_FLT_IDX_W = 4;  // manager, subordinate and region index fields
localparam integer HK_FLT_ADDR_LSB = 0;
localparam integer HK_FLT_LEN_LSB = HK_FLT_ADDR_LSB + ADDR_W;
localparam integer HK_FLT_SIZE_LSB = HK_FLT_LEN_LSB + HK_LEN_W;
localparam integer HK_FLT_PROT_LSB = HK_FLT_SIZE_LSB + HK_SIZE_W;
localparam integer HK_FLT_MID_LSB = HK_FLT_PROT_LSB + HK_PROT_W;
localparam integer HK_FLT_MGR_LSB = HK_FLT_MID_LSB + MGR_ID_W;
localparam integer HK_FLT_CAUSE_LSB = HK_FLT_MGR_LSB + HK_FLT_IDX_W;
localparam integer HK_FLT_REGION_LSB = HK_FLT_CAUSE_LSB + HK_FLT_CAUSE_W;
localparam integer HK_FLT_LOCK_LSB = HK_FLT_REGION_LSB + HK_FLT_IDX_W;  // AxLOCK
localparam integer HK_FLT_ATOP_LSB = HK_FLT_LOCK_LSB + HK_LOCK_W;  // AWATOP, 0 for a read
localparam integer HK_FLT_PERM_LSB = HK_FLT_ATOP_LSB + HK_ATOP_W;
localparam integer HK_FLT_PROTO_LSB = HK_FLT_PERM_LSB + HK_FLT_PERM_W;
localparam integer HK_FLT_SRC_W = HK_FLT_PROTO_LSB + HK_FLT_PROTO_W;
// Log entry: the source record, then the direction, the subordinate index and the time.
localparam integer HK_FLT_TIME_W = 32;
localparam integer HK_FLT_WRITE_BIT = HK_FLT_SRC_W;
localparam integer HK_FLT_SUB_LSB = HK_FLT_WRITE_BIT + 1;
localparam integer HK_FLT_TIME_LSB = HK_FLT_SUB_LSB + HK_FLT_IDX_W;
localparam integer HK_FLT_ENTRY_W = HK_FLT_TIME_LSB + HK_FLT_TIME_W;
