// Hickory-AXI test arb_badprog: programming errors and extreme values under saturated traffic
// (arbiter page, "Bad programming"; registers chapter, "Arbiter registers"). Each case commits
// a table while every manager streams reads and writes to the target port, waits for the swap
// and compares the shares of the following frames with the model's for the table the swap
// loads:
//   frame0:    ARB_FRAME_LEN = 0 with slots reserved: TDMA off (not an error), round-robin;
//   bigframe:  ARB_FRAME_LEN = ARB_SLOTS + 1: BAD_FRAME, TDMA off loaded; its interrupt;
//   maxframe:  ARB_FRAME_LEN = 127 (the field's largest value): BAD_FRAME as well;
//   badslot:   a slot value of NUM_FMGR + 1, the smallest that names no fabric manager (slot
//              value m + 1 reserves the slot for fabric manager m; NUM_FMGR = NUM_MGR + 1 with
//              the debug manager): BAD_SLOT, the slot loaded as unreserved; its interrupt;
//   dbgslot:   a slot reserved for the debug manager (value NUM_FMGR, the largest valid one):
//              no BAD_SLOT; the debug manager does not request, so the slot's beats go to the
//              second level;
//   slot1:     ARB_SLOT_LEN = 0 (1-cycle slots, 8-beat bursts decided every 8 cycles) in a
//              frame of an odd number of slots, over a multiple of 8 frames (every slot then
//              decides the same number of grants whatever the admission phase);
//   slot256:   ARB_SLOT_LEN = 255 (256-cycle slots); a manager behind a write-burst gate cannot
//              supply its slot's 32 bursts at its port's rate: its W share is checked against
//              the model's share +- 2 points like every other, and its miss is a listed known
//              failure with the figure printed (the least share its collection allows);
//   locked:    a second commit right after a first one under a frame of 1,024 cycles: while
//              the first swap is pending the shadow writes and the commit get PSLVERR and have
//              no effect (the model accepts either answer); the shares then follow the table
//              that was committed last with effect.
// Every case: the status bits and irq against the register model; nothing hangs (the drain at
// the end completes, with the settings at reset values); the scoreboard checks every beat.
class hk_test_arb_badprog extends hk_test_arb_base;
  hk_arb_table cur;
  longint unsigned dummy_done;

  function new();
    super.new("arb_badprog");
    max_cycles = 2_000_000;
    frames_default = 8;
  endfunction

  // bringup-min: no manager more than two consecutive grants (see tdma_share).
  // smartnic-main: manager 0 holds 7 of 28 slots, the others 3; bringup-min: 1 of 3, 2.
  function hk_arb_table tbl_quarter(int unsigned beats);
    int unsigned n_of[MAX_MGR];
    hk_arb_table t = new();
    n_of = '{default: 0};
    n_of[0] = few_out() ? 1 : 7;
    for (int unsigned m = 1; m < hk_dv_cfg::num_mgr; m++) n_of[m] = few_out() ? 2 : 3;
    t.set_split(n_of, hk_dv_cfg::num_mgr, 0, beats);
    return t;
  endfunction

  // 1-cycle slots, an odd frame: manager 0 three slots, the others two each (smartnic-main 17
  // slots, bringup-min 5).
  function hk_arb_table tbl_slot1();
    int unsigned n_of[MAX_MGR];
    hk_arb_table t = new();
    n_of = '{default: 0};
    n_of[0] = 3;
    for (int unsigned m = 1; m < hk_dv_cfg::num_mgr; m++) n_of[m] = 2;
    t.set_split(n_of, hk_dv_cfg::num_mgr, 0, 1);
    return t;
  endfunction

  // One slot per manager.
  function hk_arb_table tbl_equal(int unsigned beats);
    int unsigned n_of[MAX_MGR];
    hk_arb_table t = new();
    n_of = '{default: 1};
    t.set_split(n_of, hk_dv_cfg::num_mgr, 0, beats);
    return t;
  endfunction

  // Commits t (shadow as given), checks the shares of the loaded table.
  task bad_case(string tag, hk_arb_table t, int unsigned n_frames);
    hk_arb_table ld;
    longint unsigned t_done;
    longint unsigned got_r[MAX_MGR];
    longint unsigned got_w[MAX_MGR];
    longint unsigned dummy[MAX_MGR];
    int unsigned n_win;
    program_table(t, swap_bound(cur), t_done);
    ld = t.loaded(hk_dv_cfg::arb_slots, hk_dv_cfg::num_fmgr);
    $display("HK_INFO %s %s: shadow %s; loaded %s", name, tag, t.sprint(), ld.sprint());
    measure(64, dummy, dummy);
    n_win = window_grants(ld, n_frames);
    measure(n_win, got_r, got_w);
    void'(check_shares(tag, CH_R, ld, n_frames, got_r));
    void'(check_shares(tag, CH_W, ld, n_frames, got_w));
    cur = ld;
  endtask

  // Reads ARB_STATUS (checked by the model) and clears its W1C bits; irq checked before and
  // after.
  task status_and_irq();
    bit [31:0] d;
    bit e;
    prog.rd(target, hk_arb_reg_model::OFS_STATUS, d, e);
    env.check_irq();
    prog.wr(target, hk_arb_reg_model::OFS_STATUS, 32'hD);
    env.check_irq();
  endtask

  task locked_case();
    hk_arb_table b;
    hk_arb_table c;
    hk_arb_table exp;
    longint unsigned t_done;
    longint unsigned got_r[MAX_MGR];
    longint unsigned got_w[MAX_MGR];
    longint unsigned dummy[MAX_MGR];
    int unsigned n_win;
    int unsigned n0;
    bit ok;
    longint unsigned waited;
    hk_arb_reg_model am;
    // A long frame first, so that the next swap waits about 1,000 beats.
    b = tbl_quarter(64);
    b.frame_len = 16;
    program_table(b, swap_bound(cur), t_done);
    cur = b;
    measure(16, dummy, dummy);
    c   = tbl_quarter(burst_beats);
    exp = tbl_quarter(2 * burst_beats);
    prog.write_shadow(target, exp);
    prog.commit(target);
    am = env.model.regs.arb();
    n0 = am.n_commits[target];
    // Second programming at once: locked while the first swap is pending.
    prog.write_shadow(target, c);
    prog.commit(target);
    if (am.n_commits[target] != n0) begin
      // The first swap was done before the second programming ended: the second commit took
      // effect with the shadow writes that were accepted.
      $display("HK_INFO %s locked: the first swap was already done; the second commit applied",
               name);
      exp = env.model.regs.arb().shadow_table(target);
    end
    prog.wait_swap(target, swap_bound(cur), ok, waited);
    if (!ok) error("locked: no swap seen");
    prog.wr(target, hk_arb_reg_model::OFS_STATUS, 32'hD);
    measure(64, dummy, dummy);
    exp   = exp.loaded(hk_dv_cfg::arb_slots, hk_dv_cfg::num_fmgr);
    n_win = window_grants(exp, frames);
    measure(n_win, got_r, got_w);
    void'(check_shares("locked", CH_R, exp, frames, got_r));
    void'(check_shares("locked", CH_W, exp, frames, got_w));
    cur = exp;
  endtask

  virtual task body();
    hk_arb_table t;
    cur = new();
    feed_all(1'b1, 1'b1);
    start_feeding();
    // Interrupts of BAD_FRAME and BAD_SLOT (not SWAP_DONE, which every case sets).
    prog.wr(target, hk_arb_reg_model::OFS_IRQ_EN, 32'hC);
    t = tbl_quarter(burst_beats);
    t.frame_len = 0;
    bad_case("frame0", t, frames);
    status_and_irq();
    t = tbl_quarter(burst_beats);
    t.frame_len = hk_dv_cfg::arb_slots + 1;
    bad_case("bigframe", t, frames);
    status_and_irq();
    t.frame_len = 127;
    bad_case("maxframe", t, frames);
    status_and_irq();
    t = tbl_quarter(burst_beats);
    t.slot_res[1] = 1'b1;
    t.slot_mgr[1] = hk_dv_cfg::num_fmgr;  // slot value NUM_FMGR + 1: no such fabric manager
    bad_case("badslot", t, frames);
    status_and_irq();
    t = tbl_quarter(burst_beats);
    t.slot_res[1] = 1'b1;
    t.slot_mgr[1] = hk_dv_cfg::dbg_idx;  // slot value NUM_FMGR: the debug manager
    bad_case("dbgslot", t, frames);
    status_and_irq();
    // 1-cycle slots: a grant of burst_beats beats is decided every burst_beats cycles, so which
    // slots decide grants depends on the admission phase unless the frame length is coprime
    // with burst_beats (odd): then every slot decides one grant in every burst_beats frames.
    t = tbl_slot1();
    bad_case("slot1", t, 8 * ((frames + 7) / 8));
    t = tbl_quarter(256);
    t.frame_len = hk_dv_cfg::num_mgr;  // one slot of 256 beats per manager
    for (int unsigned k = 0; k < t.frame_len; k++) begin
      t.slot_res[k] = 1'b1;
      t.slot_mgr[k] = k;
    end
    bad_case("slot256", t, 2);
    locked_case();
    stop_feeding();
    t = new();
    program_table(t, swap_bound(cur), dummy_done);
    prog.wr(target, hk_arb_reg_model::OFS_IRQ_EN, 32'h0);
  endtask
endclass
