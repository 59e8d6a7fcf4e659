// Hickory-AXI test w_order_deadlock: the provocation of the architecture's W-ordering deadlock
// rule. Two managers send AWs to two subordinates in opposite orders (manager a: subordinate x
// then y; manager b: y then x) while their W data is withheld (W after the AW handshake, with
// long valid gaps, or W offered before the AW) and then released in each manager's AW order,
// which is the order that deadlocks a crossbar whose subordinates grant the AWs in opposite
// orders. Repeated with many timings: start offsets, burst lengths, W positions and gaps, and
// AWREADY/WREADY backpressure at the subordinates. With more than two managers a ring of all
// managers (manager i: subordinate i, then i+1) follows. A round in which no handshake happens
// on any port for 20,000 cycles before it drains is reported as a deadlock; the scoreboard
// checks the data.
class hk_test_w_order_deadlock extends hk_test_base;
  int unsigned n_rounds;
  int unsigned round_limit;

  function new();
    super.new("w_order_deadlock");
    n_rounds = (hk_dv_cfg::num_mgr > 2) ? 110 : 400;
    round_limit = 20_000;
    max_cycles = 1_000_000;
    min_rd = 0;  // writes only
    min_wr = 2 * n_rounds;
    min_beats = min_wr;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  // Random timing of one round for manager m: W withheld after the AW, with the AW, or offered
  // before it, with valid gaps on W.
  function void mgr_timing(int unsigned m);
    int unsigned r;
    r = $urandom % 3;
    env.mgr_cfg[m].w_before_pct = (r == 0) ? 100 : 0;
    env.mgr_cfg[m].w_with_pct = (r == 1) ? 100 : 0;
    env.mgr_cfg[m].w_gap_pct = chance(50) ? urange(50, 95) : urange(0, 30);
    env.mgr_cfg[m].aw_gap_pct = urange(0, 30);
    env.mgr_cfg[m].bready_pct = urange(50, 100);
  endfunction

  function void sub_timing(int unsigned s);
    env.sub_cfg[s].awready_pct = urange(20, 100);
    env.sub_cfg[s].wready_pct  = urange(20, 100);
    env.sub_cfg[s].w_wait_aw   = chance(50);
    env.sub_cfg[s].b_lat_max   = urange(0, 10);
  endfunction

  // Manager m: one write to subordinate x, then one to y (short or long bursts).
  function void pair_writes(int unsigned m, int unsigned x, int unsigned y, bit [15:0] id);
    int unsigned beats;
    hk_axi_txn   t;
    beats = chance(50) ? urange(1, 4) : urange(5, 16);
    t = incr_txn(m, 1'b1, rand_addr_in_sub(x) & ~64'h3FF, beats, id);
    env.send(t);
    beats = chance(50) ? urange(1, 4) : urange(5, 16);
    t = incr_txn(m, 1'b1, rand_addr_in_sub(y) & ~64'h3FF, beats, chance(50) ? id : id + 16'd1);
    env.send(t);
  endfunction

  virtual task body();
    int unsigned a;
    int unsigned b;
    int unsigned x;
    int unsigned y;
    int unsigned n;
    int unsigned pairs;
    bit ok;
    for (int unsigned r = 0; r < n_rounds; r++) begin
      a = $urandom % hk_dv_cfg::num_mgr;
      b = (a + 1 + $urandom % (hk_dv_cfg::num_mgr - 1)) % hk_dv_cfg::num_mgr;
      x = $urandom % hk_dv_cfg::num_sub;
      y = (x + 1 + $urandom % (hk_dv_cfg::num_sub - 1)) % hk_dv_cfg::num_sub;
      mgr_timing(a);
      mgr_timing(b);
      sub_timing(x);
      sub_timing(y);
      pairs = urange(1, 3);
      for (int unsigned p = 0; p < pairs; p++) begin
        pair_writes(a, x, y, 16'(2 * p));
      end
      wait_cycles(urange(0, 6));
      for (int unsigned p = 0; p < pairs; p++) begin
        pair_writes(b, y, x, 16'(2 * p));
      end
      env.wait_idle_ok(round_limit, ok);
      if (!ok) begin
        error(
            $sformatf(
            "round %0d: managers %0d and %0d, subordinates %0d and %0d did not drain", r, a, b, x, y
            ));
        return;
      end
    end
    // Ring of all managers: manager i writes to subordinate i, then to subordinate i+1.
    if (hk_dv_cfg::num_mgr > 2) begin
      n = (hk_dv_cfg::num_mgr < hk_dv_cfg::num_sub) ? hk_dv_cfg::num_mgr : hk_dv_cfg::num_sub;
      for (int unsigned r = 0; r < n_rounds / 2; r++) begin
        for (int unsigned i = 0; i < n; i++) begin
          mgr_timing(i);
          sub_timing(i);
        end
        for (int unsigned i = 0; i < n; i++) pair_writes(i, i, (i + 1) % n, 16'(r % 4));
        env.wait_idle_ok(round_limit, ok);
        if (!ok) begin
          error($sformatf("ring round %0d of %0d managers did not drain", r, n));
          return;
        end
      end
    end
    env.profile_quiet();
  endtask
endclass
