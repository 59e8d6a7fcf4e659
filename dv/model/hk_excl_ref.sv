// Hickory-AXI reference model: the crossbar's exclusive monitor of one subordinate, written from
// the exclusive monitor's unit page and updated at the unit's order points ("Ordering of
// events"), which the records of hk_excl_probe give cycle by cycle from the unit's ports:
// - an exclusive read is ordered when it is taken from s_ar into the park (a legal one, or a
//   read with the fabric ID of a parked read not yet forwarded, is parked); it arms a monitor
//   at its forward on m_ar ("Exclusive read": its pair's record, else the lowest monitor not
//   armed without a record, else the lowest not armed, else the first unprotected one at or
//   after the replacement pointer), as not armed when a write forwarded from its order point on
//   overlapped it while it was parked;
// - a write is ordered at its m_aw handshake; its clear applies two cycles later to every
//   monitor and every parked exclusive read past its first cycle in the park that it overlaps
//   ("Clear pipeline", "Writes and overlap");
// - an exclusive write is decided in the first cycle at s_aw in which no write was forwarded in
//   the two cycles before, no exclusive read from the park was presented on m_ar and not taken
//   in the cycle before, no read with ARLOCK = 1 at s_ar finds a free park entry, and no
//   exclusive write acted in the cycle before; the decision (pair, start, span, the liveness
//   rule's claims and join order) is compared with the unit's act: forwarded on m_aw (pass) or
//   taken without (fail);
// - liveness rule ("Monitor state", "Exclusive read", "Exclusive write", "Liveness rule"): each
//   monitor's tried flag is set at the act of an exclusive write of its pair and cleared at an
//   arm; a re-arm keeps the pair failed only when tried = 1 (a pair that reads again without
//   an exclusive write in between leaves the failed pairs); a failing write whose pair's
//   monitor is armed and does not match it (illegal, or another start or span) makes the pair
//   leave the failed pairs and never joins; any other failing write of a pair with a record
//   that has not failed joins behind every failed pair; a failed pair claims while its monitor
//   is young and either armed, or its exclusive read is parked and tried = 1;
// - an error beat of an exclusive read's own R burst (the next burst of its fabric ID after
//   the bursts forwarded before it) clears the monitor it armed; its RLAST frees its park entry.
// Ages count 32-cycle ticks of a prescaler that runs from the end of the unit's reset, so that
// protection (PROT) and the liveness rule's hold (HOLD) end in the cycle the page gives.
// The model reports what disagrees (errs) and keeps each exclusive write's outcome per pair
// {manager index, manager ID}, in order, for the scoreboard (take_act): which of a manager's
// exclusive writes reached the subordinate and which the unit answered itself.
class hk_excl_ref;
  typedef struct {
    bit fwd;  // the unit forwarded it (pass)
    bit pred;  // the reference monitor passes it
    longint unsigned c;  // cycle of the act
    bit [63:0] addr;
  } act_t;

  localparam int unsigned PROT = 512;  // exclusive monitor page, "Parameters"
  localparam int unsigned HOLD = 512;
  localparam int unsigned PROT_T = (PROT + 31) / 32 + 1;
  localparam int unsigned HOLD_T = (HOLD + 31) / 32 + 1;
  localparam int unsigned AGE_TOP = (PROT_T > HOLD_T) ? PROT_T : HOLD_T;
  localparam int unsigned PARK = 4;

  int unsigned sub;
  int unsigned n_mon;
  int unsigned rid_w;
  bit debug;

  // Monitors.
  bit v[];
  bit rec[];
  int unsigned mgr[];
  bit [15:0] mid[];
  bit [63:0] start[];
  bit [6:0] span[];
  int unsigned age[];
  bit fail[];
  bit tried[];  // an exclusive write of the pair acted since the monitor's last arm
  bit ord[][];  // ord[i][j], i < j: the pair of i joined the failed pairs before the pair of j
  int unsigned ptr;  // replacement pointer
  // Park, in arrival order, and the reads forwarded per fabric ID whose RLAST is due.
  hk_excl_ref_rd park[$];
  hk_excl_ref_rd fq[bit [15:0]][$];
  // Clear pipeline: the write forwarded one and two cycles ago (its range).
  bit c1_v;
  bit [63:0] c1_lo;
  bit [63:0] c1_hi;
  bit c2_v;
  bit [63:0] c2_lo;
  bit [63:0] c2_hi;
  // The exclusive write at s_aw: decided, its outcome and its pair's monitors.
  bit xd;
  bit xd_pass;
  bit xd_leave;  // a failing decision whose pair's armed monitor does not match the write
  bit xd_pair[];
  longint unsigned xd_c;
  // Cycles of the last write forward, the last act, the last exclusive park read presented
  // and not taken; the last cycle processed and its prescaler count.
  longint unsigned maw_c;
  longint unsigned act_c;
  longint unsigned xpres_c;
  longint unsigned last_c;
  longint unsigned last_k;
  bit started;

  // Outcomes per pair, oldest first (key: manager index << 16 | manager ID).
  act_t acts[int unsigned][$];
  string errs[$];
  longint unsigned n_arm;
  longint unsigned n_repl;
  longint unsigned n_pass;
  longint unsigned n_fail;
  longint unsigned n_lost;
  longint unsigned n_leave_arm;  // failed pairs that left at a re-arm with tried = 0
  longint unsigned n_leave_wr;  // failed pairs that left at a write their monitor did not match

  function new(int unsigned sub, int unsigned n_mon, int unsigned rid_w);
    this.sub = sub;
    this.n_mon = (n_mon == 0) ? 1 : n_mon;
    this.rid_w = rid_w;
    debug = $test$plusargs("HK_EXCL_DEBUG");
    v = new[this.n_mon];
    rec = new[this.n_mon];
    mgr = new[this.n_mon];
    mid = new[this.n_mon];
    start = new[this.n_mon];
    span = new[this.n_mon];
    age = new[this.n_mon];
    fail = new[this.n_mon];
    tried = new[this.n_mon];
    xd_pair = new[this.n_mon];
    ord = new[this.n_mon];
    foreach (ord[i]) ord[i] = new[this.n_mon];
    reset();
  endfunction

  function void reset();
    foreach (v[i]) begin
      v[i] = 1'b0;
      rec[i] = 1'b0;
      age[i] = 0;
      fail[i] = 1'b0;
      tried[i] = 1'b0;
      xd_pair[i] = 1'b0;
      foreach (ord[i][j]) ord[i][j] = 1'b0;
    end
    ptr = 0;
    park.delete();
    fq.delete();
    c1_v = 1'b0;
    c2_v = 1'b0;
    xd = 1'b0;
    xd_leave = 1'b0;
    started = 1'b0;
    acts.delete();
  endfunction

  static function int unsigned key(int unsigned m, bit [15:0] id);
    return (m << 16) | int'(id);
  endfunction

  // Bytes - 1 of a burst, (AxLEN + 1) * 2^AxSIZE - 1, in the unit's 15 bits.
  static function bit [14:0] bspan(bit [7:0] len, bit [2:0] size);
    return 15'((32'(len) << size) | ((32'd1 << size) - 1));
  endfunction

  // A legal exclusive access (exclusive monitor page, "Rules for an exclusive access").
  static function bit legal(bit [63:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst);
    bit [14:0] sp;
    sp = bspan(len, size);
    if (len != 8'd0 && len != 8'd1 && len != 8'd3 && len != 8'd7 && len != 8'd15) return 1'b0;
    if (sp[14:7] != 8'd0) return 1'b0;
    if ((15'(addr) & sp) != 15'd0) return 1'b0;
    return !(burst == 2'b00 && len != 8'd0);
  endfunction

  // One of two texts (a conditional of two string literals would pad the shorter one).
  static function string pick(bit c, string a, string b);
    return c ? a : b;
  endfunction

  function int unsigned fid_mgr(bit [15:0] fid);
    return int'(fid) >> (rid_w + 1);
  endfunction

  function bit joined_before(int unsigned a, int unsigned b);
    return (a < b) ? ord[a][b] : !ord[b][a];
  endfunction

  // The oldest parked read of fabric ID f not yet forwarded, or null.
  function hk_excl_ref_rd parked_of(bit [15:0] f);
    foreach (park[e]) if (!park[e].fwd && park[e].fid == f) return park[e];
    return null;
  endfunction

  // A failed pair claims while its monitor is young and either armed, or its exclusive read is
  // parked (taken, not forwarded, not lost) and tried = 1 ("Liveness rule", "Definitions").
  function bit claim(int unsigned m);
    bit parked;
    parked = 1'b0;
    foreach (park[e])
    if (park[e].x && !park[e].fwd && !park[e].lost && park[e].mgr == mgr[m] &&
        park[e].mid == mid[m])
      parked = 1'b1;
    return rec[m] && fail[m] && age[m] < HOLD_T && (v[m] || (parked && tried[m]));
  endfunction

  // The decision on the exclusive write of record p at s_aw, from the state of this cycle:
  // returns pass; leave is set when the pair's monitor is armed and does not match the write
  // (the write is illegal, or its start or span differs), so that the write fails and the pair
  // leaves the failed pairs ("Exclusive write", "Fail").
  function bit decide(hk_excl_probe::rec_t p, ref bit pair[], output bit leave);
    bit lgl;
    bit match;
    bit pfail;
    bit ahead;
    bit [6:0] sp;
    int unsigned wm;
    sp = bspan(p.aw_len, p.aw_size) [6:0];
    wm = fid_mgr(p.aw_fid);
    lgl = legal(p.aw_addr, p.aw_len, p.aw_size, p.aw_burst);
    match = 1'b0;
    pfail = 1'b0;
    ahead = 1'b0;
    leave = 1'b0;
    foreach (v[m]) begin
      pair[m] = rec[m] && mgr[m] == wm && mid[m] == p.aw_mid;
      if (pair[m] && v[m] && start[m] == p.aw_addr && span[m] == sp) match = 1'b1;
      if (pair[m] && v[m] && !(lgl && start[m] == p.aw_addr && span[m] == sp)) leave = 1'b1;
      if (pair[m] && fail[m]) pfail = 1'b1;
    end
    foreach (v[m]) begin
      bit [63:0] keep;
      bit later;
      keep  = ~64'(sp | span[m]);
      later = 1'b0;
      foreach (v[w]) if (pair[w] && w != m && joined_before(m, w)) later = 1'b1;
      if (claim(m) && !pair[m] && (!pfail || later) && ((p.aw_addr ^ start[m]) & keep) == 64'd0)
        ahead = 1'b1;
    end
    return lgl && match && !ahead;
  endfunction

  // The monitor a forwarded exclusive read of the pair {m, id} arms (-1: none can be).
  function int arm_choice(int unsigned m, bit [15:0] id, output bit repl);
    repl = 1'b0;
    foreach (v[i]) if (rec[i] && mgr[i] == m && mid[i] == id) return i;
    foreach (v[i]) if (!v[i] && !rec[i]) return i;
    foreach (v[i]) if (!v[i]) return i;
    repl = 1'b1;
    for (int unsigned j = 0; j < n_mon; j++) begin
      int unsigned i;
      i = (ptr + j) % n_mon;
      if (age[i] >= PROT_T) return int'(i);
    end
    return -1;
  endfunction

  function string where(bit is_write, bit [15:0] fid, bit [15:0] id, bit [63:0] a);
    return $sformatf(
        "subordinate %0d: exclusive %s of manager %0d ID 0x%0h (fabric ID 0x%0h) at 0x%0h",
        sub,
        pick(
            is_write, "write", "read"
        ),
        fid_mgr(
            fid
        ),
        id,
        fid,
        a
    );
  endfunction

  // Cycles without a record: clears due and age ticks.
  protected function void idle_to(longint unsigned c);
    while (last_c + 1 < c) begin
      hk_excl_probe::rec_t z;
      z.c   = last_c + 1;
      z.k   = last_k + 1;
      z.sub = sub;
      if (!c1_v && !c2_v && park.size() == 0) begin
        // Nothing but ages: the ticks of the gap at once.
        longint unsigned k0;
        longint unsigned k1;
        longint unsigned n;
        k0 = last_k + 1;
        k1 = last_k + (c - 1 - last_c);
        n  = (k1 + 1) / 32 - k0 / 32;
        foreach (age[i]) age[i] = (64'(age[i]) + n > 64'(AGE_TOP)) ? AGE_TOP : age[i] + int'(n);
        last_k = k1;
        last_c = c - 1;
        return;
      end
      cycle(z);
    end
  endfunction

  // One record (one cycle of the unit).
  function void step(hk_excl_probe::rec_t p);
    if (p.rst) begin
      reset();
      return;
    end
    if (started) idle_to(p.c);
    cycle(p);
  endfunction

  protected function void cycle(hk_excl_probe::rec_t p);
    bit hit_mon[];
    bit clr_lost[$];
    hk_excl_ref_rd arm_rd;
    hk_excl_ref_rd fwd_rd;
    hk_excl_ref_rd own;
    int arm_m;
    bit arm_hit;
    bit arm_lost;
    bit arm_repl;
    int err_m;
    bit act;
    bit ins;
    bit ins_x;
    bit pk_full;
    hit_mon = new[n_mon];
    started = 1'b1;
    last_c  = p.c;
    last_k  = p.k;
    // Clear of the write forwarded two cycles ago (applies at the end of this cycle).
    foreach (v[m]) begin
      hit_mon[m] = c2_v && c2_lo <= (start[m] | 64'(span[m])) && start[m] <= c2_hi;
    end
    foreach (park[e]) begin
      clr_lost.push_back(
          c2_v && park[e].x && !park[e].fwd && !park[e].fresh &&
                         c2_lo <= (park[e].start | 64'(park[e].span)) && park[e].start <= c2_hi);
    end
    pk_full = (park.size() >= PARK);
    // Decision on the exclusive write at s_aw.
    if (p.aw_v && p.aw_lock && !xd && !(c1_v || c2_v) && act_c + 1 != p.c &&
        xpres_c + 1 != p.c && !(p.ar_v && p.ar_lock && !pk_full)) begin
      xd = 1'b1;
      xd_c = p.c;
      xd_pass = decide(p, xd_pair, xd_leave);
    end
    // A forward on m_ar: a parked read (the oldest of its fabric ID) or a pass-through read.
    arm_m  = -1;
    arm_rd = null;
    fwd_rd = null;
    if (p.mar_hs) begin
      fwd_rd = parked_of(p.mar_fid);
      if (fwd_rd != null && fwd_rd.x) begin
        arm_rd = fwd_rd;
        arm_m = arm_choice(arm_rd.mgr, arm_rd.mid, arm_repl);
        arm_lost = arm_rd.lost;
        foreach (park[e]) if (park[e] == arm_rd && clr_lost[e]) arm_lost = 1'b1;
        if (arm_m < 0) begin
          errs.push_back($sformatf(
                         {
                           "%s: forwarded in cycle %0d while every monitor was armed, protected",
                           " and held by another pair (the page keeps it parked)"
                         },
                         where(
                             1'b0, arm_rd.fid, arm_rd.mid, arm_rd.start
                         ),
                         p.c
                         ));
        end
      end
    end
    if (p.mar_v && !p.mar_hs) begin
      hk_excl_ref_rd h;
      h = parked_of(p.mar_fid);
      if (h != null && h.x) xpres_c = p.c;
    end
    // R from below: the own burst of a forwarded exclusive read.
    err_m = -1;
    own   = null;
    if (p.r_hs && fq.exists(p.r_fid) && fq[p.r_fid].size() > 0) begin
      own = fq[p.r_fid][0];
      if (own != null && own.x && p.r_resp[1] && own.mon >= 0) err_m = own.mon;
    end
    // The act of the exclusive write at s_aw.
    act = p.aw_hs && p.aw_lock;
    if (act) begin
      act_t a;
      int unsigned k;
      k = key(fid_mgr(p.aw_fid), p.aw_mid);
      a.fwd = p.maw_hs;
      a.c = p.c;
      a.addr = p.aw_addr;
      if (!xd) begin
        errs.push_back($sformatf(
                       "%s: acted in cycle %0d with no cycle in which the page lets it be decided",
                       where(
                           1'b1, p.aw_fid, p.aw_mid, p.aw_addr
                       ),
                       p.c
                       ));
        a.pred = a.fwd;
      end else begin
        a.pred = xd_pass;
        if (a.fwd != xd_pass)
          errs.push_back($sformatf(
                         {
                           "%s: the exclusive monitor %s it in cycle %0d; the reference",
                           " monitor (decision in cycle %0d) %s it"
                         },
                         where(
                             1'b1, p.aw_fid, p.aw_mid, p.aw_addr
                         ),
                         pick(
                             a.fwd, "passed (forwarded)", "failed (not forwarded)"
                         ),
                         p.c,
                         xd_c,
                         pick(
                             xd_pass, "passes", "fails"
                         )
                         ));
      end
      if (a.fwd) n_pass++;
      else n_fail++;
      acts[k].push_back(a);
      if (debug)
        $display(
            "HK_EXCL %0d %s: %s (model %s%s)",
            p.c,
            where(
                1'b1, p.aw_fid, p.aw_mid, p.aw_addr
            ),
            pick(
                a.fwd, "pass", "fail"
            ),
            pick(
                a.pred, "pass", "fail"
            ),
            pick(
                xd && !xd_pass && xd_leave, ", its armed monitor does not match: no join", ""
            )
        );
      act_c = p.c;
    end
    // Park insertion (a legal exclusive, or the fabric ID of a parked read not yet forwarded).
    ins_x = p.ar_lock && legal(p.ar_addr, p.ar_len, p.ar_size, p.ar_burst);
    ins   = p.ar_hs && (ins_x || parked_of(p.ar_fid) != null);
    // ---- Next state ------------------------------------------------------------------------
    foreach (v[m]) begin
      if (hit_mon[m]) v[m] = 1'b0;
      if (err_m == int'(m)) v[m] = 1'b0;
      if ((p.k % 32) == 31 && age[m] < AGE_TOP) age[m]++;
      // The act of an exclusive write of the pair: tried; pass (no longer failed), leave (a
      // failing write that the armed monitor does not match) or join (a failing write of a
      // pair that has not failed).
      if (act && xd_pair[m]) begin
        tried[m] = 1'b1;
        if (xd_pass) fail[m] = 1'b0;
        else if (xd_leave) begin
          if (fail[m]) begin
            n_leave_wr++;
            if (debug)
              $display(
                  "HK_EXCL %0d %s: no match, the pair leaves the failed pairs",
                  p.c,
                  where(
                      1'b1, p.aw_fid, p.aw_mid, p.aw_addr
                  )
              );
          end
          fail[m] = 1'b0;
        end else if (!fail[m]) begin
          fail[m] = 1'b1;
          for (int unsigned j = 0; j < n_mon; j++) begin
            if (j < m) ord[j][m] = 1'b1;
            else if (j > m) ord[m][j] = 1'b0;
          end
        end
      end
    end
    if (arm_rd != null && arm_m >= 0) begin
      arm_hit = rec[arm_m] && mgr[arm_m] == arm_rd.mgr && mid[arm_m] == arm_rd.mid;
      if (arm_repl) begin
        ptr = (arm_m + 1) % n_mon;
        n_repl++;
      end
      // Failed is kept only on a re-arm of the pair with tried = 1; tried is cleared. (An arm in
      // the cycle of an act would see that act's tried; the page lets no read be forwarded from
      // a decision to its act.)
      if (arm_hit && fail[arm_m] && !tried[arm_m]) begin
        n_leave_arm++;
        if (debug)
          $display(
              "HK_EXCL %0d %s: re-arm with tried = 0, the pair leaves the failed pairs",
              p.c,
              where(
                  1'b0, arm_rd.fid, arm_rd.mid, arm_rd.start
              )
          );
      end
      if (!arm_hit || !tried[arm_m]) fail[arm_m] = 1'b0;
      tried[arm_m] = 1'b0;
      v[arm_m] = !arm_lost;
      rec[arm_m] = 1'b1;
      age[arm_m] = 0;
      mgr[arm_m] = arm_rd.mgr;
      mid[arm_m] = arm_rd.mid;
      start[arm_m] = arm_rd.start;
      span[arm_m] = arm_rd.span;
      arm_rd.mon = arm_m;
      n_arm++;
      if (arm_lost) n_lost++;
      if (debug)
        $display(
            "HK_EXCL %0d %s: arms monitor %0d%s%s%s",
            p.c,
            where(
                1'b0, arm_rd.fid, arm_rd.mid, arm_rd.start
            ),
            arm_m,
            pick(
                arm_repl, " (replacement)", ""
            ),
            pick(
                arm_lost, " as not armed (lost)", ""
            ),
            pick(
                fail[arm_m], " (its pair stays failed)", ""
            )
        );
    end
    if (act) xd = 1'b0;
    if (p.maw_hs) maw_c = p.c;
    // Park entries: lost marks, fresh flags, forwards and RLASTs.
    foreach (park[e]) begin
      if (clr_lost[e]) park[e].lost = 1'b1;
      park[e].fresh = 1'b0;
    end
    if (p.mar_hs) begin
      if (fwd_rd != null) fwd_rd.fwd = 1'b1;
      fq[p.mar_fid].push_back(fwd_rd);
    end
    if (p.r_hs && p.r_last && fq.exists(p.r_fid) && fq[p.r_fid].size() > 0)
      void'(fq[p.r_fid].pop_front());
    for (int e = int'(park.size()) - 1; e >= 0; e--) begin
      if (park[e] == fwd_rd && !fwd_rd.x) park.delete(e);
      else if (p.r_hs && p.r_last && own != null && park[e] == own) park.delete(e);
    end
    if (ins) begin
      hk_excl_ref_rd n;
      n = new();
      n.x = ins_x;
      n.fresh = 1'b1;
      n.fid = p.ar_fid;
      n.mgr = fid_mgr(p.ar_fid);
      n.mid = p.ar_mid;
      n.start = p.ar_addr;
      n.span = bspan(p.ar_len, p.ar_size) [6:0];
      n.mon = -1;
      park.push_back(n);
    end
    // Clear pipeline.
    c2_v  = c1_v;
    c2_lo = c1_lo;
    c2_hi = c1_hi;
    c1_v  = p.maw_hs;
    if (p.maw_hs)
      hk_excl_model::footprint(p.aw_addr, p.aw_len, p.aw_size, p.aw_burst, c1_lo, c1_hi);
  endfunction

  // The outcome of the next exclusive write of pair {m, id} at the unit; 0 when none is known.
  function bit take_act(int unsigned m, bit [15:0] id, output act_t a);
    int unsigned k;
    k = key(m, id);
    if (!acts.exists(k) || acts[k].size() == 0) return 1'b0;
    a = acts[k].pop_front();
    return 1'b1;
  endfunction
endclass
