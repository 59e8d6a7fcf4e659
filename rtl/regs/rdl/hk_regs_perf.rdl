// Hickory-AXI register description: the performance monitor (Hickory-AXI registers,
// "Performance monitor registers"; the performance monitor's unit page). Part of hk_regs.rdl.
// Counter registers read the live counters; a write with all four byte strobes loads the
// counter (other strobes: ignored), so they are read-write here. CYC_IDLE is derived
// (ELAPSED - CYC_ARB - CYC_XFER) and read-only.

reg hk_perf_cnt_r {
  desc = "Live 32-bit counter; a write with all byte strobes loads it.";
  field { sw = rw; hw = rw; } COUNT[31:0] = 0;
};

regfile hk_perf_grp_rf #(longint ID_W = 9, longint BND_W = 40) {
  name = "PERF_GRP";
  desc = "Performance counter group: binding, filter, histogram and counters.";

  reg {
    name = "GRP_CTRL";
    field { sw = rw; hw = r; desc = "the group counts"; } EN[0:0] = 0;
    field { sw = rw; hw = r; desc = "0 read, 1 write"; } DIR[1:1] = 0;
    field { sw = rw; hw = r; desc = "0 manager port, 1 subordinate port"; } SUB[2:2] = 0;
    field { sw = rw; hw = r; desc = "port index (PORT mod BIND must be the group's index mod BIND)"; }
        PORT[6:4] = 0;
    field { sw = rw; hw = r; desc = "filter: 0 none, 1 ID range, 2 AxQOS range, 3 address window"; }
        FLT_MODE[9:8] = 0;
  } GRP_CTRL @ 0x00;

  reg {
    name = "GRP_STATUS";
    field { sw = r; hw = w; desc = "the binding names no source of this group"; } BAD_PORT[0:0] = 0;
  } GRP_STATUS @ 0x04;

  reg {
    name = "GRP_OVF";
    desc = "Overflow flags: bit k for counter k (offset 0x40 + 4k), bit 17 for LAT_SUM; bit 0 (CYC_IDLE, derived) reads 0.";
    default sw = rw;
    default onwrite = woclr;
    default hw = w;
    field {} CNT[16:1] = 0;
    field {} LAT_SUM[17:17] = 0;
    field {} HIST[29:20] = 0;
  } GRP_OVF @ 0x08;

  reg {
    name = "FLT_ID";
    field { sw = rw; hw = r; } ID_LO[ID_W-1:0] = 0;
    field { sw = rw; hw = r; } ID_HI[16+ID_W-1:16] = (1 << ID_W) - 1;
  } FLT_ID @ 0x10;

  reg {
    name = "FLT_QOS";
    field { sw = rw; hw = r; } QOS_LO[3:0] = 0;
    field { sw = rw; hw = r; } QOS_HI[11:8] = 15;
  } FLT_QOS @ 0x14;

  reg {
    name = "FLT_ADDR_BASE_LO";
    field { sw = rw; hw = r; } BASE[31:0] = 0;
  } FLT_ADDR_BASE_LO @ 0x18;

  reg {
    name = "FLT_ADDR_BASE_HI";
    desc = "Window base bits [BND_W-1:32]; BND_W = max(ADDR_W, 33).";
    field { sw = rw; hw = r; } BASE[BND_W-33:0] = 0;
  } FLT_ADDR_BASE_HI @ 0x1C;

  reg {
    name = "FLT_ADDR_LIMIT_LO";
    field { sw = rw; hw = r; } LIMIT[31:0] = 32'hFFFF_FFFF;
  } FLT_ADDR_LIMIT_LO @ 0x20;

  reg {
    name = "FLT_ADDR_LIMIT_HI";
    desc = "Window limit bits [BND_W-1:32], inclusive.";
    field { sw = rw; hw = r; } LIMIT[BND_W-33:0] = (1 << (BND_W - 32)) - 1;
  } FLT_ADDR_LIMIT_HI @ 0x24;

  reg {
    name = "HIST_CFG";
    field { sw = rw; hw = r; desc = "bin 1 starts at 2**SHIFT cycles; bin j at 2**(SHIFT+j-1)"; }
        SHIFT[3:0] = 0;
  } HIST_CFG @ 0x28;

  reg {
    name = "CYC_IDLE";
    desc = "Derived: ELAPSED - CYC_ARB - CYC_XFER (modulo 2**32); writes are ignored.";
    field { sw = r; hw = w; } COUNT[31:0] = 0;
  } CYC_IDLE @ 0x40;
  hk_perf_cnt_r CYC_ARB @ 0x44;
  hk_perf_cnt_r CYC_XFER @ 0x48;
  hk_perf_cnt_r TXNS @ 0x4C;
  hk_perf_cnt_r TXN_BEATS @ 0x50;
  hk_perf_cnt_r STALL_ADDR @ 0x54;
  hk_perf_cnt_r STALL_DATA @ 0x58;
  hk_perf_cnt_r STALL_ARB @ 0x5C;
  hk_perf_cnt_r STALL_WORDER @ 0x60;
  hk_perf_cnt_r STALL_REMAP @ 0x64;
  hk_perf_cnt_r STALL_ROB @ 0x68;
  hk_perf_cnt_r STALL_QOS @ 0x6C;
  hk_perf_cnt_r STALL_FW @ 0x70;
  hk_perf_cnt_r SLOT_OWN_USED @ 0x74;
  hk_perf_cnt_r SLOT_OWN_UNUSED @ 0x78;
  hk_perf_cnt_r SLOT_OTHER_USED @ 0x7C;
  hk_perf_cnt_r LAT_COUNT @ 0x80;
  hk_perf_cnt_r LAT_SUM_LO @ 0x84;

  reg {
    name = "LAT_SUM_HI";
    desc = "The latency sum [47:32]; a write with all byte strobes loads it.";
    field { sw = rw; hw = rw; } SUM[15:0] = 0;
  } LAT_SUM_HI @ 0x88;

  reg {
    name = "LAT_MINMAX";
    desc = "Minimum and maximum latency; a write with all byte strobes loads both.";
    field { sw = rw; hw = rw; } MIN[15:0] = 16'hFFFF;
    field { sw = rw; hw = rw; } MAX[31:16] = 0;
  } LAT_MINMAX @ 0x8C;

  hk_perf_cnt_r HIST[10] @ 0x90 += 4;
};

