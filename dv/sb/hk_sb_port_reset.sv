// Hickory-AXI scoreboard: the model's expectations around the reset of one asynchronous port
// while the fabric carries traffic (clock conversion unit page, "One-sided reset").
//
// Subordinate port s reset (sub_down, called while its reset is asserted, after the
// subordinate's agent and monitor were flushed):
// - every transaction at the subordinate without its response there gets exactly one complete
//   response from the clock converter: a B with SLVERR, or its remaining R beats with SLVERR,
//   RDATA 0 and RLAST on the last (must: err_expect);
// - every transaction routed to s that has not reached it, and every one routed to s until the
//   subordinate sees its first request after the restart, may be answered that way instead of
//   reaching it (may: err_ok); so may a transaction the subordinate answered shortly before the
//   reset (its response may have been discarded in the converter);
// - an R burst at the manager is some beats that the subordinate or the memory image predicts,
//   then SLVERR beats with zero data; a B is SLVERR; the scoreboard's per-ID order and RLAST
//   checks apply unchanged;
// - bytes of writes to s that may have been partly written (at the subordinate without all
//   their W beats, also those whose last W beat the manager sends only after the reset) become
//   unknown to the memory image.
// Manager port m reset (mgr_down, then the agent's flush, then mgr_down_done):
// - no response of a transaction the manager issued before the reset reaches it: those
//   transactions leave the per-ID order queues; each may still reach its subordinate (vanish_ok:
//   the converter discards requests it had not issued) and completes there;
// - a write the converter had issued may reach the subordinate with its W burst completed by
//   beats with WSTRB = 0: every beat with a strobe set must equal the manager's beat at that
//   position, and only beats the manager sent may carry strobes (relaxed_w), so no beat is lost,
//   duplicated or moved on the surviving side; writes whose W burst the manager had not finished
//   are added from the agent's aborted transactions (aborted()), in AW order, also to the
//   firewall scoreboard's queues (hk_sb_fw::abandoned).
// Requests skipped at a subordinate (a younger request of the same manager and direction
// arrived first) can no longer arrive, per the issue order that the converters keep, and leave
// the routing queue.
typedef class hk_scoreboard;

