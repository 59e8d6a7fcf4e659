// Hickory-AXI register map: the one SystemRDL description (SystemRDL 2.0) of every register of
// the block, the source of the C header (sw/hk_regs.h), the register chapter
// (doc/registers_map.rst), the IP-XACT description (sw/hk_regs.xml) and the testbench's
// register tables (dv/model/hk_reg_table_*.sv): make regs writes them, make lint checks that
// they are up to date. The register RTL (rtl/regs, the units' register blocks) is written by
// hand from the same map. Parameters: the configuration's values (defaults: smartnic-main).

`include "rdl/hk_regs_global.rdl"
`include "rdl/hk_regs_arb.rdl"
`include "rdl/hk_qos.rdl"
`include "rdl/hk_regs_perf.rdl"
`include "rdl/hk_regs_trace.rdl"
`include "rdl/hk_regs_flog.rdl"
`include "rdl/hk_regs_fw.rdl"
`include "rdl/hk_regs_dbg.rdl"
`include "rdl/hk_regs_snap.rdl"

addrmap hk_regs #(
    longint NUM_MGR = 8,
    longint NUM_FMGR = 9,
    longint NUM_SUB = 8,
    longint DATA_W = 256,
    longint ADDR_W = 40,
    longint MGR_ID_W = 8,
    longint RID_ENTRIES = 16,
    longint FID_W = 9,
    longint MAX_OUT_RD = 32,
    longint MAX_OUT_WR = 32,
    longint W_ORDER_DEPTH = 8,
    longint USER_W = 8,
    longint ARB_SLOTS = 64,
    longint PERF_GROUPS = 16,
    longint TRACE_ENTRIES = 512,
    longint TRACE_PTR_W = 9,
    longint FW_REGIONS = 16,
    longint FAULT_LOG_DEPTH = 16
) {
  name = "Hickory-AXI";
  desc = "APB4 register map of the Hickory-AXI crossbar.";
  default regwidth = 32;
  default accesswidth = 32;

  hk_id_r ID @ 0x000;
  hk_version_r VERSION @ 0x004;
  hk_cfg0_r #(.V_NUM_MGR(NUM_MGR), .V_NUM_SUB(NUM_SUB), .V_DATA_W(DATA_W)) CFG0 @ 0x008;
  hk_cfg1_r #(.V_ADDR_W(ADDR_W), .V_MGR_ID_W(MGR_ID_W), .V_RID_ENTRIES(RID_ENTRIES), .V_FID_W(FID_W))
      CFG1 @ 0x00C;
  hk_cfg2_r #(.V_MAX_OUT_RD(MAX_OUT_RD), .V_MAX_OUT_WR(MAX_OUT_WR),
              .V_W_ORDER_DEPTH(W_ORDER_DEPTH), .V_USER_W(USER_W)) CFG2 @ 0x010;
  hk_cfg3_r #(.V_NUM_FMGR(NUM_FMGR), .V_DBG_IDX(NUM_MGR)) CFG3 @ 0x014;
  hk_irq_status_r IRQ_STATUS @ 0x020;
  hk_irq_enable_r IRQ_ENABLE @ 0x024;
  hk_irq_pending_r IRQ_PENDING @ 0x028;

  hk_arb_rf #(.NUM_FMGR(NUM_FMGR), .ARB_SLOTS(ARB_SLOTS)) ARB[NUM_SUB] @ 0x400 += 0x80;

  hk_qos_rf QOS[NUM_MGR] @ 0x800 += 0x80;
  hk_perf_grp_rf #(.ID_W((MGR_ID_W > FID_W) ? MGR_ID_W : FID_W),
                   .BND_W((ADDR_W > 32) ? ADDR_W : 33)) PERF_GRP[PERF_GROUPS] @ 0x2000 += 0x100;
  hk_perf_glb_rf #(.PERF_GROUPS(PERF_GROUPS),
                   .PERF_BIND((2 * (NUM_MGR + NUM_SUB) > 16) ? 8 : 1)) PERF @ 0x3000;
  hk_trace_rf #(.NUM_MGR(NUM_MGR), .NUM_SUB(NUM_SUB), .MGR_ID_W(MGR_ID_W),
                .ENTRIES(TRACE_ENTRIES), .PTR_W(TRACE_PTR_W)) TRACE @ 0x3100;
  hk_flog_rf #(.MGR_ID_W(MGR_ID_W), .NUM_SUB(NUM_SUB), .DEPTH(FAULT_LOG_DEPTH),
               .FW_REGIONS(FW_REGIONS), .NUM_EVT(3 * NUM_FMGR + 2 * NUM_SUB)) FLOG @ 0x0C00;
  hk_fw_rf #(.NUM_FMGR(NUM_FMGR), .FW_REGIONS(FW_REGIONS), .ADDR_W(ADDR_W)) FW[NUM_SUB] @ 0x1000
      += 0x200;
  hk_dbg_rf #(.DATA_W(DATA_W), .ADDR_W(ADDR_W)) DBG @ 0x3400;
  hk_snap_rf #(.NUM_FMGR(NUM_FMGR), .RID_ENTRIES(RID_ENTRIES)) SNAP @ 0x4000;
};
