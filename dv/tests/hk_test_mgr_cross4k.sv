// Hickory-AXI test mgr_cross4k / fw_cross4k: an INCR burst that crosses a 4 KB boundary (illegal
// AXI) at a manager port (manager port page, "Manager protocol faults"; firewall and fault log
// page, "Regions"). Manager 0 sends such a read and such a write (an atomic cannot cross: its
// data is at most 32 bytes aligned to its size) to subordinate 0's range while manager 1 streams legal
// traffic to the same subordinate; manager 0's port checker is told that its manager breaks
// the 4 KB rule on purpose (hk_chk_waive_pkg). Expected, from the page: the manager node
// answers each crossing request through its error responder, never forwards it: the read gets
// AxLEN + 1 R beats with DECERR, the write's W beats are drained and its B is DECERR; each is
// recorded with CAUSE 3, PROTO 1, AxLOCK and AWATOP; the other manager's traffic completes.
// fw_cross4k: the same with a firewall region over both pages that denies manager 0: the
// manager port rejects the burst first, so the record is still CAUSE 3 PROTO 1 (no firewall
// record); and the debug manager, the one fabric manager without a manager port, refuses a
// crossing INCR at START (BAD_PROG) and issues nothing. So a crossing burst cannot reach a
// firewall at the top level once the manager ports reject it: the firewall's own PROTO 3 rule
// is not reachable here (it needs a firewall unit testbench; not written).
// The reference model predicts every response and record; the directed checks above are the
// test's own.
class hk_test_mgr_cross4k extends hk_test_fw_base;
  localparam bit [15:0] DBG_ADDR_LO = 16'h3400;
  localparam bit [15:0] DBG_ADDR_HI = 16'h3404;
  localparam bit [15:0] DBG_CFG = 16'h3408;
  localparam bit [15:0] DBG_CMD = 16'h340C;
  localparam bit [15:0] DBG_STATUS = 16'h3410;

  bit fw_side;

  function new(string test_name);
    super.new(test_name);
    fw_side = test_name == "fw_cross4k";
  endfunction

  // A transaction the environment's legality check would refuse: sent to the agent directly,
  // counted as sent.
  function void send_raw(hk_axi_txn t);
    env.n_sent[t.port]++;
    env.mgr[t.port].push(t);
  endfunction

  task wait_txn(hk_axi_txn t, string what);
    bit ok;
    env.mgr[t.port].wait_done(t, ok, drain_cycles);
    if (!ok)
      error($sformatf("%s: no response within %0d cycles: %s", what, drain_cycles, t.sprint()));
  endtask

  function void expect_decerr(hk_axi_txn t, string what);
    if (!t.done) return;
    if (t.is_write && t.bresp != hk_axi_txn::RESP_DECERR)
      error($sformatf("%s: BRESP %0d, expected DECERR: %s", what, t.bresp, t.sprint()));
    if (!t.is_write || t.atomic_rdata()) begin
      int unsigned n;
      n = t.is_write ? t.atomic_r_beats() : t.num_beats();
      if (t.rresp.size() != n)
        error($sformatf("%s: %0d R beats, expected %0d", what, t.rresp.size(), n));
      foreach (t.rresp[i])
      if (t.rresp[i] != hk_axi_txn::RESP_DECERR)
        error($sformatf("%s: R beat %0d RRESP %0d, expected DECERR", what, i, t.rresp[i]));
    end
  endfunction

  virtual task body();
    hk_axi_txn rd;
    hk_axi_txn wr;
    hk_axi_txn bg[$];
    bit [63:0] a;
    int unsigned nb;
    bit [31:0] d;
    bit e;
    int unsigned n_cross;
    hk_chk_waive_pkg::mgr_proto_waive[0] = 1'b1;
    nb = hk_dv_cfg::mgr_bytes(0);
    // Three beats before the end of page 2: an INCR8 of the full width crosses into page 3
    // (the fabric width is the manager's in bringup-min, so the debug manager's burst of the
    // same address crosses too).
    a = page_addr(0, 2, PAGE_BYTES - 3 * nb);
    if (fw_side) begin
      hk_fw_table t;
      t = empty_table(1'b1);
      set_region(t, 0, page_of(page_addr(0, 2)), page_of(page_addr(0, 3)), all_mgrs() & ~16'd1,
                 all_mgrs() & ~16'd1, ADM_ALL);
      load_table(0, t);
    end
    for (int unsigned i = 0; i < 24; i++) begin
      hk_axi_txn t;
      t = txn(1, (i % 2) != 0, page_addr(0, i % 2, 64 * i), 3'b000, 8'd3, -1, 16'(i % 4));
      env.send(t);
      bg.push_back(t);
    end
    rd = txn(0, 1'b0, a, 3'b000, 8'd7, -1, 16'd1);
    wr = txn(0, 1'b1, a, 3'b000, 8'd7, -1, 16'd2);
    n_cross = 2;
    if (!hk_fw_table::crosses_4k(rd.addr, rd.len, rd.size, rd.burst))
      error("the test's bursts do not cross 4 KB");
    // One after the other: the read's and the write's decode-error events of one cycle would
    // coincide at the fault log, which logs one of them and counts the other lost (firewall and
    // fault log page, "Logging rules").
    send_raw(rd);
    wait_txn(rd, "crossing read");
    send_raw(wr);
    wait_txn(wr, "crossing write");
    expect_decerr(rd, "crossing read");
    expect_decerr(wr, "crossing write");
    foreach (bg[i]) wait_txn(bg[i], "manager 1's traffic");
    // Later legal traffic of manager 0 still flows.
    begin
      hk_axi_txn t;
      t = txn(0, 1'b0, page_addr(0, 1), 3'b000, 8'd7, -1, 16'd1);
      send_wait(t, e);
      if (e) error("a legal read of manager 0 after the crossings got DECERR");
    end
    // The records (the scoreboard checks every word against the model; the test checks the
    // cause and the protocol-fault code of each).
    for (int unsigned i = 0; i < n_cross; i++) begin
      bit [31:0] info;
      bit [31:0] attr;
      prog.rd(hk_flog_model::OFS_HEAD, info, e);
      if (!info[0]) begin
        error($sformatf("fault log: %0d records, expected %0d crossings", i, n_cross));
        break;
      end
      prog.rd(hk_flog_model::OFS_HEAD + 16'd12, attr, e);
      if (info[3:2] != hk_fw_table::CAUSE_PROTO || attr[30:28] != hk_fw_table::PROTO_MGR_4K)
        error($sformatf(
              "record %0d: CAUSE %0d PROTO %0d (INFO 0x%08h ATTR 0x%08h), expected 3 and 1",
              i,
              info[3:2],
              attr[30:28],
              info,
              attr
              ));
      prog.wr(hk_flog_model::OFS_POP, 32'h1);
    end
    if (fw_side) begin
      // The debug manager: a crossing INCR is refused at START (BAD_PROG), nothing issued.
      prog.wr(DBG_ADDR_LO, a[31:0]);
      prog.wr(DBG_ADDR_HI, a[63:32]);
      d = '0;
      d[3:0] = 4'd7;  // LEN: 8 beats
      d[6:4] = 3'(max_size_fab());  // SIZE
      d[9:8] = 2'b01;  // INCR
      d[27:24] = 4'b0011;  // CACHE
      prog.wr(DBG_CFG, d);
      prog.wr(DBG_CMD, 32'h1);
      prog.rd(DBG_STATUS, d, e);
      if (!d[3] || d[0])
        error($sformatf(
              "debug manager: DBG_STATUS 0x%08h after a crossing START, %s",
              d,
              "expected BAD_PROG and not BUSY"
              ));
    end
    min_rd = 1;
    min_wr = 1;
  endtask

  function int unsigned max_size_fab();
    return $clog2(hk_dv_cfg::data_w / 8);
  endfunction
endclass
