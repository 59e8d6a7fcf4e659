// Hickory-AXI register description: the QoS regulator block of one manager (Hickory-AXI
// registers, "QoS regulator registers"; the QoS regulator unit page). Part of hk_regs.rdl.

reg hk_qos_rate_r {
  name = "QOS_RATE";
  desc = "Tokens per fabric cycle, unsigned fixed point: [23:16] integer, [15:0] fraction in 1/65536.";
  field { sw = rw; hw = r; } FRAC[15:0] = 0;
  field { sw = rw; hw = r; } INT[23:16] = 0;
};

reg hk_qos_level_r {
  name = "QOS_LEVEL";
  desc = "Token bucket level (signed, sign-extended).";
  field { sw = r; hw = w; } LEVEL[31:0] = 0;
};

regfile hk_qos_rf {
  name = "QOS";
  desc = "QoS regulator of one manager port.";

  reg {
    name = "QOS_CTRL";
    default sw = rw;
    default hw = r;
    field { desc = "read byte bucket enable"; } RD_BYTES_EN[0:0] = 0;
    field { desc = "read transaction bucket enable"; } RD_TXNS_EN[1:1] = 0;
    field { desc = "read outstanding limit enable"; } RD_OUT_EN[2:2] = 0;
    field { desc = "read latency elevation enable"; } RD_LAT_EN[3:3] = 0;
    field { desc = "read AxQOS override enable"; } RD_OVR_EN[4:4] = 0;
    field { desc = "write byte bucket enable"; } WR_BYTES_EN[8:8] = 0;
    field { desc = "write transaction bucket enable"; } WR_TXNS_EN[9:9] = 0;
    field { desc = "write outstanding limit enable"; } WR_OUT_EN[10:10] = 0;
    field { desc = "write latency elevation enable"; } WR_LAT_EN[11:11] = 0;
    field { desc = "write AxQOS override enable"; } WR_OVR_EN[12:12] = 0;
  } QOS_CTRL @ 0x00;

  reg {
    name = "QOS_STATUS";
    field { sw = rw; onwrite = woclr; hw = w;
            desc = "a read elevation started; clearing it re-arms the QOS interrupt"; }
        RD_ELEV_START[0:0] = 0;
    field { sw = rw; onwrite = woclr; hw = w;
            desc = "a write elevation started; clearing it re-arms the QOS interrupt"; }
        WR_ELEV_START[1:1] = 0;
    default sw = r;
    default hw = w;
    field { desc = "read AxQOS elevation on"; } RD_ELEVATED[4:4] = 0;
    field { desc = "write AxQOS elevation on"; } WR_ELEVATED[5:5] = 0;
    field { desc = "read elevation level"; } RD_LEVEL[11:8] = 0;
    field { desc = "write elevation level"; } WR_LEVEL[15:12] = 0;
    field { desc = "read byte bucket enabled with rate 0 (not limiting)"; } RD_BYTES_RATE0[16:16] = 0;
    field { desc = "read transaction bucket enabled with rate 0"; } RD_TXNS_RATE0[17:17] = 0;
    field { desc = "read limit enabled with value 0 (acts as 1)"; } RD_OUT_LIMIT0[18:18] = 0;
    field { desc = "write byte bucket enabled with rate 0"; } WR_BYTES_RATE0[20:20] = 0;
    field { desc = "write transaction bucket enabled with rate 0"; } WR_TXNS_RATE0[21:21] = 0;
    field { desc = "write limit enabled with value 0 (acts as 1)"; } WR_OUT_LIMIT0[22:22] = 0;
  } QOS_STATUS @ 0x04;

  reg {
    name = "QOS_OUT_LIMIT";
    desc = "Outstanding limits (reads include atomics with read data).";
    field { sw = rw; hw = r; } RD_LIMIT[7:0] = 0;
    field { sw = rw; hw = r; } WR_LIMIT[23:16] = 0;
  } QOS_OUT_LIMIT @ 0x08;

  reg {
    name = "QOS_OUT_COUNT";
    desc = "Transactions outstanding at the regulator.";
    field { sw = r; hw = w; } RD_COUNT[7:0] = 0;
    field { sw = r; hw = w; } WR_COUNT[23:16] = 0;
  } QOS_OUT_COUNT @ 0x0C;

  hk_qos_rate_r QOS_RD_BYTES_RATE @ 0x10;
  reg {
    name = "QOS_RD_BYTES_DEPTH";
    field { sw = rw; hw = r; desc = "read byte bucket depth in bytes"; } DEPTH[19:0] = 0;
  } QOS_RD_BYTES_DEPTH @ 0x14;
  hk_qos_rate_r QOS_RD_TXNS_RATE @ 0x18;
  reg {
    name = "QOS_RD_TXNS_DEPTH";
    field { sw = rw; hw = r; desc = "read transaction bucket depth"; } DEPTH[7:0] = 0;
  } QOS_RD_TXNS_DEPTH @ 0x1C;
  hk_qos_rate_r QOS_WR_BYTES_RATE @ 0x20;
  reg {
    name = "QOS_WR_BYTES_DEPTH";
    field { sw = rw; hw = r; desc = "write byte bucket depth in bytes"; } DEPTH[19:0] = 0;
  } QOS_WR_BYTES_DEPTH @ 0x24;
  hk_qos_rate_r QOS_WR_TXNS_RATE @ 0x28;
  reg {
    name = "QOS_WR_TXNS_DEPTH";
    field { sw = rw; hw = r; desc = "write transaction bucket depth"; } DEPTH[7:0] = 0;
  } QOS_WR_TXNS_DEPTH @ 0x2C;

  reg {
    name = "QOS_LAT_TARGET";
    desc = "Latency targets in fabric cycles.";
    field { sw = rw; hw = r; } RD_TARGET[15:0] = 0;
    field { sw = rw; hw = r; } WR_TARGET[31:16] = 0;
  } QOS_LAT_TARGET @ 0x30;

  reg {
    name = "QOS_LAT_CFG";
    field {
      sw = rw;
      hw = r;
      desc = "window of 2^WIN_LOG2 cycles; reads back as written; values below 4 act as 4, above 16 as 16";
    } WIN_LOG2[4:0] = 10;
    field { sw = rw; hw = r; desc = "moving-average shift"; } AVG_SHIFT[10:8] = 0;
  } QOS_LAT_CFG @ 0x34;

  reg {
    name = "QOS_ELEV";
    desc = "Elevation levels: minimum (start) and maximum.";
    field { sw = rw; hw = r; } RD_ELEV_MIN[3:0] = 0;
    field { sw = rw; hw = r; } RD_ELEV_MAX[7:4] = 0;
    field { sw = rw; hw = r; } WR_ELEV_MIN[11:8] = 0;
    field { sw = rw; hw = r; } WR_ELEV_MAX[15:12] = 0;
  } QOS_ELEV @ 0x38;

  reg {
    name = "QOS_OVR";
    desc = "AxQOS override values (used with RD_OVR_EN / WR_OVR_EN).";
    field { sw = rw; hw = r; } RD_OVR[3:0] = 0;
    field { sw = rw; hw = r; } WR_OVR[7:4] = 0;
  } QOS_OVR @ 0x3C;

  hk_qos_level_r QOS_RD_BYTES_LEVEL @ 0x40;
  hk_qos_level_r QOS_RD_TXNS_LEVEL @ 0x44;
  hk_qos_level_r QOS_WR_BYTES_LEVEL @ 0x48;
  hk_qos_level_r QOS_WR_TXNS_LEVEL @ 0x4C;

  reg {
    name = "QOS_RD_LAT_AVG";
    desc = "Read moving average of latency minus target (signed, saturated to 32 bits).";
    field { sw = r; hw = w; } AVG[31:0] = 0;
  } QOS_RD_LAT_AVG @ 0x50;

  reg {
    name = "QOS_WR_LAT_AVG";
    desc = "Write moving average of latency minus target (signed, saturated to 32 bits).";
    field { sw = r; hw = w; } AVG[31:0] = 0;
  } QOS_WR_LAT_AVG @ 0x54;
};
