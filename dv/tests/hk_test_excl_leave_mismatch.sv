// Hickory-AXI test excl_leave_mismatch: a failed pair that goes on with exclusive writes that its
// armed monitor does not match leaves the failed pairs, so that it holds no other pair back
// (exclusive monitor page, "Exclusive write", "Fail": a failing write whose pair's monitor is
// armed and does not match it, being illegal or of another start address or number of bytes,
// makes the pair leave the failed pairs; "Liveness rule", "Definitions"). At the first
// synchronous fabric-width subordinate with the crossbar's exclusive monitor and atomic engine
// (smartnic-main S4, bringup-min S0), zero-wait, on word A = its base + 0x7000 (the 16 bytes
// from A written first), with ID 1 for every exclusive access:
// 1. M0 and M1 read A exclusively (4 bytes); M0's exclusive write passes (clearing M1's
//    monitor) and M1's fails (M1's monitor is not armed: its pair joins the failed pairs).
// 2. Phase A, one round per non-matching kind k below, in lockstep:
//    a. M1 reads A exclusively (a re-arm after a write of its own: its pair stays failed and
//       claims);
//    b. M0 reads A exclusively and writes it exclusively; the write fails behind M1's claim and
//       its B is held;
//    c. HELD_WAIT cycles after that write's AW, M1 writes kind k exclusively: its armed monitor
//       does not match it, so M1's pair leaves and the claim that holds M0's B ends;
//    d. M1 reads A exclusively (its pair is not failed);
//    e. M0 reads A and writes it exclusively: it passes (no claim is ahead) and clears M1's
//       monitor;
//    f. M1 writes kind k again: its monitor is not armed, so its pair joins the failed pairs.
// 3. Phase B, free running: M1 repeats an exclusive read of A and, 0 to M1_DELAY_MAX cycles
//    after its data, an exclusive write of the next kind, 0 to M1_GAP_MAX cycles after its B
//    the next read; M0 repeats exclusive pairs on A (read, then the write of a new value), 0 to
//    M0_GAP_MAX cycles apart, until N_PASS_B of them have passed.
// Non-matching kinds (M1's monitor holds 4 bytes at A): 8 bytes at A (one beat); 2 bytes at A;
// 4 bytes at A + 4; 8 bytes at A in two beats of 4; FIXED, two beats of 2 bytes at A (the
// monitor's start and number of bytes, illegal only because FIXED has more than one beat). The
// other illegal forms (a number of bytes that is not a power of two, an unaligned address)
// break the AMBA AXI protocol specification's rules for a manager's exclusive access, and the
// testbench's transaction check refuses to send them. M1 never writes the start and size it
// read.
// Checks: M0 never fails MAX_TRIES times in a row (derivation at MAX_TRIES); phase A's step b
// fails and is answered after M1's write of step c has its AW and within PATH_SLACK cycles of
// it, step e passes; in phase B every failing write of M0 is answered within PATH_SLACK
// cycles of the AW of the first write of M1 that has its AW at least PATH_SLACK cycles after
// M0's (the leave that ends the claim); every exclusive write of M0 is answered within B_BOUND
// cycles of its AW; the reference monitor saw a failed pair leave at each write of step c
// (its n_leave_wr rises by one) and at least one leave at a write in all; the data is exact
// (M0 reads the value of its last passing write, M1 that value or one that M0 has sent, and
// the 16 bytes end as written, M1's writes having changed nothing). The scoreboard and the
// reference model check every response; these checks compare only with values that the test
// wrote and with the page's figures.
class hk_test_excl_leave_mismatch extends hk_test_exlive_base;
  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned WORD_SIZE = 2;  // AxSIZE of 4 bytes
  localparam bit [15:0] ID = 16'd1;
  localparam bit [63:0] A_OFF = 64'h7000;
  localparam int unsigned N_KINDS = 5;
  // HOLD of the node's monitor in both configurations (exclusive monitor page, "Parameters").
  localparam int unsigned HOLD = 512;
  // PATH_SLACK: the cycles from an AW handshake at a manager port to the write's acceptance at
  // the unit (manager port slice, remapper, request crossbar, the firewall's register, the
  // decision's waits of at most a few cycles) and from a made B to the B handshake at the
  // manager (the unit's B register, response crossbar, manager port slice): a handful of
  // cycles each (architecture specification, "Latency": 4 cycles for a request to reach the
  // subordinate, 3 for a response to come back), well within 32.
  localparam int unsigned PATH_SLACK = 32;
  // Exclusive monitor page, "Hazards and deadlock": a failing write's hold lasts fewer than
  // 3 * HOLD + 192 cycles after its acceptance, whatever any manager requests later.
  localparam int unsigned B_BOUND = 3 * HOLD + 192 + PATH_SLACK;  // 1,760 cycles
  // Derivation of MAX_TRIES from the page. Pairs: P0 (M0, ID 1) and P1 (M1, ID 1); no other
  // pair arms a monitor, so neither loses its monitor by replacement; the only forwarded
  // writes to the 16 bytes after step 1 are M0's passing exclusive writes (M1's never match, so
  // they all fail and are not forwarded); M0 sends one pair at a time, so its monitor is armed
  // and matches at each of its writes. Hence a write of M0 fails only behind a claim ahead of
  // it: P1 failed, claiming (young, armed or parked after a write of its own) and ahead of P0.
  // Let M0's write fail at its decision d. P1's claim then ends only when P1 leaves (it never
  // passes; it re-reads within HOLD cycles of its last arm, always after a write of its own,
  // so its monitor stays young and a re-arm keeps it failed), and P1 leaves at the act of its
  // first write after d: that write acts while P1's monitor is armed (only a pass of M0 could
  // clear it or lose its parked read, and M0 has none between d and its next write), and it
  // does not match. The held B of M0 is released then (the other ends of the hold do not come
  // first: no B of M0's fabric ID comes from below and the records suffice). At M0's next
  // decision P1 has not joined again (joining needs a write of P1 while its monitor is not
  // armed, which needs a pass of M0 first), so no claim is ahead of P0, and that write passes.
  // So M0 never fails twice in a row: each of its pairs after a failure passes, and the first
  // attempt after a pass passes or fails once. At most 2 attempts per pass.
  localparam int unsigned MAX_TRIES = 2;
  localparam int unsigned HELD_WAIT = 40;
  localparam int unsigned N_PASS_B = 24;
  localparam int unsigned M0_GAP_MAX = 40;
  localparam int unsigned M1_DELAY_MAX = 100;
  localparam int unsigned M1_GAP_MAX = 20;
  localparam int unsigned MAX_TRIES_B = 4 * N_PASS_B;

  int s;
  bit [63:0] a;
  // The 16 bytes from A as written first (lo: A..A+7, hi: A+8..A+15).
  bit [63:0] v_init_lo;
  bit [63:0] v_init_hi;
  // The value of A's word: after M0's last passing exclusive write (its B received).
  bit [63:0] v_last;
  // Every value that M0 has sent in an exclusive write.
  bit [63:0] sent_vals[$];
  // M1's non-matching writes, in order, and per kind: sent, and how many made the reference
  // monitor see a failed pair leave.
  hk_axi_txn m1_wr_all[$];
  int unsigned n_kind_sent[N_KINDS];
  int unsigned n_kind_leave[N_KINDS];
  int unsigned n_kind_leave_a[N_KINDS];
  // M0's exclusive writes: count, passes, failures, the current and the longest run of
  // attempts without a pass, the longest B wait of a pass and of a failure.
  int unsigned n_tries;
  int unsigned n_pass;
  int unsigned n_fail;
  int unsigned run;
  int unsigned max_run;
  longint unsigned max_wait_pass;
  longint unsigned max_wait_fail;
  int unsigned n_held_checked;
  int unsigned n_data_bad;
  int unsigned n_rounds_a;
  int unsigned n_pass_b;
  int unsigned n_tries_b;
  bit m1_stop;
  bit m1_run;
  bit m0_stop;

  function new();
    super.new("excl_leave_mismatch");
    max_cycles = 200_000;
  endfunction

  // The reference monitor of the target, its records so far taken in.
  function hk_excl_ref ref_mon();
    env.model.exa.xdrain();
    return env.model.exa.xref[s];
  endfunction

  // Value (4 bytes) that a one-beat read rd returned at A.
  function bit [63:0] word_of(hk_axi_txn rd);
    bit [7:0] v[$];
    read_bytes(rd, a, WORD_BYTES, v);
    return le_value(v);
  endfunction

  function bit sent_value(bit [63:0] x);
    foreach (sent_vals[i]) if (sent_vals[i] == x) return 1'b1;
    return 1'b0;
  endfunction

  // A 4-byte value that M0 has not used and that differs from the word's present value.
  function bit [63:0] fresh_value();
    bit [63:0] r;
    do r = 64'($urandom); while (r == v_last || r == (v_init_lo & 64'hFFFF_FFFF) || sent_value(r));
    return r;
  endfunction

  static function string kind_name(int unsigned k);
    case (k)
      0: return "8 bytes at A";
      1: return "2 bytes at A";
      2: return "4 bytes at A+4";
      3: return "2 x 4 bytes at A";
      default: return "FIXED 2 x 2 bytes at A (illegal)";
    endcase
  endfunction

  // M1's exclusive write of kind k (none matches its monitor of 4 bytes at A), with the
  // attributes of its read rd and random data on every strobe; not sent.
  function hk_axi_txn mismatch_write(int unsigned k, hk_axi_txn rd);
    hk_axi_txn t;
    case (k)
      0: t = new_txn(1, 1'b1, a, 2'b01, 8'd0, 3'd3, ID);
      1: t = new_txn(1, 1'b1, a, 2'b01, 8'd0, 3'd1, ID);
      2: t = new_txn(1, 1'b1, a + 64'd4, 2'b01, 8'd0, 3'd2, ID);
      3: t = new_txn(1, 1'b1, a, 2'b01, 8'd1, 3'd2, ID);
      default: t = new_txn(1, 1'b1, a, 2'b00, 8'd1, 3'd1, ID);
    endcase
    t.lock  = 1'b1;
    t.cache = rd.cache;
    t.prot  = rd.prot;
    fill_wdata(t, 100);
    return t;
  endfunction

  // Sends M1's write of kind k for read rd and waits for its B (OKAY: it fails); returns 1 when
  // the reference monitor saw M1's pair leave the failed pairs at it.
  task m1_mismatch(int unsigned k, hk_axi_txn rd, output hk_axi_txn t, output bit left);
    longint unsigned n0;
    n0 = ref_mon().n_leave_wr;
    t  = mismatch_write(k, rd);
    m1_wr_all.push_back(t);
    n_kind_sent[k]++;
    env.send(t);
    wait_b(t, B_BOUND + 1000);
    left = (ref_mon().n_leave_wr != n0);
    if (left) n_kind_leave[k]++;
    if (t.done && t.bresp != hk_axi_txn::RESP_OKAY)
      error($sformatf(
            "M1's non-matching exclusive write (%s) got %s; the page fails it (OKAY)",
            kind_name(
                k
            ),
            hk_axi_txn::resp_name(
                t.bresp
            )
            ));
  endtask

  // M1's exclusive read of A; its value is exact (exact = 1: M0 has no write in flight) or
  // the word's value at its AR or a value that M0 has sent.
  task m1_read(bit exact, output hk_axi_txn rd);
    bit [63:0] v0;
    bit [63:0] x;
    v0 = v_last;
    excl_read(1, a, ID, WORD_SIZE, rd);
    if (!rd.done) return;
    x = word_of(rd);
    if (x != v0 && x != v_last && (exact || !sent_value(x))) begin
      n_data_bad++;
      error($sformatf(
            "M1's exclusive read of A (AR at %0d) returned 0x%0h, expected 0x%0h%s",
            rd.t_req,
            x,
            v0,
            hk_excl_ref::pick(
                !exact, " or a value that M0 has sent", ""
            )
            ));
    end
  endtask

  // M0's exclusive read of A (it returns the value of M0's last passing write) and the write
  // of a new value; the write is sent, not waited for. wr is null when the read failed.
  task m0_pair(output hk_axi_txn wr, output bit [63:0] x);
    hk_axi_txn rd;
    bit [63:0] y;
    wr = null;
    excl_read(0, a, ID, WORD_SIZE, rd);
    if (!rd.done) return;
    y = word_of(rd);
    if (y != v_last) begin
      n_data_bad++;
      error($sformatf(
            "M0's exclusive read of A (AR at %0d) returned 0x%0h, expected 0x%0h %s",
            rd.t_req,
            y,
            v_last,
            "(M0's last passing write)"
            ));
    end
    x = fresh_value();
    sent_vals.push_back(x);
    wr = send_excl_write(rd, x, WORD_BYTES);
  endtask

  // After the B of M0's exclusive write wr of value x: the bounds and the run of attempts.
  function void m0_account(hk_axi_txn wr, bit [63:0] x);
    longint unsigned w;
    hk_axi_txn first;
    if (!wr.done) return;
    n_tries++;
    run++;
    w = wr.t_rsp - wr.t_req;
    if (w > 64'(B_BOUND))
      error($sformatf(
            "M0's exclusive write got its B %0d cycles after its AW (bound %0d)", w, B_BOUND));
    if (wr.bresp == hk_axi_txn::RESP_EXOKAY) begin
      v_last = x;
      n_pass++;
      if (run > max_run) max_run = run;
      run = 0;
      if (w > max_wait_pass) max_wait_pass = w;
      return;
    end
    if (wr.bresp != hk_axi_txn::RESP_OKAY) begin
      error($sformatf(
            "M0's exclusive write got %s (EXOKAY or OKAY expected)", hk_axi_txn::resp_name(wr.bresp)
            ));
      return;
    end
    n_fail++;
    if (w > max_wait_fail) max_wait_fail = w;
    if (run > max_run) max_run = run;
    if (run >= MAX_TRIES)
      error($sformatf(
            "M0's exclusive write (AW at %0d) failed: %0d attempts in a row without a pass %s %0d)",
            wr.t_req,
            run,
            "(the page allows at most",
            MAX_TRIES
            ));
    // The hold ends at the leave of M1's pair: no later than the act of the first write of M1
    // with its AW at least PATH_SLACK cycles after M0's (that one acts after M0's decision).
    first = null;
    foreach (m1_wr_all[i]) begin
      if (m1_wr_all[i].t_req != 0 && m1_wr_all[i].t_req >= wr.t_req + 64'(PATH_SLACK)) begin
        first = m1_wr_all[i];
        break;
      end
    end
    if (first != null) begin
      n_held_checked++;
      if (wr.t_rsp > first.t_req + 64'(PATH_SLACK))
        error($sformatf(
              "M0's failing exclusive write (AW at %0d) got its B at %0d, more than %0d %s %0d",
              wr.t_req,
              wr.t_rsp,
              PATH_SLACK,
              "cycles after the AW of M1's next non-matching write (its pair's leave) at",
              first.t_req
              ));
    end
  endfunction

  // Phase A, one round with kind k.
  task round_a(int unsigned k);
    hk_axi_txn rd1;
    hk_axi_txn w0;
    hk_axi_txn w1;
    bit [63:0] x;
    bit left;
    // a.
    m1_read(1'b1, rd1);
    if (!rd1.done) return;
    // b.
    m0_pair(w0, x);
    if (w0 == null) return;
    while (w0.t_req == 0 && !w0.done) wait_cycles(1);
    wait_cycles(HELD_WAIT);
    if (w0.done)
      error($sformatf(
            "round %0d: M0's exclusive write got its B (%s) at %0d, before M1's write; %s",
            k,
            hk_axi_txn::resp_name(
                w0.bresp
            ),
            w0.t_rsp,
            "the page fails it behind M1's claim and holds its B while the claim lasts"
            ));
    // c.
    m1_mismatch(k, rd1, w1, left);
    wait_b(w0, B_BOUND + 1000);
    if (!w0.done) return;
    if (w0.bresp != hk_axi_txn::RESP_OKAY)
      error($sformatf(
            "round %0d: M0's exclusive write during M1's claim got %s; the page fails it (OKAY)",
            k,
            hk_axi_txn::resp_name(
                w0.bresp
            )
            ));
    else if (w1.t_req != 0 && w0.t_rsp <= w1.t_req)
      error($sformatf(
            "round %0d: M0's failing exclusive write got its B at %0d, before M1's %s %0d",
            k,
            w0.t_rsp,
            "non-matching write (the end of the claim that holds it) had its AW at",
            w1.t_req
            ));
    m0_account(w0, x);
    if (left) n_kind_leave_a[k]++;
    else
      error($sformatf(
            "round %0d: the reference monitor saw no failed pair leave at M1's write (%s)",
            k,
            kind_name(
                k
            )
            ));
    // d.
    m1_read(1'b1, rd1);
    if (!rd1.done) return;
    // e.
    m0_pair(w0, x);
    if (w0 == null) return;
    wait_b(w0, B_BOUND + 1000);
    if (!w0.done) return;
    if (w0.bresp != hk_axi_txn::RESP_EXOKAY)
      error($sformatf(
            "round %0d: M0's exclusive write after M1's pair left got %s; the page passes it",
            k,
            hk_axi_txn::resp_name(
                w0.bresp
            )
            ));
    m0_account(w0, x);
    // f.
    m1_mismatch(k, rd1, w1, left);
    n_rounds_a++;
  endtask

  // Phase B: M1's loop.
  task m1_loop();
    hk_axi_txn rd;
    hk_axi_txn t;
    bit left;
    int unsigned k;
    k = 0;
    m1_run = 1'b1;
    while (!m1_stop) begin
      m1_read(1'b0, rd);
      if (!rd.done) break;
      wait_cycles(urange(0, M1_DELAY_MAX));
      m1_mismatch(k % N_KINDS, rd, t, left);
      if (!t.done) break;
      k++;
      wait_cycles(urange(0, M1_GAP_MAX));
    end
    m1_run = 1'b0;
  endtask

  // Phase B: M0's pairs.
  task m0_loop();
    hk_axi_txn w0;
    bit [63:0] x;
    while (n_pass_b < N_PASS_B && n_tries_b < MAX_TRIES_B && !m0_stop) begin
      wait_cycles(urange(0, M0_GAP_MAX));
      m0_pair(w0, x);
      if (w0 == null) break;
      wait_b(w0, B_BOUND + 1000);
      if (!w0.done) break;
      n_tries_b++;
      m0_account(w0, x);
      if (w0.bresp == hk_axi_txn::RESP_EXOKAY) n_pass_b++;
    end
    if (n_pass_b < N_PASS_B)
      error($sformatf(
            "phase B: M0 passed %0d times in %0d attempts (%0d passes asked for)",
            n_pass_b,
            n_tries_b,
            N_PASS_B
            ));
  endtask

  virtual task body();
    bit [63:0] base;
    bit ok;
    bit [63:0] x;
    bit [63:0] v_old;
    hk_excl_ref r;
    if (!need_fabric_units()) return;
    s = liveness_sub(A_OFF + 64'd16, base);
    if (s < 0) return;
    if (hk_dv_cfg::num_mgr < 2 || hk_dv_cfg::mgr_bytes(0) < 8 || hk_dv_cfg::mgr_bytes(1) < 8) begin
      error("needs two managers with ports of at least 64 bits");
      return;
    end
    if (env.model.exa.xref[s] == null) begin
      error($sformatf("no reference monitor for subordinate %0d", s));
      return;
    end
    a = base + A_OFF;
    sub_latency(s, 0, 0, 0, 0);
    v_init_lo = urand64();
    v_init_hi = urand64();
    value_write(0, a, v_init_lo, 8);
    value_write(0, a + 64'd8, v_init_hi, 8);
    v_last = v_init_lo & 64'hFFFF_FFFF;
    // Step 1.
    v_old  = fresh_value();
    sent_vals.push_back(v_old);
    x = fresh_value();
    sent_vals.push_back(x);
    fail_one_pair("step 1", 0, 1, a, ID, WORD_SIZE, WORD_BYTES, v_old, x, ok);
    if (!ok) return;
    v_last = v_old;
    $display("HK_INFO %s: subordinate %0d, A = 0x%0h; step 1 done at cycle %0d", name, s, a,
             hk_dv_cfg::cycle());
    // Phase A.
    for (int unsigned kk = 0; kk < N_KINDS; kk++) begin
      round_a(kk);
      if (n_rounds_a != kk + 1) return;
    end
    $display("HK_INFO %s: phase A done at cycle %0d (%0d rounds)", name, hk_dv_cfg::cycle(),
             n_rounds_a);
    // Phase B.
    fork
      m1_loop();
    join_none
    m0_loop();
    m1_stop = 1'b1;
    wait (!m1_run);
    // The 16 bytes: A's word holds M0's last passing write, the rest is as written first.
    value_read(0, a, 8, x);
    if (x != ((v_init_lo & 64'hFFFF_FFFF_0000_0000) | v_last)) begin
      n_data_bad++;
      error($sformatf(
            "A..A+7 read 0x%0h at the end, expected 0x%0h",
            x,
            (v_init_lo & 64'hFFFF_FFFF_0000_0000) | v_last
            ));
    end
    value_read(0, a + 64'd8, 8, x);
    if (x != v_init_hi) begin
      n_data_bad++;
      error($sformatf("A+8..A+15 read 0x%0h at the end, expected 0x%0h", x, v_init_hi));
    end
    r = ref_mon();
    if (r.n_leave_wr == 0)
      error("the reference monitor saw no failed pair leave at a non-matching write");
  endtask

  virtual function void report();
    hk_excl_ref r;
    r = (env != null && s >= 0) ? env.model.exa.xref[s] : null;
    $display("HK_INFO %s: M0 %0d exclusive writes, %0d passed, %0d failed; longest run %0d %s %0d)",
             name, n_tries, n_pass, n_fail, max_run, "attempts to a pass (at most", MAX_TRIES);
    $display("HK_INFO %s: M0's longest B wait: pass %0d, fail %0d cycles (bound %0d); %0d %s",
             name, max_wait_pass, max_wait_fail, B_BOUND, n_held_checked,
             "failing writes checked against M1's next leave");
    $display("HK_INFO %s: phase A %0d rounds; phase B %0d passes in %0d attempts; %0d %s", name,
             n_rounds_a, n_pass_b, n_tries_b, n_data_bad, "wrong data values");
    for (int unsigned k = 0; k < N_KINDS; k++)
    $display(
        "HK_INFO %s: M1 kind %0d (%s): %0d writes, %0d made its failed pair leave (%0d in %s",
        name,
        k,
        kind_name(
            k
        ),
        n_kind_sent[k],
        n_kind_leave[k],
        n_kind_leave_a[k],
        "phase A)"
    );
    if (r != null)
      $display(
          "HK_INFO %s: reference monitor: n_leave_wr %0d, n_leave_arm %0d, %0d passed, %0d failed",
          name,
          r.n_leave_wr,
          r.n_leave_arm,
          r.n_pass,
          r.n_fail
      );
    report_exatom();
  endfunction
endclass