regfile hk_perf_glb_rf #(longint PERF_GROUPS = 16, longint PERF_BIND = 8) {
  name = "PERF";
  desc = "Performance monitor: global control and status.";

  reg {
    name = "PERF_CTRL";
    field { sw = rw; hw = r; desc = "1 = counting started"; } RUN[0:0] = 0;
    field {
      sw = rw;
      hw = rw;
      desc = "1 = counting suspended (also set on an overflow when FREEZE_ON_OVF = 1)";
    } FREEZE[1:1] = 0;
    field { sw = rw; hw = r; desc = "1 = counters saturate, 0 = counters wrap"; } SAT[2:2] = 0;
    field { sw = rw; hw = r; desc = "an overflow sets FREEZE"; } FREEZE_ON_OVF[3:3] = 0;
  } PERF_CTRL @ 0x00;

  reg {
    name = "PERF_CMD";
    desc = "Commands; reads 0; bit 0 is reserved (no effect).";
    field { sw = w; hw = r; singlepulse; desc = "clear the counters and the flags"; }
        CLEAR[1:1] = 0;
  } PERF_CMD @ 0x04;

  reg {
    name = "PERF_STATUS";
    field { sw = r; hw = w; desc = "RUN = 1 and FREEZE = 0"; } COUNTING[0:0] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "FREEZE was set by an overflow"; }
        OVF_FROZEN[1:1] = 0;
    field { sw = rw; onwrite = woclr; hw = w; desc = "ELAPSED overflowed"; } ELAPSED_OVF[2:2] = 0;
  } PERF_STATUS @ 0x08;

  reg {
    name = "PERF_OVF";
    field { sw = r; hw = w; desc = "bit g: GRP_OVF of group g is not zero"; }
        GROUPS[PERF_GROUPS-1:0] = 0;
  } PERF_OVF @ 0x0C;

  reg {
    name = "PERF_INFO";
    field { sw = r; hw = na; desc = "counter groups"; } GROUPS[7:0] = PERF_GROUPS;
    field { sw = r; hw = na; desc = "histogram bins between HIST_0 and HIST_9"; } BINS[15:8] = 8;
    field { sw = r; hw = na; desc = "counter width"; } CNT_W[23:16] = 32;
    field { sw = r; hw = na; desc = "source binding: group g reaches the ports p with p mod BIND = g mod BIND"; }
        BIND[31:24] = PERF_BIND;
  } PERF_INFO @ 0x10;

  hk_perf_cnt_r ELAPSED @ 0x14;

  reg {
    name = "PERF_THR_SEL";
    desc = "Counter threshold trigger: the counter whose overflow pulses it (performance monitor page, \"Counter threshold trigger\").";
    default sw = rw;
    default hw = r;
    field { desc = "group"; } GRP[3:0] = 0;
    field { desc = "counter: the group's counter at offset 0x40 + 4 CNT (GRP_OVF bit CNT)"; } CNT[12:8] = 0;
    field { desc = "1 = the trigger is armed"; } EN[31:31] = 0;
  } PERF_THR_SEL @ 0x20;

  reg {
    name = "PERF_THR_STATUS";
    field { sw = rw; onwrite = woclr; hw = w; desc = "the threshold trigger pulsed"; } HIT[0:0] = 0;
  } PERF_THR_STATUS @ 0x28;
};
