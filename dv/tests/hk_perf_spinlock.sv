// Hickory-AXI benchmark perf_spinlock: "two managers spinning on exclusive read/write pairs to
// one line cost the streaming managers at most 5 %". Managers 2 to 7 stream INCR8 reads and
// writes to the subordinate of hk_perf_node_base; managers 0 and 1 each spin on one 8-byte lock
// word (the same address for both): an exclusive read, its response, the exclusive write of
// the same address, size and ID, its response, again, one pair at a time (AMBA AXI protocol
// specification, "Exclusive accesses"). In the baseline the same loop runs with AxLOCK = 0
// (plain reads and writes of the word). Figure: the streaming managers' beats per cycle,
// disturbed over baseline, at least 0.95.
class hk_perf_spinlock extends hk_perf_node_base;
  localparam bit [63:0] LOCK_OFF = 64'h90_0040;
  localparam bit [15:0] SPIN_ID = 16'd100;
  localparam int unsigned LIMIT = 50_000;  // cycles one access of the loop may take

  longint unsigned n_pairs  [2];
  longint unsigned n_exokay;

  function new();
    super.new("perf_spinlock");
    what_special = "managers 0 and 1 spinning on exclusive pairs to one line";
  endfunction

  virtual function bit streams(int unsigned m);
    return m >= 2;
  endfunction

  virtual function bit is_other(int unsigned m);
    return m >= 2;
  endfunction

  function hk_axi_txn lock_txn(int unsigned m, bit is_write, bit excl);
    hk_axi_txn t;
    t = new_txn(m, is_write, sub_addr(LOCK_OFF), 2'b01, 8'd0, 3'd3, SPIN_ID);
    t.lock = excl;
    t.cache = CACHE_NORMAL_BUF;
    t.prot = 3'b000;
    if (is_write) fill_wdata(t, 100);
    return t;
  endfunction

  task spin(int unsigned m);
    hk_axi_txn rd;
    hk_axi_txn wr;
    bit ok;
    bit excl;
    while (feeding) begin
      excl = disturb;
      rd   = lock_txn(m, 1'b0, excl);
      env.send(rd);
      env.mgr[m].wait_done(rd, ok, LIMIT);
      if (!ok) begin
        error($sformatf("manager %0d: the lock read was not answered in %0d cycles", m, LIMIT));
        return;
      end
      wr = lock_txn(m, 1'b1, excl);
      env.send(wr);
      env.mgr[m].wait_done(wr, ok, LIMIT);
      if (!ok) begin
        error($sformatf("manager %0d: the lock write was not answered in %0d cycles", m, LIMIT));
        return;
      end
      if (excl && wr.bresp == hk_axi_txn::RESP_EXOKAY) n_exokay++;
      n_pairs[excl]++;
    end
  endtask

  virtual task disturber();
    fork
      spin(0);
      spin(1);
    join_none
  endtask

  virtual function void report();
    $display("HK_PERF %s: %0d plain pairs in the baseline, %0d exclusive pairs after (%0d %s)",
             name, n_pairs[0], n_pairs[1], n_exokay, "exclusive writes with EXOKAY");
    if (n_pairs[1] == 0) error("no exclusive pair completed");
    super.report();
  endfunction
endclass
