// Hickory-AXI arbitration test base: shared stimulus and checks of the arbiter tests.
// - A target subordinate port at the fabric width and clock (smartnic-main: subordinate 4,
//   packet-buffer SRAM 0; bringup-min: subordinate 0; +HK_ARB_SUB=<s> overrides), so that a
//   grant's beats at the port are fabric beats and the frame's beats are the port's.
// - Saturation: the target subordinate takes at most sat_out reads and sat_out writes at a time
//   (2, or 1 in bringup-min with its 4 outstanding transactions per manager; zero latency, no
//   backpressure otherwise), so its address channels, not its data channels,
//   are the bottleneck and every manager's next request waits at the arbiter; feeders keep
//   feed_depth reads and writes of each fed manager in flight. Every burst moves burst_beats
//   full-width beats at the target port (narrower managers send more, wider fewer, beats of
//   their own width, Modifiable so that a width converter packs them into the same fabric
//   beats).
// - hk_arb_counter observes the target port; shares are counted over the grants decided in
//   whole frames (arbiter page, "Share under saturation": the frame counts fabric cycles, a
//   saturated port decides a grant of B beats every B cycles) and compared with hk_arb_model's
//   prediction for the programmed table, within the requirement's 2 percentage points. A share
//   is always checked: a window that the model cannot predict (shares that depend on the
//   unknown phase of the port's admissions against the frame) fails the test.
// Frames per share window: +HK_ARB_FRAMES=<n> (default frames_default).
virtual class hk_test_arb_base extends hk_test_base;
  localparam int unsigned MAX_MGR = hk_arb_table::MAX_MGR;
  localparam int CH_R = hk_arb_counter::CH_R;
  localparam int CH_W = hk_arb_counter::CH_W;
  localparam real SHARE_TOL = 0.02;  // requirements: 25% +- 2% of the beats

  int unsigned target;
  int unsigned burst_beats;
  int unsigned sat_out;
  int unsigned feed_depth;
  int unsigned frames;
  int unsigned frames_default;
  int unsigned frames_short;  // frames of the cases beyond the requirement's (CI length)
  bit frames_given;  // +HK_ARB_FRAMES given: every case runs that many
  hk_arb_counter cnt;
  hk_arb_prog prog;

  // Feeders: per manager, reads and writes on or off, and their AxQOS.
  bit feed_rd[MAX_MGR];
  bit feed_wr[MAX_MGR];
  bit [3:0] qos[MAX_MGR];
  int unsigned mgr_beats[MAX_MGR];  // beats at the target port per burst of manager m
  bit feeding;
  longint unsigned n_fed_rd[MAX_MGR];
  longint unsigned n_fed_wr[MAX_MGR];
  bit [15:0] next_id[MAX_MGR];
  longint unsigned next_ofs[MAX_MGR];

  function new(string test_name);
    super.new(test_name);
    target = (hk_dv_cfg::num_mgr > 2) ? 4 : 0;
    void'($value$plusargs("HK_ARB_SUB=%d", target));
    burst_beats = 8;
    // Two at a time keep the data channels busy; with few outstanding transactions per manager
    // (bringup-min: 4) the pipeline behind the arbiter (subordinate-port slice, the one in
    // service, the one completing) would hold all of a manager's transactions, so one.
    sat_out = (hk_dv_cfg::max_out_rd >= 16 && hk_dv_cfg::max_out_wr >= 16) ? 2 : 1;
    feed_depth = 40;
    frames_default = 50;
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      feed_rd[m] = 1'b0;
      feed_wr[m] = 1'b0;
      qos[m] = 4'd0;
      mgr_beats[m] = 0;
    end
  endfunction

  virtual function void configure();
    frames = frames_default;
    frames_given = $value$plusargs("HK_ARB_FRAMES=%d", frames);
    if (frames_given || frames_short == 0 || frames_short > frames) frames_short = frames;
    if (target >= hk_dv_cfg::num_sub) begin
      error($sformatf("target subordinate %0d does not exist", target));
      target = 0;
    end
    if (hk_dv_cfg::sub_port_data_w[target] != hk_dv_cfg::data_w ||
        hk_dv_cfg::sub_port_async[target])
      error($sformatf("target subordinate %0d is not at the fabric width and clock", target));
    env.profile_quiet();
    env.sub_cfg[target].max_out_rd = sat_out;
    env.sub_cfg[target].max_out_wr = sat_out;
  endfunction

  // After build (run() calls configure() before env.build()): the observer and the programmer.
  virtual task run();
    $display("HK_INFO %s: start", name);
    env = new();
    configure();
    env.build();
    env.start();
    cnt  = new(target);
    prog = new(env);
    fork
      cnt.run();
    join_none
    reset_dut(reset_cycles);
    body();
    stop_feeding();
    env.wait_idle(drain_cycles);
    cnt.end_check();
    if (cnt.n_errors != 0) n_errors += cnt.n_errors;
    env.end_checks(min_rd, min_wr, min_beats);
    env.report_perf();
    report();
  endtask

  // Few outstanding transactions per manager (bringup-min: 4).
  function bit few_out();
    return hk_dv_cfg::max_out_rd < 16 || hk_dv_cfg::max_out_wr < 16;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------------------------------
  // A burst of manager m that moves burst_beats (or mgr_beats[m]) full-width beats at the target
  // port.
  function hk_axi_txn arb_txn(int unsigned m, bit is_write);
    int unsigned bytes;
    int unsigned beats;
    int k;
    bit [63:0] addr;
    hk_axi_txn t;
    bytes = ((mgr_beats[m] != 0) ? mgr_beats[m] : burst_beats) * hk_dv_cfg::sub_bytes(target);
    beats = bytes / hk_dv_cfg::mgr_bytes(m);
    if (beats == 0) beats = 1;
    if (beats > 256) begin
      error($sformatf("manager %0d needs %0d beats for %0d bytes", m, beats, bytes));
      beats = 256;
    end
    k = hk_dv_cfg::rule_of_sub(target);
    // Each manager walks through its own 1 MB window in bursts aligned to their size.
    addr = hk_dv_cfg::rule_base[k] + 64'(m) * 64'h10_0000 + (next_ofs[m] % 64'h10_0000);
    next_ofs[m] += 64'(bytes);
    t = incr_txn(m, is_write, addr, beats, next_id[m]);
    next_id[m] = 16'((int'(next_id[m]) + 1) % (1 << hk_dv_cfg::mgr_id_w));
    t.cache = 4'b0011;  // Modifiable: a width converter packs the beats
    t.qos = qos[m];
    return t;
  endfunction

  // Keeps feed_depth reads and writes of every fed manager in flight until stop_feeding().
  task feeder();
    feeding = 1'b1;
    while (feeding) begin
      for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
        while (feed_rd[m] && n_fed_rd[m] - env.n_rd[m] < 64'(feed_depth)) begin
          env.send(arb_txn(m, 1'b0));
          n_fed_rd[m]++;
        end
        while (feed_wr[m] && n_fed_wr[m] - env.n_wr[m] < 64'(feed_depth)) begin
          env.send(arb_txn(m, 1'b1));
          n_fed_wr[m]++;
        end
      end
      wait_cycles(4);
    end
  endtask

  function void feed_all(bit rd, bit wr);
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      feed_rd[m] = rd;
      feed_wr[m] = wr;
    end
  endfunction

  task start_feeding();
    fork
      feeder();
    join_none
  endtask

  function void stop_feeding();
    feeding = 1'b0;
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      feed_rd[m] = 1'b0;
      feed_wr[m] = 1'b0;
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Programming
  // ------------------------------------------------------------------------------------------
  // Programs t on the target port; the swap must be seen within bound cycles. Returns the
  // cycle at which it was seen done. busy: traffic may run at the port (the register model then
  // leaves the swap's cycle open); 0 when the port is idle (the swap happens at the commit).
  task program_table(hk_arb_table t, int unsigned bound, output longint unsigned t_done,
                     input bit busy = 1'b1);
    bit ok;
    hk_arb_reg_model am;
    am = env.model.regs.arb();
    am.busy[target] = busy;
    prog.program_all(target, t, bound, ok);
    t_done = hk_dv_cfg::cycle();
    if (!ok) error($sformatf("the swap of %s was not done within %0d cycles", t.sprint(), bound));
  endtask

  // Cycles within which a swap must be done: one frame of the active table (arbiter page, "The
  // swap (shadow tables)": at most F cycles after the request, whatever the traffic), plus the
  // APB accesses of the programming and of the status polls.
  function int unsigned swap_bound(hk_arb_table active);
    return active.frame_cycles() + 2000;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Shares
  // ------------------------------------------------------------------------------------------
  // Grants decided per frame at a saturated port with bursts of burst_beats beats: one every
  // burst_beats cycles of the frame (NUM_MGR with TDMA off, a window of one grant each); for a
  // frame that is not a multiple of burst_beats, the average (window_grants is exact).
  function int unsigned grants_per_frame(hk_arb_table t);
    if (t.frame_len == 0) return hk_dv_cfg::num_mgr;
    return (t.frame_cycles() + burst_beats - 1) / burst_beats;
  endfunction

  // Grants decided in n_frames whole frames of table t at the saturated port (the model's
  // count; with TDMA off n_frames x NUM_MGR).
  function int unsigned window_grants(hk_arb_table t, int unsigned n_frames);
    real sh[MAX_MGR];
    real spread;
    int unsigned max_run;
    longint unsigned n_dec;
    predict(t, CH_R, n_frames, sh, spread, max_run, n_dec);
    return int'(n_dec);
  endfunction

  // Waits for n_win further grants on both channels (those that are fed) and their data; the
  // beats per manager of those grants.
  task measure(int unsigned n_win, output longint unsigned got_r[MAX_MGR],
               output longint unsigned got_w[MAX_MGR]);
    int unsigned g0r;
    int unsigned g0w;
    bit need_r;
    bit need_w;
    need_r = 1'b0;
    need_w = 1'b0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      need_r |= feed_rd[m];
      need_w |= feed_wr[m];
    end
    g0r = cnt.n_grants(CH_R);
    g0w = cnt.n_grants(CH_W);
    while ((need_r && !cnt.data_done(
        CH_R, g0r + n_win
    )) || (need_w && !cnt.data_done(
        CH_W, g0w + n_win
    ))) begin
      wait_cycles(8);
    end
    void'(cnt.beats_of(CH_R, g0r, g0r + n_win, got_r));
    void'(cnt.beats_of(CH_W, g0w, g0w + n_win, got_w));
  endtask

  // The model's shares for table t with the fed managers saturating channel c, over n_frames
  // whole frames; spread: how far the shares depend on the phase of the port's admissions
  // against the frame (0 for a predictable window); n_dec: the grants decided in the window.
  function void predict(hk_arb_table t, int c, int unsigned n_frames, output real share[MAX_MGR],
                        output real spread, output int unsigned max_run,
                        output longint unsigned n_dec);
    bit req[MAX_MGR];
    int unsigned beats[MAX_MGR];
    bit any;
    any = 1'b0;
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      req[m]   = (m < hk_dv_cfg::num_mgr) && ((c == CH_R) ? feed_rd[m] : feed_wr[m]);
      beats[m] = burst_beats;
      any |= req[m];
    end
    // A window of an idle channel: counted as if every manager requested (its grants are 0).
    if (!any) for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) req[m] = 1'b1;
    hk_arb_model::predict_shares(hk_dv_cfg::num_fmgr, hk_dv_cfg::arb_slots, t, req, qos, beats,
                                 n_frames, share, spread, n_dec, max_run);
  endfunction

  // The least share of each manager on channel c that the specification allows when the
  // write-burst gates (width conversion page, "Write-burst gate") limit when the gated managers
  // request: on W, a manager behind a gate requests only while it holds a collected burst, and
  // it collects its port's bytes per fabric cycle into the gate's FIFO of wgate_depth fabric
  // beats (hk_arb_model::predict_shares_supply). Equal to predict()'s share for every manager
  // without a gate in the common case, and for a gated manager whose collection keeps up with
  // its grants; gated[m] tells which managers are supply-limited. A burst longer than the FIFO
  // passes the gate while the FIFO is full, as without the gate: not limited. Ports are
  // synchronous to the fabric (every gated port of the shipped configurations is).
  function void predict_least(hk_arb_table t, int c, int unsigned n_frames,
                              output real share[MAX_MGR], output bit gated[MAX_MGR]);
    bit req[MAX_MGR];
    int unsigned beats[MAX_MGR];
    int unsigned rate[MAX_MGR];
    int unsigned cap[MAX_MGR];
    int unsigned bb[MAX_MGR];
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      req[m]   = (m < hk_dv_cfg::num_mgr) && ((c == CH_R) ? feed_rd[m] : feed_wr[m]);
      beats[m] = burst_beats;
      bb[m]    = burst_beats * hk_dv_cfg::sub_bytes(target);
      gated[m] = (c == CH_W) && hk_dv_cfg::mgr_wgate(m) && burst_beats <= hk_dv_cfg::wgate_depth;
      rate[m]  = gated[m] ? hk_dv_cfg::mgr_bytes(m) : 0;
      cap[m]   = gated[m] ? hk_dv_cfg::wgate_depth * hk_dv_cfg::data_w / 8 : 0;
    end
    hk_arb_model::predict_shares_supply(hk_dv_cfg::num_fmgr, hk_dv_cfg::arb_slots, t, req, qos,
                                        beats, n_frames, rate, cap, bb, share);
  endfunction

  // Measured shares of channel c against the model; returns the largest deviation. Every
  // manager is checked against the model's share (all managers requesting at every decision)
  // +- SHARE_TOL, the requirement's band, whatever limits its supply. A manager behind a
  // write-burst gate requests on W only while it holds a collected burst; where its collection
  // cannot keep up with its slots, its miss is the specification's (arbiter page: the share its
  // supply allows) and is listed in the known failures with the figure printed here (the least
  // share its collection allows, predict_least). A window whose shares depend on the admission
  // phase by more than 0.1 percentage points is not predictable: an error (the test must use
  // slot lengths that are multiples of its burst length).
  function real check_shares(string tag, int c, hk_arb_table t, int unsigned n_frames,
                             longint unsigned got[MAX_MGR]);
    real pred[MAX_MGR];
    real least[MAX_MGR];
    bit gated[MAX_MGR];
    real spread;
    bit limited;
    string mdl_txt;
    real meas;
    real dev;
    real worst;
    longint unsigned tot;
    int unsigned max_run;
    longint unsigned n_win;
    tot   = 0;
    worst = 0.0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) tot += got[m];
    predict(t, c, n_frames, pred, spread, max_run, n_win);
    predict_least(t, c, n_frames, least, gated);
    $display("HK_PERF %s %s: %0d beats in %0d grants of %0d frames (%s); model runs up to %0d",
             tag, (c == CH_R) ? "R" : "W", tot, n_win, n_frames, t.sprint(), max_run);
    if (spread > 0.001)
      error($sformatf(
            {
              "%s %s: the model's shares depend on the admission phase by %0.2f percentage ",
              "points: the window is not predictable"
            },
            tag,
            (c == CH_R) ? "R" : "W",
            100.0 * spread
            ));
    if (tot == 0) begin
      error($sformatf("%s: no beat on %s in the window", tag, (c == CH_R) ? "R" : "W"));
      return 1.0;
    end
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      meas = real'(got[m]) / real'(tot);
      limited = gated[m] && least[m] < pred[m] - 0.0001;
      dev = (meas > pred[m]) ? meas - pred[m] : pred[m] - meas;
      if (dev > worst) worst = dev;
      mdl_txt = $sformatf("%6.2f %%", 100.0 * pred[m]);
      if (limited)
        mdl_txt = {
          mdl_txt,
          $sformatf(
              " (supply-limited behind the write-burst gate: at least %6.2f %%)", 100.0 * least[m]
          )
        };
      $display("HK_PERF   mgr%0d: %0d beats, share %6.2f %%, model %s, slots %0d of %0d", m,
               got[m], 100.0 * meas, mdl_txt, t.owned_slots(m), t.frame_len);
      if (dev > SHARE_TOL)
        error($sformatf(
              "%s: manager %0d receives %0.2f %% of the %s beats, the model %s (+-%0.0f %%)",
              tag,
              m,
              100.0 * meas,
              (c == CH_R) ? "R" : "W",
              mdl_txt,
              100.0 * SHARE_TOL
              ));
    end
    return worst;
  endfunction

  // Programs t under saturated traffic, waits warm grants, measures `frames` frames and checks
  // the shares on every fed channel.
  task share_case(string tag, hk_arb_table t, hk_arb_table active, int unsigned n_frames,
                  int unsigned warm = 64);
    longint unsigned t_done;
    longint unsigned got_r[MAX_MGR];
    longint unsigned got_w[MAX_MGR];
    longint unsigned dummy[MAX_MGR];
    int unsigned n_win;
    program_table(t, swap_bound(active), t_done);
    measure(warm, dummy, dummy);
    n_win = window_grants(t, n_frames);
    measure(n_win, got_r, got_w);
    if (feed_rd.or() != 0) void'(check_shares(tag, CH_R, t, n_frames, got_r));
    if (feed_wr.or() != 0) void'(check_shares(tag, CH_W, t, n_frames, got_w));
  endtask

  // ------------------------------------------------------------------------------------------
  // Grant order of a fully reserved table
  // ------------------------------------------------------------------------------------------
  // The grant order that a fully reserved table gives at a saturated port with bursts of
  // burst_beats beats: each slot's owner, once per burst that the slot holds.
  function void slot_pattern(hk_arb_table t, ref int unsigned pat[$]);
    int unsigned per_slot;
    pat.delete();
    // Slot lengths in the pattern tests are multiples of burst_beats: every visit of a slot
    // decides slot cycles / burst_beats grants.
    per_slot = (t.slot_cycles + burst_beats - 1) / burst_beats;
    for (int unsigned k = 0; k < t.frame_len; k++) begin
      for (int unsigned j = 0; j < per_slot; j++) pat.push_back(t.slot_mgr[k]);
    end
  endfunction

  // Phase of the pattern in grants [g0, g1) of channel c: o such that grant g is manager
  // pat[(g - g0 + o) % size]; -1 when no phase fits every grant.
  function int pattern_phase(int c, int unsigned g0, int unsigned g1, int unsigned pat[$]);
    bit ok;
    for (int unsigned o = 0; o < pat.size(); o++) begin
      ok = 1'b1;
      for (int unsigned g = g0; g < g1 && ok; g++) begin
        if (cnt.grants[c][g].mgr != pat[(g-g0+o)%pat.size()]) ok = 1'b0;
      end
      if (ok) return int'(o);
    end
    return -1;
  endfunction

  // First grant index k in [lo, hi] from which grants [k, g1) follow pat from its start; -1
  // when none does.
  function int pattern_start(int c, int unsigned lo, int unsigned hi, int unsigned g1,
                             int unsigned pat[$]);
    bit ok;
    for (int unsigned k = lo; k <= hi && k < g1; k++) begin
      ok = 1'b1;
      for (int unsigned g = k; g < g1 && ok; g++) begin
        if (cnt.grants[c][g].mgr != pat[(g-k)%pat.size()]) ok = 1'b0;
      end
      if (ok) return int'(k);
    end
    return -1;
  endfunction
endclass
