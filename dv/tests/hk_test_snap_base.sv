// Hickory-AXI snapshot test base: captures of the outstanding-transaction snapshot (its unit
// page, "Captured state", "Reading the copy"; registers chapter, "Snapshot registers") and their
// comparison with the testbench's own view of the transactions in flight:
// - the reference model's outstanding list (hk_ref_model::outstanding, every request seen at a
//   manager port or the debug manager's wires and not yet answered there), grouped per fabric
//   manager, direction, manager ID and destination (the remapper's entries: a subordinate or
//   the decode-error responder): exact while the traffic is static;
// - the manager-side log of request and response cycles (hk_snap_log): bounds under traffic.
// The capture cycle C is SNAP_TIME on the testbench's cycle count: the time base counts fabric
// cycles since reset, so C = SNAP_TIME + (cycle - time base) as sampled at one edge; C must lie
// inside the capture's APB access. Checks of every copy: no PSLVERR on its registers, no bits
// set outside the fields (an invalid entry reads 0), VALID, SCAN = 0 by the read the unit page
// names (the first SNAP_STATUS read after the capture in bringup-min, the second at the latest
// in smartnic-main), MID and DEST within their widths and ranges; with static traffic (the
// entries, which are read live, then show the capture's state) the totals equal to the sum of
// the valid entries' counts.
virtual class hk_test_snap_base extends hk_test_dbg_base;
  // Cycles from a port's address handshake to the remapper's acceptance (lat_in) and from the
  // remapper's completion to the port's response (lat_out), at most, with the manager's
  // readies high: a port at the fabric width on the fabric clock (the port's register slices
  // and the node's input stage, and the debug manager's own node) and a port with a converter.
  localparam int unsigned LAT_DIRECT = 8;
  localparam int unsigned LAT_CONV = 48;
  // The age is exact (C minus the oldest counted acceptance): no observation lag. A
  // transaction in flight in C is left out when it completes before the scan reaches its tag,
  // in C + 1 .. C + NMAX - 1 (the unit page, "Capture").
  localparam int unsigned AGE_LAG = 0;

  hk_snap_log log;
  longint signed t_off;  // cycle - time base
  bit t_off_known;
  int unsigned n_cap;
  int unsigned n_cmp;

  function new(string test_name);
    super.new(test_name);
  endfunction

  virtual function void connect();
    log = new();
    env.taps.push_back(log);
  endfunction

  function int unsigned lat_of(int unsigned m);
    if (m >= hk_dv_cfg::num_mgr) return LAT_DIRECT;
    if (hk_dv_cfg::mgr_port_async[m] || hk_dv_cfg::mgr_port_data_w[m] != hk_dv_cfg::data_w)
      return LAT_CONV;
    return LAT_DIRECT;
  endfunction

  // The testbench cycle of time-base value 0, from one edge of aclk.
  task measure_offset();
    @(hk_dv_cfg::obs_vif.mon_cb);
    t_off = longint'(hk_dv_cfg::cycle()) - longint'(hk_dv_cfg::obs_vif.mon_cb.time_base);
    t_off_known = 1'b1;
  endtask

  function longint unsigned cycle_of(hk_snap_copy c);
    return longint'(c.time_v) + t_off;
  endfunction

  // NMAX: the largest MAX_OUT of the fabric managers (the age scan's length).
  static function int unsigned nmax();
    return (hk_dv_cfg::max_out_rd > hk_dv_cfg::max_out_wr) ? hk_dv_cfg::max_out_rd :
        hk_dv_cfg::max_out_wr;
  endfunction

  // A capture and the read of its copy; the checks every copy passes (live: under traffic, the
  // live entries need not agree with the captured totals).
  task take(output hk_snap_copy c, input string what, input bit live = 1'b0);
    if (!t_off_known) measure_offset();
    c = new();
    c.capture(env);
    // The requests that have reached their subordinate by now (the capture cycle is earlier).
    if (log != null) log.note_sub(env.model);
    c.read(env);
    n_cap++;
    if (c.cap_err) error($sformatf("%s: the SNAP_CMD write answered PSLVERR", what));
    if (c.n_slverr != 0 || c.bad_bits != "") error($sformatf("%s:%s", what, c.bad_bits));
    if (!c.status_valid) error($sformatf("%s: SNAP_STATUS.VALID is 0 after a capture", what));
    if (c.n_polls > ((hk_dv_cfg::num_mgr > 2) ? 2 : 1))
      error($sformatf(
            "%s: SNAP_STATUS.SCAN read 1 until SNAP_STATUS read %0d after the capture",
            what,
            c.n_polls
            ));
    if (cycle_of(c) < c.cap_c0 || cycle_of(c) > c.cap_c1)
      error($sformatf(
            "%s: SNAP_TIME %0d is cycle %0d, outside the capture's access (%0d..%0d)",
            what,
            c.time_v,
            cycle_of(
                c
            ),
            c.cap_c0,
            c.cap_c1
            ));
    for (int unsigned m = 0; m < c.n_fmgr; m++) begin
      int unsigned sum[2];
      sum[0] = 0;
      sum[1] = 0;
      for (int unsigned e = 0; e < c.n_entries; e++) begin
        for (int unsigned d = 0; d < 2; d++) begin
          hk_snap_copy::entry_t x;
          x = (d != 0) ? c.wr_e[m][e] : c.rd_e[m][e];
          if (!x.valid) continue;
          sum[d] += 32'(x.count);
          if (!x.dest_err && 32'(x.dest) >= hk_dv_cfg::num_sub)
            error($sformatf(
                  "%s: manager %0d %s entry %0d names subordinate %0d",
                  what,
                  m,
                  (d != 0) ? "write" : "read",
                  e,
                  x.dest
                  ));
        end
      end
      if (!live && (sum[0] != 32'(c.out_rd[m]) || sum[1] != 32'(c.out_wr[m])))
        error($sformatf(
              {
                "%s: manager %0d: SNAP_OUT RD %0d WR %0d, the valid entries' counts add",
                " up to %0d and %0d"
              },
              what,
              m,
              c.out_rd[m],
              c.out_wr[m],
              sum[0],
              sum[1]
              ));
    end
  endtask

  // The model's outstanding transactions of manager m and direction, as entry strings (as
  // hk_snap_copy::entry_set), the oldest request cycle, and the read beats (upper bound).
  function void model_set(int unsigned m, bit is_write, ref string q[$],
                          output longint unsigned oldest, output int unsigned beats);
    hk_model_txn o[$];
    int unsigned cnt[string];
    string k;
    q.delete();
    oldest = 0;
    beats  = 0;
    env.model.outstanding(o);
    foreach (o[i]) begin
      if (o[i].mgr != m || o[i].is_write != is_write) continue;
      k = (o[i].to_err && !o[i].fw_denied) ? $sformatf("mid %0d dest ERR", o[i].id) :
          $sformatf("mid %0d dest %0d", o[i].id, o[i].sub);
      cnt[k] = cnt.exists(k) ? cnt[k] + 1 : 1;
      if (oldest == 0 || o[i].mreq.t_req < oldest) oldest = o[i].mreq.t_req;
      beats += int'(o[i].mreq.len) + 1;
    end
    foreach (cnt[s]) q.push_back($sformatf("%s count %0d", s, cnt[s]));
    q.sort();
  endfunction

  static function string set_str(string q[$]);
    string s;
    s = "{";
    foreach (q[i]) s = {s, (i == 0) ? "" : ", ", q[i]};
    return {s, "}"};
  endfunction

  // Static traffic: every entry, total and age of the copy against the model's outstanding
  // list (exact sets and totals; the age from the oldest request's port cycle).
  function void compare_static(hk_snap_copy c, string what);
    string got[$];
    string exp[$];
    longint unsigned oldest;
    longint unsigned cc;
    longint unsigned age;
    int unsigned beats;
    int unsigned tot;
    bit same;
    cc = cycle_of(c);
    for (int unsigned m = 0; m < c.n_fmgr; m++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        c.entry_set(m, d != 0, got);
        model_set(m, d != 0, exp, oldest, beats);
        n_cmp++;
        same = got.size() == exp.size();
        if (same) foreach (got[i]) if (got[i] != exp[i]) same = 1'b0;
        if (!same)
          error($sformatf(
                "%s: manager %0d %s entries %s, the model's outstanding list gives %s",
                what,
                m,
                (d != 0) ? "write" : "read",
                set_str(
                    got
                ),
                set_str(
                    exp
                )
                ));
        tot = model_count(m, d != 0);
        if (((d != 0) ? c.out_wr[m] : c.out_rd[m]) != 8'(tot))
          error($sformatf(
                "%s: manager %0d SNAP_OUT.%s = %0d, the model has %0d in flight",
                what,
                m,
                (d != 0) ? "WR" : "RD",
                (d != 0) ? c.out_wr[m] : c.out_rd[m],
                tot
                ));
        age = 64'((d != 0) ? c.age_wr[m] : c.age_rd[m]);
        if (tot == 0) begin
          if (age != 0)
            error($sformatf(
                  "%s: manager %0d %s age %0d with nothing in flight",
                  what,
                  m,
                  (d != 0) ? "write" : "read",
                  age
                  ));
        end else if (age > cc - oldest + 1 || age + longint'(lat_of(m)) + 1 < cc - oldest) begin
          error($sformatf(
                {
                  "%s: manager %0d %s age %0d in cycle %0d; the oldest request came at",
                  " the port in cycle %0d (age %0d, accepted at most %0d cycles later)"
                },
                what,
                m,
                (d != 0) ? "write" : "read",
                age,
                cc,
                oldest,
                cc - oldest,
                lat_of(
                    m
                )
                ));
        end
        if (d == 0) begin
          if (tot == 0 && c.rd_beats[m] != 0)
            error($sformatf(
                  "%s: manager %0d RD_BEATS %0d with no read in flight", what, m, c.rd_beats[m]));
          if (32'(c.rd_beats[m]) > beats * (1 + hk_dv_cfg::mgr_bytes(m) / (hk_dv_cfg::data_w / 8)))
            error($sformatf(
                  "%s: manager %0d RD_BEATS %0d above the %0d beats of its reads",
                  what,
                  m,
                  c.rd_beats[m],
                  beats
                  ));
        end
      end
    end
  endfunction

  function int unsigned model_count(int unsigned m, bit is_write);
    hk_model_txn o [$];
    int unsigned n;
    n = 0;
    env.model.outstanding(o);
    foreach (o[i]) if (o[i].mgr == m && o[i].is_write == is_write) n++;
    return n;
  endfunction

  // Under traffic: totals, ages and read beats of the copy within the log's bounds (evaluated
  // once the responses after C are known).
  function void compare_live(hk_snap_copy c, string what);
    longint unsigned cc;
    int unsigned n_lo;
    int unsigned n_hi;
    longint unsigned a_lo;
    longint unsigned a_hi;
    int unsigned b_lo;
    int unsigned b_hi;
    int unsigned tot;
    longint unsigned age;
    cc = cycle_of(c);
    for (int unsigned m = 0; m < c.n_fmgr; m++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        log.bounds(m, d != 0, cc, lat_of(m), lat_of(m), AGE_LAG, nmax(), n_lo, n_hi, a_lo, a_hi,
                   b_lo, b_hi);
        tot = 32'((d != 0) ? c.out_wr[m] : c.out_rd[m]);
        age = 64'((d != 0) ? c.age_wr[m] : c.age_rd[m]);
        n_cmp++;
        if (tot < n_lo || tot > n_hi)
          error($sformatf(
                {
                  "%s: manager %0d SNAP_OUT.%s = %0d in cycle %0d; the manager side had",
                  " %0d to %0d in flight"
                },
                what,
                m,
                (d != 0) ? "WR" : "RD",
                tot,
                cc,
                n_lo,
                n_hi
                ));
        if (age < a_lo || age > a_hi)
          error($sformatf(
                {
                  "%s: manager %0d %s age %0d in cycle %0d; the manager side bounds it",
                  " to %0d..%0d"
                },
                what,
                m,
                (d != 0) ? "write" : "read",
                age,
                cc,
                a_lo,
                a_hi
                ));
        if (d == 0 && (32'(c.rd_beats[m]) < b_lo || 32'(c.rd_beats[m]) > b_hi))
          error($sformatf(
                "%s: manager %0d RD_BEATS %0d in cycle %0d, bounds %0d..%0d",
                what,
                m,
                c.rd_beats[m],
                cc,
                b_lo,
                b_hi
                ));
      end
    end
  endfunction
endclass
