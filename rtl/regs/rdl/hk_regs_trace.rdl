// Hickory-AXI register description: the transaction trace's block at 0x3100 - 0x33FF
// (Hickory-AXI registers, "Trace registers"; the trace unit page). Part of hk_regs.rdl. The
// commands, refusals and read side effects are in the register descriptions; the access types
// below are those that the register-map test checks.

regfile hk_trace_rf #(longint NUM_MGR = 8, longint NUM_SUB = 8, longint MGR_ID_W = 8,
                      longint ENTRIES = 512, longint PTR_W = 9) {
  name = "TRACE";
  desc = "Transaction trace: control, status, pointers, filter and the read window.";

  reg {
    name = "TRACE_CTRL";
    desc = "Mode; a write while ACTIVE or BUSY is refused (PSLVERR).";
    field { sw = rw; hw = r; desc = "0 = wrap, 1 = stop when full"; } MODE[0:0] = 0;
  } TRACE_CTRL @ 0x00;

  reg {
    name = "TRACE_CMD";
    desc = "Commands, one bit per write (several: PSLVERR); START refused while FULL, CLEAR while ACTIVE or BUSY; reads 0.";
    field { sw = w; hw = r; singlepulse; } START[0:0] = 0;
    field { sw = w; hw = r; singlepulse; } STOP[1:1] = 0;
    field { sw = w; hw = r; singlepulse; } CLEAR[2:2] = 0;
  } TRACE_CMD @ 0x04;

  reg {
    name = "TRACE_STATUS";
    field { sw = r; hw = w; desc = "the trace admits events"; } ACTIVE[0:0] = 0;
    field { sw = r; hw = w; desc = "admitted packets not yet written or dropped"; } BUSY[1:1] = 0;
    field { sw = r; hw = w; desc = "stop mode: the ring filled"; } FULL[2:2] = 0;
    field { sw = r; hw = w; desc = "the ring wrapped since CLEAR"; } WRAPPED[3:3] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "stopped because the ring filled"; }
        STOP_FULL[8:8] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "stopped by a trigger"; } STOP_TRIG[9:9] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "started by a trigger"; }
        START_TRIG[10:10] = 0;
  } TRACE_STATUS @ 0x08;

  reg {
    name = "TRACE_WR_PTR";
    field { sw = r; hw = w; desc = "index of the next entry written"; } PTR[PTR_W-1:0] = 0;
    field { sw = r; hw = w; desc = "the ring wrapped since CLEAR"; } WRAPPED[31:31] = 0;
  } TRACE_WR_PTR @ 0x0C;

  reg {
    name = "TRACE_RD_PTR";
    desc = "Entry of the read window; a value >= ENTRIES is refused (PSLVERR); a read of TRACE_DATA3 advances it.";
    field { sw = rw; hw = rw; } PTR[PTR_W-1:0] = 0;
  } TRACE_RD_PTR @ 0x10;

  reg {
    name = "TRACE_LOST";
    field { sw = r; hw = w; desc = "admitted events dropped since CLEAR, saturating"; }
        COUNT[31:0] = 0;
  } TRACE_LOST @ 0x14;

  reg {
    name = "TRACE_INFO";
    field { sw = r; hw = na; desc = "ring entries (0 = 65536)"; } ENTRIES[15:0] = ENTRIES % 65536;
    field { sw = r; hw = na; desc = "32-bit words per entry"; } WORDS[23:16] = 4;
    field { sw = r; hw = na; desc = "packet format version"; } VERSION[31:24] = 1;
  } TRACE_INFO @ 0x18;

  reg {
    name = "TRACE_TRIG";
    desc = "Trigger actions; START and STOP both set: the trigger stops the trace.";
    field { sw = rw; hw = r; desc = "a logged fault starts the trace"; } FAULT_START[0:0] = 0;
    field { sw = rw; hw = r; desc = "a logged fault stops the trace"; } FAULT_STOP[1:1] = 0;
    field { sw = rw; hw = r; desc = "a counter threshold starts the trace"; } PERF_START[4:4] = 0;
    field { sw = rw; hw = r; desc = "a counter threshold stops the trace"; } PERF_STOP[5:5] = 0;
  } TRACE_TRIG @ 0x20;

  reg {
    name = "FILT_CTRL";
    field { sw = rw; hw = r; desc = "record request packets"; } REQ_EN[0:0] = 1;
    field { sw = rw; hw = r; desc = "record response packets"; } RSP_EN[1:1] = 1;
    field { sw = rw; hw = r; desc = "record writes"; } WR_EN[2:2] = 1;
    field { sw = rw; hw = r; desc = "record reads"; } RD_EN[3:3] = 1;
    field { sw = rw; hw = r; desc = "responses: SLVERR and DECERR only"; } ERR_ONLY[4:4] = 0;
    field { sw = rw; hw = r; desc = "requests: address window on"; } ADDR_EN[5:5] = 0;
  } FILT_CTRL @ 0x40;

  reg {
    name = "FILT_MGR";
    field { sw = rw; hw = r; desc = "manager mask"; } MASK[NUM_MGR-1:0] = (1 << NUM_MGR) - 1;
  } FILT_MGR @ 0x44;

  reg {
    name = "FILT_SUB";
    field { sw = rw; hw = r; desc = "subordinate mask (requests)"; }
        MASK[NUM_SUB-1:0] = (1 << NUM_SUB) - 1;
    field { sw = rw; hw = r; desc = "decode-error requests"; } DERR[8:8] = 1;
  } FILT_SUB @ 0x48;

  reg {
    name = "FILT_ID";
    desc = "An ID passes when (ID & MASK) == (MATCH & MASK).";
    field { sw = rw; hw = r; } MATCH[MGR_ID_W-1:0] = 0;
    field { sw = rw; hw = r; } MASK[16+MGR_ID_W-1:16] = 0;
  } FILT_ID @ 0x4C;

  reg {
    name = "FILT_ADDR_LO";
    field { sw = rw; hw = r; desc = "address window low bound, bits 31:0"; } LO[31:0] = 0;
  } FILT_ADDR_LO @ 0x50;

  reg {
    name = "FILT_ADDR_LO_HI";
    field { sw = rw; hw = r; desc = "address window low bound, bits 39:32"; } LO_HI[7:0] = 0;
  } FILT_ADDR_LO_HI @ 0x54;

  reg {
    name = "FILT_ADDR_HI";
    field { sw = rw; hw = r; desc = "address window high bound (included), bits 31:0"; }
        HI[31:0] = 32'hFFFF_FFFF;
  } FILT_ADDR_HI @ 0x58;

  reg {
    name = "FILT_ADDR_HI_HI";
    field { sw = rw; hw = r; desc = "address window high bound, bits 39:32"; }
        HI_HI[7:0] = 8'hFF;
  } FILT_ADDR_HI_HI @ 0x5C;

  reg {
    name = "TRACE_DATA0";
    desc = "Word 0 of entry RD_PTR; the read loads the window register from the trace RAM (0 for an unwritten entry).";
    field { sw = r; hw = w; swacc = true; } WORD[31:0] = 0;
  } TRACE_DATA0 @ 0x80;

  reg {
    name = "TRACE_DATA1";
    desc = "Word 1 of the window register.";
    field { sw = r; hw = w; } WORD[31:0] = 0;
  } TRACE_DATA1 @ 0x84;

  reg {
    name = "TRACE_DATA2";
    desc = "Word 2 of the window register.";
    field { sw = r; hw = w; } WORD[31:0] = 0;
  } TRACE_DATA2 @ 0x88;

  reg {
    name = "TRACE_DATA3";
    desc = "Word 3 of the window register; the read advances RD_PTR when the window holds a written entry.";
    field { sw = r; hw = w; swacc = true; } WORD[31:0] = 0;
  } TRACE_DATA3 @ 0x8C;
};
