// Hickory-AXI test perf_thr: the performance monitor's counter threshold trigger, an overflow
// after a software preload (performance monitor page, "Counter threshold trigger", "Counters,
// width and overflow"; trace page: the trace's trigger input trig_perf). Every expected value
// comes from the model (hk_perf_thr_model inside hk_perf_model): every overflow of the selected
// counter must give exactly one pulse on the trace's trig_perf input four cycles after its
// event, and no pulse comes otherwise.
// Sequence: the registers' reset values and read-back (fields stored as written, byte strobes,
// HIT W1C, 0x3024 (formerly PERF_THR_VAL) answers PSLVERR), all with EN = 0; two rounds, one
// with TXN_BEATS in wrap mode, one with CYC_XFER in saturate mode, of a group bound to a
// manager port and direction that the binding rule allows: with the monitor stopped the counter
// is preloaded N below its overflow (2**32 - N, or 2**32 - 1 - N saturating), the trigger
// enabled, the trace armed to start on it; traffic until the model's counter overflows: one
// pulse, HIT set, the trace started (START_TRIG); HIT cleared by writing 1; more traffic gives no
// further pulse; the trace armed to stop on the trigger and the counter preloaded again: one
// pulse at its overflow, the trace stopped (STOP_TRIG, HK_IRQ_TRACE), the ring decoded against
// the events between the two pulses. Then EN = 0 with an overflow: no pulse; selections that
// name no overflow (CNT 0, 18, 19, 30, 31, a GRP at or above the group count) with the group's
// counters preloaded to overflow: no pulse, the fields read back as written; last a counter
// that exists: one pulse (the bad selections would have pulsed).
class hk_test_perf_thr extends hk_test_mon_base;
  localparam int unsigned SETTLE = hk_perf_thr_model::PULSE_LAG + 8;
  localparam longint unsigned TOP = 64'h1_0000_0000;
  int unsigned g_sel;
  int unsigned k_sel;
  int unsigned m_sel;
  bit wr_sel;

  function new();
    super.new("perf_thr");
    max_cycles = 400_000;
    // Minima from the body: the trace matched between the two pulses of each round.
    min_trace_pkts = 2;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Threshold registers
  // ------------------------------------------------------------------------------------------
  static function bit [31:0] sel_val(int unsigned g, int unsigned k, bit en);
    bit [31:0] v;
    v = '0;
    v[hk_perf_map::THR_GRP_LSB+:4] = 4'(g);
    v[hk_perf_map::THR_CNT_LSB+:5] = 5'(k);
    v[hk_perf_map::THR_EN] = en;
    return v;
  endfunction

  task thr_sel(int unsigned g, int unsigned k, bit en);
    pe.perf_wr(hk_perf_map::PERF_THR_SEL, sel_val(g, k, en));
  endtask

  task thr_check(string what);
    pe.perf_check(hk_perf_map::PERF_THR_SEL, {what, ": PERF_THR_SEL"});
    pe.perf_check(hk_perf_map::PERF_THR_STATUS, {what, ": PERF_THR_STATUS"});
  endtask

  task hit_clear(string what);
    pe.perf_wr(hk_perf_map::PERF_THR_STATUS, 32'h1);
    pe.perf_check(hk_perf_map::PERF_THR_STATUS, {what, ": PERF_THR_STATUS after writing 1"});
  endtask

  // The model's overflows of the selected counter since n0: n expected; the model pairs each
  // with its pulse (its own error otherwise), and the pulses seen since p0 must be n.
  task expect_pulses(longint unsigned n0, longint unsigned p0, int unsigned n, string what);
    wait_cycles(SETTLE);
    if (pe.pm.thr.n_due - n0 != 64'(n))
      error($sformatf(
            "%s: the model counted %0d overflow(s) of the selected counter, the test expected %0d",
            what,
            pe.pm.thr.n_due - n0,
            n
            ));
    if (pe.pm.thr.n_pulses - p0 != 64'(n))
      error($sformatf(
            "%s: %0d pulse(s) on the trace's trig_perf input, expected %0d",
            what,
            pe.pm.thr.n_pulses - p0,
            n
            ));
  endtask

  // Preloads counter k of group g (monitor stopped) so that its overflow comes after n more
  // events (units of the counter: beats for TXN_BEATS).
  task preload(int unsigned g, int unsigned k, int unsigned n);
    longint unsigned v;
    v = pe.pm.sat() ? TOP - 1 - 64'(n) : TOP - 64'(n);
    pe.perf_wr(hk_perf_map::cnt_addr(g, k), 32'(v));
  endtask
  // ------------------------------------------------------------------------------------------
  // Trace
  // ------------------------------------------------------------------------------------------
  task check_status(bit active, bit stop_trig, bit start_trig, string what);
    bit [31:0] st;
    pe.trace_status(st);
    if (st[hk_perf_map::TS_ACTIVE] != active || st[hk_perf_map::TS_STOP_TRIG] != stop_trig ||
        st[hk_perf_map::TS_START_TRIG] != start_trig)
      error($sformatf(
            "%s: TRACE_STATUS 0x%08h, expected ACTIVE %0d STOP_TRIG %0d START_TRIG %0d",
            what,
            st,
            active,
            stop_trig,
            start_trig
            ));
  endtask

  task irq_check(bit x, string what);
    bit [31:0] d;
    bit err;
    pe.rd(hk_perf_map::IRQ_STATUS, d, err);
    if (d[hk_perf_map::IRQ_TRACE] != x)
      error($sformatf(
            "%s: IRQ_STATUS bit %0d is %0d", what, hk_perf_map::IRQ_TRACE, d[hk_perf_map::IRQ_TRACE]
            ));
    if (x) pe.wr_ok(hk_perf_map::IRQ_STATUS, 32'd1 << hk_perf_map::IRQ_TRACE);
  endtask

  // ------------------------------------------------------------------------------------------
  // Traffic
  // ------------------------------------------------------------------------------------------
  // Traffic on the bound port and some on every manager, in batches, until the model counts
  // an overflow of the selected counter since n0 (or of counter k of group g, for the
  // selections that name none); returns 0 when it does not within the batches.
  task traffic_until_ovf(longint unsigned n0, output bit ok, input int g = -1, input int k = -1);
    ok = 1'b0;
    for (int unsigned b = 0; b < 60; b++) begin
      if (g < 0 ? pe.pm.thr.n_due > n0 : pe.pm.grp[g].ovf[k]) begin
        ok = 1'b1;
        return;
      end
      for (int unsigned i = 0; i < 4; i++) env.send(rand_txn(m_sel, wr_sel, decerr_pct));
      send_random(1);
      env.wait_idle(drain_cycles);
    end
    ok = (g < 0) ? pe.pm.thr.n_due > n0 : pe.pm.grp[g].ovf[k];
  endtask

  // ------------------------------------------------------------------------------------------
  // Parts
  // ------------------------------------------------------------------------------------------
  task reset_and_readback();
    bit [31:0] v;
    thr_check("reset values");
    pe.perf_wr(hk_perf_map::PERF_THR_SEL, 32'h7FFF_FFFF);
    thr_check("PERF_THR_SEL all ones but EN");
    v = $urandom;
    v[hk_perf_map::THR_EN] = 1'b0;
    pe.perf_wr(hk_perf_map::PERF_THR_SEL, v);
    thr_check("PERF_THR_SEL random, EN = 0");
    pe.perf_wr(hk_perf_map::PERF_THR_SEL, 32'h0000_0000, 4'b0010);
    thr_check("PERF_THR_SEL, byte strobe 1");
    pe.perf_wr(hk_perf_map::PERF_THR_STATUS, 32'hFFFF_FFFF);
    thr_check("PERF_THR_STATUS written with ones while HIT = 0");
    pe.perf_wr(hk_perf_map::PERF_FORMER_THR_VAL, $urandom);
    pe.perf_check(hk_perf_map::PERF_FORMER_THR_VAL, "0x3024 (formerly PERF_THR_VAL)");
    thr_sel(0, 0, 1'b0);
    thr_check("cleared");
  endtask

  // Group and port: a random group, and a manager port that the binding rule gives it.
  function void pick();
    g_sel = $urandom % pe.pm.n_grp;
    m_sel = $urandom % hk_dv_cfg::num_mgr;
    if (hk_perf_map::perf_bind() > 1) begin
      m_sel = g_sel % hk_perf_map::perf_bind();
      if (m_sel >= hk_dv_cfg::num_mgr) m_sel = 0;
      g_sel = m_sel;
    end
    wr_sel = chance(50);
  endfunction

  task overflow_round(int unsigned r, int unsigned k, bit sat);
    bit ok;
    longint unsigned n0;
    longint unsigned p0;
    string what;
    pick();
    k_sel = k;
    what = $sformatf(
        "round %0d (%s of group %0d, manager %0d %s, %s)",
        r,
        hk_perf_map::cnt_name(
            k
        ),
        g_sel,
        m_sel,
        wr_sel ? "write" : "read",
        sat ? "saturate" : "wrap"
    );
    thr_sel(0, 0, 1'b0);
    pe.perf_ctrl(1'b0, 1'b0, sat);
    pe.grp_wr(g_sel, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(1'b1, 1'b0, m_sel, wr_sel, 0
              ));
    pe.perf_cmd(1'b0, 1'b1);
    pe.perf_ctrl(1'b1, 1'b0, sat);
    // Some traffic first, then the preload with the monitor stopped.
    send_random(2);
    env.wait_idle(drain_cycles);
    pe.perf_ctrl(1'b0, 1'b0, sat);
    pe.trace_cmd(hk_perf_map::TCMD_CLEAR);
    pe.wr_ok(hk_perf_map::TRACE_TRIG, 32'h0000_0010);
    preload(g_sel, k_sel, urange(24, 96));
    thr_sel(g_sel, k_sel, 1'b1);
    n0 = pe.pm.thr.n_due;
    p0 = pe.pm.thr.n_pulses;
    pe.perf_ctrl(1'b1, 1'b0, sat);
    expect_pulses(n0, p0, 0, {what, ", preloaded"});
    thr_check({what, ", armed"});
    check_status(1'b0, 1'b0, 1'b0, {what, ", armed"});
    traffic_until_ovf(n0, ok);
    if (!ok) begin
      error($sformatf(
            "%s: the counter did not overflow (%0d)", what, pe.pm.grp[g_sel].live_word(k_sel)));
      return;
    end
    expect_pulses(n0, p0, 1, {what, ", counter overflowed"});
    $display("HK_INFO %s: %s: overflow in cycle %0d, pulse in cycle %0d", name, what,
             pe.pm.thr.last_due, pe.pm.thr.last_pulse);
    thr_check({what, ", after the overflow"});
    check_status(1'b1, 1'b0, 1'b1, {what, ", after the overflow"});
    hit_clear(what);
    // Further counting (from 0, or at all ones): no pulse.
    send_random(2);
    env.wait_idle(drain_cycles);
    expect_pulses(n0, p0, 1, {what, ", counting on after the overflow"});
    thr_check({what, ", counting on after the overflow"});
    // The trace stops on the trigger; a second preload.
    pe.wr_ok(hk_perf_map::TRACE_TRIG, 32'h0000_0020);
    pe.perf_ctrl(1'b0, 1'b0, sat);
    preload(g_sel, k_sel, urange(8, 32));
    pe.perf_ctrl(1'b1, 1'b0, sat);
    traffic_until_ovf(n0 + 1, ok);
    if (!ok) error($sformatf("%s: the counter did not overflow after the second preload", what));
    expect_pulses(n0, p0, 2, {what, ", second preload"});
    thr_check({what, ", second preload"});
    check_status(1'b0, 1'b1, 1'b1, {what, ", second preload"});
    irq_check(1'b1, {what, ", second preload"});
    hit_clear({what, ", second preload"});
    pe.trace_wait_idle();
    dec.read_ring();
    dec.check();
    if (dec.n_matched == 0) error({what, ": nothing traced between the two threshold pulses"});
    pe.wr_ok(hk_perf_map::TRACE_STATUS, 32'h0000_0600);
    check_status(1'b0, 1'b0, 1'b0, {what, ", sticky bits cleared"});
    pe.perf_ctrl(1'b1, 1'b0, 1'b0);
  endtask

  // EN = 0: an overflow of the selected counter does not pulse.
  task disabled();
    bit ok;
    longint unsigned p0;
    pe.wr_ok(hk_perf_map::TRACE_TRIG, 32'h0);
    pe.perf_ctrl(1'b0);
    pe.grp_wr(g_sel, hk_perf_map::GRP_OVF, 32'hFFFF_FFFF);
    preload(g_sel, k_sel, 8);
    thr_sel(g_sel, k_sel, 1'b0);
    p0 = pe.pm.thr.n_pulses;
    pe.perf_ctrl(1'b1);
    traffic_until_ovf(0, ok, g_sel, k_sel);
    if (!ok) error("EN = 0: the counter did not overflow");
    wait_cycles(SETTLE);
    if (pe.pm.thr.n_pulses != p0) error("EN = 0: a threshold pulse at an overflow");
    thr_check("EN = 0");
  endtask

  // Selections that name no overflow, the group's counters preloaded to overflow: no pulse;
  // then a counter that exists: one.
  task bad_selections();
    int unsigned gs[$];
    int unsigned ks[$];
    longint unsigned n0;
    longint unsigned p0;
    bit ok;
    if (pe.pm.n_grp < 16) begin
      gs.push_back(pe.pm.n_grp + ($urandom % (16 - pe.pm.n_grp)));
      ks.push_back(k_sel);
    end
    gs.push_back(g_sel);
    ks.push_back(0);
    gs.push_back(g_sel);
    ks.push_back(18);
    gs.push_back(g_sel);
    ks.push_back(19);
    gs.push_back(g_sel);
    ks.push_back(30);
    gs.push_back(g_sel);
    ks.push_back(31);
    n0 = pe.pm.thr.n_due;
    p0 = pe.pm.thr.n_pulses;
    foreach (gs[i]) begin
      string what;
      what = $sformatf("GRP %0d CNT %0d", gs[i], ks[i]);
      pe.perf_ctrl(1'b0);
      pe.grp_wr(g_sel, hk_perf_map::GRP_OVF, 32'hFFFF_FFFF);
      preload(g_sel, k_sel, 4);
      thr_sel(gs[i], ks[i], 1'b1);
      pe.perf_ctrl(1'b1);
      traffic_until_ovf(0, ok, g_sel, k_sel);
      expect_pulses(n0, p0, 0, what);
      thr_check(what);
    end
    pe.perf_ctrl(1'b0);
    pe.grp_wr(g_sel, hk_perf_map::GRP_OVF, 32'hFFFF_FFFF);
    preload(g_sel, k_sel, 4);
    thr_sel(g_sel, k_sel, 1'b1);
    pe.perf_ctrl(1'b1);
    traffic_until_ovf(n0, ok);
    expect_pulses(n0, p0, 1, "a counter that exists");
    thr_check("a counter that exists");
    hit_clear("a counter that exists");
    thr_sel(0, 0, 1'b0);
  endtask

  virtual task body();
    env.profile_random(30);
    pe.wr_ok(hk_perf_map::IRQ_STATUS, 32'h0000_FFFF);
    reset_and_readback();
    overflow_round(0, hk_perf_map::C_TXN_BEATS, 1'b0);
    overflow_round(1, hk_perf_map::C_XFER, 1'b1);
    disabled();
    bad_selections();
    $display("HK_INFO %s: %0d threshold pulses", name, pe.pm.thr.n_pulses);
  endtask
endclass
