// Hickory-AXI test flog_pop_same: a pop in the same cycle as a new event (firewall and fault
// log page, "Logging rules": the selected record enters a full FIFO when it is popped in the
// same cycle, "the same cycle" being the L3 cycle of the event and the access cycle of the
// pop; "Register-bus timing"). Repeatedly: the log is filled to FAULT_LOG_DEPTH records with
// denials; then a denied read and a write of FLOG_POP are started with a relative delay that
// sweeps both ways (the denial later, or the pop later) over a window wider than the
// difference of the two paths: the denial's L3 cycle is two cycles after it reaches the log
// ("Pipeline and timing": L1, L2, then the L3 push), which is two cycles after its judgment,
// and the pop's access cycle follows the APB access and the clock converter (which adds its
// own phase), so neither path is known to be the shorter. The model, which takes the events and the
// register-bus accesses at the cycles they happen, predicts whether each record entered the
// log or was lost and checks FLOG_STATUS, FLOG_LOST and the head records after each attempt.
// The test fails when no attempt put the pop into the L3 cycle of a push into the full log.
class hk_test_flog_pop_same extends hk_test_fw_base;
  int unsigned n_tries;

  function new();
    super.new("flog_pop_same");
    n_tries = (hk_dv_cfg::num_mgr > 2) ? 40 : 80;
    max_cycles = 600_000;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  virtual task body();
    bit [31:0] st;
    bit [31:0] d;
    bit e;
    int unsigned n;
    load_table(0, empty_table(1'b0));
    for (int unsigned i = 0; i < n_tries; i++) begin
      int unsigned dly;
      int unsigned pdly;
      prog.rd(hk_flog_model::OFS_STATUS, st, e);
      for (int unsigned k = 32'(st[7:0]); k < hk_dv_cfg::fault_log_depth; k++)
      expect_verdict(txn(0, 1'b0, page_addr(0, k), 3'b000), 1'b1, "fill");
      wait_cycles(8);
      // Relative delay -16..+23: the denial starts dly cycles after the pop, or the pop pdly
      // cycles after the denial.
      dly  = (i % 40 >= 16) ? i % 40 - 16 : 0;
      pdly = (i % 40 < 16) ? 16 - i % 40 : 0;
      fork
        begin
          wait_cycles(dly);
          expect_verdict(txn(i % hk_dv_cfg::num_mgr, 1'b0, page_addr(0, 100 + i), 3'b000), 1'b1,
                         "timed denial");
        end
        begin
          wait_cycles(pdly);
          prog.wr(hk_flog_model::OFS_POP, 32'h0);
        end
      join
      wait_cycles(8);
      prog.rd(hk_flog_model::OFS_STATUS, st, e);
      prog.rd(hk_flog_model::OFS_LOST, d, e);
    end
    prog.drain_log(n, drain_max);
    prog.clear(1'b1, 1'b1);
    load_table(0, empty_table(1'b1));
  endtask

  virtual function void report();
    super.report();
    $display({"HK_INFO %s: %0d pops in the L3 cycle of a push into the full log, %0d events lost ",
              "to a full log"}, name, env.sb.fwsb.flog.n_pop_same, env.sb.fwsb.flog.n_full_lost);
    if (env.sb.fwsb.flog.n_pop_same == 0)
      error("no pop came in the L3 cycle of a push into the full log");
  endfunction
endclass
