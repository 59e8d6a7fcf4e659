// Hickory-AXI test base: traffic presented at the first edge after the fabric reset pin is
// released (AMBA AXI, "Reset": a manager may raise ARVALID, AWVALID or WVALID from a rising edge
// after ARESETn is high; E1 is the first edge that samples aresetn high, the valids are raised
// right after it and the crossbar samples them at E2).
// The run differs from hk_test_base's in one step: the test's transactions are given to the
// manager agents while every reset is still held, so that each agent has them pending when it
// leaves reset and presents them in its first cycle out of reset (no valid gaps: the quiet
// profile, W with its AW). Each chosen manager port sends one write and one read of two
// full-width INCR beats to subordinate m modulo the number of subordinates, at addresses of its
// own; after both completed, a read of the written bytes. The reference model and the
// scoreboard check every response and its data. A port's rst_edge monitor shows that the valids
// were high at E2 and, when the test asks for it, checks the crossbar's ready outputs at every
// port during reset and in the cycle after.
virtual class hk_test_first_edge_base extends hk_test_base;
  localparam int unsigned DONE_LIMIT = 3000;  // cycles a transaction may take to complete

  bit check_ready;  // ready outputs of every port checked at the reset edge
  bit chosen[hk_dv_cfg::MAX_PORTS];  // the manager ports that present from E1
  hk_test_rst_edge_mon mons[$];
  hk_axi_txn wr_q[$];
  hk_axi_txn rd_q[$];
  longint unsigned n_sent_e1;

  function new(string test_name);
    super.new(test_name);
    max_cycles   = 100_000;
    drain_cycles = 5_000;
  endfunction

  // Sets chosen[] for the configuration; returns 0 when no port fits the test.
  pure virtual function bit choose_ports();

  // Address of manager m's bytes at its subordinate: offset 0x80 reads, 0x00 writes.
  function bit [63:0] e1_addr(int unsigned m, int unsigned s, bit is_read);
    int k;
    k = hk_dv_cfg::rule_of_sub(s);
    if (k < 0) begin
      error($sformatf("no address rule names subordinate %0d", s));
      return 0;
    end
    return hk_dv_cfg::rule_base[k] + 64'h1000 + 64'(m) * 64'h100 + (is_read ? 64'h80 : 64'h0);
  endfunction

  virtual task run();
    $display("HK_INFO %s: start", name);
    env = new();
    configure();
    env.build();
    env.start();
    if (!choose_ports()) begin
      error({
            "no manager port of this configuration has the case of this test; ",
            "it has nothing to present"
            });
      return;
    end
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      hk_test_rst_edge_mon c;
      c = new(this, $sformatf("mgr%0d", m), 1'b0, hk_dv_cfg::mgr_vif[m], check_ready, chosen[m]);
      hk_dv_cfg::mgr_vif[m].clients.push_back(c);
      mons.push_back(c);
    end
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      hk_test_rst_edge_mon c;
      c = new(this, $sformatf("sub%0d", s), 1'b1, hk_dv_cfg::sub_vif[s], check_ready, 1'b0);
      hk_dv_cfg::sub_vif[s].clients.push_back(c);
      mons.push_back(c);
    end
    // Every reset is held (the controller starts with reset_req set); the transactions are
    // queued before the release.
    hk_dv_cfg::reset_req = 1'b1;
    wait_cycles(reset_cycles);
    queue_e1();
    hk_dv_cfg::reset_req = 1'b0;
    wait (hk_dv_cfg::reset_done_q);
    body();
    env.wait_idle(drain_cycles);
    env.end_checks(min_rd, min_wr, min_beats);
    env.report_perf();
    report();
  endtask

  function void queue_e1();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      int unsigned s;
      hk_axi_txn   w;
      hk_axi_txn   r;
      if (!chosen[m]) continue;
      s = m % hk_dv_cfg::num_sub;
      w = incr_txn(m, 1'b1, e1_addr(m, s, 1'b0), 2, rand_id(m));
      fill_wdata(w, 100);
      r = incr_txn(m, 1'b0, e1_addr(m, s, 1'b1), 2, rand_id(m));
      env.send(w);
      env.send(r);
      wr_q.push_back(w);
      rd_q.push_back(r);
      n_sent_e1++;
    end
    min_wr = n_sent_e1;
    min_rd = 2 * n_sent_e1;
    min_beats = 6 * n_sent_e1;
  endfunction

  // Waits for every transaction presented from E1, then reads the written bytes back.
  virtual task body();
    bit ok;
    hk_axi_txn rb[$];
    foreach (wr_q[i]) begin
      env.mgr[wr_q[i].port].wait_done(wr_q[i], ok, DONE_LIMIT);
      if (!ok)
        error($sformatf(
              "write presented from E1 not done in %0d cycles: %s", DONE_LIMIT, wr_q[i].sprint()));
      env.mgr[rd_q[i].port].wait_done(rd_q[i], ok, DONE_LIMIT);
      if (!ok)
        error($sformatf(
              "read presented from E1 not done in %0d cycles: %s", DONE_LIMIT, rd_q[i].sprint()));
    end
    foreach (wr_q[i]) begin
      hk_axi_txn t;
      t = incr_txn(wr_q[i].port, 1'b0, wr_q[i].addr, 2, rand_id(wr_q[i].port));
      env.send(t);
      rb.push_back(t);
    end
    foreach (rb[i]) begin
      env.mgr[rb[i].port].wait_done(rb[i], ok, DONE_LIMIT);
      if (!ok) error($sformatf("read-back not done in %0d cycles: %s", DONE_LIMIT, rb[i].sprint()));
    end
  endtask

  virtual function void report();
    int unsigned n_chk;
    int unsigned n_e2;
    n_chk = 0;
    n_e2  = 0;
    foreach (mons[i]) begin
      n_chk += mons[i].n_ready_checked;
      n_e2 += mons[i].n_e2;
      if (mons[i].n_e2 == 0) error($sformatf("%s: no reset release seen", mons[i].name));
      if (check_ready && mons[i].n_ready_checked < 3)
        error($sformatf(
              "%s: ready outputs checked at %0d edges only", mons[i].name, mons[i].n_ready_checked
              ));
    end
    $display("HK_INFO %s: %0d manager ports presented a write and a read from E1", name, n_sent_e1);
    $display("HK_INFO %s: %0d ports, %0d reset releases seen, ready outputs checked at %0d edges",
             name, mons.size(), n_e2, n_chk);
  endfunction
endclass
