// Hickory-AXI reference model: the two-level arbiter of one address channel (AW or AR) of one
// subordinate port, written from the arbiter page (levels, "Frame and slots", "Priority,
// round-robin and send limit", "Shadow tables and the swap", "Bad programming") on the scheme of
// Lahtinen, "Design and Analysis of Interconnection Architectures for On-Chip Digital Systems",
// section 6.3 "Arbitration of HIBI". A decision per grant, no cycles: which manager wins the
// next grant for a given set of requesters, and the state after it.
//
// Per grant, in this order:
//   1. TDMA on and the current slot reserved for a requesting owner: the owner (first level);
//      the round-robin pointer and the grant sequence stay as they are.
//   2. The grant-sequence owner continues while it requests, its sequence has taken fewer beats
//      than its send limit and (QoS on) its AxQOS is the highest requesting one.
//   3. Round-robin from the pointer among the requesters at the highest AxQOS (QoS on) or all
//      requesters (QoS off).
//   Cases 2 and 3 move the pointer past the granted manager; case 3 starts a new sequence. The
//   grant that brings a sequence to its limit or beyond ends it (limits 0 and 1: every grant).
//   With TDMA on every grant charges its beats to the current slot; the grant that brings the
//   charge to the slot length or beyond ends the slot, and after the last slot the frame wraps
//   to slot 0, which is a frame boundary.
// Swap: commit() requests it; it takes effect at the next frame boundary, or at once while TDMA
// is off or the channel is idle (idle_swap()), restarting at slot 0. QoS and send limits are not
// shadowed: set them directly.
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
  int unsigned used;  // beats charged to the current slot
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

  // Reset values: TDMA off, QoS off, no send limit, pointer at manager 0.
  function void reset();
    active = new();
    active.frame_len = 0;
    swap_req = 1'b0;
    qos_en = 1'b0;
    for (int unsigned m = 0; m < MAX_MGR; m++) send_limit[m] = 0;
    pos = 0;
    used = 0;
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
    used = 0;
    n_swaps++;
  endfunction

  // The channel is idle, or TDMA is off: a requested swap happens now.
  function bit idle_swap();
    if (!swap_req) return 1'b0;
    do_swap();
    return 1'b1;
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

  // The state after a grant of `beats` beats to m, decided at level lvl. Returns 1 when the
  // grant ended a frame.
  function bit granted(int unsigned m, int unsigned beats, int unsigned lvl);
    bit wrapped;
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
    wrapped = 1'b0;
    if (active.frame_len != 0) begin
      used += beats;
      if (used >= active.slot_beats) begin
        used = 0;
        pos++;
        if (pos >= active.frame_len) begin
          pos = 0;
          wrapped = 1'b1;
          n_frames++;
          if (swap_req) do_swap();
        end
      end
    end else if (swap_req) begin
      do_swap();  // TDMA off: any cycle is a frame boundary
    end
    return wrapped;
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
  // The managers with req[m] request at every grant, each grant of manager m has beats[m]
  // beats and AxQOS qos[m]; the settings t are loaded at once. Simulates n_grants grants and
  // returns each manager's fraction of the beats, and the longest run of consecutive grants to
  // one manager in the sequence (a port can only be saturated for runs that the managers'
  // outstanding limits allow).
  static function void predict_shares(int unsigned num_mgr, int unsigned num_slots, hk_arb_table t,
                                      bit req[MAX_MGR], bit [3:0] qos[MAX_MGR],
                                      int unsigned beats[MAX_MGR], int unsigned n_grants,
                                      output real share[MAX_MGR], output int unsigned max_run);
    hk_arb_model mdl;
    longint unsigned won[MAX_MGR];
    longint unsigned total;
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
    for (int unsigned m = 0; m < MAX_MGR; m++) won[m] = 0;
    for (int unsigned i = 0; i < n_grants; i++) begin
      w = mdl.predict(req, qos, lvl);
      if (w == NONE) break;
      void'(mdl.granted(w, beats[w], lvl));
      run  = (w == prev) ? run + 1 : 1;
      prev = w;
      if (run > max_run) max_run = run;
      won[w] += 64'(beats[w]);
      total += 64'(beats[w]);
    end
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      share[m] = (total == 0) ? 0.0 : real'(won[m]) / real'(total);
    end
  endfunction

  // Share prediction at a saturated port with supply-limited managers on W: the write-burst
  // gate (width conversion page, "Write-burst gate") presents a manager's AW only once its
  // burst's W data is collected, so a gated manager requests only while it holds a collected
  // burst. Manager m with cap_bytes[m] != 0 holds at most cap_bytes[m] bytes of collected W data
  // (the gate's FIFO), starts full (it has waited for its slot), collects rate[m] bytes per
  // cycle while it has room, and gives up burst_bytes[m] at each of its grants; the others
  // request at every grant as in predict_shares. Time advances one cycle per granted beat, the
  // fastest a port moves, so the collection between two grants is the least the specification
  // allows: a gated manager's share is then the least it can receive (the port's real rate,
  // below one beat per cycle, only adds collection time); with continuous requests
  // (predict_shares) it receives the most. A cycle with no requester advances time by one.
  static function void predict_shares_supply(
      int unsigned num_mgr, int unsigned num_slots, hk_arb_table t, bit req[MAX_MGR],
      bit [3:0] qos[MAX_MGR], int unsigned beats[MAX_MGR], int unsigned n_grants,
      int unsigned rate[MAX_MGR], int unsigned cap_bytes[MAX_MGR],
      int unsigned burst_bytes[MAX_MGR], output real share[MAX_MGR]);
    hk_arb_model mdl;
    longint unsigned won[MAX_MGR];
    longint unsigned fill[MAX_MGR];
    longint unsigned total;
    bit req_now[MAX_MGR];
    int w;
    int unsigned lvl;
    int unsigned n;
    int unsigned idle;
    int unsigned cycles;
    mdl = new(num_mgr, num_slots);
    mdl.load(t);
    total = 0;
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      won[m]  = 0;
      fill[m] = 64'(cap_bytes[m]);
    end
    n = 0;
    idle = 0;
    // idle bounds the cycles without a requester (every gated manager collects within
    // burst_bytes / rate cycles; a manager with rate 0 never requests).
    while (n < n_grants && idle < 100_000) begin
      for (int unsigned m = 0; m < MAX_MGR; m++) begin
        req_now[m] = req[m] && (cap_bytes[m] == 0 || fill[m] >= 64'(burst_bytes[m]));
      end
      w = mdl.predict(req_now, qos, lvl);
      if (w == NONE) begin
        cycles = 1;
        idle++;
      end else begin
        void'(mdl.granted(w, beats[w], lvl));
        if (cap_bytes[w] != 0) fill[w] -= 64'(burst_bytes[w]);
        won[w] += 64'(beats[w]);
        total += 64'(beats[w]);
        cycles = beats[w];
        n++;
      end
      for (int unsigned m = 0; m < MAX_MGR; m++) begin
        if (cap_bytes[m] != 0) begin
          fill[m] += 64'(rate[m]) * 64'(cycles);
          if (fill[m] > 64'(cap_bytes[m])) fill[m] = 64'(cap_bytes[m]);
        end
      end
    end
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      share[m] = (total == 0) ? 0.0 : real'(won[m]) / real'(total);
    end
  endfunction
endclass
