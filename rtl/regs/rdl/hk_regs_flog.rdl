// Hickory-AXI register description: the fault log and the global firewall words, 0x0C00-0x0FFF
// (Hickory-AXI registers, "Fault log and firewall global registers"; the firewall and fault log
// page, "Fault log"). Part of hk_regs.rdl.

// One fault record as software sees it (head of the FIFO, or the first fault).
reg hk_flog_info_r #(longint MGR_ID_W = 8) {
  name = "FLOG_INFO";
  desc = "Record: direction, cause, region, manager, subordinate, manager ID (0 when absent).";
  default sw = r;
  default hw = w;
  field { desc = "a record is present"; } VALID[0:0] = 0;
  field { desc = "1 = write, 0 = read"; } WRITE[1:1] = 0;
  field { desc = "0 decode error, 1 firewall region, 2 firewall no region, 3 protocol fault"; }
      CAUSE[3:2] = 0;
  field { desc = "the denying region (CAUSE 1)"; } REGION[7:4] = 0;
  field { desc = "manager index"; } MGR[11:8] = 0;
  field { desc = "subordinate index (CAUSE 1 and 2)"; } SUB[15:12] = 0;
  field { desc = "AXI ID at the manager port"; } MID[16+MGR_ID_W-1:16] = 0;
};

reg hk_flog_addr_r {
  name = "FLOG_ADDR";
  desc = "Record: AxADDR, 32 bits of it (the high word is 0 above ADDR_W).";
  field { sw = r; hw = w; } ADDR[31:0] = 0;
};

reg hk_flog_attr_r {
  name = "FLOG_ATTR";
  desc = "Record: AxLEN, AxSIZE, AxLOCK, AxPROT, AWATOP, failed permission, protocol fault.";
  default sw = r;
  default hw = w;
  field {} LEN[7:0] = 0;
  field {} SIZE[10:8] = 0;
  field {} LOCK[11:11] = 0;
  field {} PROT[14:12] = 0;
  field { desc = "AWATOP (0 for a read)"; } ATOP[21:16] = 0;
  field { desc = "CAUSE 1: 1 manager mask, 2 AxPROT[1], 3 AxPROT[0], 4 AxPROT[2] admission"; }
      PERM[26:24] = 0;
  field { desc = "CAUSE 3: 1 4 KB crossing at the port, 2 W beats not AWLEN+1, 3 4 KB at firewall"; }
      PROTO[30:28] = 0;
};

reg hk_flog_time_r {
  name = "FLOG_TIME";
  desc = "Record: fabric cycle (top_time) in which the event reached the log.";
  field { sw = r; hw = w; } TIME[31:0] = 0;
};

regfile hk_flog_rf #(longint MGR_ID_W = 8, longint NUM_SUB = 8, longint DEPTH = 16,
                     longint FW_REGIONS = 16, longint NUM_EVT = 43) {
  name = "FLOG";
  desc = "Fault log of decode errors and firewall denials, and the global firewall words.";

  reg {
    name = "FLOG_STATUS";
    default sw = r;
    default hw = w;
    field { desc = "records in the FIFO"; } COUNT[7:0] = 0;
    field { desc = "COUNT = FAULT_LOG_DEPTH"; } FULL[8:8] = 0;
    field { desc = "an event was lost since the last FLOG_CLEAR.LOST"; } OVF[16:16] = 0;
    field { desc = "the first-fault registers hold a record"; } FIRST_VALID[17:17] = 0;
  } FLOG_STATUS @ 0x00;

  reg {
    name = "FLOG_LOST";
    desc = "Events not logged since the last FLOG_CLEAR.LOST, saturating.";
    field { sw = r; hw = w; } LOST[31:0] = 0;
  } FLOG_LOST @ 0x04;

  reg {
    name = "FLOG_CLEAR";
    desc = "Write 1: LOST zeroes FLOG_LOST, OVF and FLOG_LOST_MAP0/1; FIRST empties the first-fault registers. Once FW_GLOBAL.SECURE_CFG is set, a write without a secure privileged PPROT is refused.";
    field { sw = w; hw = r; singlepulse; } LOST[0:0] = 0;
    field { sw = w; hw = r; singlepulse; } FIRST[1:1] = 0;
  } FLOG_CLEAR @ 0x08;

  reg {
    name = "FLOG_POP";
    desc = "A write (any value) removes the head record; ignored when the FIFO is empty. Once FW_GLOBAL.SECURE_CFG is set, a write without a secure privileged PPROT is refused.";
    field { sw = w; hw = r; swmod; } POP[31:0] = 0;
  } FLOG_POP @ 0x0C;

  hk_flog_info_r #(.MGR_ID_W(MGR_ID_W)) FLOG_HEAD_INFO @ 0x10;
  hk_flog_addr_r FLOG_HEAD_ADDR_LO @ 0x14;
  hk_flog_addr_r FLOG_HEAD_ADDR_HI @ 0x18;
  hk_flog_attr_r FLOG_HEAD_ATTR @ 0x1C;
  hk_flog_time_r FLOG_HEAD_TIME @ 0x20;
  hk_flog_info_r #(.MGR_ID_W(MGR_ID_W)) FLOG_FIRST_INFO @ 0x30;
  hk_flog_addr_r FLOG_FIRST_ADDR_LO @ 0x34;
  hk_flog_addr_r FLOG_FIRST_ADDR_HI @ 0x38;
  hk_flog_attr_r FLOG_FIRST_ATTR @ 0x3C;
  hk_flog_time_r FLOG_FIRST_TIME @ 0x40;

  reg {
    name = "FLOG_CFG";
    default sw = r;
    default hw = na;
    field { desc = "FIFO depth (HK_FAULT_LOG_DEPTH)"; } DEPTH[7:0] = DEPTH;
    field { desc = "firewall regions per subordinate"; } FW_REGIONS[15:8] = FW_REGIONS;
    field { desc = "event sources"; } NUM_EVT[23:16] = NUM_EVT;
  } FLOG_CFG @ 0x44;

  reg {
    name = "FLOG_LOST_MAP0";
    desc = "Bit e: an event of source e (0-31) was lost since the last FLOG_CLEAR.LOST.";
    field { sw = r; hw = w; } LOST[31:0] = 0;
  } FLOG_LOST_MAP0 @ 0x48;

  reg {
    name = "FLOG_LOST_MAP1";
    desc = "Bit e - 32: an event of source e (32 and up) was lost since the last FLOG_CLEAR.LOST.";
    field { sw = r; hw = w; } LOST[31:0] = 0;
  } FLOG_LOST_MAP1 @ 0x4C;

  reg {
    name = "FW_GLOBAL";
    desc = "Set-only firewall bits, cleared by reset only; writes refused once LOCK is set, or once SECURE_CFG is set without a secure privileged PPROT.";
    default sw = rw;
    default onwrite = woset;
    default hw = r;
    field { desc = "the firewall configuration is read-only"; } LOCK[0:0] = 0;
    field { desc = "firewall configuration writes need PPROT secure and privileged"; }
        SECURE_CFG[1:1] = 0;
  } FW_GLOBAL @ 0x80;

  reg {
    name = "FW_SUMMARY";
    desc = "Bit s: FW_STATUS.PENDING, OVERLAP and BAD of subordinate s.";
    default sw = r;
    default hw = w;
    field {} PENDING[NUM_SUB-1:0] = 0;
    field {} OVERLAP[8+NUM_SUB-1:8] = 0;
    field {} BAD[16+NUM_SUB-1:16] = 0;
  } FW_SUMMARY @ 0x84;
};
