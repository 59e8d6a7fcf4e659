// Hickory-AXI register description: the outstanding-transaction snapshot at 0x4000
// (Hickory-AXI registers, "Snapshot registers"; the snapshot page). Part of hk_regs.rdl.

regfile hk_snap_mgr_rf #(longint RID_ENTRIES = 16) {
  name = "SNAP_MGR";
  desc = "One fabric manager's outstanding-transaction state: totals, reorder occupancy and ages captured by SNAP_CMD.CAPTURE; remapper table entries read live.";

  reg {
    name = "SNAP_OUT";
    desc = "Captured: the remappers' in-flight totals in the capture cycle.";
    default sw = r;
    default hw = w;
    field { desc = "reads in flight (the read remapper's total)"; } RD[7:0] = 0;
    field { desc = "writes in flight (the write remapper's total)"; } WR[23:16] = 0;
  } SNAP_OUT @ 0x00;

  reg {
    name = "SNAP_ROB";
    desc = "Captured: the reorder occupancy in the capture cycle.";
    default sw = r;
    default hw = w;
    field { desc = "read reorder buffer: fabric beats allocated"; } RD_BEATS[15:0] = 0;
    field { desc = "write-response reorder table: B responses held"; } WR_HELD[23:16] = 0;
  } SNAP_ROB @ 0x04;

  reg {
    name = "SNAP_AGE_RD";
    desc = "Captured: cycles from the acceptance of the oldest read in flight in the capture cycle to that cycle; 0 when none or while SNAP_STATUS.SCAN = 1; saturates.";
    field { sw = r; hw = w; } AGE[31:0] = 0;
  } SNAP_AGE_RD @ 0x08;

  reg {
    name = "SNAP_AGE_WR";
    desc = "Captured: cycles from the acceptance of the oldest write in flight in the capture cycle to that cycle; 0 when none or while SNAP_STATUS.SCAN = 1; saturates.";
    field { sw = r; hw = w; } AGE[31:0] = 0;
  } SNAP_AGE_WR @ 0x0C;

  reg hk_snap_entry_r {
    name = "SNAP_ENTRY";
    desc = "Live: one ID-remapper table entry in the cycle after the request; 0 when not in use.";
    default sw = r;
    default hw = w;
    field { desc = "transactions in flight on the entry"; } COUNT[7:0] = 0;
    field { desc = "manager ID (AXI ID at the manager port)"; } MID[15:8] = 0;
    field { desc = "destination subordinate index"; } DEST[19:16] = 0;
    field { desc = "destination is the decode-error responder"; } DEST_ERR[20:20] = 0;
    field { desc = "the entry is in use"; } VALID[31:31] = 0;
  };
  hk_snap_entry_r SNAP_RD_ENTRY[RID_ENTRIES] @ 0x40 += 4;
  hk_snap_entry_r SNAP_WR_ENTRY[RID_ENTRIES] @ 0x80 += 4;
};

regfile hk_snap_rf #(longint NUM_FMGR = 9, longint RID_ENTRIES = 16) {
  name = "SNAP";
  desc = "Outstanding-transaction snapshot of every fabric manager.";

  reg {
    name = "SNAP_CMD";
    desc = "A write with bit 0 = 1 captures every manager's totals, reorder occupancy and time in one cycle and starts the age scan; reads 0.";
    field { sw = w; hw = r; singlepulse; } CAPTURE[0:0] = 0;
  } SNAP_CMD @ 0x000;

  reg {
    name = "SNAP_STATUS";
    field { sw = r; hw = w; desc = "a capture has been taken since reset"; } VALID[0:0] = 0;
    field { sw = r; hw = w; desc = "the age scan of the last capture runs: SNAP_AGE_RD and SNAP_AGE_WR read 0"; } SCAN[1:1] = 0;
  } SNAP_STATUS @ 0x004;

  reg {
    name = "SNAP_TIME";
    desc = "The time base (fabric cycles) in the capture cycle.";
    field { sw = r; hw = w; } TIME[31:0] = 0;
  } SNAP_TIME @ 0x008;

  hk_snap_mgr_rf #(.RID_ENTRIES(RID_ENTRIES)) MGR[NUM_FMGR] @ 0x100 += 0x100;
};
