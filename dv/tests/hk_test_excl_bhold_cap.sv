// Hickory-AXI test excl_bhold_cap: a failing exclusive write whose hold keeps a claim that never
// ends gets its B at its cap, not earlier and not later (exclusive monitor page, "Exclusive
// write": the hold ends when none of its claims lasts or at its cap, the third hold-epoch
// boundary after its acceptance, at least 2 * HOLD + 64 and fewer than 3 * HOLD + 192 cycles
// after it; "Liveness rule"; "Hazards and deadlock"). At the first synchronous fabric-width
// subordinate with the crossbar's exclusive monitor and atomic engine (smartnic-main S4),
// zero-wait, on the 8 bytes at Y = its base + 0x7400, every exclusive access with ID 1:
// 1. M1 reads Y exclusively (8 bytes); M3 writes the 4 bytes at Y + 4 (a normal write that
//    clears M1's monitor and no other); M1 writes Y exclusively (it fails, its monitor not
//    armed: M1's pair F1 joins the failed pairs first); M1 reads Y again (a re-arm after a
//    write of its own: F1 stays failed and claims 8 bytes at Y).
// 2. M2 reads the 4 bytes at Y exclusively and writes them exclusively: the write fails behind
//    F1's claim (M2's pair F2 joins behind F1) and its B is held while F1's claim lasts.
// 3. Repeated, each PERIOD cycles after the one before ended: M3 writes Y + 4 (F1's claim ends,
//    F2's held B is released); M1 writes Y exclusively (fails: not armed; F1 stays failed, tried)
//    and reads Y exclusively (F1 claims again); once F2's B is in, M2 reads Y exclusively (a re-arm
//    after a write of its own: F2 stays failed, its claim renewed, never interrupted) and writes Y
//    exclusively (fails behind F1's new claim, held).
// 4. After the second repetition M0 reads the 4 bytes at Y exclusively and writes them
//    exclusively: the write fails behind F2's claim (and F1's), and its hold keeps F2's claim,
//    which the repetitions keep alive past the cap. The repetitions go on until M0's B is in,
//    and two more.
// Why this holds a claim past the cap (exclusive monitor page, "Liveness rule"): a claim is renewed
// only by its pair's re-arm after an exclusive write of its own that did not end the claim, and
// that write fails, without the pair leaving, only behind a claim ahead of it or while its monitor
// is not armed. F2's writes fail behind F1's claims, so F2 re-arms once per repetition (within HOLD
// of its previous read, checked) and claims without a gap. F1, ahead of every other, cannot renew
// that way; M3's normal write clears its monitor (not F2's: the ranges do not overlap), F1's write
// then fails while not armed, and its next read claims again: F1's claim has a gap at each
// repetition, F2's has none. F1's claims overlap F2's bytes (the aligned 8-byte block holds them),
// so each of F2's writes, decided while F1 claims, fails.
// Checks: M0's B comes at least 2 * HOLD + 64 cycles after its AW handshake (its acceptance
// is no earlier) and at most 3 * HOLD + 192 + PATH_SLACK cycles after it; the reference
// monitor's claim of F2 lasts without a gap from M0's AW to M0's B; every exclusive write of
// M0, M1 and M2 fails (OKAY) and none passes; each held B of F2 comes after M3's next write's
// AW and within PATH_SLACK cycles of it (the end of F1's claim); F2 re-arms within HOLD of its
// previous read; the data is exact (the exclusive reads return the 4 bytes at Y as written
// first and the 4 at Y + 4 as M3 wrote them last; the 8 bytes end so). The scoreboard and the
// reference model check every response, and the exclusive monitor's checker the cap at the
// unit; these checks compare only with values that the test wrote and with the page's figures.
class hk_test_excl_bhold_cap extends hk_test_exlive_base;
  localparam bit [15:0] ID = 16'd1;
  localparam bit [63:0] Y_OFF = 64'h7400;
  // HOLD of the node's monitor (exclusive monitor page, "Parameters").
  localparam int unsigned HOLD = 512;
  // PATH_SLACK: the cycles from an AW handshake at a manager port to its acceptance at the
  // unit and from a made B to the B handshake at the manager, a handful each (architecture
  // specification, "Latency": 4 cycles for a request to reach the subordinate, 3 for a
  // response to come back), with the clear two cycles after a forward and the claim's drop;
  // well within 32.
  localparam int unsigned PATH_SLACK = 32;
  localparam int unsigned CAP_MIN = 2 * HOLD + 64;  // 1,088 cycles
  localparam int unsigned CAP_MAX = 3 * HOLD + 192 + PATH_SLACK;  // 1,760 cycles
  localparam int unsigned PERIOD = 150;
  localparam int unsigned M0_AFTER = 2;  // repetitions before M0's pair
  localparam int unsigned MORE_AFTER = 2;  // repetitions after M0's B
  localparam int unsigned MAX_REP = 40;
  localparam int unsigned M_F1 = 1;
  localparam int unsigned M_F2 = 2;
  localparam int unsigned M_WR = 3;

  int s;
  bit [63:0] y;
  bit [63:0] v_init;  // the 8 bytes at Y as written first
  bit [63:0] v_hi;  // the 4 bytes at Y + 4 as M3 wrote them last
  hk_axi_txn f2_wr;  // F2's exclusive write awaiting its B
  hk_axi_txn w0;  // M0's exclusive write
  int unsigned n_rep;
  int unsigned n_f1_wr;
  int unsigned n_f2_wr;
  int unsigned n_f2_held_ok;
  longint unsigned f2_rd_last;
  longint unsigned f2_rd_gap_max;
  int unsigned n_data_bad;
  // The reference monitor's claim of F2, sampled every cycle while watching: the first cycle
  // without it from M0's AW on (0: none), the cycles it was seen in that span, F1's gaps.
  bit watch;
  longint unsigned f2_drop_c;
  longint unsigned f2_claim_cycles;
  int unsigned f1_gaps;
  bit f1_prev;

  function new();
    super.new("excl_bhold_cap");
    max_cycles = 100_000;
  endfunction

  // The reference monitor of the target, its records so far taken in.
  function hk_excl_ref ref_mon();
    env.model.exa.xdrain();
    return env.model.exa.xref[s];
  endfunction

  // The reference monitor's claim of pair {m, ID}: its monitor with the pair's record claims.
  function bit ref_claim(hk_excl_ref r, int unsigned m);
    foreach (r.rec[i]) if (r.rec[i] && r.mgr[i] == m && r.mid[i] == ID) return r.claim(i);
    return 1'b0;
  endfunction

  // Every cycle: the reference monitor's claims of F1 and F2.
  task watch_claims();
    hk_excl_ref r;
    bit c1;
    bit c2;
    forever begin
      wait_cycles(1);
      if (!watch) continue;
      r  = ref_mon();
      c1 = ref_claim(r, M_F1);
      c2 = ref_claim(r, M_F2);
      if (f1_prev && !c1) f1_gaps++;
      f1_prev = c1;
      if (w0 != null && w0.t_req != 0 && !w0.done) begin
        if (c2) f2_claim_cycles++;
        else if (f2_drop_c == 0) f2_drop_c = hk_dv_cfg::cycle();
      end
    end
  endtask

  // The 4 bytes at a as a one-beat read rd returned them.
  function bit [63:0] word_at(hk_axi_txn rd, bit [63:0] a);
    bit [7:0] v[$];
    read_bytes(rd, a, 4, v);
    return le_value(v);
  endfunction

  function void check_word(hk_axi_txn rd, bit [63:0] a, bit [63:0] exp, string who);
    bit [63:0] x;
    x = word_at(rd, a);
    if (x != exp) begin
      n_data_bad++;
      error($sformatf(
            "%s (AR at %0d) returned 0x%0h at 0x%0h, expected 0x%0h", who, rd.t_req, x, a, exp));
    end
  endfunction

  // An exclusive read of manager m of 2^size bytes at Y, waited for; its bytes checked.
  task ex_read(int unsigned m, int unsigned size, output hk_axi_txn rd);
    excl_read(m, y, ID, size, rd);
    if (!rd.done) return;
    check_word(rd, y, v_init & 64'hFFFF_FFFF, $sformatf("M%0d's exclusive read", m));
    if (size == 3) check_word(rd, y + 64'd4, v_hi, $sformatf("M%0d's exclusive read", m));
  endtask

  // The exclusive write for read rd with random data; sent, not waited for.
  function hk_axi_txn ex_write(hk_axi_txn rd);
    hk_axi_txn wr;
    wr = excl_write_for(rd);
    fill_wdata(wr, 100);
    env.send(wr);
    return wr;
  endfunction

  function void expect_fail(hk_axi_txn wr, string who);
    if (wr.done && wr.bresp != hk_axi_txn::RESP_OKAY)
      error($sformatf(
            "%s's exclusive write (AW at %0d) got %s; the page fails it (OKAY)",
            who,
            wr.t_req,
            hk_axi_txn::resp_name(
                wr.bresp
            )
            ));
  endfunction

  // M3's normal write of a new value to the 4 bytes at Y + 4; waited for. Returns the write.
  task m3_write(output hk_axi_txn t);
    bit [63:0] x;
    bit [ 7:0] v [$];
    do x = 64'($urandom); while (x == v_hi);
    t = new_txn(M_WR, 1'b1, y + 64'd4, 2'b01, 8'd0, 3'd2, 16'd2);
    fill_wdata(t, 100);
    le_bytes(x, 4, v);
    put_bytes(t, y + 64'd4, v);
    send_wait(t);
    if (t.done) v_hi = x;
  endtask

  // F1's exclusive write of Y (fails: its monitor is not armed) and its next read.
  task f1_renew();
    hk_axi_txn rd;
    hk_axi_txn wr;
    rd = excl_read_at(M_F1, y, ID, 3, 1);
    wr = excl_write_for(rd);
    fill_wdata(wr, 100);
    send_wait(wr);
    n_f1_wr++;
    expect_fail(wr, "M1");
    ex_read(M_F1, 3, rd);
  endtask

  // F2's re-arm and its exclusive write (left to be held).
  task f2_renew();
    hk_axi_txn rd;
    f2_wr = null;
    ex_read(M_F2, 2, rd);
    if (!rd.done) return;
    if (f2_rd_last != 0 && rd.t_rsp - f2_rd_last > f2_rd_gap_max)
      f2_rd_gap_max = rd.t_rsp - f2_rd_last;
    f2_rd_last = rd.t_rsp;
    f2_wr = ex_write(rd);
    n_f2_wr++;
  endtask

  // One repetition of step 3; ok = 0 when a response did not come.
  task repetition(output bit ok);
    hk_axi_txn t;
    ok = 1'b0;
    m3_write(t);
    if (!t.done) return;
    f1_renew();
    // F2's held B: released by the end of F1's claim (M3's write).
    wait_b(f2_wr, CAP_MAX + 1000);
    if (!f2_wr.done) return;
    expect_fail(f2_wr, "M2");
    if (f2_wr.t_rsp <= t.t_req || f2_wr.t_rsp > t.t_req + 64'(PATH_SLACK))
      error($sformatf(
            "M2's held B came at %0d; the end of F1's claim (M3's write, AW at %0d) %s %0d cycles",
            f2_wr.t_rsp,
            t.t_req,
            "releases it, after that AW and within",
            PATH_SLACK
            ));
    else n_f2_held_ok++;
    f2_renew();
    if (f2_wr == null) return;
    n_rep++;
    ok = 1'b1;
  endtask

  virtual task body();
    bit [63:0] base;
    hk_axi_txn rd;
    hk_axi_txn wr;
    hk_axi_txn t;
    bit [63:0] x;
    longint unsigned w;
    int unsigned n_more;
    bit ok;
    if (!need_fabric_units()) return;
    s = liveness_sub(Y_OFF + 64'd8, base);
    if (s < 0) return;
    if (hk_dv_cfg::num_mgr < 4 || hk_dv_cfg::excl_monitors < 3) begin
      error("needs four managers and three exclusive monitors per subordinate (smartnic-main)");
      return;
    end
    for (int unsigned m = 0; m < 4; m++) begin
      if (hk_dv_cfg::mgr_bytes(m) < 8 || hk_dv_cfg::mgr_port_async[m]) begin
        error($sformatf("manager %0d: needs a synchronous port of at least 64 bits", m));
        return;
      end
    end
    if (env.model.exa.xref[s] == null) begin
      error($sformatf("no reference monitor for subordinate %0d", s));
      return;
    end
    y = base + Y_OFF;
    sub_latency(s, 0, 0, 0, 0);
    v_init = urand64();
    value_write(0, y, v_init, 8);
    v_hi = v_init >> 32;
    fork
      watch_claims();
    join_none
    watch = 1'b1;
    // Step 1.
    ex_read(M_F1, 3, rd);
    if (!rd.done) return;
    m3_write(t);
    wr = excl_write_for(rd);
    fill_wdata(wr, 100);
    send_wait(wr);
    n_f1_wr++;
    expect_fail(wr, "M1");
    ex_read(M_F1, 3, rd);
    if (!rd.done) return;
    // Step 2.
    f2_renew();
    if (f2_wr == null) return;
    $display("HK_INFO %s: subordinate %0d, Y = 0x%0h; steps 1 and 2 done at cycle %0d", name, s, y,
             hk_dv_cfg::cycle());
    // Step 3, and step 4 after M0_AFTER repetitions.
    n_more = 0;
    while (n_more < MORE_AFTER && n_rep < MAX_REP) begin
      wait_cycles(PERIOD);
      repetition(ok);
      if (!ok) return;
      if (n_rep == M0_AFTER && w0 == null) begin
        ex_read(0, 2, rd);
        if (!rd.done) return;
        w0 = ex_write(rd);
        $display("HK_INFO %s: M0's exclusive write sent at cycle %0d", name, hk_dv_cfg::cycle());
      end
      if (w0 != null && w0.done) n_more++;
      if (w0 != null && !w0.done && w0.t_req != 0 &&
          hk_dv_cfg::cycle() > w0.t_req + 64'(CAP_MAX) + 64'(PERIOD)) begin
        error($sformatf(
              "M0's exclusive write (AW at %0d) got no B within %0d cycles (the page's cap %s",
              w0.t_req,
              CAP_MAX,
              "with the path slack)"
              ));
        break;
      end
    end
    watch = 1'b0;
    // The last held B of F2: F1's claim ends at M3's write.
    m3_write(t);
    wait_b(f2_wr, CAP_MAX + 1000);
    expect_fail(f2_wr, "M2");
    if (w0 == null || !w0.done) begin
      error("M0's exclusive write was not answered");
      return;
    end
    // M0's B at the cap.
    expect_fail(w0, "M0");
    w = w0.t_rsp - w0.t_req;
    if (w < 64'(CAP_MIN))
      error($sformatf(
            "M0's held B came %0d cycles after its AW, before the cap (at least %0d): %s",
            w,
            CAP_MIN,
            "F2's claim, which its hold keeps, still lasted"
            ));
    if (w > 64'(CAP_MAX))
      error($sformatf(
            "M0's held B came %0d cycles after its AW, after the cap (at most %0d)", w, CAP_MAX));
    if (f2_drop_c != 0)
      error($sformatf(
            "the reference monitor's claim of F2 ended at cycle %0d, before M0's B at %0d %s",
            f2_drop_c,
            w0.t_rsp,
            "(the input did not keep the claim that the hold waits for)"
            ));
    if (f2_rd_gap_max >= 64'(HOLD))
      error($sformatf(
            "F2 re-armed %0d cycles after its previous read (the claim stays young for %0d)",
            f2_rd_gap_max,
            HOLD
            ));
    // The 8 bytes at Y.
    value_read(0, y, 8, x);
    if (x != ((v_hi << 32) | (v_init & 64'hFFFF_FFFF))) begin
      n_data_bad++;
      error($sformatf(
            "Y read 0x%0h at the end, expected 0x%0h", x, (v_hi << 32) | (v_init & 64'hFFFF_FFFF)));
    end
  endtask

  virtual function void report();
    hk_excl_ref r;
    r = (env != null && s >= 0) ? env.model.exa.xref[s] : null;
    if (w0 != null)
      $display(
          "HK_INFO %s: M0's exclusive write: AW at %0d, B %s at %0d, %0d cycles (cap %0d..%0d)",
          name,
          w0.t_req,
          hk_axi_txn::resp_name(
              w0.bresp
          ),
          w0.t_rsp,
          w0.t_rsp - w0.t_req,
          CAP_MIN,
          CAP_MAX
      );
    $display(
        "HK_INFO %s: F2's claim (reference) seen in %0d cycles of M0's wait, first gap at %0d %s",
        name, f2_claim_cycles, f2_drop_c, "(0: none)");
    $display("HK_INFO %s: %0d repetitions; M1 %0d, M2 %0d exclusive writes; %0d held Bs of M2 %s",
             name, n_rep, n_f1_wr, n_f2_wr, n_f2_held_ok, "released at M3's write");
    $display("HK_INFO %s: F1's claim had %0d gaps; F2's longest read-to-read %0d cycles; %0d %s",
             name, f1_gaps, f2_rd_gap_max, n_data_bad, "wrong data values");
    if (r != null)
      $display(
          "HK_INFO %s: reference monitor: %0d passed, %0d failed, n_leave_wr %0d, %s %0d",
          name,
          r.n_pass,
          r.n_fail,
          r.n_leave_wr,
          "n_leave_arm",
          r.n_leave_arm
      );
    report_exatom();
  endfunction
endclass
