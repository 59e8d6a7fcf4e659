// Hickory-AXI scoreboard, firewall and fault log part (firewall and fault log page; register
// map, "Fault log and firewall global registers", "Firewall registers").
//
// Takes the records of hk_fw_probe in cycle order and, with hk_fw_model and hk_flog_model:
// - follows each firewall input register (a FIFO of the requests taken at s_aw / s_ar) and
//   judges its head in its judgment cycle ("Denial, hold and ordering", "Points in time"): the
//   first cycle in which it is at the register's output (the cycle after its handshake, or
//   after the request ahead of it left: a denied one in its judgment cycle, an allowed one at
//   its m_ handshake), that is not a commit point, in which its manager has no denial of that
//   channel in service (from the denial's judgment to the handshake of its last response,
//   counted from the firewall's own handshakes: a denial's responses follow every older
//   transaction of its manager at this subordinate) and, on AW, in which the firewall's W-order
//   FIFO (every AW that left the register until its WLAST at s_w) has room; with the table in
//   force in that cycle, and gives the verdict to the manager request it belongs to (per manager, subordinate and
//   direction the fabric requests reach the firewall in the manager's issue order; a request
//   that a manager port's downsizer splits has one fabric request per piece, and all pieces of
//   one request must get the same verdict, else the test mixed a commit into a split burst,
//   which the model reports as beyond it); the fabric request's manager ID, AxPROT and address
//   must be the manager request's (the address of its piece on a converted path);
// - a manager port reset (clock conversion unit page, "One-sided reset"): a request that the
//   manager's clock converter had accepted but neither issued nor was presenting vanishes and
//   never reaches a firewall or the error responder, while the converter keeps the issue order
//   of the rest. A request that the port-reset scoreboard lets vanish (hk_sb_port_reset,
//   vanish_ok) and that has no verdict yet is passed over when a younger request of its manager,
//   subordinate and direction is at the firewall input instead (a decode error likewise when a
//   younger decode-error event of its manager and direction comes), and is dropped at the end
//   of the test; the writes whose W burst the manager had not finished at the reset join the
//   queues in AW order (abandoned());
// - a denied request must never reach a subordinate (the scoreboard removes it from the routing
//   queues and reports it as a denied request there) and is answered with DECERR;
// - checks the commit point of every commit (hk_fw_model);
// - predicts every fault event at the log's inputs: a denial two cycles after its handshake,
//   with the record the model computes; each decode-error event must be the next decode error of
//   its manager and direction (address of the piece, manager ID, AxPROT, and AxLEN and AxSIZE
//   where the path has no width converter), in a cycle between its manager-port handshake and
//   its response;
// - runs the fault log on the events as they reached it (hk_flog_model) and predicts every
//   register access of the fault log's and the firewalls' blocks at the cycle of its
//   register-bus request; checks the block's read data and error at its acknowledge and the
//   APB access that carried it.
typedef class hk_scoreboard;

