// Hickory-AXI test base for the subordinate node's directed exclusive and atomic tests: where
// they run (a subordinate with the crossbar's exclusive monitor or atomic engine), subordinate
// latency profiles that keep a transaction in flight long enough to race it, exclusive tries
// that return their outcome, and where a request reached the subordinate (the scoreboard's
// converter pieces on a path with a width converter). Stimulus and observation only: the
// reference model and the scoreboard predict and check every response, and a test's own checks
// compare only with values that the test itself wrote.
virtual class hk_test_exlive_base extends hk_test_exatom_base;
  // A handshake at a subordinate port: its cycle, ID and (AW, AR) address.
  typedef struct {
    longint unsigned c;
    bit [15:0] id;
    bit [63:0] addr;
  } sub_ev_t;

  // Handshakes at the port of watch_sub_port, recorded while sub_watch_on: AW, B, AR, and R
  // beats with RLAST.
  bit sub_watch_on;
  sub_ev_t sub_aw[$];
  sub_ev_t sub_b[$];
  sub_ev_t sub_ar[$];
  sub_ev_t sub_rl[$];

  function new(string test_name);
    super.new(test_name);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Targets
  // ------------------------------------------------------------------------------------------
  // The subordinate has the crossbar's exclusive monitor in its node.
  function bit has_monitor(int unsigned s);
    return hk_dv_cfg::fabric_exatom && !hk_dv_cfg::sub_native_excl[s] &&
        !hk_dv_cfg::sub_excl_none[s];
  endfunction

  // The first subordinate with a monitor whose port is narrower than the fabric (its node's port
  // has a downsizer), or with wide = 0 the first with a monitor at the fabric width; -1 if none.
  function int monitor_sub(bit narrow);
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      if (!has_monitor(s)) continue;
      if (narrow == (hk_dv_cfg::sub_port_data_w[s] < hk_dv_cfg::data_w)) return int'(s);
    end
    return -1;
  endfunction

  // The first subordinate with the crossbar's exclusive monitor and atomic engine that is
  // synchronous at the fabric width; -1 if none.
  function int sync_monitor_engine_sub();
    for (int unsigned k = 0; k < hk_dv_cfg::num_sub; k++) begin
      if (!has_monitor(k) || hk_dv_cfg::sub_native_atomic[k]) continue;
      if (!hk_dv_cfg::sub_port_async[k] && hk_dv_cfg::sub_port_data_w[k] == hk_dv_cfg::data_w)
        return int'(k);
    end
    return -1;
  endfunction

  // The liveness tests' subordinate (sync_monitor_engine_sub) and the base of its region, which
  // must hold the first span bytes; -1, with an error, if there is none.
  function int liveness_sub(bit [63:0] span, output bit [63:0] base);
    int s;
    int k;
    base = 64'd0;
    s = sync_monitor_engine_sub();
    if (s < 0) begin
      error("no synchronous fabric-width subordinate with the crossbar's exclusive monitor");
      return -1;
    end
    k = hk_dv_cfg::rule_of_sub(s);
    if (k < 0 || hk_dv_cfg::rule_size(k) < span) begin
      error($sformatf("subordinate %0d has no region holding base + 0x%0h", s, span));
      return -1;
    end
    base = hk_dv_cfg::rule_base[k];
    return s;
  endfunction

  // Managers mp and mf read the n bytes at a exclusively with ID id (AxSIZE size); mp's
  // exclusive write of xp passes, then mf's of xf fails, which makes mf's pair failed
  // (exclusive monitor page, "Liveness rule"). ok = 0, with an error naming step, otherwise.
  task fail_one_pair(string step, int unsigned mp, int unsigned mf, bit [63:0] a, bit [15:0] id,
                     int unsigned size, int unsigned n, bit [63:0] xp, bit [63:0] xf,
                     output bit ok);
    hk_axi_txn rd0;
    hk_axi_txn rd1;
    hk_axi_txn wr0;
    hk_axi_txn wr1;
    ok = 1'b0;
    excl_read(mp, a, id, size, rd0);
    excl_read(mf, a, id, size, rd1);
    if (!rd0.done || !rd1.done) return;
    wr0 = send_excl_write(rd0, xp, n);
    wait_b(wr0);
    wr1 = send_excl_write(rd1, xf, n);
    wait_b(wr1);
    if (wr0.bresp != hk_axi_txn::RESP_EXOKAY || wr1.bresp != hk_axi_txn::RESP_OKAY) begin
      error($sformatf(
            "%s: M%0d's exclusive write %s and M%0d's %s; the page gives EXOKAY and OKAY",
            step,
            mp,
            hk_axi_txn::resp_name(
                wr0.bresp
            ),
            mf,
            hk_axi_txn::resp_name(
                wr1.bresp
            )
            ));
      return;
    end
    ok = 1'b1;
  endtask

  // Waits for sent transaction t; fails the test after limit cycles.
  task wait_b(hk_axi_txn t, int unsigned limit = 20000);
    bit ok;
    env.mgr[t.port].wait_done(t, ok, limit);
    if (!ok) error($sformatf("no response within %0d cycles: %s", limit, t.sprint()));
  endtask

  // Exclusive write for read rd with value x on its first n bytes (little-endian); sent, not
  // waited for.
  function hk_axi_txn send_excl_write(hk_axi_txn rd, bit [63:0] x, int unsigned n);
    hk_axi_txn wr;
    bit [7:0] v[$];
    wr = excl_write_for(rd);
    le_bytes(x, n, v);
    put_bytes(wr, rd.addr, v);
    env.send(wr);
    return wr;
  endfunction

  // A subordinate whose atomics the crossbar's atomic engine executes, at the fabric width if
  // there is one; -1 if none.
  function int engine_sub();
    int c;
    c = -1;
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      if (!hk_dv_cfg::fabric_exatom || hk_dv_cfg::sub_native_atomic[s]) continue;
      if (hk_dv_cfg::sub_port_async[s]) continue;
      if (hk_dv_cfg::sub_port_data_w[s] == hk_dv_cfg::data_w) return int'(s);
      if (c < 0) c = int'(s);
    end
    return c;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Subordinate latency
  // ------------------------------------------------------------------------------------------
  // Subordinate s answers reads after r_lo..r_hi cycles and writes after b_lo..b_hi, in order,
  // with every READY high (a request's handshake at the port follows its forward at a fixed
  // distance, so that the port shows the node's order).
  function void sub_latency(int unsigned s, int unsigned r_lo, int unsigned r_hi, int unsigned b_lo,
                            int unsigned b_hi);
    env.sub_cfg[s].awready_pct = 100;
    env.sub_cfg[s].wready_pct = 100;
    env.sub_cfg[s].arready_pct = 100;
    env.sub_cfg[s].w_wait_aw = 1'b0;
    env.sub_cfg[s].r_lat_min = r_lo;
    env.sub_cfg[s].r_lat_max = r_hi;
    env.sub_cfg[s].b_lat_min = b_lo;
    env.sub_cfg[s].b_lat_max = b_hi;
    env.sub_cfg[s].b_gap_pct = 0;
    env.sub_cfg[s].r_gap_pct = 0;
    env.sub_cfg[s].reorder = 1'b0;
    env.sub_cfg[s].r_interleave_pct = 0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Exclusives
  // ------------------------------------------------------------------------------------------
  // One exclusive read of 2^size bytes at a of manager m with ID id; returns the read.
  task excl_read(int unsigned m, bit [63:0] a, bit [15:0] id, int unsigned size,
                 output hk_axi_txn rd, input int unsigned limit = 20000);
    rd = excl_read_at(m, a, id, int'(size), 1);
    send_wait(rd, limit);
  endtask

  // The exclusive write for exclusive read rd with the bytes v (address order) on its lanes;
  // sent and waited for. ok: EXOKAY.
  task excl_write_val(hk_axi_txn rd, bit [7:0] v[$], output hk_axi_txn wr, output bit ok,
                      input int unsigned limit = 20000);
    wr = excl_write_for(rd);
    put_bytes(wr, rd.addr, v);
    send_wait(wr, limit);
    ok = (wr.bresp == hk_axi_txn::RESP_EXOKAY);
  endtask

  // The n bytes at a as read data of a one-beat read rd (address order).
  function void read_bytes(hk_axi_txn rd, bit [63:0] a, int unsigned n, ref bit [7:0] v[$]);
    v.delete();
    for (int unsigned i = 0; i < n; i++) v.push_back(byte_of(rd, a + 64'(i)));
  endfunction

  // Little-endian value of up to 8 bytes.
  static function bit [63:0] le_value(bit [7:0] v[$]);
    bit [63:0] x;
    x = 0;
    for (int i = int'(v.size()) - 1; i >= 0; i--) x = (x << 8) | 64'(v[i]);
    return x;
  endfunction

  static function void le_bytes(bit [63:0] x, int unsigned n, ref bit [7:0] v[$]);
    v.delete();
    for (int unsigned i = 0; i < n; i++) v.push_back(8'(x >> (8 * i)));
  endfunction

  // Writes the n-byte little-endian value x at a (one beat of 2^size = n bytes) and waits.
  task value_write(int unsigned m, bit [63:0] a, bit [63:0] x, int unsigned n);
    hk_axi_txn t;
    bit [7:0] v[$];
    t = new_txn(m, 1'b1, a, 2'b01, 8'd0, 3'($clog2(n)), plain_id(m));
    le_bytes(x, n, v);
    put_bytes(t, a, v);
    send_wait(t);
  endtask

  // Places bytes v (address order, from a) on the lanes of beat 0 of t, strobed.
  function void put_bytes(hk_axi_txn t, bit [63:0] a, bit [7:0] v[$]);
    int unsigned bb;
    bit [511:0] d;
    bit [63:0] sm;
    bb = hk_dv_cfg::mgr_bytes(t.port);
    d  = t.data[0];
    sm = t.strb[0];
    foreach (v[i]) begin
      d[8*int'((a+64'(i))%64'(bb))+:8] = v[i];
      sm[int'((a+64'(i))%64'(bb))] = 1'b1;
    end
    t.data[0] = d;
    t.strb[0] = sm;
  endfunction

  // Reads the n-byte little-endian value at a (one plain beat) and returns it.
  task value_read(int unsigned m, bit [63:0] a, int unsigned n, output bit [63:0] x);
    hk_axi_txn t;
    bit [7:0] v[$];
    t = new_txn(m, 1'b0, a, 2'b01, 8'd0, 3'($clog2(n)), plain_id(m));
    send_wait(t);
    read_bytes(t, a, n, v);
    x = le_value(v);
  endtask

  // A one-byte write of manager m at address a (INCR, size 0), random data; not sent.
  function hk_axi_txn byte_write(int unsigned m, bit [63:0] a);
    hk_axi_txn t;
    t = new_txn(m, 1'b1, a, 2'b01, 8'd0, 3'd0, plain_id(m));
    fill_wdata(t, 100);
    return t;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Where requests reached the subordinate (converted paths)
  // ------------------------------------------------------------------------------------------
  // The scoreboard's record of manager transaction t on a path with a width converter (its
  // pieces at the subordinate, in the subordinate's order), or null when no piece of it has
  // reached the subordinate.
  function hk_conv_orig conv_rec(hk_axi_txn t);
    foreach (env.sb.conv.rec_of_uid[u]) begin
      hk_conv_orig o;
      o = env.sb.conv.rec_of_uid[u];
      if (o.r != null && o.r.mreq != null && o.r.mreq.uid == t.uid && o.r.mgr == t.port &&
          o.r.is_write == t.is_write)
        return o;
    end
    return null;
  endfunction

  // Cycle of the first request of t at the subordinate (its first piece), or 0.
  function longint unsigned first_at_sub(hk_axi_txn t);
    hk_conv_orig o;
    o = conv_rec(t);
    if (o == null || o.pieces.size() == 0) return 0;
    return o.pieces[0].req.t_req;
  endfunction

  // ------------------------------------------------------------------------------------------
  // The subordinate port's handshakes and the reference exclusive monitor
  // ------------------------------------------------------------------------------------------
  // Records the handshakes at subordinate sp's port into sub_aw, sub_b, sub_ar and sub_rl while
  // sub_watch_on is set (one process for the whole test: fork it once, join_none).
  task watch_sub_port(int unsigned sp);
    virtual hk_axi_if vif;
    sub_ev_t e;
    vif = hk_dv_cfg::sub_vif[sp];
    forever begin
      @(vif.mon_cb);
      if (!sub_watch_on || !vif.mon_cb.aresetn) continue;
      e.c = hk_dv_cfg::cycle();
      if (vif.mon_cb.awvalid && vif.mon_cb.awready) begin
        e.id   = vif.mon_cb.awid;
        e.addr = 64'(vif.mon_cb.awaddr);
        sub_aw.push_back(e);
      end
      if (vif.mon_cb.bvalid && vif.mon_cb.bready) begin
        e.id   = vif.mon_cb.bid;
        e.addr = 64'd0;
        sub_b.push_back(e);
      end
      if (vif.mon_cb.arvalid && vif.mon_cb.arready) begin
        e.id   = vif.mon_cb.arid;
        e.addr = 64'(vif.mon_cb.araddr);
        sub_ar.push_back(e);
      end
      if (vif.mon_cb.rvalid && vif.mon_cb.rready && vif.mon_cb.rlast) begin
        e.id   = vif.mon_cb.rid;
        e.addr = 64'd0;
        sub_rl.push_back(e);
      end
    end
  endtask

  // Empties the four records.
  function void clear_sub_log();
    sub_aw.delete();
    sub_b.delete();
    sub_ar.delete();
    sub_rl.delete();
  endfunction

  // The reference exclusive monitor of subordinate sp, with every record so far applied.
  function hk_excl_ref ref_monitor(int unsigned sp);
    env.model.exa.xdrain();
    return env.model.exa.xref[sp];
  endfunction
endclass
