// Hickory-AXI testbench: the trace decoder. It reads the ring over APB by the registers
// chapter's programming sequence (wait for ACTIVE = 0 and BUSY = 0, read TRACE_WR_PTR, set
// TRACE_RD_PTR to the oldest entry, four TRACE_DATA reads per entry), parses every entry by the
// trace page's packet format and matches the packets against the admitted events of the trace
// model (hk_trace_model):
// - every packet is a defined type with its unused bits 0;
// - per source (manager and event kind) the packets are the source's admitted events in event
//   order, each with every field and TIME equal to the model's; an admitted event that is
//   skipped was dropped (or, in a wrapped ring, may have been overwritten before the source's
//   first retained packet);
// - loss: dropped events = TRACE_LOST, and the markers' counts add up to it; each marker's
//   running sum lies between the drops of events at least MARK_LAG_MAX cycles older than the
//   marker and those at least MARK_LAG_MIN older (the page: a drop reaches the pending count
//   four cycles after it happens, a marker carries the count up to the cycle in which the
//   writer takes it); in stop mode with a full ring, the drops after the filling write are in
//   TRACE_LOST only, at a cycle the ports do not show: some fill cycle not earlier than the
//   newest written event must explain TRACE_LOST exactly, counting every admitted event after
//   its source's last packet that was observed up to that cycle. Such an event was dropped
//   either at its source queue (then a marker written before the fill may count it) or at the
//   full ring (TRACE_LOST only), so for the markers it is a possible drop, not a certain one;
//   the model is then told that the ring filled (ACTIVE 0, FULL 1 until CLEAR);
// - a wrapped ring without loss holds the newest events of every source, ENTRIES in all, and
//   TRACE_WR_PTR equals the number written modulo ENTRIES;
// - on manager ports without a converter (hk_trace_link) every request packet carries the
//   fields of the manager's request at the port, and every response packet the ID, response
//   and cycle of the response there, and the latency of that transaction at the port.
class hk_trace_decoder;
  localparam int unsigned MARK_LAG_MIN = 3;
  localparam int unsigned MARK_LAG_MAX = 12;
  localparam int unsigned FILL_SPAN = 400;  // search range of the filling write's cycle

  hk_perf_env pe;
  int unsigned entries;
  hk_trace_pkt ring[$];  // oldest first
  bit [15:0] wr_ptr;
  bit wrapped;
  bit [31:0] lost;
  bit [31:0] status;
  int unsigned n_errors;
  // Results of the last check.
  int unsigned n_matched;
  int unsigned n_markers;
  longint unsigned marker_sum;
  int unsigned n_dropped;  // admitted events skipped
  int unsigned n_linked;  // packets compared with the port's transaction
  int unsigned n_routed;  // request packets compared with the scoreboard's routing
  // Totals over every check of the test (end-of-test minima).
  longint unsigned tot_matched;
  longint unsigned tot_linked;
  longint unsigned tot_routed;
  int unsigned n_unwritten_checked;

  function new(hk_perf_env e);
    pe = e;
    entries = hk_perf_map::trace_entries();
  endfunction

  function void error(string msg);
    n_errors++;
    $error("hk_trace_decoder: %s", msg);
  endfunction

  // Reads the whole ring (after the trace has stopped); checks the read window's pointer
  // rules on the way (DATA3 advances RD_PTR; an unwritten entry reads 0 and stops it).
  task read_ring();
    bit err;
    bit [31:0] d;
    bit [31:0] w[4];
    int unsigned n;
    int unsigned start;
    ring.delete();
    pe.trace_wait_idle();
    pe.trace_status(status);
    pe.rd(hk_perf_map::TRACE_WR_PTR, d, err);
    if (err) error("TRACE_WR_PTR read: PSLVERR");
    wr_ptr  = d[15:0];
    wrapped = d[31];
    if (wrapped != status[hk_perf_map::TS_WRAPPED])
      error($sformatf(
            "TRACE_WR_PTR[31] %0d and TRACE_STATUS.WRAPPED %0d differ",
            wrapped,
            status[hk_perf_map::TS_WRAPPED]
            ));
    if (32'(wr_ptr) >= entries) error($sformatf("TRACE_WR_PTR %0d past the ring", wr_ptr));
    pe.rd(hk_perf_map::TRACE_LOST, lost, err);
    if (err) error("TRACE_LOST read: PSLVERR");
    n = wrapped ? entries : int'(wr_ptr);
    start = wrapped ? int'(wr_ptr) : 0;
    pe.wr_ok(hk_perf_map::TRACE_RD_PTR, start);
    for (int unsigned i = 0; i < n; i++) begin
      hk_trace_pkt p;
      for (int k = 0; k < 4; k++) begin
        pe.rd(hk_perf_map::TRACE_DATA0 + 16'(4 * k), w[k], err);
        if (err)
          error($sformatf("TRACE_DATA%0d of written entry %0d: PSLVERR", k, (start + i) % entries));
      end
      p = new();
      p.unpack({w[3], w[2], w[1], w[0]});
      ring.push_back(p);
    end
    pe.rd(hk_perf_map::TRACE_RD_PTR, d, err);
    if (err || d[15:0] != 16'((start + n) % entries))
      error($sformatf(
            "TRACE_RD_PTR %0d after reading %0d entries from %0d, expected %0d",
            d[15:0],
            n,
            start,
            (start + n) % entries
            ));
    if (!wrapped && 32'(wr_ptr) < entries) check_unwritten(wr_ptr);
  endtask

  // An unwritten entry: DATA0 reads 0 (TYPE 0) without an error, the window is cleared
  // (DATA1-3 read 0) and DATA3 does not advance RD_PTR.
  task check_unwritten(bit [15:0] idx);
    bit err;
    bit [31:0] d;
    pe.wr_ok(hk_perf_map::TRACE_RD_PTR, {16'd0, idx});
    pe.rd(hk_perf_map::TRACE_DATA0, d, err);
    if (err || d != 0)
      error($sformatf(
            "TRACE_DATA0 of unwritten entry %0d: 0x%08h PSLVERR %0d, expected 0 and 0", idx, d, err
            ));
    for (int k = 1; k < 4; k++) begin
      pe.rd(hk_perf_map::TRACE_DATA0 + 16'(4 * k), d, err);
      if (d != 0) error($sformatf("TRACE_DATA%0d after an unwritten entry: 0x%08h", k, d));
    end
    pe.rd(hk_perf_map::TRACE_RD_PTR, d, err);
    if (d[15:0] != idx)
      error($sformatf("TRACE_RD_PTR moved to %0d on an unwritten entry %0d", d[15:0], idx));
    n_unwritten_checked++;
  endtask

  // Matches the ring against the model's admitted events (see the header). stop_full: the ring
  // was filled in stop mode.
  function void check(bit stop_full = 1'b0);
    int unsigned ptr[hk_trace_model::MAX_SRC];
    bit first_seen[hk_trace_model::MAX_SRC];
    longint unsigned drop_cyc[$];
    longint unsigned tail_cyc[$];  // stop mode, full ring: events after their source's last packet
    longint unsigned max_cyc;
    int unsigned n_tail;
    bit ovw;  // the ring may have been overwritten (wrap mode, wrapped)
    ovw = wrapped && !stop_full;
    n_matched = 0;
    n_markers = 0;
    marker_sum = 0;
    n_dropped = 0;
    n_linked = 0;
    n_routed = 0;
    max_cyc = 0;
    foreach (ptr[i]) begin
      ptr[i] = 0;
      first_seen[i] = 1'b0;
    end
    foreach (ring[r]) begin
      hk_trace_pkt p;
      int unsigned s;
      int found;
      p = ring[r];
      if (p.bad_zero != 0)
        error($sformatf("entry %0d (%s): bits 0x%032h must be 0", r, p.sprint(), p.bad_zero));
      if (p.is_marker()) begin
        n_markers++;
        marker_sum += 64'(p.addr[31:0]);
        if (p.addr[31:0] == 0) error($sformatf("entry %0d: a marker with count 0", r));
        continue;
      end
      if (!(p.typ inside {hk_perf_map::PKT_WR_REQ, hk_perf_map::PKT_RD_REQ,
                          hk_perf_map::PKT_WR_RSP, hk_perf_map::PKT_RD_RSP}) ||
          32'(p.mgr) >= hk_dv_cfg::num_mgr) begin
        error($sformatf("entry %0d: undefined packet (%s)", r, p.sprint()));
        continue;
      end
      s = p.src_of();
      found = -1;
      for (int unsigned i = ptr[s]; i < pe.tm.adm[s].size(); i++) begin
        if (pe.tm.adm[s][i].same_fields(p)) begin
          found = int'(i);
          break;
        end
      end
      if (found < 0) begin
        error($sformatf(
              "entry %0d (%s) matches no admitted event of its source after #%0d%s",
              r,
              p.sprint(),
              ptr[s],
              next_str(
                  s, ptr[s]
              )
              ));
        continue;
      end
      // Events skipped before it: dropped (in a wrapped ring, before the source's first
      // retained packet they may have been overwritten instead).
      for (int unsigned i = ptr[s]; i < found; i++) begin
        if (!ovw || first_seen[s]) begin
          drop_cyc.push_back(pe.tm.adm[s][i].cyc);
          n_dropped++;
        end
      end
      first_seen[s] = 1'b1;
      pe.tm.adm[s][found].matched = 1'b1;
      if (pe.tm.adm[s][found].cyc > max_cyc) max_cyc = pe.tm.adm[s][found].cyc;
      ptr[s] = found + 1;
      n_matched++;
      link_check(pe.tm.adm[s][found]);
    end
    // Admitted events after each source's last packet: dropped (all of them in wrap mode; in
    // stop mode with a full ring those up to the filling write).
    n_tail = 0;
    for (int unsigned s = 0; s < hk_trace_model::MAX_SRC; s++) begin
      for (int unsigned i = ptr[s]; i < pe.tm.adm[s].size(); i++) begin
        if (!stop_full) begin
          drop_cyc.push_back(pe.tm.adm[s][i].cyc);
          n_dropped++;
        end else begin
          tail_cyc.push_back(pe.tm.adm[s][i].cyc);
          n_tail++;
        end
      end
    end
    if (!stop_full && (!ovw || lost == 0)) begin
      if (longint'(n_dropped) != longint'(lost))
        error($sformatf(
              "%0d admitted events are not in the ring, TRACE_LOST is %0d", n_dropped, lost));
    end
    if (!stop_full && !ovw && marker_sum != longint'(lost))
      error($sformatf("the markers count %0d drops, TRACE_LOST is %0d", marker_sum, lost));
    tot_matched += 64'(n_matched);
    tot_linked += 64'(n_linked);
    tot_routed += 64'(n_routed);
    if (stop_full) begin
      check_fill(n_dropped, max_cyc, tail_cyc);
      pe.tm.ring_filled();
    end
    if (ovw && lost == 0) check_wrapped();
    if (!ovw) check_markers(drop_cyc, tail_cyc);
    $display("%s", $sformatf({"HK_INFO trace decoder: %0d entries (%s, WR_PTR %0d), %0d packets ",
                              "matched, %0d markers counting %0d, %0d admitted events dropped, ",
                              "TRACE_LOST %0d, %0d packets compared with the port, %0d with ",
                              "the routing"}, ring.size(), wrapped ? "wrapped" : "not wrapped",
                               wr_ptr, n_matched, n_markers, marker_sum, n_dropped, lost, n_linked,
                               n_routed));
  endfunction

  function string next_str(int unsigned s, int unsigned i);
    if (i >= pe.tm.adm[s].size()) return " (no admitted event left)";
    return $sformatf("; next admitted: %s", pe.tm.adm[s][i].sprint());
  endfunction

  // Stop mode, full ring: the drops before the fill are the skipped events; the events after
  // each source's last packet (tail_cyc, their observation cycles) are dropped when observed up
  // to the filling write's cycle t (ACTIVE falls after it), whether before or after the newest
  // written event, and not admitted after it. Some t not earlier than the newest written event
  // must give TRACE_LOST.
  function void check_fill(int unsigned skipped, longint unsigned max_cyc,
                           longint unsigned tail_cyc[$]);
    bit ok;
    if (ring.size() != entries)
      error($sformatf("stop mode: the ring holds %0d entries, a full ring %0d", ring.size(), entries
            ));
    ok = 1'b0;
    for (longint unsigned t = max_cyc; t <= max_cyc + 64'(FILL_SPAN); t++) begin
      int unsigned n;
      n = skipped;
      foreach (tail_cyc[i]) if (tail_cyc[i] <= t) n++;
      if (n == lost) begin
        ok = 1'b1;
        break;
      end
      if (n > lost) break;
    end
    if (!ok)
      error($sformatf(
            {
              "stop mode: TRACE_LOST %0d is not the %0d skipped events plus the ",
              "events observed up to any fill cycle from %0d to %0d"
            },
            lost,
            skipped,
            max_cyc,
            max_cyc + 64'(FILL_SPAN)
            ));
  endfunction

  // Wrap mode, ring overwritten, nothing lost: every source's retained packets are its newest
  // events without a gap, ENTRIES in all, and TRACE_WR_PTR = admitted modulo ENTRIES.
  function void check_wrapped();
    if (n_markers != 0) error($sformatf("%0d markers in a ring without loss", n_markers));
    for (int unsigned s = 0; s < hk_trace_model::MAX_SRC; s++) begin
      int unsigned n;
      n = pe.tm.adm[s].size();
      for (int unsigned i = 0; i < n; i++) begin
        if (pe.tm.adm[s][i].matched) begin
          for (int unsigned j = i; j < n; j++)
          if (!pe.tm.adm[s][j].matched) begin
            error($sformatf("source %0d: event %0d not retained after retained event %0d", s, j, i
                  ));
            break;
          end
          break;
        end
      end
    end
    if (pe.tm.n_admitted % 64'(entries) != 64'(wr_ptr))
      error($sformatf(
            "%0d events admitted without loss, TRACE_WR_PTR %0d (expected %0d)",
            pe.tm.n_admitted,
            wr_ptr,
            pe.tm.n_admitted % 64'(entries)
            ));
  endfunction

  // Each marker's running count against the drops before it (see the header): drop_cyc the
  // certain drops, maybe_cyc the events that may have been dropped at their source queue (stop
  // mode, full ring) and so may be counted too.
  function void check_markers(longint unsigned drop_cyc[$], longint unsigned maybe_cyc[$]);
    longint unsigned run;
    drop_cyc.sort();
    run = 0;
    foreach (ring[r]) begin
      longint unsigned w;
      int unsigned lo;
      int unsigned hi;
      if (!ring[r].is_marker()) continue;
      run += 64'(ring[r].addr[31:0]);
      w  = pe.obs.time_off + longint'(ring[r].time_v);
      lo = 0;
      hi = 0;
      foreach (drop_cyc[i]) begin
        if (drop_cyc[i] + 64'(MARK_LAG_MAX) <= w) lo++;
        if (drop_cyc[i] + 64'(MARK_LAG_MIN) <= w) hi++;
      end
      foreach (maybe_cyc[i]) if (maybe_cyc[i] + 64'(MARK_LAG_MIN) <= w) hi++;
      if (run < 64'(lo) || run > 64'(hi))
        error($sformatf(
              {
                "marker at entry %0d (cycle %0d) brings the count to %0d; the drops of ",
                "events older than %0d cycles are %0d, older than %0d cycles %0d"
              },
              r,
              w,
              run,
              MARK_LAG_MAX,
              lo,
              MARK_LAG_MIN,
              hi
              ));
    end
  endfunction

  // A request packet against the scoreboard's routing of the port's request t (the reference
  // model's address decode: an unmapped address or an INCR burst across 4 KB goes to the
  // manager's error responder, DERR = 1 and SUB = 0; every other request names its decoded
  // subordinate), and its time between the port's two handshakes: the request leaves the
  // manager node at least two cycles after its address handshake (the node's input slice and
  // remapper register) and before its response reaches the port. A packet that software reads
  // while its transaction is still in flight (no response yet, t_rsp 0) has only the lower
  // bound: its response is later than the read, so the upper bound holds.
  function void route_check(hk_trace_pkt x, hk_axi_txn t);
    int unsigned sub;
    bit [3:0] region;
    int rule;
    bit derr;
    derr = !pe.env.model.decode(t.addr, sub, region, rule) ||
        hk_fw_table::crosses_4k(t.addr, t.len, t.size, t.burst);
    n_routed++;
    if (x.derr != derr || (!derr && 32'(x.sub) != sub))
      error($sformatf(
            "%s: the scoreboard routes the port's request (addr 0x%0h len %0d) to %s",
            x.sprint(),
            t.addr,
            t.len,
            derr ? "the error responder" : $sformatf(
                "subordinate %0d", sub
            )
            ));
    if (x.cyc < t.t_req + 2 || (t.t_rsp != 0 && x.cyc >= t.t_rsp))
      error($sformatf(
            {
              "%s: observed in cycle %0d, outside the port's request handshake + 2 (%0d) and ",
              "its response (%0d%s)"
            },
            x.sprint(),
            x.cyc,
            t.t_req + 2,
            t.t_rsp,
            ""
            ));
  endfunction

  // A packet of a manager without a converter against the port's transaction.
  function void link_check(hk_trace_pkt x);
    int unsigned m;
    bit wr;
    hk_axi_txn t;
    m  = 32'(x.mgr);
    wr = (x.typ == hk_perf_map::PKT_WR_REQ || x.typ == hk_perf_map::PKT_WR_RSP);
    if (!hk_trace_link::direct(m)) return;
    if (x.is_req()) begin
      if (x.ev_idx >= pe.link.req[m][wr].size()) begin
        error($sformatf("%s: no request %0d of manager %0d at the port", x.sprint(), x.ev_idx, m));
        return;
      end
      t = pe.link.req[m][wr][x.ev_idx];
      route_check(x, t);
      if (t.id[7:0] != x.id || 40'(t.addr) != x.addr ||
          (!x.derr && (t.len != x.len || t.size != x.size || t.burst != x.burst)) ||
          x.cyc < t.t_req + 2)
        error($sformatf(
              {
                "%s: the port's request is id 0x%0h addr 0x%0h len %0d size %0d burst %0d at ",
                "cycle %0d"
              },
              x.sprint(),
              t.id,
              t.addr,
              t.len,
              t.size,
              t.burst,
              t.t_req
              ));
    end else begin
      bit [1:0] resp;
      if (x.ev_idx >= pe.link.rsp[m][wr].size()) begin
        error($sformatf("%s: no response %0d of manager %0d at the port", x.sprint(), x.ev_idx, m));
        return;
      end
      t = pe.link.rsp[m][wr][x.ev_idx];
      resp = wr ? t.bresp : ((t.rresp.size() != 0) ? t.rresp[$] : 2'd0);
      if (t.id[7:0] != x.id || resp != x.resp || t.t_rsp != x.cyc || !x.lat_valid ||
          64'(x.latency) != ((t.t_rsp - t.t_req > 65535) ? 65535 : t.t_rsp - t.t_req))
        error($sformatf(
              "%s: the port's response is id 0x%0h resp %0d at cycle %0d, latency %0d",
              x.sprint(),
              t.id,
              resp,
              t.t_rsp,
              t.t_rsp - t.t_req
              ));
    end
    n_linked++;
  endfunction
endclass
