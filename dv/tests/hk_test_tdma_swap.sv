// Hickory-AXI test tdma_swap: the requirements' directed corner case "a slot-table swap while
// bursts are mid-flight" (registers chapter, "Arbiter registers"; arbiter page, "The swap
// (shadow tables)": the frame counts fabric cycles, and AW and AR share one frame and one
// swap).
// Phase 1, saturated: every manager streams reads and writes to the target port (which holds two
// of each at a time, so bursts are in flight at every moment) under table A, fully reserved
// (manager 0 holds 25% of the slots); with SWAP_DONE's interrupt enabled the test writes table
// B (fully reserved, other owners in another order, slots of two bursts) into the shadow
// registers, commits it, writes a locked register at once, polls ARB_STATUS until PENDING
// clears, checks irq, clears SWAP_DONE and checks irq again. Checks, from the subordinate port's
// grants: before the swap the grants follow table A's slot order; from one grant on they follow
// table B's from its slot 0, and that grant is at a frame boundary of table A, not earlier than
// the commit can reach the arbiter and not after the swap was seen; the shares of B's frames
// against the model; AR and AW change tables at the same frame boundary: the last grant under
// table A of each channel precedes the first grant under table B of the other by at most the
// time a decided grant waits for its handshake (burst_beats + 4 cycles), where separate swaps
// would be a frame of table A (at least 2 x burst_beats cycles) apart. The grant order is
// checked in both configurations (bringup-min's tables keep a manager's runs at two bursts,
// which its outstanding limit sustains: arbiter page, "Share under saturation").
// Phase 2, random: random bursts (all lengths, sizes, INCR/WRAP/FIXED) from every manager to the
// target with random backpressure and latency, and commits of random tables (TDMA off, random
// frames, slot lengths, owners, QoS, send limits) at random moments, each swap waited for.
// Both phases: the scoreboard checks that no beat is lost, duplicated, reordered or altered;
// the swap status bits and irq against the register model.
// Does not check: the cycle of the swap inside the frame's last grant (port-level view: the
// grant order only), phase 2's shares.
class hk_test_tdma_swap extends hk_test_arb_base;
  int unsigned n_random_swaps;
  int unsigned frames_b;

  function new();
    super.new("tdma_swap");
    max_cycles = 2_000_000;
    frames_default = 12;
    n_random_swaps = 6;
  endfunction

  // bringup-min: no manager more than two consecutive grants (see tdma_share).
  // smartnic-main: manager 0 holds 7 of 28 slots (25 %), the others 3; bringup-min: 1 of 3.
  function hk_arb_table tbl_a();
    int unsigned n_of[MAX_MGR];
    hk_arb_table t = new();
    n_of = '{default: 0};
    n_of[0] = few_out() ? 1 : 7;
    for (int unsigned m = 1; m < hk_dv_cfg::num_mgr; m++) n_of[m] = few_out() ? 2 : 3;
    t.set_split(n_of, hk_dv_cfg::num_mgr, 0, burst_beats);
    return t;
  endfunction

  // Fully reserved, owners in another order, 2 bursts per slot (smartnic-main: NUM_MGR + 1
  // slots, owner (3k + 1) mod NUM_MGR; bringup-min: managers 1, 0).
  function hk_arb_table tbl_b();
    hk_arb_table t = new();
    t.frame_len   = few_out() ? hk_dv_cfg::num_mgr : hk_dv_cfg::num_mgr + 1;
    t.slot_cycles = 2 * burst_beats;
    for (int unsigned k = 0; k < t.frame_len; k++) begin
      t.slot_res[k] = 1'b1;
      t.slot_mgr[k] = few_out() ? (hk_dv_cfg::num_mgr - 1 - k) : (3 * k + 1) % hk_dv_cfg::num_mgr;
    end
    return t;
  endfunction

  // Random settings; frames of at most 16 slots and mostly short slots, so that a swap under the
  // random traffic comes within a few thousand beats.
  function hk_arb_table tbl_random();
    hk_arb_table t = new();
    case ($urandom % 4)
      0: t.frame_len = 0;
      1: t.frame_len = urange(1, 4);
      default: t.frame_len = urange(1, (hk_dv_cfg::arb_slots < 16) ? hk_dv_cfg::arb_slots : 16);
    endcase
    t.slot_cycles = chance(15) ? urange(1, 256) : urange(1, 32);
    for (int unsigned k = 0; k < hk_dv_cfg::arb_slots; k++) begin
      t.slot_res[k] = chance(60);
      t.slot_mgr[k] = $urandom % hk_dv_cfg::num_mgr;
    end
    t.qos_en = chance(50);
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      t.send_limit[m] = chance(50) ? 0 : urange(1, 64);
    end
    return t;
  endfunction

  // Phase 1 on both channels.
  task saturated_swap();
    hk_arb_table a;
    hk_arb_table b;
    longint unsigned t_done;
    longint unsigned got_r[MAX_MGR];
    longint unsigned got_w[MAX_MGR];
    longint unsigned dummy[MAX_MGR];
    int unsigned g_a0[2];
    int unsigned g_c[2];
    int unsigned g_s[2];
    int unsigned g_end[2];
    int unsigned n_win;
    bit ok;
    longint unsigned waited;
    int unsigned pat_a[$];
    int unsigned pat_b[$];
    int k_b[2];
    hk_arb_table off;
    off = new();
    a   = tbl_a();
    b   = tbl_b();
    feed_all(1'b1, 1'b1);
    start_feeding();
    program_table(a, swap_bound(off), t_done);
    measure(64, dummy, dummy);
    for (int c = 0; c < 2; c++) g_a0[c] = cnt.n_grants(c);
    n_win = window_grants(a, frames);
    measure(n_win, got_r, got_w);
    void'(check_shares("swap_a", CH_R, a, frames, got_r));
    void'(check_shares("swap_a", CH_W, a, frames, got_w));
    // SWAP_DONE raises irq (the blocks' interrupts join irq directly).
    prog.wr(target, hk_arb_reg_model::OFS_IRQ_EN, 32'h1);
    env.check_irq();
    prog.write_shadow(target, b);
    prog.commit(target);
    for (int c = 0; c < 2; c++) g_c[c] = cnt.n_grants(c);
    // A locked register right after the commit: PSLVERR while the swap is pending (the model
    // accepts either answer and learns from it whether the swap was done).
    prog.wr(target, hk_arb_reg_model::OFS_FRAME_LEN, 32'(b.frame_len));
    prog.wait_swap(target, swap_bound(a), ok, waited);
    for (int c = 0; c < 2; c++) g_s[c] = cnt.n_grants(c);
    if (!ok) error($sformatf("the swap to table B was not seen within %0d cycles", waited));
    $display("HK_PERF swap seen done %0d cycles after the commit", waited);
    env.check_irq();
    prog.wr(target, hk_arb_reg_model::OFS_STATUS, 32'h1);
    env.check_irq();
    measure(8, dummy, dummy);
    n_win = window_grants(b, frames);
    measure(n_win, got_r, got_w);
    for (int c = 0; c < 2; c++) g_end[c] = cnt.n_grants(c);
    void'(check_shares("swap_b", CH_R, b, frames, got_r));
    void'(check_shares("swap_b", CH_W, b, frames, got_w));
    // Grant order around the swap, per channel.
    slot_pattern(a, pat_a);
    slot_pattern(b, pat_b);
    k_b = '{-1, -1};
    for (int c = 0; c < 2; c++) begin
      string ch;
      int ph;
      int k;
      int unsigned lo;
      ch = (c == CH_R) ? "AR" : "AW";
      ph = pattern_phase(c, g_a0[c], g_c[c], pat_a);
      if (ph < 0) begin
        error($sformatf("%s grants %0d..%0d do not follow table A's slot order", ch, g_a0[c], g_c[c]
              ));
        continue;
      end
      // Search from a few grants before the commit (an earlier start is reported below) to
      // three after the swap was seen done (subordinate-port slice and held grant).
      lo = (g_c[c] >= g_a0[c] + 3) ? g_c[c] - 3 : g_a0[c];
      k  = pattern_start(c, lo, g_s[c] + 3, g_end[c], pat_b);
      if (k < 0) begin
        error($sformatf(
              "%s: no grant between %0d and %0d from which the grants follow table B from slot 0",
              ch,
              lo,
              g_s[c] + 3
              ));
        continue;
      end
      // The commit reached the arbiter before the APB access completed; one grant of margin
      // for the cycles the APB clock converter takes to return PREADY.
      if (k + 1 < int'(g_c[c]))
        error($sformatf(
              "%s: table B from grant %0d, before the commit (grant %0d at the port)", ch, k, g_c[c]
              ));
      if (pattern_phase(c, g_a0[c], k, pat_a) != ph)
        error($sformatf(
              "%s: grants %0d..%0d under the old table do not follow table A", ch, g_a0[c], k));
      if ((k - int'(g_a0[c]) + ph) % pat_a.size() != 0)
        error($sformatf(
              "%s: table B starts at grant %0d, %0d grants into a frame of table A (of %0d)",
              ch,
              k,
              (k - int'(g_a0[c]) + ph) % pat_a.size(),
              pat_a.size()
              ));
      $display("HK_PERF %s: commit at grant %0d, table B from grant %0d, swap seen at grant %0d",
               ch, g_c[c], k, g_s[c]);
      k_b[c] = k;
    end
    // One swap for both channels: the old table's last grant on either channel before the new
    // table's first grant on the other (handshake cycles at the port).
    if (k_b[0] > int'(g_a0[0]) && k_b[1] > int'(g_a0[1])) begin
      longint unsigned last_a;
      longint unsigned first_b;
      last_a = cnt.grants[0][k_b[0]-1].cycle;
      if (cnt.grants[1][k_b[1]-1].cycle > last_a) last_a = cnt.grants[1][k_b[1]-1].cycle;
      first_b = cnt.grants[0][k_b[0]].cycle;
      if (cnt.grants[1][k_b[1]].cycle < first_b) first_b = cnt.grants[1][k_b[1]].cycle;
      $display("HK_PERF swap boundary: last grant under A in cycle %0d, first under B in %0d",
               last_a, first_b);
      if (last_a > first_b + 64'(burst_beats) + 64'd4)
        error($sformatf(
              {
                "AR and AW swapped at different frame boundaries: AR table B from cycle %0d ",
                "(last A grant %0d), AW from cycle %0d (last A grant %0d)"
              },
              cnt.grants[0][k_b[0]].cycle,
              cnt.grants[0][k_b[0]-1].cycle,
              cnt.grants[1][k_b[1]].cycle,
              cnt.grants[1][k_b[1]-1].cycle
              ));
    end else begin
      error("the swap boundary of AR and AW could not be located");
    end
    stop_feeding();
    env.wait_idle(drain_cycles);
    prog.wr(target, hk_arb_reg_model::OFS_IRQ_EN, 32'h0);
  endtask

  // Phase 2.
  task random_swaps();
    hk_arb_table cur;
    hk_arb_table t;
    longint unsigned t_done;
    bit stop;
    cur = tbl_b();
    env.profile_random(60);
    env.sub_cfg[target].reorder = 1'b0;  // the observer attributes R beats in AR order
    env.sub_cfg[target].r_interleave_pct = 0;
    env.sub_cfg[target].r_lat_max = env.sub_cfg[target].r_lat_min;  // answers in AR order
    stop = 1'b0;
    fork
      begin
        for (int unsigned i = 0; i < n_random_swaps; i++) begin
          wait_cycles(urange(50, 600));
          t = tbl_random();
          if (chance(50)) prog.wr(target, hk_arb_reg_model::OFS_IRQ_EN, 32'($urandom) & 32'hD);
          program_table(t, 4 * swap_bound(cur) + 20000, t_done);
          cur = t;
        end
        stop = 1'b1;
      end
      begin
        while (!stop) begin
          for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
            if (n_fed_rd[m] + n_fed_wr[m] - env.n_rd[m] - env.n_wr[m] < 12) begin
              bit w;
              w = chance(50);
              env.send(rand_txn_to(m, w, target));
              if (w) n_fed_wr[m]++;
              else n_fed_rd[m]++;
            end
          end
          wait_cycles(2);
        end
      end
    join
  endtask

  virtual task body();
    saturated_swap();
    random_swaps();
    // Back to the reset settings for the drain.
    begin
      longint unsigned t_done;
      hk_arb_table t = new();
      program_table(t, 50000, t_done);
    end
  endtask
endclass
