// Hickory-AXI scoreboard, converted paths: byte-level checks of the transactions between a
// manager port and a subordinate port of which at least one differs from the fabric width, so
// that a width converter sits on the path (the architecture specification, "Port-side
// conversion and subordinate-side units"). A converter may change AxSIZE and AxLEN and split
// one transaction into several, so the subordinate's requests (pieces) are not compared field
// by field with the manager's:
// - every piece: legal on the subordinate's bus (AMBA AXI rules: size within the bus, burst
//   encoding and length, 4 KB rule, W beat count and strobes within the beat's lanes), every
//   byte it moves inside the manager transaction's address range (the size-aligned containers
//   of its beats, widened to whole blocks of the widest bus on the path, since a packed upsized
//   burst moves whole wide blocks: width converters, "Upsizer rules"), the header fields that
//   the converters pass unchanged (cache, prot, qos, region, user, atop) as the model expects
//   them, AxLOCK kept on a transaction of one piece and 0 on every piece of a split one
//   ("Exclusive accesses (downsizer)"), the fabric ID of the first piece on every later one
//   where the split happens behind the fabric (a manager port's downsizer issues its pieces
//   into the fabric as transactions of their own, each with its own fabric ID, checked for rid
//   consistency like any fabric transaction);
// - the pieces of one transaction reach one subordinate consecutively among that manager's
//   requests there (per-manager issue order, ordering rule 1; the downsizer issues all pieces
//   of a transaction before the next), together move every byte that the transaction moves
//   (the byte lanes of every beat, strobed or not, as often as its beats do; the whole
//   container for the single transfer of an AtomicCompare at the upper half), and a path
//   without a downsizer gives exactly one piece per transaction (the upsizer never splits);
// - write data: every byte a piece writes (strobe set) is a byte the manager wrote, at the same
//   address, with the same value, in the same order where an address repeats (FIXED); every
//   byte the manager wrote is written exactly once;
// - write response: one B per manager write, after the subordinate answered every piece, with
//   the worst code of the pieces (DECERR, SLVERR, OKAY, EXOKAY from worst to best);
// - read data: every byte lane of every beat at the manager equals the byte of the same address
//   that a piece returned (in piece and beat order where an address repeats), and every piece's
//   data equals the model's memory image at that piece's AR handshake (the scoreboard's memory
//   check on the subordinate's lanes), so the manager's data equals the image; each beat's RRESP
//   is the worst code of the subordinate beats that supplied its bytes; beat count and RLAST at
//   the manager are the scoreboard's own checks;
// - per-ID order at the manager: the scoreboard's own checks, through rsp_matches().
// Pieces of a write may reach the subordinate before the manager's monitor has seen its last W
// beat (a split burst), so pieces wait until their manager transaction is known. Not checked
// here: how a converter chooses sizes and lengths, the W beat timing, and for reads which bytes
// beyond the beat lanes a piece fetches inside the range (none may fall outside it).
typedef class hk_scoreboard;

