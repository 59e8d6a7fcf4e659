// Hickory-AXI reference model: the two-level arbiter of one address channel (AW or AR) of one
// subordinate port, written from the arbiter page (levels, "Frame and slots", "Priority,
// round-robin and send limit", "The swap (shadow tables)", "Bad programming") on the scheme of
// Lahtinen, "Design and Analysis of Interconnection Architectures for On-Chip Digital Systems",
// section 6.3 "Arbitration of HIBI". The frame is a counter of fabric cycles (advance()); a
// decision per grant (predict(), granted()).
//
// Per grant, in this order:
//   1. TDMA on and the current cycle's slot reserved for a requesting owner: the owner (first
//      level); the round-robin pointer and the grant sequence stay as they are.
//   2. The grant-sequence owner continues while it requests, its sequence has taken fewer beats
//      than its send limit and (QoS on) its AxQOS is the highest requesting one.
//   3. Round-robin from the pointer among the requesters at the highest AxQOS (QoS on) or all
//      requesters (QoS off).
//   Cases 2 and 3 move the pointer past the granted manager; case 3 starts a new sequence. The
//   grant that brings a sequence to its limit or beyond ends it (limits 0 and 1: every grant).
// Frame: with TDMA on every cycle belongs to slot (cycle within the frame) / slot cycles; the
// frame advances one position per fabric cycle whatever the traffic, and wraps after the last
// cycle of the last slot (a frame boundary). Swap: commit() requests it; it takes effect at
// the next frame boundary (the next cycle is cycle 0 of slot 0 of the new table), or at the
// next cycle while TDMA is off. QoS and send limits are not shadowed: set them directly.
class hk_arb_model;
  localparam int unsigned MAX_MGR = hk_arb_table::MAX_MGR;
  localparam int NONE = -1;
  localparam int unsigned LVL_SLOT = 1;  // first level (slot owner)
  localparam int unsigned LVL_SEQ = 2;  // second level, sequence continues
  localparam int unsigned LVL_RR = 3;  // second level, round-robin

  int unsigned n_mgr;
  int unsigned n_slots;  // ARB_SLOTS of the configuration
  hk_arb_table active;
  hk_arb_table shadow;
  bit swap_req;
  bit qos_en;
  int unsigned send_limit[MAX_MGR];

  int unsigned pos;  // current slot
  int unsigned cyc;  // cycle within the current slot (0 .. slot cycles - 1)
  int unsigned rr_ptr;
  bit seq_valid;
  int unsigned seq_mgr;
  int unsigned seq_beats;

  longint unsigned n_grants;
  longint unsigned n_slot_grants;
  longint unsigned n_swaps;
  longint unsigned n_frames;  // frame boundaries passed

  function new(int unsigned num_mgr, int unsigned num_slots);
    n_mgr   = num_mgr;
    n_slots = num_slots;
    active  = new();
    shadow  = new();
    reset();
  endfunction

  // A copy of the whole state (tables shared: they are not changed in place).
  function hk_arb_model copy();
    hk_arb_model c;
    c = new(n_mgr, n_slots);
    c.active = active;
    c.shadow = shadow;
    c.swap_req = swap_req;
    c.qos_en = qos_en;
    c.send_limit = send_limit;
    c.pos = pos;
    c.cyc = cyc;
    c.rr_ptr = rr_ptr;
    c.seq_valid = seq_valid;
    c.seq_mgr = seq_mgr;
    c.seq_beats = seq_beats;
    return c;
  endfunction

  // Reset values: TDMA off, QoS off, no send limit, pointer at manager 0.
  function void reset();
    active = new();
    active.frame_len = 0;
    swap_req = 1'b0;
    qos_en = 1'b0;
    for (int unsigned m = 0; m < MAX_MGR; m++) send_limit[m] = 0;
    pos = 0;
    cyc = 0;
    rr_ptr = 0;
    seq_valid = 1'b0;
    seq_mgr = 0;
    seq_beats = 0;
  endfunction

  // QoS and send limits from a table's settings (they act directly, without a swap).
  function void set_live(hk_arb_table t);
    qos_en = t.qos_en;
    send_limit = t.send_limit;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Shadow and swap
  // ------------------------------------------------------------------------------------------
  function void commit(hk_arb_table t);
    shadow   = t.copy();
    swap_req = 1'b1;
  endfunction

  function void do_swap();
    active = shadow.loaded(n_slots, n_mgr);
    swap_req = 1'b0;
    pos = 0;
    cyc = 0;
    n_swaps++;
  endfunction

  // TDMA is off: a requested swap happens now. (With TDMA on it waits for the frame boundary,
  // whatever the traffic: advance().) Returns 1 when it swapped.
  function bit idle_swap();
    if (!swap_req || active.frame_len != 0) return 1'b0;
    do_swap();
    return 1'b1;
  endfunction

  // The frame moves n fabric cycles: every cycle is one position; a swap requested before a
  // frame boundary takes effect there. Returns the frame boundaries passed.
  function int unsigned advance(longint unsigned n);
    int unsigned wraps;
    wraps = 0;
    for (longint unsigned i = 0; i < n; i++) begin
      if (active.frame_len == 0) begin
        if (swap_req) do_swap();
        if (active.frame_len == 0) break;  // no frame: nothing moves
        continue;
      end
      cyc++;
      if (cyc >= active.slot_cycles) begin
        cyc = 0;
        pos++;
        if (pos >= active.frame_len) begin
          pos = 0;
          wraps++;
          n_frames++;
          if (swap_req) do_swap();
        end
      end
    end
    return wraps;
  endfunction

  // Moves the frame to cycle c of the frame (0 .. frame cycles - 1) of the active table.
  function void set_phase(int unsigned c);
    if (active.frame_len == 0) return;
    c   = c % active.frame_cycles();
    pos = c / active.slot_cycles;
    cyc = c % active.slot_cycles;
  endfunction

  // Load a table at once (reset-time programming with no traffic).
  function void load(hk_arb_table t);
    commit(t);
    do_swap();
    set_live(t);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Decision
  // ------------------------------------------------------------------------------------------
  function int top_qos(bit req[MAX_MGR], bit [3:0] qos[MAX_MGR]);
    int top = -1;
    for (int unsigned m = 0; m < n_mgr; m++) if (req[m] && int'(qos[m]) > top) top = int'(qos[m]);
    return top;
  endfunction

  function bit at_top(int unsigned m, bit req[MAX_MGR], bit [3:0] qos[MAX_MGR]);
    return req[m] && (!qos_en || int'(qos[m]) == top_qos(req, qos));
  endfunction

  // Winner of the next grant and its level, without changing the state; NONE without requests.
  function int predict(bit req[MAX_MGR], bit [3:0] qos[MAX_MGR], output int unsigned lvl);
    int o;
    lvl = 0;
    if (active.frame_len != 0) begin
      o = active.owner(pos);
      if (o != hk_arb_table::NO_OWNER && o < int'(n_mgr) && req[o]) begin
        lvl = LVL_SLOT;
        return o;
      end
    end
    if (seq_valid && at_top(seq_mgr, req, qos)) begin
      lvl = LVL_SEQ;
      return int'(seq_mgr);
    end
    for (int unsigned i = 0; i < n_mgr; i++) begin
      int unsigned m;
      m = (rr_ptr + i) % n_mgr;
      if (at_top(m, req, qos)) begin
        lvl = LVL_RR;
        return int'(m);
      end
    end
    return NONE;
  endfunction

  // The state after a grant of `beats` beats to m, decided at level lvl (the frame does not
  // depend on grants: advance() moves it).
  function void granted(int unsigned m, int unsigned beats, int unsigned lvl);
    n_grants++;
    if (lvl == LVL_SLOT) begin
      n_slot_grants++;
    end else begin
      rr_ptr = (m + 1) % n_mgr;
      if (lvl == LVL_SEQ && seq_valid && seq_mgr == m) begin
        seq_beats += beats;
      end else begin
        seq_mgr   = m;
        seq_beats = beats;
      end
      seq_valid = seq_beats < send_limit[m];
    end
  endfunction

  // Level at which m would have won now (for replaying an observed grant): the level predict()
  // gives if it names m; else LVL_RR (the grant is then not the model's choice).
  function int unsigned level_of(int unsigned m, bit req[MAX_MGR], bit [3:0] qos[MAX_MGR]);
    int unsigned lvl;
    int w;
    w = predict(req, qos, lvl);
    return (w == int'(m)) ? lvl : LVL_RR;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Share prediction at a saturated port
  // ------------------------------------------------------------------------------------------
  // The arbiter page's conditions for a share ("Share under saturation"): (a) the port takes a
  // new request when the data of the earlier one completes, one beat per cycle, so a grant of
  // B beats is followed by the next decision B cycles later; (b) the managers with req[m]
  // request at every decision; each grant of manager m has beats[m] beats and AxQOS qos[m]. The
  // settings t are loaded at a frame boundary; the first decision falls in cycle phase of the
  // frame (the test does not know the phase of the port's admissions against the frame). The
  // frame counts cycles, whatever is granted. Simulates decisions over n_frames whole frames
  // (with TDMA off, n_frames x NUM_MGR decisions) and returns each manager's fraction of the
  // beats of the grants decided, the grants decided, and the longest run of consecutive grants
  // to one manager.
  static function void predict_shares_at(
      int unsigned num_mgr, int unsigned num_slots, hk_arb_table t, bit req[MAX_MGR],
      bit [3:0] qos[MAX_MGR], int unsigned beats[MAX_MGR], int unsigned n_frames,
      int unsigned phase, output real share[MAX_MGR], output longint unsigned n_dec,
      output int unsigned max_run);
    hk_arb_model mdl;
    longint unsigned won[MAX_MGR];
    longint unsigned total;
    longint unsigned horizon;
    longint unsigned now;
    int w;
    int prev;
    int unsigned run;
    int unsigned lvl;
    mdl = new(num_mgr, num_slots);
    mdl.load(t);
    total = 0;
    prev = NONE;
    run = 0;
    max_run = 0;
    n_dec = 0;
    for (int unsigned m = 0; m < MAX_MGR; m++) won[m] = 0;
    if (mdl.active.frame_len == 0) begin
      for (int unsigned i = 0; i < n_frames * num_mgr; i++) begin
        w = mdl.predict(req, qos, lvl);
        if (w == NONE) break;
        mdl.granted(w, beats[w], lvl);
        run  = (w == prev) ? run + 1 : 1;
        prev = w;
        if (run > max_run) max_run = run;
        won[w] += 64'(beats[w]);
        total += 64'(beats[w]);
        n_dec++;
      end
    end else begin
      horizon = 64'(n_frames) * 64'(mdl.active.frame_cycles());
      now = 64'(phase);
      mdl.set_phase(phase);
      while (now < horizon) begin
        w = mdl.predict(req, qos, lvl);
        if (w == NONE) begin
          void'(mdl.advance(1));
          now++;
          continue;
        end
        mdl.granted(w, beats[w], lvl);
        run  = (w == prev) ? run + 1 : 1;
        prev = w;
        if (run > max_run) max_run = run;
        won[w] += 64'(beats[w]);
        total += 64'(beats[w]);
        n_dec++;
        void'(mdl.advance(64'(beats[w])));
        now += 64'(beats[w]);
      end
    end
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      share[m] = (total == 0) ? 0.0 : real'(won[m]) / real'(total);
    end
  endfunction

  // predict_shares_at for every phase of the first decision in [0, B_max) (B_max the longest
  // burst of a requester): share of phase 0, the spread of the shares over the phases (0 when
  // the window is predictable whatever the phase, as with slot lengths that are multiples of
  // the burst length), the grants per window and the longest run.
  static function void predict_shares(int unsigned num_mgr, int unsigned num_slots, hk_arb_table t,
                                      bit req[MAX_MGR], bit [3:0] qos[MAX_MGR],
                                      int unsigned beats[MAX_MGR], int unsigned n_frames,
                                      output real share[MAX_MGR], output real spread,
                                      output longint unsigned n_dec, output int unsigned max_run);
    int unsigned bmax;
    real sh[MAX_MGR];
    longint unsigned nd;
    int unsigned mr;
    bmax = 1;
    for (int unsigned m = 0; m < MAX_MGR; m++) if (req[m] && beats[m] > bmax) bmax = beats[m];
    if (t.frame_len == 0) bmax = 1;
    spread = 0.0;
    predict_shares_at(num_mgr, num_slots, t, req, qos, beats, n_frames, 0, share, n_dec, max_run);
    for (int unsigned p = 1; p < bmax; p++) begin
      predict_shares_at(num_mgr, num_slots, t, req, qos, beats, n_frames, p, sh, nd, mr);
      if (mr > max_run) max_run = mr;
      for (int unsigned m = 0; m < MAX_MGR; m++) begin
        real d;
        d = (sh[m] > share[m]) ? sh[m] - share[m] : share[m] - sh[m];
        if (d > spread) spread = d;
      end
    end
  endfunction

  // The least share at a saturated port with supply-limited managers on W: the write-burst
  // gate (width conversion page, "Write-burst gate") presents a manager's AW only once its
  // burst's W data is collected, so a gated manager requests only while it holds a collected
  // burst. Manager m with cap_bytes[m] != 0 holds at most cap_bytes[m] bytes of collected W data
  // (the gate's FIFO), starts full, collects rate[m] bytes per cycle while it has room, and
  // gives up burst_bytes[m] at each of its grants; the others request at every decision as in
  // predict_shares. Cycles as in predict_shares_at (phase 0): the figure printed beside a gated
  // manager's share, for the known-failure list; the check is against predict_shares.
  static function void predict_shares_supply(
      int unsigned num_mgr, int unsigned num_slots, hk_arb_table t, bit req[MAX_MGR],
      bit [3:0] qos[MAX_MGR], int unsigned beats[MAX_MGR], int unsigned n_frames,
      int unsigned rate[MAX_MGR], int unsigned cap_bytes[MAX_MGR],
      int unsigned burst_bytes[MAX_MGR], output real share[MAX_MGR]);
    hk_arb_model mdl;
    longint unsigned won[MAX_MGR];
    longint unsigned fill[MAX_MGR];
    longint unsigned total;
    longint unsigned horizon;
    longint unsigned now;
    bit req_now[MAX_MGR];
    int w;
    int unsigned lvl;
    longint unsigned cycles;
    mdl = new(num_mgr, num_slots);
    mdl.load(t);
    total = 0;
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      won[m]  = 0;
      fill[m] = 64'(cap_bytes[m]);
    end
    horizon = 64'(n_frames) * ((mdl.active.frame_len == 0) ? 64'(num_mgr) * 64'(beats[0] + 1) :
                               64'(mdl.active.frame_cycles()));
    now = 0;
    while (now < horizon) begin
      for (int unsigned m = 0; m < MAX_MGR; m++) begin
        req_now[m] = req[m] && (cap_bytes[m] == 0 || fill[m] >= 64'(burst_bytes[m]));
      end
      w = mdl.predict(req_now, qos, lvl);
      if (w == NONE) begin
        cycles = 1;
      end else begin
        mdl.granted(w, beats[w], lvl);
        if (cap_bytes[w] != 0) fill[w] -= 64'(burst_bytes[w]);
        won[w] += 64'(beats[w]);
        total += 64'(beats[w]);
        cycles = 64'(beats[w]);
      end
      void'(mdl.advance(cycles));
      now += cycles;
      for (int unsigned m = 0; m < MAX_MGR; m++) begin
        if (cap_bytes[m] != 0) begin
          fill[m] += 64'(rate[m]) * cycles;
          if (fill[m] > 64'(cap_bytes[m])) fill[m] = 64'(cap_bytes[m]);
        end
      end
    end
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      share[m] = (total == 0) ? 0.0 : real'(won[m]) / real'(total);
    end
  endfunction
endclass
