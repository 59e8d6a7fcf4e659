// Hickory-AXI register description: the arbiter block of one subordinate port (Hickory-AXI
// registers, "Arbiter registers"; the arbiter unit page). Part of hk_regs.rdl.

regfile hk_arb_rf #(longint NUM_FMGR = 9, longint ARB_SLOTS = 64) {
  name = "ARB";
  desc = "Two-level arbiter of one subordinate port (AW and AR).";

  reg {
    name = "ARB_CTRL";
    field { sw = rw; hw = r; desc = "1 = AxQOS priority on the second level"; } QOS_EN[0:0] = 0;
  } ARB_CTRL @ 0x00;

  reg {
    name = "ARB_FRAME_LEN";
    desc = "Shadow: frame length in slots, 0 to ARB_SLOTS; 0 = TDMA off.";
    field { sw = rw; hw = r; } FRAME_LEN[6:0] = 0;
  } ARB_FRAME_LEN @ 0x04;

  reg {
    name = "ARB_SLOT_LEN";
    desc = "Shadow: slot length in fabric clock cycles minus 1.";
    field { sw = rw; hw = r; } SLOT_LEN[7:0] = 7;
  } ARB_SLOT_LEN @ 0x08;

  reg {
    name = "ARB_COMMIT";
    desc = "A write with bit 0 = 1 requests the swap of the shadow registers; reads 0.";
    field { sw = w; hw = r; singlepulse; } COMMIT[0:0] = 0;
  } ARB_COMMIT @ 0x0C;

  reg {
    name = "ARB_STATUS";
    field { sw = rw; onwrite = woclr; hw = w; desc = "both channels have swapped"; }
        SWAP_DONE[0:0] = 0;
    field { sw = r; hw = w; desc = "a swap is requested and not yet done"; } PENDING[1:1] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "the last commit had ARB_FRAME_LEN > ARB_SLOTS"; }
        BAD_FRAME[2:2] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "the last commit had a slot value above NUM_FMGR (no such manager)"; }
        BAD_SLOT[3:3] = 0;
  } ARB_STATUS @ 0x10;

  reg {
    name = "ARB_IRQ_EN";
    field { sw = rw; hw = r; } SWAP_DONE[0:0] = 0;
    field { sw = rw; hw = r; } BAD_FRAME[2:2] = 0;
    field { sw = rw; hw = r; } BAD_SLOT[3:3] = 0;
  } ARB_IRQ_EN @ 0x14;

  reg {
    name = "ARB_SEND_LIMIT";
    desc = "Send limits in beats of fabric managers 2k and 2k+1; 0 and 1: one grant per sequence.";
    field { sw = rw; hw = r; } LIMIT_EVEN[11:0] = 0;
    field { sw = rw; hw = r; } LIMIT_ODD[27:16] = 0;
  } ARB_SEND_LIMIT[(NUM_FMGR + 1) / 2] @ 0x20 += 4;

  reg {
    name = "ARB_SLOT";
    desc = "Shadow: slots 8k to 8k+7, 4 bits each: 0 = unreserved, m + 1 = reserved for fabric manager m.";
    field { sw = rw; hw = r; } SLOT0[3:0] = 0;
    field { sw = rw; hw = r; } SLOT1[7:4] = 0;
    field { sw = rw; hw = r; } SLOT2[11:8] = 0;
    field { sw = rw; hw = r; } SLOT3[15:12] = 0;
    field { sw = rw; hw = r; } SLOT4[19:16] = 0;
    field { sw = rw; hw = r; } SLOT5[23:20] = 0;
    field { sw = rw; hw = r; } SLOT6[27:24] = 0;
    field { sw = rw; hw = r; } SLOT7[31:28] = 0;
  } ARB_SLOT[ARB_SLOTS / 8] @ 0x40 += 4;
};
