// Hickory-AXI test fw_default: the default action (firewall and fault log page, "Regions":
// FW_CTRL.DEFAULT_ALLOW; "Verdict": cause FW_NO_REGION). On every subordinate in turn:
// - the reset table (every region disabled, DEFAULT_ALLOW = 1): everything allowed, FW_CTRL
//   reads 1;
// - DEFAULT_ALLOW = 0 and no region: every read and write denied, logged with cause 2;
// - DEFAULT_ALLOW = 0 with one region admitting pages 2..3: those pages allowed, the others
//   denied; a disabled region (EN = 0) with the same fields as an admitting one changes
//   nothing;
// - DEFAULT_ALLOW = 1 with a region that denies page 3: only page 3 denied (cause 1).
// The test's own expectation for every request; the model's for every request and record.
class hk_test_fw_default extends hk_test_fw_base;
  function new();
    super.new("fw_default");
    max_cycles = 400_000;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  task probe_pages(int unsigned s, bit deny[6], string what);
    for (int unsigned k = 0; k < 6; k++) begin
      int unsigned m;
      m = $urandom % hk_dv_cfg::num_mgr;
      expect_verdict(txn(m, 1'b0, page_addr(s, k, 128), 3'($urandom)), deny[k], $sformatf(
                     "%s: sub %0d page %0d read", what, s, k));
      expect_verdict(txn(m, 1'b1, page_addr(s, k, 256), 3'($urandom)), deny[k], $sformatf(
                     "%s: sub %0d page %0d write", what, s, k));
    end
  endtask

  virtual task body();
    int unsigned subs[$];
    // The first, a middle and the last subordinate (every kind of port path of both
    // configurations: smartnic-main 0 asynchronous and upsized, 4 at the fabric width, 7
    // downsized; bringup-min all three).
    if (!big) subs.push_back(0);
    if (hk_dv_cfg::num_sub > 2) subs.push_back(hk_dv_cfg::num_sub / 2);
    if (hk_dv_cfg::num_sub > 1) subs.push_back(hk_dv_cfg::num_sub - 1);
    foreach (subs[i]) begin
      automatic int unsigned s = subs[i];
      hk_fw_table t;
      bit [31:0] p0;
      bit [31:0] d;
      bit e;
      bit none[6] = '{default: 1'b0};
      bit all[6] = '{default: 1'b1};
      bit in23[6] = '{1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1};
      bit only3[6] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0};
      int unsigned n;
      p0 = page_of(page_addr(s, 0));
      prog.rd(hk_fw_prog::fw_addr(s, hk_fw_model::OFS_CTRL), d, e);
      if (d[0] != 1'b1 || e)
        error($sformatf("sub %0d: FW_CTRL 0x%0h pslverr %0d at reset", s, d, e));
      probe_pages(s, none, "reset table");
      load_table(s, empty_table(1'b0));
      probe_pages(s, all, "default deny, no region");
      t = empty_table(1'b0);
      set_region(t, 0, p0 + 2, p0 + 3, all_mgrs(), all_mgrs(), ADM_ALL);
      if (hk_dv_cfg::fw_regions > 1) begin
        set_region(t, 1, p0, p0 + 5, all_mgrs(), all_mgrs(), ADM_ALL);
        t.en[1] = 1'b0;  // disabled: never hits
      end
      load_table(s, t);
      probe_pages(s, in23, "default deny, region on pages 2..3");
      t = empty_table(1'b1);
      set_region(t, 0, p0 + 3, p0 + 3, 16'h0000, 16'h0000, ADM_ALL);
      load_table(s, t);
      probe_pages(s, only3, "default allow, region denying page 3");
      prog.drain_log(n, drain_max);
      prog.clear(1'b1, 1'b1);
      load_table(s, empty_table(1'b1));
    end
  endtask
endclass
