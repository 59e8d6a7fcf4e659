// Hickory-AXI test decerr_mix: decode errors mixed into random traffic. While every manager
// keeps random legal traffic with backpressure in flight (and subordinates inject SLVERR and
// DECERR of their own, which are not decode errors), the test issues decode errors one after
// the other from random managers and directions, up to two more than the decode-error log
// holds, then reads the log over APB (status, every entry, pop) and compares each access with
// the register model, checks irq under a random IRQ_ENABLE, clears IRQ_STATUS and checks irq
// again. A final phase without other traffic sends a decode-error read and write from every
// manager in the same cycle, so that events coincide and the drop rule and the fault log's lost
// count (FLOG_LOST) are exercised. The scoreboard checks every DECERR response and every register read.
class hk_test_decerr_mix extends hk_test_base;
  int unsigned n_rounds;
  int unsigned in_flight;  // background transactions kept in flight per manager
  bit bg_run;
  // Entries and drops seen in the log (as read); both must occur.
  int unsigned n_logged;
  int unsigned n_dropped;

  function new();
    super.new("decerr_mix");
    n_rounds   = (hk_dv_cfg::num_mgr > 2) ? 8 : 16;
    in_flight  = 6;
    max_cycles = 400_000;
  endfunction

  virtual function void configure();
    env.profile_random(40);
    env.sub_errors(3, 2);
  endfunction

  task keep_busy(int unsigned m);
    while (bg_run) begin
      if (env.n_sent[m] - env.n_done[m] - env.n_aborted[m] < 64'(in_flight)) begin
        env.send(rand_txn(m, chance(50)));
      end else begin
        wait_cycles(1);
      end
    end
  endtask

  task send_wait(hk_axi_txn t);
    bit ok;
    env.send(t);
    env.mgr[t.port].wait_done(t, ok, drain_cycles);
    if (!ok) error($sformatf("no response within %0d cycles: %s", drain_cycles, t.sprint()));
  endtask

  // Reads the status and every entry of the decode-error log, popping each.
  task drain_log();
    bit [31:0] d;
    bit e;
    bit [31:0] lost;
    env.reg_read(hk_reg_model::OFS_DERR_LOG_STATUS, d, e);
    // The fault log counts the events it lost in FLOG_LOST; read and clear it.
    env.reg_read(hk_reg_model::OFS_FLOG_LOST, lost, e);
    env.reg_write(hk_reg_model::OFS_FLOG_CLEAR, 32'h1);
    $display("HK_INFO %s: cycle %0d: decode-error log holds %0d entries, %0d dropped", name,
             hk_dv_cfg::cycle(), d[7:0], lost);
    n_logged += 32'(d[7:0]);
    n_dropped += lost;
    for (int unsigned i = 0; i <= hk_dv_cfg::derr_log_depth; i++) begin
      env.reg_read(hk_reg_model::OFS_DERR_LOG_INFO, d, e);
      if (!d[0]) break;
      env.reg_read(hk_reg_model::OFS_DERR_LOG_ADDR_LO, d, e);
      env.reg_read(hk_reg_model::OFS_DERR_LOG_ADDR_HI, d, e);
      env.reg_write(hk_reg_model::OFS_DERR_LOG_POP, $urandom);
    end
    env.reg_read(hk_reg_model::OFS_DERR_LOG_STATUS, d, e);
    env.reg_read(hk_reg_model::OFS_IRQ_STATUS, d, e);
  endtask

  virtual task body();
    int unsigned k;
    int unsigned m;
    hk_axi_txn t;
    bit [31:0] d;
    bit e;
    bit [63:0] page;
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'h3);
    env.check_irq();
    bg_run = 1'b1;
    for (int unsigned mm = 0; mm < hk_dv_cfg::num_mgr; mm++) begin
      automatic int unsigned m2 = mm;
      fork
        keep_busy(m2);
      join_none
    end
    for (int unsigned r = 0; r < n_rounds; r++) begin
      env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, $urandom % 4);
      // The first round overfills the log.
      k = (r == 0) ? hk_dv_cfg::derr_log_depth + 2 : urange(1, hk_dv_cfg::derr_log_depth + 2);
      for (int unsigned j = 0; j < k; j++) begin
        m = $urandom % hk_dv_cfg::num_mgr;
        t = rand_txn_at(m, chance(50), rand_unmapped_addr());
        send_wait(t);
      end
      env.check_irq();
      drain_log();
      env.check_irq();
      env.reg_write(hk_reg_model::OFS_IRQ_STATUS, chance(80) ? 32'h3 : 32'h1);
      env.check_irq();
    end
    bg_run = 1'b0;
    env.wait_idle(drain_cycles);
    // Coinciding events: every manager's decode-error read and write in the same cycle.
    env.profile_quiet();
    env.reg_write(hk_reg_model::OFS_IRQ_STATUS, 32'h3);
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'h2);
    for (int unsigned rep = 0; rep < 3; rep++) begin
      for (int unsigned mm = 0; mm < hk_dv_cfg::num_mgr; mm++) begin
        // Page-aligned, so that the short INCR bursts stay inside their 4 KB page.
        page = rand_unmapped_addr() & ~64'(PAGE_BYTES - 1);
        env.send(new_txn(mm, 1'b0, page, 2'b01, 8'(rep), 3'(max_size(mm)), 16'(rep)));
        page = rand_unmapped_addr() & ~64'(PAGE_BYTES - 1);
        env.send(new_txn(mm, 1'b1, page, 2'b01, 8'(rep), 3'(max_size(mm)), 16'(rep)));
      end
      env.wait_idle(drain_cycles);
      env.check_irq();
      drain_log();
      env.reg_write(hk_reg_model::OFS_IRQ_STATUS, 32'h3);
      env.reg_read(hk_reg_model::OFS_DERR_LOG_STATUS, d, e);
      env.check_irq();
    end
  endtask

  virtual function void report();
    $display("HK_INFO %s: %0d log entries read, drop counts read add up to %0d", name, n_logged,
             n_dropped);
    if (n_logged == 0) error("no decode error was ever logged");
    if (n_dropped == 0) error("no decode-error event was ever dropped");
  endfunction
endclass
