// Hickory-AXI test flog_rr: one manager's decode-error flood does not hide another's denials
// (firewall and fault log page, "Logging rules": round-robin selection over the sources, the
// lost-event bitmap). Manager 0 keeps many single-beat reads and writes to unmapped addresses
// in flight (a decode error almost every cycle at the log's inputs), while manager 1 keeps
// reads and writes in flight into a page of the last subordinate that the firewall denies it
// (its denial sources are in another group of 8 than manager 0's decode errors in both
// configurations, so the second level's round-robin alternates between the two groups in every
// cycle in which both have an event). The log is full most of the time, so a record enters it
// only in a cycle in which a pop has freed an entry: the test drains the log over APB with a
// random pause of 0 to 15 cycles before each access, so that the free entries do not fall into
// a fixed phase of the two managers' periodic traffic (each denial holds its manager's channel
// until its response, which makes the denials periodic), and reads FLOG_LOST, FLOG_LOST_MAP0
// and FLOG_LOST_MAP1.
// Expected: the fault-log model (round-robin pointers, FIFO, lost count, bitmap) predicts
// every record and register word; the test's own check: among the records read there is at
// least one decode error of manager 0 and at least one denial of manager 1 (with the lowest-
// index rule of before, manager 0's events would win every cycle in which both come).
class hk_test_flog_rr extends hk_test_fw_base;
  bit feeding;
  int unsigned n_derr_rec;
  int unsigned n_deny_rec;
  int unsigned ds;  // the subordinate whose firewall denies manager 1

  function new();
    super.new("flog_rr");
  endfunction

  task feed(int unsigned m);
    hk_axi_txn   live[$];
    int unsigned i;
    i = 0;
    while (feeding) begin
      for (int k = live.size() - 1; k >= 0; k--) if (live[k].done) live.delete(k);
      while (live.size() < 8) begin
        hk_axi_txn t;
        bit [63:0] a;
        a = (m == 0) ? rand_unmapped_addr() : page_addr(ds, 6, 64 * (i % 32));
        t = txn(m, (i % 2) != 0, a, 3'b000, 8'd0, -1, 16'(i % 4));
        env.send(t);
        live.push_back(t);
        i++;
      end
      wait_cycles(1);
    end
  endtask

  virtual task body();
    hk_fw_table t;
    bit [31:0] d;
    bit e;
    ds = hk_dv_cfg::num_sub - 1;
    t  = empty_table(1'b1);
    set_region(t, 0, page_of(page_addr(ds, 6)), page_of(page_addr(ds, 6)), all_mgrs() & ~16'd2,
               all_mgrs() & ~16'd2, ADM_ALL);
    load_table(ds, t);
    prog.clear(1'b1, 1'b1);
    feeding = 1'b1;
    fork
      feed(0);
      feed(1);
    join_none
    for (int unsigned round = 0; round < 12; round++) begin
      for (int unsigned i = 0; i < hk_dv_cfg::fault_log_depth; i++) begin
        bit [31:0] info;
        wait_cycles(urange(0, 15));
        prog.rd(hk_flog_model::OFS_HEAD, info, e);
        if (!info[0]) break;
        if (info[3:2] == hk_fw_table::CAUSE_DECERR && info[11:8] == 4'd0) n_derr_rec++;
        if (info[3:2] == hk_fw_table::CAUSE_REGION && info[11:8] == 4'd1) n_deny_rec++;
        wait_cycles(urange(0, 15));
        prog.wr(hk_flog_model::OFS_POP, 32'h1);
      end
      prog.rd(hk_flog_model::OFS_LOST, d, e);
      prog.rd(hk_flog_model::OFS_LOST_MAP0, d, e);
      prog.rd(hk_flog_model::OFS_LOST_MAP1, d, e);
      prog.rd(hk_flog_model::OFS_STATUS, d, e);
    end
    feeding = 1'b0;
    $display("HK_INFO %s: %0d decode-error records of manager 0, %0d denial records of manager 1",
             name, n_derr_rec, n_deny_rec);
    if (n_derr_rec == 0) error("no decode-error record of manager 0 was logged");
    if (n_deny_rec == 0) error("no denial record of manager 1 was logged under the flood");
    min_rd = 1;
    min_wr = 1;
  endtask
endclass
