// Hickory-AXI test snap_hung: the outstanding-transaction snapshot with a subordinate that stops
// answering (the snapshot's unit page, "Purpose", "Captured state", "Reading the copy"). Before
// any capture every register of the copy reads 0 and SNAP_STATUS.VALID is 0. Then, per target
// subordinate (one at the fabric width, one with a converter):
// - the subordinate holds every response (hk_axi_sub_cfg::hold_rsp) while every manager port
//   sends up to its outstanding limits of reads and writes to it, with manager IDs reused, and
//   the debug manager starts a read or a write to it;
// - once every request has reached the subordinate (static traffic) a capture: every fabric
//   manager's read and write entries as a set of {MID, DEST, COUNT} (the entry index is the
//   implementation's), SNAP_OUT and the ages against the reference model's outstanding list,
//   WR_HELD 0, RD_BEATS within the reads' beats;
// - the copy read again later is unchanged (reads do not disturb it);
// - a second capture some hundred cycles later: the same entries, and every age of a direction
//   with transactions in flight grown by exactly the SNAP_TIME difference;
// - released, the transactions (the debug manager's too) complete, and a capture shows every
//   field 0.
class hk_test_snap_hung extends hk_test_snap_base;
  int unsigned n_static;

  function new();
    super.new("snap_hung");
    max_cycles = 2_000_000;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  function void targets(ref int unsigned q[$]);
    int a;
    int b;
    a = -1;
    b = -1;
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      bit direct;
      direct = !hk_dv_cfg::sub_port_async[s] && hk_dv_cfg::sub_port_data_w[s] == hk_dv_cfg::data_w;
      if (direct && a < 0) a = s;
      if (!direct && b < 0) b = s;
    end
    if (a >= 0) q.push_back(a);
    if (b >= 0) q.push_back(b);
  endfunction

  // Field by field equality of two reads of one copy.
  function string diff(hk_snap_copy a, hk_snap_copy b);
    string s;
    s = "";
    if (a.time_v != b.time_v) s = {s, " SNAP_TIME"};
    for (int unsigned m = 0; m < a.n_fmgr; m++) begin
      if (a.out_rd[m] != b.out_rd[m] || a.out_wr[m] != b.out_wr[m])
        s = {s, $sformatf(" OUT_%0d", m)};
      if (a.rd_beats[m] != b.rd_beats[m] || a.wr_held[m] != b.wr_held[m])
        s = {s, $sformatf(" ROB_%0d", m)};
      if (a.age_rd[m] != b.age_rd[m] || a.age_wr[m] != b.age_wr[m])
        s = {s, $sformatf(" AGE_%0d", m)};
      for (int unsigned e = 0; e < a.n_entries; e++) begin
        if (a.rd_e[m][e] != b.rd_e[m][e]) s = {s, $sformatf(" RD_ENTRY_%0d_%0d", m, e)};
        if (a.wr_e[m][e] != b.wr_e[m][e]) s = {s, $sformatf(" WR_ENTRY_%0d_%0d", m, e)};
      end
    end
    return s;
  endfunction

  task hang(int unsigned s);
    int unsigned n_rd;
    int unsigned n_wr;
    int unsigned n_ids;
    int unsigned n;
    hk_snap_copy c1;
    hk_snap_copy c1b;
    hk_snap_copy c2;
    hk_snap_copy c3;
    xfer_t x;
    bit ok;
    bit [31:0] st;
    string d;
    $display("HK_INFO %s: subordinate %0d holds its responses", name, s);
    env.sub_cfg[s].hold_rsp = 1'b1;
    n_ids = 1 << hk_dv_cfg::rid_w;
    if (n_ids > (1 << hk_dv_cfg::mgr_id_w)) n_ids = 1 << hk_dv_cfg::mgr_id_w;
    n_rd = 0;
    n_wr = 0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      int unsigned nr;
      int unsigned nw;
      nr = urange(1, hk_dv_cfg::max_out_rd);
      nw = urange(1, hk_dv_cfg::max_out_wr);
      for (int unsigned i = 0; i < nr; i++)
      env.send(incr_txn(m, 1'b0, rand_addr_in_sub(s) & ~64'hFFF, urange(1, 8), 16'($urandom % n_ids)
               ));
      for (int unsigned i = 0; i < nw; i++)
      env.send(incr_txn(m, 1'b1, rand_addr_in_sub(s) & ~64'hFFF, urange(1, 8), 16'($urandom % n_ids)
               ));
      n_rd += nr;
      n_wr += nw;
    end
    // The debug manager's transfer to the same subordinate.
    x = legal_xfer(rand_addr_in_sub(s), INCR, 3'(max_size_fab()), urange(1, 16), chance(50));
    wr(DBG_STATUS, ST_W1C_ALL);
    load_xfer(x);
    start();
    if (x.write) n_wr++;
    else n_rd++;
    // Static: every request at the subordinate.
    n = 0;
    while ((env.sub[s].drv.outstanding_rd() != n_rd || env.sub[s].drv.outstanding_wr() != n_wr) &&
           n < 20_000) begin
      wait_cycles(1);
      n++;
    end
    if (n >= 20_000)
      error($sformatf(
            "subordinate %0d holds %0d reads and %0d writes, %0d and %0d were sent",
            s,
            env.sub[s].drv.outstanding_rd(),
            env.sub[s].drv.outstanding_wr(),
            n_rd,
            n_wr
            ));
    wait_cycles(50);
    take(c1, "first capture");
    compare_static(c1, $sformatf("subordinate %0d held, first capture", s));
    for (int unsigned m = 0; m < c1.n_fmgr; m++) begin
      string rq[$];
      string wq[$];
      c1.entry_set(m, 1'b0, rq);
      c1.entry_set(m, 1'b1, wq);
      $display("HK_INFO %s: manager %0d: read entries %s age %0d, write entries %s age %0d", name,
               m, set_str(rq), c1.age_rd[m], set_str(wq), c1.age_wr[m]);
    end
    for (int unsigned m = 0; m < c1.n_fmgr; m++)
      if (c1.wr_held[m] != 0)
        error($sformatf("manager %0d: WR_HELD %0d with no B response returned", m, c1.wr_held[m]));
    wait_cycles(urange(20, 200));
    c1b = new();
    c1b.read(env);
    d = diff(c1, c1b);
    if (d != "") error($sformatf("the copy changed without a capture:%s", d));
    wait_cycles(urange(100, 600));
    take(c2, "second capture");
    compare_static(c2, $sformatf("subordinate %0d held, second capture", s));
    if (c2.time_v <= c1.time_v) error($sformatf("SNAP_TIME %0d after %0d", c2.time_v, c1.time_v));
    for (int unsigned m = 0; m < c1.n_fmgr; m++) begin
      if (model_count(m, 1'b0) != 0 && c2.age_rd[m] - c1.age_rd[m] != c2.time_v - c1.time_v)
        error($sformatf(
              "manager %0d: the read age grew by %0d between captures %0d cycles apart",
              m,
              c2.age_rd[m] - c1.age_rd[m],
              c2.time_v - c1.time_v
              ));
      if (model_count(m, 1'b1) != 0 && c2.age_wr[m] - c1.age_wr[m] != c2.time_v - c1.time_v)
        error($sformatf(
              "manager %0d: the write age grew by %0d between captures %0d cycles apart",
              m,
              c2.age_wr[m] - c1.age_wr[m],
              c2.time_v - c1.time_v
              ));
      n_static++;
    end
    // Release.
    env.sub_cfg[s].hold_rsp = 1'b0;
    wait_idle_dbg(ok, st);
    env.wait_idle(drain_cycles);
    take(c3, "capture after the release");
    d = c3.nonzero();
    if (d != "") error($sformatf("after the release everything has completed, but:%s", d));
    compare_static(c3, $sformatf("subordinate %0d released", s));
    if (c3.time_v <= c2.time_v) error($sformatf("SNAP_TIME %0d after %0d", c3.time_v, c2.time_v));
  endtask

  virtual task body();
    hk_snap_copy c0;
    int unsigned q[$];
    string d;
    // Reset values: nothing captured yet.
    c0 = new();
    c0.read(env);
    d = c0.nonzero();
    if (c0.status_valid || c0.time_v != 0 || d != "" || c0.n_slverr != 0)
      error($sformatf(
            "before any capture: VALID %0d SNAP_TIME %0d%s%s",
            c0.status_valid,
            c0.time_v,
            d,
            c0.bad_bits
            ));
    targets(q);
    if (big && q.size() > 1) q = q[0:0];
    foreach (q[i]) hang(q[i]);
    min_rd = 1;
    min_wr = 1;
  endtask

  virtual function void report();
    $display("HK_INFO %s: %0d captures, %0d comparisons, %0d age pairs", name, n_cap, n_cmp,
             n_static);
    if (n_cap == 0) error("no capture was taken");
  endfunction
endclass