class hk_sb_fw;
  localparam int unsigned MAX_PORTS = hk_dv_cfg::MAX_PORTS;  // fabric managers, subordinates

  typedef struct {
    longint unsigned c;
    bit allow;
    bit [1:0] cause;
    int unsigned region;
    hk_fw_probe::rec_t req;
  } verdict_t;

  typedef struct {
    hk_model_txn r;
    bit [63:0] addr;  // address of the piece the error responder sees
    bit check_ls;  // AxLEN and AxSIZE known (no width converter)
  } derr_exp_t;

  typedef struct {
    longint unsigned c;  // cycle at the log's input
    int unsigned idx;
    hk_flog_model::rec_t rec;
  } flt_t;

  typedef struct {
    hk_fw_probe::rec_t req;  // the register-bus request
    longint unsigned ack_c;
    bit [31:0] x_data;
    bit [31:0] care;
    bit x_err;
    bit err_unknown;
    bit [31:0] rdata;  // as the block answered
    bit err;
    bit flog;  // 1: fault log block (or FW_GLOBAL/FW_SUMMARY), 0: firewall block
  } rb_t;

  hk_scoreboard sb;
  hk_ref_model model;
  hk_fw_model fw;
  hk_flog_model flog;
  bit on;  // the design has the firewall and the fault log

  // Verdict matching, key {manager, subordinate, direction} (hk_scoreboard::key_route).
  hk_model_txn vwait_q[int unsigned][$];  // manager requests with pieces not judged yet
  verdict_t vdone_q[int unsigned][$];  // verdicts whose manager request is not reported yet
  // Decode-error events, key {manager, direction}.
  derr_exp_t dexp_q[int unsigned][$];
  flt_t dobs_q[int unsigned][$];
  // Expected denial events, in cycle order.
  flt_t fexp_q[$];
  // WLAST faults seen at the manager ports (the first mismatching beat's cycle and the
  // write), per fabric manager, in order: each must raise one WLAST-fault event.
  hk_model_txn wexp_q[int unsigned][$];
  flt_t wobs_q[int unsigned][$];
  longint unsigned n_wlast_evt;
  // Register-bus access in flight and those completed, not yet matched with their APB access.
  bit rb_open;
  hk_fw_probe::rec_t rb_cur;
  rb_t rb_done_q[$];
  // Cycle stamp of the first cycle out of reset (top_time 0).
  longint unsigned rel_c;
  longint unsigned done_upto;
  // The firewall input registers, key 2 s + (AW ? 1 : 0): the requests taken at s_ and not yet
  // left, the first cycle in which the output is free for the next one, and whether the head
  // was judged allowed and is presented at m_.
  hk_fw_probe::rec_t reg_q[int unsigned][$];
  longint unsigned reg_free_c[int unsigned];
  bit reg_pres[int unsigned];
  // Per subordinate and fabric manager (key s * MAX_PORTS + m): responses owed by the transactions
  // that left the firewall (forwarded at m_ or denied) and those taken at s_: RLAST of reads
  // (write-table bit 0), B of writes, RLAST of atomics with read data (write-table bit 1).
  longint unsigned own_r0[int unsigned];
  longint unsigned own_b[int unsigned];
  longint unsigned own_r1[int unsigned];
  longint unsigned got_r0[int unsigned];
  longint unsigned got_b[int unsigned];
  longint unsigned got_r1[int unsigned];
  // A denial in service, key (s * MAX_PORTS + m) * 2 + (AW ? 1 : 0): the response counts that
  // end it, and the cycle of the handshake that ended the last one (its manager's next request
  // on that channel is judged from the cycle after).
  bit svc_on[int unsigned];
  longint unsigned svc_r0[int unsigned];
  longint unsigned svc_b[int unsigned];
  longint unsigned svc_r1[int unsigned];
  longint unsigned svc_end_c[int unsigned];
  // The firewall's W-order FIFO occupancy per subordinate: AWs that left the register, minus
  // WLAST handshakes at s_w.
  int unsigned wq_n[int unsigned];
  longint unsigned step_c;  // the next cycle to take judgments in
  longint unsigned n_held;  // judgments delayed by a denial of the same manager in service
  longint unsigned n_late;  // judgments delayed past the cycle after the handshake

  // Counts.
  longint unsigned n_chk;
  longint unsigned n_err;
  longint unsigned n_denied;
  longint unsigned n_allowed;
  longint unsigned n_flt_evt;
  longint unsigned n_derr_evt;
  longint unsigned n_rb;
  longint unsigned n_commit;
  longint unsigned n_vanished;  // requests passed over after a manager port reset

  function new(hk_scoreboard sb, hk_ref_model model);
    this.sb = sb;
    this.model = model;
    this.fw = model.fw;
    this.flog = model.flog;
    this.on = hk_dv_cfg::has_fw;
  endfunction

  function void err(string msg);
    n_err++;
    $error("hk_scoreboard: firewall and fault log: %s", msg);
  endfunction

  function int unsigned key_md(int unsigned m, bit is_write);
    return (m << 1) | int'(is_write);
  endfunction

  function longint unsigned top_time(longint unsigned c);
    return (c >= rel_c) ? c - rel_c : 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Manager side
  // ---------------------------------------------------------------------------------------------
  // Number of fabric requests of manager request r (pieces of a manager port's downsizer).
  function int unsigned pieces(hk_model_txn r);
    bit [63:0] a[$];
    model.derr_addrs(r.mgr, r.mreq, a);
    return a.size();
  endfunction

  // A request that decodes to a subordinate was seen at its manager port: its verdict comes
  // from the firewall-input handshakes of its pieces.
  // A write whose WLAST differed from its AWLEN + 1 count at the manager port (the monitor's
  // count_w): manager port page, "Manager protocol faults": one WLAST-fault event.
  function void wlast_req(hk_model_txn r);
    if (!r.is_write || r.mreq == null || r.mreq.wlast_fault_c == 0) return;
    wexp_q[r.mgr].push_back(r);
    match_wlast(r.mgr);
  endfunction

  // Pairs the faulty bursts of manager m with its WLAST-fault events, in order. The record:
  // ADDR 0, LEN AWLEN, SIZE 0, PROT 0, MID 0, CAUSE 3, PROTO 2, LOCK 0, ATOP 0, a write; the
  // event one cycle after the first mismatching beat's handshake at the manager node (manager
  // port page, "Manager protocol faults"). The node takes a W beat only once the burst's AW has
  // been granted (its W-route entry), so that handshake follows the beat's handshake at the
  // manager port by a wait that the port does not show: the event is checked at least one cycle
  // after the manager-port handshake and, where the write reached a subordinate port, no later
  // than that beat's handshake there (the beat passes at least one register after the node).
  function void match_wlast(int unsigned m);
    while (wexp_q.exists(
        m
    ) && wexp_q[m].size() > 0 && wobs_q.exists(
        m
    ) && wobs_q[m].size() > 0) begin
      hk_model_txn r;
      flt_t o;
      hk_flog_model::rec_t x;
      string d;
      r = wexp_q[m].pop_front();
      o = wobs_q[m].pop_front();
      x = o.rec;
      x.addr = 0;
      x.len = r.mreq.len;
      x.size = 0;
      x.prot = 0;
      x.mid = 0;
      x.mgr = m;
      x.cause = hk_fw_table::CAUSE_PROTO;
      x.region = 0;
      x.lock = 1'b0;
      x.atop = 6'd0;
      x.perm = hk_fw_table::PERM_NONE;
      x.proto = hk_fw_table::PROTO_WLAST;
      n_chk++;
      if (!same_rec(o.rec, x, 1'b1, d))
        err($sformatf("WLAST-fault event of %s in cycle %0d:%s", r.where_str(), o.c, d));
      if (o.c < r.mreq.wlast_fault_c + 1)
        err($sformatf(
            "WLAST-fault event of %s in cycle %0d, before the beat of cycle %0d at the port + 1",
            r.where_str(),
            o.c,
            r.mreq.wlast_fault_c
            ));
      begin
        int b;
        b = -1;
        foreach (r.mreq.t_beat[i]) if (b < 0 && r.mreq.t_beat[i] == r.mreq.wlast_fault_c) b = i;
        if (b >= 0 && r.sreq != null && b < r.sreq.t_beat.size() && o.c > r.sreq.t_beat[b])
          err($sformatf(
              {
                "WLAST-fault event of %s in cycle %0d, after its beat %0d reached the ",
                "subordinate port (cycle %0d)"
              },
              r.where_str(),
              o.c,
              b,
              r.sreq.t_beat[b]
              ));
      end
      n_wlast_evt++;
    end
  endfunction

  function void mgr_req(hk_model_txn r);
    int unsigned k;
    if (!on) return;
    wlast_req(r);
    r.fw_open = 1'b1;
    r.fw_pieces = pieces(r);
    r.fw_judged = 0;
    k = sb.key_route(r.mgr, r.sub, r.is_write);
    vwait_q[k].push_back(r);
    while (vdone_q.exists(
        k
    ) && vdone_q[k].size() > 0 && vwait_q[k].size() > 0) begin
      verdict_t v;
      skip_vanished(k, vdone_q[k][0]);
      if (!vwait_q.exists(k)) break;
      v = vdone_q[k].pop_front();
      apply_verdict(k, v);
    end
    if (vdone_q.exists(k) && vdone_q[k].size() == 0) vdone_q.delete(k);
  endfunction

  // A write of manager m whose W burst the manager had not finished at its port's reset (r, made
  // by hk_sb_port_reset in AW order, after every write of m the monitor had posted): its AW may
  // have been issued by the clock converter and then reaches a firewall or the error responder.
  function void abandoned(hk_model_txn r);
    if (!on) return;
    if (r.to_err) derr_req(r);
    else mgr_req(r);
  endfunction

  // Request r can vanish at a manager port reset and has no verdict yet.
  function bit may_vanish(hk_model_txn r);
    return sb.prst.active && sb.prst.vanish_ok.exists(r.uid) && r.fw_judged == 0;
  endfunction

  // The firewall-input request of v can be (the next piece of) manager request r: its manager
  // ID, AxPROT and the address of the piece (model.derr_addrs, the pieces in issue order).
  function bit fw_same(hk_model_txn r, verdict_t v);
    bit [63:0] a  [$];
    bit [63:0] pa;
    model.derr_addrs(r.mgr, r.mreq, a);
    pa = (r.fw_judged < a.size()) ? a[r.fw_judged] : r.x_addr;
    return v.req.mid == r.id && v.req.prot == r.x_prot &&
        (v.req.addr & model.addr_mask) == (pa & model.addr_mask);
  endfunction

  // Before verdict v is given to the head of queue k: heads that vanished at a manager port
  // reset leave the queue (the converter keeps the issue order, so a request younger than the
  // head at the firewall input means that the head never comes).
  function void skip_vanished(int unsigned k, verdict_t v);
    while (vwait_q.exists(
        k
    ) && vwait_q[k].size() > 0 && may_vanish(
        vwait_q[k][0]
    ) && !fw_same(
        vwait_q[k][0], v
    )) begin
      hk_model_txn r;
      r = vwait_q[k].pop_front();
      r.fw_open = 1'b0;
      n_vanished++;
      if (vwait_q[k].size() == 0) vwait_q.delete(k);
    end
  endfunction

  // A decode error was seen at its manager port: its events (one per piece).
  function void derr_req(hk_model_txn r);
    bit [63:0] a[$];
    int unsigned k;
    if (!on) return;
    wlast_req(r);
    model.derr_addrs(r.mgr, r.mreq, a);
    k = key_md(r.mgr, r.is_write);
    foreach (a[i]) begin
      derr_exp_t e;
      e.r = r;
      e.addr = a[i] & model.addr_mask;
      e.check_ls = model.mgr_direct(r.mgr);
      dexp_q[k].push_back(e);
    end
    match_derr(k);
  endfunction

  // The response of r reached its manager port: its verdict must be known.
  function void mgr_rsp(hk_model_txn r);
    if (!on) return;
    if (r.fw_open)
      err($sformatf(
          "%s: response at the manager before the firewall judged the request", r.where_str()));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Verdicts
  // ---------------------------------------------------------------------------------------------
  function void apply_verdict(int unsigned k, verdict_t v);
    hk_model_txn r;
    string d;
    r = vwait_q[k][0];
    n_chk++;
    d = "";
    if (v.req.mid != r.id)
      d = {d, $sformatf(" manager ID 0x%0h (expected 0x%0h)", v.req.mid, r.id)};
    if (v.req.prot != r.x_prot)
      d = {d, $sformatf(" prot %0d (expected %0d)", v.req.prot, r.x_prot)};
    if (model.mgr_direct(r.mgr) && (v.req.addr != r.x_addr || v.req.len != r.x_len))
      d = {
        d,
        $sformatf(
            " address 0x%0h len %0d (expected 0x%0h len %0d)",
            v.req.addr,
            v.req.len,
            r.x_addr,
            r.x_len
        )
      };
    if ((v.req.addr >> 12) != (r.x_addr >> 12))
      d = {d, $sformatf(" page of 0x%0h (expected that of 0x%0h)", v.req.addr, r.x_addr)};
    if (d != "")
      err($sformatf(
          "%s: the request at subordinate %0d's firewall input in cycle %0d differs:%s",
          r.where_str(),
          r.sub,
          v.c,
          d
          ));
    if (r.fw_judged == 0) begin
      r.fw_allow  = v.allow;
      r.fw_cause  = v.cause;
      r.fw_region = v.region;
      r.fw_cycle  = v.c;
    end else if (r.fw_allow != v.allow) begin
      err($sformatf(
          {
            "%s: its pieces got different verdicts (a commit point in cycle %0d between the ",
            "pieces of a split burst: beyond the model)"
          },
          r.where_str(),
          v.c
          ));
    end
    r.fw_judged++;
    if (r.fw_judged < r.fw_pieces) return;
    void'(vwait_q[k].pop_front());
    if (vwait_q[k].size() == 0) vwait_q.delete(k);
    r.fw_open = 1'b0;
    if (r.fw_allow) begin
      n_allowed++;
      return;
    end
    n_denied++;
    sb.fw_denied(r);
  endfunction

  // A request handshake at a firewall input: it enters the input register.
  function void on_req(hk_fw_probe::rec_t p);
    int unsigned k;
    k = 2 * p.sub + (p.is_write ? 1 : 0);
    if (!reg_q.exists(k) || reg_q[k].size() == 0) begin
      reg_pres[k] = 1'b0;
      if (!reg_free_c.exists(k)) reg_free_c[k] = 0;
    end
    reg_q[k].push_back(p);
    if (reg_q[k].size() > 2)
      err($sformatf(
          "firewall %0d: %0d requests in its %s input register of two entries (cycle %0d)",
          p.sub,
          reg_q[k].size(),
          p.is_write ? "AW" : "AR",
          p.c
          ));
  endfunction

  function int unsigned key_sm(int unsigned s, int unsigned m);
    return s * MAX_PORTS + m;
  endfunction

  // A denial of manager m on the channel of key ks is in service in cycle cc, or ended by a
  // handshake in cycle cc.
  function bit held(int unsigned ks, longint unsigned cc);
    if (svc_on.exists(ks) && svc_on[ks]) return 1'b1;
    return svc_end_c.exists(ks) && svc_end_c[ks] >= cc;
  endfunction

  // The denials in service at subordinate s of manager m whose last response was taken in
  // cycle c.
  function void svc_check(int unsigned s, int unsigned m, longint unsigned c);
    int unsigned sm;
    sm = key_sm(s, m);
    if (svc_on.exists(sm * 2) && svc_on[sm*2] && got_r0[sm] >= svc_r0[sm*2]) begin
      svc_on[sm*2] = 1'b0;
      svc_end_c[sm*2] = c;
    end
    if (svc_on.exists(
            sm * 2 + 1
        ) && svc_on[sm*2+1] && got_b[sm] >= svc_b[sm*2+1] && got_r1[sm] >= svc_r1[sm*2+1]) begin
      svc_on[sm*2+1] = 1'b0;
      svc_end_c[sm*2+1] = c;
    end
  endfunction

  function void owed_init(int unsigned sm);
    if (own_r0.exists(sm)) return;
    own_r0[sm] = 0;
    own_b[sm]  = 0;
    own_r1[sm] = 0;
    got_r0[sm] = 0;
    got_b[sm]  = 0;
    got_r1[sm] = 0;
  endfunction

  // A transaction of manager m left subordinate s's firewall (forwarded or denied): the
  // responses it owes.
  function void owe(int unsigned s, int unsigned m, bit is_write, bit [5:0] atop);
    int unsigned sm;
    sm = key_sm(s, m);
    owed_init(sm);
    if (!is_write) own_r0[sm]++;
    else begin
      own_b[sm]++;
      if (atop[5]) own_r1[sm]++;
    end
  endfunction

  // Judgments in cycle cc (the commit point of cc and the records of the cycles before it are
  // taken): the head of every input register whose judgment cycle this is.
  function void judge_step(longint unsigned cc);
    foreach (reg_q[k]) begin
      hk_fw_probe::rec_t h;
      int unsigned s;
      int unsigned m;
      int unsigned ks;
      longint unsigned pc;
      bit allow;
      if (reg_q[k].size() == 0 || reg_pres[k]) continue;
      h  = reg_q[k][0];
      s  = h.sub;
      pc = (h.c + 1 > reg_free_c[k]) ? h.c + 1 : reg_free_c[k];
      if (cc < pc) continue;
      if (fw.last_ack[s] == cc && fw.last_ack[s] != 0) continue;
      m  = model.fid_mgr(h.fid);
      ks = key_sm(s, m) * 2 + (h.is_write ? 1 : 0);
      if (held(ks, cc)) begin
        n_held++;
        continue;
      end
      if (h.is_write && wq_n.exists(s) && wq_n[s] >= hk_dv_cfg::w_order_depth) continue;
      if (cc > h.c + 1) n_late++;
      allow = judge_req(h, cc);
      if (allow) begin
        reg_pres[k] = 1'b1;
        continue;
      end
      // Denied: it leaves the register now; its manager's channel is held until its last
      // response is taken.
      void'(reg_q[k].pop_front());
      reg_free_c[k] = cc + 1;
      owe(s, m, h.is_write, h.is_write ? h.atop : 6'd0);
      svc_on[ks] = 1'b1;
      svc_r0[ks] = own_r0[key_sm(s, m)];
      svc_b[ks]  = own_b[key_sm(s, m)];
      svc_r1[ks] = own_r1[key_sm(s, m)];
      if (h.is_write) wq_n[s] = (wq_n.exists(s) ? wq_n[s] : 0) + 1;
    end
  endfunction

  // A request handshake at a firewall output: the presented head of its input register leaves.
  function void on_fwd(hk_fw_probe::rec_t p);
    int unsigned k;
    int unsigned m;
    k = 2 * p.sub + (p.is_write ? 1 : 0);
    m = model.fid_mgr(p.fid);
    if (!reg_q.exists(k) || reg_q[k].size() == 0) begin
      err($sformatf(
          "firewall %0d: %s of fabric ID 0x%0h forwarded in cycle %0d with no request in the register",
          p.sub,
          p.is_write ? "AW" : "AR",
          p.fid,
          p.c
          ));
      return;
    end
    if (!reg_pres[k]) begin
      err($sformatf(
          {
            "firewall %0d: %s of fabric ID 0x%0h forwarded in cycle %0d before its judgment ",
            "cycle (the model's: register head since cycle %0d, the table, the hold and the ",
            "W order)"
          },
          p.sub,
          p.is_write ? "AW" : "AR",
          p.fid,
          p.c,
          reg_q[k][0].c + 1
          ));
      void'(judge_req(reg_q[k][0], p.c));
    end
    if (reg_q[k][0].fid != p.fid)
      err($sformatf(
          "firewall %0d: %s forwarded in cycle %0d with fabric ID 0x%0h, the register's head has 0x%0h",
          p.sub,
          p.is_write ? "AW" : "AR",
          p.c,
          p.fid,
          reg_q[k][0].fid
          ));
    void'(reg_q[k].pop_front());
    reg_pres[k]   = 1'b0;
    reg_free_c[k] = p.c + 1;
    owe(p.sub, m, p.is_write, p.is_write ? p.atop : 6'd0);
    if (p.is_write) wq_n[p.sub] = (wq_n.exists(p.sub) ? wq_n[p.sub] : 0) + 1;
  endfunction

  // A B, RLAST or WLAST handshake at a firewall input.
  function void on_rsp(hk_fw_probe::rec_t p);
    int unsigned m;
    int unsigned sm;
    if (p.kind == hk_fw_probe::K_WLAST) begin
      if (wq_n.exists(p.sub) && wq_n[p.sub] > 0) wq_n[p.sub]--;
      return;
    end
    m  = model.fid_mgr(p.fid);
    sm = key_sm(p.sub, m);
    owed_init(sm);
    if (p.kind == hk_fw_probe::K_B) got_b[sm]++;
    else if (model.fid_wr(p.fid)) got_r1[sm]++;
    else got_r0[sm]++;
    svc_check(p.sub, m, p.c);
  endfunction

  // Judges request p in its judgment cycle jc; returns the verdict.
  function bit judge_req(hk_fw_probe::rec_t p, longint unsigned jc);
    verdict_t v;
    int unsigned m;
    int unsigned k;
    bit [5:0] atop;
    bit [2:0] perm;
    bit [2:0] proto;
    m = model.fid_mgr(p.fid);
    atop = p.is_write ? p.atop : 6'd0;
    if (fw.last_ack[p.sub] != 0 && jc <= fw.last_ack[p.sub] + 16) fw.n_near_commit++;
    v.c = jc;
    v.req = p;
    v.allow = fw.judge(
        p.sub,
        p.is_write,
        m,
        p.addr,
        p.len,
        p.size,
        p.burst,
        p.prot,
        atop,
        v.cause,
        v.region,
        perm,
        proto
    );
    if (!v.allow) begin
      flt_t f;
      f.c = jc + 2;
      f.idx = 2 * model.num_fmgr + 2 * p.sub + (p.is_write ? 1 : 0);
      f.rec.addr = p.addr;
      f.rec.len = p.len;
      f.rec.size = p.size;
      f.rec.prot = p.prot;
      f.rec.mid = p.mid;
      f.rec.mgr = m;
      f.rec.cause = v.cause;
      f.rec.region = v.region;
      f.rec.lock = p.lock;
      f.rec.atop = atop;
      f.rec.perm = perm;
      f.rec.proto = proto;
      f.rec.is_write = p.is_write;
      f.rec.sub = p.sub;
      f.rec.time_v = 32'(top_time(f.c));
      fexp_q.push_back(f);
    end
    if (m >= model.num_fmgr) begin
      err($sformatf("firewall %0d: request of fabric ID 0x%0h names no fabric manager", p.sub, p.fid
          ));
      return v.allow;
    end
    k = sb.key_route(m, p.sub, p.is_write);
    skip_vanished(k, v);
    if (vwait_q.exists(k) && vwait_q[k].size() > 0) apply_verdict(k, v);
    else vdone_q[k].push_back(v);
    return v.allow;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Fault events
  // ---------------------------------------------------------------------------------------------
  function bit same_rec(hk_flog_model::rec_t a, hk_flog_model::rec_t b, bit check_ls,
                        output string d);
    d = "";
    if (a.addr != b.addr) d = {d, $sformatf(" address 0x%0h (expected 0x%0h)", a.addr, b.addr)};
    if (a.mid != b.mid) d = {d, $sformatf(" manager ID 0x%0h (expected 0x%0h)", a.mid, b.mid)};
    if (a.prot != b.prot) d = {d, $sformatf(" prot %0d (expected %0d)", a.prot, b.prot)};
    if (a.mgr != b.mgr) d = {d, $sformatf(" manager %0d (expected %0d)", a.mgr, b.mgr)};
    if (a.cause != b.cause) d = {d, $sformatf(" cause %0d (expected %0d)", a.cause, b.cause)};
    if (a.cause == hk_fw_table::CAUSE_REGION && a.region != b.region)
      d = {d, $sformatf(" region %0d (expected %0d)", a.region, b.region)};
    if (check_ls && (a.len != b.len || a.size != b.size))
      d = {d, $sformatf(" len %0d size %0d (expected %0d, %0d)", a.len, a.size, b.len, b.size)};
    if (a.lock != b.lock) d = {d, $sformatf(" lock %0d (expected %0d)", a.lock, b.lock)};
    if (a.atop != b.atop) d = {d, $sformatf(" atop 0x%0h (expected 0x%0h)", a.atop, b.atop)};
    if (a.perm != b.perm) d = {d, $sformatf(" perm %0d (expected %0d)", a.perm, b.perm)};
    if (a.proto != b.proto) d = {d, $sformatf(" proto %0d (expected %0d)", a.proto, b.proto)};
    return d == "";
  endfunction

  // Pair decode-error events with the decode errors of their manager and direction, in order.
  function void match_derr(int unsigned k);
    while (dexp_q.exists(
        k
    ) && dexp_q[k].size() > 0 && dobs_q.exists(
        k
    ) && dobs_q[k].size() > 0) begin
      derr_exp_t e;
      flt_t o;
      hk_flog_model::rec_t x;
      string d;
      // An expected decode error that vanished at a manager port reset: the event is a younger
      // request's.
      if (sb.prst.active && sb.prst.vanish_ok.exists(
              dexp_q[k][0].r.uid
          ) && (dobs_q[k][0].rec.addr != dexp_q[k][0].addr ||
                dobs_q[k][0].rec.mid != dexp_q[k][0].r.id)) begin
        void'(dexp_q[k].pop_front());
        n_vanished++;
        continue;
      end
      e = dexp_q[k].pop_front();
      o = dobs_q[k].pop_front();
      x.addr = e.addr;
      x.len = e.r.mreq.len;
      x.size = e.r.mreq.size;
      x.prot = e.r.mreq.prot;
      x.mid = e.r.id;
      x.mgr = e.r.mgr;
      x.region = 0;
      // Manager port page, "Manager protocol faults": a burst that crosses 4 KB at the manager
      // port (and matches a rule) is answered like a decode error with cause 3, PROTO 1; the
      // record carries AxLOCK and AWATOP (0 for a read).
      x.lock = e.r.mreq.lock;
      x.atop = e.r.mreq.is_write ? e.r.mreq.atop : 6'd0;
      x.perm = hk_fw_table::PERM_NONE;
      if (hk_dv_cfg::in_any_rule(
              e.r.mreq.addr
          ) && hk_fw_table::crosses_4k(
              e.r.mreq.addr, e.r.mreq.len, e.r.mreq.size, e.r.mreq.burst
          )) begin
        x.cause = hk_fw_table::CAUSE_PROTO;
        x.proto = hk_fw_table::PROTO_MGR_4K;
      end else begin
        x.cause = hk_fw_table::CAUSE_DECERR;
        x.proto = hk_fw_table::PROTO_NONE;
      end
      n_chk++;
      if (!same_rec(o.rec, x, e.check_ls, d))
        err($sformatf("decode-error event of %s in cycle %0d:%s", e.r.where_str(), o.c, d));
      if (o.c < e.r.mreq.t_req + 2)
        err($sformatf(
            "decode-error event of %s in cycle %0d, before its manager-port handshake (%0d) + 2",
            e.r.where_str(),
            o.c,
            e.r.mreq.t_req
            ));
      n_derr_evt++;
    end
    if (dexp_q.exists(k) && dexp_q[k].size() == 0) dexp_q.delete(k);
    if (dobs_q.exists(k) && dobs_q[k].size() == 0) dobs_q.delete(k);
  endfunction

  // The events of one cycle at the log's inputs.
  function void on_events(longint unsigned c, hk_fw_probe::rec_t ev[$]);
    int unsigned idx[$];
    hk_flog_model::rec_t recs[$];
    // Denials due in cycles before c that never came.
    while (fexp_q.size() > 0 && fexp_q[0].c < c) begin
      flt_t f;
      f = fexp_q.pop_front();
      err($sformatf(
          "no fault event in cycle %0d for the denial at subordinate %0d (index %0d): %s",
          f.c,
          f.rec.sub,
          f.idx,
          hk_flog_model::rec_str(
              f.rec
          )
          ));
    end
    ev.sort() with (item.e_idx);
    foreach (ev[i]) begin
      hk_flog_model::rec_t o;
      o.addr = ev[i].addr;
      o.len = ev[i].len;
      o.size = ev[i].size;
      o.prot = ev[i].prot;
      o.mid = ev[i].mid;
      o.mgr = 32'(ev[i].e_mgr);
      o.cause = ev[i].e_cause;
      o.region = 32'(ev[i].e_region);
      o.lock = ev[i].lock;
      o.atop = ev[i].atop;
      o.perm = ev[i].e_perm;
      o.proto = ev[i].e_proto;
      o.is_write = ev[i].e_idx[0];
      o.time_v = 32'(top_time(c));
      if (ev[i].e_idx >= flog.num_evt()) begin
        err($sformatf(
            "fault event of index %0d, beyond the %0d sources", ev[i].e_idx, flog.num_evt()));
        continue;
      end
      if (ev[i].e_idx >= flog.wlast_src(0)) begin
        flt_t f;
        int unsigned m;
        m = ev[i].e_idx - flog.wlast_src(0);
        o.sub = 0;
        o.is_write = 1'b1;
        f.c = c;
        f.idx = ev[i].e_idx;
        f.rec = o;
        wobs_q[m].push_back(f);
        match_wlast(m);
      end else if (ev[i].e_idx < 2 * model.num_fmgr) begin
        int unsigned k;
        flt_t f;
        o.sub = 0;
        if (o.mgr != ev[i].e_idx / 2) begin
          err($sformatf("decode-error event of source %0d names manager %0d", ev[i].e_idx, o.mgr));
          o.mgr = ev[i].e_idx / 2;
        end
        k = key_md(ev[i].e_idx / 2, ev[i].e_idx[0]);
        f.c = c;
        f.idx = ev[i].e_idx;
        f.rec = o;
        dobs_q[k].push_back(f);
        match_derr(k);
      end else begin
        int found;
        string d;
        o.sub = (ev[i].e_idx - 2 * model.num_fmgr) / 2;
        found = -1;
        foreach (fexp_q[j]) begin
          if (fexp_q[j].c != c) break;
          if (fexp_q[j].idx == ev[i].e_idx) begin
            found = j;
            break;
          end
        end
        n_chk++;
        if (found < 0) begin
          err($sformatf(
              "fault event of firewall %0d in cycle %0d that no denial explains: %s",
              o.sub,
              c,
              hk_flog_model::rec_str(
                  o
              )
              ));
        end else begin
          if (!same_rec(o, fexp_q[found].rec, 1'b1, d))
            err($sformatf("fault event of firewall %0d in cycle %0d:%s", o.sub, c, d));
          fexp_q.delete(found);
          n_flt_evt++;
        end
      end
      idx.push_back(ev[i].e_idx);
      recs.push_back(o);
    end
    if (idx.size() > 0) flog.events(c, idx, recs);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------------------------
  function bit in_blocks(bit [15:0] a);
    return hk_flog_model::in_range(a) || hk_fw_model::in_fw(a);
  endfunction

  function void on_rb_req(hk_fw_probe::rec_t p);
    if (!in_blocks(p.rb_addr)) return;
    if (rb_open)
      err($sformatf(
          "register-bus request in cycle %0d while the one of cycle %0d is not acknowledged",
          p.c,
          rb_cur.c
          ));
    rb_open = 1'b1;
    rb_cur  = p;
  endfunction

  function void on_rb_ack(hk_fw_probe::rec_t p);
    rb_t x;
    bit [15:0] a;
    if (!rb_open) begin
      err($sformatf(
          "register-bus acknowledge of the %s block in cycle %0d without a request",
          p.blk == 0 ? "fault log" : "firewall",
          p.c
          ));
      return;
    end
    rb_open = 1'b0;
    x.req = rb_cur;
    x.ack_c = p.c;
    x.rdata = p.rb_rdata;
    x.err = p.rb_err;
    x.err_unknown = 1'b0;
    x.care = '1;
    x.x_data = '0;
    x.x_err = 1'b0;
    a = rb_cur.rb_addr;
    x.flog = hk_flog_model::in_range(a);
    n_rb++;
    if (x.flog != (p.blk == 0))
      err($sformatf(
          "register-bus request of 0x%04h (cycle %0d) acknowledged by the %s block",
          a,
          rb_cur.c,
          p.blk == 0 ? "fault log" : "firewall"
          ));
    if (p.c <= rb_cur.c || p.c > rb_cur.c + 8)
      err($sformatf(
          "register-bus acknowledge in cycle %0d for the request of cycle %0d (1 to 8 cycles)",
          p.c,
          rb_cur.c
          ));
    // Register-bus timing (firewall and fault log page): the access cycle is the cycle after
    // rb_req (a write acts at its end, a read returns its state), rb_ack the cycle after that.
    if (p.c != rb_cur.c + 2)
      err($sformatf(
          "register-bus acknowledge in cycle %0d for the request of cycle %0d (2 cycles)",
          p.c,
          rb_cur.c
          ));
    if (hk_fw_model::in_global(a) || hk_fw_model::in_fw(a)) begin
      if (rb_cur.is_write)
        fw.write(a, rb_cur.rb_wdata, rb_cur.rb_strb, rb_cur.rb_prot, rb_cur.c + 1, rb_cur.c + 2,
                 x.x_err, x.err_unknown);
      else fw.read(a, rb_cur.c + 1, rb_cur.c + 2, x.x_data, x.care, x.x_err);
    end else if (rb_cur.is_write) begin
      x.x_err = flog.write_err(a, rb_cur.rb_prot, fw.secure_cfg);
      if (!x.x_err) flog.reg_write(a, rb_cur.rb_wdata, rb_cur.rb_strb, rb_cur.c);
    end else begin
      void'(flog.read(a, rb_cur.c, x.x_data, x.care, x.x_err));
    end
    if (rb_cur.is_write) x.care = '0;
    n_chk++;
    if ((!x.err_unknown && x.err != x.x_err) || ((x.rdata ^ x.x_data) & x.care) != 0) begin
      err($sformatf(
          {
            "register-bus %s of %s (request cycle %0d, acknowledge %0d): data 0x%08h err %0d, ",
            "expected 0x%08h (bits 0x%08h) err %0d"
          },
          rb_cur.is_write ? "write" : "read",
          reg_name(
              a
          ),
          rb_cur.c,
          p.c,
          x.rdata,
          x.err,
          x.x_data,
          x.care,
          x.x_err
          ));
    end
    if (!rb_cur.is_write) begin
      if (x.flog) flog.observed(a, x.rdata);
      else fw.observed_read(a, x.rdata);
    end else if (x.err_unknown) fw.observed_write(x.err);
    rb_done_q.push_back(x);
  endfunction

  static function string reg_name(bit [15:0] a);
    if (hk_fw_model::in_fw(a) || hk_fw_model::in_global(a)) return hk_fw_model::reg_name(a);
    return hk_flog_model::reg_name(a);
  endfunction

  // An APB access of the blocks' ranges completed in cycles c0..c1 with data and slverr: the
  // register-bus access that carried it must have been in that window with the same fields;
  // the APB answer must be the block's. Returns 0 when no such access was seen (error).
  function bit apb_access(bit is_write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                          bit [2:0] prot, longint unsigned c0, longint unsigned c1,
                          bit [31:0] rdata, bit slverr);
    rb_t   x;
    string d;
    drain(hk_dv_cfg::cycle());
    n_chk++;
    if (rb_done_q.size() == 0) begin
      err($sformatf(
          "APB %s of %s in cycles %0d..%0d: no register-bus access of the block was seen",
          is_write ? "write" : "read",
          reg_name(
              addr
          ),
          c0,
          c1
          ));
      return 1'b0;
    end
    x = rb_done_q.pop_front();
    d = "";
    if (x.req.rb_addr != {addr[15:2], 2'b00} && x.req.rb_addr != addr)
      d = {d, $sformatf(" address 0x%04h", x.req.rb_addr)};
    if (x.req.is_write != is_write) d = {d, $sformatf(" write %0d", x.req.is_write)};
    if (is_write && (x.req.rb_wdata != wdata || x.req.rb_strb != strb))
      d = {d, $sformatf(" data 0x%08h strobes 0x%0h", x.req.rb_wdata, x.req.rb_strb)};
    if (x.req.rb_prot != prot) d = {d, $sformatf(" prot %0d", x.req.rb_prot)};
    if (x.req.c < c0 || x.ack_c > c1) d = {d, $sformatf(" cycles %0d..%0d", x.req.c, x.ack_c)};
    if (d != "")
      err($sformatf(
          "APB %s of %s (0x%04h, cycles %0d..%0d) and its register-bus access differ:%s",
          is_write ? "write" : "read",
          reg_name(
              addr
          ),
          addr,
          c0,
          c1,
          d
          ));
    if (slverr != x.err || (!is_write && rdata != x.rdata))
      err($sformatf(
          "APB %s of %s: PSLVERR %0d data 0x%08h at the APB port, the block answered %0d 0x%08h",
          is_write ? "write" : "read",
          reg_name(
              addr
          ),
          slverr,
          rdata,
          x.err,
          x.rdata
          ));
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Probe records
  // ---------------------------------------------------------------------------------------------
  // Every record of a cycle before upto, in cycle order and within a cycle by kind; in each
  // cycle the commit point first, then the judgments of that cycle, then its other records.
  function void process(hk_fw_probe::rec_t p, ref hk_fw_probe::rec_t ev[$],
                        ref longint unsigned ev_c);
    if (ev.size() > 0 && (p.kind != hk_fw_probe::K_EVT || p.c != ev_c)) begin
      on_events(ev_c, ev);
      ev.delete();
    end
    case (p.kind)
      hk_fw_probe::K_WAIT: fw.wait_change(p.sub, p.c, p.ar_wait, p.aw_wait);
      hk_fw_probe::K_REQ: on_req(p);
      hk_fw_probe::K_ACK: begin
        string msg;
        n_commit++;
        n_chk++;
        msg = fw.commit_ack(p.sub, p.c);
        if (msg != "") err(msg);
      end
      hk_fw_probe::K_EVT: begin
        ev_c = p.c;
        ev.push_back(p);
      end
      hk_fw_probe::K_RB_REQ: on_rb_req(p);
      hk_fw_probe::K_RB_ACK: on_rb_ack(p);
      hk_fw_probe::K_RESET: begin
        if (p.is_write) rel_c = p.c;
        else reset_state(p.c);
      end
      hk_fw_probe::K_FWD: on_fwd(p);
      hk_fw_probe::K_B, hk_fw_probe::K_RLAST, hk_fw_probe::K_WLAST: on_rsp(p);
      default: ;
    endcase
  endfunction

  // Some input register has a head that is not judged yet.
  function bit any_unjudged();
    foreach (reg_q[k]) if (reg_q[k].size() > 0 && !reg_pres[k]) return 1'b1;
    return 1'b0;
  endfunction

  function void drain(longint unsigned upto);
    hk_fw_probe::rec_t take[$];
    hk_fw_probe::rec_t ev[$];
    longint unsigned ev_c;
    int unsigned i;
    if (upto <= done_upto && hk_fw_probe::q.size() == 0) return;
    begin
      hk_fw_probe::rec_t keep[$];
      foreach (hk_fw_probe::q[j]) begin
        if (hk_fw_probe::q[j].c < upto) take.push_back(hk_fw_probe::q[j]);
        else keep.push_back(hk_fw_probe::q[j]);
      end
      hk_fw_probe::q = keep;
    end
    if (upto > done_upto) done_upto = upto;
    // Cycle order, the commit point (K_ACK) first within a cycle; records of one cycle and kind
    // keep their order.
    begin
      longint unsigned key[$];
      hk_fw_probe::rec_t srt[$];
      int unsigned ix[$];
      foreach (take[j]) begin
        key.push_back(
            ((take[j].c * 16 + (take[j].kind == hk_fw_probe::K_ACK ? 0 :
                                           longint'(take[j].kind) + 1)) << 20) + longint'(j));
        ix.push_back(j);
      end
      ix.sort() with (key[item]);
      foreach (ix[j]) srt.push_back(take[ix[j]]);
      take = srt;
    end
    ev_c = 0;
    i = 0;
    if (take.size() > 0 && take[0].c < step_c) begin
      // Records of cycles already stepped (cannot happen: every record is pushed in its cycle).
      while (i < take.size() && take[i].c < step_c) begin
        process(take[i], ev, ev_c);
        i++;
      end
    end
    while (step_c < upto) begin
      longint unsigned cc;
      cc = step_c;
      // No request waits for a judgment and no record in this cycle: skip to the next record.
      if (!any_unjudged() && (i >= take.size() || take[i].c > cc)) begin
        step_c = (i < take.size() && take[i].c < upto) ? take[i].c : upto;
        continue;
      end
      while (i < take.size() && take[i].c == cc && take[i].kind == hk_fw_probe::K_ACK) begin
        process(take[i], ev, ev_c);
        i++;
      end
      judge_step(cc);
      while (i < take.size() && take[i].c == cc) begin
        process(take[i], ev, ev_c);
        i++;
      end
      step_c = cc + 1;
    end
    if (ev.size() > 0) on_events(ev_c, ev);
    // Denials due before upto whose event did not come.
    while (fexp_q.size() > 0 && fexp_q[0].c < upto) begin
      flt_t f;
      f = fexp_q.pop_front();
      err($sformatf(
          "no fault event in cycle %0d for the denial at subordinate %0d: %s",
          f.c,
          f.rec.sub,
          hk_flog_model::rec_str(
              f.rec
          )
          ));
    end
  endfunction

  // The fabric reset in cycle c: the firewall tables, the log and every expectation return to
  // their reset state (the requests in flight are flushed by the scoreboard).
  function void reset_state(longint unsigned c);
    fw.reset();
    flog.reset(c);
    vwait_q.delete();
    vdone_q.delete();
    dexp_q.delete();
    dobs_q.delete();
    fexp_q.delete();
    rb_open = 1'b0;
    rb_done_q.delete();
    reg_q.delete();
    reg_free_c.delete();
    reg_pres.delete();
    own_r0.delete();
    own_b.delete();
    own_r1.delete();
    got_r0.delete();
    got_b.delete();
    got_r1.delete();
    svc_on.delete();
    svc_r0.delete();
    svc_b.delete();
    svc_r1.delete();
    svc_end_c.delete();
    wq_n.delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------------------------
  function void final_check();
    string msg;
    if (!on) return;
    drain(hk_dv_cfg::cycle());
    foreach (wexp_q[m])
    foreach (wexp_q[m][i])
    err($sformatf("no WLAST-fault event for the faulty burst of %s", wexp_q[m][i].where_str()));
    foreach (wobs_q[m])
    foreach (wobs_q[m][i])
    err($sformatf(
        "WLAST-fault event of manager %0d in cycle %0d without a faulty burst", m, wobs_q[m][i].c));
    foreach (vwait_q[k])
    foreach (vwait_q[k][i]) begin
      if (may_vanish(vwait_q[k][i])) n_vanished++;
      else err($sformatf("%s: never judged at its firewall", vwait_q[k][i].where_str()));
    end
    foreach (vdone_q[k])
    foreach (vdone_q[k][i])
    err($sformatf(
        {
          "firewall %0d: request of fabric ID 0x%0h address 0x%0h (cycle %0d) matches no ",
          "manager request"
        },
        vdone_q[k][i].req.sub,
        vdone_q[k][i].req.fid,
        vdone_q[k][i].req.addr,
        vdone_q[k][i].c
        ));
    foreach (dexp_q[k])
    foreach (dexp_q[k][i]) begin
      if (sb.prst.active && sb.prst.vanish_ok.exists(dexp_q[k][i].r.uid)) n_vanished++;
      else
        err($sformatf(
            "%s: no decode-error event for address 0x%0h",
            dexp_q[k][i].r.where_str(),
            dexp_q[k][i].addr
            ));
    end
    foreach (dobs_q[k])
    foreach (dobs_q[k][i])
    err($sformatf(
        "decode-error event of index %0d in cycle %0d that no request explains: %s",
        dobs_q[k][i].idx,
        dobs_q[k][i].c,
        hk_flog_model::rec_str(
            dobs_q[k][i].rec
        )
        ));
    foreach (fexp_q[i])
    err($sformatf(
        "no fault event for the denial due in cycle %0d: %s",
        fexp_q[i].c,
        hk_flog_model::rec_str(
            fexp_q[i].rec
        )
        ));
    msg = fw.commit_overdue(hk_dv_cfg::cycle());
    if (msg != "") err(msg);
  endfunction

  // Scoreboard flush (reset under traffic): the records before the reset are taken, the rest
  // follows with the state of the reset record.
  function void flush();
    drain(hk_dv_cfg::cycle());
    vwait_q.delete();
    vdone_q.delete();
    dexp_q.delete();
    dobs_q.delete();
    wexp_q.delete();
    wobs_q.delete();
  endfunction

  function void report();
    if (!on) return;
    $display(
        "%s",
        $sformatf(
            {"hk_scoreboard: firewall: %0d judged, %0d denied, %0d allowed, %0d commit points; ",
             "fault log: %0d denial events, %0d decode-error events, %0d logged, %0d lost ",
             "(%0d to a full log, %0d to a coinciding event), %0d pops in the cycle of a push ",
             "into a full log; %0d register-bus accesses; %0d requests vanished at a manager ",
             "port reset; %0d judgments after the cycle after their handshake, %0d cycles ",
             "held by a denial in service; %0d checks, %0d errors"}, fw.n_judged, n_denied,
              n_allowed, n_commit, n_flt_evt, n_derr_evt, flog.n_logged, flog.n_lost,
              flog.n_full_lost, flog.n_coincide, flog.n_pop_same, n_rb, n_vanished, n_late, n_held,
              n_chk, n_err));
  endfunction
endclass
