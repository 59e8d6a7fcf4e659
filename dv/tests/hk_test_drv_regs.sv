// Hickory-AXI test drv_regs: the C driver's configuration calls that drv_smoke does not make,
// against the RTL through the DPI-C bridge (registers chapter: "QoS regulator registers",
// "Arbiter registers", "Interrupts", "Fault log and firewall global registers"). Every access is
// checked by the models (hk_drv_bridge's header); the test also checks the register words that
// the driver wrote, read back by the program, against the encodings of the registers chapter
// (the test's own values, not the driver's), and the return codes:
// - a regulator: byte and transaction buckets for reads (both enabled), a byte bucket for
//   writes (transaction rate 0: off), a read outstanding limit of 3 (write limit 0: off), a
//   write latency target of 200 cycles with window 2^8, shift 2 and elevation levels 1 to 3;
//   QOS_CTRL, the rates, depths, OUT_LIMIT, LAT_TARGET, LAT_CFG and ELEV read back as encoded;
//   no elevation start;
// - an arbiter: AxQOS priority on (ARB_CTRL = 1) and a send limit of 300 beats for fabric
//   manager 1 (ARB_SEND_LIMIT_0 bits [27:16]);
// - the interrupt enables: FAULT and TRACE on, then FAULT off: IRQ_ENABLE reads the TRACE bit;
// - refused calls: a frame longer than the slot table, a slot owner that is no fabric manager
//   and a counter group that does not exist return HK_E_ARG;
// - hk_fw_lock returns HK_OK, FW_GLOBAL reads LOCK, and hk_fw_program then returns HK_E_LOCKED.
// A few random transactions run before, so that the scoreboard has something to compare.
class hk_test_drv_regs extends hk_test_drv_smoke;
  localparam int unsigned STEP_REGS = 5;
  localparam int HK_E_ARG = -4;
  localparam int HK_E_LOCKED = -5;

  function new();
    super.new("drv_regs");
    max_cycles = 1_000_000;
  endfunction

  task expect_word(bit [31:0] v, bit [31:0] x, string what);
    if (v != x) error($sformatf("%s reads 0x%08h, expected 0x%08h", what, v, x));
  endtask

  virtual task body();
    int rc;
    bit [31:0] x[13];
    string nm[13];
    drv = new(env, pe);
    env.profile_random(30);
    send_random(4);
    env.wait_idle(drain_cycles);
    // INIT only to set up the program's device; its checks are drv_smoke's.
    drv.run_step(STEP_INIT, rc);
    drv.set_param(0, 0);
    drv.set_param(1, 0);
    drv.run_step(STEP_REGS, rc);
    expect_rc(rc, "the REGS step");
    // QOS_CTRL: RD_BYTES_EN, RD_TXNS_EN, RD_OUT_EN; WR_BYTES_EN, WR_LAT_EN.
    x = '{
        32'h0000_0907,
        32'h0001_8000,
        32'd4096,
        32'h0000_2000,
        32'd8,
        32'h0002_0000,
        32'd2048,
        32'd0,
        32'd0,
        32'h0000_0003,
        32'h00C8_0000,
        32'h0000_0208,
        32'h0000_3100
    };
    nm = '{
        "QOS_CTRL",
        "QOS_RD_BYTES_RATE",
        "QOS_RD_BYTES_DEPTH",
        "QOS_RD_TXNS_RATE",
        "QOS_RD_TXNS_DEPTH",
        "QOS_WR_BYTES_RATE",
        "QOS_WR_BYTES_DEPTH",
        "QOS_WR_TXNS_RATE",
        "QOS_WR_TXNS_DEPTH",
        "QOS_OUT_LIMIT",
        "QOS_LAT_TARGET",
        "QOS_LAT_CFG",
        "QOS_ELEV"
    };
    for (int i = 0; i < 13; i++) expect_word(drv.take(), x[i], nm[i]);
    expect_word(drv.take(), 0, "hk_qos_take_elev_start");
    expect_rc(int'(drv.take()), "hk_arb_set_send_limit");
    expect_word(drv.take(), 32'h1, "ARB_CTRL");
    expect_word(drv.take(), 32'(300) << 16, "ARB_SEND_LIMIT_0");
    expect_word(drv.take(), 32'h40, "IRQ_ENABLE");
    for (int i = 0; i < 3; i++) begin
      int v;
      v = int'(drv.take());
      if (v != HK_E_ARG)
        error($sformatf("refused call %0d returned %0d, expected %0d (HK_E_ARG)", i, v, HK_E_ARG));
    end
    expect_rc(int'(drv.take()), "hk_fw_lock");
    rc = int'(drv.take());
    if (rc != HK_E_LOCKED)
      error($sformatf("hk_fw_program after the lock returned %0d, expected %0d", rc, HK_E_LOCKED));
    expect_word(drv.take(), 32'h1, "FW_GLOBAL");
    if (drv.res_pos != drv.n_results())
      error($sformatf("REGS returned %0d words, %0d read", drv.n_results(), drv.res_pos));
  endtask
endclass
