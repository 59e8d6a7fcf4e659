// Hickory-AXI test fw_badinput: bad region programming (firewall and fault log page, "Bad
// input", "Configuration check"). On one subordinate, one commit of:
// - region 0 with LIMIT below BASE (pages 3 down to 1), denying everybody: covers no page;
// - region 1 with BASE past the address space (the first page above ADDR_W), denying
//   everybody: loaded disabled, covers no page;
// - region 2 from page 10 with LIMIT past the address space (all ones), denying everybody:
//   extends to the last page, so pages 10 and above of the subordinate are denied, page 9 not;
// - region 3 (with four regions or more) admitting pages 1..3, the nominal range of region 0:
//   no overlap with an empty region.
// Checks: FW_BAD_MAP = regions 0..2, FW_STATUS.BAD = 1, OVERLAP = 0, IRQ_STATUS[3] set; the
// BASE and LIMIT registers read back as written (32 bits); the verdicts (the test's and the
// model's); a disabled region with the same bad fields is not reported.
class hk_test_fw_badinput extends hk_test_fw_base;
  function new();
    super.new("fw_badinput");
    max_cycles = 300_000;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  virtual task body();
    hk_fw_table t;
    bit [31:0] p0;
    bit [31:0] past;
    bit [31:0] st;
    bit [31:0] ovl;
    bit [31:0] bad;
    bit [31:0] d;
    bit e;
    int unsigned s;
    int unsigned nr;
    int unsigned n;
    s = 0;
    nr = hk_dv_cfg::fw_regions;
    p0 = page_of(page_addr(s, 0));
    past = 32'd1 << (hk_dv_cfg::addr_w - 12);
    t = empty_table(1'b1);
    set_region(t, 0, p0 + 3, p0 + 1, 16'h0000, 16'h0000, ADM_ALL);
    if (nr > 1) set_region(t, 1, past, past + 2, 16'h0000, 16'h0000, ADM_ALL);
    if (nr > 2) set_region(t, 2, p0 + 10, 32'hFFFF_FFFF, 16'h0000, 16'h0000, ADM_ALL);
    if (nr > 3) set_region(t, 3, p0 + 1, p0 + 3, all_mgrs(), all_mgrs(), ADM_ALL);
    load_table(s, t);
    prog.read_status(s, st, ovl, bad);
    if (!st[hk_fw_model::ST_BAD]) error("FW_STATUS.BAD is 0 with bad regions");
    if (st[hk_fw_model::ST_OVERLAP]) error("FW_STATUS.OVERLAP is 1: an empty region overlaps");
    if (bad[2:0] != ((nr > 2) ? 3'b111 : ((nr > 1) ? 3'b011 : 3'b001)))
      error($sformatf("FW_BAD_MAP 0x%0h", bad));
    env.reg_read(hk_reg_model::OFS_IRQ_STATUS, d, e);
    if (!d[3]) error("IRQ_STATUS[3] not set by a commit with bad regions");
    env.reg_write(hk_reg_model::OFS_IRQ_STATUS, 32'h8);
    if (nr > 2) begin
      prog.rd(hk_fw_prog::region_addr(s, 2, 1), d, e);
      if (d != 32'hFFFF_FFFF) error($sformatf("REGION_LIMIT_2 reads 0x%08h", d));
    end
    if (nr > 1) begin
      prog.rd(hk_fw_prog::region_addr(s, 1, 0), d, e);
      if (d != past) error($sformatf("REGION_BASE_1 reads 0x%08h", d));
    end
    for (int unsigned k = 0; k < 4; k++) begin
      expect_verdict(txn(k % hk_dv_cfg::num_mgr, 1'b0, page_addr(s, k), 3'b000), 1'b0, $sformatf(
                     "page %0d (empty regions)", k));
      expect_verdict(txn(k % hk_dv_cfg::num_mgr, 1'b1, page_addr(s, k), 3'b000), 1'b0, $sformatf(
                     "page %0d (empty regions)", k));
    end
    expect_verdict(txn(0, 1'b0, page_addr(s, 9), 3'b000), 1'b0, "page 9 below region 2");
    expect_verdict(txn(0, 1'b0, page_addr(s, 10), 3'b000), nr > 2, "page 10, region 2");
    expect_verdict(txn(0, 1'b1, page_addr(s, 500), 3'b000), nr > 2, "page 500, region 2");
    // The same bad fields with EN = 0: not reported.
    t.en[0] = 1'b0;
    if (nr > 1) t.en[1] = 1'b0;
    if (nr > 2) t.en[2] = 1'b0;
    load_table(s, t);
    prog.read_status(s, st, ovl, bad);
    if (st[hk_fw_model::ST_BAD] || bad != 0)
      error($sformatf("disabled bad regions reported: FW_STATUS 0x%0h FW_BAD_MAP 0x%0h", st, bad));
    prog.drain_log(n, drain_max);
    load_table(s, empty_table(1'b1));
  endtask
endclass
