// Hickory-AXI register description: identification, configuration and interrupts of hk_regs
// (Hickory-AXI registers, "Register map", "Interrupts"). Part of the SystemRDL description of
// the whole map (hk_regs.rdl); the C header, the register chapter, the IP-XACT description and
// the testbench's register table are generated from it (make regs).

reg hk_id_r {
  name = "ID";
  desc = "Identification: ASCII \"HKAX\".";
  field { sw = r; hw = na; } VALUE[31:0] = 32'h484B_4158;
};

reg hk_version_r {
  name = "VERSION";
  desc = "Version of the register map.";
  field { sw = r; hw = na; desc = "patch"; } PATCH[15:0] = 0;
  field { sw = r; hw = na; desc = "minor"; } MINOR[23:16] = 1;
  field { sw = r; hw = na; desc = "major"; } MAJOR[31:24] = 0;
};

reg hk_cfg0_r #(longint V_NUM_MGR = 8, longint V_NUM_SUB = 8, longint V_DATA_W = 256) {
  name = "CFG0";
  desc = "Configuration: port counts and the fabric data width.";
  field { sw = r; hw = na; desc = "manager ports"; } NUM_MGR[7:0] = V_NUM_MGR;
  field { sw = r; hw = na; desc = "subordinate ports"; } NUM_SUB[15:8] = V_NUM_SUB;
  field { sw = r; hw = na; desc = "fabric data width in bits"; } DATA_W[31:16] = V_DATA_W;
};

reg hk_cfg1_r #(longint V_ADDR_W = 40, longint V_MGR_ID_W = 8, longint V_RID_ENTRIES = 16,
                longint V_FID_W = 9) {
  name = "CFG1";
  desc = "Configuration: address and ID widths.";
  field { sw = r; hw = na; desc = "address width"; } ADDR_W[7:0] = V_ADDR_W;
  field { sw = r; hw = na; desc = "AXI ID width at the manager ports"; } MGR_ID_W[15:8] = V_MGR_ID_W;
  field { sw = r; hw = na; desc = "ID-remapper table entries per manager"; }
      RID_ENTRIES[23:16] = V_RID_ENTRIES;
  field { sw = r; hw = na; desc = "fabric ID width at the subordinate ports"; }
      FID_W[31:24] = V_FID_W;
};

reg hk_cfg2_r #(longint V_MAX_OUT_RD = 32, longint V_MAX_OUT_WR = 32, longint V_W_ORDER_DEPTH = 8,
                longint V_USER_W = 8) {
  name = "CFG2";
  desc = "Configuration: outstanding limits, W-order depth and user width.";
  field { sw = r; hw = na; desc = "outstanding reads per manager"; }
      MAX_OUT_RD[7:0] = V_MAX_OUT_RD;
  field { sw = r; hw = na; desc = "outstanding writes per manager"; }
      MAX_OUT_WR[15:8] = V_MAX_OUT_WR;
  field { sw = r; hw = na; desc = "granted AWs awaiting W data per subordinate"; }
      W_ORDER_DEPTH[23:16] = V_W_ORDER_DEPTH;
  field { sw = r; hw = na; desc = "AWUSER / ARUSER width"; } USER_W[31:24] = V_USER_W;
};

reg hk_cfg3_r #(longint V_NUM_FMGR = 9, longint V_DBG_IDX = 8) {
  name = "CFG3";
  desc = "Configuration: fabric managers and the debug manager's fabric manager index.";
  field { sw = r; hw = na; desc = "fabric managers: manager ports and the debug manager"; }
      NUM_FMGR[7:0] = V_NUM_FMGR;
  field { sw = r; hw = na; desc = "fabric manager index of the debug manager"; }
      DBG_IDX[15:8] = V_DBG_IDX;
};

reg hk_irq_status_r {
  name = "IRQ_STATUS";
  desc = "Latched interrupt events (unmasked; bit positions of rtl/include/hk_regs.vh; bit 2 and 9 to 15 are reserved); write 1 to clear. Once FW_GLOBAL.SECURE_CFG is set, a write without a secure privileged PPROT is refused.";
  default sw = rw;
  default onwrite = woclr;
  default hw = w;
  field { desc = "a fault was written to the fault log"; } FAULT[0:0] = 0;
  field { desc = "a fault was not logged"; } FAULT_OVF[1:1] = 0;
  field { desc = "firewall configuration status set at a commit"; } FW[3:3] = 0;
  field { desc = "a regulator started raising AxQOS"; } QOS[4:4] = 0;
  field { desc = "a performance counter overflowed"; } PERF[5:5] = 0;
  field { desc = "the trace stopped"; } TRACE[6:6] = 0;
  field { desc = "a debug-manager transfer completed"; } DBG_DONE[7:7] = 0;
  field { desc = "a debug-manager start was refused or a transfer ended with SLVERR or DECERR"; }
      DBG_ERR[8:8] = 0;
};

reg hk_irq_pending_r {
  name = "IRQ_PENDING";
  desc = "IRQ_STATUS & IRQ_ENABLE.";
  default sw = r;
  default hw = w;
  field {} FAULT[0:0] = 0;
  field {} FAULT_OVF[1:1] = 0;
  field {} FW[3:3] = 0;
  field {} QOS[4:4] = 0;
  field {} PERF[5:5] = 0;
  field {} TRACE[6:6] = 0;
  field {} DBG_DONE[7:7] = 0;
  field {} DBG_ERR[8:8] = 0;
};

reg hk_irq_enable_r {
  name = "IRQ_ENABLE";
  desc = "Interrupt enable per IRQ_STATUS bit. Once FW_GLOBAL.SECURE_CFG is set, a write without a secure privileged PPROT is refused.";
  default sw = rw;
  default hw = r;
  field {} FAULT[0:0] = 0;
  field {} FAULT_OVF[1:1] = 0;
  field {} FW[3:3] = 0;
  field {} QOS[4:4] = 0;
  field {} PERF[5:5] = 0;
  field {} TRACE[6:6] = 0;
  field {} DBG_DONE[7:7] = 0;
  field {} DBG_ERR[8:8] = 0;
};
