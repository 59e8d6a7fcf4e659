// Hickory-AXI test perf_thr: the performance monitor's counter threshold trigger (performance
// monitor page, "Counter threshold trigger"; registers chapter, "Performance monitor registers";
// trace page, "Ring, modes, start and stop": the trace's trigger input trig_perf). Every
// expected value comes from the model (hk_perf_thr_model inside hk_perf_model): it compares the
// selected counter's model value every cycle, and every pulse on the trace's trig_perf input must
// follow a crossing or a re-arm of the model within the page's lag window, one to one.
// Sequence: the three registers' reset values and read-back (fields stored as written, byte
// strobes, HIT W1C), all with EN = 0; two rounds, one with TXN_BEATS, one with CYC_XFER, of a
// group bound to a random manager port and direction: a threshold a random distance above the
// counter, the trace armed to start on the threshold trigger, traffic until the model's
// counter passes it: one pulse within the window, HIT set, the trace started (START_TRIG); HIT
// cleared by writing 1; more traffic gives no further pulse; the trace armed to stop on the
// trigger and PERF_THR_VAL written below the counter (in the second round with the monitor
// stopped): one pulse at the first comparison, the trace stopped (STOP_TRIG, HK_IRQ_TRACE), the
// ring decoded against the events between the two pulses. Then EN = 0 with a crossing and a
// threshold below the counter: no pulse; a GRP at or above the group count and CNT 18, 19, 30
// and 31 with the threshold 0: no pulse, the fields read back as written; last the threshold 0
// on a counter that exists: one pulse (the bad selections would have pulsed).
class hk_test_perf_thr extends hk_test_mon_base;
  localparam int unsigned SETTLE = hk_perf_thr_model::WINDOW + 8;
  int unsigned g_sel;
  int unsigned k_sel;

  function new();
    super.new("perf_thr");
    max_cycles = 400_000;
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

  task thr_val(bit [31:0] t);
    pe.perf_wr(hk_perf_map::PERF_THR_VAL, t);
  endtask

  task thr_check(string what);
    pe.perf_check(hk_perf_map::PERF_THR_SEL, {what, ": PERF_THR_SEL"});
    pe.perf_check(hk_perf_map::PERF_THR_VAL, {what, ": PERF_THR_VAL"});
    pe.perf_check(hk_perf_map::PERF_THR_STATUS, {what, ": PERF_THR_STATUS"});
  endtask

  task hit_clear(string what);
    pe.perf_wr(hk_perf_map::PERF_THR_STATUS, 32'h1);
    pe.perf_check(hk_perf_map::PERF_THR_STATUS, {what, ": PERF_THR_STATUS after writing 1"});
  endtask

  // The model's crossings (and re-arms) since n0: n expected; the model pairs each with a pulse
  // within the window (its own error otherwise), and the pulses seen since p0 must be n.
  task expect_pulses(longint unsigned n0, longint unsigned p0, int unsigned n, string what);
    wait_cycles(SETTLE);
    if (pe.pm.thr.n_due - n0 != 64'(n))
      error($sformatf(
            "%s: the model counted %0d crossing(s) of the threshold, the test expected %0d",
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

  function bit [31:0] live();
    return pe.pm.grp[g_sel].live_word(k_sel);
  endfunction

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
  // Traffic on the bound port (manager m, direction wr) and some on every manager, in batches,
  // until the model's selected counter reaches t; returns 0 when it does not within the batches.
  task traffic_until(int unsigned m, bit wr, bit [31:0] t, output bit ok);
    ok = 1'b0;
    for (int unsigned b = 0; b < 60; b++) begin
      if (live() >= t) begin
        ok = 1'b1;
        return;
      end
      for (int unsigned i = 0; i < 4; i++) env.send(rand_txn(m, wr, decerr_pct));
      send_random(1);
      env.wait_idle(drain_cycles);
    end
    ok = live() >= t;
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
    pe.perf_wr(hk_perf_map::PERF_THR_VAL, $urandom);
    thr_check("PERF_THR_VAL random");
    pe.perf_wr(hk_perf_map::PERF_THR_VAL, 32'hA5C3_5A3C, 4'b0101);
    thr_check("PERF_THR_VAL, byte strobes 0101");
    pe.perf_wr(hk_perf_map::PERF_THR_SEL, 32'h0000_0000, 4'b0010);
    thr_check("PERF_THR_SEL, byte strobe 1");
    pe.perf_wr(hk_perf_map::PERF_THR_STATUS, 32'hFFFF_FFFF);
    thr_check("PERF_THR_STATUS written with ones while HIT = 0");
    thr_sel(0, 0, 1'b0);
    thr_val(32'd0);
    thr_check("cleared");
  endtask

  task crossing_round(int unsigned r, int unsigned k);
    int unsigned m;
    bit wr;
    bit [31:0] t;
    bit ok;
    longint unsigned n0;
    longint unsigned p0;
    string what;
    g_sel = $urandom % pe.pm.n_grp;
    k_sel = k;
    m = $urandom % hk_dv_cfg::num_mgr;
    wr = chance(50);
    what = $sformatf("round %0d (%s of group %0d, manager %0d ", r, hk_perf_map::cnt_name(k), g_sel,
                     m);
    if (wr) what = {what, "write)"};
    else what = {what, "read)"};
    thr_sel(0, 0, 1'b0);
    pe.perf_ctrl(1'b0);
    pe.grp_wr(g_sel, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(1'b1, 1'b0, m, wr, 0));
    pe.perf_cmd(1'b0, 1'b1);
    pe.perf_ctrl(1'b1);
    // Some traffic first, so the threshold does not start from 0.
    send_random(2);
    env.wait_idle(drain_cycles);
    // The trace starts on the threshold trigger.
    pe.trace_cmd(hk_perf_map::TCMD_CLEAR);
    pe.wr_ok(hk_perf_map::TRACE_TRIG, 32'h0000_0010);
    n0 = pe.pm.thr.n_due;
    p0 = pe.pm.thr.n_pulses;
    t  = live() + 32'(urange(24, 96));
    thr_val(t);
    thr_sel(g_sel, k_sel, 1'b1);
    expect_pulses(n0, p0, 0, {what, ", armed below the threshold"});
    thr_check({what, ", armed"});
    check_status(1'b0, 1'b0, 1'b0, {what, ", armed"});
    // Traffic until the model's counter passes the threshold.
    traffic_until(m, wr, t, ok);
    if (!ok) begin
      error($sformatf("%s: the counter did not reach %0d (%0d)", what, t, live()));
      return;
    end
    expect_pulses(n0, p0, 1, {what, ", counter past the threshold"});
    $display("HK_INFO %s: %s: threshold %0d crossed in cycle %0d, pulse in cycle %0d (lag %0d)",
             name, what, t, pe.pm.thr.last_due, pe.pm.thr.last_pulse, pe.pm.thr.last_lag);
    thr_check({what, ", after the crossing"});
    check_status(1'b1, 1'b0, 1'b1, {what, ", after the crossing"});
    hit_clear(what);
    // Further counting above the threshold: no pulse.
    traffic_until(m, wr, live() + 32'd16, ok);
    expect_pulses(n0, p0, 1, {what, ", counting on above the threshold"});
    thr_check({what, ", counting on above the threshold"});
    // The trace stops on the trigger; re-arm with a threshold below the counter.
    pe.wr_ok(hk_perf_map::TRACE_TRIG, 32'h0000_0020);
    if (r[0]) pe.perf_ctrl(1'b0);
    env.wait_idle(drain_cycles);
    thr_val(live() - 32'(urange(1, 16)));
    expect_pulses(n0, p0, 2, {what, ", re-armed below the counter"});
    thr_check({what, ", re-armed below the counter"});
    check_status(1'b0, 1'b1, 1'b1, {what, ", re-armed below the counter"});
    irq_check(1'b1, {what, ", re-armed below the counter"});
    hit_clear({what, ", re-armed"});
    pe.trace_wait_idle();
    dec.read_ring();
    dec.check();
    if (dec.n_matched == 0) error({what, ": nothing traced between the two threshold pulses"});
    pe.wr_ok(hk_perf_map::TRACE_STATUS, 32'h0000_0600);
    check_status(1'b0, 1'b0, 1'b0, {what, ", sticky bits cleared"});
    pe.perf_ctrl(1'b1);
  endtask

  // EN = 0: neither a crossing nor a threshold below the counter pulses.
  task disabled();
    bit [31:0] t;
    bit ok;
    longint unsigned n0;
    longint unsigned p0;
    int unsigned m;
    bit wr;
    pe.wr_ok(hk_perf_map::TRACE_TRIG, 32'h0);
    m  = pe.pm.grp[g_sel].port();
    wr = pe.pm.grp[g_sel].dir_wr();
    n0 = pe.pm.thr.n_due;
    p0 = pe.pm.thr.n_pulses;
    t  = live() + 32'd20;
    thr_val(t);
    thr_sel(g_sel, k_sel, 1'b0);
    traffic_until(m, wr, t, ok);
    if (!ok) error($sformatf("EN = 0: the counter did not reach %0d (%0d)", t, live()));
    expect_pulses(n0, p0, 0, "EN = 0, counter past the threshold");
    thr_val(32'd0);
    expect_pulses(n0, p0, 0, "EN = 0, threshold 0");
    thr_check("EN = 0");
  endtask

  // Selections that name no counter, threshold 0: no pulse; then a counter that exists: one.
  task bad_selections();
    int unsigned gs[$];
    int unsigned ks[$];
    longint unsigned n0;
    longint unsigned p0;
    if (pe.pm.n_grp < 16) begin
      gs.push_back(pe.pm.n_grp + ($urandom % (16 - pe.pm.n_grp)));
      ks.push_back(k_sel);
      gs.push_back(15);
      ks.push_back(hk_perf_map::C_XFER);
    end
    gs.push_back(g_sel);
    ks.push_back(18);
    gs.push_back(g_sel);
    ks.push_back(19);
    gs.push_back(g_sel);
    ks.push_back(30);
    gs.push_back(g_sel);
    ks.push_back(31);
    thr_val(32'd0);
    n0 = pe.pm.thr.n_due;
    p0 = pe.pm.thr.n_pulses;
    foreach (gs[i]) begin
      string what;
      what = $sformatf("GRP %0d CNT %0d, threshold 0", gs[i], ks[i]);
      thr_sel(gs[i], ks[i], 1'b1);
      send_random(2);
      env.wait_idle(drain_cycles);
      expect_pulses(n0, p0, 0, what);
      thr_check(what);
    end
    thr_sel(g_sel, k_sel, 1'b1);
    expect_pulses(n0, p0, 1, "a counter that exists, threshold 0");
    thr_check("a counter that exists, threshold 0");
    hit_clear("a counter that exists, threshold 0");
    thr_sel(0, 0, 1'b0);
  endtask

  virtual task body();
    env.profile_random(30);
    pe.wr_ok(hk_perf_map::IRQ_STATUS, 32'h0000_FFFF);
    reset_and_readback();
    crossing_round(0, hk_perf_map::C_TXN_BEATS);
    crossing_round(1, hk_perf_map::C_XFER);
    disabled();
    bad_selections();
    $display("HK_INFO %s: %0d threshold pulses, %0d of them crossings at the page's cycle", name,
             pe.pm.thr.n_pulses, pe.pm.thr.n_cross_ok);
  endtask
endclass
