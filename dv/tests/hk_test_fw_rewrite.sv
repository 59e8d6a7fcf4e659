// Hickory-AXI test fw_rewrite: the requirements' directed corner case "a firewall rewrite while
// bursts are mid-flight" (firewall and fault log page, "Shadow table, commit and configuration
// check", "Points in time"). Every manager whose port is not wider than the fabric (a wider
// port's downsizer issues pieces that a commit point may separate) keeps up to eight random
// bursts (every length, size and burst type, random AxPROT) in flight to eight pages of one
// subordinate at the fabric width, with random backpressure and latency; the other managers
// send to the other subordinates. Meanwhile the test writes new shadow tables and commits them,
// one after the other, without stopping the traffic: tables that swap which pages, managers and
// AxPROT values are admitted, and random ones. Checks: every request is judged by the table in
// force in the cycle of its firewall-input handshake, the table committed at the commit point
// from the next cycle on (the model, exactly, for every request); the commit point is the first
// cycle after the check with no request waiting (the model); no beat is lost, duplicated or
// altered and every allowed burst that was in flight completes (scoreboard); the log records of
// the denials (drained at the end of each rewrite). The test fails when no request was judged
// within 16 cycles after a commit point or no verdict changed with a rewrite.
class hk_test_fw_rewrite extends hk_test_fw_base;
  int unsigned target;
  int unsigned n_rewrites;
  int unsigned n_pages;
  bit run_q;
  bit wide[8];

  function new();
    super.new("fw_rewrite");
    n_rewrites = (hk_dv_cfg::num_mgr > 2) ? 3 : 6;
    n_pages = 8;
    max_cycles = 2_000_000;
  endfunction

  virtual function void configure();
    env.profile_random(30);
    hot_pages = n_pages;
    hot_pct   = 100;
  endfunction

  function void pick_target();
    target = 0;
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      if (!hk_dv_cfg::sub_port_async[s] && hk_dv_cfg::sub_port_data_w[s] == hk_dv_cfg::data_w) begin
        target = s;
        return;
      end
    end
  endfunction

  // Table A: pages 0..3 admit every manager and AxPROT, pages 4..7 admit reads only and only
  // secure accesses; default deny. Table B: the opposite halves. Odd tables: random.
  function hk_fw_table table_ab(bit b);
    hk_fw_table t;
    bit [31:0] p0;
    p0 = page_of(page_addr(target, 0));
    t  = empty_table(1'b0);
    set_region(t, 0, p0 + (b ? 4 : 0), p0 + (b ? 7 : 3), all_mgrs(), all_mgrs(), ADM_ALL);
    if (hk_dv_cfg::fw_regions > 1)
      set_region(t, 1, p0 + (b ? 0 : 4), p0 + (b ? 3 : 7), all_mgrs(), 16'h0000, 6'b111101);
    return t;
  endfunction

  function hk_fw_table table_rand();
    hk_fw_table t;
    bit [31:0] p0;
    p0 = page_of(page_addr(target, 0));
    t  = empty_table(chance(50));
    for (int unsigned r = 0; r < n_written(); r++) begin
      bit [31:0] b;
      bit [ 5:0] adm;
      if (!chance(70)) continue;
      b = p0 + 32'(urange(0, n_pages - 1));
      for (int unsigned k = 0; k < 6; k++) adm[k] = chance(80);
      set_region(t, r, b, b + 32'(urange(0, 2)), 16'($urandom) & all_mgrs(),
                 16'($urandom) & all_mgrs(), adm);
    end
    return t;
  endfunction

  // Regions written per rewrite: all in bringup-min; the first four in smartnic-main (the
  // others stay disabled), so that a rewrite takes 17 APB writes there, not 65.
  function int unsigned n_written();
    return (big && hk_dv_cfg::fw_regions > 4) ? 4 : hk_dv_cfg::fw_regions;
  endfunction

  task feed(int unsigned m);
    while (run_q) begin
      if (env.n_sent[m] - env.n_done[m] - env.n_aborted[m] < 8) begin
        hk_axi_txn t;
        bit w;
        w = chance(50);
        if (!wide[m]) t = rand_txn_to(m, w, target);
        else
          t = rand_txn_to(
              m, w, (target + 1 + $urandom % (hk_dv_cfg::num_sub - 1)) % hk_dv_cfg::num_sub
          );
        t.prot = 3'($urandom);
        env.send(t);
      end else begin
        wait_cycles(1);
      end
    end
  endtask

  virtual task body();
    longint unsigned flip0;
    pick_target();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++)
      wide[m] = hk_dv_cfg::mgr_port_data_w[m] > hk_dv_cfg::data_w;
    load_table(target, table_ab(1'b0));
    run_q = 1'b1;
    for (int unsigned mm = 0; mm < hk_dv_cfg::num_mgr; mm++) begin
      automatic int unsigned m = mm;
      fork
        feed(m);
      join_none
    end
    flip0 = env.sb.fwsb.fw.n_flipped;
    for (int unsigned i = 0; i < n_rewrites; i++) begin
      hk_fw_table t;
      bit ok;
      int unsigned n;
      wait_cycles(urange(100, 400));
      t = (i % 3 == 2) ? table_rand() : table_ab(i[0] == 1'b0);
      prog.load_table(target, t, commit_bound + 20000, ok, n_written());
      if (!ok) error($sformatf("rewrite %0d: the commit did not complete under traffic", i));
      $display("HK_INFO %s: rewrite %0d committed by cycle %0d", name, i, hk_dv_cfg::cycle());
      prog.drain_log(n, hk_dv_cfg::fault_log_depth);
      prog.clear(1'b1, 1'b1);
    end
    run_q = 1'b0;
    wait fork;
    env.wait_idle(drain_cycles);
    load_table(target, empty_table(1'b1));
  endtask

  virtual function void report();
    super.report();
    $display({"HK_INFO %s: %0d commit points, %0d requests judged within 16 cycles after one, ",
              "%0d verdicts changed by a rewrite"}, name, env.sb.fwsb.fw.n_commits,
               env.sb.fwsb.fw.n_near_commit, env.sb.fwsb.fw.n_flipped);
    if (env.sb.fwsb.fw.n_near_commit == 0)
      error("no request was judged right after a commit point");
    if (env.sb.fwsb.fw.n_flipped == 0) error("no verdict changed with a rewrite");
  endfunction
endclass
