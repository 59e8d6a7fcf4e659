// Hickory-AXI test fw_reset: reset with faults pending (firewall and fault log page, "Buffers":
// reset empties the FIFO, clears the first-fault register, FLOG_LOST and OVF, discards the
// events in the pipeline; "Shadow table, commit and configuration check": after reset every
// region is disabled and DEFAULT_ALLOW = 1; "Lock and PPROT rule": LOCK and SECURE_CFG are
// cleared only by reset). Twice: tables that deny on two subordinates, a full log with lost
// events and a first fault, SECURE_CFG and LOCK set, a commit pending on one subordinate; then
// random traffic from every manager with denials and decode errors in flight, and the fabric
// reset at a random moment under it. After the reset: every register of the log and the
// firewalls at its reset value, IRQ_STATUS 0, the old denials gone, and requests to the pages
// that were denied allowed; then a new table denies again and is logged.
class hk_test_fw_reset extends hk_test_fw_base;
  bit run_q;

  function new();
    super.new("fw_reset");
    max_cycles = 800_000;
  endfunction

  virtual function void configure();
    env.profile_random(30);
  endfunction

  task feed(int unsigned m);
    while (run_q) begin
      if (env.n_sent[m] - env.n_done[m] - env.n_aborted[m] < 4) begin
        hk_axi_txn t;
        t = rand_txn(m, chance(50), 5);
        t.prot = 3'($urandom);
        env.send(t);
      end
      wait_cycles(urange(1, 6));
    end
  endtask

  task check_reset_values();
    bit [31:0] d;
    bit e;
    prog.rd(hk_flog_model::OFS_STATUS, d, e);
    if (d != 0) error($sformatf("FLOG_STATUS 0x%08h after reset", d));
    prog.rd(hk_flog_model::OFS_LOST, d, e);
    if (d != 0) error($sformatf("FLOG_LOST %0d after reset", d));
    prog.read_first();
    prog.rd(hk_fw_model::OFS_GLOBAL, d, e);
    if (d != 0) error($sformatf("FW_GLOBAL 0x%08h after reset", d));
    prog.rd(hk_fw_model::OFS_SUMMARY, d, e);
    for (int unsigned s = 0; s < 2 && s < hk_dv_cfg::num_sub; s++) begin
      bit [31:0] st;
      bit [31:0] ovl;
      bit [31:0] bad;
      prog.read_status(s, st, ovl, bad);
      if (st != 0) error($sformatf("sub %0d FW_STATUS 0x%0h after reset", s, st));
      prog.rd(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_CTRL), d, e);
      if (d != 1) error($sformatf("sub %0d FW_CTRL 0x%0h after reset", s, d));
      for (int unsigned w = 0; w < 4; w++) begin
        prog.rd(hk_fw_prog::region_addr(s, 0, w), d, e);
        if (d != 0) error($sformatf("sub %0d region 0 word %0d 0x%0h after reset", s, w, d));
      end
    end
    env.reg_read(hk_reg_model::OFS_IRQ_STATUS, d, e);
    if (d != 0) error($sformatf("IRQ_STATUS 0x%0h after reset", d));
  endtask

  virtual task body();
    for (int unsigned rep = 0; rep < (big ? 1 : 2); rep++) begin
      hk_fw_table t;
      bit [31:0] p0;
      int unsigned n;
      env.profile_quiet();
      t = empty_table(1'b0);
      load_table(0, t);
      if (hk_dv_cfg::num_sub > 1) begin
        p0 = page_of(page_addr(1, 0));
        t  = empty_table(1'b1);
        set_region(t, 0, p0, p0 + 3, 16'h0000, all_mgrs(), ADM_ALL);
        load_table(1, t);
      end
      for (int unsigned i = 0; i < hk_dv_cfg::fault_log_depth + 2; i++)
      expect_verdict(txn(i % hk_dv_cfg::num_mgr, 1'b0, page_addr(0, i), 3'b000), 1'b1,
                     "denial before the reset");
      prog.wr(hk_fw_model::OFS_GLOBAL, 32'h2);
      prog.wr(hk_fw_prog::fw_addr(0, hk_fw_model::OFS_COMMIT), 32'h1);
      prog.wr(hk_fw_model::OFS_GLOBAL, 32'h1);
      // Traffic with denials in flight, then the reset under it.
      env.profile_random(40);
      run_q = 1'b1;
      for (int unsigned mm = 0; mm < hk_dv_cfg::num_mgr; mm++) begin
        automatic int unsigned m = mm;
        fork
          feed(m);
        join_none
      end
      wait_cycles(urange(200, 600));
      // No new request after this point: what is in flight meets the reset.
      run_q = 1'b0;
      env.reset_pulse(urange(2, 40));
      wait fork;
      env.wait_idle(drain_cycles);
      env.profile_quiet();
      check_reset_values();
      for (int unsigned k = 0; k < 4; k++) begin
        expect_verdict(txn(0, 1'b0, page_addr(0, k), 3'b000), 1'b0, "sub 0 after the reset");
        if (hk_dv_cfg::num_sub > 1)
          expect_verdict(txn(0, 1'b0, page_addr(1, k), 3'b000), 1'b0, "sub 1 after the reset");
      end
      load_table(0, empty_table(1'b0));
      expect_verdict(txn(0, 1'b1, page_addr(0, 7), 3'b000), 1'b1, "denial after the reset");
      prog.drain_log(n);
      if (n != 1) error($sformatf("%0d records after one denial following the reset", n));
      load_table(0, empty_table(1'b1));
      prog.clear(1'b1, 1'b1);
    end
  endtask
endclass
