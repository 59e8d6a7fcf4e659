// Hickory-AXI test snap_live: captures of the outstanding-transaction snapshot under random
// traffic (the snapshot's unit page, "Captured state", "Reading the copy"; registers chapter,
// "Snapshot registers"). Every manager port sends random reads and writes (decode errors
// among them) with random back-pressure and latency at the subordinates and the managers'
// readies high (so that a response leaves the node within a bounded time), the debug manager
// runs transfers now and then, and captures come at random times. Each copy passes the checks
// of hk_test_snap_base::take (no PSLVERR, fields within their widths, VALID, SCAN = 0 by the
// read the unit page names, SNAP_TIME inside the capture's access; the entries are read live, so
// their counts need not add up to the captured totals under traffic) and, once the responses
// after its capture cycle C are known, hk_test_snap_base::compare_live: per fabric manager and
// direction the total between the transactions surely in flight at the remapper in C and those
// possibly in flight (surely: it had reached its subordinate by C and was answered at the port
// more than a few cycles after C), the age at least C minus the subordinate arrival of the
// oldest surely-in-flight transaction (in flight until the age scan has passed every tag) and
// at most the oldest possibly-in-flight transaction's, RD_BEATS at most the possibly-in-flight
// reads' beats
// (no lower bound: only the reads that the remapper buffers take reorder space). SNAP_TIME grows
// from capture to capture. At the end, with the traffic drained, a capture reads 0 everywhere, and
// offsets of the range without a register (holes of the global words, of each manager's block
// beyond its entries, the blocks of managers that do not exist, the last word of the range) answer
// PSLVERR while the registers do not.
class hk_test_snap_live extends hk_test_snap_base;
  int unsigned n_caps;
  hk_snap_copy caps[$];

  function new();
    super.new("snap_live");
    max_cycles = 3_000_000;
    n_caps = big ? 6 : 20;
    bg_depth = 3;
    bg_gap = 4;
    bg_decerr_pct = 5;
  endfunction

  virtual function void configure();
    env.profile_random(50);
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      env.mgr_cfg[m].bready_pct = 100;
      env.mgr_cfg[m].rready_pct = 100;
    end
    env.sub_errors(5, 0);
  endfunction

  task holes();
    bit [15:0] a[$];
    bit [31:0] d;
    bit e;
    int unsigned ne;
    ne = 1 << hk_dv_cfg::rid_w;
    a.push_back(16'h400C);
    a.push_back(16'h4010);
    a.push_back(16'h40FC);
    a.push_back(hk_snap_copy::mgr_addr(0, 16'h10));
    a.push_back(hk_snap_copy::mgr_addr(0, 16'h3C));
    if (ne < 16) begin
      a.push_back(hk_snap_copy::mgr_addr(0, 16'h40 + 16'(4 * ne)));
      a.push_back(hk_snap_copy::mgr_addr(hk_dv_cfg::dbg_idx, 16'h80 + 16'(4 * ne)));
    end
    a.push_back(hk_snap_copy::mgr_addr(hk_dv_cfg::dbg_idx, 16'hC0));
    a.push_back(hk_snap_copy::mgr_addr(hk_dv_cfg::dbg_idx, 16'hFC));
    a.push_back(hk_snap_copy::mgr_addr(hk_dv_cfg::num_fmgr, 16'h00));
    a.push_back(hk_snap_copy::mgr_addr(hk_dv_cfg::num_fmgr, 16'h40));
    a.push_back(16'h7FFC);
    for (int unsigned i = 0; i < 6; i++) begin
      bit [15:0] r;
      r = 16'h4000 + 16'(4 * urange(0, 32'h0FFF));
      if (r >= 16'h4100 && r < hk_snap_copy::mgr_addr(hk_dv_cfg::num_fmgr, 0)) begin
        bit [7:0] o;
        o = r[7:0];
        if (o < 8'h10 || (o >= 8'h40 && o < 8'h40 + 8'(4 * ne)) ||
            (o >= 8'h80 && o < 8'h80 + 8'(4 * ne)))
          continue;
      end else if (r < 16'h400C) continue;
      a.push_back(r);
    end
    foreach (a[i]) begin
      env.apb.read(a[i], d, e);
      if (!e) error($sformatf("snapshot offset 0x%04h without a register: no PSLVERR", a[i]));
      env.apb.write(a[i], $urandom, 4'hF);
      if (!env.apb.last_slverr)
        error($sformatf("snapshot offset 0x%04h without a register: a write without PSLVERR", a[i]
              ));
    end
    // Registers answer without PSLVERR; SNAP_CMD reads 0.
    env.apb.read(16'h4000, d, e);
    if (e || d != 0) error($sformatf("SNAP_CMD read 0x%08h pslverr %0d, expected 0 without", d, e));
    env.apb.read(hk_snap_copy::mgr_addr(hk_dv_cfg::dbg_idx, 16'h0C), d, e);
    if (e) error("SNAP_AGE_WR of the debug manager answered PSLVERR");
  endtask

  task dbg_now();
    xfer_t x;
    if (env.model.dbg.busy) return;
    x = legal_xfer(
        rand_addr_in_sub(
            $urandom % hk_dv_cfg::num_sub
        ),
        2'(urange(
            0, 2
        )),
        3'(urange(
            0, max_size_fab()
        )),
        urange(
            1, 16
        ),
        chance(
            50)
    );
    if (x.burst == 2'b10 && x.len == 0) x.len = 1;
    wr(DBG_STATUS, ST_W1C_ALL);
    load_xfer(x);
    start();
  endtask

  virtual task body();
    hk_snap_copy c;
    bit ok;
    bit [31:0] st;
    string d;
    bg_start();
    wait_cycles(300);
    for (int unsigned i = 0; i < n_caps; i++) begin
      if (chance(50)) begin
        // Wait for the previous debug transfer, then start another one.
        if (env.model.dbg.busy) wait_idle_dbg(ok, st);
        dbg_now();
      end
      wait_cycles(urange(0, 300));
      take(c, $sformatf("capture %0d", i), 1'b1);
      if (caps.size() > 0 && c.time_v <= caps[$].time_v)
        error($sformatf("capture %0d: SNAP_TIME %0d after %0d", i, c.time_v, caps[$].time_v));
      caps.push_back(c);
    end
    bg_stop();
    if (env.model.dbg.busy) wait_idle_dbg(ok, st);
    env.wait_idle(drain_cycles);
    foreach (caps[i]) compare_live(caps[i], $sformatf("capture %0d", i));
    take(c, "capture after the drain");
    d = c.nonzero();
    if (d != "") error($sformatf("with the traffic drained:%s", d));
    holes();
    min_rd = 20;
    min_wr = 20;
  endtask

  virtual function void report();
    $display("%s", $sformatf(
                       {"HK_INFO %s: %0d captures, %0d comparisons, %0d background transactions,",
                        " %0d debug transfers"}, name, n_cap, n_cmp, n_bg, env.model.dbg.n_start));
  endfunction
endclass
