// Hickory-AXI register description: the firewall block of one subordinate port at 0x1000 +
// 0x200 x s (Hickory-AXI registers, "Firewall registers"; the firewall and fault log page).
// Part of hk_regs.rdl. "Shadow" registers are loaded into the firewall by a commit.

regfile hk_fw_region_rf #(longint NUM_FMGR = 9) {
  name = "REGION";
  desc = "Shadow: one region of 4 KB pages, its permissions and AxPROT admission.";

  reg {
    name = "REGION_BASE";
    desc = "Shadow: first page, address bits [43:12].";
    field { sw = rw; hw = r; } PAGE[31:0] = 0;
  } BASE @ 0x0;

  reg {
    name = "REGION_LIMIT";
    desc = "Shadow: last page (inclusive), address bits [43:12].";
    field { sw = rw; hw = r; } PAGE[31:0] = 0;
  } LIMIT @ 0x4;

  reg {
    name = "REGION_PERM";
    desc = "Shadow: bit m of RD_MASK / WR_MASK: fabric manager m may read / write.";
    field { sw = rw; hw = r; } RD_MASK[NUM_FMGR-1:0] = 0;
    field { sw = rw; hw = r; } WR_MASK[16+NUM_FMGR-1:16] = 0;
  } PERM @ 0x8;

  reg {
    name = "REGION_CTRL";
    desc = "Shadow: enable and AxPROT admission.";
    default sw = rw;
    default hw = r;
    field { desc = "the region takes part in the check"; } EN[0:0] = 0;
    field { desc = "admits AxPROT[1] = 0 (secure)"; } ADM_SECURE[1:1] = 0;
    field { desc = "admits AxPROT[1] = 1 (non-secure)"; } ADM_NONSECURE[2:2] = 0;
    field { desc = "admits AxPROT[0] = 1 (privileged)"; } ADM_PRIV[3:3] = 0;
    field { desc = "admits AxPROT[0] = 0 (unprivileged)"; } ADM_UNPRIV[4:4] = 0;
    field { desc = "admits AxPROT[2] = 0 (data)"; } ADM_DATA[5:5] = 0;
    field { desc = "admits AxPROT[2] = 1 (instruction)"; } ADM_INSTR[6:6] = 0;
  } CTRL @ 0xC;
};

regfile hk_fw_rf #(longint NUM_FMGR = 9, longint FW_REGIONS = 16, longint ADDR_W = 40) {
  name = "FW";
  desc = "Address firewall of one subordinate port.";

  reg {
    name = "FW_CTRL";
    field { sw = rw; hw = r; desc = "shadow: 1 = an address in no enabled region is allowed; reset FW_RESET_ALLOW (1 in both shipped configurations)"; }
        DEFAULT_ALLOW[0:0] = 1;
  } FW_CTRL @ 0x000;

  reg {
    name = "FW_COMMIT";
    desc = "A write with bit 0 = 1 starts a commit (refused while PENDING); reads 0.";
    field { sw = w; hw = r; singlepulse; } COMMIT[0:0] = 0;
  } FW_COMMIT @ 0x004;

  reg {
    name = "FW_STATUS";
    field { sw = r; hw = w; desc = "a commit is started and its commit point not reached"; }
        PENDING[0:0] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "set in the cycle after a commit point"; }
        COMMIT_DONE[1:1] = 0;
    field { sw = r; hw = w; desc = "the table in force has overlapping enabled regions"; }
        OVERLAP[2:2] = 0;
    field { sw = r; hw = w; desc = "the table in force has a bad region"; } BAD[3:3] = 0;
  } FW_STATUS @ 0x008;

  reg {
    name = "FW_OVERLAP_MAP";
    field { sw = r; hw = w; desc = "bit r: region r overlaps another enabled region"; }
        MAP[FW_REGIONS-1:0] = 0;
  } FW_OVERLAP_MAP @ 0x00C;

  reg {
    name = "FW_BAD_MAP";
    field { sw = r; hw = w; desc = "bit r: region r is bad"; } MAP[FW_REGIONS-1:0] = 0;
  } FW_BAD_MAP @ 0x010;

  reg {
    name = "FW_CFG";
    default sw = r;
    default hw = na;
    field { desc = "regions"; } REGIONS[7:0] = FW_REGIONS;
    field { desc = "address width"; } ADDR_W[15:8] = ADDR_W;
    field { desc = "fabric managers (manager ports and the debug manager)"; } NUM_FMGR[23:16] = NUM_FMGR;
  } FW_CFG @ 0x014;

  hk_fw_region_rf #(.NUM_FMGR(NUM_FMGR)) REGION[FW_REGIONS] @ 0x100 += 0x10;
};
