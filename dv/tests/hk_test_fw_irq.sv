// Hickory-AXI test fw_irq: the interrupt bits of the fault log and the firewall (registers
// chapter, "Interrupts": IRQ_STATUS W1C latches the units' pulses, IRQ_ENABLE RW, IRQ_PENDING
// = STATUS & ENABLE, irq = |IRQ_PENDING; HK_IRQ_FAULT = 0, HK_IRQ_FAULT_OVF = 1, HK_IRQ_FW = 3).
// Steps, every read and irq sample against the model and the key bits also against the test's
// expectation:
// - reset values 0, irq low; IRQ_ENABLE written all ones reads only the implemented bits;
// - a denial with the enables off: STATUS[0] set, PENDING 0, irq low; enable bit 0: PENDING[0]
//   and irq; W1C clears it (a write of 0 does not); a decode error sets it again;
// - an overflowing log: STATUS[1]; enable bit 1: irq; clear;
// - a commit with a bad region: STATUS[3]; enable bit 3: irq; clear; a clean commit: no event.
class hk_test_fw_irq extends hk_test_fw_base;
  function new();
    super.new("fw_irq");
    max_cycles = 300_000;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  task rd_irq(output bit [31:0] st, output bit [31:0] en, output bit [31:0] pend);
    bit e;
    env.reg_read(hk_reg_model::OFS_IRQ_STATUS, st, e);
    env.reg_read(hk_reg_model::OFS_IRQ_ENABLE, en, e);
    env.reg_read(hk_reg_model::OFS_IRQ_PENDING, pend, e);
  endtask

  task want(bit [31:0] st, int unsigned b, bit v, string what);
    if (st[b] != v) error($sformatf("%s: IRQ_STATUS[%0d] = %0d, expected %0d", what, b, st[b], v));
  endtask

  virtual task body();
    bit [31:0] st;
    bit [31:0] en;
    bit [31:0] pend;
    int unsigned n;
    hk_fw_table t;
    bit [31:0] p0;
    rd_irq(st, en, pend);
    if (st != 0 || en != 0 || pend != 0) error("interrupt registers not 0 after reset");
    env.check_irq();
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'hFFFF_FFFF);
    rd_irq(st, en, pend);
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'h0);
    // FAULT.
    load_table(0, empty_table(1'b0));
    expect_verdict(txn(0, 1'b0, page_addr(0, 1), 3'b000), 1'b1, "denial");
    env.check_irq(8);
    rd_irq(st, en, pend);
    want(st, 0, 1'b1, "denial, enables off");
    if (pend != 0) error("IRQ_PENDING not 0 with the enables off");
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'h1);
    env.check_irq();
    rd_irq(st, en, pend);
    if (!pend[0]) error("IRQ_PENDING[0] not set with IRQ_ENABLE[0]");
    env.reg_write(hk_reg_model::OFS_IRQ_STATUS, 32'h0);
    env.check_irq();
    env.reg_write(hk_reg_model::OFS_IRQ_STATUS, 32'h1);
    env.check_irq();
    rd_irq(st, en, pend);
    want(st, 0, 1'b0, "after W1C");
    expect_verdict(txn(0, 1'b1, rand_unmapped_addr() & ~64'(PAGE_BYTES - 1), 3'b000), 1'b1,
                   "decode error");
    env.check_irq(8);
    rd_irq(st, en, pend);
    want(st, 0, 1'b1, "decode error");
    env.reg_write(hk_reg_model::OFS_IRQ_STATUS, 32'h1);
    // FAULT_OVF.
    for (int unsigned i = 0; i < hk_dv_cfg::fault_log_depth + 2; i++)
      expect_verdict(txn(i % hk_dv_cfg::num_mgr, 1'b0, page_addr(0, 2 + i), 3'b000), 1'b1,
                     "denial");
    env.check_irq(8);
    rd_irq(st, en, pend);
    want(st, 1, 1'b1, "overflow");
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'h2);
    env.check_irq();
    env.reg_write(hk_reg_model::OFS_IRQ_STATUS, 32'h3);
    env.check_irq();
    prog.drain_log(n, drain_max);
    prog.clear(1'b1, 1'b1);
    // FW: a bad region (LIMIT below BASE).
    p0 = page_of(page_addr(0, 0));
    t  = empty_table(1'b1);
    set_region(t, 0, p0 + 5, p0 + 2, all_mgrs(), all_mgrs(), ADM_ALL);
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'h0);
    load_table(0, t);
    env.check_irq(8);
    rd_irq(st, en, pend);
    want(st, 3, 1'b1, "bad region commit");
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'h8);
    env.check_irq();
    env.reg_write(hk_reg_model::OFS_IRQ_STATUS, 32'h8);
    env.check_irq();
    load_table(0, empty_table(1'b1));
    env.check_irq(8);
    rd_irq(st, en, pend);
    want(st, 3, 1'b0, "clean commit");
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'h0);
  endtask
endclass
