// Hickory-AXI firewall test base: what the firewall and fault-log tests share. The reference
// model (hk_fw_model, hk_flog_model through hk_sb_fw) decides every request and predicts every
// register access; the tests add their own directed expectations (a response is DECERR exactly
// when the test's table denies it) where a case is simple enough to state.
// Helpers: page addresses inside a subordinate's address range, one transaction with a given
// AxPROT / atomic / exclusive kind sent and waited for, tables built from regions, commits
// with their bounds, the fault log drained.
virtual class hk_test_fw_base extends hk_test_base;
  localparam bit [5:0] ADM_ALL = 6'b111111;
  localparam bit [2:0] PROT_SECURE_PRIV = 3'b001;  // APB PPROT of a secure privileged access

  hk_fw_prog prog;
  int unsigned commit_bound;  // cycles a commit may take without traffic waiting
  int unsigned n_denied_seen;
  int unsigned n_allowed_seen;
  // smartnic-main simulates about ten times slower: its runs are shorter (fewer rounds, targets
  // and records read back), the same cases.
  bit big;
  int unsigned drain_max;  // log records read back per drain

  function new(string test_name);
    super.new(test_name);
    // The commit point follows FW_REGIONS^2 + 2 cycles of checking; APB polls add to it.
    commit_bound = 4 * hk_dv_cfg::fw_regions * hk_dv_cfg::fw_regions + 2000;
    big = hk_dv_cfg::num_mgr > 2;
    drain_max = big ? 4 : 256;
  endfunction

  virtual task run();
    $display("HK_INFO %s: start", name);
    env = new();
    configure();
    env.build();
    prog = new(env);
    env.start();
    reset_dut(reset_cycles);
    if (!hk_dv_cfg::has_fw) begin
      error("the design has no firewall and fault log (no hk_fw / hk_fault_log_regs instances)");
    end else begin
      body();
    end
    env.wait_idle(drain_cycles);
    env.end_checks();
    env.report_perf();
    report();
  endtask

  // ------------------------------------------------------------------------------------------
  // Addresses
  // ------------------------------------------------------------------------------------------
  // Address of page k (4 KB) of subordinate s's address range, plus an offset in the page.
  function bit [63:0] page_addr(int unsigned s, int unsigned k, int unsigned ofs = 0);
    int r;
    r = hk_dv_cfg::rule_of_sub(s);
    if (r < 0) begin
      error($sformatf("no address rule names subordinate %0d", s));
      return 0;
    end
    return hk_dv_cfg::rule_base[r] + 64'(k) * 64'(PAGE_BYTES) + 64'(ofs);
  endfunction

  // Page number (the region registers' unit) of an address.
  static function bit [31:0] page_of(bit [63:0] a);
    return 32'(a >> 12);
  endfunction

  // A table with every region disabled and the given default action.
  function hk_fw_table empty_table(bit default_allow);
    hk_fw_table t = new(hk_dv_cfg::fw_regions, hk_dv_cfg::num_fmgr, hk_dv_cfg::addr_w);
    t.default_allow = default_allow;
    return t;
  endfunction

  function void set_region(hk_fw_table t, int unsigned r, bit [31:0] base, bit [31:0] limit,
                           bit [15:0] rd_mask, bit [15:0] wr_mask, bit [5:0] adm);
    t.en[r] = 1'b1;
    t.base[r] = base;
    t.limit[r] = limit;
    t.rd_mask[r] = rd_mask;
    t.wr_mask[r] = wr_mask;
    t.adm[r] = adm;
  endfunction

  // Every fabric manager's mask bit: the manager ports' and the debug manager's (bit NUM_MGR).
  function bit [15:0] all_mgrs();
    return 16'((32'd1 << hk_dv_cfg::num_fmgr) - 32'd1);
  endfunction

  // Program table t on subordinate s (idle traffic: the commit point comes after the check).
  task load_table(int unsigned s, hk_fw_table t);
    bit ok;
    prog.load_table(s, t, commit_bound, ok);
    if (!ok)
      error($sformatf(
            "subordinate %0d: the commit did not complete within %0d cycles", s, commit_bound));
  endtask

  // Every subordinate back to the reset table (all allowed).
  task open_all();
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) load_table(s, empty_table(1'b1));
  endtask

  // ------------------------------------------------------------------------------------------
  // Transactions
  // ------------------------------------------------------------------------------------------
  // A transaction of manager m at addr with AxPROT prot (size of the full port width unless
  // size_lg is given), len beats - 1.
  function hk_axi_txn txn(int unsigned m, bit is_write, bit [63:0] addr, bit [2:0] prot,
                          bit [7:0] len = 0, int size_lg = -1, bit [15:0] id = 0);
    hk_axi_txn t;
    bit [2:0] sz;
    sz = (size_lg < 0) ? 3'(max_size(m)) : 3'(size_lg);
    addr = (addr >> sz) << sz;
    t = new_txn(m, is_write, addr, 2'b01, len, sz, id);
    t.prot = prot;
    t.cache = 4'b0011;
    if (is_write) fill_wdata(t, 100);
    return t;
  endfunction

  // An atomic of manager m (AWATOP atop): one beat of 8 bytes (AtomicCompare: 16 bytes, so
  // compare and swap value of 8 each), aligned, little endian.
  function hk_axi_txn atomic_txn(int unsigned m, bit [63:0] addr, bit [5:0] atop, bit [2:0] prot,
                                 bit [15:0] id);
    hk_axi_txn t;
    bit [2:0] sz;
    sz = (atop == 6'b110001) ? 3'd4 : 3'd3;
    if (int'(sz) > max_size(m)) sz = 3'(max_size(m));
    addr = (addr >> sz) << sz;
    t = new_txn(m, 1'b1, addr, 2'b01, 8'd0, sz, id);
    t.atop = atop;
    t.prot = prot;
    t.cache = 4'b0011;
    fill_wdata(t, 100);
    return t;
  endfunction

  // Sends t and waits for its response; returns 1 when the response is DECERR (B, or every R
  // beat).
  task send_wait(hk_axi_txn t, output bit decerr);
    bit ok;
    env.send(t);
    env.mgr[t.port].wait_done(t, ok, drain_cycles);
    decerr = 1'b0;
    if (!ok) begin
      error($sformatf("no response within %0d cycles: %s", drain_cycles, t.sprint()));
      return;
    end
    if (t.is_write) decerr = t.bresp == hk_axi_txn::RESP_DECERR;
    else decerr = t.rresp.size() > 0 && t.rresp[0] == hk_axi_txn::RESP_DECERR;
    if (decerr) n_denied_seen++;
    else n_allowed_seen++;
  endtask

  // Sends t, waits, and checks the test's own expectation (deny = 1: DECERR expected).
  task expect_verdict(hk_axi_txn t, bit deny, string what);
    bit d;
    send_wait(t, d);
    if (d != deny)
      error($sformatf(
            "%s: %s, expected %s: %s",
            what,
            d ? "DECERR" : "not DECERR",
            deny ? "DECERR" : "no DECERR",
            t.sprint()
            ));
  endtask

  virtual function void report();
    $display("HK_INFO %s: %0d responses DECERR, %0d not", name, n_denied_seen, n_allowed_seen);
  endfunction
endclass
