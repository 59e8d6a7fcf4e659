// Hickory-AXI reference model: the exclusive-access state of one subordinate, written from the
// AMBA AXI protocol specification, chapter "Exclusive accesses", and the exclusive monitor's
// unit page. Two kinds:
// - native (the subordinate has its own monitor, HK_SUB_NATIVE_EXCL): the rules of the
//   subordinate agent (hk_axi_sub_exatom) predicted from the subordinate port: one monitor per
//   AXI ID at the port, set by an exclusive read at its AR handshake, checked by an exclusive
//   write at its AW handshake (same address, size and length), cleared by every performed write
//   whose footprint overlaps it, at its AW handshake;
// - fabric (the crossbar's exclusive monitor stands in front of the subordinate; its unit
//   page, "Exclusive monitor"): HK_EXCL_MONITORS monitors keyed by {manager index, manager ID}.
//   A legal exclusive read arms, at its AR, the monitor whose record holds its key, else the
//   lowest-numbered unarmed one without a record, else the lowest-numbered unarmed one, else
//   (replacement) the first at or after a round-robin pointer that was armed at least PROT
//   cycles ago (the pointer moves past it); a cleared monitor keeps its record. An error
//   response on its R beats clears that monitor again. An exclusive
//   write passes only while its key's monitor is valid with the same start address and number
//   of bytes; a passing exclusive write and every other forwarded write clear each monitor whose
//   range their footprint overlaps; a failing exclusive write clears nothing and is not
//   forwarded (the subordinate node page, "Ordering rules of the node": the monitor drains its
//   W beats and answers its B with OKAY itself).
//   Where HK_SUB_EXCL_NONE[s] = 1 there is no monitor (hk_exatom_model passes exclusives on as
//   normal accesses).
// Liveness rule (exclusive monitor page, "Liveness rule"): a write that would pass fails while
// another pair's monitor is armed, overlaps it, was armed less than HOLD cycles ago and has a
// greater failure level. The level depends on decisions the port does not show in time, so the
// model accepts a failure that the rule can explain (liveness_maybe) and does not predict one;
// the bound it gives is checked by the tests that spin (excl_spin_fair, exatom_pairs).
// A parked exclusive read arms as not armed when a write ordered after its order point (its
// arrival at the unit) overlapped it; the model sees the port, so an arm with an overlapping
// write at the port since the read's AR at its manager is marked doubtful (f_maybe).
// Replaced monitors: the monitor decides at its own order points, above the subordinate port,
// and the scoreboard sees the subordinate port; an exclusive read that replaces a monitor after
// an exclusive write of that monitor was decided may reach the port first. A replaced monitor is
// kept as a shadow (cleared by writes like a monitor, with the cycle of its replacement) so
// that the decision of such a write is known to be undecidable from the port (fab_pass_maybe).
// Order. Native: events come in the order the scoreboard receives them from the subordinate
// port's monitor (reads at their AR handshake, writes at their last W beat, never before their
// AW), while a write acts at its AW handshake; so the state is kept as intervals in cycles (a
// monitor set in cycle f and cleared in cycle t is valid for an AW in cycles f+1 .. t; an AW is
// handled before an AR of the same cycle), and a write reported late still closes exactly the
// intervals it closed. Fabric: the monitor forwards an exclusive read only when no write is in
// flight below it and an exclusive write only when no write is in flight, so the order at the
// subordinate port is its order and the scoreboard receives the events in that order; the
// fabric monitors are kept as the unit's slots, in that order.
class hk_excl_model;
  typedef struct {
    longint unsigned from;  // set in this cycle
    longint unsigned upto;  // cleared in this cycle (valid while open)
    bit open;
    bit [63:0] addr;
    bit [2:0] size;
    bit [7:0] len;
    bit [63:0] lo;
    bit [63:0] hi;
  } iv_t;
  localparam int unsigned KEEP = 8;  // intervals kept per key

  int unsigned sub;
  bit native;
  int unsigned n_mon;

  // Native: intervals per fabric ID.
  iv_t ivs[int unsigned][$];
  // Fabric: the monitors, and the replacement pointer.
  bit f_v[];
  int unsigned f_key[];
  bit [63:0] f_start[];
  bit [63:0] f_end[];
  int unsigned f_ptr;
  // Shadows of replaced monitors (newest last).
  typedef struct {
    int unsigned key;
    bit [63:0] start;
    bit [63:0] fin;
    longint unsigned cycle;
    bit any_time;  // an ambiguous replacement: its key's write may pass whenever it comes
  } shadow_t;
  localparam int unsigned SHADOWS = 16;
  shadow_t f_shadow[$];
  // Monitor records (kept when a monitor is cleared), arm cycles, doubtful arms.
  bit f_rec[];
  longint unsigned f_arm_c[];
  bit f_maybe[];
  // Forwarded writes as the port showed them (range, cycle), for doubtful arms.
  typedef struct {
    bit [63:0] lo;
    bit [63:0] hi;
    longint unsigned c;
  } wrec_t;
  wrec_t f_wr_hist[$];
  localparam int unsigned WR_HIST = 64;
  // The monitor's parameters PROT and HOLD (exclusive monitor page, "Parameters": 512 cycles in
  // both configurations), and the cycles by which an arm seen at the port may differ from the
  // unit's.
  localparam longint unsigned PROT = 512;
  localparam longint unsigned HOLD = 512;
  localparam longint unsigned SLACK = 16;
  longint unsigned n_live;  // failures accepted under the liveness rule
  longint unsigned n_doubt;  // failures accepted for a doubtful arm
  // Cycle of the last arm of each key (a monitor armed after a manager's exclusive write was
  // accepted at its port cannot be told apart from one armed before).
  longint unsigned f_armed_at[int unsigned];

  longint unsigned n_set;
  longint unsigned n_clear;
  longint unsigned n_evict;
  bit debug;  // +HK_EXCL_DEBUG: one line per fabric monitor event

  function new(int unsigned sub, bit native, int unsigned n_mon);
    this.sub = sub;
    this.native = native;
    this.n_mon = (n_mon == 0) ? 1 : n_mon;
    debug = $test$plusargs("HK_EXCL_DEBUG");
    f_v = new[this.n_mon];
    f_key = new[this.n_mon];
    f_start = new[this.n_mon];
    f_end = new[this.n_mon];
    f_rec = new[this.n_mon];
    f_arm_c = new[this.n_mon];
    f_maybe = new[this.n_mon];
    reset();
  endfunction

  static function int unsigned fab_key(int unsigned mgr, bit [15:0] id);
    return (mgr << 16) | int'(id);
  endfunction

  // Footprint of a burst: first and last byte it may address (the exclusive monitor's unit
  // page, "Writes and overlap").
  static function void footprint(bit [63:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                                 output bit [63:0] lo, output bit [63:0] hi);
    bit [63:0] nb;
    bit [63:0] total;
    nb = 64'd1 << size;
    total = nb * (64'(len) + 64'd1);
    if (burst == 2'b00) begin
      lo = addr & ~(nb - 64'd1);
      hi = lo + nb - 64'd1;
    end else if (burst == 2'b10) begin
      lo = addr & ~(total - 64'd1);
      hi = lo + total - 64'd1;
    end else begin
      lo = addr & ~(nb - 64'd1);
      hi = lo + total - 64'd1;
    end
  endfunction

  // AMBA AXI rules for an exclusive access: total bytes a power of two up to 128, 1, 2, 4, 8
  // or 16 beats, address aligned to the total, no FIXED burst of more than one beat.
  static function bit excl_legal(hk_axi_txn t);
    int unsigned nb;
    int unsigned total;
    nb = int'(t.len) + 1;
    total = nb << t.size;
    if (nb != 1 && nb != 2 && nb != 4 && nb != 8 && nb != 16) return 1'b0;
    if (total > 128 || (total & (total - 1)) != 0) return 1'b0;
    if ((t.addr & 64'(total - 1)) != 0) return 1'b0;
    if (t.burst == 2'b00 && nb > 1) return 1'b0;
    return 1'b1;
  endfunction

  function void reset();
    ivs.delete();
    foreach (f_v[i]) begin
      f_v[i] = 1'b0;
      f_rec[i] = 1'b0;
      f_maybe[i] = 1'b0;
      f_arm_c[i] = 0;
    end
    f_wr_hist.delete();
    f_ptr = 0;
    f_defer.delete();
    f_shadow.delete();
    f_armed_at.delete();
    f_darm.delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Native
  // ---------------------------------------------------------------------------------------------
  // An exclusive read of fabric ID k reached the subordinate in cycle c: a new exclusive read of
  // the same ID moves its monitor.
  function void excl_read(int unsigned k, hk_axi_txn t, longint unsigned c);
    iv_t v;
    n_set++;
    if (ivs.exists(k)) begin
      foreach (ivs[k][i]) begin
        if (ivs[k][i].from < c && (ivs[k][i].open || ivs[k][i].upto > c)) begin
          ivs[k][i].open = 1'b0;
          ivs[k][i].upto = c;
        end
      end
    end
    v.from = c;
    v.upto = 0;
    v.open = 1'b1;
    v.addr = t.addr;
    v.size = t.size;
    v.len  = t.len;
    footprint(t.addr, t.len, t.size, t.burst, v.lo, v.hi);
    ivs[k].push_back(v);
    while (ivs[k].size() > KEEP) void'(ivs[k].pop_front());
  endfunction

  // The monitor of fabric ID k is valid for an AW of t in cycle c with the same address, size
  // and length.
  function bit native_pass(int unsigned k, hk_axi_txn t, longint unsigned c);
    if (!ivs.exists(k)) return 1'b0;
    foreach (ivs[k][i]) begin
      iv_t v;
      v = ivs[k][i];
      if (v.addr != t.addr || v.size != t.size || v.len != t.len) continue;
      if (v.from < c && (v.open || v.upto >= c)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A performed write t with its AW in cycle c clears every native monitor it overlaps.
  function void native_write(hk_axi_txn t, longint unsigned c);
    bit [63:0] lo;
    bit [63:0] hi;
    footprint(t.addr, t.len, t.size, t.burst, lo, hi);
    foreach (ivs[k]) begin
      foreach (ivs[k][i]) begin
        if (ivs[k][i].from < c && (ivs[k][i].open || ivs[k][i].upto > c) && lo <= ivs[k][i].hi &&
            ivs[k][i].lo <= hi) begin
          ivs[k][i].open = 1'b0;
          ivs[k][i].upto = c;
          n_clear++;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Fabric
  // ---------------------------------------------------------------------------------------------
  // Exclusive reads whose arm waits (see fab_arm): key, read, since, port cycle.
  typedef struct {
    int unsigned k;
    hk_axi_txn t;
    longint unsigned since;
    longint unsigned c;
  } darm_t;
  darm_t f_darm[$];
  longint unsigned n_darm;  // arms that waited for a write reported after them

  // The monitor a legal exclusive read of key k arms by the page's rules 1 and 2 (its pair's
  // record, else the lowest unarmed one without a record, else the lowest unarmed one); -1 when
  // every monitor is armed.
  protected function int free_slot(int unsigned k);
    int slot;
    slot = -1;
    foreach (f_v[i]) if (slot < 0 && f_rec[i] && f_key[i] == k) slot = i;
    foreach (f_v[i]) if (slot < 0 && !f_v[i] && !f_rec[i]) slot = i;
    foreach (f_v[i]) if (slot < 0 && !f_v[i]) slot = i;
    return slot;
  endfunction

  // A legal exclusive read of key k arms a monitor; returns its index (-1: not legal, nothing
  // armed; 0 for an arm that waits, below).
  // Order at the port: the unit forwards an exclusive read while writes that do not overlap it
  // are in flight (exclusive monitor page, "Exclusive read"), and the port's monitor reports a
  // write at its last W beat, so a write whose AW reached the port before the read, and whose
  // clear (in the unit, before the read's forward) freed the monitor the read took, may be
  // reported after the read. When every monitor is armed and none is past its protection (the
  // unit would have parked the read), the arm waits for such a write: the next clear reported
  // with an AW before the read's handshake that frees a monitor lets it arm there. If the
  // read's own pair decides an exclusive write first, the read replaces the oldest monitor,
  // whose pair's write may then pass at any time (an ambiguous replacement, as below); an arm
  // still waiting at the end of the test is an error (a read forwarded while every monitor was
  // protected: the page parks it).
  function int fab_arm(int unsigned k, hk_axi_txn t, longint unsigned since = 0);
    int slot;
    longint unsigned now;
    if (!excl_legal(t)) return -1;
    resolve_darm(1'b0);
    n_set++;
    now  = hk_dv_cfg::cycle();
    slot = free_slot(k);
    if (slot < 0) begin
      bit past;
      past = 1'b0;
      foreach (f_v[i]) if (now - f_arm_c[i] >= PROT) past = 1'b1;
      if (!past) begin
        darm_t d;
        d.k = k;
        d.t = t;
        d.since = since;
        d.c = t.t_req;
        f_darm.push_back(d);
        n_darm++;
        if (debug)
          $display(
              "HK_EXCL %0d sub %0d arm key 0x%0h waits (every monitor protected)",
              hk_dv_cfg::cycle(),
              sub,
              k
          );
        return 0;
      end
    end
    return arm_at(k, t, since, slot, 1'b0);
  endfunction

  // The waiting arms: each takes a monitor freed meanwhile; with forced, one that finds none
  // replaces (arm_at with slot -1). forced_k: only the waiting arm of that pair is forced.
  function void resolve_darm(bit forced, int forced_k = -1);
    while (f_darm.size() > 0) begin
      int slot;
      bit f;
      slot = free_slot(f_darm[0].k);
      f = forced && (forced_k < 0 || int'(f_darm[0].k) == forced_k);
      if (slot < 0 && !f) return;
      void'(arm_at(f_darm[0].k, f_darm[0].t, f_darm[0].since, slot, slot < 0));
      void'(f_darm.pop_front());
    end
  endfunction

  // Arms monitor slot for key k (slot -1: by replacement; forced: the replacement of a read
  // that waited, ambiguous).
  protected function int arm_at(int unsigned k, hk_axi_txn t, longint unsigned since, int slot,
                                bit forced);
    longint unsigned now;
    bit [63:0] e;
    now = hk_dv_cfg::cycle();
    if (slot < 0) begin
      shadow_t sh;
      int best;
      int unsigned n_cand;
      // Replacement: the first monitor at or after the pointer that is not protected; the read
      // was forwarded, so one was. A monitor is protected for at least PROT and fewer than
      // PROT + 64 cycles after its arm (exclusive monitor page, "Monitor state": 32-cycle age
      // ticks of a free-running prescaler), so one armed fewer than PROT cycles before this
      // read, as the port shows both, is taken as protected and passed over, and the first other
      // one is replaced. The port shows the unit's arms within SLACK cycles: a monitor aged
      // within SLACK of PROT, or below PROT + 64 + SLACK, may have been decided either way;
      // when such a monitor and another candidate compete, the choice is ambiguous and the
      // chosen monitor's key is kept as a shadow whose write may pass at any time.
      best   = -1;
      n_cand = 0;
      for (int unsigned j = 0; j < n_mon; j++) begin
        int unsigned i;
        longint unsigned d;
        i = (f_ptr + j) % n_mon;
        d = now - f_arm_c[i];
        if (slot < 0 && d >= PROT) slot = int'(i);
        if (d + SLACK >= PROT) n_cand++;
        if (best < 0 || f_arm_c[i] < f_arm_c[best]) best = int'(i);
      end
      if (slot < 0) slot = best;
      sh.any_time = forced || (n_cand > 1 && now - f_arm_c[slot] < PROT + 64 + SLACK);
      f_ptr = (int'(slot) + 1) % n_mon;
      n_evict++;
      sh.key   = f_key[slot];
      sh.start = f_start[slot];
      sh.fin   = f_end[slot];
      sh.cycle = now;
      f_shadow.push_back(sh);
      while (f_shadow.size() > SHADOWS) void'(f_shadow.pop_front());
    end
    // Doubtful: a write overlapping the read reached the port after the read was sent.
    e = t.addr + (64'(t.len) + 64'd1 << t.size) - 64'd1;
    f_maybe[slot] = 1'b0;
    foreach (f_wr_hist[i])
    if (since != 0 && f_wr_hist[i].c >= since && f_wr_hist[i].lo <= e && t.addr <= f_wr_hist[i].hi)
      f_maybe[slot] = 1'b1;
    if (f_rec[slot] && f_key[slot] != k) defer_end_key(f_key[slot]);
    // A replaced monitor and a re-armed one end their keys' deferred failures.
    if (f_v[slot]) defer_end_key(f_key[slot]);
    defer_end_key(k);
    // A re-arm of a key ends the shadow of its replaced monitor.
    for (int i = int'(f_shadow.size()) - 1; i >= 0; i--)
    if (f_shadow[i].key == k) f_shadow.delete(i);
    f_armed_at[k] = hk_dv_cfg::cycle();
    f_v[slot] = 1'b1;
    f_rec[slot] = 1'b1;
    f_arm_c[slot] = now;
    f_key[slot] = k;
    f_start[slot] = t.addr;
    f_end[slot] = t.addr + (64'(t.len) + 64'd1 << t.size) - 64'd1;
    if (debug)
      $display(
          "HK_EXCL %0d sub %0d arm key 0x%0h slot %0d [0x%0h, 0x%0h] ptr %0d",
          hk_dv_cfg::cycle(),
          sub,
          k,
          slot,
          f_start[slot],
          f_end[slot],
          f_ptr
      );
    return slot;
  endfunction

  // An error response to the exclusive read of key k: the monitor it armed is cleared.
  function void fab_read_error(int unsigned k);
    if (debug) $display("HK_EXCL %0d sub %0d read error key 0x%0h", hk_dv_cfg::cycle(), sub, k);
    foreach (f_v[i]) if (f_v[i] && f_key[i] == k) f_v[i] = 1'b0;
    defer_end_key(k);
  endfunction

  // Decision on an exclusive write of key k.
  function bit fab_pass(int unsigned k, hk_axi_txn t);
    bit [63:0] e;
    resolve_darm(1'b0);
    foreach (f_darm[i]) if (f_darm[i].k == k) resolve_darm(1'b1, int'(k));
    if (!excl_legal(t)) return 1'b0;
    e = t.addr + (64'(t.len) + 64'd1 << t.size) - 64'd1;
    foreach (f_v[i]) begin
      if (f_v[i] && f_key[i] == k && f_start[i] == t.addr && f_end[i] == e) begin
        if (debug)
          $display("HK_EXCL %0d sub %0d pass key 0x%0h slot %0d", hk_dv_cfg::cycle(), sub, k, i);
        return 1'b1;
      end
    end
    if (debug)
      $display("HK_EXCL %0d sub %0d fail key 0x%0h addr 0x%0h", hk_dv_cfg::cycle(), sub, k, t.addr);
    return 1'b0;
  endfunction

  // An exclusive write of key k that the model fails was forwarded to the subordinate: 1 when
  // the monitor that would have passed it was replaced after cycle since (the write's AW at its
  // manager port), so that the monitor may have decided it before the replacement.
  function bit fab_pass_maybe(int unsigned k, hk_axi_txn t, longint unsigned since);
    bit [63:0] e;
    if (!excl_legal(t)) return 1'b0;
    e = t.addr + (64'(t.len) + 64'd1 << t.size) - 64'd1;
    foreach (f_shadow[i]) begin
      if (f_shadow[i].key == k && f_shadow[i].start == t.addr && f_shadow[i].fin == e &&
          (f_shadow[i].cycle > since || f_shadow[i].any_time))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Exclusive writes that the monitor answered itself (failed, not forwarded) while this model
  // still had their monitor set: the clear that failed them may be a write forwarded before
  // their decision that the subordinate port has not shown yet. Each waits for a clear, a
  // replacement or an error of its monitor; one left at the end is a wrong failure.
  typedef struct {
    int unsigned key;
    bit [63:0] start;
    bit [63:0] fin;
    string what;
  } defer_t;
  defer_t f_defer[$];

  function void defer_fail(int unsigned k, hk_axi_txn t, string what);
    defer_t d;
    d.key   = k;
    d.start = t.addr;
    d.fin   = t.addr + (64'(t.len) + 64'd1 << t.size) - 64'd1;
    d.what  = what;
    f_defer.push_back(d);
  endfunction

  // The monitor of key k no longer holds: the deferred failures of k are explained.
  protected function void defer_end_key(int unsigned k);
    for (int i = int'(f_defer.size()) - 1; i >= 0; i--) if (f_defer[i].key == k) f_defer.delete(i);
  endfunction

  protected function void defer_end_range(bit [63:0] lo, bit [63:0] hi);
    for (int i = int'(f_defer.size()) - 1; i >= 0; i--)
    if (lo <= f_defer[i].fin && f_defer[i].start <= hi) f_defer.delete(i);
  endfunction

  // The liveness rule may have failed an exclusive write of key k over [t]: another pair's
  // armed monitor overlaps it and was armed less than HOLD cycles ago (with SLACK).
  function bit liveness_maybe(int unsigned k, hk_axi_txn t);
    bit [63:0] e;
    longint unsigned now;
    now = hk_dv_cfg::cycle();
    e   = t.addr + (64'(t.len) + 64'd1 << t.size) - 64'd1;
    foreach (f_v[i])
    if (f_v[i] && f_key[i] != k && f_start[i] <= e && t.addr <= f_end[i] &&
        now - f_arm_c[i] < HOLD + SLACK)
      return 1'b1;
    // The other pair may have been cleared since (by the write that succeeded over it).
    foreach (f_v[i])
    if (f_rec[i] && f_key[i] != k && f_start[i] <= e && t.addr <= f_end[i] &&
        now - f_arm_c[i] < HOLD + SLACK)
      return 1'b1;
    return 1'b0;
  endfunction

  // The monitor of key k was armed doubtfully (a parked read may have been marked lost).
  function bit doubtful(int unsigned k);
    foreach (f_v[i]) if (f_rec[i] && f_key[i] == k && f_maybe[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Cycle of the last arm of key k (0: never armed).
  function longint unsigned armed_at(int unsigned k);
    return f_armed_at.exists(k) ? f_armed_at[k] : 0;
  endfunction

  // A forwarded write (not a failing exclusive one) clears every monitor it overlaps: t is the
  // write as it passes the monitor (the fabric request).
  function void fab_write(hk_axi_txn t);
    bit [63:0] lo;
    bit [63:0] hi;
    footprint(t.addr, t.len, t.size, t.burst, lo, hi);
    fab_clear(lo, hi, t.t_req);
  endfunction

  // The clear of a forwarded write whose footprint (the fabric request's) is [lo, hi]; c is the
  // cycle of the request that reported it (for the debug line).
  function void fab_clear(bit [63:0] lo, bit [63:0] hi, longint unsigned c);
    wrec_t w;
    w.lo = lo;
    w.hi = hi;
    w.c  = hk_dv_cfg::cycle();
    f_wr_hist.push_back(w);
    while (f_wr_hist.size() > WR_HIST) void'(f_wr_hist.pop_front());
    for (int i = int'(f_shadow.size()) - 1; i >= 0; i--)
    if (lo <= f_shadow[i].fin && f_shadow[i].start <= hi) f_shadow.delete(i);
    defer_end_range(lo, hi);
    foreach (f_v[i]) begin
      if (f_v[i] && lo <= f_end[i] && f_start[i] <= hi) begin
        f_v[i] = 1'b0;
        n_clear++;
        if (debug)
          $display(
              "HK_EXCL %0d sub %0d clear slot %0d key 0x%0h by write [0x%0h, 0x%0h] AW cycle %0d",
              hk_dv_cfg::cycle(),
              sub,
              i,
              f_key[i],
              lo,
              hi,
              c
          );
      end
    end
    if (f_darm.size() > 0 && c < f_darm[0].c) resolve_darm(1'b0);
  endfunction

  // Number of valid monitors (for tests' figures).
  function int unsigned fab_valid();
    int unsigned n;
    n = 0;
    foreach (f_v[i]) n += f_v[i];
    return n;
  endfunction
endclass
