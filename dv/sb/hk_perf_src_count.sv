// Hickory-AXI testbench: the transactions and data beats that the performance monitor's
// groups must count, from the testbench's own view (never the design's): every request that a
// manager monitor reported, with its port fields and the scoreboard's routing (the reference
// model's address decode; a burst across 4 KB and an unmapped address go to the manager's
// error responder, every other request reaches its subordinate's fabric-side streams, a
// firewall denial included, since the firewall sits below them).
// On a manager port at the fabric width and the fabric clock (hk_trace_link::direct) the
// fabric-side AXI that the monitor observes is the port itself: a manager source counts every
// request of the port with its AxLEN + 1 beats, a subordinate source every routed request with
// its AxLEN + 1 fabric beats (performance monitor page, "Observation points", "Cycle
// accounting", "Filter"). Counts over a window are exact once every request of the window has
// completed. A window in which a manager port behind a converter sends to the source cannot be
// counted this way (count() returns 0); the debug manager's transfers are not seen here, so the
// tests that use the count start none.
class hk_perf_src_count extends hk_env_tap;
  typedef struct {
    longint unsigned cyc;  // address handshake at the manager port
    int unsigned mgr;
    bit wr;
    bit [15:0] id;
    bit [3:0] qos;
    bit [63:0] addr;
    int unsigned beats;  // AxLEN + 1
    bit derr;  // to the manager's error responder
    int unsigned sub;  // destination when !derr
    bit direct;  // the manager port is the fabric-side AXI
  } rec_t;

  hk_env env;
  rec_t  recs[$];

  function new(hk_env e);
    env = e;
  endfunction

  virtual function void observed(int unsigned kind, int unsigned port, hk_axi_txn t);
    rec_t r;
    bit [3:0] region;
    int rule;
    bit hit;
    if (kind != hk_env_sink::MGR_REQ) return;
    r.cyc = t.t_req;
    r.mgr = port;
    r.wr = t.is_write;
    r.id = t.id;
    r.qos = t.qos;
    r.addr = t.addr & hk_dv_cfg::addr_mask();
    r.beats = int'(t.len) + 1;
    hit = env.model.decode(t.addr, r.sub, region, rule);
    r.derr = !hit || hk_fw_table::crosses_4k(t.addr, t.len, t.size, t.burst);
    r.direct = hk_trace_link::direct(port);
    recs.push_back(r);
  endfunction

  function void clear();
    recs.delete();
  endfunction

  // Requests of the window (t0, t1] that group g's source sees: counted (txns, their beats
  // through the group's filter, and the unfiltered data beats). Returns 0 when the window
  // holds a request that the count cannot place (a converted manager port at that source).
  function bit count(hk_perf_grp_model g, longint unsigned t0, longint unsigned t1,
                     output longint unsigned n_txn, output longint unsigned n_txn_beats,
                     output longint unsigned n_beats);
    hk_perf_cond c;
    bit ok;
    c = new();
    ok = 1'b1;
    n_txn = 0;
    n_txn_beats = 0;
    n_beats = 0;
    foreach (recs[i]) begin
      rec_t r;
      r = recs[i];
      if (r.cyc <= t0 || r.cyc > t1 || r.wr != g.dir_wr()) continue;
      if (g.sub_side() ? (r.derr || r.sub != g.port()) : (r.mgr != g.port())) continue;
      if (!r.direct) begin
        ok = 1'b0;
        continue;
      end
      n_beats += 64'(r.beats);
      c.clear();
      c.txn_id   = r.id;
      c.txn_qos  = r.qos;
      c.txn_addr = r.addr;
      if (g.match_txn(c)) begin
        n_txn++;
        n_txn_beats += 64'(r.beats);
      end
    end
    return ok;
  endfunction

  // Group g's filter can be applied to the port's fields: at a manager source every mode; at a
  // subordinate source the ID range names fabric IDs and the AxQOS range the regulator's
  // output, which the port does not show: only no filter and the address window.
  static function bit filter_known(hk_perf_grp_model g);
    if (!g.sub_side()) return 1'b1;
    return g.flt_mode() == hk_perf_map::FLT_NONE || g.flt_mode() == hk_perf_map::FLT_ADDRW;
  endfunction
endclass
