// Hickory-AXI test reg_map: every register of the SystemRDL description (the generated table
// hk_reg_table of the configuration) at its address, with its reset value and access type:
// after reset each register reads its reset value with reserved bits 0 and no PSLVERR; then
// RW bits take a written pattern and keep it, RO bits ignore writes, W1C bits stay 0 when 1 is
// written with nothing to clear, WO registers read 0; each register is restored to its reset
// value before the next. Accesses are secure and privileged (PPROT = 3'b000 is secure data
// unprivileged, so PPROT[0] = 1 is set) so that no block refuses them, and no AXI traffic runs.
class hk_test_reg_map extends hk_test_base;
  int unsigned n_checked;

  function new();
    super.new("reg_map");
    max_cycles = 400_000;
    // No AXI traffic: the comparisons are the test's own and the register model's below.
    min_rd = 0;
    min_wr = 0;
    min_beats = 0;
  endfunction

  task rd(hk_reg_table::entry_t e, output bit [31:0] data);
    bit slverr;
    env.apb.read(e.addr, data, slverr);
    if (slverr) error($sformatf("%s (0x%04h): PSLVERR on read", e.name, e.addr));
  endtask

  task wr(hk_reg_table::entry_t e, bit [31:0] data);
    env.apb.write(e.addr, data);
    if (env.apb.last_slverr) error($sformatf("%s (0x%04h): PSLVERR on write", e.name, e.addr));
  endtask

  // Compares the bits of care; msg names the step.
  function void expect_bits(hk_reg_table::entry_t e, string msg, bit [31:0] got, bit [31:0] exp,
                            bit [31:0] care);
    n_checked++;
    if ((got & care) != (exp & care)) begin
      error($sformatf(
            "%s (0x%04h) %s: read 0x%08h, expected 0x%08h under mask 0x%08h",
            e.name,
            e.addr,
            msg,
            got,
            exp,
            care
            ));
    end
  endfunction

  virtual task body();
    hk_reg_table::entry_t e;
    bit [31:0] got;
    bit [31:0] defined;
    bit [31:0] pattern;
    env.apb.prot = 3'b001;
    if (hk_reg_table::N == 0) error("the register table is empty");
    // Reset values; reserved bits and WO registers read 0.
    for (int unsigned i = 0; i < hk_reg_table::N; i++) begin
      e = hk_reg_table::entry(i);
      defined = e.ro_mask | e.rw_mask | e.w1c_mask;
      rd(e, got);
      expect_bits(e, "after reset", got, e.reset & defined, 32'hFFFF_FFFF);
    end
    // Access types, one register at a time, restored afterwards.
    for (int unsigned i = 0; i < hk_reg_table::N; i++) begin
      e = hk_reg_table::entry(i);
      defined = e.ro_mask | e.rw_mask | e.w1c_mask;
      if (e.wo_mask != 0) begin
        wr(e, 32'd0);
        rd(e, got);
        expect_bits(e, "WO reads 0", got, 32'd0, 32'hFFFF_FFFF);
        continue;
      end
      // RW bits inverted, RO bits inverted (ignored), W1C bits written 1 (nothing to clear).
      pattern = (e.reset ^ (e.rw_mask | e.ro_mask)) | e.w1c_mask;
      wr(e, pattern);
      rd(e, got);
      expect_bits(e, "after a write", got, (pattern & e.rw_mask) | (e.reset & e.ro_mask),
                  defined | ~defined);
      wr(e, e.reset & e.rw_mask);
      rd(e, got);
      expect_bits(e, "restored", got, e.reset & defined, 32'hFFFF_FFFF);
    end
    // The identification and configuration registers once more through the scoreboard, which
    // compares them with the register model (typed from the specification, not the table).
    for (int unsigned i = 0; i < 5; i++) begin
      bit [31:0] d;
      bit slverr;
      env.reg_read(16'(4 * i), d, slverr);
    end
    $display("HK_INFO reg_map: %0d registers, %0d comparisons", hk_reg_table::N, n_checked);
  endtask
endclass
