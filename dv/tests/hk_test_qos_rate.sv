// Hickory-AXI test qos_rate: the QoS regulator's token buckets (QoS regulator page, "Token
// buckets", "Admitted rate"). Two direct managers stream reads and writes of INCR bursts to a
// zero-wait subordinate; each phase programs, with the managers idle, the byte buckets of
// manager 0 and the transaction buckets of manager 1 for reads and for writes (depth, rate,
// enable: the registers chapter's sequence), with depths of at least cost_max + RATE_INT (the
// page's depth for an exact rate), then measures, after a warm-up, the admitted bytes and
// transactions over a window of cycles at the manager ports (the regulator's interface).
// Phases and rates (F = fabric bytes per cycle, 32 in smartnic-main, 8 in bringup-min):
//   frac:   manager 0 reads 0.3 F bytes/cycle, writes 0.125 F; manager 1 reads 0.1 and
//           writes 1/24 transactions per cycle (2-beat bursts);
//   narrow: manager 0 bursts of half-width beats (narrow bytes are charged), reads 0.2 F,
//           writes 0.05 F; manager 1 reads 0.02 and writes 0.2 transactions per cycle with a
//           depth of 3 (a burst of three);
//   long:   manager 0 reads 0.5 F and writes 0.45 F bytes/cycle in INCR16 bursts (the largest
//           integer refills); manager 1 reads 0.2 transactions per cycle of single beats.
// Checks: per bucket, the admitted cost over the window within the page's bound
// |A(N) - R x N| <= D + cost_max + 2, and in every sub-window A <= D + cost_max + R x N + 1;
// the window premise (a request waited in every cycle without an admission, and the regulator,
// not the node, held it: the node took every request the regulator presented in the cycle it
// was presented, observed at the regulator-to-node handshake; both reported, and a phase in
// which either fails in more than 1% of the window is an error); no admission while the
// model's gate was closed
// (hk_qos_model, every cycle); the scoreboard (nothing lost, AxQOS unchanged); the bound
// checkers (hk_qos_chk). +HK_QOS_WINDOW=<cycles> (default 4,000).
// W: the regulator has no W port (the top level wires W from the port conversion to the node);
// the test reports, per manager, the longest wait of a W beat whose AW was admitted and the
// cycles in which such a beat waited while the regulator held the next AW (crossbar waits:
// the beat waits for its AW's grant and the subordinate's W order), as figures, not checks.
class hk_test_qos_rate extends hk_test_qos_base;
  int unsigned window;
  int unsigned warmup;
  int unsigned n_checked;

  function new();
    super.new("qos_rate");
    max_cycles = 400_000;
    window = 4000;
    warmup = 400;
    void'($value$plusargs("HK_QOS_WINDOW=%d", window));
  endfunction

  // One phase: rates r[m][d] (bytes for manager 0, transactions for manager 1), depths dp.
  task phase(string tag, bit [23:0] r0_rd, bit [23:0] r0_wr, bit [23:0] r1_rd, bit [23:0] r1_wr,
             int unsigned beats0, int unsigned size0, int unsigned beats1, int unsigned txn_depth);
    longint unsigned c0;
    longint unsigned w0[2][2];
    longint unsigned a0[2][2];
    longint unsigned h0[2][2];  // node_held at the window's start
    longint dp0[2];
    longint cmax0;
    longint dp1;
    feed_beats[0] = beats0;
    feed_size[0] = size0;
    feed_beats[1] = beats1;
    cmax0 = longint'(burst_cost(0));
    // Manager 0: byte buckets of depth cost_max + RATE_INT; manager 1: transaction buckets.
    dp0[RD] = cmax0 + longint'(r0_rd[23:16]);
    dp0[WR] = cmax0 + longint'(r0_wr[23:16]);
    dp1 = (txn_depth == 0) ? 1 : longint'(txn_depth);
    program_bucket(0, RD, 1'b1, r0_rd, int'(dp0[RD]));
    program_bucket(0, WR, 1'b1, r0_wr, int'(dp0[WR]));
    program_bucket(1, RD, 1'b0, r1_rd, int'(dp1));
    if (r1_wr != 0) program_bucket(1, WR, 1'b0, r1_wr, int'(dp1));
    for (int unsigned m = 0; m < 2; m++) begin
      // More than the node and its slices hold, so that a request always waits at the port.
      feed_rd[m] = 24;
      feed_wr[m] = (m == 1 && r1_wr == 0) ? 0 : 24;
      env.model.qos[m].log_on = 1'b1;
    end
    start_feeding();
    wait_cycles(warmup);
    for (int unsigned m = 0; m < 2; m++) begin
      env.model.qos[m].clear_stats();
      for (int unsigned d = 0; d < 2; d++) begin
        w0[m][d] = env.model.qos[m].wait_cycles[d];
        a0[m][d] = env.model.qos[m].adm_n[d];
        h0[m][d] = node_held[m][d];
      end
    end
    c0 = hk_dv_cfg::cycle() + 1;
    wait_cycles(window + 2);
    stop_feeding();
    for (int unsigned m = 0; m < 2; m++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        longint unsigned st;
        longint unsigned node_wait;
        bit [23:0] r;
        if (m == 1 && d == WR && r1_wr == 0) continue;
        st = starved_cycles(m, d, w0[m][d], a0[m][d], 64'(window) + 2);
        r = (m == 0) ? ((d == RD) ? r0_rd : r0_wr) : ((d == RD) ? r1_rd : r1_wr);
        node_wait = node_held[m][d] - h0[m][d];
        $display("%s", $sformatf(
                           {"HK_INFO %s mgr%0d %s: %0d cycles of the window without a waiting ",
                            "request, %0d with a request the node did not take"}, tag, m,
                             (d == RD) ? "read" : "write", st, node_wait));
        if (st > 64'(window / 100) || node_wait > 64'(window / 100)) begin
          error($sformatf(
                "%s mgr%0d %s: the window premise does not hold (the bucket is not the only limit)",
                tag,
                m,
                (d == RD) ? "read" : "write"
                ));
          continue;
        end
        if (m == 0) void'(check_rate(tag, 0, d, 1'b1, r, dp0[d], cmax0, c0, window));
        else void'(check_rate(tag, 1, d, 1'b0, r, dp1, 1, c0, window));
        n_checked++;
      end
    end
    wait_mgr_idle(0);
    wait_mgr_idle(1);
    regulator_off(0);
    regulator_off(1);
    for (int unsigned m = 0; m < 2; m++) env.model.qos[m].log_on = 1'b0;
  endtask

  virtual task body();
    real f;
    f = real'(fab_bytes());
    fork
      w_watch(0);
      w_watch(1);
      node_watch();
    join_none
    // Manager 1's bursts are short (2, 2 and 1 beats) and the rates are chosen so that the two
    // managers' data beats together (a narrow beat is a beat) stay below 0.75 per cycle at the
    // target port: the buckets, not the data channels, hold the requests.
    phase("frac", rate_fix(0.3 * f), rate_fix(0.125 * f), rate_fix(0.1), rate_fix(1.0 / 24.0), 8,
          max_size(0), 2, 1);
    phase("narrow", rate_fix(0.2 * f), rate_fix(0.05 * f), rate_fix(0.02), rate_fix(0.2), 8,
          max_size(0) - 1, 2, 3);
    phase("long", rate_fix(0.5 * f), rate_fix(0.45 * f), rate_fix(0.2), 24'd0, 16, max_size(0), 1,
          1);
  endtask

  virtual function void report();
    if (n_checked < 10)
      error($sformatf("only %0d bucket windows checked (12 expected)", n_checked));
    for (int unsigned m = 0; m < 2; m++) begin
      $display(
          "HK_PERF qos_rate mgr%0d W: %0d cycles a W beat of an admitted AW waited while the AW after it was held, longest wait of such a beat %0d cycles",
          m, w_blocked[m], w_wait_max[m]);
    end
  endfunction
endclass
