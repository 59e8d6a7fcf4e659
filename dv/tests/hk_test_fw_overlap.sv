// Hickory-AXI test fw_overlap: overlapping regions (firewall and fault log page, "Verdict":
// the most restrictive wins; "Configuration check": FW_OVERLAP_MAP, FW_STATUS.OVERLAP, the
// configuration event and IRQ_STATUS[HK_IRQ_FW]). On one subordinate:
// - region 0 admits everything on pages 0..3; region 1 (pages 2..5) lets only manager 0 read
//   and nobody write; with more regions, region 2 equal to region 0 (identical ranges overlap)
//   and region 3 on pages 6..7, adjacent to region 1 (no overlap);
// - per page and manager a read and a write: allowed only where every covering region permits;
//   the log names the lowest denying region;
// - FW_STATUS.OVERLAP = 1 and FW_OVERLAP_MAP exactly the overlapping regions (model); the
//   configuration event sets IRQ_STATUS[3]; with IRQ_ENABLE[3] irq rises, the W1C clear lowers
//   it; a table without overlap then clears OVERLAP and the map, and raises no event.
class hk_test_fw_overlap extends hk_test_fw_base;
  int unsigned target;

  function new();
    super.new("fw_overlap");
    max_cycles = 400_000;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  virtual task body();
    hk_fw_table t;
    bit [31:0] p0;
    bit [31:0] st;
    bit [31:0] ovl;
    bit [31:0] bad;
    bit [31:0] d;
    bit e;
    int unsigned nr;
    target = 0;
    nr = hk_dv_cfg::fw_regions;
    p0 = page_of(page_addr(target, 0));
    t = empty_table(1'b1);
    set_region(t, 0, p0, p0 + 3, all_mgrs(), all_mgrs(), ADM_ALL);
    if (nr > 1) set_region(t, 1, p0 + 2, p0 + 5, 16'h0001, 16'h0000, ADM_ALL);
    if (nr > 2) set_region(t, 2, p0, p0 + 3, all_mgrs(), all_mgrs(), ADM_ALL);
    if (nr > 3) set_region(t, 3, p0 + 6, p0 + 7, all_mgrs(), 16'h0000, ADM_ALL);
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'h0008);
    load_table(target, t);
    prog.read_status(target, st, ovl, bad);
    if (!st[hk_fw_model::ST_OVERLAP]) error("FW_STATUS.OVERLAP is 0 with overlapping regions");
    env.check_irq(8);
    env.reg_read(hk_reg_model::OFS_IRQ_STATUS, d, e);
    if (!d[3]) error("IRQ_STATUS[3] (firewall configuration) not set after an overlapping commit");
    for (int unsigned k = 0; k < 8; k++) begin
      for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
        bit in0;
        bit in1;
        bit in3;
        bit rd_deny;
        bit wr_deny;
        // smartnic-main: managers 0, 1 and the last (the rule names manager 0 alone).
        if (big && m > 1 && m != hk_dv_cfg::num_mgr - 1) continue;
        in0 = k <= 3;
        in1 = nr > 1 && k >= 2 && k <= 5;
        in3 = nr > 3 && k >= 6;
        rd_deny = in1 && m != 0;
        wr_deny = in1 || in3;
        expect_verdict(txn(m, 1'b0, page_addr(target, k, 64 * m), 3'b010), rd_deny, $sformatf(
                       "overlap: page %0d manager %0d read", k, m));
        expect_verdict(txn(m, 1'b1, page_addr(target, k, 64 * m), 3'b010), wr_deny, $sformatf(
                       "overlap: page %0d manager %0d write", k, m));
      end
    end
    begin
      int unsigned n;
      prog.drain_log(n, drain_max);
    end
    env.reg_write(hk_reg_model::OFS_IRQ_STATUS, 32'h0008);
    env.check_irq(8);
    // A table without overlap: OVERLAP and the map clear, no configuration event.
    t = empty_table(1'b1);
    set_region(t, 0, p0, p0 + 1, all_mgrs(), all_mgrs(), ADM_ALL);
    if (nr > 1) set_region(t, 1, p0 + 2, p0 + 3, 16'h0000, 16'h0000, ADM_ALL);
    load_table(target, t);
    prog.read_status(target, st, ovl, bad);
    if (st[hk_fw_model::ST_OVERLAP] || ovl != 0)
      error($sformatf(
            "OVERLAP %0d map 0x%0h after a table without overlap", st[hk_fw_model::ST_OVERLAP], ovl
            ));
    env.check_irq(8);
    env.reg_read(hk_reg_model::OFS_IRQ_STATUS, d, e);
    if (d[3]) error("IRQ_STATUS[3] set by a commit without overlap or bad region");
    expect_verdict(txn(0, 1'b0, page_addr(target, 2), 3'b010), 1'b1, "adjacent: page 2 read");
    expect_verdict(txn(0, 1'b0, page_addr(target, 1), 3'b010), 1'b0, "adjacent: page 1 read");
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'h0000);
    load_table(target, empty_table(1'b1));
  endtask
endclass