class hk_sb_conv;
  hk_scoreboard sb;
  hk_ref_model model;
  int unsigned fab_bytes;

  // The manager transaction being split, per {manager, subordinate, direction}.
  hk_conv_orig open_q[int unsigned];
  // Pieces not matched yet to a manager transaction, per {manager, subordinate, direction}.
  hk_conv_piece wait_q[int unsigned][$];
  // Pieces awaiting their subordinate response, per {subordinate, direction, fabric ID}.
  hk_conv_piece rsp_q[int unsigned][$];
  // Manager transaction (hk_model_txn uid) to its record.
  hk_conv_orig rec_of_uid[int unsigned];
  // Transactions split by their manager port's downsizer that the manager saw answered by the
  // clock converter of a reset subordinate port while some of their pieces may still reach the
  // subordinate (the pieces are fabric transactions of their own), per route key.
  hk_conv_orig left_q[int unsigned][$];
  longint unsigned n_stray;

  longint unsigned n_pieces;
  longint unsigned n_orig;
  longint unsigned n_multi;  // manager transactions that became more than one piece

  // +HK_SB_BYTES: every path is checked at byte level (a self-check of these checks on paths
  // without a converter, where each piece is the manager's transaction unchanged).
  bit all_paths;

  function new(hk_scoreboard sb, hk_ref_model model);
    this.sb = sb;
    this.model = model;
    fab_bytes = model.data_w / 8;
    all_paths = $test$plusargs("HK_SB_BYTES");
  endfunction

  // A width converter is on the path from manager m to subordinate s.
  function bit on_path(int unsigned m, int unsigned s);
    if (m >= model.num_fmgr || s >= model.num_sub) return 1'b0;
    return all_paths || model.mgr_bytes[m] != fab_bytes || model.sub_bytes[s] != fab_bytes;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Byte arithmetic (hk_burst_addr: AMBA AXI burst address equations)
  // ---------------------------------------------------------------------------------------------
  // The single transfer of an AtomicCompare whose address is the upper half of its data (AMBA
  // AXI protocol specification, "AtomicCompare": AWBURST WRAP, AWLEN 0, AWADDR aligned to half
  // the outbound size and so not to AWSIZE). The upsizer packs an AtomicCompare into one such
  // transfer with its address and WRAP kept (width converters page, "Upsizer rules"), and a
  // manager may send one where the data fits its bus.
  static function bit upper_compare_single(hk_axi_txn t);
    bit [63:0] nb;
    bit compare;
    nb = 64'd1 << t.size;
    compare = t.is_write && hk_atomic_model::is_compare(t.atop);
    return compare && t.len == 8'd0 && t.burst == hk_burst_addr::BURST_WRAP && t.size != 3'd0 &&
        (t.addr & (nb - 64'd1)) == (nb >> 1);
  endfunction

  // Bus base and byte lanes [lo, hi] of beat b of t on a bus of bus bytes: the burst address
  // equations' lanes, except that the single transfer of an AtomicCompare at the upper half
  // carries its whole container, both halves ("AtomicCompare").
  static function void lanes(hk_axi_txn t, int unsigned b, int unsigned bus, output bit [63:0] base,
                             output int unsigned lo, output int unsigned hi);
    bit [63:0] a;
    a = t.addr;
    if (upper_compare_single(t)) a = t.addr & ~((64'd1 << t.size) - 64'd1);
    base = hk_burst_addr::bus_base(hk_burst_addr::beat_addr(a, t.len, t.size, t.burst, b), bus);
    hk_burst_addr::beat_lanes(a, t.len, t.size, t.burst, b, bus, lo, hi);
  endfunction

  // Bytes beat b of t moves on a bus of bus bytes: its byte lanes, whatever the strobes.
  static function int unsigned beat_bytes(hk_axi_txn t, int unsigned b, int unsigned bus);
    bit [63:0] base;
    int unsigned lo;
    int unsigned hi;
    lanes(t, b, bus, base, lo, hi);
    return hi - lo + 1;
  endfunction

  static function int unsigned txn_bytes(hk_axi_txn t, int unsigned bus);
    int unsigned n;
    n = 0;
    for (int unsigned b = 0; b <= int'(t.len); b++) n += beat_bytes(t, b, bus);
    return n;
  endfunction

  // Address range of t: the size-aligned containers of its beats (the wrap window of a WRAP).
  static function void span(hk_axi_txn t, output bit [63:0] lo, output bit [63:0] hi);
    bit [63:0] nb;
    bit [63:0] total;
    nb = 64'd1 << t.size;
    total = nb * (64'(t.len) + 64'd1);
    case (t.burst)
      hk_burst_addr::BURST_FIXED: begin
        lo = t.addr & ~(nb - 64'd1);
        hi = lo + nb - 64'd1;
      end
      hk_burst_addr::BURST_WRAP: begin
        lo = t.addr & ~(total - 64'd1);
        hi = lo + total - 64'd1;
      end
      default: begin
        lo = t.addr & ~(nb - 64'd1);
        hi = lo + total - 64'd1;
      end
    endcase
  endfunction

  // Range of transaction r's bytes that its pieces may move: its beats' containers widened to
  // whole blocks of the widest bus on the path.
  function void range_of(hk_model_txn r, int unsigned s, output bit [63:0] lo,
                         output bit [63:0] hi);
    bit [63:0] w;
    w = 64'(fab_bytes);
    if (64'(model.mgr_bytes[r.mgr]) > w) w = 64'(model.mgr_bytes[r.mgr]);
    if (64'(model.sub_bytes[s]) > w) w = 64'(model.sub_bytes[s]);
    span(r.mreq, lo, hi);
    lo = lo & ~(w - 64'd1);
    hi = hi | (w - 64'd1);
  endfunction

  // The manager port's converter splits transactions (a downsizer before the fabric): every
  // piece is then a transaction of its own in the fabric, with its own fabric ID (the remapper
  // may give a later piece another entry once the earlier pieces have completed).
  function bit mgr_splits(int unsigned m);
    return model.mgr_bytes[m] > fab_bytes;
  endfunction

  // A downsizer is on the path (the only converter that splits a transaction).
  function bit splits(int unsigned m, int unsigned s);
    return model.mgr_bytes[m] > fab_bytes || model.sub_bytes[s] < fab_bytes;
  endfunction

  // Bytes of piece p that transaction o still needs.
  function int unsigned needed_by(hk_conv_orig o, hk_axi_txn p, int unsigned bus);
    int unsigned l0;
    int unsigned l1;
    int unsigned n;
    bit [63:0] base;
    n = 0;
    for (int unsigned b = 0; b <= int'(p.len); b++) begin
      lanes(p, b, bus, base, l0, l1);
      for (int unsigned l = l0; l <= l1; l++) begin
        if (o.need.exists(base + 64'(l)) && o.need[base+64'(l)] > 0) n++;
      end
    end
    return n;
  endfunction

  // Takes the bytes of piece p off what o needs.
  function void take_bytes(hk_conv_orig o, hk_axi_txn p, int unsigned bus);
    int unsigned l0;
    int unsigned l1;
    bit [63:0] base;
    bit [63:0] a;
    for (int unsigned b = 0; b <= int'(p.len); b++) begin
      lanes(p, b, bus, base, l0, l1);
      for (int unsigned l = l0; l <= l1; l++) begin
        a = base + 64'(l);
        if (o.need.exists(a) && o.need[a] > 0) begin
          o.need[a]--;
          o.left--;
        end else begin
          o.extra++;
        end
      end
    end
  endfunction

  // 1 when every byte lane of every beat of piece p lies in [lo, hi].
  function bit in_span(hk_axi_txn p, int unsigned bus, bit [63:0] lo, bit [63:0] hi);
    int unsigned l0;
    int unsigned l1;
    bit [63:0] base;
    for (int unsigned b = 0; b <= int'(p.len); b++) begin
      lanes(p, b, bus, base, l0, l1);
      if (base + 64'(l0) < lo || base + 64'(l1) > hi) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Response codes from best to worst: EXOKAY, OKAY, SLVERR, DECERR.
  static function int unsigned resp_rank(bit [1:0] r);
    case (r)
      hk_ref_model::RESP_EXOKAY: return 0;
      hk_ref_model::RESP_OKAY: return 1;
      hk_ref_model::RESP_SLVERR: return 2;
      default: return 3;
    endcase
  endfunction

  static function bit [1:0] worse(bit [1:0] a, bit [1:0] b);
    return (resp_rank(b) > resp_rank(a)) ? b : a;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------------------------
  // A request at subordinate s whose fabric ID names manager m, on a converted path.
  function void sub_req(int unsigned s, hk_axi_txn t, int unsigned m);
    hk_conv_piece p;
    hk_model_txn settled[$];
    string why;
    int unsigned k;
    p = new(s, m, t);
    n_pieces++;
    // The memory image follows the subordinate's own order at once, matched or not (a
    // subordinate's own exclusive monitor may refuse a write: hk_exatom_model).
    if (t.is_write) begin
      if (model.exa.conv_piece(s, t)) model.sub_write(s, t, sb.now(), settled);
      foreach (settled[i]) begin
        if (settled[i].deferred && settled[i].mrsp != null) sb.mem_check(settled[i], 1'b1);
      end
    end else begin
      void'(model.exa.conv_piece(s, t));
      p.snap = new();
      p.snap.is_write = 1'b0;
      p.snap.mgr = m;
      p.snap.sub = s;
      p.snap.sreq = t;
      p.snap.fid = t.id;
      p.snap.uid = sb.uid_cnt++;
      model.mem[s].snapshot(p.snap, t.addr & model.addr_mask, t.len, t.size, t.burst,
                            model.sub_bytes[s], t.t_req);
    end
    rsp_q[sb.key_sub(s, t.is_write, t.id)].push_back(p);
    sb.n_chk[hk_scoreboard::CHK_REQ_FIELDS]++;
    if (!t.legal(why, model.sub_bytes[s])) begin
      sb.err(hk_scoreboard::CHK_REQ_FIELDS, $sformatf(
             "subordinate %0d, %s fabric ID 0x%0h, address 0x%0h: illegal on its %0d-bit bus: %s",
             s,
             t.is_write ? "write" : "read",
             t.id,
             t.addr,
             8 * model.sub_bytes[s],
             why
             ));
    end
    k = sb.key_route(m, s, t.is_write);
    wait_q[k].push_back(p);
    match_waiting(k);
  endfunction

  // A manager request routed over a converted path was queued: waiting pieces may match it.
  function void mgr_req(int unsigned m, int unsigned s, bit is_write);
    match_waiting(sb.key_route(m, s, is_write));
  endfunction

  function void match_waiting(int unsigned k);
    hk_conv_piece p;
    hk_conv_orig  o;
    while (wait_q.exists(
        k
    ) && wait_q[k].size() > 0) begin
      p = wait_q[k][0];
      o = candidate(k, p);
      if (o == null) break;
      void'(wait_q[k].pop_front());
      attach(k, o, p);
    end
    if (wait_q.exists(k) && wait_q[k].size() == 0) wait_q.delete(k);
  endfunction

  // Header fields that a width converter keeps on every piece (unit page, "Fields passed
  // unchanged") agree with the model's expectation for r.
  function bit hdr_same(hk_model_txn r, hk_axi_txn t);
    return t.cache == r.x_cache && t.prot == r.x_prot && (r.x_qos_ok == 0 ? t.qos == r.x_qos :
        r.x_qos_ok[t.qos]) &&
        t.region == r.x_region && (t.user & model.user_mask) == r.x_user &&
        (!t.is_write || t.atop == r.x_atop);
  endfunction

  function bit fits(hk_conv_orig o, hk_conv_piece p);
    bit [63:0] lo;
    bit [63:0] hi;
    if (o.pieces.size() > 0 && !mgr_splits(o.r.mgr) && p.req.id != o.pieces[0].req.id) return 1'b0;
    range_of(o.r, p.sub, lo, hi);
    if (!in_span(p.req, model.sub_bytes[p.sub], lo, hi)) return 1'b0;
    return needed_by(o, p.req, model.sub_bytes[p.sub]) > 0;
  endfunction

  // The next manager transaction of route queue k for piece p. After a port reset, requests
  // that p does not fit and that the reset lets be skipped leave the queue first. A read piece
  // that the head does not take may belong to a later read that passed the head while the head
  // was parked in the subordinate node (parked_read).
  function hk_conv_orig open_next(int unsigned k, hk_conv_piece p);
    hk_model_txn r;
    hk_conv_orig o;
    int unsigned i;
    forever begin
      if (!sb.route_q.exists(k) || sb.route_q[k].size() == 0) return null;
      r = sb.route_q[k][0];
      o = new(r);
      fill_need(o);
      // A request the reset lets vanish is passed over when p moves none of its bytes, or when
      // p carries header fields that the converters keep and that differ from its (an abandoned
      // request and a new one of the same manager can cover the same bytes).
      if (!sb.prst.active || !sb.prst.skippable(r) || (fits(o, p) && hdr_same(r, p.req))) break;
      if (sb.route_q[k].size() < 2) return null;  // p may belong to a later request
      sb.prst.drop_head(k);
    end
    i = 0;
    if (!p.req.is_write && !(fits(o, p) && hdr_same(r, p.req))) begin
      hk_conv_orig oi;
      oi = parked_read(k, p, i);
      if (oi != null) begin
        o = oi;
        r = oi.r;
        sb.n_park_pass++;
      end
    end
    void'(sb.take_route(k, i));
    rec_of_uid[r.uid] = o;
    open_q[k] = o;
    n_orig++;
    return o;
  endfunction

  // A later read i of route queue k that piece p belongs to (its bytes and the header fields the
  // converters keep) and that may have passed the older reads of its manager while they were
  // parked in the subordinate node (hk_scoreboard::parked_pass: the atomic engine's lock, the
  // exclusive monitor's park); null when there is none.
  function hk_conv_orig parked_read(int unsigned k, hk_conv_piece p, output int unsigned i);
    hk_conv_orig o;
    i = 0;
    for (int unsigned j = 1; j < sb.route_q[k].size() && j < hk_scoreboard::SEARCH_DEPTH; j++) begin
      o = new(sb.route_q[k][j]);
      fill_need(o);
      if (fits(o, p) && hdr_same(o.r, p.req) && sb.parked_pass(p.sub, k, j)) begin
        i = j;
        return o;
      end
    end
    return null;
  endfunction

  function void fill_need(hk_conv_orig o);
    hk_axi_txn m;
    int unsigned mb;
    int unsigned l0;
    int unsigned l1;
    bit [63:0] base;
    m  = o.r.mreq;
    mb = model.mgr_bytes[o.r.mgr];
    for (int unsigned b = 0; b <= int'(m.len); b++) begin
      lanes(m, b, mb, base, l0, l1);
      for (int unsigned l = l0; l <= l1; l++) begin
        if (o.need.exists(base + 64'(l))) o.need[base+64'(l)]++;
        else o.need[base+64'(l)] = 1;
        o.left++;
        o.total++;
      end
    end
  endfunction

  // Transaction r got its response at the manager from a clock converter's error answer
  // (hk_sb_port_reset); pieces of it that still reach the subordinate go to its stray record.
  function void left(hk_model_txn r);
    int unsigned k;
    hk_conv_orig o;
    k = sb.key_route(r.mgr, r.sub, r.is_write);
    if (open_q.exists(k) && open_q[k].r == r) open_q.delete(k);
    o = new(r);
    o.stray = 1'b1;
    left_q[k].push_back(o);
    if (left_q[k].size() > 16) void'(left_q[k].pop_front());
  endfunction

  // The manager transaction piece p belongs to, or null while none is known yet.
  function hk_conv_orig candidate(int unsigned k, hk_conv_piece p);
    hk_conv_orig o;
    bit [63:0] lo;
    bit [63:0] hi;
    if (open_q.exists(k) && fits(open_q[k], p)) return open_q[k];
    if (left_q.exists(k)) begin
      foreach (left_q[k][i]) begin
        range_of(left_q[k][i].r, p.sub, lo, hi);
        if (in_span(p.req, model.sub_bytes[p.sub], lo, hi)) return left_q[k][i];
      end
    end
    if (open_q.exists(k)) begin
      o = open_q[k];
      if (fits(o, p)) return o;
      // The open transaction's pieces ended short of its bytes, or this piece is out of place.
      if (sb.route_q.exists(k) && sb.route_q[k].size() > 0) begin
        sb.err(hk_scoreboard::CHK_REQ_FIELDS, $sformatf(
               {
                 "%s: the subordinate's pieces move %0d of its %0d bytes before a request",
                 " (address 0x%0h, len %0d, size %0d) that does not belong to it"
               },
               o.r.where_str(),
               o.total - o.left,
               o.total,
               p.req.addr,
               p.req.len,
               p.req.size
               ));
        open_q.delete(k);
      end else begin
        return null;  // may belong to a transaction the manager's monitor has not posted yet
      end
    end
    o = open_next(k, p);
    if (o == null) return null;
    if (!fits(o, p)) begin
      range_of(o.r, p.sub, lo, hi);
      sb.err(hk_scoreboard::CHK_REQ_FIELDS, $sformatf(
             {
               "%s: subordinate request (address 0x%0h, len %0d, size %0d, burst %s) moves bytes",
               " outside the transaction's range 0x%0h..0x%0h or none of its %0d bytes"
             },
             o.r.where_str(),
             p.req.addr,
             p.req.len,
             p.req.size,
             hk_axi_txn::burst_name(
                 p.req.burst
             ),
             lo,
             hi,
             o.total
             ));
    end
    return o;
  endfunction

  // Piece p belongs to manager transaction o.
  function void attach(int unsigned k, hk_conv_orig o, hk_conv_piece p);
    hk_model_txn r;
    hk_axi_txn t;
    string d;
    string msg;
    r = o.r;
    t = p.req;
    p.orig = o;
    o.pieces.push_back(p);
    if (o.stray) begin
      n_stray++;
      return;
    end
    take_bytes(o, t, model.sub_bytes[p.sub]);
    model.exa.conv_attach(p.sub, r, t, o.pieces.size() == 1);
    msg = model.exa.conv_lock_check(p.sub, r, t);
    sb.n_chk[hk_scoreboard::CHK_ORDER]++;
    if (msg != "") sb.err(hk_scoreboard::CHK_ORDER, $sformatf("subordinate %0d: %s", p.sub, msg));
    if (o.pieces.size() == 2) n_multi++;
    // Header fields a width converter keeps (AxLOCK: at completion).
    d = "";
    if (t.cache != r.x_cache)
      d = {d, $sformatf(" cache 0x%0h (expected 0x%0h)", t.cache, r.x_cache)};
    if (t.prot != r.x_prot) d = {d, $sformatf(" prot 0x%0h (expected 0x%0h)", t.prot, r.x_prot)};
    if (!model.qos_observed(r, t.qos))
      d = {d, $sformatf(" qos 0x%0h (expected one of 0x%04h)", t.qos, r.x_qos_ok)};
    if (t.region != r.x_region)
      d = {d, $sformatf(" region %0d (expected %0d)", t.region, r.x_region)};
    if ((t.user & model.user_mask) != r.x_user)
      d = {d, $sformatf(" user 0x%0h (expected 0x%0h)", t.user, r.x_user)};
    if (t.is_write && t.atop != r.x_atop)
      d = {d, $sformatf(" atop 0x%0h (expected 0x%0h)", t.atop, r.x_atop)};
    sb.n_chk[hk_scoreboard::CHK_REQ_FIELDS]++;
    sb.n_chk[hk_scoreboard::CHK_ROUTE]++;
    if (d != "")
      sb.err(hk_scoreboard::CHK_REQ_FIELDS, $sformatf(
             "%s: piece %0d at address 0x%0h: fields changed:%s",
             r.where_str(),
             o.pieces.size() - 1,
             t.addr,
             d
             ));
    sb.n_chk[hk_scoreboard::CHK_FID]++;
    if (mgr_splits(r.mgr)) begin
      // Each piece is a fabric transaction: its rid is issued and retired on its own. Where the
      // subordinate's downsizer splits too (a 512-bit manager to a port narrower than the
      // fabric), a fabric piece may reach the subordinate as several pieces that the model
      // cannot group: those are checked for their rid but not counted against the manager's
      // outstanding limit, which the model then does not check on that path.
      if (p.snap == null) begin
        p.snap = new();
        p.snap.is_write = t.is_write;
        p.snap.sreq = t;
        p.snap.uid = sb.uid_cnt++;
      end
      p.snap.mgr = r.mgr;
      p.snap.sub = p.sub;
      p.snap.id = r.id;
      p.snap.fid = t.id;
      p.snap.rid = model.fid_rid(t.id);
      msg = model.rid_issue(p.snap, model.sub_bytes[p.sub] >= fab_bytes);
      if (msg != "") sb.err(hk_scoreboard::CHK_FID, $sformatf("%s: %s", r.where_str(), msg));
      if (p.rsp != null) model.rid_retire(p.snap);
    end
    if (o.pieces.size() == 1) begin
      r.sreq = t;
      r.fid  = t.id;
      r.rid  = model.fid_rid(t.id);
      if (!mgr_splits(r.mgr)) begin
        msg = model.rid_issue(r);
        if (msg != "") sb.err(hk_scoreboard::CHK_FID, $sformatf("%s: %s", r.where_str(), msg));
      end
      r.lat_addr = longint'(t.t_req) - longint'(r.mreq.t_req);
      sb.lat_add(t.is_write ? hk_scoreboard::LAT_AW : hk_scoreboard::LAT_AR, r.lat_addr);
      if (t.is_write) begin
        r.lat_wdata = longint'(t.t_data) - longint'(r.mreq.t_data);
        sb.lat_add(hk_scoreboard::LAT_W, r.lat_wdata);
      end
    end else if (t.id != r.fid && !mgr_splits(r.mgr)) begin
      sb.err(hk_scoreboard::CHK_FID, $sformatf(
             "%s: piece %0d carries fabric ID 0x%0h, the first piece 0x%0h",
             r.where_str(),
             o.pieces.size() - 1,
             t.id,
             r.fid
             ));
    end
    model.arb_note(p.sub, r.mgr, t.is_write, int'(t.len) + 1, t.t_req);
    if (o.complete()) begin
      if (open_q.exists(k) && open_q[k] == o) open_q.delete(k);
      check_pieces(o);
      if (r.is_write) check_write(o);
    end
    update_answered(o);
  endfunction

  // A transaction complete at the subordinate: the number of pieces and AxLOCK on each.
  function void check_pieces(hk_conv_orig o);
    bit x_lock;
    sb.n_chk[hk_scoreboard::CHK_REQ_FIELDS]++;
    if (!splits(o.r.mgr, o.r.sub) && o.pieces.size() != 1)
      sb.err(hk_scoreboard::CHK_REQ_FIELDS, $sformatf(
             "%s: %0d pieces at the subordinate on a path without a downsizer (expected one)",
             o.r.where_str(),
             o.pieces.size()
             ));
    x_lock = (o.pieces.size() == 1) ? o.r.x_lock : 1'b0;
    foreach (o.pieces[i]) begin
      if (o.pieces[i].req.lock != x_lock) begin
        sb.err(hk_scoreboard::CHK_REQ_FIELDS, $sformatf(
               "%s: piece %0d of %0d has AxLOCK %0d, expected %0d",
               o.r.where_str(),
               i,
               o.pieces.size(),
               o.pieces[i].req.lock,
               x_lock
               ));
        break;
      end
    end
  endfunction

  // Every byte the pieces write against the bytes the manager wrote.
  function void check_write(hk_conv_orig o);
    bit [7:0] q[bit [63:0]][$];
    hk_axi_txn m;
    hk_axi_txn t;
    int unsigned lo;
    int unsigned hi;
    int unsigned mb;
    int unsigned sbb;
    bit [63:0] base;
    bit [63:0] a;
    int unsigned n_bad;
    int unsigned n_extra;
    int unsigned n_lost;
    string first;
    bit [7:0] v;
    o.data_done = 1'b1;
    m = o.r.mreq;
    mb = model.mgr_bytes[o.r.mgr];
    sb.n_chk[hk_scoreboard::CHK_WDATA]++;
    for (int unsigned b = 0; b < m.data.size(); b++) begin
      lanes(m, b, mb, base, lo, hi);
      for (int unsigned l = lo; l <= hi; l++) begin
        if (b < m.strb.size() && m.strb[b][l]) q[base+64'(l)].push_back(m.data[b][8*l+:8]);
      end
    end
    // An exclusive write that the crossbar's monitor failed writes nothing (every strobe 0).
    if (o.r.fab_excl && o.r.excl_decided && !o.r.excl_pass) q.delete();
    n_bad   = 0;
    n_extra = 0;
    first   = "";
    foreach (o.pieces[i]) begin
      t   = o.pieces[i].req;
      sbb = model.sub_bytes[o.pieces[i].sub];
      for (int unsigned b = 0; b < t.data.size(); b++) begin
        lanes(t, b, sbb, base, lo, hi);
        for (int unsigned l = lo; l <= hi; l++) begin
          if (b >= t.strb.size() || !t.strb[b][l]) continue;
          a = base + 64'(l);
          if (!q.exists(a) || q[a].size() == 0) begin
            n_extra++;
            if (first == "")
              first = $sformatf(
                  "piece %0d beat %0d writes address 0x%0h, not written by the manager (or again)",
                  i,
                  b,
                  a
              );
            continue;
          end
          v = q[a].pop_front();
          if (v != t.data[b][8*l+:8]) begin
            n_bad++;
            if (first == "")
              first = $sformatf(
                  "piece %0d beat %0d writes 0x%02h to address 0x%0h, the manager wrote 0x%02h",
                  i,
                  b,
                  t.data[b][8*l+:8],
                  a,
                  v
              );
          end
        end
      end
    end
    n_lost = 0;
    foreach (q[a2]) begin
      n_lost += q[a2].size();
      if (q[a2].size() > 0 && first == "")
        first = $sformatf("the byte the manager wrote to address 0x%0h was not written", a2);
    end
    // A write abandoned by a manager port reset may end in beats without strobes.
    if (sb.prst.relaxed_w.exists(o.r.uid)) n_lost = 0;
    if (n_bad + n_extra + n_lost != 0)
      sb.err(hk_scoreboard::CHK_WDATA, $sformatf(
             "%s: %s; %0d bytes differ, %0d extra, %0d lost over %0d pieces",
             o.r.where_str(),
             first,
             n_bad,
             n_extra,
             n_lost,
             o.pieces.size()
             ));
  endfunction

  function void update_answered(hk_conv_orig o);
    if (o.stray || o.r.srsp != null || !o.all_answered()) return;
    o.r.srsp = o.pieces[o.pieces.size()-1].rsp;
    model.rid_retire(o.r);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------------------------
  // A response at subordinate s on a converted path.
  function void sub_rsp(int unsigned s, hk_axi_txn t);
    int unsigned  k;
    hk_conv_piece p;
    k = sb.key_sub(s, t.is_write, t.id);
    sb.n_chk[hk_scoreboard::CHK_ORDER]++;
    if (!rsp_q.exists(k) || rsp_q[k].size() == 0) begin
      sb.err(hk_scoreboard::CHK_ORDER, $sformatf(
             "subordinate %0d sent a %s response for fabric ID 0x%0h with no such request there",
             s,
             t.is_write ? "B" : "R",
             t.id
             ));
      return;
    end
    p = rsp_q[k].pop_front();
    if (rsp_q[k].size() == 0) rsp_q.delete(k);
    p.rsp = t;
    if (!t.is_write) begin
      sb.n_chk[hk_scoreboard::CHK_RLAST]++;
      if (t.data.size() != int'(p.req.len) + 1)
        sb.err(hk_scoreboard::CHK_RLAST, $sformatf(
               "subordinate %0d, fabric ID 0x%0h, address 0x%0h: %0d R beats for ARLEN+1 = %0d",
               s,
               t.id,
               p.req.addr,
               t.data.size(),
               int'(p.req.len) + 1
               ));
      p.snap.mrsp = t;
      sb.mem_check(p.snap, 1'b0);
    end
    if (p.orig != null && mgr_splits(p.mgr) && p.snap != null) model.rid_retire(p.snap);
    if (p.orig != null) update_answered(p.orig);
  endfunction

  // Worst B code over the pieces of o.
  function bit [1:0] worst_bresp(hk_conv_orig o);
    bit [1:0] w;
    w = hk_ref_model::RESP_EXOKAY;
    foreach (o.pieces[i]) if (o.pieces[i].rsp != null) w = worse(w, o.pieces[i].rsp.bresp);
    return w;
  endfunction

  // Compares the read data and RRESP at the manager (t) with the pieces' data. Returns the number
  // of differing bytes and beats; first describes the first difference.
  function int unsigned read_diff(hk_conv_orig o, hk_axi_txn t, output string first);
    bit [7:0] qd[bit [63:0]][$];
    bit [1:0] qr[bit [63:0]][$];
    hk_axi_txn p;
    int unsigned lo;
    int unsigned hi;
    int unsigned pb;
    int unsigned mb;
    bit [63:0] base;
    bit [63:0] a;
    bit [1:0] x;
    bit [7:0] v;
    int unsigned n;
    hk_axi_txn m;
    first = "";
    n = 0;
    foreach (o.pieces[i]) begin
      p = o.pieces[i].rsp;
      if (p == null) continue;
      pb = model.sub_bytes[o.pieces[i].sub];
      for (int unsigned b = 0; b < p.data.size() && b <= int'(o.pieces[i].req.len); b++) begin
        lanes(o.pieces[i].req, b, pb, base, lo, hi);
        for (int unsigned l = lo; l <= hi; l++) begin
          qd[base+64'(l)].push_back(p.data[b][8*l+:8]);
          qr[base+64'(l)].push_back((b < p.rresp.size()) ? p.rresp[b] : 2'b00);
        end
      end
    end
    m  = o.r.mreq;
    mb = model.mgr_bytes[o.r.mgr];
    for (int unsigned b = 0; b < t.data.size() && b <= int'(m.len); b++) begin
      lanes(m, b, mb, base, lo, hi);
      x = hk_ref_model::RESP_EXOKAY;
      for (int unsigned l = lo; l <= hi; l++) begin
        a = base + 64'(l);
        if (!qd.exists(a) || qd[a].size() == 0) begin
          n++;
          if (first == "")
            first = $sformatf("beat %0d lane %0d: no piece returned address 0x%0h", b, l, a);
          continue;
        end
        v = qd[a].pop_front();
        x = worse(x, qr[a].pop_front());
        if (v != t.data[b][8*l+:8]) begin
          n++;
          if (first == "")
            first = $sformatf(
                "beat %0d lane %0d (address 0x%0h): 0x%02h at the manager, 0x%02h from the piece",
                b,
                l,
                a,
                t.data[b][8*l+:8],
                v
            );
        end
      end
      x = model.expected_rresp(o.r, b, x);
      if (b >= t.rresp.size() || t.rresp[b] != x) begin
        n++;
        if (first == "")
          first = $sformatf(
              "beat %0d: RRESP %0d at the manager, the worst of its subordinate beats is %0d",
              b,
              (b < t.rresp.size()) ? t.rresp[b] : 2'd0,
              x
          );
      end
    end
    return n;
  endfunction

  // 1 when response t at the manager is what the pieces of r answer (the scoreboard uses it to
  // find the transaction a response belongs to).
  function bit rsp_matches(hk_model_txn r, hk_axi_txn t);
    hk_conv_orig o;
    string first;
    if (!rec_of_uid.exists(r.uid)) return 1'b0;
    o = rec_of_uid[r.uid];
    if (!o.all_answered()) return 1'b0;
    if (t.is_write) return t.bresp == model.expected_bresp(r, worst_bresp(o));
    if (t.data.size() != int'(r.mreq.len) + 1) return 1'b0;
    return read_diff(o, t, first) == 0;
  endfunction

  // The manager's response t to r, a transaction on a converted path.
  function void check_rsp(hk_model_txn r, hk_axi_txn t);
    hk_conv_orig o;
    bit [1:0] x;
    string first;
    int unsigned n;
    if (!rec_of_uid.exists(r.uid)) begin
      sb.err(
          hk_scoreboard::CHK_ORDER, $sformatf(
          "%s: response at the manager, but no request of it reached the subordinate", r.where_str()
          ));
      return;
    end
    o = rec_of_uid[r.uid];
    sb.n_chk[hk_scoreboard::CHK_ORDER]++;
    if (!o.all_answered()) begin
      sb.err(hk_scoreboard::CHK_ORDER, $sformatf(
             {
               "%s: response at the manager before the subordinate answered every piece",
               " (%0d of %0d answered, %0d of %0d bytes requested)"
             },
             r.where_str(),
             o.n_answered(),
             o.pieces.size(),
             o.total - o.left,
             o.total
             ));
    end
    if (t.is_write) begin
      sb.n_chk[hk_scoreboard::CHK_RESP]++;
      x = model.expected_bresp(r, worst_bresp(o));
      if (t.bresp != x)
        sb.err(hk_scoreboard::CHK_RESP, $sformatf(
               "%s: BRESP %0d at the manager, the worst of its %0d pieces' responses is %0d",
               r.where_str(),
               t.bresp,
               o.pieces.size(),
               x
               ));
      if (r.srsp != null) begin
        r.lat_rsp = longint'(t.t_rsp) - longint'(r.srsp.t_rsp);
        sb.lat_add(hk_scoreboard::LAT_B, r.lat_rsp);
      end
      return;
    end
    sb.check_rlast(r, t);
    sb.n_chk[hk_scoreboard::CHK_RDATA_PASS]++;
    sb.n_chk[hk_scoreboard::CHK_RESP]++;
    n = read_diff(o, t, first);
    if (n != 0)
      sb.err(hk_scoreboard::CHK_RDATA_PASS, $sformatf(
             "%s: %s; %0d bytes or codes differ over %0d pieces",
             r.where_str(),
             first,
             n,
             o.pieces.size()
             ));
    if (o.pieces.size() > 0 && o.pieces[0].rsp != null) begin
      r.lat_rsp = longint'(t.t_data) - longint'(o.pieces[0].rsp.t_data);
      sb.lat_add(hk_scoreboard::LAT_R, r.lat_rsp);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // End of test and reset
  // ---------------------------------------------------------------------------------------------
  function void final_check();
    foreach (wait_q[k]) match_waiting(k);
    sb.n_chk[hk_scoreboard::CHK_END]++;
    foreach (wait_q[k]) begin
      foreach (wait_q[k][i]) begin
        sb.err(hk_scoreboard::CHK_ROUTE, $sformatf(
               {
                 "subordinate %0d, %s fabric ID 0x%0h, address 0x%0h: matches no request of",
                 " manager %0d (duplicated or invented)"
               },
               wait_q[k][i].sub,
               wait_q[k][i].req.is_write ? "write" : "read",
               wait_q[k][i].req.id,
               wait_q[k][i].req.addr,
               wait_q[k][i].mgr
               ));
      end
    end
    foreach (open_q[k]) begin
      sb.err(hk_scoreboard::CHK_END, $sformatf(
             "%s: the subordinate's pieces move only %0d of its %0d bytes",
             open_q[k].r.where_str(),
             open_q[k].total - open_q[k].left,
             open_q[k].total
             ));
    end
    $display("%s", $sformatf(
                       {"hk_scoreboard: converted paths: %0d manager transactions in %0d pieces",
                        " (%0d split, %0d stray)"}, n_orig, n_pieces, n_multi, n_stray));
  endfunction

  // Reset of subordinate port s (hk_sb_port_reset): every transaction with a piece at s that
  // has no response there, or with pieces still to come, must get the converter's error answer;
  // the bytes of its writes become unknown; its pieces leave.
  function void sub_down(int unsigned s, hk_sb_port_reset pr);
    int unsigned keys [$];
    hk_model_txn lefts[$];  // split by the manager's downsizer: later pieces may still come
    foreach (rsp_q[k]) begin
      if ((k >> 17) != s) continue;
      keys.push_back(k);
      foreach (rsp_q[k][i]) begin
        if (rsp_q[k][i].orig == null) continue;
        pr.err_expect[rsp_q[k][i].orig.r.uid] = 1'b1;
        if (mgr_splits(rsp_q[k][i].orig.r.mgr)) lefts.push_back(rsp_q[k][i].orig.r);
        if (rsp_q[k][i].orig.r.is_write)
          model.forget_write(rsp_q[k][i].orig.r.mgr, rsp_q[k][i].orig.r.mreq);
        model.rid_retire(rsp_q[k][i].orig.r);
        if (rsp_q[k][i].snap != null) model.rid_retire(rsp_q[k][i].snap);
      end
    end
    foreach (keys[i]) rsp_q.delete(keys[i]);
    keys.delete();
    foreach (open_q[k]) begin
      if (open_q[k].r.sub != s) continue;
      keys.push_back(k);
      pr.err_expect[open_q[k].r.uid] = 1'b1;
      if (mgr_splits(open_q[k].r.mgr)) lefts.push_back(open_q[k].r);
      if (open_q[k].r.is_write) model.forget_write(open_q[k].r.mgr, open_q[k].r.mreq);
      model.rid_retire(open_q[k].r);
    end
    foreach (keys[i]) open_q.delete(keys[i]);
    keys.delete();
    foreach (wait_q[k]) if (((k >> 1) & 15) == s) keys.push_back(k);
    foreach (keys[i]) wait_q.delete(keys[i]);
    foreach (lefts[i]) left(lefts[i]);
  endfunction

  // Reset under traffic: the bytes of writes that were split and only partly reached the
  // subordinate become unknown; every in-flight record goes.
  function void flush();
    foreach (open_q[k]) begin
      if (open_q[k].r.is_write) model.forget_write(open_q[k].r.mgr, open_q[k].r.mreq);
    end
    open_q.delete();
    wait_q.delete();
    rsp_q.delete();
    rec_of_uid.delete();
    left_q.delete();
  endfunction
endclass
