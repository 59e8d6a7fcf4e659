// Hickory-AXI reference model: exclusive accesses and atomics across the crossbar. Owned by
// hk_ref_model (member exa) and called from the scoreboard where it observes a transaction;
// it predicts and returns what is wrong, the scoreboard counts and reports. Written from the
// AMBA AXI protocol specification ("Exclusive accesses", "Atomic transactions") and the unit
// pages of the exclusive monitor and the atomic engine.
// - Classification (route): an exclusive to a subordinate without native exclusives is decided
//   by the crossbar's exclusive monitor (fab_excl); it must reach the subordinate with
//   AxLOCK = 0 (the subordinate cannot take exclusives). An atomic to a subordinate without
//   native atomics is executed by the crossbar's atomic engine (fab_atomic) and reaches the
//   subordinate as the engine's read and write. While the top level has neither unit
//   (hk_dv_cfg::fabric_exatom = 0) every exclusive and atomic passes unchanged.
// - Exclusive state per subordinate: hk_excl_model (the native rules of the subordinate agent)
//   or hk_excl_ref (the crossbar's monitor, updated at the unit's order points from the records
//   of hk_excl_probe; it compares every exclusive write's pass or fail with the unit's and
//   keeps the outcomes per pair for the scoreboard, xdrain and excl_act).
// - Responses: a legal fabric exclusive read gets EXOKAY for OKAY; a fabric exclusive write
//   that passes is forwarded and gets EXOKAY for OKAY (errors pass unchanged); one that fails
//   is not forwarded at all: the monitor drains its W beats and answers OKAY itself
//   (subordinate node page, "Ordering rules of the node"). The scoreboard reports such a write
//   at its B (excl_unforwarded); a write that reached the subordinate although the unit failed
//   it, or one the unit forwarded that never reached it, is an error.
// - No exclusive support (HK_SUB_EXCL_NONE[s] = 1): no monitor; an exclusive reaches the
//   subordinate as a normal access (AxLOCK 0) and gets the subordinate's OKAY, never EXOKAY.
// - Atomic legality (atomic engine page, "Transactions and legality"): an atomic the engine
//   does not take is answered by the engine with SLVERR and R beats of zero data and SLVERR
//   (AtomicLoad, AtomicSwap and the reserved codes AWLEN + 1 of them, AtomicCompare
//   max(1, (AWLEN + 1) / 2)); nothing reaches the subordinate.
// - Memory: a native atomic is applied to the memory image as the write of its result,
//   computed by hk_atomic_model from the image; a failed native exclusive write is not applied.
// - Atomic engine: its read is the atomic's bytes (ARADDR = AWADDR, INCR, min(IB, fabric bytes)
//   per beat) with the atomic's fabric ID; the original value V is what the subordinate returned
//   (its data is checked against the memory image like any read); the write carries
//   hk_atomic_model's result on exactly the IB bytes, or is absent after a read error or a
//   failed compare; R at the manager carries V; B follows the response table of the engine's
//   unit page. Between the engine's read and the end of its write no other request that
//   overlaps the atomic's container reaches the subordinate (hazard lock); the range compared
//   is that of the fabric request as it left the engine, also where a subordinate port's width
//   converter reshapes it (conv_lock_check).
class hk_exatom_model;
  localparam int unsigned MAX_PORTS = hk_dv_cfg::MAX_PORTS;  // fabric managers, subordinates
  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] EXOKAY = 2'b01;
  localparam bit [1:0] SLVERR = 2'b10;

  typedef struct {
    bit [63:0] lo;
    bit [63:0] hi;
    longint unsigned from;  // engine read's AR handshake at the subordinate
    longint unsigned upto;  // end of the lock (the write's B, or the read's last beat)
    bit open;
    int unsigned mgr;
    int unsigned uid;  // the atomic's (a manager may have several atomics at one subordinate)
  } lock_t;

  int unsigned num_sub;
  int unsigned fab_bytes;
  int unsigned sub_bytes[MAX_PORTS];
  int unsigned mgr_bytes[MAX_PORTS];
  int unsigned rid_w;
  bit fabric;
  bit native_excl[MAX_PORTS];
  bit native_atomic[MAX_PORTS];
  bit excl_none[MAX_PORTS];
  hk_excl_model excl[];
  hk_excl_ref xref[];  // the crossbar's monitor (null where the subordinate has none)

  // Fabric atomics routed to a subordinate and not answered at the manager, per {manager,
  // subordinate}, oldest first.
  hk_model_txn eng_q[int unsigned][$];
  // Hazard locks per subordinate (recent ones kept for requests reported late).
  lock_t locks[int unsigned][$];

  longint unsigned n_excl_rd;
  longint unsigned n_excl_wr_ok;
  longint unsigned n_excl_wr_fail;
  longint unsigned n_excl_wr_unfwd;  // failed and answered by the monitor (not forwarded)
  longint unsigned n_excl_none;  // exclusives to a subordinate without exclusive support
  longint unsigned n_atomic_illegal;
  longint unsigned n_atomic;
  longint unsigned n_atomic_checked;
  longint unsigned n_eng_rd;
  longint unsigned n_eng_wr;
  string errs[$];  // what is wrong with exclusive decisions, for the scoreboard to report

  function new(int unsigned num_sub, int unsigned sub_bytes[MAX_PORTS],
               int unsigned mgr_bytes[MAX_PORTS]);
    this.num_sub = num_sub;
    this.sub_bytes = sub_bytes;
    this.mgr_bytes = mgr_bytes;
    fab_bytes = hk_dv_cfg::data_w / 8;
    rid_w = hk_dv_cfg::rid_w;
    fabric = hk_dv_cfg::fabric_exatom;
    excl = new[num_sub];
    xref = new[num_sub];
    for (int unsigned s = 0; s < num_sub; s++) begin
      native_excl[s] = hk_dv_cfg::sub_native_excl[s];
      native_atomic[s] = hk_dv_cfg::sub_native_atomic[s];
      excl_none[s] = hk_dv_cfg::sub_excl_none[s] && !native_excl[s];
      excl[s] = new(s, native_excl[s], hk_dv_cfg::excl_monitors);
      if (fabric && !native_excl[s] && !excl_none[s])
        xref[s] = new(s, hk_dv_cfg::excl_monitors, rid_w);
    end
  endfunction

  function void reset();
    foreach (excl[s]) excl[s].reset();
    foreach (xref[s]) if (xref[s] != null) xref[s].reset();
    eng_q.delete();
    locks.delete();
  endfunction

  static function int unsigned key_ms(int unsigned m, int unsigned s);
    return (m << 8) | s;
  endfunction

  // Fabric ID fields once the write-table bit exists (architecture specification, "Fabric
  // channels"):
  // {manager index, write-table bit, rid}.
  function bit fid_wbit(bit [15:0] fid);
    return fid[rid_w];
  endfunction

  function int unsigned fid_mgr(bit [15:0] fid);
    return int'(fid) >> (rid_w + 1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Routing
  // ---------------------------------------------------------------------------------------------
  function void classify(hk_model_txn r, hk_axi_txn t);
    r.excl   = t.lock;
    r.atomic = t.is_write && t.atop != 6'd0;
    if (r.to_err) return;
    r.fab_excl   = r.excl && fabric && !native_excl[r.sub] && !excl_none[r.sub];
    r.fab_atomic = r.atomic && fabric && !native_atomic[r.sub];
    if (r.excl && fabric && !native_excl[r.sub]) r.x_lock = 1'b0;
    if (r.excl && fabric && excl_none[r.sub]) n_excl_none++;
    if (r.fab_atomic) begin
      r.a_illegal = !atomic_legal(t, mgr_bytes[r.mgr]);
      if (r.a_illegal) n_atomic_illegal++;
    end
    if (r.atomic) n_atomic++;
    if (r.fab_atomic) eng_q[key_ms(r.mgr, r.sub)].push_back(r);
  endfunction

  // The atomic engine's legality table (atomic engine page, "Transactions and legality") for
  // atomic t as it reaches the engine. Outbound bytes OB = (AWLEN + 1) * 2^AWSIZE, BB the
  // fabric's bytes per beat. The shape rules on AWLEN and AWSIZE apply where the manager port
  // runs at the fabric width (mb = fabric bytes), so that the engine sees t unchanged; behind a
  // manager port's width converter only the width-independent rules are predicted.
  function bit atomic_legal(hk_axi_txn t, int unsigned mb);
    int unsigned ob;
    int unsigned ib;
    int unsigned bb;
    bit shape;
    ob = (int'(t.len) + 1) << t.size;
    bb = fab_bytes;
    shape = (mb == fab_bytes);
    if (t.atop[5:4] == 2'b11 && t.atop != 6'b110000 && t.atop != 6'b110001) return 1'b0;
    if (t.atop != 6'b110001) begin  // AtomicStore, AtomicLoad, AtomicSwap
      if (ob != 1 && ob != 2 && ob != 4 && ob != 8) return 1'b0;
      if (shape && t.len != 8'd0) return 1'b0;
      return (t.addr % 64'(ob)) == 0;
    end
    ib = ob / 2;
    if (ob != 2 && ob != 4 && ob != 8 && ob != 16 && ob != 32) return 1'b0;
    if ((t.addr % 64'(ib)) != 0) return 1'b0;
    if (!shape) return 1'b1;
    if (ob <= bb) return t.len == 8'd0;
    if ((32'd1 << t.size) != bb || int'(t.len) + 1 != ob / bb) return 1'b0;
    if ((t.addr % 64'(ob)) != 0) return t.burst == 2'b10;
    return t.burst == 2'b01 || t.burst == 2'b10;
  endfunction

  // R beats of an atomic that returns data (atomic engine page, "Responses, exactly"):
  // AtomicLoad, AtomicSwap and the reserved 11xxxx codes AWLEN + 1, AtomicCompare
  // max(1, (AWLEN + 1) / 2); none for AtomicStore.
  static function int unsigned r_beats(hk_axi_txn t);
    int unsigned n;
    if (!t.atop[5]) return 0;
    n = int'(t.len) + 1;
    if (t.atop == 6'b110001) return (n / 2 > 1) ? n / 2 : 1;
    return n;
  endfunction

  // An atomic the firewall denied never reaches the engine: no engine read or write follows.
  function void forget(hk_model_txn r);
    int unsigned k;
    hk_model_txn q [$];
    k = key_ms(r.mgr, r.sub);
    if (!eng_q.exists(k)) return;
    q = eng_q[k];
    foreach (q[i]) begin
      if (q[i] == r) begin
        q.delete(i);
        break;
      end
    end
    eng_q[k] = q;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------------------------
  function bit [1:0] bresp(hk_model_txn r, bit [1:0] sub_resp);
    if (!r.fab_excl || !r.excl_decided) return sub_resp;
    if (r.excl_pass) return (sub_resp == OKAY) ? EXOKAY : sub_resp;
    return (sub_resp == EXOKAY) ? OKAY : sub_resp;
  endfunction

  function bit [1:0] rresp(hk_model_txn r, int unsigned beat, bit [1:0] sub_resp);
    if (r.fab_excl && r.excl_pass && sub_resp == OKAY) return EXOKAY;
    return sub_resp;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Subordinate requests
  // ---------------------------------------------------------------------------------------------
  // A read reached subordinate s (t as seen there; r null for a request matched to no manager).
  function void sub_read(int unsigned s, hk_model_txn r, hk_axi_txn t);
    if (native_excl[s] && t.lock) begin
      excl[s].excl_read(int'(t.id), t, t.t_req);
      n_excl_rd++;
    end
    // A legal exclusive read gets EXOKAY from the crossbar's monitor (its arm is hk_excl_ref's).
    if (r != null && r.fab_excl) begin
      r.excl_pass = hk_excl_model::excl_legal(t);
      r.excl_decided = 1'b1;
      n_excl_rd++;
    end
  endfunction

  // The exclusive decision on a write that reached subordinate s: 1 when it is performed
  // (every write but a failing exclusive one). Call before the write's data is checked.
  function bit decide(int unsigned s, hk_model_txn r, hk_axi_txn t);
    bit pass;
    pass = 1'b1;
    if (native_excl[s] && t.lock) pass = excl[s].native_pass(int'(t.id), t, t.t_req);
    else if (r != null && r.fab_excl) begin
      pass = fwd_excl_pass(s, r);
    end else return 1'b1;
    if (r != null) begin
      r.excl_pass = pass;
      r.excl_decided = 1'b1;
    end
    if (pass) n_excl_wr_ok++;
    else n_excl_wr_fail++;
    return pass;
  endfunction

  // The records of the crossbar's monitors so far: each reference monitor takes its cycles.
  function void xdrain();
    hk_excl_probe::rec_t q[$];
    if (hk_excl_probe::q.size() == 0) return;
    q = hk_excl_probe::q;
    hk_excl_probe::q.delete();
    foreach (q[i]) begin
      if (q[i].sub < num_sub && xref[q[i].sub] != null) begin
        xref[q[i].sub].step(q[i]);
        while (xref[q[i].sub].errs.size() > 0) errs.push_back(xref[q[i].sub].errs.pop_front());
      end else begin
        errs.push_back(
            $sformatf(
            "a record of an exclusive monitor at subordinate %0d, which has none here", q[i].sub));
      end
    end
  endfunction

  // The unit's outcome of fabric exclusive write r (its act at the monitor: forwarded or not),
  // taken from its pair's acts in order; 1 when known. An exclusive that the manager port's
  // downsizer splits reaches the monitor as normal writes and has no act.
  function bit excl_act(hk_model_txn r);
    hk_excl_ref::act_t a;
    if (r.excl_act) return 1'b1;
    if (r == null || !r.is_write || !r.fab_excl || xref[r.sub] == null) return 1'b0;
    if (!excl_reaches_monitor(r)) return 1'b0;
    xdrain();
    if (!xref[r.sub].take_act(r.mgr, r.id, a)) return 1'b0;
    r.excl_act = 1'b1;
    r.excl_decided = 1'b1;
    r.excl_pass = a.fwd;
    return 1'b1;
  endfunction

  // A fabric exclusive write r reached subordinate s: the monitor forwards only a passing one.
  // Returns 1 when the unit passed it (the reference monitor's own decision was compared at the
  // act); otherwise 0 with an error in errs (the write is then expected to change nothing and
  // clear nothing, so that the one fault is reported once).
  function bit fwd_excl_pass(int unsigned s, hk_model_txn r);
    if (!excl_act(r)) begin
      errs.push_back($sformatf(
                     "%s: exclusive write at the subordinate, but the exclusive monitor took none",
                     r.where_str()
                     ));
      return 1'b1;
    end
    if (r.excl_pass) return 1'b1;
    errs.push_back($sformatf(
                   {
                     "%s: exclusive write at the subordinate, but the exclusive monitor failed",
                     " it (a failing exclusive write is answered by the monitor)"
                   },
                   r.where_str()
                   ));
    return 1'b0;
  endfunction

  // A fabric exclusive write r got its B at the manager and no request of it reached the
  // subordinate: the monitor failed it and answered it. Returns "" or an error.
  function string excl_unforwarded(hk_model_txn r, hk_axi_txn t);
    n_excl_wr_fail++;
    n_excl_wr_unfwd++;
    if (!excl_reaches_monitor(r))
      return "a write that reaches the exclusive monitor as a normal write was never forwarded";
    if (!excl_act(r)) begin
      r.excl_decided = 1'b1;
      r.excl_pass = 1'b0;
      return "answered at the manager, but the exclusive monitor took no exclusive write of it";
    end
    if (r.excl_pass) begin
      r.excl_pass = 1'b0;
      return "the exclusive monitor forwarded it, but no request of it reached the subordinate";
    end
    if (t.bresp != OKAY)
      return $sformatf(
          "failing exclusive write answered %0d by the monitor, expected OKAY", t.bresp
      );
    if (r.mreq.t_beat.size() > 0 && t.t_rsp <= r.mreq.t_beat[$])
      return $sformatf(
          "failing exclusive write answered in cycle %0d, not after its WLAST (cycle %0d)",
          t.t_rsp,
          r.mreq.t_beat[$]
      );
    return "";
  endfunction

  // End of test: the records left, then the crossbar monitors' figures.
  function void final_errors(ref string msgs[$]);
    xdrain();
    while (errs.size() > 0) msgs.push_back(errs.pop_front());
  endfunction

  // A write reached subordinate s with the exclusive decision pass (decide()). Returns the
  // write to apply to the memory image: t, a synthetic write of an atomic's result, or null
  // when nothing is performed.
  function hk_axi_txn sub_write(int unsigned s, hk_model_txn r, hk_axi_txn t, bit pass,
                                hk_mem_image img);
    if (native_excl[s]) begin
      if (!pass) return null;
      excl[s].native_write(t, t.t_req);
    end
    if (t.atop != 6'd0 && native_atomic[s]) return native_atomic_write(s, r, t, img);
    return t;
  endfunction

  // The memory effect of a native atomic: the write of its result, computed from the image.
  protected function hk_axi_txn native_atomic_write(int unsigned s, hk_model_txn r, hk_axi_txn t,
                                                    hk_mem_image img);
    hk_atomic_model::bytes_t ob;
    bit [7:0] orig[16];
    bit [7:0] res[16];
    bit [15:0] known;
    bit ok;
    int unsigned n;
    bit [63:0] a;
    longint unsigned last_c;
    n = hk_atomic_model::inbound_bytes(t);
    a = hk_atomic_model::inbound_addr(t);
    known = '0;
    for (int unsigned i = 0; i < 16; i++) orig[i] = 8'd0;
    for (int unsigned i = 0; i < n && i < 16; i++) begin
      hk_mem_image::word_t wd;
      bit [63:0] x;
      x  = a + 64'(i);
      wd = img.get_word(x >> 3, img.hist_seq.size());
      if (wd.known[x[2:0]]) begin
        known[i] = 1'b1;
        orig[i]  = wd.d[8*x[2:0]+:8];
      end
    end
    if (r != null) begin
      r.a_orig = orig;
      r.a_orig_known = known;
      r.a_orig_set = 1'b1;
    end
    if (n > 16 || known != 16'((32'd1 << n) - 1)) return t;  // effect unknown
    hk_atomic_model::outbound(t, sub_bytes[s], ob);
    hk_atomic_model::result(t, ob, orig, res, ok);
    if (!ok) return t;
    last_c = (t.t_beat.size() > 0) ? t.t_beat[t.t_beat.size()-1] : t.t_req;
    if (last_c < t.t_req) last_c = t.t_req;
    return bytes_write(t, a, n, res, sub_bytes[s], last_c);
  endfunction

  // A write of n bytes v at address a on a bus of bb bytes, every beat in cycle c.
  static function hk_axi_txn bytes_write(hk_axi_txn like, bit [63:0] a, int unsigned n,
                                         bit [7:0] v[16], int unsigned bb, longint unsigned c);
    hk_axi_txn w;
    w = new();
    w.is_write = 1'b1;
    w.port = like.port;
    w.id = like.id;
    w.addr = a;
    w.burst = 2'b01;
    w.size = 3'($clog2((n < bb) ? n : bb));
    w.len = 8'(((n + bb - 1) / bb) - 1);
    w.t_req = like.t_req;
    w.t_data = c;
    for (int unsigned b = 0; b <= int'(w.len); b++) begin
      bit [511:0] d;
      bit [ 63:0] sb;
      d  = '0;
      sb = '0;
      for (int unsigned i = 0; i < n; i++) begin
        bit [63:0] x;
        x = a + 64'(i);
        if (((x - hk_burst_addr::bus_base(a, bb)) / 64'(bb)) != 64'(b)) continue;
        d[8*int'(x%64'(bb))+:8] = v[i];
        sb[int'(x%64'(bb))] = 1'b1;
      end
      w.data.push_back(d);
      w.strb.push_back(sb);
      w.t_beat.push_back(c);
    end
    return w;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Paths through a width converter (hk_sb_conv matches the subordinate's pieces)
  // ---------------------------------------------------------------------------------------------
  // A piece t reached subordinate s: the native monitor's events, which need only the piece.
  // Returns 0 for a write that the subordinate does not perform (a failing native exclusive).
  function bit conv_piece(int unsigned s, hk_axi_txn t);
    bit pass;
    if (!native_excl[s]) return 1'b1;
    if (!t.is_write) begin
      if (t.lock) begin
        excl[s].excl_read(int'(t.id), t, t.t_req);
        n_excl_rd++;
      end
      return 1'b1;
    end
    pass = 1'b1;
    if (t.lock) begin
      pass = excl[s].native_pass(int'(t.id), t, t.t_req);
      if (pass) n_excl_wr_ok++;
      else n_excl_wr_fail++;
    end
    if (pass) excl[s].native_write(t, t.t_req);
    return pass;
  endfunction

  // Exclusive r reaches the crossbar's monitor as an exclusive: the manager port's downsizer
  // keeps AxLOCK only on an exclusive it converts to one piece of at most 16 fabric beats
  // (width converters' unit page, "Exclusive accesses (downsizer)"; the upsizer keeps every
  // exclusive). A subordinate port's converter sits behind the monitor (subordinate node), so
  // its pieces say nothing about this: the monitor has already resolved the exclusive and sent
  // it on with AxLOCK = 0, which that converter may pack or split like any normal access.
  function bit excl_reaches_monitor(hk_model_txn r);
    int unsigned lg_fab;
    longint unsigned beats;
    if (mgr_bytes[r.mgr] <= fab_bytes) return 1'b1;
    lg_fab = $clog2(fab_bytes);
    if (int'(r.mreq.size) <= lg_fab) return 1'b1;  // fits the fabric: passes unchanged
    if (r.mreq.burst == 2'b00 && r.mreq.len != 8'd0) return 1'b0;  // FIXED: a piece per beat
    beats = (64'(r.mreq.len) + 64'd1) << (int'(r.mreq.size) - lg_fab);
    return beats <= 64'd16;
  endfunction

  // Piece t of manager request r was matched at subordinate s (first: its first piece): the
  // crossbar monitor's outcome (EXOKAY for a legal exclusive read, the unit's act of an
  // exclusive write). An exclusive that the manager port's downsizer splits or issues with
  // AxLOCK = 0 (excl_reaches_monitor) is not exclusive at the monitor, so it passes nothing.
  function void conv_attach(int unsigned s, hk_model_txn r, hk_axi_txn t, bit first);
    bit whole;
    if (!fabric || native_excl[s] || r == null || !r.fab_excl || !first) return;
    whole = excl_reaches_monitor(r);
    if (!t.is_write) begin
      r.excl_pass = whole && hk_excl_model::excl_legal(r.mreq);
      r.excl_decided = 1'b1;
      n_excl_rd++;
      return;
    end
    // Forwarded: it must pass (a failing exclusive write never reaches the subordinate).
    r.excl_pass = whole && fwd_excl_pass(s, r);
    r.excl_decided = 1'b1;
    if (r.excl_pass) n_excl_wr_ok++;
    else n_excl_wr_fail++;
  endfunction

  // Footprint of the fabric request that piece t of manager request r belongs to: r as the
  // manager port's width converter issues it into the fabric (width converters' unit page,
  // "Upsizer rules", "Downsizer rules", "Atomics"); without a converter there, r itself.
  function void fab_req_fp(hk_model_txn r, hk_axi_txn t, output bit [63:0] lo,
                           output bit [63:0] hi);
    hk_axi_txn   m;
    int unsigned mb;
    m  = r.mreq;
    mb = mgr_bytes[r.mgr];
    if (mb < fab_bytes) up_fp(m, fab_bytes, lo, hi);
    else if (mb > fab_bytes) down_fp(m, fab_bytes, t.addr, lo, hi);
    else hk_excl_model::footprint(m.addr, m.len, m.size, m.burst, lo, hi);
  endfunction

  // Footprint of the upsizer's output for m on a wide bus of wb bytes.
  static function void up_fp(hk_axi_txn m, int unsigned wb, output bit [63:0] lo,
                             output bit [63:0] hi);
    bit [63:0] nb;
    bit [63:0] total;
    bit [63:0] w;
    bit [63:0] db;
    bit [ 7:0] len;
    nb = 64'd1 << m.size;
    total = nb * (64'(m.len) + 64'd1);
    w = 64'(wb);
    if (m.is_write && m.atop != 6'd0) begin
      // An atomic: one transfer of the data's size (AxLEN 0 while the data fits the bus),
      // address and burst kept.
      db = 64'(hk_atomic_model::outbound_bytes(m));
      if (db <= w) begin
        hk_excl_model::footprint(m.addr, 8'd0, 3'($clog2(db)), m.burst, lo, hi);
      end else begin
        hk_excl_model::footprint(m.addr, 8'((db / w) - 64'd1), 3'($clog2(wb)), m.burst, lo, hi);
      end
      return;
    end
    if (m.cache[1] && !m.lock && m.len != 8'd0 &&
        (m.burst == 2'b01 || (m.burst == 2'b10 && (total <= w || (m.addr % w) == 64'd0)))) begin
      if (m.burst == 2'b01) begin
        // Packed INCR: the wide blocks that the burst's bytes touch.
        len = 8'(((((m.addr % w) & ~(nb - 64'd1)) + (64'(m.len) << m.size) + nb - 64'd1) / w));
        hk_excl_model::footprint(m.addr, len, 3'($clog2(wb)), 2'b01, lo, hi);
        return;
      end
      // Packed WRAP (either form): the wrap container.
      lo = m.addr & ~(total - 64'd1);
      hi = lo + total - 64'd1;
      return;
    end
    hk_excl_model::footprint(m.addr, m.len, m.size, m.burst, lo, hi);
  endfunction

  // Footprint of the downsizer piece of m on a narrow bus of nbb bytes that holds address a.
  static function void down_fp(hk_axi_txn m, int unsigned nbb, bit [63:0] a, output bit [63:0] lo,
                               output bit [63:0] hi);
    bit [63:0] sz;
    bit [63:0] n;
    bit [63:0] total;
    bit [63:0] base;
    bit [63:0] last;
    bit [63:0] seg;
    bit [63:0] conv;
    sz = 64'd1 << m.size;
    n = 64'(nbb);
    total = sz * (64'(m.len) + 64'd1);
    if (sz <= n) begin
      hk_excl_model::footprint(m.addr, m.len, m.size, m.burst, lo, hi);
      return;
    end
    case (m.burst)
      2'b00: begin
        // FIXED: one INCR piece per beat, from the start address to the end of its block.
        lo = m.addr & ~(n - 64'd1);
        hi = (m.addr & ~(sz - 64'd1)) + sz - 64'd1;
      end
      2'b10: begin
        base = m.addr & ~(total - 64'd1);
        conv = total / n;
        if (conv == 2 || conv == 4 || conv == 8 || conv == 16 || m.addr == base) begin
          lo = base;
          hi = base + total - 64'd1;
        end else if (a >= m.addr) begin
          lo = m.addr;
          hi = base + total - 64'd1;
        end else begin
          lo = base;
          hi = m.addr - 64'd1;
        end
      end
      default: begin
        // INCR: the same bytes, split at boundaries aligned to 256 narrow beats.
        lo   = m.addr & ~(n - 64'd1);
        last = (m.addr & ~(sz - 64'd1)) + total - 64'd1;
        seg  = 64'd256 * n;
        hi   = last;
        if ((a & ~(seg - 64'd1)) > lo) lo = a & ~(seg - 64'd1);
        if (((a & ~(seg - 64'd1)) + seg - 64'd1) < hi) hi = (a & ~(seg - 64'd1)) + seg - 64'd1;
      end
    endcase
  endfunction

  // A read with the byte range [lo, hi] of manager request time since may have been parked by
  // subordinate s's atomic engine (atomic engine page, "Address-range hazard lock": an AR that
  // overlaps a lock is parked; the model compares the atomic's container): some atomic at s
  // known to the model (not yet answered, or with a lock open or ended after since) overlaps
  // it. The engine's reads that wait for their atomic's posting (eng_addr) count as atomics.
  function bit park_maybe(int unsigned s, bit [63:0] lo, bit [63:0] hi, longint unsigned since,
                          bit [63:0] eng_addr[$]);
    if (locks.exists(s)) begin
      foreach (locks[s][i]) begin
        if ((locks[s][i].open || locks[s][i].upto >= since) && lo <= locks[s][i].hi &&
            locks[s][i].lo <= hi)
          return 1'b1;
      end
    end
    foreach (eng_q[k]) begin
      foreach (eng_q[k][i]) begin
        hk_model_txn a;
        bit [63:0] clo;
        bit [63:0] chi;
        a = eng_q[k][i];
        if (a.sub != s || a.mreq == null) continue;
        clo = a.mreq.addr & ~64'(hk_atomic_model::outbound_bytes(a.mreq) - 1);
        chi = clo + 64'(hk_atomic_model::outbound_bytes(a.mreq)) - 64'd1;
        if (lo <= chi && clo <= hi) return 1'b1;
      end
    end
    foreach (eng_addr[i])
    if (lo <= (eng_addr[i] | 64'h1F) && (eng_addr[i] & ~64'h1F) <= hi) return 1'b1;
    return 1'b0;
  endfunction

  // Footprint of the atomic engine's write for atomic a: the atomic's bytes from AWADDR, INCR,
  // at most a fabric beat per beat (the atomic engine's unit page).
  function void eng_write_fp(hk_model_txn a, output bit [63:0] lo, output bit [63:0] hi);
    int unsigned ib;
    bit [2:0] xsize;
    bit [7:0] xlen;
    ib = hk_atomic_model::inbound_bytes(a.mreq);
    xsize = 3'($clog2((ib < fab_bytes) ? ib : fab_bytes));
    xlen = (ib > fab_bytes) ? 8'(ib / fab_bytes - 1) : 8'd0;
    hk_excl_model::footprint(a.x_addr, xlen, xsize, 2'b01, lo, hi);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Subordinate responses
  // ---------------------------------------------------------------------------------------------
  // A response for request r at subordinate s. Returns "" or an error.
  function string sub_rsp(int unsigned s, hk_model_txn r, hk_axi_txn t);
    if (r == null) return "";
    if (native_excl[s] && r.excl_decided && t.is_write) begin
      if (t.bresp != (r.excl_pass ? EXOKAY : OKAY))
        return $sformatf(
            "native exclusive write: the subordinate answered %0d, the model predicts %s",
            t.bresp,
            r.excl_pass ? "EXOKAY (monitor set, matching)" : "OKAY (monitor not set or mismatched)"
        );
    end
    return "";
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Atomic engine at the subordinate
  // ---------------------------------------------------------------------------------------------
  // Bytes by address of the beats of t on a bus of bb bytes (strobed bytes only for a write).
  static function void beat_bytes(hk_axi_txn t, int unsigned bb, bit use_strb,
                                  ref hk_atomic_model::bytes_t m);
    m.delete();
    for (int unsigned b = 0; b < t.data.size(); b++) begin
      bit [63:0] base;
      int unsigned lo;
      int unsigned hi;
      base =
          hk_burst_addr::bus_base(hk_burst_addr::beat_addr(t.addr, t.len, t.size, t.burst, b), bb);
      hk_burst_addr::beat_lanes(t.addr, t.len, t.size, t.burst, b, bb, lo, hi);
      for (int unsigned l = lo; l <= hi; l++) begin
        if (use_strb && !(b < t.strb.size() && t.strb[b][l])) continue;
        m[base+64'(l)] = t.data[b][8*l+:8];
      end
    end
  endfunction

  // A request at subordinate s that is the atomic engine's: returns its record (rmw_of = the
  // atomic), or null when t is not the engine's. err gets "" or what is wrong with it.
  function hk_model_txn eng_req(int unsigned s, hk_axi_txn t, output string err);
    int unsigned k;
    hk_model_txn a;
    hk_model_txn e;
    int unsigned ib;
    bit [2:0] xsize;
    bit [7:0] xlen;
    err = "";
    if (!fabric || !fid_wbit(t.id)) return null;
    k = key_ms(fid_mgr(t.id), s);
    if (!eng_q.exists(k)) return null;
    a = null;
    foreach (eng_q[k][i]) begin
      hk_model_txn c;
      c = eng_q[k][i];
      if (c.a_illegal) continue;  // the engine answers it without a request below
      if (!t.is_write && c.rmw_rd == null && c.x_addr == t.addr) begin
        a = c;
        break;
      end
      if (t.is_write && c.rmw_rd != null && c.rmw_wr == null && c.rmw_rd.fid == t.id) begin
        a = c;
        break;
      end
    end
    if (a == null) return null;
    e = new();
    e.orphan = 1'b1;
    e.rmw_of = a;
    e.is_write = t.is_write;
    e.mgr = a.mgr;
    e.id = a.id;
    e.sub = s;
    e.sreq = t;
    e.fid = t.id;
    e.mreq = a.mreq;
    ib = hk_atomic_model::inbound_bytes(a.mreq);
    xsize = 3'($clog2((ib < fab_bytes) ? ib : fab_bytes));
    xlen = (ib > fab_bytes) ? 8'(ib / fab_bytes - 1) : 8'd0;
    // The header as the engine sends it (only where the port runs at the fabric width: a width
    // converter reshapes it).
    if (sub_bytes[s] == fab_bytes) begin
      if (t.addr != a.x_addr || t.size != xsize || t.len != xlen || t.burst != 2'b01)
        err = $sformatf(
            {
              "the atomic engine's %s has addr 0x%0h size %0d len %0d burst %0d, expected addr",
              " 0x%0h size %0d len 0 .. %0d INCR"
            },
            t.is_write ? "write" : "read",
            t.addr,
            t.size,
            t.len,
            t.burst,
            a.x_addr,
            xsize,
            xlen
        );
    end
    if (t.lock || (t.is_write && t.atop != 6'd0) || t.cache != a.x_cache || t.prot != a.x_prot ||
        t.qos != a.x_qos || t.region != a.x_region)
      err = {
        err,
        $sformatf(
            {
              "; the atomic engine's %s carries lock %0d atop 0x%0h cache 0x%0h prot %0d qos %0d",
              " region %0d"
            },
            t.is_write ? "write" : "read",
            t.lock,
            t.atop,
            t.cache,
            t.prot,
            t.qos,
            t.region
        )
      };
    if (!t.is_write) begin
      lock_t l;
      a.rmw_rd = e;
      a.sreq   = t;
      n_eng_rd++;
      l.lo   = a.mreq.addr & ~64'(hk_atomic_model::outbound_bytes(a.mreq) - 1);
      l.hi   = l.lo + 64'(hk_atomic_model::outbound_bytes(a.mreq)) - 64'd1;
      l.from = t.t_req;
      l.upto = 0;
      l.open = 1'b1;
      l.mgr  = a.mgr;
      l.uid  = a.uid;
      locks[s].push_back(l);
      while (locks[s].size() > 8) void'(locks[s].pop_front());
    end else begin
      a.rmw_wr = e;
      n_eng_wr++;
      if (!a.a_orig_set) err = {err, "; the atomic engine wrote before its read completed"};
      else if (!a.a_write_due)
        err = {
          err, "; the atomic engine wrote after an error response to its read or a failed compare"
        };
      else err = {err, eng_write_check(s, a, t)};
    end
    return e;
  endfunction

  // The engine's write t against the result the model computes from V.
  protected function string eng_write_check(int unsigned s, hk_model_txn a, hk_axi_txn t);
    hk_atomic_model::bytes_t ob;
    hk_atomic_model::bytes_t wb;
    bit [7:0] res[16];
    bit ok;
    int unsigned n;
    bit [63:0] ad;
    n  = hk_atomic_model::inbound_bytes(a.mreq);
    ad = hk_atomic_model::inbound_addr(a.mreq);
    hk_atomic_model::outbound(a.mreq, mgr_bytes[a.mgr], ob);
    hk_atomic_model::result(a.mreq, ob, a.a_orig, res, ok);
    beat_bytes(t, sub_bytes[s], 1'b1, wb);
    if (wb.size() != n)
      return $sformatf(
          "; the atomic engine's write strobes %0d bytes, the atomic has %0d", wb.size(), n
      );
    for (int unsigned i = 0; i < n; i++) begin
      bit [63:0] x;
      x = ad + 64'(i);
      if (!wb.exists(x)) return $sformatf("; the atomic engine's write misses byte 0x%0h", x);
      if (ok && wb[x] != res[i])
        return $sformatf(
            "; %s on original 0x%02h: the engine wrote 0x%02h at 0x%0h, the result is 0x%02h",
            hk_atomic_model::name(
                a.mreq.atop
            ),
            a.a_orig[i],
            wb[x],
            x,
            res[i]
        );
    end
    return "";
  endfunction

  // A response to the engine's request e at subordinate s.
  function void eng_rsp(int unsigned s, hk_model_txn e, hk_axi_txn t);
    hk_model_txn a;
    hk_atomic_model::bytes_t rb;
    hk_atomic_model::bytes_t ob;
    bit [7:0] res[16];
    bit ok;
    int unsigned n;
    bit [63:0] ad;
    a = e.rmw_of;
    e.srsp = t;
    if (t.is_write) begin
      a.srsp = t;
      end_lock(s, a, t.t_rsp);
      return;
    end
    // The atomic's ID is unique: its B at the manager belongs to it (rsp_matches).
    a.srsp = t;
    n = hk_atomic_model::inbound_bytes(a.mreq);
    ad = hk_atomic_model::inbound_addr(a.mreq);
    beat_bytes(t, sub_bytes[s], 1'b0, rb);
    for (int unsigned i = 0; i < 16; i++) a.a_orig[i] = 8'd0;
    a.a_orig_known = '0;
    for (int unsigned i = 0; i < n && i < 16; i++) begin
      if (rb.exists(ad + 64'(i))) begin
        a.a_orig[i] = rb[ad+64'(i)];
        a.a_orig_known[i] = 1'b1;
      end
    end
    a.a_orig_set = 1'b1;
    a.a_orig_err = 1'b0;
    foreach (t.rresp[b]) begin
      if (t.rresp[b][1] && !a.a_orig_err) begin
        a.a_orig_err  = 1'b1;
        a.a_first_err = t.rresp[b];
      end
    end
    a.a_rd_resp   = t.rresp;
    a.a_cmp_equal = 1'b1;
    if (hk_atomic_model::is_compare(a.mreq.atop)) begin
      hk_atomic_model::outbound(a.mreq, mgr_bytes[a.mgr], ob);
      for (int unsigned i = 0; i < n; i++) begin
        if (!ob.exists(ad + 64'(i)) || ob[ad+64'(i)] != a.a_orig[i]) a.a_cmp_equal = 1'b0;
      end
    end
    a.a_write_due = !a.a_orig_err && a.a_cmp_equal;
    if (!a.a_write_due) end_lock(s, a, t.t_rsp);
  endfunction

  protected function void end_lock(int unsigned s, hk_model_txn a, longint unsigned c);
    if (!locks.exists(s)) return;
    foreach (locks[s][i]) begin
      if (locks[s][i].open && locks[s][i].uid == a.uid) begin
        locks[s][i].open = 1'b0;
        locks[s][i].upto = c;
        return;
      end
    end
  endfunction

  // A request at subordinate s that is not the engine's, on a path without a width converter
  // (t is the fabric request as it left the engine): it must not overlap a hazard lock in
  // force at its handshake. Returns "" or an error.
  function string lock_check(int unsigned s, hk_axi_txn t);
    bit [63:0] lo;
    bit [63:0] hi;
    hk_excl_model::footprint(t.addr, t.len, t.size, t.burst, lo, hi);
    return lock_check_fp(s, t, lo, hi);
  endfunction

  // Piece t of manager request r reached subordinate s on a converted path (hk_sb_conv matched
  // it). The lock acts on the request as it leaves the engine, at the fabric width, ahead of the
  // subordinate port's width converter (atomic engine page, "Address-range hazard lock"); that
  // converter may widen the request (an upsizer fetches whole wide beats) or split it, so the
  // range compared is that of the fabric request the piece belongs to (fab_req_fp), at the
  // piece's handshake.
  function string conv_lock_check(int unsigned s, hk_model_txn r, hk_axi_txn t);
    bit [63:0] lo;
    bit [63:0] hi;
    if (r == null) return lock_check(s, t);
    fab_req_fp(r, t, lo, hi);
    return lock_check_fp(s, t, lo, hi);
  endfunction

  // Request t with the byte range [lo, hi] against the hazard locks of subordinate s.
  protected function string lock_check_fp(int unsigned s, hk_axi_txn t, bit [63:0] lo,
                                          bit [63:0] hi);
    if (!locks.exists(s)) return "";
    foreach (locks[s][i]) begin
      lock_t l;
      l = locks[s][i];
      if (t.t_req > l.from && (l.open || t.t_req < l.upto) && lo <= l.hi && l.lo <= hi)
        return $sformatf(
            {
              "%s at 0x%0h (fabric range [0x%0h, 0x%0h]) reached the subordinate in cycle %0d,",
              " inside the hazard lock of an atomic of manager %0d on [0x%0h, 0x%0h] (engine",
              " read in cycle %0d, lock %s)"
            },
            t.is_write ? "write" : "read",
            t.addr,
            lo,
            hi,
            t.t_req,
            l.mgr,
            l.lo,
            l.hi,
            l.from,
            l.open ? "still held" : $sformatf(
                "ended in cycle %0d", l.upto
            )
        );
    end
    return "";
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Manager responses
  // ---------------------------------------------------------------------------------------------
  // A fabric atomic answered at the manager (B, and R beats for Load, Swap, Compare).
  function string eng_mgr_rsp(hk_model_txn a, hk_axi_txn t);
    bit [1:0] xb;
    int unsigned k;
    string msg;
    k = key_ms(a.mgr, a.sub);
    if (eng_q.exists(k)) begin
      foreach (eng_q[k][i]) begin
        if (eng_q[k][i] == a) begin
          eng_q[k].delete(i);
          break;
        end
      end
      if (eng_q[k].size() == 0) eng_q.delete(k);
    end
    if (a.a_illegal) return illegal_rsp(a, t);
    if (a.rmw_rd == null || a.rmw_rd.srsp == null)
      return "the atomic was answered at the manager before the engine's read completed";
    if (a.a_write_due && (a.rmw_wr == null || a.rmw_wr.srsp == null))
      return "the atomic was answered at the manager before the engine's write had its B";
    if (!a.a_write_due && a.rmw_wr != null)
      return "the atomic engine wrote after a read error or a failed compare";
    if (a.a_orig_err) xb = a.a_first_err;
    else if (a.a_write_due && a.rmw_wr.srsp.bresp[1]) xb = a.rmw_wr.srsp.bresp;
    else xb = OKAY;
    if (t.bresp != xb)
      return $sformatf(
          "%s: B %0d at the manager, expected %0d", hk_atomic_model::name(t.atop), t.bresp, xb
      );
    msg = atomic_rsp(a, t);
    if (msg != "") return msg;
    if (hk_atomic_model::returns_data(t.atop)) begin
      foreach (t.rresp[b]) begin
        if (t.rresp[b][1] != a.a_orig_err)
          return $sformatf(
              "%s: R beat %0d resp %0d at the manager, the engine's read %s an error",
              hk_atomic_model::name(
                  t.atop
              ),
              b,
              t.rresp[b],
              a.a_orig_err ? "had" : "had no"
          );
      end
    end
    return "";
  endfunction

  // The engine's answer to an atomic it does not take: B SLVERR, r_beats() R beats of zero
  // data with SLVERR and RLAST on the last; no request of it below.
  function string illegal_rsp(hk_model_txn a, hk_axi_txn t);
    int unsigned nb;
    bit [511:0] dm;
    if (a.rmw_rd != null || a.rmw_wr != null)
      return "an atomic the engine does not take (not legal) reached the subordinate";
    if (t.bresp != SLVERR)
      return $sformatf(
          "%s not legal: B %0d at the manager, expected SLVERR",
          hk_atomic_model::name(
              t.atop
          ),
          t.bresp
      );
    nb = r_beats(t);
    if (t.rdata.size() != nb)
      return $sformatf(
          "%s not legal (AWLEN %0d, AWSIZE %0d): %0d R beats, expected %0d",
          hk_atomic_model::name(
              t.atop
          ),
          t.len,
          t.size,
          t.rdata.size(),
          nb
      );
    dm = (mgr_bytes[a.mgr] >= 64) ? '1 : ((512'd1 << (8 * mgr_bytes[a.mgr])) - 512'd1);
    foreach (t.rdata[b]) begin
      if (t.rresp[b] != SLVERR || (t.rdata[b] & dm) != '0)
        return $sformatf(
            "%s not legal: R beat %0d resp %0d data 0x%0h, expected SLVERR and zero data",
            hk_atomic_model::name(
                t.atop
            ),
            b,
            t.rresp[b],
            t.rdata[b] & dm
        );
    end
    return "";
  endfunction

  // An atomic's response at the manager: R beats carry the original value on the bytes of
  // AWADDR (lanes of the manager port). Returns "" or an error.
  function string atomic_rsp(hk_model_txn r, hk_axi_txn t);
    int unsigned n;
    int unsigned bb;
    bit [63:0] a;
    bit [63:0] base;
    if (!r.atomic) return "";
    if (!hk_atomic_model::returns_data(t.atop)) begin
      if (t.rdata.size() != 0)
        return $sformatf(
            "%s returned %0d R beats, expected none", hk_atomic_model::name(t.atop), t.rdata.size()
        );
      return "";
    end
    if (t.rdata.size() != r_beats(t))
      return $sformatf(
          "%s returned %0d R beats, expected %0d",
          hk_atomic_model::name(
              t.atop
          ),
          t.rdata.size(),
          r_beats(
              t
          )
      );
    if (!r.a_orig_set) return "";
    n = hk_atomic_model::inbound_bytes(t);
    a = hk_atomic_model::inbound_addr(t);
    bb = mgr_bytes[r.mgr];
    base = hk_burst_addr::bus_base(a, bb);
    n_atomic_checked++;
    for (int unsigned i = 0; i < n && i < 16; i++) begin
      bit [63:0] x;
      int unsigned b;
      int unsigned l;
      if (!r.a_orig_known[i]) continue;
      x = a + 64'(i);
      b = int'((x - base) / 64'(bb));
      l = int'(x % 64'(bb));
      if (b >= t.rdata.size()) continue;
      if (t.rdata[b][8*l+:8] != r.a_orig[i])
        return $sformatf(
            "%s: R beat %0d lane %0d (address 0x%0h) returned 0x%02h, the original value is 0x%02h",
            hk_atomic_model::name(
                t.atop
            ),
            b,
            l,
            x,
            t.rdata[b][8*l+:8],
            r.a_orig[i]
        );
    end
    return "";
  endfunction
endclass
