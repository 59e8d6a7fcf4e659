// Hickory-AXI reference model: the memory image of one subordinate, updated from the writes that
// the subordinate's monitor observed, in the order the subordinate received them.
//
// Memory semantics (the subordinate agent's, as the testbench contract states them): a write is
// applied beat by beat, strobe by strobe, when its W beat is accepted and its AW is known (W beats
// accepted before their AW are applied when the AW arrives); a read takes the data of all its
// beats at its AR handshake. The image predicts read data as the image at the AR handshake cycle.
//
// Write timing. Beat i of a write is applied in cycle max(AW handshake, handshake of W beat i):
// the monitor's t_req and t_beat[i]. Writes to one subordinate are applied in W order and do not
// interleave, so an AR in cycle T sees every earlier write in full, at most one write in part
// (a prefix of its beats), and nothing of later writes. When a write carries no per-beat stamps
// only its first beat (max(t_req, t_data)) and its last (the posting cycle) are known, and any
// prefix in between is accepted. The write in progress at an AR may be posted after the read has
// completed; a read whose data does not match is held until a write posted at this subordinate
// settles the question (the next write posted after T), or until the end of the test.
//
// Same cycle: a W beat applied in cycle T is visible to an AR handshake in cycle T
// (SAME_CYCLE_WRITE_FIRST, the default: within one edge the subordinate agent handles AW, then W,
// then AR). SAME_CYCLE_READ_FIRST and SAME_CYCLE_EITHER (accept both) can be selected. With
// SAME_CYCLE_EITHER (a port clocked faster than aclk, where two port edges can carry the same
// cycle stamp) the write in progress may also have completed in the AR's cycle and the next
// write begun in it: when the in-progress write's last beat is only maybe visible, the read
// waits for the next write too, and a prefix of it on top of the complete first is accepted.
// Lanes: a write beat writes the strobed bytes among the lanes its address and size select.
//
// Bytes have three states: known (written), unknown (touched by a write that a reset interrupted,
// or with an effect the model does not predict; never checked until rewritten), and initial
// (never written). The subordinate agent's memory returns hk_mem_model::init_byte(address) for a
// never-written byte; with init_from_agent set (the default) the image predicts that value, and
// without it (a test that preloads a memory) the image learns the value from the first settled
// read of the byte and checks it from then on.
class hk_mem_image;
  typedef enum int {
    SAME_CYCLE_WRITE_FIRST = 0,
    SAME_CYCLE_READ_FIRST  = 1,
    SAME_CYCLE_EITHER      = 2
  } same_cycle_e;

  localparam int VIS_NO = 0;
  localparam int VIS_YES = 1;
  localparam int VIS_MAYBE = 2;
  localparam int ST_NONE = 0;
  localparam int ST_PARTIAL = 1;
  localparam int ST_FULL = 2;
  // Writes kept with their undo data. A read is snapshotted in the cycle of its AR, so it needs
  // at most the newest two; the rest is margin.
  localparam int unsigned HIST_MAX = 8;

  typedef struct packed {
    bit [63:0] d;      // byte values, byte 0 at bits [7:0]
    bit [7:0]  known;  // byte value known
    bit [7:0]  unk;    // byte unknown
  } word_t;

  int unsigned sub;
  int unsigned bus_bytes;  // data bus of the subordinate port, bytes
  same_cycle_e same_cycle;
  bit init_from_agent = 1'b1;

  word_t img[bit [63:0]];  // current image, key: byte address >> 3
  word_t init_w[bit [63:0]];  // learned initial values (d and known)

  int unsigned seq_cnt;  // writes posted so far
  int unsigned hist_seq[$];  // newest writes, oldest first
  longint unsigned h_a[int unsigned];  // first beat applied
  longint unsigned h_p[int unsigned];  // last beat applied (posting cycle)
  hk_axi_txn h_t[int unsigned];  // the write as the subordinate saw it
  bit h_unknown[int unsigned];  // effect not predicted (bytes made unknown)
  word_t undo[int unsigned][bit [63:0]];  // words before the write touched them
  bit dropped_any;
  longint unsigned dropped_p;  // P of the newest write dropped from hist_seq
  hk_model_txn pend[$];  // reads a later write can still change

  longint unsigned n_writes;
  longint unsigned n_unk_read_bytes;
  longint unsigned n_learned;

  function new(int unsigned sub, int unsigned bus_bytes);
    this.sub = sub;
    this.bus_bytes = bus_bytes;
    same_cycle = SAME_CYCLE_WRITE_FIRST;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Byte and word helpers
  // ---------------------------------------------------------------------------------------------
  static function bit [63:0] expand8(bit [7:0] m);
    bit [63:0] r;
    for (int i = 0; i < 8; i++) r[8*i+:8] = {8{m[i]}};
    return r;
  endfunction

  static function bit [511:0] expand64(bit [63:0] m);
    bit [511:0] r;
    for (int i = 0; i < 64; i++) r[8*i+:8] = {8{m[i]}};
    return r;
  endfunction

  function word_t get_cur(bit [63:0] wa);
    word_t w;
    w = '0;
    if (img.exists(wa)) w = img[wa];
    return w;
  endfunction

  // Word wa as it was before the history entries from index excl on, with learned initial values.
  function word_t get_word(bit [63:0] wa, int excl);
    word_t w;
    bit [7:0] m;
    w = get_cur(wa);
    for (int j = int'(hist_seq.size()) - 1; j >= excl; j--) begin
      if (undo.exists(hist_seq[j]) && undo[hist_seq[j]].exists(wa)) w = undo[hist_seq[j]][wa];
    end
    if (init_w.exists(wa)) begin
      m = init_w[wa].known & ~w.known & ~w.unk;
      w.d = (w.d & ~expand8(m)) | (init_w[wa].d & expand8(m));
      w.known = w.known | m;
    end
    if (init_from_agent) begin
      m = ~w.known & ~w.unk;
      for (int i = 0; i < 8; i++) begin
        if (m[i]) w.d[8*i+:8] = hk_mem_model::init_byte({wa[60:0], 3'(i)});
      end
      w.known = w.known | m;
    end
    return w;
  endfunction

  // Visibility of a write beat applied in cycle c to an AR handshake in cycle t.
  function int vis(longint unsigned c, longint unsigned t);
    if (c < t) return VIS_YES;
    if (c > t) return VIS_NO;
    case (same_cycle)
      SAME_CYCLE_WRITE_FIRST: return VIS_YES;
      SAME_CYCLE_READ_FIRST: return VIS_NO;
      default: return VIS_MAYBE;
    endcase
  endfunction

  // Cycle in which beat i of write w is applied; 0 when not stamped.
  static function longint unsigned beat_cycle(hk_axi_txn w, int unsigned i);
    if (i >= w.t_beat.size()) return 0;
    return (w.t_beat[i] > w.t_req) ? w.t_beat[i] : w.t_req;
  endfunction

  // How much of write w (first beat applied in cycle a, last in cycle p) an AR in cycle t
  // sees: ST_NONE, ST_FULL, or ST_PARTIAL with a prefix of kmin..kmax beats.
  function int status(hk_axi_txn w, longint unsigned a, longint unsigned p, longint unsigned t,
                      output int unsigned kmin, output int unsigned kmax);
    int unsigned n;
    int va;
    int vp;
    int v;
    n = w.data.size();
    va = vis(a, t);
    vp = vis(p, t);
    kmin = 0;
    kmax = 0;
    if (vp == VIS_YES) begin
      kmin = n;
      kmax = n;
      return ST_FULL;
    end
    if (va == VIS_NO) return ST_NONE;
    if (w.t_beat.size() == n) begin
      // Exact: the beats visible for sure, and those that may be (same cycle, EITHER).
      for (int unsigned i = 0; i < n; i++) begin
        v = vis(beat_cycle(w, i), t);
        if (v == VIS_NO) break;
        if (v == VIS_YES) kmin = i + 1;
        kmax = i + 1;
      end
    end else begin
      kmin = (va == VIS_YES) ? 1 : 0;
      kmax = (vp == VIS_MAYBE) ? n : ((n > 0) ? n - 1 : 0);
      if (kmax < kmin) kmax = kmin;
    end
    if (kmin == n) return ST_FULL;
    if (kmax == 0) return ST_NONE;
    return ST_PARTIAL;
  endfunction

  function int hist_status(int unsigned s, longint unsigned t, output int unsigned kmin,
                           output int unsigned kmax);
    return status(h_t[s], h_a[s], h_p[s], t, kmin, kmax);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------------------------
  // Apply a write the subordinate received; p_cycle is its posting cycle, used as the cycle of
  // its last beat when the write carries no per-beat stamps. unknown_effect makes
  // the strobed bytes unknown instead of writing them (an effect the model does not predict).
  // Every read waiting for settlement is settled by this write; those are appended to settled.
  function void apply_write(hk_axi_txn t, longint unsigned p_cycle, bit unknown_effect,
                            ref hk_model_txn settled[$]);
    int unsigned s;
    longint unsigned a_cycle;
    bit [63:0] cw_a;
    word_t cw;
    bit cw_valid;
    int unsigned kmin;
    int unsigned kmax;
    int st;
    seq_cnt++;
    s = seq_cnt;
    n_writes++;
    a_cycle = (t.t_data > t.t_req) ? t.t_data : t.t_req;
    if (t.t_beat.size() == t.data.size() && t.data.size() > 0) begin
      a_cycle = beat_cycle(t, 0);
      p_cycle = beat_cycle(t, t.data.size() - 1);
    end
    cw_valid = 1'b0;
    cw_a = '0;
    cw = '0;
    for (int unsigned b = 0; b < t.data.size(); b++) begin
      bit [63:0] base;
      bit [63:0] stb;
      int unsigned lo;
      int unsigned hi;
      base = hk_burst_addr::bus_base(hk_burst_addr::beat_addr(t.addr, t.len, t.size, t.burst, b),
                                     bus_bytes);
      hk_burst_addr::beat_lanes(t.addr, t.len, t.size, t.burst, b, bus_bytes, lo, hi);
      stb = (b < t.strb.size()) ? t.strb[b] : 64'd0;
      for (int unsigned l = lo; l <= hi; l++) begin
        bit [63:0] a;
        bit [63:0] wa;
        int unsigned bi;
        if (!stb[l]) continue;
        a  = base + 64'(l);
        wa = a >> 3;
        if (!cw_valid || wa != cw_a) begin
          if (cw_valid) img[cw_a] = cw;
          cw_a = wa;
          cw = get_cur(wa);
          cw_valid = 1'b1;
          if (!(undo.exists(s) && undo[s].exists(wa))) undo[s][wa] = cw;
        end
        bi = int'(a[2:0]);
        if (unknown_effect) begin
          cw.known[bi] = 1'b0;
          cw.unk[bi]   = 1'b1;
        end else begin
          cw.d[8*bi+:8] = t.data[b][8*l+:8];
          cw.known[bi] = 1'b1;
          cw.unk[bi] = 1'b0;
        end
      end
    end
    if (cw_valid) img[cw_a] = cw;
    hist_seq.push_back(s);
    h_a[s] = a_cycle;
    h_p[s] = p_cycle;
    h_t[s] = t;
    h_unknown[s] = unknown_effect;
    while (hist_seq.size() > HIST_MAX) begin
      int unsigned old;
      old = hist_seq.pop_front();
      dropped_any = 1'b1;
      dropped_p = h_p[old];
      h_a.delete(old);
      h_p.delete(old);
      h_t.delete(old);
      h_unknown.delete(old);
      if (undo.exists(old)) undo.delete(old);
    end
    // Settle the waiting reads: this write is either the one in progress at their AR, or later.
    foreach (pend[i]) begin
      st = status(t, a_cycle, p_cycle, pend[i].t_ar_sub, kmin, kmax);
      if (st != ST_NONE && pend[i].inprog != null) begin
        pend[i].inprog2 = t;
        pend[i].inprog2_kmin = kmin;
        pend[i].inprog2_kmax = kmax;
        pend[i].inprog2_unknown = unknown_effect;
      end else if (st != ST_NONE) begin
        pend[i].inprog = t;
        pend[i].inprog_bytes = bus_bytes;
        pend[i].inprog_kmin = kmin;
        pend[i].inprog_kmax = kmax;
        pend[i].inprog_unknown = unknown_effect;
      end
      pend[i].resolved = 1'b1;
      settled.push_back(pend[i]);
    end
    pend.delete();
  endfunction

  // Make bytes unknown: the strobed bytes of a write that may or may not have landed (all bytes
  // of its burst when its beats were not observed), on a bus of wbytes bytes. The same bytes
  // become unknown in the expectation of every read still waiting for settlement: such a read
  // had its AR while a write may have been in progress at the subordinate, and when that write is
  // the one made unknown here (a subordinate port reset interrupted it after some of its W beats,
  // so its monitor never posts it), no later write can settle which prefix of it the read saw.
  function void mark_unknown_write(hk_axi_txn t, int unsigned wbytes);
    bit touched[bit [63:0]];
    if (t.data.size() == 0) begin
      for (int unsigned b = 0; b <= int'(t.len); b++) begin
        bit [63:0] ba;
        ba = hk_burst_addr::beat_addr(t.addr, t.len, t.size, t.burst, b);
        mark_unknown_bytes(ba & ~((64'd1 << t.size) - 64'd1), 64'd1 << t.size, touched);
      end
    end else begin
      for (int unsigned b = 0; b < t.data.size(); b++) begin
        bit [63:0] base;
        bit [63:0] stb;
        int unsigned lo;
        int unsigned hi;
        base = hk_burst_addr::bus_base(hk_burst_addr::beat_addr(t.addr, t.len, t.size, t.burst, b),
                                       wbytes);
        hk_burst_addr::beat_lanes(t.addr, t.len, t.size, t.burst, b, wbytes, lo, hi);
        stb = (b < t.strb.size()) ? t.strb[b] : 64'd0;
        for (int unsigned l = lo; l <= hi; l++) begin
          if (stb[l]) mark_unknown_bytes(base + 64'(l), 64'd1, touched);
        end
      end
    end
    foreach (pend[i]) unknown_in_read(pend[i], touched);
  endfunction

  function void mark_unknown_bytes(bit [63:0] a, bit [63:0] n, ref bit touched[bit [63:0]]);
    word_t w;
    for (bit [63:0] i = 0; i < n; i++) begin
      bit [63:0] x;
      x = a + i;
      w = get_cur(x >> 3);
      w.known[x[2:0]] = 1'b0;
      w.unk[x[2:0]] = 1'b1;
      img[x>>3] = w;
      touched[x] = 1'b1;
    end
  endfunction

  // The bytes of set touched become unknown in the expectation of read r.
  function void unknown_in_read(hk_model_txn r, ref bit touched[bit [63:0]]);
    for (int unsigned b = 0; b < r.exp_care.size(); b++) begin
      for (int unsigned l = 0; l < r.lane_bytes; l++) begin
        if (!r.exp_care[b][l] || !touched.exists(r.exp_addr0[b] + 64'(l))) continue;
        r.exp_known[b][l] = 1'b0;
        r.exp_unk[b][l]   = 1'b1;
      end
    end
  endfunction

  // A DUT reset: writes in flight are forgotten by the caller (after marking their bytes
  // unknown); the history and the waiting reads go.
  function void clear_history(ref hk_model_txn dropped[$]);
    foreach (pend[i]) dropped.push_back(pend[i]);
    pend.delete();
    hist_seq.delete();
    h_a.delete();
    h_p.delete();
    h_t.delete();
    h_unknown.delete();
    undo.delete();
    dropped_any = 1'b0;
  endfunction

  // End of test: no write can come any more, every waiting read is settled as it stands.
  function void settle_all(ref hk_model_txn settled[$]);
    foreach (pend[i]) begin
      pend[i].resolved = 1'b1;
      settled.push_back(pend[i]);
    end
    pend.delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------------------------
  // Expected data of a read whose AR handshake at this subordinate is in cycle t, on lanes of a
  // bus of lane_bytes bytes (the manager port, where the data is checked).
  function void snapshot(hk_model_txn r, bit [63:0] addr, bit [7:0] len, bit [2:0] size,
                         bit [1:0] burst, int unsigned lane_bytes, longint unsigned t);
    int i;
    int excl;
    int unsigned kmin;
    int unsigned kmax;
    bit [63:0] cw_a;
    word_t cw;
    bit cw_valid;
    r.t_ar_sub = t;
    r.lane_bytes = lane_bytes;
    r.snapped = 1'b1;
    r.resolved = 1'b0;
    r.inprog = null;
    r.inprog2 = null;
    i = int'(hist_seq.size()) - 1;
    while (i >= 0 && hist_status(hist_seq[i], t, kmin, kmax) == ST_NONE) i--;
    excl = i + 1;
    if (excl < int'(hist_seq.size())) r.resolved = 1'b1;
    if (i >= 0) begin
      if (hist_status(hist_seq[i], t, kmin, kmax) == ST_PARTIAL) begin
        excl = i;
        r.inprog = h_t[hist_seq[i]];
        r.inprog_bytes = bus_bytes;
        r.inprog_kmin = kmin;
        r.inprog_kmax = kmax;
        r.inprog_unknown = h_unknown[hist_seq[i]];
        // Its last beat only maybe visible: the next write, not posted yet, may have begun in
        // the same cycle (it settles the read).
        r.resolved = (kmax < h_t[hist_seq[i]].data.size()) || (i + 1 < int'(hist_seq.size()));
      end
    end else if (dropped_any && vis(dropped_p, t) != VIS_YES) begin
      r.snap_bad = 1'b1;
    end
    cw_valid = 1'b0;
    cw_a = '0;
    cw = '0;
    r.exp_d.delete();
    r.exp_known.delete();
    r.exp_unk.delete();
    r.exp_care.delete();
    r.exp_addr0.delete();
    for (int unsigned b = 0; b <= int'(len); b++) begin
      bit [63:0] ba;
      bit [63:0] base;
      int unsigned lo;
      int unsigned hi;
      bit [511:0] ed;
      bit [63:0] ek;
      bit [63:0] eu;
      bit [63:0] ec;
      ba = hk_burst_addr::beat_addr(addr, len, size, burst, b);
      hk_burst_addr::beat_lanes(addr, len, size, burst, b, lane_bytes, lo, hi);
      base = hk_burst_addr::bus_base(ba, lane_bytes);
      ed   = '0;
      ek   = '0;
      eu   = '0;
      ec   = '0;
      for (int unsigned l = lo; l <= hi; l++) begin
        bit [63:0] a;
        bit [63:0] wa;
        int unsigned bi;
        a  = base + 64'(l);
        wa = a >> 3;
        if (!cw_valid || wa != cw_a) begin
          cw = get_word(wa, excl);
          cw_a = wa;
          cw_valid = 1'b1;
        end
        bi = int'(a[2:0]);
        ec[l] = 1'b1;
        if (cw.known[bi]) begin
          ek[l] = 1'b1;
          ed[8*l+:8] = cw.d[8*bi+:8];
        end
        if (cw.unk[bi]) eu[l] = 1'b1;
      end
      r.exp_d.push_back(ed);
      r.exp_known.push_back(ek);
      r.exp_unk.push_back(eu);
      r.exp_care.push_back(ec);
      r.exp_addr0.push_back(base);
    end
    if (r.resolved) return;
    // Reads already checked need no settlement; they leave from the front (reads complete
    // roughly in order), so a phase without writes does not accumulate them.
    while (pend.size() > 0 && pend[0].data_checked) void'(pend.pop_front());
    pend.push_back(r);
  endfunction

  // First known lane whose data differs, over the first nb beats. Returns 1 on a mismatch.
  static function bit first_diff(ref bit [511:0] ed[$], ref bit [63:0] ek[$], ref bit [63:0] ec[$],
                                 hk_axi_txn rsp, int unsigned nb, output int unsigned mb,
                                 output int unsigned ml, output int unsigned nbad);
    bit found;
    found = 1'b0;
    mb = 0;
    ml = 0;
    nbad = 0;
    for (int unsigned b = 0; b < nb; b++) begin
      bit [511:0] diff;
      bit [ 63:0] m;
      m = ek[b] & ec[b];
      diff = (rsp.data[b] ^ ed[b]) & expand64(m);
      if (diff == '0) continue;
      for (int unsigned l = 0; l < 64; l++) begin
        if (diff[8*l+:8] != 8'd0) begin
          nbad++;
          if (!found) begin
            found = 1'b1;
            mb = b;
            ml = l;
          end
        end
      end
    end
    return found;
  endfunction

  // Compare the read data of rsp with the expectation of r. Returns 1 when the data matches;
  // msg explains a mismatch. learn: record the initial values of never-written bytes (only for
  // settled reads).
  function bit check_read(hk_model_txn r, hk_axi_txn rsp, bit learn, output string msg);
    bit [511:0] ed[$];
    bit [63:0] ek[$];
    bit [63:0] touched[$];
    int unsigned nb;
    int unsigned kmin;
    int unsigned kmax;
    int unsigned k_ok;
    bit ok;
    int unsigned mb;
    int unsigned ml;
    int unsigned nbad;
    int unsigned pos[bit [63:0]][$];
    msg = "";
    nb  = (rsp.data.size() < r.exp_d.size()) ? rsp.data.size() : r.exp_d.size();
    ed  = r.exp_d;
    ek  = r.exp_known;
    for (int unsigned b = 0; b < nb; b++) begin
      touched.push_back(64'd0);
      n_unk_read_bytes += $countones(r.exp_care[b] & r.exp_unk[b]);
    end
    kmin = 0;
    kmax = 0;
    if (r.inprog != null) begin
      kmin = r.inprog_kmin;
      kmax = r.inprog_kmax;
      for (int unsigned b = 0; b < nb; b++) begin
        for (int unsigned l = 0; l < r.lane_bytes; l++) begin
          if (r.exp_care[b][l]) pos[r.exp_addr0[b]+64'(l)].push_back(b * 64 + l);
        end
      end
    end
    ok   = 1'b0;
    k_ok = 0;
    if (kmin == 0) ok = !first_diff(ed, ek, r.exp_care, rsp, nb, mb, ml, nbad);
    for (int unsigned k = 1; !ok && k <= kmax; k++) begin
      apply_overlay(r, k - 1, pos, ed, ek, touched);
      if (k >= kmin) begin
        ok = !first_diff(ed, ek, r.exp_care, rsp, nb, mb, ml, nbad);
        if (ok) k_ok = k;
      end
    end
    if (!ok && r.inprog2 != null && kmax == r.inprog.data.size()) begin
      // The first in-progress write complete (the loop above applied all its beats), and a
      // prefix of the next one.
      hk_axi_txn w1;
      int unsigned b1;
      bit u1;
      w1 = r.inprog;
      b1 = r.inprog_bytes;
      u1 = r.inprog_unknown;
      r.inprog = r.inprog2;
      r.inprog_unknown = r.inprog2_unknown;
      for (int unsigned k = 1; !ok && k <= r.inprog2_kmax; k++) begin
        apply_overlay(r, k - 1, pos, ed, ek, touched);
        if (k >= r.inprog2_kmin) begin
          ok = !first_diff(ed, ek, r.exp_care, rsp, nb, mb, ml, nbad);
          if (ok) k_ok = k;
        end
      end
      if (ok && learn) begin
        for (int unsigned k = k_ok; k < r.inprog.data.size(); k++) begin
          apply_overlay(r, k, pos, ed, ek, touched);
        end
      end
      r.inprog = w1;
      r.inprog_bytes = b1;
      r.inprog_unknown = u1;
      if (ok) k_ok = r.inprog.data.size();
      if (!ok) begin
        ed = r.exp_d;
        ek = r.exp_known;
        for (int unsigned k = 0; k < kmax; k++) apply_overlay(r, k, pos, ed, ek, touched);
      end
    end
    if (!ok) begin
      void'(first_diff(ed, ek, r.exp_care, rsp, nb, mb, ml, nbad));
      msg = $sformatf(
          {
            "read data differs from the memory image at the AR handshake (cycle %0d):",
            " beat %0d lane %0d (address 0x%0h) expected 0x%02h, got 0x%02h;",
            " %0d bytes differ"
          },
          r.t_ar_sub,
          mb,
          ml,
          r.exp_addr0[mb] + 64'(ml),
          ed[mb][8*ml+:8],
          rsp.data[mb][8*ml+:8],
          nbad
      );
      if (r.inprog != null) begin
        msg = {
          msg,
          $sformatf(
              {
                "; a write to address 0x%0h was in progress, none of its",
                " prefixes of %0d to %0d beats matches"
              },
              r.inprog.addr,
              kmin,
              kmax
          )
        };
      end
      return 1'b0;
    end
    if (!learn) return 1'b1;
    // Lanes the in-progress write touches in any of its beats are not learned.
    if (r.inprog != null) begin
      for (int unsigned k = k_ok; k < r.inprog.data.size(); k++) begin
        apply_overlay(r, k, pos, ed, ek, touched);
      end
    end
    for (int unsigned b = 0; b < nb; b++) begin
      bit [63:0] m;
      m = r.exp_care[b] & ~r.exp_known[b] & ~r.exp_unk[b] & ~touched[b];
      if (m == 64'd0) continue;
      for (int unsigned l = 0; l < 64; l++) begin
        if (m[l] && !learn_byte(r.exp_addr0[b] + 64'(l), rsp.data[b][8*l+:8])) begin
          msg = $sformatf(
              {
                "read of never-written address 0x%0h returned 0x%02h, an earlier",
                " read returned a different value"
              },
              r.exp_addr0[b] + 64'(l),
              rsp.data[b][8*l+:8]
          );
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Apply beat wb of the in-progress write of r onto the expectation.
  function void apply_overlay(hk_model_txn r, int unsigned wb, ref int unsigned pos[bit [63:0]][$],
                              ref bit [511:0] ed[$], ref bit [63:0] ek[$],
                              ref bit [63:0] touched[$]);
    hk_axi_txn w;
    bit [63:0] base;
    bit [63:0] stb;
    int unsigned lo;
    int unsigned hi;
    w = r.inprog;
    if (wb >= w.data.size()) return;
    base = hk_burst_addr::bus_base(hk_burst_addr::beat_addr(w.addr, w.len, w.size, w.burst, wb),
                                   r.inprog_bytes);
    hk_burst_addr::beat_lanes(w.addr, w.len, w.size, w.burst, wb, r.inprog_bytes, lo, hi);
    stb = (wb < w.strb.size()) ? w.strb[wb] : 64'd0;
    for (int unsigned l = lo; l <= hi; l++) begin
      bit [63:0] a;
      if (!stb[l]) continue;
      a = base + 64'(l);
      if (!pos.exists(a)) continue;
      foreach (pos[a][j]) begin
        int unsigned b;
        int unsigned rl;
        b = pos[a][j] / 64;
        rl = pos[a][j] % 64;
        touched[b][rl] = 1'b1;
        if (r.inprog_unknown) begin
          ek[b][rl] = 1'b0;
        end else begin
          ed[b][8*rl+:8] = w.data[wb][8*l+:8];
          ek[b][rl] = 1'b1;
        end
      end
    end
  endfunction

  // Record the initial value of a never-written byte; 0 when a different value was learned.
  function bit learn_byte(bit [63:0] a, bit [7:0] v);
    word_t w;
    bit [63:0] wa;
    int unsigned bi;
    wa = a >> 3;
    bi = int'(a[2:0]);
    w  = '0;
    if (init_w.exists(wa)) w = init_w[wa];
    if (w.known[bi]) return (w.d[8*bi+:8] == v);
    w.d[8*bi+:8] = v;
    w.known[bi]  = 1'b1;
    init_w[wa]   = w;
    n_learned++;
    return 1'b1;
  endfunction
endclass
