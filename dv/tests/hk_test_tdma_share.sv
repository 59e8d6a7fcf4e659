// Hickory-AXI test tdma_share: slot shares at a saturated subordinate port (requirements,
// "Performance targets": a manager holding 25% of the frame in slots receives 25% +- 2% of the
// beats, in smartnic-main and in bringup-min; arbiter page, "Share under saturation": the frame
// counts fabric cycles, the port decides a grant of B beats every B cycles). Every manager
// streams reads and writes of burst_beats beats to the target port, which takes two of each at a
// time (bringup-min one), so that every manager requests at every arbitration. The test programs
// a sequence of tables under that traffic (each one a shadow swap) and, after each swap and a
// warm-up, counts the data beats of the grants decided in whole frames per manager at the port,
// on R and W separately (50 frames for the requirement's case, 10 for the others;
// +HK_ARB_FRAMES=<n> sets every case); each share must be the reference model's (hk_arb_model)
// within 2 percentage points, always (no case turns its check off).
// Tables (slots of burst_beats cycles unless said, so that every slot decides one grant per
// visit whatever the admission phase; smartnic-main / bringup-min):
//   quarter: manager 0 holds 25% of the slots, the others the rest (smartnic-main 7 of 28, 3
//            each; bringup-min 1 of 4, manager 1 the other 3): the requirement's case;
//   owner:   one manager holds part of the frame, the rest unreserved (8 of 16 / 1 of 3);
//   equal:   one slot per manager;
//   noslot:  the last manager has no slot, unreserved slots (1 / 2): it gets only
//            second-level grants in them;
//   long:    slots of 4 bursts, equal split;
//   qos:     QoS on, unreserved slots (2 / 1); manager 1 has the highest AxQOS and takes every
//            unreserved grant.
// bringup-min has 4 outstanding transactions per manager: the arbiter page's condition (b)
// needs a slot owner's transactions in flight to stay below that, which a run of more than two
// bursts can exceed (quarter's three consecutive slots of manager 1, long's slots of four
// bursts); a miss there is a listed known failure with its figure, not a turned-off check.
// Manager 1 sends AxQOS 5 throughout, the others 0 (ignored while QoS is off).
// Does not check the grant order inside a frame (only the beats over whole frames), nor the
// frame position of each swap (tdma_swap does).
class hk_test_tdma_share extends hk_test_arb_base;
  function new();
    super.new("tdma_share");
    max_cycles   = 2_000_000;
    frames_short = 10;
  endfunction

  // smartnic-main: manager 0 holds 7 of 28 slots (25 %), the others 3 each. bringup-min:
  // manager 0 holds 1 of 4 slots (25 %), manager 1 the other 3.
  function hk_arb_table tbl_quarter();
    int unsigned n_of[MAX_MGR];
    hk_arb_table t = new();
    n_of = '{default: 0};
    if (!few_out()) begin
      n_of[0] = 7;
      for (int unsigned m = 1; m < hk_dv_cfg::num_mgr; m++) n_of[m] = 3;
    end else begin
      // The requirement's case in bringup-min too: manager 0 holds 1 of 4 slots.
      n_of[0] = 1;
      for (int unsigned m = 1; m < hk_dv_cfg::num_mgr; m++) n_of[m] = 3;
    end
    t.set_split(n_of, hk_dv_cfg::num_mgr, 0, burst_beats);
    return t;
  endfunction

  // One owner: smartnic-main manager 3 with 8 of 16 slots, the rest unreserved; bringup-min
  // manager 1 with 1 of 3.
  function hk_arb_table tbl_owner();
    int unsigned n_of[MAX_MGR];
    hk_arb_table t = new();
    n_of = '{default: 0};
    if (!few_out()) begin
      n_of[3] = 8;
      t.set_split(n_of, hk_dv_cfg::num_mgr, 8, burst_beats);
    end else begin
      n_of[1] = 1;
      t.set_split(n_of, hk_dv_cfg::num_mgr, 2, burst_beats);
    end
    return t;
  endfunction

  function hk_arb_table tbl_equal(int unsigned beats);
    int unsigned n_of[MAX_MGR];
    hk_arb_table t = new();
    n_of = '{default: 1};
    t.set_split(n_of, hk_dv_cfg::num_mgr, 0, beats);
    return t;
  endfunction

  // The last manager has no slot; smartnic-main: one unreserved slot; bringup-min: manager 0
  // holds 1 of 3 slots, 2 unreserved.
  function hk_arb_table tbl_noslot();
    int unsigned n_of[MAX_MGR];
    hk_arb_table t = new();
    n_of = '{default: 1};
    n_of[hk_dv_cfg::num_mgr-1] = 0;
    t.set_split(n_of, hk_dv_cfg::num_mgr, few_out() ? 2 : 1, burst_beats);
    return t;
  endfunction

  // QoS on, one slot per manager and unreserved slots (smartnic-main 2, bringup-min 1).
  function hk_arb_table tbl_qos();
    int unsigned n_of[MAX_MGR];
    hk_arb_table t = new();
    n_of = '{default: 1};
    t.set_split(n_of, hk_dv_cfg::num_mgr, few_out() ? 1 : 2, burst_beats);
    t.qos_en = 1'b1;
    return t;
  endfunction

  virtual task body();
    hk_arb_table cur;
    hk_arb_table t;
    cur = new();  // reset: TDMA off
    feed_all(1'b1, 1'b1);
    qos[1] = 4'd5;
    start_feeding();
    t = tbl_quarter();
    share_case("quarter", t, cur, frames);
    cur = t;
    t   = tbl_owner();
    share_case("owner", t, cur, frames_short);
    cur = t;
    t   = tbl_equal(burst_beats);
    share_case("equal", t, cur, frames_short);
    cur = t;
    t   = tbl_noslot();
    share_case("noslot", t, cur, frames_short);
    cur = t;
    t   = tbl_equal(4 * burst_beats);
    share_case("long", t, cur, frames_short);
    cur = t;
    t   = tbl_qos();
    share_case("qos", t, cur, frames_short);
    cur = t;
    stop_feeding();
    // Back to the reset settings (TDMA off, QoS off), so that the drain is plain round-robin.
    t = new();
    program_table_idle_or_busy(t, cur);
  endtask

  task program_table_idle_or_busy(hk_arb_table t, hk_arb_table active);
    longint unsigned t_done;
    program_table(t, swap_bound(active), t_done);
  endtask
endclass
