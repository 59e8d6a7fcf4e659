// Hickory-AXI test flog_ovf: fault-log overflow, FLOG_LOST, OVF and the first-fault register
// (firewall and fault log page, "Logging rules"; register map, "Fault log and firewall global
// registers"). With one subordinate denying everything (default deny, no region):
// - FAULT_LOG_DEPTH + 3 denials one after the other: COUNT = DEPTH, FULL, OVF, FLOG_LOST = 3,
//   FIRST_VALID and the first-fault words name the first denial (the test's own checks, beside
//   the model's);
// - one pop, one more denial: logged (COUNT back to DEPTH, LOST unchanged); a FLOG_POP write
//   without strobe lane 0 pops nothing (register map, the fault log range's strobe rule);
// - FLOG_CLEAR.FIRST: FIRST_VALID 0 and the words 0; the next denial is the new first fault;
// - FLOG_CLEAR.LOST: FLOG_LOST 0 and OVF 0;
// - denials and decode errors from every manager at once (events in the same cycle: one is
//   selected round-robin and logged, the others counted lost), the log drained;
// - the count saturates nowhere near here; FLOG_CFG reads the depth, regions and sources (a
//   decode-error pair per fabric manager, the debug manager's included, a pair per subordinate
//   and a WLAST-fault source per fabric manager: 3 NUM_FMGR + 2 NUM_SUB).
class hk_test_flog_ovf extends hk_test_fw_base;
  int unsigned target;

  function new();
    super.new("flog_ovf");
    max_cycles = 400_000;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  task deny_one(int unsigned m, int unsigned k, bit is_write);
    expect_verdict(txn(m, is_write, page_addr(target, k, 64 * m), 3'($urandom), 8'(urange(0, 3))),
                   1'b1, "denial into the log");
  endtask

  task status(output bit [31:0] st, output bit [31:0] lost);
    bit e;
    prog.rd(hk_flog_model::OFS_STATUS, st, e);
    prog.rd(hk_flog_model::OFS_LOST, lost, e);
  endtask

  virtual task body();
    bit [31:0] st;
    bit [31:0] lost;
    bit [31:0] d;
    bit e;
    int unsigned depth;
    int unsigned n;
    hk_axi_txn first;
    depth  = hk_dv_cfg::fault_log_depth;
    target = 0;
    prog.rd(hk_flog_model::OFS_CFG, d, e);
    if (d[7:0] != depth[7:0] || d[15:8] != hk_dv_cfg::fw_regions[7:0] ||
        d[23:16] != 8'(3 * hk_dv_cfg::num_fmgr + 2 * hk_dv_cfg::num_sub))
      error($sformatf("FLOG_CFG 0x%08h", d));
    load_table(target, empty_table(1'b0));
    for (int unsigned i = 0; i < depth + 3; i++)
      deny_one((i == 0) ? 0 : $urandom % hk_dv_cfg::num_mgr, i, i[0]);
    wait_cycles(10);
    status(st, lost);
    if (st[7:0] != depth[7:0] || !st[8] || !st[16] || !st[17] || lost != 3)
      error($sformatf("after DEPTH + 3 denials: FLOG_STATUS 0x%08h FLOG_LOST %0d", st, lost));
    prog.read_first();
    prog.rd(hk_flog_model::OFS_FIRST + 16'h4, d, e);
    if (d != 32'(page_addr(target, 0))) error($sformatf("FLOG_FIRST_ADDR_LO 0x%08h", d));
    // Pop one, deny one: logged.
    prog.wr(hk_flog_model::OFS_POP, 32'h0);
    deny_one(0, 20, 1'b0);
    wait_cycles(10);
    status(st, lost);
    if (st[7:0] != depth[7:0] || lost != 3)
      error($sformatf("after pop and denial: FLOG_STATUS 0x%08h FLOG_LOST %0d", st, lost));
    prog.wr(hk_flog_model::OFS_POP, 32'h0, 4'hE);
    wait_cycles(10);
    status(st, lost);
    if (st[7:0] != depth[7:0])
      error($sformatf("after a FLOG_POP write without strobe lane 0: FLOG_STATUS 0x%08h", st));
    // First fault cleared and captured anew.
    prog.clear(1'b0, 1'b1);
    prog.read_first();
    status(st, lost);
    if (st[17]) error("FIRST_VALID after FLOG_CLEAR.FIRST");
    prog.drain_log(n, drain_max);
    deny_one(hk_dv_cfg::num_mgr - 1, 21, 1'b1);
    wait_cycles(10);
    prog.read_first();
    prog.rd(hk_flog_model::OFS_FIRST + 16'h4, d, e);
    if (d != 32'(page_addr(target, 21, 64 * (hk_dv_cfg::num_mgr - 1))))
      error($sformatf("new first fault FLOG_FIRST_ADDR_LO 0x%08h", d));
    prog.clear(1'b1, 1'b0);
    status(st, lost);
    if (st[16] || lost != 0) error($sformatf("after FLOG_CLEAR.LOST: 0x%08h, %0d", st, lost));
    prog.drain_log(n, drain_max);
    // Coinciding events: every manager, a denial and a decode error in each direction.
    for (int unsigned rep = 0; rep < 3; rep++) begin
      for (int unsigned mm = 0; mm < hk_dv_cfg::num_mgr; mm++) begin
        bit [63:0] u;
        u = rand_unmapped_addr() & ~64'(PAGE_BYTES - 1);
        env.send(txn(mm, 1'b0, page_addr(target, 30 + rep, 64 * mm), 3'b000));
        env.send(txn(mm, 1'b1, page_addr(target, 30 + rep, 64 * mm), 3'b000));
        env.send(new_txn(mm, 1'b0, u, 2'b01, 8'd0, 3'(max_size(mm)), 16'(rep)));
        env.send(new_txn(mm, 1'b1, u, 2'b01, 8'd0, 3'(max_size(mm)), 16'(rep)));
      end
      env.wait_idle(drain_cycles);
      prog.drain_log(n, drain_max);
      prog.read_first();
      prog.clear(1'b1, 1'b1);
    end
    load_table(target, empty_table(1'b1));
  endtask

  virtual function void report();
    super.report();
    if (env.sb.fwsb.flog.n_full_lost == 0) error("no event was lost to a full log");
    if (env.sb.fwsb.flog.n_coincide == 0)
      $display("HK_INFO %s: no two events reached the log in one cycle", name);
  endfunction
endclass
