// Hickory-AXI test dbg_err: the debug AXI manager's errors, refusals and interrupts (its unit
// page, "Place in the fabric", "Transfer", "Register rules"; registers chapter, "Debug manager
// registers", "Interrupts", "Fault log and firewall global registers"), each phase with the
// test's own directed expectation on top of the models' checks:
// - firewall: a region on a subordinate at the fabric width denies fabric manager NUM_MGR only
//   (read and write masks without bit NUM_MGR); a debug read and a debug write into it end with
//   RESP = DECERR and RESP_ERR, the fault log's head record names manager index NUM_MGR, the
//   subordinate, cause "region", and a manager port's read and write there are allowed;
// - SLVERR: the subordinates' error injection answers every transaction with SLVERR: a debug
//   read and write of each subordinate end with RESP = SLVERR and RESP_ERR;
// - decode error: a read and a write at an unmapped address end with RESP = DECERR, the read
//   buffer holds the error responder's zero beats, the fault log's record names manager NUM_MGR
//   and cause "decode error";
// - START while BUSY: a subordinate holds its responses, a debug read to it is started; a
//   second START is refused (REFUSED, DBG_ERR) and writes to DBG_ADDR_LO, DBG_ADDR_HI, DBG_CFG
//   and DBG_WBUF return PSLVERR and change nothing (read back); released, the first transfer
//   completes with its own attributes and data;
// - illegal attributes: SIZE above the bus, BURST = 3, WRAP of LEN 2, an unaligned WRAP, an
//   INCR across 4 KB: BAD_PROG and DBG_ERR each, and nothing is issued on the debug manager's
//   wires;
// - interrupts: IRQ_ENABLE bits 7 and 8; DONE raises bit 7 and irq, an error bit 8; the W1C
//   clears drop irq (the register model checks IRQ_STATUS and irq throughout).
class hk_test_dbg_err extends hk_test_dbg_base;
  hk_fw_prog   prog;
  int unsigned tgt;  // a subordinate at the fabric width and clock
  int unsigned n_phase;

  function new();
    super.new("dbg_err");
    max_cycles = 2_000_000;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  function void pick_target();
    tgt = 0;
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      if (!hk_dv_cfg::sub_port_async[s] && hk_dv_cfg::sub_port_data_w[s] == hk_dv_cfg::data_w) begin
        tgt = s;
        return;
      end
    end
  endfunction

  function bit [63:0] page_addr(int unsigned s, int unsigned k, int unsigned ofs = 0);
    int r;
    r = hk_dv_cfg::rule_of_sub(s);
    if (r < 0) return 0;
    return hk_dv_cfg::rule_base[r] + 64'(k) * 64'(PAGE_BYTES) + 64'(ofs);
  endfunction

  function xfer_t simple(bit [63:0] a, bit write, int unsigned beats = 4);
    xfer_t x;
    x = legal_xfer((a >> max_size_fab()) << max_size_fab(), INCR, 3'(max_size_fab()), beats, write);
    x.prot = 3'b010;  // non-secure, unprivileged data: the reset admission bits allow it
    return x;
  endfunction

  // The fault log's head record against the test's expectation; then the log is drained
  // (checked by the firewall scoreboard) and cleared.
  task check_flog(bit write, bit [1:0] cause, int unsigned s, string what);
    bit [31:0] d;
    bit e;
    int unsigned n;
    rd(hk_flog_model::OFS_HEAD, d, e);
    if (!d[0]) error($sformatf("%s: the fault log is empty", what));
    else if (d[1] != write || d[3:2] != cause || d[11:8] != 4'(hk_dv_cfg::dbg_idx) ||
             (cause != 0 && d[15:12] != 4'(s)) || d[31:16] != 0)
      error($sformatf(
            {
              "%s: FLOG_HEAD_INFO 0x%08h: write %0d cause %0d manager %0d subordinate %0d",
              " ID 0x%0h,",
              " expected write %0d cause %0d manager %0d subordinate %0d ID 0"
            },
            what,
            d,
            d[1],
            d[3:2],
            d[11:8],
            d[15:12],
            d[31:16],
            write,
            cause,
            hk_dv_cfg::dbg_idx,
            (cause != 0) ? s : 0
            ));
    prog.drain_log(n);
    prog.clear(1'b1, 1'b1);
  endtask

  task phase_fw();
    hk_fw_table t;
    bit [15:0] mask;
    bit [31:0] pg;
    xfer_t x;
    hk_axi_txn m;
    bit ok;
    $display("HK_INFO %s: firewall denial of the debug manager at subordinate %0d", name, tgt);
    mask = 16'(((32'd1 << hk_dv_cfg::num_fmgr) - 32'd1) & ~(32'd1 << hk_dv_cfg::dbg_idx));
    t = new(hk_dv_cfg::fw_regions, hk_dv_cfg::num_fmgr, hk_dv_cfg::addr_w);
    t.default_allow = 1'b1;
    pg = 32'(page_addr(tgt, 5) >> 12);
    t.en[0] = 1'b1;
    t.base[0] = pg;
    t.limit[0] = pg;
    t.rd_mask[0] = mask;
    t.wr_mask[0] = mask;
    t.adm[0] = 6'b111111;
    prog.load_table(tgt, t, 20_000, ok);
    if (!ok) error("the firewall commit did not complete");
    for (int unsigned w = 0; w < 2; w++) begin
      x = simple(page_addr(tgt, 5, 64), w != 0);
      expect_resp(x, 2'b11, $sformatf("debug %s denied by the firewall", (w != 0) ? "write" : "read"
                  ));
      check_flog(w != 0, 2'd1, tgt, "firewall denial");
    end
    // A manager port is allowed in the same page.
    for (int unsigned w = 0; w < 2; w++) begin
      m = new_txn(0, w != 0, page_addr(tgt, 5, 128), INCR, 8'd1, 3'(max_size(0)), 16'd1);
      m.prot = 3'b010;
      env.send(m);
      env.mgr[0].wait_done(m, ok, 20_000);
      if (!ok) error("the manager port's access to the region did not complete");
      else if ((m.is_write && m.bresp != 0) ||
               (!m.is_write && m.rresp.size() > 0 && m.rresp[0] != 0))
        error($sformatf("manager 0's %s in the region was not OKAY", m.is_write ? "write" : "read"
              ));
    end
    t.reset();
    prog.load_table(tgt, t, 20_000, ok);
    n_phase++;
  endtask

  task phase_slverr();
    xfer_t x;
    $display("HK_INFO %s: SLVERR from every subordinate", name);
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      env.sub_cfg[s].slverr_pct = 100;
      for (int unsigned w = 0; w < 2; w++) begin
        x = simple(rand_addr_in_sub(s), w != 0, urange(1, 16));
        expect_resp(x, 2'b10, $sformatf(
                    "debug %s of subordinate %0d with SLVERR", (w != 0) ? "write" : "read", s));
      end
      env.sub_cfg[s].slverr_pct = 0;
    end
    n_phase++;
  endtask

  task phase_decerr();
    xfer_t x;
    bit [63:0] a;
    $display("HK_INFO %s: decode errors", name);
    a = rand_unmapped_addr();
    for (int unsigned w = 0; w < 2; w++) begin
      x = simple(a, w != 0, 3);
      expect_resp(x, 2'b11, $sformatf("debug %s of an unmapped address", (w != 0) ? "write" : "read"
                  ));
      if (w == 0) begin
        bit [31:0] d;
        bit e;
        for (int unsigned k = 0; k < (32'(x.len) + 1) * wpb; k++) begin
          rd(DBG_RBUF + 16'(4 * k), d, e);
          if (d != 0)
            error($sformatf("DBG_RBUF_%0d = 0x%08h after a decode error, expected 0", k, d));
        end
      end
      check_flog(w != 0, 2'd0, 0, "decode error");
    end
    n_phase++;
  endtask

  task phase_busy();
    xfer_t x;
    xfer_t y;
    bit [31:0] st;
    bit [31:0] d;
    bit e;
    bit ok;
    int unsigned n;
    $display("HK_INFO %s: START and writes while BUSY, subordinate %0d holding", name, tgt);
    env.sub_cfg[tgt].hold_rsp = 1'b1;
    x = simple(rand_addr_in_sub(tgt), 1'b0, 8);
    wr(DBG_STATUS, ST_W1C_ALL);
    load_xfer(x);
    start();
    // Wait until the read is at the subordinate.
    n = 0;
    while (env.sub[tgt].drv.outstanding_rd() == 0 && n < 2000) begin
      wait_cycles(1);
      n++;
    end
    if (env.sub[tgt].drv.outstanding_rd() == 0)
      error("the debug read did not reach the subordinate");
    rd(DBG_STATUS, st, e);
    if (!st[0]) error($sformatf("DBG_STATUS 0x%08h while the read is held: BUSY expected", st));
    // START again: refused, the transfer in progress unaffected.
    start();
    rd(DBG_STATUS, st, e);
    if (!st[2] || !st[0])
      error($sformatf("DBG_STATUS 0x%08h after START while BUSY: REFUSED and BUSY expected", st));
    rd(hk_reg_model::OFS_IRQ_STATUS, d, e);
    if (!d[8]) error($sformatf("IRQ_STATUS 0x%08h after a refused START: bit 8 expected", d));
    // Writes refused with PSLVERR and ignored (the model checks both, and the reads back).
    y = simple(rand_addr_in_sub(tgt), 1'b1, 2);
    env.reg_write(DBG_ADDR_LO, y.addr[31:0] ^ 32'h40);
    if (!env.apb.last_slverr) error("DBG_ADDR_LO written while BUSY without PSLVERR");
    env.reg_write(DBG_ADDR_HI, 32'h1);
    if (!env.apb.last_slverr) error("DBG_ADDR_HI written while BUSY without PSLVERR");
    env.reg_write(DBG_CFG, cfg_word(y));
    if (!env.apb.last_slverr) error("DBG_CFG written while BUSY without PSLVERR");
    env.reg_write(DBG_WBUF + 16'(4 * urange(0, 16 * wpb - 1)), $urandom);
    if (!env.apb.last_slverr) error("DBG_WBUF written while BUSY without PSLVERR");
    rd(DBG_ADDR_LO, d, e);
    rd(DBG_ADDR_HI, d, e);
    rd(DBG_CFG, d, e);
    for (int unsigned k = 0; k < 16 * wpb; k += wpb) rd(DBG_WBUF + 16'(4 * k), d, e);
    rd(DBG_RBUF, d, e);
    wait_cycles(200);
    rd(DBG_STATUS, st, e);
    if (!st[0]) error("the held read completed while its subordinate held the response");
    env.sub_cfg[tgt].hold_rsp = 1'b0;
    wait_idle_dbg(ok, st);
    if (ok && (st[5:4] != 0 || !st[1] || st[12:8] != 5'(x.len) + 5'd1 || !st[2]))
      error($sformatf(
            {
              "DBG_STATUS 0x%08h after the released read: DONE, REFUSED, RESP OKAY and",
              " RBEATS %0d expected"
            },
            st,
            32'(x.len) + 1
            ));
    read_rbuf(32'(x.len));
    n_phase++;
  endtask

  task phase_bad_prog();
    xfer_t x[$];
    xfer_t b;
    bit [31:0] st;
    bit [31:0] d;
    bit e;
    int unsigned n0;
    $display("HK_INFO %s: illegal attributes", name);
    b = simple(rand_addr_in_sub(tgt), 1'b0, 4);
    if (max_size_fab() < 7) begin
      b.size = 3'(max_size_fab() + 1);
      x.push_back(b);
    end
    b = simple(rand_addr_in_sub(tgt), 1'b1, 4);
    b.burst = 2'b11;
    x.push_back(b);
    b = simple(rand_addr_in_sub(tgt), 1'b0, 4);
    b.burst = WRAP;
    b.len = 4'd2;
    x.push_back(b);
    b = simple(rand_addr_in_sub(tgt), 1'b0, 4);
    b.burst = WRAP;
    b.size = 3'd2;
    b.addr = b.addr | 64'd2;
    x.push_back(b);
    b = simple(page_addr(tgt, 3, PAGE_BYTES - 8), 1'b1, 4);
    b.addr = page_addr(tgt, 3, PAGE_BYTES - 8);
    x.push_back(b);
    foreach (x[i]) begin
      n0 = env.dbm.mon.n_req;
      wr(DBG_STATUS, ST_W1C_ALL);
      wr(hk_reg_model::OFS_IRQ_STATUS, 32'h0000_0180);
      load_xfer(x[i]);
      start();
      wait_cycles(40);
      rd(DBG_STATUS, st, e);
      if (!st[3] || st[0] || st[1])
        error($sformatf(
              "illegal %s: DBG_STATUS 0x%08h, BAD_PROG without BUSY or DONE expected",
              xfer_str(
                  x[i]
              ),
              st
              ));
      rd(hk_reg_model::OFS_IRQ_STATUS, d, e);
      if (!d[8] || d[7])
        error($sformatf(
              "illegal %s: IRQ_STATUS 0x%08h, bit 8 without bit 7 expected", xfer_str(x[i]), d));
      if (env.dbm.mon.n_req != n0)
        error($sformatf("illegal %s: the debug manager issued a transaction", xfer_str(x[i])));
    end
    n_phase++;
  endtask

  task phase_irq();
    xfer_t x;
    bit [31:0] st;
    bit [31:0] d;
    bit e;
    $display("HK_INFO %s: interrupts", name);
    wr(hk_reg_model::OFS_IRQ_STATUS, 32'hFFFF);
    wr(hk_reg_model::OFS_IRQ_ENABLE, 32'h0000_0180);
    env.check_irq();
    if (hk_dv_cfg::irq()) error("irq high with IRQ_STATUS cleared");
    x = simple(rand_addr_in_sub(tgt), 1'b1, 2);
    expect_resp(x, 2'b00, "debug write with interrupts enabled");
    rd(hk_reg_model::OFS_IRQ_STATUS, d, e);
    if (!d[7] || d[8]) error($sformatf("IRQ_STATUS 0x%08h after a completion: bit 7 only", d));
    env.check_irq();
    if (!hk_dv_cfg::irq()) error("irq low with DBG_DONE pending and enabled");
    wr(hk_reg_model::OFS_IRQ_STATUS, 32'h0000_0080);
    env.check_irq();
    if (hk_dv_cfg::irq()) error("irq high after DBG_DONE was cleared");
    env.sub_cfg[tgt].slverr_pct = 100;
    x = simple(rand_addr_in_sub(tgt), 1'b0, 1);
    expect_resp(x, 2'b10, "debug read with SLVERR and interrupts enabled");
    env.sub_cfg[tgt].slverr_pct = 0;
    rd(hk_reg_model::OFS_IRQ_STATUS, d, e);
    if (!d[7] || !d[8])
      error($sformatf("IRQ_STATUS 0x%08h after an error completion: bits 7 and 8", d));
    wr(hk_reg_model::OFS_IRQ_STATUS, 32'h0000_0080);
    env.check_irq();
    if (!hk_dv_cfg::irq()) error("irq low with DBG_ERR pending and enabled");
    wr(hk_reg_model::OFS_IRQ_STATUS, 32'h0000_0100);
    env.check_irq();
    if (hk_dv_cfg::irq()) error("irq high after DBG_ERR was cleared");
    wr(hk_reg_model::OFS_IRQ_ENABLE, 32'h0);
    rd(DBG_STATUS, st, e);
    n_phase++;
  endtask

  virtual task body();
    bit [31:0] d;
    bit e;
    prog = new(env);
    pick_target();
    // Reset values.
    rd(DBG_ADDR_LO, d, e);
    rd(DBG_ADDR_HI, d, e);
    rd(DBG_CFG, d, e);
    if (d != 32'h100) error($sformatf("DBG_CFG resets to 0x%08h, expected 0x100 (BURST INCR)", d));
    rd(DBG_STATUS, d, e);
    rd(DBG_CMD, d, e);
    rd(DBG_WBUF, d, e);
    rd(DBG_RBUF, d, e);
    // DBG_TIMEOUT (registers chapter, "Debug manager registers": LIMIT, reset 0), then the
    // first offset past the control registers, which has no register.
    rd(16'h3414, d, e);
    if (e || d != 0)
      error($sformatf("DBG_TIMEOUT reads 0x%08h PSLVERR %0d at reset, expected 0 without", d, e));
    rd(16'h3418, d, e);
    if (!e) error("offset 0x3418 of the debug manager's range answered without PSLVERR");
    rd(16'h3800 + 16'(64 * wpb), d, e);
    if (!e) error("the word after DBG_WBUF answered without PSLVERR");
    if (hk_dv_cfg::has_fw) phase_fw();
    else error("the design has no firewall: the denial phase cannot run");
    phase_slverr();
    phase_decerr();
    phase_busy();
    phase_bad_prog();
    phase_irq();
    min_rd = 1;
    min_wr = 1;
  endtask

  virtual function void report();
    $display("HK_INFO %s: %0d phases, %0d debug transfers", name, n_phase, n_xfer);
    if (n_phase != 6) error($sformatf("%0d of 6 phases ran", n_phase));
  endfunction
endclass
