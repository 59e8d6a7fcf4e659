// Hickory-AXI: selects the configuration include by the define that the configuration's file
// list sets (HK_CFG_BRINGUP_MIN or HK_CFG_SMARTNIC_MAIN). Included inside a module body.
`ifdef HK_CFG_SMARTNIC_MAIN
`include "hk_cfg_smartnic_main.vh"
`elsif HK_CFG_BRINGUP_MIN
`include "hk_cfg_bringup_min.vh"
`else
`include "hk_cfg_undefined_set_HK_CFG_BRINGUP_MIN_or_HK_CFG_SMARTNIC_MAIN.vh"
`endif

// Derived values: not set by a configuration.
// Fabric managers (architecture specification, "Fabric managers"): the manager ports 0 to
// HK_NUM_MGR - 1 and the debug manager, fabric manager HK_DBG_IDX. Every unit behind the
// manager nodes is sized for HK_NUM_FMGR managers; the manager index field of the fabric ID
// is HK_MGR_IDX_W bits.
localparam integer HK_DBG_IDX = HK_NUM_MGR;
localparam integer HK_NUM_FMGR = HK_NUM_MGR + 1;
localparam integer HK_MGR_IDX_W = (HK_NUM_FMGR > 1) ? $clog2(HK_NUM_FMGR) : 1;
localparam integer HK_SUB_IDX_W = (HK_NUM_SUB > 1) ? $clog2(HK_NUM_SUB) : 1;
// AXI ID width at subordinate ports: {manager index, write-table bit, rid}.
localparam integer HK_FID_W = HK_MGR_IDX_W + 1 + HK_RID_W;
localparam integer HK_APB_ADDR_W = 16;
localparam integer HK_APB_DATA_W = 32;
