// Hickory-AXI test wlast_fault: a manager that sends WLAST early and late on purpose (manager
// port page, "Manager protocol faults"). Manager 0's agent injects the faults (hk_axi_txn
// wlast_early / wlast_late; its W beats never precede their AW, and its monitor ends a burst
// after AWLEN + 1 beats); its port checker is told the faults are deliberate
// (hk_chk_waive_pkg). Manager 0 writes to subordinate 0: a burst with WLAST also on an early
// beat, one with WLAST missing on its last beat, one single-beat write without WLAST, a burst
// with both, each followed by a correct write, and reads of every address afterwards, while
// manager 1 streams reads and writes to the same subordinate. Expected, from the page: no hang
// (the node counts AWLEN + 1 beats per burst, the subordinate gets WLAST on the counted last
// beat); each write gets the subordinate's B (OKAY here: the response is not changed); the data
// that reached memory is the beats as sent (the scoreboard checks the reads against its memory
// image); one WLAST-fault record per faulty burst (CAUSE 3, PROTO 2, LEN = AWLEN, a write), the
// record checked word by word by the fault-log model; manager 1's traffic completes.
class hk_test_wlast_fault extends hk_test_fw_base;
  int unsigned n_faulty;

  function new();
    super.new("wlast_fault");
  endfunction

  virtual function void configure();
    super.configure();
    env.mgr_cfg[0].w_before_pct = 0;
  endfunction

  task wait_txn(hk_axi_txn t, string what);
    bit ok;
    env.mgr[t.port].wait_done(t, ok, drain_cycles);
    if (!ok)
      error($sformatf("%s: no response within %0d cycles: %s", what, drain_cycles, t.sprint()));
  endtask

  virtual task body();
    hk_axi_txn w[$];
    hk_axi_txn bg[$];
    hk_axi_txn t;
    bit e;
    int unsigned nb;
    int early[4] = '{2, -1, -1, 0};
    bit late[4] = '{1'b0, 1'b1, 1'b1, 1'b1};
    int unsigned lens[4] = '{7, 3, 0, 5};
    hk_chk_waive_pkg::mgr_proto_waive[0] = 1'b1;
    env.mgr[0].mon.count_w = 1'b1;
    nb = hk_dv_cfg::mgr_bytes(0);
    for (int unsigned i = 0; i < 32; i++) begin
      t = txn(1, (i % 2) != 0, page_addr(0, 4 + i % 2, 64 * (i % 16)), 3'b000, 8'd7, -1,
              16'(i % 4));
      env.send(t);
      bg.push_back(t);
    end
    for (int unsigned k = 0; k < 4; k++) begin
      t = txn(0, 1'b1, page_addr(0, 1, 256 * k), 3'b000, 8'(lens[k]), -1, 16'(k));
      t.wlast_early = early[k];
      t.wlast_late = late[k];
      env.send(t);
      w.push_back(t);
      n_faulty++;
      t = txn(0, 1'b1, page_addr(0, 1, 256 * k + 128), 3'b000, 8'd1, -1, 16'(k));
      env.send(t);
      w.push_back(t);
    end
    foreach (w[i]) begin
      wait_txn(w[i], "manager 0's write");
      if (w[i].done && w[i].bresp != hk_axi_txn::RESP_OKAY)
        error($sformatf("write %0d: BRESP %0d, expected the subordinate's OKAY", i, w[i].bresp));
    end
    foreach (w[i]) begin
      t = txn(0, 1'b0, w[i].addr, 3'b000, w[i].len, -1, 16'(i % 4));
      send_wait(t, e);
    end
    foreach (bg[i]) wait_txn(bg[i], "manager 1's traffic");
    // One record per faulty burst (FAULT_LOG_DEPTH is at least 4).
    for (int unsigned i = 0; i < n_faulty; i++) begin
      bit [31:0] info;
      bit [31:0] attr;
      prog.rd(hk_flog_model::OFS_HEAD, info, e);
      if (!info[0]) begin
        error($sformatf("fault log: %0d records, expected %0d WLAST faults", i, n_faulty));
        break;
      end
      prog.rd(hk_flog_model::OFS_HEAD + 16'd12, attr, e);
      if (info[3:2] != hk_fw_table::CAUSE_PROTO || attr[30:28] != hk_fw_table::PROTO_WLAST ||
          !info[1] || attr[7:0] != 8'(lens[i]))
        error($sformatf(
              "record %0d: INFO 0x%08h ATTR 0x%08h, expected CAUSE 3 PROTO 2 LEN %0d %s",
              i,
              info,
              attr,
              lens[i],
              "of a write"
              ));
      prog.wr(hk_flog_model::OFS_POP, 32'h1);
    end
    min_rd = 1;
    min_wr = 1;
  endtask
endclass