class hk_sb_port_reset;
  hk_scoreboard sb;
  hk_ref_model model;

  bit err_expect[int unsigned];  // by hk_model_txn uid
  bit err_ok[int unsigned];
  bit vanish_ok[int unsigned];
  bit relaxed_w[int unsigned];
  int unsigned w_sent[int unsigned];  // W beats the manager sent, for relaxed_w
  bit sub_is_down[int unsigned];
  bit mgr_collect[int unsigned];
  hk_axi_txn aborted_q[int unsigned][$];
  bit active;  // a port reset happened: the hooks look at the flags

  longint unsigned n_err_rsp;  // responses accepted as the converter's error answer
  longint unsigned n_skipped;  // requests that never reached their subordinate
  longint unsigned n_abandoned;  // manager transactions dropped by a manager port reset

  function new(hk_scoreboard sb, hk_ref_model model);
    this.sb = sb;
    this.model = model;
  endfunction

  function bit skippable(hk_model_txn r);
    return err_ok.exists(r.uid) || vanish_ok.exists(r.uid) || err_expect.exists(r.uid);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Subordinate port reset
  // ---------------------------------------------------------------------------------------------
  function void sub_down(int unsigned s);
    hk_model_txn q[$];
    int unsigned keys[$];
    sb.drain();
    active = 1'b1;
    sub_is_down[s] = 1'b1;
    // At the subordinate, unanswered: must get SLVERR.
    foreach (sb.sub_q[k]) begin
      if ((k >> 17) != s) continue;
      foreach (sb.sub_q[k][i]) begin
        if (sb.sub_q[k][i].orphan) continue;
        err_expect[sb.sub_q[k][i].uid] = 1'b1;
        model.rid_retire(sb.sub_q[k][i]);
      end
      keys.push_back(k);
    end
    foreach (keys[i]) sb.sub_q.delete(keys[i]);
    sb.conv.sub_down(s, this);
    // Not at the subordinate yet, or answered there and not at the manager: may get SLVERR.
    model.outstanding(q);
    foreach (q[i]) begin
      if (q[i].to_err || q[i].sub != s || err_expect.exists(q[i].uid)) continue;
      err_ok[q[i].uid] = 1'b1;
      if (q[i].is_write && q[i].sreq == null) model.forget_write(q[i].mgr, q[i].mreq);
    end
  endfunction

  // A manager request was routed to subordinate s. A write that the manager's monitor posts
  // while s is down may have had some W beats written there before the reset (its monitor
  // posts a write at its last W beat): its bytes become unknown.
  function void routed(hk_model_txn r);
    if (r.to_err || !sub_is_down.exists(r.sub)) return;
    err_ok[r.uid] = 1'b1;
    if (r.is_write) model.forget_write(r.mgr, r.mreq);
  endfunction

  // Subordinate s saw a request: after a reset, it runs again.
  function void sub_seen(int unsigned s);
    if (sub_is_down.exists(s)) sub_is_down.delete(s);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Manager port reset
  // ---------------------------------------------------------------------------------------------
  function void mgr_down(int unsigned m);
    hk_model_txn q[$];
    int unsigned keys[$];
    sb.drain();
    active = 1'b1;
    mgr_collect[m] = 1'b1;
    aborted_q[m].delete();
    model.outstanding(q);
    foreach (q[i]) begin
      if (q[i].mgr != m) continue;
      abandon(q[i]);
    end
    foreach (model.id_q[k]) begin
      if ((k >> 17) == m) keys.push_back(k);
    end
    foreach (keys[i]) model.id_q.delete(keys[i]);
  endfunction

  function void abandon(hk_model_txn r);
    n_abandoned++;
    vanish_ok[r.uid] = 1'b1;
    if (r.is_write) begin
      relaxed_w[r.uid] = 1'b1;
      w_sent[r.uid] = (r.mreq != null) ? r.mreq.data.size() : 0;
    end
  endfunction

  // A transaction of manager m that its agent dropped at the reset.
  function void aborted(int unsigned m, hk_axi_txn t);
    if ($test$plusargs("HK_TRACE") && t.is_write)
      $display(
          "HK_TRACE %0d prst aborted mgr%0d collect %0d addr 0x%0h len %0d t_req %0d beats %0d",
          hk_dv_cfg::cycle(),
          m,
          mgr_collect.exists(
              m
          ),
          t.addr,
          t.len,
          t.t_req,
          t.t_beat.size()
      );
    if (!mgr_collect.exists(m) || !t.is_write) return;
    // Writes whose W burst the manager finished are known already (posted by its monitor).
    if (t.t_beat.size() >= t.num_beats() || t.t_req == 0) return;
    aborted_q[m].push_back(t);
  endfunction

  // The agent's aborted transactions are in: the writes with an unfinished W burst join the
  // routing queues, in AW order, as abandoned.
  function void mgr_down_done(int unsigned m);
    hk_axi_txn   t;
    hk_axi_txn   c;
    hk_model_txn r;
    if (!mgr_collect.exists(m)) return;
    // AW order: by handshake cycle, and within a cycle by creation order (a port clocked faster
    // than aclk can hand over two AWs in one aclk cycle; the queue's sort is not stable, and
    // the skip rule would drop the one placed first wrongly when the subordinate shows the
    // other first).
    aborted_q[m].sort() with ((item.t_req << 32) | 64'(item.uid));
    foreach (aborted_q[m][i]) begin
      t = aborted_q[m][i];
      c = t.copy();
      r = model.route(m, c);
      r.uid = sb.uid_cnt++;
      if ($test$plusargs("HK_TRACE"))
        $display(
            "HK_TRACE %0d prst requeue mgr%0d addr 0x%0h t_req %0d to_err %0d sub %0d",
            hk_dv_cfg::cycle(),
            m,
            t.addr,
            t.t_req,
            r.to_err,
            r.sub
        );
      abandon(r);
      w_sent[r.uid] = t.t_beat.size();
      if (r.to_err) begin
        sb.fwsb.abandoned(r);
        continue;
      end
      sb.route_push(sb.key_route(m, r.sub, 1'b1), r);
      if (sb.conv.on_path(m, r.sub)) sb.conv.mgr_req(m, r.sub, 1'b1);
      // Its firewall verdict, if its AW reaches the firewall (after the routing queue, where a
      // denial removes it).
      sb.fwsb.abandoned(r);
    end
    aborted_q.delete(m);
    mgr_collect.delete(m);
  endfunction

  // W beats of an abandoned write at the subordinate (t) against the manager's (r.mreq): a beat
  // with strobes equals the manager's beat at its position, and only beats the manager sent
  // carry strobes. Returns "" or what differs.
  function string relaxed_wdata(hk_model_txn r, hk_axi_txn t, int unsigned bytes);
    bit [511:0] dm;
    bit [63:0] sm;
    hk_axi_txn q;
    q  = r.mreq;
    dm = sb.data_mask(bytes);
    sm = sb.strb_mask(bytes);
    if (t.data.size() != q.data.size())
      return $sformatf(
          "%0d W beats at the subordinate, %0d in the burst", t.data.size(), q.data.size()
      );
    foreach (t.data[b]) begin
      if ((t.strb[b] & sm) == '0) continue;
      if (b >= w_sent[r.uid])
        return $sformatf("beat %0d carries strobes, the manager sent %0d beats", b, w_sent[r.uid]);
      if (((t.strb[b] ^ q.strb[b]) & sm) != '0 ||
          ((t.data[b] ^ q.data[b]) & dm & hk_mem_image::expand64(
              t.strb[b]
          )) != '0)
        return $sformatf("beat %0d differs from the manager's beat %0d", b, b);
    end
    return "";
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Matching at the subordinate and responses at the manager
  // ---------------------------------------------------------------------------------------------
  // The request of route queue k that subordinate request t is, past requests that a port reset
  // lets be skipped (they leave the queue); null when the head matches or none is found.
  function hk_model_txn skip_match(int unsigned k, hk_axi_txn t);
    hk_model_txn r;
    int unsigned n;
    if (!active || !sb.route_q.exists(k)) return null;
    if (sb.key_match(sb.route_q[k][0], t)) return null;
    n = 0;
    while (n < sb.route_q[k].size() && skippable(
        sb.route_q[k][n]
    ) && !sb.key_match(
        sb.route_q[k][n], t
    ))
    n++;
    if (n == 0 || n >= sb.route_q[k].size() || !sb.key_match(sb.route_q[k][n], t)) return null;
    repeat (n) sb.route_drop_head(k);
    n_skipped += longint'(n);
    return sb.take_route(k, 0);
  endfunction

  // Drop a skipped request at the head of route queue k (converted paths).
  function void drop_head(int unsigned k);
    sb.route_drop_head(k);
    n_skipped++;
  endfunction

  // Beat b of t is SLVERR with zero data on the lanes in dm.
  function bit is_zero_err(hk_axi_txn t, int unsigned b, bit [511:0] dm);
    return b < t.rresp.size() && t.rresp[b] == hk_ref_model::RESP_SLVERR && (t.data[b] & dm) == '0;
  endfunction

  // Lanes of beat b of r's read that carry data at the manager: all of its bus, or behind its
  // port's width converter only the beat's byte lanes (AMBA AXI narrow transfers).
  function bit [511:0] beat_dm(hk_model_txn r, int unsigned b);
    bit [511:0] dm;
    dm = sb.data_mask(model.mgr_bytes[r.mgr]);
    if (model.mgr_bytes[r.mgr] != sb.conv.fab_bytes)
      dm &= hk_mem_image::expand64(r.mreq.lane_mask(b, model.mgr_bytes[r.mgr]));
    return dm;
  endfunction

  // Response t at the manager to r. Returns 1 when this class took the check (the converter's
  // error answer, or a must-error transaction), 0 for the scoreboard's normal checks.
  function bit mgr_rsp(hk_model_txn r, hk_axi_txn t);
    bit must;
    int unsigned n;
    int unsigned k;
    bit [511:0] dm;
    hk_axi_txn pre;
    string msg;
    if (!active || r.to_err) return 1'b0;
    must = err_expect.exists(r.uid);
    if (!must && !err_ok.exists(r.uid)) return 1'b0;
    sb.n_chk[hk_scoreboard::CHK_RESP]++;
    if (t.is_write) begin
      if (t.bresp == hk_ref_model::RESP_SLVERR && (must || r.srsp == null ||
                                                   r.srsp.bresp != hk_ref_model::RESP_SLVERR)) begin
        n_err_rsp++;
        leave(r);
        return 1'b1;
      end
      if (!must) return 1'b0;
      sb.err(hk_scoreboard::CHK_RESP, $sformatf(
             "%s: BRESP %0d at the manager, expected SLVERR from the clock converter (port reset)",
             r.where_str(),
             t.bresp
             ));
      leave(r);
      return 1'b1;
    end
    sb.check_rlast(r, t);
    n  = t.data.size();
    dm = sb.data_mask(model.mgr_bytes[r.mgr]);
    k  = n;
    while (k > 0 && is_zero_err(t, k - 1, beat_dm(r, k - 1))) k--;
    // Split by the manager's downsizer: the pieces are fabric transactions of their own, some
    // answered by the converter and some by the subordinate, in any order, so any error beat
    // with zero data marks the converter's answer (the other beats are not checked).
    if (sb.conv.on_path(r.mgr, r.sub) && sb.conv.mgr_splits(r.mgr)) begin
      for (int unsigned b = 0; b < n; b++) begin
        if (is_zero_err(t, b, beat_dm(r, b))) begin
          n_err_rsp++;
          r.data_checked = 1'b1;
          leave(r);
          return 1'b1;
        end
      end
      k = n;
    end
    if (k == n) begin
      if (!must) return 1'b0;
      sb.err(
          hk_scoreboard::CHK_RESP, $sformatf(
          "%s: no SLVERR beat with zero data at the end of the R burst (port reset)", r.where_str()
          ));
      leave(r);
      return 1'b1;
    end
    n_err_rsp++;
    // Beats before the error beats came from the subordinate: its data, or the memory image.
    if (k > 0) begin
      sb.n_chk[hk_scoreboard::CHK_RDATA_PASS]++;
      if (r.srsp != null && !sb.conv.on_path(r.mgr, r.sub)) begin
        for (int unsigned b = 0; b < k; b++) begin
          if (b >= r.srsp.data.size() || ((t.data[b] ^ r.srsp.data[b]) & dm) != '0) begin
            sb.err(hk_scoreboard::CHK_RDATA_PASS, $sformatf(
                   "%s: beat %0d before the error beats differs from the subordinate's",
                   r.where_str(),
                   b
                   ));
            break;
          end
        end
      end else if (r.snapped && !sb.conv.on_path(r.mgr, r.sub)) begin
        pre = t.copy();
        while (pre.data.size() > k) void'(pre.data.pop_back());
        if (!model.mem[r.sub].check_read(r, pre, 1'b0, msg))
          sb.err(hk_scoreboard::CHK_RDATA_MEM, $sformatf("%s: %s", r.where_str(), msg));
      end else if (r.sreq == null) begin
        sb.err(hk_scoreboard::CHK_RESP, $sformatf(
               "%s: %0d R beats with data before the error beats; the read never reached it",
               r.where_str(),
               k
               ));
      end
    end
    r.data_checked = 1'b1;
    leave(r);
    return 1'b1;
  endfunction

  // r was answered by the clock converter: it leaves the routing queue if it was still there.
  function void leave(hk_model_txn r);
    int unsigned k;
    if (sb.conv.on_path(r.mgr, r.sub) && sb.conv.mgr_splits(r.mgr)) sb.conv.left(r);
    if (r.sreq != null) return;
    k = sb.key_route(r.mgr, r.sub, r.is_write);
    if (!sb.route_q.exists(k)) return;
    foreach (sb.route_q[k][i]) begin
      if (sb.route_q[k][i] == r) begin
        void'(sb.take_route(k, i));
        return;
      end
    end
  endfunction

  function void flush();
    err_expect.delete();
    err_ok.delete();
    vanish_ok.delete();
    relaxed_w.delete();
    w_sent.delete();
    sub_is_down.delete();
    mgr_collect.delete();
    aborted_q.delete();
  endfunction

  function void report();
    if (active)
      $display(
          "%s",
          $sformatf(
              {
                "hk_scoreboard: port resets: %0d error answers of the clock converter,",
                " %0d requests never reached their subordinate, %0d manager",
                " transactions abandoned"
              },
              n_err_rsp,
              n_skipped,
              n_abandoned
          )
      );
  endfunction
endclass
