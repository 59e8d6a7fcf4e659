// Hickory-AXI testbench: a listener of the environment's monitor reports (hk_env_tap) that keeps,
// per fabric manager and direction, the cycles of every transaction at the manager's side: the
// address handshake at the manager port (or at the debug manager's wires), the first R beat
// and the last response handshake; and, noted from the reference model's outstanding list at
// each capture (note_sub), the cycle in which the request reached its subordinate. The
// snapshot tests bound what a capture in cycle C may show with it: a transaction may be in
// flight at the remapper in C when its request came no later than C and its response no earlier
// than C (the remapper accepts after the port's handshake and completes before the port's
// response); it surely is when it had reached its subordinate by C (the remapper had accepted
// it) and its response came more than lat_out cycles after C (a completion reaches the port
// within lat_out cycles while the manager's readies are high). A request's wait in front of the
// remapper (a full table, reorder space, a stalled output) is not bounded in time, so the port's
// handshake alone never makes a transaction surely in flight.
class hk_snap_log extends hk_env_tap;
  localparam int unsigned MAX_FMGR = hk_dv_cfg::MAX_PORTS;
  localparam longint unsigned OPEN = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef struct {
    longint unsigned t_req;
    longint unsigned t_sub;  // the request at its subordinate, OPEN while not known
    longint unsigned t_first;  // first R beat (reads), OPEN before it
    longint unsigned t_rsp;  // OPEN while outstanding
    int unsigned fab_beats;  // fabric beats of a read (an upper bound)
  } rec_t;

  // Per {manager, direction}: records by transaction uid.
  rec_t rec[int unsigned][int unsigned];
  int unsigned fab_bytes;
  longint unsigned n_rec;

  function new();
    fab_bytes = hk_dv_cfg::data_w / 8;
  endfunction

  static function int unsigned key(int unsigned m, bit is_write);
    return (m << 1) | int'(is_write);
  endfunction

  virtual function void observed(int unsigned kind, int unsigned port, hk_axi_txn t);
    int unsigned k;
    rec_t r;
    int unsigned ratio;
    if (kind != hk_env_sink::MGR_REQ && kind != hk_env_sink::MGR_RSP) return;
    k = key(port, t.is_write);
    if (kind == hk_env_sink::MGR_REQ) begin
      ratio = hk_dv_cfg::mgr_bytes(port) / fab_bytes;
      if (ratio == 0) ratio = 1;
      r.t_req = t.t_req;
      r.t_sub = OPEN;
      r.t_first = OPEN;
      r.t_rsp = OPEN;
      r.fab_beats = (int'(t.len) + 1) * ratio + 1;
      rec[k][t.uid] = r;
      n_rec++;
      return;
    end
    if (!rec.exists(k) || !rec[k].exists(t.uid)) return;
    rec[k][t.uid].t_rsp = t.t_rsp;
    if (!t.is_write) rec[k][t.uid].t_first = t.t_data;
  endfunction

  // Bounds for a capture in cycle c of manager m's direction: n_lo..n_hi transactions in flight,
  // age_lo..age_hi the age of the oldest (age_hi 0 when none may be in flight), beats_lo..beats_hi
  // read-reorder beats (reads only). lag: the age unit's observation lag; scan: the cycles after
  // c in which a completion leaves a transaction out of the age (the age scan reads tag t in
  // c + t, t < scan), so only a transaction surely in flight through c + scan - 1 bounds the age
  // from below; lat_in is not used by the lower bounds (see the header) and kept for the
  // callers.
  function void bounds(int unsigned m, bit is_write, longint unsigned c, int unsigned lat_in,
                       int unsigned lat_out, int unsigned lag, int unsigned scan,
                       output int unsigned n_lo, output int unsigned n_hi,
                       output longint unsigned age_lo, output longint unsigned age_hi,
                       output int unsigned beats_lo, output int unsigned beats_hi);
    int unsigned k;
    rec_t r;
    n_lo = 0;
    n_hi = 0;
    age_lo = 0;
    age_hi = 0;
    beats_lo = 0;
    beats_hi = 0;
    k = key(m, is_write);
    if (!rec.exists(k)) return;
    foreach (rec[k][u]) begin
      r = rec[k][u];
      if (r.t_req > c) continue;
      // May be in flight in C (or, for the age, in one of the lag cycles before it).
      if (r.t_rsp == OPEN || r.t_rsp + 1 >= c) begin
        n_hi++;
        beats_hi += r.fab_beats;
      end
      if (r.t_rsp == OPEN || r.t_rsp + longint'(lag) + 1 >= c) begin
        if (c - r.t_req + 1 > age_hi) age_hi = c - r.t_req + 1;
      end
      // Surely in flight in C (and, for the age, in the lag cycles before it).
      if (r.t_sub != OPEN && r.t_sub <= c && (r.t_rsp == OPEN || r.t_rsp > c + longint'(lat_out)))
      begin
        n_lo++;
        if (r.t_sub + longint'(lag) <= c && c - r.t_sub > age_lo &&
            (r.t_rsp == OPEN || r.t_rsp > c + longint'(scan) + longint'(lat_out)))
          age_lo = c - r.t_sub;
        // RD_BEATS has no lower bound: only reads that the remapper buffers (an ID
        // outstanding at another destination) take reorder space (the remapper's page).
      end
    end
  endfunction

  // The requests of the model's outstanding list that have reached their subordinate: their
  // cycle there (a decode error reaches none; a request split by a converter behind the fabric
  // is not noted).
  function void note_sub(hk_ref_model model);
    hk_model_txn q [$];
    int unsigned k;
    model.outstanding(q);
    foreach (q[i]) begin
      if (q[i].to_err || q[i].sreq == null || q[i].mreq == null) continue;
      k = key(q[i].mgr, q[i].is_write);
      if (!rec.exists(k) || !rec[k].exists(q[i].mreq.uid)) continue;
      if (rec[k][q[i].mreq.uid].t_sub == OPEN) rec[k][q[i].mreq.uid].t_sub = q[i].sreq.t_req;
    end
  endfunction

  // Drops the records that completed before cycle c (they cannot matter to a later capture).
  function void prune(longint unsigned c);
    foreach (rec[k]) begin
      int unsigned drop[$];
      foreach (rec[k][u])
      if (rec[k][u].t_rsp != OPEN && rec[k][u].t_rsp + 64 < c) drop.push_back(u);
      foreach (drop[i]) rec[k].delete(drop[i]);
    end
  endfunction
endclass
