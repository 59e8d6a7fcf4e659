// Hickory-AXI register description: the performance monitor (Hickory-AXI registers,
// "Performance monitor registers"; the performance monitor's unit page). Part of hk_regs.rdl.
// Counter registers read the snapshot copies; a write loads the live counter and shows only in
// the next snapshot, so they are read-only here (a write never changes what a read returns).

reg hk_perf_cnt_r {
  desc = "Snapshot copy of a 32-bit counter; a write loads the live counter.";
  field { sw = r; hw = w; } COUNT[31:0] = 0;
};

regfile hk_perf_grp_rf {
  name = "PERF_GRP";
  desc = "Performance counter group: binding, filter, histogram and counters.";

  reg {
    name = "GRP_CTRL";
    field { sw = rw; hw = r; desc = "the group counts"; } EN[0:0] = 0;
    field { sw = rw; hw = r; desc = "0 read, 1 write"; } DIR[1:1] = 0;
    field { sw = rw; hw = r; desc = "0 manager port, 1 subordinate port"; } SUB[2:2] = 0;
    field { sw = rw; hw = r; desc = "port index"; } PORT[6:4] = 0;
    field { sw = rw; hw = r; desc = "filter: 0 none, 1 ID range, 2 AxQOS range, 3 address window"; }
        FLT_MODE[9:8] = 0;
  } GRP_CTRL @ 0x00;

  reg {
    name = "GRP_STATUS";
    field { sw = r; hw = w; desc = "PORT names no port of kind SUB"; } BAD_PORT[0:0] = 0;
    field { sw = r; hw = w; desc = "HIST_CFG.BIN_W = 0"; } BAD_BIN[1:1] = 0;
  } GRP_STATUS @ 0x04;

  reg {
    name = "GRP_OVF";
    desc = "Overflow flags: bit k for counter k (offset 0x40 + 4k), bit 17 for LAT_SUM.";
    default sw = rw;
    default onwrite = woclr;
    default hw = w;
    field {} CNT[16:0] = 0;
    field {} LAT_SUM[17:17] = 0;
    field {} HIST[29:20] = 0;
  } GRP_OVF @ 0x08;

  reg {
    name = "FLT_ID";
    field { sw = rw; hw = r; } ID_LO[15:0] = 0;
    field { sw = rw; hw = r; } ID_HI[31:16] = 16'hFFFF;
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
    field { sw = rw; hw = r; } BASE[31:0] = 0;
  } FLT_ADDR_BASE_HI @ 0x1C;

  reg {
    name = "FLT_ADDR_LIMIT_LO";
    field { sw = rw; hw = r; } LIMIT[31:0] = 32'hFFFF_FFFF;
  } FLT_ADDR_LIMIT_LO @ 0x20;

  reg {
    name = "FLT_ADDR_LIMIT_HI";
    field { sw = rw; hw = r; } LIMIT[31:0] = 32'hFFFF_FFFF;
  } FLT_ADDR_LIMIT_HI @ 0x24;

  reg {
    name = "HIST_CFG";
    field { sw = rw; hw = r; desc = "bin width in cycles"; } BIN_W[15:0] = 8;
    field { sw = rw; hw = r; desc = "lower bound of bin 0"; } BIN_BASE[31:16] = 0;
  } HIST_CFG @ 0x28;

  hk_perf_cnt_r CYC_IDLE @ 0x40;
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
    desc = "Snapshot copy of the latency sum [47:32]; a write loads the live sum.";
    field { sw = r; hw = w; } SUM[15:0] = 0;
  } LAT_SUM_HI @ 0x88;

  reg {
    name = "LAT_MINMAX";
    desc = "Snapshot copies of the minimum and maximum latency; a write loads the live values.";
    field { sw = r; hw = w; } MIN[15:0] = 16'hFFFF;
    field { sw = r; hw = w; } MAX[31:16] = 0;
  } LAT_MINMAX @ 0x8C;

  hk_perf_cnt_r HIST_UNDER @ 0x90;
  hk_perf_cnt_r HIST[8] @ 0x94 += 4;
  hk_perf_cnt_r HIST_OVER @ 0xB4;
};

regfile hk_perf_glb_rf #(longint PERF_GROUPS = 16) {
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
    desc = "Commands; reads 0.";
    field { sw = w; hw = r; singlepulse; desc = "copy all groups into the snapshot copies"; }
        SNAPSHOT[0:0] = 0;
    field { sw = w; hw = r; singlepulse; desc = "clear the live counters and the flags"; }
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
    field { sw = r; hw = na; desc = "histogram bins between the underflow and overflow bins"; }
        BINS[15:8] = 8;
    field { sw = r; hw = na; desc = "counter width"; } CNT_W[23:16] = 32;
  } PERF_INFO @ 0x10;

  hk_perf_cnt_r ELAPSED @ 0x14;

  reg {
    name = "SNAP_TIME";
    desc = "Time base in the cycle of the last snapshot request.";
    field { sw = r; hw = w; } TIME[31:0] = 0;
  } SNAP_TIME @ 0x18;

  reg {
    name = "PERF_THR_SEL";
    desc = "Counter threshold trigger: the live counter watched (performance monitor page, \"Counter threshold trigger\").";
    default sw = rw;
    default hw = r;
    field { desc = "group"; } GRP[3:0] = 0;
    field { desc = "counter: the group's counter register at offset 0x40 + 4 CNT"; } CNT[12:8] = 0;
    field { desc = "1 = the trigger is armed"; } EN[31:31] = 0;
  } PERF_THR_SEL @ 0x20;

  reg {
    name = "PERF_THR_VAL";
    desc = "Counter threshold trigger: the threshold.";
    field { sw = rw; hw = r; } VALUE[31:0] = 0;
  } PERF_THR_VAL @ 0x24;

  reg {
    name = "PERF_THR_STATUS";
    field { sw = rw; onwrite = woclr; hw = w; desc = "the threshold trigger pulsed"; } HIT[0:0] = 0;
  } PERF_THR_STATUS @ 0x28;
};
