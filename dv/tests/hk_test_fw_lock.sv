// Hickory-AXI test fw_lock: the lock and PPROT rules (firewall and fault log page, "Lock and
// PPROT rule"; register map, FW_GLOBAL and "Firewall registers", rules). Steps, each access
// checked against the model and the PSLVERR of each also against the test's own expectation:
// - SECURE_CFG = 0: a non-secure unprivileged write of a region word is accepted;
// - a commit in progress while reads wait at the checker input (the subordinate takes no
//   read): the commit point follows the FW_COMMIT write's access cycle by FW_REGIONS^2 + 3
//   cycles whatever the traffic ("Shadow table, commit and configuration check"), so PENDING
//   falls while the reads still wait; a write to the shadow table or FW_COMMIT whose access
//   lands before the commit point gets PSLVERR and changes nothing, one after it is accepted
//   (the test's own expectation from its cycle bounds of both accesses; an access that
//   straddles the bound is left to the scoreboard's model, which knows the access cycle);
//   FW_STATUS stays writable. Where an APB write takes longer than FW_REGIONS^2 + 3 fabric
//   cycles (bringup-min: 19) no later write can land in the window, and the test writes the
//   values the registers hold so that an accepted write changes nothing; the refusal itself is
//   then exercised in smartnic-main (259 cycles);
// - SECURE_CFG set by a non-secure write (judged by the rule before it); then non-secure or
//   unprivileged writes of FW_CTRL, a region word, FW_COMMIT, FW_STATUS, a read-only firewall
//   register and FW_GLOBAL get PSLVERR and have no effect; secure privileged ones are
//   accepted; the registers that could hide or discard the firewall's reports (FLOG_POP,
//   FLOG_CLEAR, IRQ_STATUS, IRQ_ENABLE) get PSLVERR from a non-secure or unprivileged write and
//   accept a secure privileged one; reads are never refused;
// - LOCK set right after a FW_COMMIT (while it is pending where the window is longer than an
//   APB access): the commit completes; then FW_CTRL, region words,
//   FW_COMMIT and FW_GLOBAL get PSLVERR even from a secure privileged access, COMMIT_DONE can
//   still be cleared, reads work, and the traffic follows the table committed last.
class hk_test_fw_lock extends hk_test_fw_base;
  localparam bit [2:0] P_NS = 3'b010;  // non-secure, unprivileged, data
  localparam bit [2:0] P_SU = 3'b000;  // secure, unprivileged
  localparam bit [2:0] P_SP = 3'b001;  // secure, privileged

  function new();
    super.new("fw_lock");
    max_cycles = 300_000;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  task w(bit [15:0] a, bit [31:0] d, bit [2:0] p, bit exp_err, string what);
    env.apb.prot = p;
    env.reg_write(a, d);
    env.apb.prot = P_SP;
    if (env.apb.last_slverr != exp_err)
      error($sformatf(
            "%s: PSLVERR %0d, expected %0d (PPROT %0d)", what, env.apb.last_slverr, exp_err, p));
  endtask

  // The commit window of the last FW_COMMIT write: its commit point lies in [win_lo, win_hi]
  // (the write's access cycle lies within its APB call).
  longint unsigned win_lo;
  longint unsigned win_hi;
  int unsigned n_straddle;
  int unsigned n_in_win;  // writes that landed before the commit point (refusal exercised)

  function longint unsigned commit_lat();
    return 64'(hk_dv_cfg::fw_regions * hk_dv_cfg::fw_regions + 3);
  endfunction

  // FW_COMMIT (accepted), noting its window.
  task commit_w(bit [15:0] a, string what);
    longint unsigned c0;
    c0 = hk_dv_cfg::cycle();
    w(a, 32'h1, P_SP, 1'b0, what);
    win_lo = c0 + commit_lat();
    win_hi = hk_dv_cfg::cycle() + commit_lat();
  endtask

  // A secure privileged write of the firewall configuration just after a FW_COMMIT: refused
  // when its access lands before the commit point, accepted after. d_pend is written when the
  // test can tell before the access that it lands in the window; otherwise d_keep, the value the
  // register holds (an accepted write then changes nothing).
  task w_pend(bit [15:0] a, bit [31:0] d_pend, bit [31:0] d_keep, string what);
    longint unsigned c0;
    longint unsigned c1;
    bit in_win;
    c0 = hk_dv_cfg::cycle();
    // An APB write takes at least as long as the last one did: if the window closes before
    // that much time has passed, the access lands after the commit point.
    in_win = c0 + apb_lat < win_lo;
    env.apb.prot = P_SP;
    env.reg_write(a, in_win ? d_pend : d_keep);
    c1 = hk_dv_cfg::cycle();
    if (c1 < win_lo) begin
      if (!env.apb.last_slverr)
        error($sformatf(
              "%s: PSLVERR 0 in cycles %0d..%0d, before the commit point (%0d..%0d)",
              what,
              c0,
              c1,
              win_lo,
              win_hi
              ));
    end else if (c0 > win_hi) begin
      if (env.apb.last_slverr)
        error($sformatf(
              "%s: PSLVERR 1 in cycles %0d..%0d, after the commit point (%0d..%0d)",
              what,
              c0,
              c1,
              win_lo,
              win_hi
              ));
      if (in_win) error($sformatf("%s: expected in the window, landed after it", what));
    end else begin
      n_straddle++;
    end
    if (c1 < win_lo) n_in_win++;
    if (c1 - c0 < apb_lat) apb_lat = c1 - c0;
  endtask

  longint unsigned apb_lat = 64'd1000000;

  task r(bit [15:0] a, bit [2:0] p, output bit [31:0] d);
    bit e;
    env.apb.prot = p;
    env.reg_read(a, d, e);
    env.apb.prot = P_SP;
    if (e) error($sformatf("read of 0x%04h refused (PPROT %0d)", a, p));
  endtask

  virtual task body();
    int unsigned s;
    bit [31:0] d;
    bit [31:0] p0;
    bit ok;
    bit e;
    hk_fw_table t;
    // A subordinate at the fabric width and clock (few registers between the firewall and the
    // port, so that reads the subordinate does not take back up to the checker input).
    s = 0;
    for (int unsigned k = 0; k < hk_dv_cfg::num_sub; k++) begin
      if (!hk_dv_cfg::sub_port_async[k] && hk_dv_cfg::sub_port_data_w[k] == hk_dv_cfg::data_w) begin
        s = k;
        break;
      end
    end
    p0 = page_of(page_addr(s, 0));
    // SECURE_CFG = 0: any PPROT.
    w(hk_fw_prog::region_addr(s, 0, 0), p0, P_NS, 1'b0, "non-secure BASE write, SECURE_CFG 0");
    w(hk_fw_prog::region_addr(s, 0, 1), p0, P_SU, 1'b0, "unprivileged LIMIT write, SECURE_CFG 0");
    w(hk_fw_prog::region_addr(s, 0, 2), 32'h0, P_NS, 1'b0, "non-secure PERM write, SECURE_CFG 0");
    w(hk_fw_prog::region_addr(s, 0, 3), 32'h7F, P_NS, 1'b0, "non-secure CTRL write, SECURE_CFG 0");
    // Commit in progress, held by a read waiting at the checker input: the subordinate takes no
    // read while every manager issues its outstanding limit of reads (to another page).
    env.sub_cfg[s].arready_pct = 0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      for (int unsigned i = 0; i < hk_dv_cfg::max_out_rd; i++)
      env.send(txn(m, 1'b0, page_addr(s, 50, 64 * m), 3'b000, 0, -1, 16'(i)));
    end
    wait_cycles(100);
    // The duration of one APB write (a harmless one: FW_STATUS W1C of nothing set).
    begin
      longint unsigned c0;
      c0 = hk_dv_cfg::cycle();
      w(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_STATUS), 32'h0, P_SP, 1'b0, "FW_STATUS");
      apb_lat = hk_dv_cfg::cycle() - c0;
    end
    r(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_CTRL), P_SP, d);
    commit_w(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_COMMIT), "FW_COMMIT");
    w_pend(hk_fw_prog::region_addr(s, 0, 2), 32'hFFFF, 32'h0, "PERM write while PENDING");
    w_pend(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_CTRL), 32'h0, d, "FW_CTRL while PENDING");
    // FW_COMMIT: refused in the window; accepted after it, it commits the same table again.
    w_pend(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_COMMIT), 32'h1, 32'h1,
           "FW_COMMIT while PENDING");
    w(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_STATUS), 32'h2, P_SP, 1'b0,
      "FW_STATUS while PENDING");
    // The reads still wait at the checker: the commit completes all the same (never starved).
    prog.wait_idle(s, commit_bound, ok, d);
    if (!ok) error("the commit did not complete while reads waited at the checker");
    env.sub_cfg[s].arready_pct = 100;
    env.wait_idle(drain_cycles);
    r(hk_fw_prog::region_addr(s, 0, 2), P_NS, d);
    if (d != 0) error($sformatf("PERM reads 0x%0h: a refused write changed it", d));
    // Page 0 is denied to everybody now.
    expect_verdict(txn(0, 1'b0, page_addr(s, 0), 3'b000), 1'b1, "page 0 after the commit");
    // SECURE_CFG by a non-secure write.
    w(hk_fw_model::OFS_GLOBAL, 32'h2, P_NS, 1'b0, "FW_GLOBAL.SECURE_CFG set, non-secure");
    r(hk_fw_model::OFS_GLOBAL, P_NS, d);
    if (d[1:0] != 2'b10) error($sformatf("FW_GLOBAL reads 0x%0h after SECURE_CFG", d));
    w(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_CTRL), 32'h0, P_NS, 1'b1, "FW_CTRL non-secure");
    w(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_CTRL), 32'h0, P_SU, 1'b1, "FW_CTRL unprivileged");
    w(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_CTRL), 32'h0, 3'b011, 1'b1,
      "FW_CTRL non-secure privileged");
    r(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_CTRL), P_NS, d);
    if (d[0] != 1'b1) error("FW_CTRL changed by a refused write");
    w(hk_fw_prog::region_addr(s, 1, 0), p0 + 1, P_NS, 1'b1, "BASE non-secure");
    w(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_COMMIT), 32'h1, P_NS, 1'b1, "FW_COMMIT non-secure");
    w(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_STATUS), 32'h2, P_NS, 1'b1, "FW_STATUS non-secure");
    w(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_CFG), 32'h0, P_NS, 1'b1, "FW_CFG non-secure");
    w(hk_fw_model::OFS_GLOBAL, 32'h1, P_NS, 1'b1, "FW_GLOBAL non-secure");
    // The report registers (firewall page, "Lock and PPROT rule"): secure privileged only.
    w(hk_flog_model::OFS_POP, 32'h0, P_NS, 1'b1, "FLOG_POP non-secure");
    w(hk_flog_model::OFS_POP, 32'h0, P_SU, 1'b1, "FLOG_POP unprivileged");
    w(hk_flog_model::OFS_CLEAR, 32'h3, P_NS, 1'b1, "FLOG_CLEAR non-secure");
    w(hk_flog_model::OFS_CLEAR, 32'h3, 3'b011, 1'b1, "FLOG_CLEAR non-secure privileged");
    w(hk_reg_model::OFS_IRQ_STATUS, 32'hFFFF, P_NS, 1'b1, "IRQ_STATUS non-secure");
    w(hk_reg_model::OFS_IRQ_ENABLE, 32'h0, P_NS, 1'b1, "IRQ_ENABLE non-secure");
    w(hk_reg_model::OFS_IRQ_ENABLE, 32'h0, P_SU, 1'b1, "IRQ_ENABLE unprivileged");
    w(hk_flog_model::OFS_POP, 32'h0, P_SP, 1'b0, "FLOG_POP secure");
    w(hk_flog_model::OFS_CLEAR, 32'h3, P_SP, 1'b0, "FLOG_CLEAR secure");
    w(hk_reg_model::OFS_IRQ_STATUS, 32'hFFFF, P_SP, 1'b0, "IRQ_STATUS secure");
    r(hk_reg_model::OFS_IRQ_ENABLE, P_NS, d);
    w(hk_reg_model::OFS_IRQ_ENABLE, d, P_SP, 1'b0, "IRQ_ENABLE secure");
    // Secure privileged: accepted. Region 1 admits page 1 to nobody's writes.
    w(hk_fw_prog::region_addr(s, 1, 0), p0 + 1, P_SP, 1'b0, "BASE secure");
    w(hk_fw_prog::region_addr(s, 1, 1), p0 + 1, P_SP, 1'b0, "LIMIT secure");
    w(hk_fw_prog::region_addr(s, 1, 2), {16'd0, all_mgrs()}, P_SP, 1'b0, "PERM secure");
    w(hk_fw_prog::region_addr(s, 1, 3), 32'h7F, P_SP, 1'b0, "CTRL secure");
    // Commit, held by a waiting read as above, and LOCK while it is pending: it completes.
    env.sub_cfg[s].arready_pct = 0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      for (int unsigned i = 0; i < hk_dv_cfg::max_out_rd; i++)
      env.send(txn(m, 1'b0, page_addr(s, 51, 64 * m), 3'b000, 0, -1, 16'(i)));
    end
    wait_cycles(100);
    commit_w(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_COMMIT), "FW_COMMIT secure");
    w(hk_fw_model::OFS_GLOBAL, 32'h1, P_SP, 1'b0, "FW_GLOBAL.LOCK");
    prog.wait_idle(s, commit_bound, ok, d);
    if (!ok) error("the commit pending at LOCK did not complete while reads waited");
    env.sub_cfg[s].arready_pct = 100;
    expect_verdict(txn(0, 1'b0, page_addr(s, 1), 3'b000), 1'b0, "page 1 read after the commit");
    expect_verdict(txn(0, 1'b1, page_addr(s, 1), 3'b000), 1'b1, "page 1 write after the commit");
    // Locked.
    w(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_CTRL), 32'h0, P_SP, 1'b1, "FW_CTRL locked");
    w(hk_fw_prog::region_addr(s, 0, 2), 32'hFFFF, P_SP, 1'b1, "PERM locked");
    w(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_COMMIT), 32'h1, P_SP, 1'b1, "FW_COMMIT locked");
    w(hk_fw_model::OFS_GLOBAL, 32'h0, P_SP, 1'b1, "FW_GLOBAL locked");
    w(hk_fw_prog::fw_addr(0, hk_fw_model::OFS_CTRL), 32'h0, P_SP, 1'b1, "FW_CTRL of sub 0 locked");
    w(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_STATUS), 32'h2, P_SP, 1'b0,
      "COMMIT_DONE clear while locked");
    r(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_STATUS), P_NS, d);
    if (d[hk_fw_model::ST_DONE]) error("COMMIT_DONE not cleared while locked");
    r(hk_fw_model::OFS_GLOBAL, P_NS, d);
    if (d[1:0] != 2'b11) error($sformatf("FW_GLOBAL reads 0x%0h while locked", d));
    for (int unsigned k = 0; k < 3; k++) begin
      expect_verdict(txn(0, 1'b0, page_addr(s, k), 3'b000), k == 0, "read after LOCK");
      expect_verdict(txn(0, 1'b1, page_addr(s, k), 3'b000), k <= 1, "write after LOCK");
    end
    begin
      int unsigned n;
      prog.drain_log(n, drain_max);
    end
    $display(
        "HK_INFO fw_lock: APB write %0d cycles, commit window %0d cycles: %0d writes in the %s",
        apb_lat, commit_lat(), n_in_win,
        $sformatf("window (refused), %0d straddling it (the scoreboard's model decides)",
                  n_straddle));
  endtask
endclass
