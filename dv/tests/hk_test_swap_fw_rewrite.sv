// Hickory-AXI test swap_fw_rewrite: the requirements' directed corner case "a slot-table swap
// and a firewall rewrite while bursts are mid-flight", both in one test, with the manager of
// the widest port (M6 in smartnic-main, the 512-bit manager) among the managers in flight.
// Stimulus: every manager streams reads and writes of burst_beats beats to the saturated target
// port under table A (one slot of 2 x burst_beats cycles per manager). Then, with bursts of
// every manager in flight, the test writes table B (one slot per manager in another order, slots
// of burst_beats cycles) into the arbiter's shadow registers and commits it, and at once writes
// and commits a firewall table for the target that denies the wide manager's writes in its own
// address window (the pages its feeder writes); after two frames of table B it commits the reset
// table (everything allowed) again. Then the shares of table B over 10 frames.
// Checks: the firewall scoreboard judges every request in its judgment cycle with the table in
// force then (a request judged before the commit point passes under the old table, one after it
// under the new one; a denied write gets DECERR and never reaches the subordinate), both commit
// points and the swap against the register models, the scoreboard's data and ordering checks
// for every burst; requests of the wide manager were denied (the rewrite acted on traffic in
// flight) and its writes complete; the arbiter's swap is seen within one frame of table A
// plus the APB accesses; table B's shares within 2 percentage points of the model once the
// firewall allows everything again.
class hk_test_swap_fw_rewrite extends hk_test_arb_base;
  hk_fw_prog   fwp;
  int unsigned wide;

  function new();
    super.new("swap_fw_rewrite");
    max_cycles = 2_000_000;
    frames_default = 10;
  endfunction

  // A firewall table for subordinate s that denies manager w's writes in its feeder window
  // (hk_test_arb_base::arb_txn: rule base + w MB, 1 MB), everything else allowed.
  function hk_fw_table deny_table(int unsigned s, int unsigned w);
    hk_fw_table t;
    bit [63:0] lo;
    bit [31:0] all;
    int k;
    t = new(hk_dv_cfg::fw_regions, hk_dv_cfg::num_fmgr, hk_dv_cfg::addr_w);
    t.default_allow = 1'b1;
    k = hk_dv_cfg::rule_of_sub(s);
    lo = hk_dv_cfg::rule_base[k] + 64'(w) * 64'h10_0000;
    all = (32'd1 << hk_dv_cfg::num_fmgr) - 32'd1;
    t.en[0] = 1'b1;
    t.base[0] = 32'(lo >> 12);
    t.limit[0] = 32'((lo + 64'h0F_FFFF) >> 12);
    t.rd_mask[0] = 16'(all);
    t.wr_mask[0] = 16'(all & ~(32'd1 << w));
    t.adm[0] = 6'h3F;
    return t;
  endfunction

  virtual task body();
    hk_arb_table a;
    hk_arb_table b;
    hk_arb_table off;
    hk_fw_table open_t;
    longint unsigned t_done;
    longint unsigned dummy[MAX_MGR];
    longint unsigned got_r[MAX_MGR];
    longint unsigned got_w[MAX_MGR];
    longint unsigned den0;
    longint unsigned waited;
    int unsigned n_win;
    bit ok_a;
    bit ok_f;
    fwp  = new(env);
    // The manager of the widest port.
    wide = 0;
    for (int unsigned m = 1; m < hk_dv_cfg::num_mgr; m++)
      if (hk_dv_cfg::mgr_port_data_w[m] > hk_dv_cfg::mgr_port_data_w[wide]) wide = m;
    $display("HK_INFO %s: the widest manager port is manager %0d (%0d bits)", name, wide,
             hk_dv_cfg::mgr_port_data_w[wide]);
    off = new();
    a = new();
    b = new();
    a.frame_len = hk_dv_cfg::num_mgr;
    a.slot_cycles = 2 * burst_beats;
    b.frame_len = hk_dv_cfg::num_mgr;
    b.slot_cycles = burst_beats;
    for (int unsigned k = 0; k < hk_dv_cfg::num_mgr; k++) begin
      a.slot_res[k] = 1'b1;
      a.slot_mgr[k] = k;
      b.slot_res[k] = 1'b1;
      b.slot_mgr[k] = hk_dv_cfg::num_mgr - 1 - k;
    end
    feed_all(1'b1, 1'b1);
    start_feeding();
    program_table(a, swap_bound(off), t_done);
    measure(64, dummy, dummy);
    den0 = env.sb.fwsb.n_denied;
    // Both rewrites with bursts of every manager in flight.
    fork
      begin
        prog.write_shadow(target, b);
        prog.commit(target);
        prog.wait_swap(target, swap_bound(a), ok_a, waited);
      end
      begin
        fwp.load_table(target, deny_table(target, wide),
                       4 * hk_dv_cfg::fw_regions * hk_dv_cfg::fw_regions + 2000, ok_f);
      end
    join
    if (!ok_a)
      error($sformatf("the arbiter's swap to table B was not seen within %0d cycles", waited));
    if (!ok_f) error("the firewall's commit did not complete");
    measure(2 * grants_per_frame(b), dummy, dummy);
    open_t = new(hk_dv_cfg::fw_regions, hk_dv_cfg::num_fmgr, hk_dv_cfg::addr_w);
    open_t.default_allow = 1'b1;
    fwp.load_table(target, open_t, 4 * hk_dv_cfg::fw_regions * hk_dv_cfg::fw_regions + 2000, ok_f);
    if (!ok_f) error("the firewall's second commit did not complete");
    measure(64, dummy, dummy);
    n_win = window_grants(b, frames);
    measure(n_win, got_r, got_w);
    void'(check_shares("swap_fw_b", CH_R, b, frames, got_r));
    void'(check_shares("swap_fw_b", CH_W, b, frames, got_w));
    stop_feeding();
    env.wait_idle(drain_cycles);
    $display("HK_PERF %s: %0d requests denied under the rewritten firewall table", name,
             env.sb.fwsb.n_denied - den0);
    if (env.sb.fwsb.n_denied == den0)
      error($sformatf("no write of manager %0d was denied: the rewrite met no traffic", wide));
    if (env.n_wr[wide] == 0) error($sformatf("manager %0d completed no write", wide));
    program_table(off, swap_bound(b), t_done);
  endtask
endclass
