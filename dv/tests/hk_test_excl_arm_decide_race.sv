// Hickory-AXI test excl_arm_decide_race: an exclusive read's forward, which arms a monitor,
// races an exclusive write's decision cycle by cycle (exclusive monitor page, "Exclusive read":
// the forward conditions and the arming choice; "Exclusive write": the decision is registered,
// the write acts on it in the next cycle, and until then no exclusive read is forwarded;
// "Ordering of events"; "Liveness rule"; "Observable properties": an exclusive write passes if
// and only if a reference monitor updated at the order points passes it). At the first
// synchronous fabric-width subordinate with the crossbar's exclusive monitor and atomic engine
// (smartnic-main S4, bringup-min S0), reads answered at once and writes after a fixed B latency
// LB, every exclusive access 8 bytes (AxSIZE 3, one beat, INCR):
// Scenario 1, re-arm of the write's own pair P = (M0, ID 1): per round,
// 1. P reads A exclusively (its monitor is armed at A) and the data is back;
// 2. M1 writes B normally (another 64-byte line of the region) and, once that write W has
//    reached the subordinate, P reads B exclusively: the read parks until W has had its B, and
//    its forward then re-arms P's monitor at B;
// 3. d cycles after W was sent, P writes A exclusively, and in the same cycle M0 sends a
//    normal write F of line C, which leaves the unit right behind the exclusive write.
// d sweeps LB - D_BELOW .. LB + D_ABOVE cycle by cycle, for each LB of LB_LIST, so that the
// write's act falls before, on and after the forward.
// Scenario 2, replacement: a pool of HK_EXCL_MONITORS + 1 pairs (M0 and M1 in turn, IDs 1 up), each
// with its own line. Per round, every pool pair but one (R, the pair without a monitor) reads
// its line exclusively, so that every monitor is armed by a pool pair; after UNPROT_WAIT
// cycles every monitor is unprotected. The victim V is the pair whose monitor the replacement
// pointer of the reference monitor names. A normal write of M1 to R's line parks R's exclusive
// read of it; d cycles after that write V writes its line exclusively, with its follower F.
// R's forward replaces V's monitor (or takes it once V's passing write has cleared it). d
// sweeps a window around the first failing d of scenario 1 at the same LB.
// Observation at the subordinate port: the forward is the read's AR there; the act is the
// exclusive write's AW there when it passed, and F's AW minus the AW distance of F behind a
// passing exclusive write (measured in the passing rounds) when it failed.
// Checks:
// (a) every exclusive write's EXOKAY or OKAY against the reference monitor (scoreboard), and
//     each round's write is judged: the reference monitor counts exactly one act per round;
// (b) the exclusive read parked (the reference monitor shows it in the park, not forwarded);
// (c) a passing write's forward distance is at least +1 (the read was forwarded after the act)
//     and a failing one's at most -2 (forwarded before the decision): no forward in the
//     decision's cycle or in the act's; F's distance behind a passing exclusive write is the
//     same in every passing round (else the failing rounds cannot be placed); in scenario 2
//     R's arm is a replacement (reference monitor) exactly when its forward distance is at
//     most +2 (V's monitor still armed: the clear of V's passing write applies two cycles
//     after its act, "Ordering of events");
// (d) scenario 1 has at least N_NEAR_1 rounds, scenario 2 at least N_NEAR_2, whose forward is
//     within NEAR cycles of the act, each with a pass and a failure among them;
// (e) the data is exact: each exclusive read returns its line's last written value (W's for a
//     read parked behind W, the last passing exclusive write's for A and the pool lines), and
//     the lines end at those values.
// The scoreboard and the reference model check every response; (b) to (e) compare only with
// values that the test wrote, with the page's rules and with the subordinate port's timing.
class hk_test_excl_arm_decide_race extends hk_test_exlive_base;
  localparam int unsigned XBYTES = 8;
  localparam int unsigned XSIZE = 3;  // AxSIZE of 8 bytes
  localparam bit [15:0] P_ID = 16'd1;
  localparam bit [15:0] W_ID = 16'd9;  // normal writes that park a read
  localparam bit [15:0] F_ID = 16'd10;  // followers
  localparam bit [63:0] A_OFF = 64'h9000;
  localparam bit [63:0] B_OFF = 64'h9400;
  localparam bit [63:0] C_OFF = 64'h9800;
  localparam bit [63:0] POOL_OFF = 64'h9C00;
  localparam bit [63:0] POOL_STRIDE = 64'h100;
  localparam int unsigned MAX_POOL = 9;
  localparam bit [63:0] SPAN = POOL_OFF + POOL_STRIDE * MAX_POOL;
  // PROT of the node's monitor in both configurations (exclusive monitor page, "Parameters"):
  // a monitor is protected for at least PROT and fewer than PROT + 64 cycles after its arm.
  localparam int unsigned PROT = 512;
  localparam int unsigned UNPROT_WAIT = PROT + 64 + 16;
  // B latencies of scenario 1 and the window of d around each (cycles after W was sent); the
  // window spans the forward from well after to well before the act.
  localparam int unsigned N_LB = 2;
  localparam int unsigned LB_LIST[N_LB] = '{28, 45};
  localparam int unsigned D_BELOW = 8;
  localparam int unsigned D_ABOVE = 10;
  // Scenario 2: its LB (the first of LB_LIST) and the window around the first failing d.
  localparam int unsigned D2_BELOW = 6;
  localparam int unsigned D2_ABOVE = 5;
  localparam int unsigned NEAR = 2;
  // Per sweep the page gives distances +2, +1 (the decision blocks the forward in its cycle and
  // the act's) and -2 near the act (a decision in the cycle after the forward).
  localparam int unsigned N_NEAR_1 = 4;
  localparam int unsigned N_NEAR_2 = 2;
  localparam int unsigned WAIT_LIMIT = 2000;
  localparam int unsigned GAP = 8;

  typedef struct {
    int unsigned scen;
    int unsigned lb;
    int unsigned d;
    bit pass;
    bit parked;
    longint unsigned fwd;  // the parked read's AR at the subordinate
    longint unsigned aw_x;  // the exclusive write's AW there (0: none)
    longint unsigned aw_f;  // the follower's AW there
    bit repl;  // the parked read's arm was a replacement (reference monitor)
    bit placed;
    int delta;  // forward minus act, subordinate cycles
  } round_t;


  int s;
  bit [63:0] base;
  bit [63:0] a_addr;
  bit [63:0] b_addr;
  bit [63:0] c_addr;
  bit [63:0] a_val;
  bit [63:0] b_val;
  bit [63:0] c_val;
  // Scenario 2: the pool pairs, their lines and values, their last exclusive reads.
  int unsigned n_pool;
  bit [63:0] pool_val[MAX_POOL];
  hk_axi_txn pool_rd[MAX_POOL];
  round_t rounds[$];
  // F's distance behind a passing exclusive write at the subordinate, and whether every
  // passing round showed the same one.
  int f_off;
  bit f_off_set;
  bit f_off_bad;
  int unsigned n_data_bad;
  int unsigned n_unjudged;
  int unsigned d_flip;
  bit d_flip_set;

  function new();
    super.new("excl_arm_decide_race");
    max_cycles = 100_000;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Observation (the base's watch_sub_port records the subordinate port's AW and AR)
  // ------------------------------------------------------------------------------------------
  // The first event of q at address a at or after cycle c0: its cycle, or 0.
  static function longint unsigned first_at(sub_ev_t q[$], bit [63:0] a, longint unsigned c0);
    foreach (q[i]) if (q[i].addr == a && q[i].c >= c0) return q[i].c;
    return 0;
  endfunction

  function longint unsigned n_acts();
    hk_excl_ref r;
    r = ref_monitor(s);
    return r.n_pass + r.n_fail;
  endfunction

  // The exclusive read of pair {m, id} at address a is in the reference monitor's park and
  // not yet forwarded.
  function bit in_park(int unsigned m, bit [15:0] id, bit [63:0] a);
    hk_excl_ref r;
    r = ref_monitor(s);
    foreach (r.park[e])
    if (r.park[e].x && !r.park[e].fwd && r.park[e].mgr == m && r.park[e].mid == id &&
        r.park[e].start == a)
      return 1'b1;
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Data
  // ------------------------------------------------------------------------------------------
  function bit [63:0] word_of(hk_axi_txn rd, bit [63:0] a);
    bit [7:0] v[$];
    read_bytes(rd, a, XBYTES, v);
    return le_value(v);
  endfunction

  function void check_word(string what, hk_axi_txn rd, bit [63:0] a, bit [63:0] x);
    bit [63:0] y;
    if (!rd.done) return;
    y = word_of(rd, a);
    if (y == x) return;
    n_data_bad++;
    error($sformatf(
          "%s at 0x%0h returned 0x%0h, expected 0x%0h (the last value written there)", what, a, y, x
          ));
  endfunction

  // A normal one-beat write of the 8-byte value x at a by manager m with ID id; sent.
  function hk_axi_txn word_write(int unsigned m, bit [63:0] a, bit [15:0] id, bit [63:0] x);
    hk_axi_txn t;
    bit [7:0] v[$];
    t = new_txn(m, 1'b1, a, 2'b01, 8'd0, 3'(XSIZE), id);
    t.strb[0] = 64'd0;
    le_bytes(x, XBYTES, v);
    put_bytes(t, a, v);
    env.send(t);
    return t;
  endfunction

  function bit [63:0] pool_addr(int unsigned k);
    return base + POOL_OFF + POOL_STRIDE * 64'(k);
  endfunction

  function int unsigned pool_mgr(int unsigned k);
    return k % 2;
  endfunction

  function bit [15:0] pool_id(int unsigned k);
    return 16'(1 + k / 2);
  endfunction

  // The pool pair of {m, id}, or -1.
  function int pool_of(int unsigned m, bit [15:0] id);
    for (int unsigned k = 0; k < n_pool; k++) if (pool_mgr(k) == m && pool_id(k) == id) return k;
    return -1;
  endfunction

  // ------------------------------------------------------------------------------------------
  // One race
  // ------------------------------------------------------------------------------------------
  // M1's write W of line wa; d cycles after it the exclusive write for read xr (by its manager)
  // with its follower F (C, same manager); once W has reached the subordinate, the exclusive
  // read of wa by {rm, rid}. Waits for all four. Returns the round's record; ok = 0 on a
  // missing response or observation (with an error).
  task race(int unsigned scen, int unsigned lb, int unsigned d, bit [63:0] wa, int unsigned rm,
            bit [15:0] rid, hk_axi_txn xr, output round_t r, output hk_axi_txn rd,
            output bit [63:0] wv, output bit [63:0] xv, output bit ok);
    hk_axi_txn w;
    hk_axi_txn wr;
    hk_axi_txn f;
    longint unsigned t0;
    longint unsigned n0;
    longint unsigned nr0;
    bit [63:0] fv;
    ok = 1'b0;
    rd = null;
    r = '{default: 0};
    r.scen = scen;
    r.lb = lb;
    r.d = d;
    clear_sub_log();
    n0  = n_acts();
    nr0 = ref_monitor(s).n_repl;
    wv  = urand64();
    xv  = urand64();
    fv  = urand64();
    t0  = hk_dv_cfg::cycle();
    w   = word_write(1, wa, W_ID, wv);
    wr  = null;
    for (int unsigned n = 0; n < WAIT_LIMIT; n++) begin
      if (rd == null && first_at(sub_aw, wa, t0) != 0) begin
        rd = excl_read_at(rm, wa, rid, XSIZE, 1);
        env.send(rd);
      end
      if (wr == null && hk_dv_cfg::cycle() >= t0 + 64'(d)) begin
        if (rd == null)
          error($sformatf(
                "scenario %0d, d = %0d: the exclusive write is due before W %s",
                scen,
                d,
                "reached the subordinate (the window starts too early)"
                ));
        wr = send_excl_write(xr, xv, XBYTES);
        f  = word_write(xr.port, c_addr, F_ID, fv);
      end
      if (rd != null && !r.parked && in_park(rm, rid, wa)) r.parked = 1'b1;
      if (wr != null && (r.parked || first_at(sub_ar, wa, t0) != 0)) break;
      wait_cycles(1);
    end
    if (rd == null || wr == null) begin
      error($sformatf("scenario %0d, d = %0d: W did not reach subordinate %0d", scen, d, s));
      return;
    end
    wait_b(w);
    wait_b(rd);
    wait_b(wr);
    wait_b(f);
    if (!w.done || !rd.done || !wr.done || !f.done) return;
    c_val = fv;
    wait_cycles(GAP);
    r.pass = wr.bresp == hk_axi_txn::RESP_EXOKAY;
    r.fwd  = first_at(sub_ar, wa, t0);
    r.aw_x = first_at(sub_aw, xr.addr, t0 + 64'(d));
    r.aw_f = first_at(sub_aw, c_addr, t0 + 64'(d));
    if (!r.parked)
      error($sformatf(
            "scenario %0d, d = %0d: the exclusive read of 0x%0h behind W %s",
            scen,
            d,
            wa,
            "never showed in the reference monitor's park (the race needs it parked)"
            ));
    r.repl = ref_monitor(s).n_repl != nr0;
    if (n_acts() != n0 + 1) begin
      n_unjudged++;
      error($sformatf(
            "scenario %0d, d = %0d: the reference monitor counted %0d exclusive write acts %s",
            scen,
            d,
            n_acts() - n0,
            "in the round, expected 1 (the write is not judged)"
            ));
    end
    if (r.fwd == 0 || r.aw_f == 0 || (r.pass && r.aw_x == 0)) begin
      error($sformatf(
            "scenario %0d, d = %0d: missing at the subordinate: read AR %0d, write AW %0d, %s %0d",
            scen,
            d,
            r.fwd,
            r.aw_x,
            "follower AW",
            r.aw_f
            ));
      return;
    end
    if (r.pass) begin
      if (!f_off_set) begin
        f_off = int'(r.aw_f - r.aw_x);
        f_off_set = 1'b1;
      end else if (int'(r.aw_f - r.aw_x) != f_off) begin
        f_off_bad = 1'b1;
        error($sformatf(
              "scenario %0d, d = %0d: F's AW came %0d cycles after the passing exclusive %s %0d",
              scen,
              d,
              r.aw_f - r.aw_x,
              "write's at the subordinate; earlier rounds:",
              f_off
              ));
      end
    end
    ok = 1'b1;
  endtask

  // The forward distance of round r (forward minus act at the subordinate), once F's distance
  // is known; the checks (c).
  function void place(int unsigned i);
    round_t r;
    longint unsigned act;
    r = rounds[i];
    if (r.fwd == 0 || r.aw_f == 0 || (r.pass && r.aw_x == 0)) return;
    if (!r.pass && !f_off_set) return;
    act = r.pass ? r.aw_x : r.aw_f - 64'(f_off);
    r.delta = int'(r.fwd) - int'(act);
    r.placed = 1'b1;
    rounds[i] = r;
    if (r.pass && r.delta < 1)
      error($sformatf(
            "scenario %0d, d = %0d: the exclusive write passed with the read forwarded %0d %s",
            r.scen,
            r.d,
            r.delta,
            "cycles after its act; the page fails a write decided after it"
            ));
    if (!r.pass && r.delta > -2)
      error($sformatf(
            "scenario %0d, d = %0d: the exclusive write failed with the read forwarded %0d %s",
            r.scen,
            r.d,
            r.delta,
            "cycles after its act; the page passes a write decided before the forward"
            ));
    // Scenario 2: the read replaces V's monitor while it is armed, up to the cycle in which
    // the clear of V's passing write applies (two cycles after the act, "Ordering of
    // events"); from the next cycle on it takes the monitor as not armed, without replacement.
    if (r.scen == 2 && r.repl != (r.delta <= 2))
      error($sformatf(
            "scenario 2, d = %0d: the read forwarded %0d cycles after the act arms %s",
            r.d,
            r.delta,
            hk_excl_ref::pick(
                r.repl,
                "by replacement; the page gives the monitor cleared by the passing write",
                "without replacement; the page gives a replacement of the armed monitor"
            )
            ));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Scenario 1
  // ------------------------------------------------------------------------------------------
  task round1(int unsigned lb, int unsigned d, output bit ok);
    hk_axi_txn ra;
    hk_axi_txn rd;
    round_t r;
    bit [63:0] wv;
    bit [63:0] xv;
    ok = 1'b0;
    excl_read(0, a_addr, P_ID, XSIZE, ra);
    if (!ra.done) return;
    check_word("P's exclusive read of A", ra, a_addr, a_val);
    wait_cycles(GAP);
    race(1, lb, d, b_addr, 0, P_ID, ra, r, rd, wv, xv, ok);
    if (!ok) return;
    b_val = wv;
    check_word("P's exclusive read of B (parked behind W)", rd, b_addr, wv);
    if (r.pass) a_val = xv;
    rounds.push_back(r);
  endtask

  // ------------------------------------------------------------------------------------------
  // Scenario 2
  // ------------------------------------------------------------------------------------------
  // Every pool pair but R reads its line exclusively; then, per the reference monitor, every
  // monitor must hold a pool pair other than R and be armed.
  task arm_pool(int unsigned rk, output bit ok);
    hk_excl_ref x;
    ok = 1'b0;
    for (int unsigned k = 0; k < n_pool; k++) begin
      if (k == rk) continue;
      excl_read(pool_mgr(k), pool_addr(k), pool_id(k), XSIZE, pool_rd[k]);
      if (!pool_rd[k].done) return;
      check_word($sformatf("pool pair %0d's exclusive read", k), pool_rd[k], pool_addr(k),
                 pool_val[k]);
    end
    wait_cycles(GAP);
    x = ref_monitor(s);
    foreach (x.v[m]) begin
      int k;
      k = pool_of(x.mgr[m], x.mid[m]);
      if (!x.v[m] || !x.rec[m] || k < 0 || k == int'(rk)) begin
        error($sformatf(
              "scenario 2: after the pool's reads monitor %0d is %s by manager %0d ID %0d %s %0d",
              m,
              hk_excl_ref::pick(
                  x.v[m], "armed", "not armed"
              ),
              x.mgr[m],
              x.mid[m],
              "(expected armed by a pool pair other than R =",
              rk
              ));
        return;
      end
    end
    ok = 1'b1;
  endtask

  task round2(int unsigned lb, int unsigned d, output bit ok);
    hk_excl_ref x;
    hk_axi_txn rd;
    round_t r;
    bit [63:0] wv;
    bit [63:0] xv;
    int rk;
    int vk;
    ok = 1'b0;
    // R: the pool pair without a monitor (the reference monitor's records).
    x  = ref_monitor(s);
    rk = -1;
    for (int unsigned k = 0; k < n_pool && rk < 0; k++) begin
      bit held;
      held = 1'b0;
      foreach (x.v[m]) if (x.rec[m] && x.mgr[m] == pool_mgr(k) && x.mid[m] == pool_id(k)) held = 1;
      if (!held) rk = int'(k);
    end
    if (rk < 0) begin
      error("scenario 2: every pool pair holds a monitor");
      return;
    end
    arm_pool(rk, ok);
    if (!ok) return;
    ok = 1'b0;
    wait_cycles(UNPROT_WAIT);
    x  = ref_monitor(s);
    vk = pool_of(x.mgr[x.ptr], x.mid[x.ptr]);
    if (vk < 0 || vk == rk) begin
      error($sformatf("scenario 2: the replacement pointer names monitor %0d, not a victim", x.ptr
            ));
      return;
    end
    race(2, lb, d, pool_addr(rk), pool_mgr(rk), pool_id(rk), pool_rd[vk], r, rd, wv, xv, ok);
    if (!ok) return;
    pool_val[rk] = wv;
    check_word("R's exclusive read (parked behind W)", rd, pool_addr(rk), wv);
    if (r.pass) pool_val[vk] = xv;
    rounds.push_back(r);
  endtask

  // ------------------------------------------------------------------------------------------
  // Body and summary
  // ------------------------------------------------------------------------------------------
  // Rounds of scenario sc within NEAR cycles: all, passes, failures; rounds placed.
  function void near_counts(int unsigned sc, output int unsigned n, output int unsigned np,
                            output int unsigned nf, output int unsigned nr);
    n  = 0;
    np = 0;
    nf = 0;
    nr = 0;
    foreach (rounds[i]) begin
      if (rounds[i].scen != sc) continue;
      nr++;
      if (!rounds[i].placed) continue;
      if (rounds[i].delta > int'(NEAR) || rounds[i].delta < -int'(NEAR)) continue;
      n++;
      if (rounds[i].pass) np++;
      else nf++;
    end
  endfunction

  function void check_near(int unsigned sc, int unsigned need);
    int unsigned n;
    int unsigned np;
    int unsigned nf;
    int unsigned nr;
    near_counts(sc, n, np, nf, nr);
    if (n < need || np == 0 || nf == 0)
      error($sformatf(
            "scenario %0d: %0d of %0d rounds had the forward within %0d cycles of the act %s %s",
            sc,
            n,
            nr,
            NEAR,
            $sformatf(
                "(%0d passed, %0d failed);", np, nf
            ),
            $sformatf(
                "at least %0d with a pass and a failure are required", need
            )
            ));
  endfunction

  virtual task body();
    bit ok;
    bit [63:0] x;
    int unsigned lb2;
    if (!need_fabric_units()) return;
    s = liveness_sub(SPAN, base);
    if (s < 0) return;
    if (hk_dv_cfg::num_mgr < 2) begin
      error("needs two managers");
      return;
    end
    if (hk_dv_cfg::mgr_bytes(0) < XBYTES || hk_dv_cfg::mgr_bytes(1) < XBYTES) begin
      error("needs managers 0 and 1 with ports of at least 64 bits");
      return;
    end
    if (env.model.exa.xref[s] == null) begin
      error($sformatf("no reference monitor for subordinate %0d", s));
      return;
    end
    n_pool = hk_dv_cfg::excl_monitors + 1;
    if (n_pool > MAX_POOL || 1 + (n_pool - 1) / 2 >= W_ID) begin
      error($sformatf(
            "%0d monitors: the pool needs more pairs than the test has lines or IDs",
            hk_dv_cfg::excl_monitors
            ));
      return;
    end
    a_addr = base + A_OFF;
    b_addr = base + B_OFF;
    c_addr = base + C_OFF;
    fork
      watch_sub_port(s);
    join_none
    sub_watch_on = 1'b1;
    sub_latency(s, 0, 0, 0, 0);
    a_val = urand64();
    b_val = urand64();
    c_val = urand64();
    value_write(0, a_addr, a_val, XBYTES);
    value_write(0, b_addr, b_val, XBYTES);
    value_write(0, c_addr, c_val, XBYTES);
    for (int unsigned k = 0; k < n_pool; k++) begin
      pool_val[k] = urand64();
      value_write(1, pool_addr(k), pool_val[k], XBYTES);
    end
    $display("HK_INFO %s: subordinate %0d, A 0x%0h, B 0x%0h, C 0x%0h, pool of %0d pairs at 0x%0h",
             name, s, a_addr, b_addr, c_addr, n_pool, pool_addr(0));
    // Scenario 1.
    foreach (LB_LIST[j]) begin
      sub_latency(s, 0, 0, LB_LIST[j], LB_LIST[j]);
      for (int unsigned d = LB_LIST[j] - D_BELOW; d <= LB_LIST[j] + D_ABOVE; d++) begin
        round1(LB_LIST[j], d, ok);
        if (!ok) return;
      end
    end
    foreach (rounds[i]) place(i);
    lb2 = LB_LIST[0];
    foreach (rounds[i])
      if (rounds[i].lb == lb2 && !rounds[i].pass && (!d_flip_set || rounds[i].d < d_flip)) begin
        d_flip = rounds[i].d;
        d_flip_set = 1'b1;
      end
    if (!d_flip_set) begin
      error($sformatf("scenario 1, LB %0d: no exclusive write failed in the window", lb2));
      return;
    end
    $display("HK_INFO %s: scenario 1 done at cycle %0d; first failing d at LB %0d: %0d", name,
             hk_dv_cfg::cycle(), lb2, d_flip);
    // Scenario 2.
    sub_latency(s, 0, 0, lb2, lb2);
    for (int unsigned d = d_flip - D2_BELOW; d <= d_flip + D2_ABOVE; d++) begin
      round2(lb2, d, ok);
      if (!ok) return;
      place(rounds.size() - 1);
    end
    sub_latency(s, 0, 0, 0, 0);
    check_near(1, N_NEAR_1);
    check_near(2, N_NEAR_2);
    if (n_unjudged != 0)
      error($sformatf("%0d exclusive writes were not judged by the reference monitor", n_unjudged));
    // (e) The lines end at their last written values.
    value_read(0, a_addr, XBYTES, x);
    if (x != a_val) error($sformatf("A reads 0x%0h at the end, expected 0x%0h", x, a_val));
    value_read(0, b_addr, XBYTES, x);
    if (x != b_val) error($sformatf("B reads 0x%0h at the end, expected 0x%0h", x, b_val));
    value_read(0, c_addr, XBYTES, x);
    if (x != c_val) error($sformatf("C reads 0x%0h at the end, expected 0x%0h", x, c_val));
    for (int unsigned k = 0; k < n_pool; k++) begin
      value_read(1, pool_addr(k), XBYTES, x);
      if (x != pool_val[k])
        error($sformatf("pool line %0d reads 0x%0h at the end, expected 0x%0h", k, x, pool_val[k]));
    end
  endtask

  function void report_scen(int unsigned sc);
    int hist_p[int];
    int hist_f[int];
    int unsigned n;
    int unsigned np;
    int unsigned nf;
    int unsigned nr;
    int unsigned npass;
    string line;
    string outc;
    string src;
    string dl;
    string rp;
    longint unsigned act;
    npass = 0;
    foreach (rounds[i]) begin
      if (rounds[i].scen != sc) continue;
      if (rounds[i].pass) npass++;
      outc = hk_excl_ref::pick(rounds[i].pass, "pass", "fail");
      src  = hk_excl_ref::pick(rounds[i].pass, "", " (F)");
      act  = rounds[i].pass ? rounds[i].aw_x : rounds[i].aw_f - 64'(f_off);
      dl   = rounds[i].placed ? $sformatf("%0d", rounds[i].delta) : "unknown";
      rp   = hk_excl_ref::pick(rounds[i].repl, ", arm by replacement", "");
      $display("HK_INFO %s: scenario %0d LB %0d d %0d: %s, forward %0d, act %0d%s, distance %s%s",
               name, sc, rounds[i].lb, rounds[i].d, outc, rounds[i].fwd, act, src, dl, rp);
      if (!rounds[i].placed) continue;
      if (rounds[i].pass)
        hist_p[rounds[i].delta] = hist_p.exists(rounds[i].delta) ? hist_p[rounds[i].delta] + 1 : 1;
      else
        hist_f[rounds[i].delta] = hist_f.exists(rounds[i].delta) ? hist_f[rounds[i].delta] + 1 : 1;
    end
    line = "";
    for (int k = -40; k <= 40; k++) begin
      if (!hist_p.exists(k) && !hist_f.exists(k)) continue;
      line = {
        line,
        $sformatf(
            " %0d:%0dp/%0df", k, hist_p.exists(k) ? hist_p[k] : 0, hist_f.exists(k) ? hist_f[k] : 0
        )
      };
    end
    near_counts(sc, n, np, nf, nr);
    $display("HK_INFO %s: scenario %0d: %0d rounds, %0d passed, %0d failed; distance:%s", name, sc,
             nr, npass, nr - npass, line);
    $display("HK_INFO %s: scenario %0d: %0d rounds within %0d cycles (%0d passed, %0d failed)",
             name, sc, n, NEAR, np, nf);
  endfunction

  virtual function void report();
    if (f_off_set)
      $display(
          "HK_INFO %s: F's AW %0d cycles after a passing exclusive write's%s",
          name,
          f_off,
          hk_excl_ref::pick(
              f_off_bad, " (not constant)", ""
          )
      );
    report_scen(1);
    report_scen(2);
    $display("HK_INFO %s: %0d wrong data values, %0d writes not judged", name, n_data_bad,
             n_unjudged);
    report_exatom();
  endfunction
endclass
