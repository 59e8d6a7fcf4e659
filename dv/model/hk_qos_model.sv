// Hickory-AXI reference model: the QoS regulator of one manager, written from the QoS regulator
// page (token buckets, outstanding limits, gate and admission, latency and elevation, presented
// AxQOS, handshakes) and the registers chapter ("QoS regulator registers"). It is stepped at
// every edge of the fabric clock with the handshakes at the regulator's interface and predicts:
// - per channel the gate (both buckets cover the request, the outstanding term holds) and
//   whether a request is held (presented and not taken): an admission with the gate closed and
//   nothing held is an error;
// - the outstanding counts and their limits: a count above its limit (while the limit has not
//   just been lowered) is an error;
// - the latency sums, moving averages and elevation states (hk_qos_lat_model), once per
//   assumed phase of the regulator's window counter (the ports do not show the cycle in which
//   the regulator leaves reset); the AxQOS that each request must carry at the subordinate is
//   the set of the phases still alive, and each observed AxQOS removes the phases that do not
//   explain it;
// - the state registers' values for the register model.
// The regulator's interface is the fabric side of the manager's port conversion. Where the
// port is synchronous and at the fabric width (a direct port) that is the manager port itself
// and the model is exact; behind a width or clock converter the model only bounds the AxQOS
// (the base value or any elevation level the programming allows) and checks nothing else.
// Configuration: read from hk_qos_reg_model every cycle. A write reaches the regulator in some
// cycle of its APB access window; while one is in flight and for two cycles after it the gate
// and limit checks are off, a lowered limit allows the held requests over it, and a bucket
// reprogrammed while its channel is busy keeps a tolerance of the refill that the window's
// uncertainty allows. A fractional rate leaves the phase of the fraction unknown: one token of
// tolerance.
class hk_qos_model;
  localparam int unsigned NH = 16;  // assumed offsets of the window counter's reset cycle
  localparam int unsigned RD = hk_qos_reg_model::RD;
  localparam int unsigned WR = hk_qos_reg_model::WR;

  typedef struct {
    bit held;
    bit exact;  // the presentation was certain (the request is held for sure)
    bit [15:0] cap[NH];  // per phase: the AxQOS values it may have been presented with
  } chan_t;

  typedef struct {bit [15:0] v[NH];} qos_set_t;

  int unsigned m;
  bit direct;
  // Per-phase AxQOS sets of AWs admitted whose write the scoreboard has not routed yet (the
  // manager monitor reports a write at its last W beat, after its AW handshake), in AW order;
  // and the cycle of a write routed in its own AW handshake cycle.
  qos_set_t aw_sets[$];
  longint unsigned wr_routed_at;
  hk_qos_reg_model regs;
  int unsigned n_errors;

  hk_qos_bucket_model bytes_b[2];
  hk_qos_bucket_model txns_b[2];
  longint bytes_tol[2];
  longint txns_tol[2];
  hk_qos_lat_model lat[2][NH];
  bit [NH-1:0] alive;
  bit lat_loose[2];  // latency programming changed under traffic: AxQOS bounds only
  bit ovr_loose[2];  // override changed under traffic
  bit lat_ever[2];  // LAT_EN was ever 1 (for converted ports)
  bit lat_off[2];  // LAT_EN was 0 in the last step: every phase's state is cleared

  int unsigned cnt[2];  // outstanding reads (OR) and writes (OW)
  bit relaxed[2];  // a limit was lowered below the count: allowed up to ceiling
  int unsigned ceiling[2];
  chan_t ch[2];  // AR (RD) and AW (WR) channels

  bit in_reset;
  bit seen_reset;
  longint unsigned rst_cycle;  // first cycle out of reset seen at the port
  longint unsigned cycle_now;
  int unsigned cfg_busy;  // configuration writes in flight
  longint unsigned quiet_from;  // checks resume from this cycle
  longint unsigned last_cnt_change[2];
  longint unsigned last_lvl_change[4];
  longint unsigned last_active;  // last cycle with a request, a held request or a count

  // Statistics for the tests (cleared by clear_stats()).
  longint unsigned adm_n[2];
  longint unsigned adm_bytes[2];
  longint unsigned held_cycles[2];  // a request waits at the input, exact gate closed, not held
  longint unsigned wait_cycles[2];  // a request waits (valid, not admitted)
  longint unsigned stat_from;
  longint unsigned max_cnt[2];
  // Admission log per direction: cycle and byte cost (for windows).
  longint unsigned log_c[2][$];
  int unsigned log_b[2][$];
  bit log_on;

  bit debug_on;

  function new(int unsigned mgr, bit is_direct, hk_qos_reg_model r);
    int dm;
    m = mgr;
    debug_on = $value$plusargs("HK_QOS_DEBUG=%d", dm) && dm == int'(mgr);
    direct = is_direct;
    regs = r;
    for (int d = 0; d < 2; d++) begin
      bytes_b[d] = new();
      txns_b[d]  = new();
      for (int unsigned h = 0; h < NH; h++) lat[d][h] = new();
    end
    reset();
  endfunction

  function void reset();
    for (int d = 0; d < 2; d++) begin
      bytes_b[d].reset();
      txns_b[d].reset();
      bytes_tol[d] = 0;
      txns_tol[d]  = 0;
      for (int unsigned h = 0; h < NH; h++) lat[d][h].reset();
      lat_loose[d] = 1'b0;
      ovr_loose[d] = 1'b0;
      cnt[d] = 0;
      relaxed[d] = 1'b0;
      ch[d].held = 1'b0;
      ch[d].exact = 1'b0;
    end
    alive = '1;
    aw_sets.delete();
    wr_routed_at = '1;
    cfg_busy = 0;
    quiet_from = 0;
    in_reset = 1'b1;
    prev_vld = '{default: 1'b0};
    prev_hs = '{default: 1'b0};
  endfunction

  function void error(string msg);
    n_errors++;
    $error("hk_qos_model mgr%0d: %s", m, msg);
  endfunction

  function void clear_stats();
    for (int d = 0; d < 2; d++) begin
      adm_n[d] = 0;
      adm_bytes[d] = 0;
      held_cycles[d] = 0;
      wait_cycles[d] = 0;
      max_cnt[d] = 64'(cnt[d]);
      log_c[d].delete();
      log_b[d].delete();
    end
    stat_from = cycle_now;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Configuration
  // ------------------------------------------------------------------------------------------
  function int unsigned lim_eff(int unsigned d);
    int unsigned l;
    l = regs.out_lim(m, d);
    return (l == 0) ? 1 : l;
  endfunction

  function bit out_en(int unsigned d);
    return regs.ctrl_bit(m, d, hk_qos_reg_model::CTRL_OUT_EN);
  endfunction

  // Applies the register values to the buckets and latency monitors (every cycle).
  protected function void load_cfg();
    bit [31:0] lc;
    lc = regs.lat_cfg[m];
    for (int unsigned d = 0; d < 2; d++) begin
      bytes_b[d].enable = regs.ctrl_bit(m, d, hk_qos_reg_model::CTRL_BYTES_EN);
      bytes_b[d].rate = regs.bytes_rate[m][d];
      bytes_b[d].depth = longint'(regs.bytes_depth[m][d]);
      txns_b[d].enable = regs.ctrl_bit(m, d, hk_qos_reg_model::CTRL_TXNS_EN);
      txns_b[d].rate = regs.txns_rate[m][d];
      txns_b[d].depth = longint'(regs.txns_depth[m][d]);
      for (int unsigned h = 0; h < NH; h++) begin
        lat[d][h].en = regs.ctrl_bit(m, d, hk_qos_reg_model::CTRL_LAT_EN);
        lat[d][h].target = regs.target(m, d);
        lat[d][h].win_log2 = int'(lc[4:0]);
        lat[d][h].shift = int'(lc[10:8]);
        lat[d][h].elev_min = regs.elev_min(m, d);
        lat[d][h].elev_max = regs.elev_max(m, d);
      end
      if (lat[d][0].en) lat_ever[d] = 1'b1;
    end
  endfunction

  // A write to this manager's block starts (its APB access is in flight).
  function void cfg_begin();
    cfg_busy++;
  endfunction

  // A write to this manager's block was accepted somewhere in [a_lo, a_hi] (called after the
  // access, with the register model already updated).
  function void cfg_written(longint unsigned a_lo, longint unsigned a_hi);
    bit busy;
    if (cfg_busy > 0) cfg_busy--;
    quiet_from = a_hi + 3;
    busy = last_active + 2 >= a_lo || cnt[RD] != 0 || cnt[WR] != 0 || ch[RD].held || ch[WR].held;
    for (int unsigned d = 0; d < 2; d++) begin
      int unsigned l;
      l = lim_eff(d);
      if (out_en(d) && cnt[d] > l) begin
        relaxed[d] = 1'b1;
        ceiling[d] = cnt[d] + 2;
      end
      if (busy) begin
        // The new values reached the regulator in some cycle of the window.
        bytes_tol[d] += longint'(a_hi - a_lo + 3) * (longint'(regs.bytes_rate[m][d][23:16]) + 1);
        txns_tol[d] += longint'(a_hi - a_lo + 3) * (longint'(regs.txns_rate[m][d][23:16]) + 1);
        if (regs.ctrl_bit(m, d, hk_qos_reg_model::CTRL_LAT_EN) || lat[d][0].en) lat_loose[d] = 1'b1;
        ovr_loose[d] = 1'b1;
      end
    end
    load_cfg();
  endfunction

  function longint frac_tol(hk_qos_bucket_model b);
    return (b.rate[15:0] != 0) ? 1 : 0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Gate
  // ------------------------------------------------------------------------------------------
  static function longint cost_of(bit [7:0] len, bit [2:0] size);
    return (longint'(len) + 1) << size;
  endfunction

  // Cover of both buckets of direction d; tolerant: with the model's tolerance.
  // The covers, from registers only (QoS regulator page, "Token buckets"): a byte bucket covers
  // a request when it is full, holds at least 2^15 bytes (more than the largest cost), or the
  // request waited at the gate in the cycle before (waited) and the level holds its cost; a
  // transaction bucket when it is full or holds one token.
  localparam longint BIG_LEVEL = 64'sd32768;

  function bit buckets_cover(int unsigned d, longint cost, bit tolerant, bit waited);
    longint tb;
    longint tt;
    tb = tolerant ? bytes_tol[d] + frac_tol(bytes_b[d]) : 0;
    tt = tolerant ? txns_tol[d] + frac_tol(txns_b[d]) : 0;
    return (!bytes_b[d].active() || bytes_b[d].level + tb >= bytes_b[d].depth ||
            bytes_b[d].level + tb >= BIG_LEVEL || (waited && bytes_b[d].level + tb >= cost)) &&
        (!txns_b[d].active() || txns_b[d].level + tt >= 1 || txns_b[d].level + tt >= txns_b[d].depth);
  endfunction

  // The outstanding terms, from registers only ("Outstanding limits"): aw_wait, the AW at the
  // gate waited there in the cycle before; aw_claim, and it is an atomic with read data.
  function bit ar_out_term(bit aw_claim);
    int unsigned l;
    l = lim_eff(RD);
    return !out_en(RD) || (cnt[RD] < l && !(aw_claim && cnt[RD] == l - 1));
  endfunction

  function bit aw_out_term(bit aw_wait, bit aw_claim);
    int unsigned l;
    l = lim_eff(RD);
    return (!out_en(
        WR
    ) || cnt[WR] < lim_eff(
        WR
    )) && (!out_en(
        RD
    ) || cnt[RD] + 1 < l || (aw_wait && (!aw_claim || cnt[RD] < l)));
  endfunction

  bit aw_atomic_q;  // the held AW is an atomic with read data
  bit prev_vld[2];  // a request was at the gate in the cycle before
  bit prev_hs[2];  // and was admitted there

  // ------------------------------------------------------------------------------------------
  // AxQOS
  // ------------------------------------------------------------------------------------------
  function bit [3:0] base_qos(int unsigned d, bit [3:0] req_qos);
    return regs.ctrl_bit(m, d, hk_qos_reg_model::CTRL_OVR_EN) ? regs.ovr_val(m, d) : req_qos;
  endfunction

  // Per phase, the AxQOS a request of direction d with req_qos presented now carries.
  function void now_qos(int unsigned d, bit [3:0] req_qos, output bit [15:0] v[NH]);
    bit [3:0] b;
    b = base_qos(d, req_qos);
    for (int unsigned h = 0; h < NH; h++) v[h] = 16'(1) << lat[d][h].presented(b);
  endfunction

  // The bound used where the model is not exact: the base value(s) and every level above them
  // that the elevation programming allows.
  function bit [15:0] loose_qos(int unsigned d, bit [3:0] req_qos);
    bit [15:0] s;
    bit [3:0] lo;
    bit [3:0] hi;
    bit [3:0] bases[2];
    int unsigned nb;
    s = '0;
    bases[0] = base_qos(d, req_qos);
    nb = 1;
    if (ovr_loose[d] || !direct) begin
      bases[1] = req_qos;
      nb = 2;
      if (regs.ctrl_bit(m, d, hk_qos_reg_model::CTRL_OVR_EN) || ovr_loose[d])
        bases[1] = regs.ovr_val(m, d);
    end
    lo = regs.elev_min(m, d);
    hi = (regs.elev_max(m, d) < lo) ? lo : regs.elev_max(m, d);
    for (int unsigned i = 0; i < nb; i++) begin
      s[bases[i]] = 1'b1;
      if (lat_ever[d] || lat_loose[d]) begin
        for (int unsigned v = 0; v < 16; v++) begin
          if (v > bases[i] && v >= lo && v <= hi) s[v] = 1'b1;
        end
      end
    end
    if (ovr_loose[d]) s[req_qos] = 1'b1;
    return s;
  endfunction

  // AxQOS at the subordinate of a request of direction d with AxQOS req_qos whose handshake at
  // the manager port is in the current cycle: the set of allowed values, and per phase the
  // values of that phase (for qos_seen()).
  function bit [15:0] expected_qos(int unsigned d, bit [3:0] req_qos, output bit [15:0] per_h[NH]);
    bit [15:0] s;
    if (!direct || lat_loose[d] || in_reset) begin
      s = loose_qos(d, req_qos);
      for (int unsigned h = 0; h < NH; h++) per_h[h] = s;
      return s;
    end
    if (d == WR && aw_sets.size() > 0) begin
      qos_set_t q;
      q = aw_sets.pop_front();
      per_h = q.v;
    end else begin
      // Handshake in the current cycle (not stepped yet).
      adm_qos(d, req_qos, per_h);
      if (d == WR) wr_routed_at = hk_dv_cfg::cycle();
    end
    s = '0;
    for (int unsigned h = 0; h < NH; h++) if (alive[h]) s |= per_h[h];
    return s;
  endfunction

  // Per phase, the AxQOS of a request of direction d admitted in the current cycle: captured
  // when it was first presented (a held request), else the current state's.
  function void adm_qos(int unsigned d, bit [3:0] req_qos, output bit [15:0] per_h[NH]);
    bit [15:0] v[NH];
    now_qos(d, req_qos, v);
    for (int unsigned h = 0; h < NH; h++) begin
      per_h[h] = v[h];
      if (ch[d].held) per_h[h] = ch[d].exact ? ch[d].cap[h] : (ch[d].cap[h] | v[h]);
    end
  endfunction

  // The AxQOS observed at the subordinate for a request whose per-phase values were per_h:
  // the phases that do not explain it are dropped (unless none would remain).
  function void qos_seen(bit [15:0] per_h[NH], bit [3:0] q);
    bit [NH-1:0] keep;
    for (int unsigned h = 0; h < NH; h++) keep[h] = per_h[h][q];
    if ((alive & keep) != 0) alive &= keep;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Cycle step
  // ------------------------------------------------------------------------------------------
  // One edge of the fabric clock with the sampled signals of the regulator's interface
  // (the manager port for a direct port).
  function void step(longint unsigned c, bit rst_n, bit arv, bit arr, bit [7:0] arlen,
                     bit [2:0] arsize, bit [3:0] arqos, bit awv, bit awr, bit [7:0] awlen,
                     bit [2:0] awsize, bit [3:0] awqos, bit [5:0] awatop, bit bv, bit br, bit rv,
                     bit rr, bit rlast);
    bit checks;
    bit gate[2];
    bit gate_x[2];  // exact (no tolerance)
    bit pres[2];
    bit pres_x[2];
    bit hs[2];
    bit vld[2];
    bit cpl[2];
    longint cost[2];
    bit [3:0] rq[2];
    bit aw_atomic;
    bit wt[2];
    cycle_now = c;
    if (!rst_n) begin
      if (!in_reset) reset();
      in_reset = 1'b1;
      return;
    end
    if (in_reset) begin
      in_reset   = 1'b0;
      seen_reset = 1'b1;
      rst_cycle  = c;
      alive      = '1;
    end
    load_cfg();
    if (!direct) begin
      // Behind a converter: only the AxQOS bound; track nothing else.
      return;
    end
    checks = cfg_busy == 0 && c >= quiet_from;
    vld[RD] = arv;
    vld[WR] = awv;
    hs[RD] = arv && arr;
    hs[WR] = awv && awr;
    cost[RD] = cost_of(arlen, arsize);
    cost[WR] = cost_of(awlen, awsize);
    rq[RD] = arqos;
    rq[WR] = awqos;
    aw_atomic = awatop[5];
    // Gates, AR first (an AW atomic's read slot depends on the presented AR).
    // A request waits when it was at the gate in the cycle before and was not admitted (by the
    // AXI rule the same request).
    wt[RD] = arv && prev_vld[RD] && !prev_hs[RD];
    wt[WR] = awv && prev_vld[WR] && !prev_hs[WR];
    gate_x[RD] = buckets_cover(RD, cost[RD], 1'b0, wt[RD]) && ar_out_term(wt[WR] && aw_atomic);
    gate[RD] = buckets_cover(RD, cost[RD], 1'b1, wt[RD]) && ar_out_term(wt[WR] && aw_atomic);
    pres[RD] = arv && (gate[RD] || ch[RD].held);
    pres_x[RD] = arv && (gate_x[RD] || (ch[RD].held && ch[RD].exact));
    gate_x[WR] = buckets_cover(WR, cost[WR], 1'b0, wt[WR]) &&
        aw_out_term(wt[WR], wt[WR] && aw_atomic);
    gate[WR] = buckets_cover(WR, cost[WR], 1'b1, wt[WR]) &&
        aw_out_term(wt[WR], wt[WR] && aw_atomic);
    pres[WR] = awv && (gate[WR] || ch[WR].held);
    pres_x[WR] = awv && (gate_x[WR] || (ch[WR].held && ch[WR].exact));
    if (arv || awv || cnt[RD] != 0 || cnt[WR] != 0 || ch[RD].held || ch[WR].held) last_active = c;
    // +HK_QOS_DEBUG=<m>: one line per cycle of manager m's gates and buckets.
    if (debug_on)
      $display(
          "HK_QOS_DEBUG %0d mgr%0d AR v%0d r%0d gate %0d/%0d held %0d L %0d/%0d F %0d K %0d | AW v%0d r%0d gate %0d/%0d held %0d L %0d/%0d F %0d K %0d | cnt %0d/%0d",
          c,
          m,
          arv,
          arr,
          gate_x[RD],
          gate[RD],
          ch[RD].held,
          bytes_b[RD].level,
          txns_b[RD].level,
          txns_b[RD].frac,
          txns_b[RD].refill,
          awv,
          awr,
          gate_x[WR],
          gate[WR],
          ch[WR].held,
          bytes_b[WR].level,
          txns_b[WR].level,
          txns_b[WR].frac,
          txns_b[WR].refill,
          cnt[RD],
          cnt[WR]
      );
    for (int unsigned d = 0; d < 2; d++) begin
      if (vld[d] && !hs[d]) wait_cycles[d]++;
      if (vld[d] && !pres_x[d]) held_cycles[d]++;
      if (hs[d] && !pres[d] && checks) begin
        error($sformatf(
              "%s admitted in cycle %0d while the regulator's gate is closed (%s) and no request was held",
              (d == RD) ? "AR" : "AW",
              c,
              gate_why(
                  d, cost[d], aw_atomic
              )
              ));
      end
    end
    // An AW admitted now whose write is routed later: its AxQOS set waits in aw_sets.
    if (hs[WR] && wr_routed_at != c) begin
      qos_set_t q;
      adm_qos(WR, rq[WR], q.v);
      aw_sets.push_back(q);
    end
    // Presented AxQOS capture (before the state moves).
    for (int unsigned d = 0; d < 2; d++) begin
      bit [15:0] v[NH];
      if (pres[d] && !hs[d]) begin
        now_qos(d, rq[d], v);
        if (!ch[d].held) begin
          ch[d].cap   = v;
          ch[d].exact = pres_x[d];
        end else if (!ch[d].exact) begin
          for (int unsigned h = 0; h < NH; h++) ch[d].cap[h] |= v[h];
          ch[d].exact = pres_x[d];
        end
        ch[d].held = 1'b1;
      end else begin
        ch[d].held  = 1'b0;
        ch[d].exact = 1'b0;
      end
    end
    aw_atomic_q = ch[WR].held && aw_atomic;
    for (int unsigned d = 0; d < 2; d++) begin
      prev_vld[d] = vld[d];
      prev_hs[d]  = hs[d];
    end
    // Completions and counts.
    cpl[RD] = rv && rr && rlast;
    cpl[WR] = bv && br;
    // Latency monitors see the counts of this cycle.
    for (int unsigned d = 0; d < 2; d++) begin
      // LAT_EN off and every phase cleared: nothing to step (the common case, kept cheap).
      if (!lat[d][0].en && lat_off[d]) continue;
      for (int unsigned h = 0; h < NH; h++) begin
        lat[d][h].step(c, cnt[d], cpl[d], (c - rst_cycle - longint'(h)) & 64'hFFFF);
      end
      lat_off[d] = !lat[d][0].en;
    end
    // Buckets.
    bytes_b[RD].step(hs[RD], cost[RD]);
    txns_b[RD].step(hs[RD], 1);
    bytes_b[WR].step(hs[WR], cost[WR]);
    txns_b[WR].step(hs[WR], 1);
    for (int unsigned d = 0; d < 2; d++) begin
      int unsigned n;
      if (hs[d]) begin
        adm_n[d]++;
        adm_bytes[d] += 64'(cost[d]);
        if (log_on) begin
          log_c[d].push_back(c);
          log_b[d].push_back(int'(cost[d]));
        end
      end
      n = cnt[d];
      if (d == RD) n = n + (hs[RD] ? 1 : 0) + ((hs[WR] && aw_atomic) ? 1 : 0);
      else n = n + (hs[WR] ? 1 : 0);
      if (cpl[d]) begin
        if (n == 0)
          error($sformatf("%s completion with nothing outstanding", (d == RD) ? "R" : "B"));
        else n--;
      end
      if (n != cnt[d]) last_cnt_change[d] = c + 1;
      cnt[d] = n;
      if (64'(n) > max_cnt[d]) max_cnt[d] = 64'(n);
      if (relaxed[d] && (!out_en(d) || n <= lim_eff(d))) relaxed[d] = 1'b0;
      if (out_en(d) && checks) begin
        if (!relaxed[d] && n > lim_eff(d))
          error($sformatf(
                "%s outstanding count %0d above its limit %0d (cycle %0d)",
                (d == RD) ? "read" : "write",
                n,
                lim_eff(
                    d
                ),
                c
                ));
        else if (relaxed[d] && n > ceiling[d])
          error($sformatf(
                "%s outstanding count %0d above %0d after the limit was lowered to %0d (cycle %0d)",
                (d == RD) ? "read" : "write",
                n,
                ceiling[d],
                lim_eff(
                    d
                ),
                c
                ));
      end
    end
  endfunction

  function string gate_why(int unsigned d, longint cost, bit atomic);
    string s;
    s = $sformatf(
        "cost %0d, byte level %0d of %0d%s, txn level %0d of %0d%s, count %0d limit %0d%s",
        cost,
        bytes_b[d].level,
        bytes_b[d].depth,
        bytes_b[d].active() ? "" : " (off)",
        txns_b[d].level,
        txns_b[d].depth,
        txns_b[d].active() ? "" : " (off)",
        cnt[d],
        lim_eff(
            d
        ),
        out_en(
            d
        ) ? "" : " (off)"
    );
    if (d == WR && atomic) s = {s, $sformatf(", atomic: read count %0d", cnt[RD])};
    return s;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Views for the register model (an access that ran in some cycle of [a_lo, a_hi])
  // ------------------------------------------------------------------------------------------
  // The phases still alive agree on direction d's elevation state; its last change is before
  // the access.
  function bit elev_known(int unsigned d, longint unsigned a_lo);
    bit first;
    bit e;
    bit [3:0] l;
    if (!direct || lat_loose[d]) return 1'b0;
    first = 1'b1;
    for (int unsigned h = 0; h < NH; h++) begin
      if (!alive[h]) continue;
      if (lat[d][h].last_change > a_lo) return 1'b0;
      if (!first && (lat[d][h].elev != e || lat[d][h].level != l)) return 1'b0;
      e = lat[d][h].elev;
      l = lat[d][h].level;
      first = 1'b0;
    end
    return 1'b1;
  endfunction

  function int unsigned first_alive();
    for (int unsigned h = 0; h < NH; h++) if (alive[h]) return h;
    return 0;
  endfunction

  function void status_view(longint unsigned a_lo, longint unsigned a_hi, output bit [31:0] d,
                            output bit [31:0] care);
    int unsigned h;
    h = first_alive();
    d = '0;
    care = '0;
    d[hk_qos_reg_model::ST_RD_ELEV] = lat[RD][h].elev;
    d[hk_qos_reg_model::ST_WR_ELEV] = lat[WR][h].elev;
    d[hk_qos_reg_model::ST_RD_LEVEL+:4] = lat[RD][h].level;
    d[hk_qos_reg_model::ST_WR_LEVEL+:4] = lat[WR][h].level;
    if (elev_known(RD, a_lo)) begin
      care[hk_qos_reg_model::ST_RD_ELEV] = 1'b1;
      care[hk_qos_reg_model::ST_RD_LEVEL+:4] = 4'hF;
    end
    if (elev_known(WR, a_lo)) begin
      care[hk_qos_reg_model::ST_WR_ELEV] = 1'b1;
      care[hk_qos_reg_model::ST_WR_LEVEL+:4] = 4'hF;
    end
  endfunction

  function void count_view(longint unsigned a_lo, longint unsigned a_hi, output bit [31:0] d,
                           output bit [31:0] care);
    d = {8'd0, 8'(cnt[WR]), 8'd0, 8'(cnt[RD])};
    care = '0;
    if (!direct) return;
    if (last_cnt_change[RD] <= a_lo) care[7:0] = 8'hFF;
    if (last_cnt_change[WR] <= a_lo) care[23:16] = 8'hFF;
  endfunction

  // k: 0 read bytes, 1 read transactions, 2 write bytes, 3 write transactions. Known while the
  // bucket is inactive (it holds its depth) or full and idle.
  function void level_view(int unsigned k, longint unsigned a_lo, longint unsigned a_hi,
                           output bit [31:0] d, output bit [31:0] care);
    hk_qos_bucket_model b;
    int unsigned dir;
    dir = k / 2;
    b = (k % 2 == 0) ? bytes_b[dir] : txns_b[dir];
    d = 32'(b.level);
    care = '0;
    if (!direct) return;
    if (b.level == b.depth && last_active + 2 < a_lo && bytes_tol[dir] == 0 && txns_tol[dir] == 0)
      care = '1;
  endfunction

  // The AVG register of direction d read in some cycle of [a_lo, a_hi]: known (care all ones)
  // when every alive phase held one and the same value over the whole access (an AVG registered
  // inside the access may be read before or after it).
  function void avg_view(int unsigned d, longint unsigned a_lo, longint unsigned a_hi,
                         output bit [31:0] data, output bit [31:0] care);
    longint a;
    longint v;
    bit k;
    bit first;
    care  = (direct && !lat_loose[d]) ? '1 : '0;
    first = 1'b1;
    a     = 0;
    for (int unsigned h = 0; h < NH; h++) begin
      if (!alive[h]) continue;
      lat[d][h].avg_at(a_lo, a_hi, v, k);
      if (!k || (!first && v != a)) care = '0;
      if (first) a = v;
      first = 1'b0;
    end
    if (a > 64'sh7FFF_FFFF) a = 64'sh7FFF_FFFF;
    if (a < -64'sh8000_0000) a = -64'sh8000_0000;
    data = 32'(a);
  endfunction

  // QOS_STATUS start bit of direction d read in [a_lo, a_hi], last cleared by a write in
  // [clr_lo, clr_hi] (0, 0: never): 1 when every alive phase started an elevation after the
  // clear and before the read, 0 when none did near or between them; known = 0 otherwise.
  function bit start_bit(int unsigned d, longint unsigned clr_lo, longint unsigned clr_hi,
                         longint unsigned a_lo, longint unsigned a_hi, output bit known);
    int v;
    int vh;
    known = 1'b0;
    if (!direct || lat_loose[d]) begin
      known = !lat_ever[d] && !lat_loose[d];
      return 1'b0;
    end
    v = -1;
    for (int unsigned h = 0; h < NH; h++) begin
      if (!alive[h]) continue;
      vh = 0;
      foreach (lat[d][h].starts[i]) begin
        longint unsigned s;
        s = lat[d][h].starts[i];
        if (s + 2 >= clr_lo && s <= clr_hi + 2) vh = (vh == 1) ? 1 : 2;
        else if (s > clr_hi + 2 && s + 2 < a_lo) vh = 1;
        else if (s + 2 >= a_lo && s <= a_hi + 2 && vh != 1) vh = 2;
      end
      foreach (lat[d][h].pend[i]) begin
        if (lat[d][h].pend[i].start && lat[d][h].pend[i].act <= a_hi + 2 && vh != 1) vh = 2;
      end
      if (vh == 2) return 1'b0;
      if (v >= 0 && vh != v) return 1'b0;
      v = vh;
    end
    known = 1'b1;
    return v == 1;
  endfunction

  // IRQ_STATUS bit HK_IRQ_QOS from direction d, read by an access in [a_lo, a_hi], the bit last
  // cleared in [ic_lo, ic_hi] (0, 0: never): 1 when, in every alive phase, an elevation start
  // armed for the interrupt came after the clear and before the access (QoS regulator page,
  // "Interrupt": a start raises the event only while the direction's QOS_STATUS start bit is
  // clear, that is the first start after reset or after a clear of that bit, whose access
  // windows are sc_lo / sc_hi); known = 0 when that depends on timing.
  function bit irq_bit(int unsigned d, longint unsigned sc_lo[$], longint unsigned sc_hi[$],
                       longint unsigned ic_lo, longint unsigned ic_hi, longint unsigned a_lo,
                       longint unsigned a_hi, output bit known);
    int v;
    int vh;
    known = 1'b0;
    if (!direct || lat_loose[d]) begin
      known = !lat_ever[d] && !lat_loose[d];
      return 1'b0;
    end
    v = -1;
    for (int unsigned h = 0; h < NH; h++) begin
      if (!alive[h]) continue;
      vh = 0;
      foreach (lat[d][h].starts[i]) begin
        longint unsigned st;
        int arm;  // 1 armed, 0 not, 2 unknown
        st = lat[d][h].starts[i];
        if (i == 0) arm = 1;
        else begin
          longint unsigned pv;
          pv  = lat[d][h].starts[i-1];
          arm = 0;
          foreach (sc_lo[j]) begin
            if (pv + 2 < sc_lo[j] && sc_hi[j] + 2 < st) arm = 1;
            else if (arm != 1 && sc_hi[j] + 2 >= pv && sc_lo[j] <= st + 2) arm = 2;
          end
        end
        if (arm == 0) continue;
        if (st + 2 >= ic_lo && st <= ic_hi + 2) vh = (vh == 1) ? 1 : 2;
        else if (st > ic_hi + 2 && st + 2 < a_lo) vh = (arm == 1 || vh == 1) ? 1 : 2;
        else if (st + 2 >= a_lo && st <= a_hi + 2 && vh != 1) vh = 2;
      end
      foreach (lat[d][h].pend[i]) begin
        if (lat[d][h].pend[i].start && lat[d][h].pend[i].act <= a_hi + 2 && vh != 1) vh = 2;
      end
      if (vh == 2) return 1'b0;
      if (v >= 0 && vh != v) return 1'b0;
      v = vh;
    end
    known = 1'b1;
    return v == 1;
  endfunction

  // For reports: direction d's elevation state in the first alive phase.
  function bit elevated(int unsigned d);
    return lat[d][first_alive()].elev;
  endfunction

  function int unsigned n_alive();
    return $countones(alive);
  endfunction
endclass
