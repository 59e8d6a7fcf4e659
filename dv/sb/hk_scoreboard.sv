// Hickory-AXI scoreboard: fed by every manager and subordinate monitor's mailboxes, predicts with
// the reference model and checks end to end:
// - every request a subordinate sees is the oldest unmatched request, routed there by the model,
//   of the manager its fabric ID names, with every header field unchanged (AxREGION as the
//   address map gives it), and no request the error responder answers reaches a subordinate;
// - the fabric ID: fits FID_W bits, its manager-index field names the source, its rid is
//   consistent (one rid per outstanding manager ID, no rid shared by two outstanding IDs);
// - W beats and strobes unchanged;
// - responses: matched to the oldest outstanding request of their ID at the manager (per-ID
//   order, ID restored), codes passed unchanged, read data equal to the subordinate's and to
//   the model's memory image at the subordinate's AR handshake, beat count and RLAST position;
// - decode errors: DECERR on B, AxLEN+1 R beats of zero data with DECERR and RLAST last;
// - end of test: nothing lost, duplicated or outstanding;
// - register block (when a test reports its APB accesses): the model's expectation.
// Each mismatch is one $error naming manager, subordinate, ID and address; checks and errors are
// counted per kind (checks() lets a test fail when nothing was checked). Latency per transaction
// from the monitors' cycle stamps, with min/mean/max per kind.
//
// Reset under traffic: flush() drops every in-flight transaction and keeps the memory image;
// bytes that an interrupted write may or may not have written become unknown and are not checked
// until rewritten. The scoreboard knows only the writes whose W beats the manager monitor saw
// complete; a test marks the others it issued with forget_write().
typedef class hk_sb_conv;
typedef class hk_sb_port_reset;
typedef class hk_sb_fw;

class hk_scoreboard;
  localparam int unsigned MAX_PORTS = hk_dv_cfg::MAX_PORTS;  // fabric managers, subordinates
  localparam int unsigned MAX_MSGS = 20;  // end-of-test messages printed per category
  localparam int unsigned SEARCH_DEPTH = 64;  // requests searched when diagnosing a mismatch

  typedef enum int {
    CHK_REQ_FIELDS = 0,   // header at the subordinate
    CHK_ROUTE      = 1,   // destination
    CHK_FID        = 2,   // fabric ID and restored ID
    CHK_WDATA      = 3,   // W beats and strobes
    CHK_RDATA_PASS = 4,   // read data at the manager equal to the subordinate's
    CHK_RDATA_MEM  = 5,   // read data equal to the memory image
    CHK_RESP       = 6,   // response codes
    CHK_RLAST      = 7,   // beat count and RLAST position
    CHK_DECERR     = 8,   // error responder
    CHK_ORDER      = 9,   // per-ID order, responses matched to requests
    CHK_END        = 10,  // end of test
    CHK_REG        = 11,  // register block
    CHK_FW         = 12,  // firewall: a denied request at a subordinate
    CHK_NUM        = 13
  } chk_e;

  typedef enum int {
    LAT_AR  = 0,  // AR handshake at the manager to AR handshake at the subordinate
    LAT_R   = 1,  // first R beat at the subordinate to first R beat at the manager
    LAT_AW  = 2,  // AW handshake at the manager to AW handshake at the subordinate
    LAT_W   = 3,  // first W beat at the manager to first W beat at the subordinate
    LAT_B   = 4,  // B handshake at the subordinate to B handshake at the manager
    LAT_NUM = 5
  } lat_e;

  hk_ref_model model;
  hk_coverage cov;
  hk_sb_conv conv;  // byte-level checks of the paths with a width converter
  hk_sb_port_reset prst;  // expectations around the reset of one asynchronous port
  hk_sb_fw fwsb;  // firewall verdicts and the fault log

  std::mailbox #(hk_axi_txn) mgr_req_mbx[MAX_PORTS];
  std::mailbox #(hk_axi_txn) mgr_rsp_mbx[MAX_PORTS];
  std::mailbox #(hk_axi_txn) sub_req_mbx[MAX_PORTS];
  std::mailbox #(hk_axi_txn) sub_rsp_mbx[MAX_PORTS];

  // Requests routed to a subordinate and not seen there yet, key {manager, subordinate, dir}.
  hk_model_txn route_q[int unsigned][$];
  // Requests at a subordinate awaiting its response, key {subordinate, dir, fabric ID}.
  hk_model_txn sub_q[int unsigned][$];
  // Requests the firewall denied, key as route_q (the last few, to name a denied request that
  // reaches a subordinate).
  hk_model_txn deny_q[int unsigned][$];
  // The atomic engine's reads that reached a subordinate before the manager monitor posted
  // their atomic (it posts a write with its last W beat; the engine reads once the atomic's
  // snapshot is zero, before its W data: atomic engine page, "Read-modify-write sequence"),
  // with their subordinate, and their responses, key as sub_q. Taken when the atomic is posted.
  hk_axi_txn eng_wait_q[$];
  int unsigned eng_wait_s[$];
  hk_axi_txn eng_rsp_wait[int unsigned][$];
  longint unsigned n_eng_wait;

  int unsigned n_chk[CHK_NUM];
  int unsigned n_reg_writes;  // APB writes whose PSLVERR was checked (not in CHK_REG)
  // With keep_denied: every request the firewall denied, in verdict order (the performance
  // monitor's firewall-drain check).
  bit keep_denied;
  hk_model_txn denied_log[$];
  int unsigned n_err[CHK_NUM];
  longint unsigned lat_n[LAT_NUM];
  longint lat_sum[LAT_NUM];
  longint lat_lo[LAT_NUM];
  longint lat_hi[LAT_NUM];

  int unsigned uid_cnt;
  bit final_done;
  longint unsigned n_mgr_req;
  longint unsigned n_done_rd;
  longint unsigned n_done_wr;
  longint unsigned n_done_err;
  longint unsigned n_deferred;
  longint unsigned n_unchecked_reset;
  longint unsigned n_flush;

  function new(hk_ref_model model, hk_coverage cov = null);
    this.model = model;
    this.cov   = cov;
    conv       = new(this, model);
    prst       = new(this, model);
    fwsb       = new(this, model);
  endfunction

  function void set_coverage(hk_coverage cov);
    this.cov = cov;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Connection and threads
  // ---------------------------------------------------------------------------------------------
  function void connect_mgr(int unsigned m, std::mailbox#(hk_axi_txn) req,
                            std::mailbox#(hk_axi_txn) rsp);
    mgr_req_mbx[m] = req;
    mgr_rsp_mbx[m] = rsp;
  endfunction

  function void connect_sub(int unsigned s, std::mailbox#(hk_axi_txn) req,
                            std::mailbox#(hk_axi_txn) rsp);
    sub_req_mbx[s] = req;
    sub_rsp_mbx[s] = rsp;
  endfunction

  // Start one thread per connected mailbox; returns at once.
  task run();
    for (int unsigned p = 0; p < MAX_PORTS; p++) begin
      automatic int unsigned pp = p;
      if (mgr_req_mbx[pp] != null)
        fork
          serve(0, pp);
        join_none
      if (mgr_rsp_mbx[pp] != null)
        fork
          serve(1, pp);
        join_none
      if (sub_req_mbx[pp] != null)
        fork
          serve(2, pp);
        join_none
      if (sub_rsp_mbx[pp] != null)
        fork
          serve(3, pp);
        join_none
    end
  endtask

  task automatic serve(int unsigned kind, int unsigned p);
    hk_axi_txn t;
    forever begin
      case (kind)
        0: mgr_req_mbx[p].get(t);
        1: mgr_rsp_mbx[p].get(t);
        2: sub_req_mbx[p].get(t);
        default: sub_rsp_mbx[p].get(t);
      endcase
      dispatch(kind, p, t);
    end
  endtask

  function void dispatch(int unsigned kind, int unsigned p, hk_axi_txn t);
    // The firewall's and the fault log's records of the cycles before this one first: every
    // verdict of a request that reached a subordinate or its manager's response is known.
    fwsb.drain(now());
    // The crossbar's exclusive monitors' records so far (their order points).
    model.exa.xdrain();
    exa_errs();
    case (kind)
      0: write_mgr_req(p, t);
      1: write_mgr_rsp(p, t);
      2: write_sub_req(p, t);
      default: write_sub_rsp(p, t);
    endcase
  endfunction

  // Process whatever the mailboxes still hold, in pipeline order.
  function void drain();
    hk_axi_txn t;
    for (int unsigned p = 0; p < MAX_PORTS; p++)
    if (mgr_req_mbx[p] != null) while (mgr_req_mbx[p].try_get(t) > 0) write_mgr_req(p, t);
    for (int unsigned p = 0; p < MAX_PORTS; p++)
    if (sub_req_mbx[p] != null) while (sub_req_mbx[p].try_get(t) > 0) write_sub_req(p, t);
    for (int unsigned p = 0; p < MAX_PORTS; p++)
    if (sub_rsp_mbx[p] != null) while (sub_rsp_mbx[p].try_get(t) > 0) write_sub_rsp(p, t);
    for (int unsigned p = 0; p < MAX_PORTS; p++)
    if (mgr_rsp_mbx[p] != null) while (mgr_rsp_mbx[p].try_get(t) > 0) write_mgr_rsp(p, t);
  endfunction

  virtual function longint unsigned now();
    return hk_dv_cfg::cycle();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Counting and reporting
  // ---------------------------------------------------------------------------------------------
  static function string chk_name(int k);
    case (k)
      CHK_REQ_FIELDS: return "request fields";
      CHK_ROUTE: return "routing";
      CHK_FID: return "IDs";
      CHK_WDATA: return "write data";
      CHK_RDATA_PASS: return "read data path";
      CHK_RDATA_MEM: return "read data vs memory";
      CHK_RESP: return "response codes";
      CHK_RLAST: return "beats and RLAST";
      CHK_DECERR: return "decode errors";
      CHK_ORDER: return "ordering";
      CHK_END: return "end of test";
      CHK_REG: return "registers";
      CHK_FW: return "firewall";
      default: return "?";
    endcase
  endfunction

  static function string lat_name(int k);
    case (k)
      LAT_AR:  return "AR manager->subordinate";
      LAT_R:   return "R first beat subordinate->manager";
      LAT_AW:  return "AW manager->subordinate";
      LAT_W:   return "W first beat manager->subordinate";
      LAT_B:   return "B subordinate->manager";
      default: return "?";
    endcase
  endfunction

  function void err(chk_e k, string msg);
    n_err[k]++;
    $error("hk_scoreboard: %s: %s", chk_name(k), msg);
  endfunction

  function int unsigned checks();
    int unsigned n;
    n = 0;
    foreach (n_chk[k]) n += n_chk[k];
    if (fwsb != null) n += 32'(fwsb.n_chk);
    return n;
  endfunction

  function int unsigned errors();
    int unsigned n;
    n = 0;
    foreach (n_err[k]) n += n_err[k];
    if (fwsb != null) n += 32'(fwsb.n_err);
    if (model != null && model.dbg != null) n += model.dbg.n_err;
    return n;
  endfunction

  // Comparisons of data and fields only (header fields, W and R data, response codes, beat
  // counts, decode errors, registers): the end-of-test guard's count. The end-of-test check
  // itself and the bookkeeping of response matching are not comparisons of the design's output.
  function int unsigned data_checks();
    return n_chk[CHK_REQ_FIELDS] + n_chk[CHK_WDATA] + n_chk[CHK_RDATA_PASS] +
        n_chk[CHK_RDATA_MEM] + n_chk[CHK_RESP] + n_chk[CHK_RLAST] + n_chk[CHK_DECERR] +
        n_chk[CHK_REG];
  endfunction

  function int unsigned checks_of(chk_e k);
    return n_chk[k];
  endfunction

  function int unsigned errors_of(chk_e k);
    return n_err[k];
  endfunction

  function void lat_add(lat_e k, longint d);
    if (lat_n[k] == 0 || d < lat_lo[k]) lat_lo[k] = d;
    if (lat_n[k] == 0 || d > lat_hi[k]) lat_hi[k] = d;
    lat_n[k]++;
    lat_sum[k] += d;
  endfunction

  function longint unsigned lat_count(lat_e k);
    return lat_n[k];
  endfunction

  function longint lat_min(lat_e k);
    return lat_lo[k];
  endfunction

  function longint lat_max(lat_e k);
    return lat_hi[k];
  endfunction

  function real lat_mean(lat_e k);
    return (lat_n[k] == 0) ? 0.0 : real'(lat_sum[k]) / real'(lat_n[k]);
  endfunction

  function void lat_clear();
    foreach (lat_n[k]) begin
      lat_n[k]   = 0;
      lat_sum[k] = 0;
      lat_lo[k]  = 0;
      lat_hi[k]  = 0;
    end
  endfunction

  function void report_latency();
    for (int k = 0; k < LAT_NUM; k++) begin
      if (lat_n[k] == 0) $display("hk_scoreboard: latency %-34s: no samples", lat_name(k));
      else
        $display(
            "hk_scoreboard: latency %-34s: min %0d mean %0.2f max %0d cycles (%0d samples)",
            lat_name(
                k
            ),
            lat_lo[k],
            lat_mean(
                lat_e'(k)
            ),
            lat_hi[k],
            lat_n[k]
        );
    end
  endfunction

  // Summary; runs the end-of-test checks first if nobody did.
  function void report();
    if (!final_done) final_check();
    $display(
        "hk_scoreboard: %0d manager requests; completed %0d reads, %0d writes, %0d decode errors",
        n_mgr_req, n_done_rd, n_done_wr, n_done_err);
    for (int k = 0; k < CHK_NUM; k++) begin
      $display("hk_scoreboard: %-20s %8d checks %6d errors", chk_name(k), n_chk[k], n_err[k]);
    end
    $display("hk_scoreboard: registers: %0d reads compared a value, %0d writes checked",
             n_chk[CHK_REG], n_reg_writes);
    $display(
        {"hk_scoreboard: reads held for a write in progress %0d; reads not checked after reset",
         " %0d; resets %0d"}, n_deferred, n_unchecked_reset, n_flush);
    prst.report();
    fwsb.report();
    model.dbg.report();
    $display("hk_scoreboard: total %0d checks, %0d errors", checks(), errors());
    report_latency();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Keys
  // ---------------------------------------------------------------------------------------------
  function int unsigned key_route(int unsigned m, int unsigned s, bit is_write);
    return (m << 5) | (s << 1) | int'(is_write);
  endfunction

  function int unsigned key_sub(int unsigned s, bit is_write, bit [15:0] fid);
    return (s << 17) | (int'(is_write) << 16) | int'(fid);
  endfunction

  function bit [511:0] data_mask(int unsigned bytes);
    return (bytes >= 64) ? '1 : ((512'd1 << (8 * bytes)) - 512'd1);
  endfunction

  function bit [63:0] strb_mask(int unsigned bytes);
    return (bytes >= 64) ? '1 : ((64'd1 << bytes) - 64'd1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Manager request
  // ---------------------------------------------------------------------------------------------
  function void write_mgr_req(int unsigned m, hk_axi_txn t);
    hk_model_txn r;
    int unsigned reuse;
    string msg;
    n_mgr_req++;
    if (m >= model.num_fmgr) begin
      err(CHK_ROUTE, $sformatf("request from fabric manager %0d, which the configuration lacks", m
          ));
      return;
    end
    r = model.route(m, t);
    r.uid = uid_cnt++;
    reuse = model.id_reuse(r);
    if (cov != null) cov.sample_req(m, t, r.to_err, reuse, model.mgr_bytes[m]);
    if (t.is_write) begin
      n_chk[CHK_WDATA]++;
      if (t.data.size() != int'(t.len) + 1 || t.strb.size() != int'(t.len) + 1) begin
        err(CHK_WDATA, $sformatf(
            "%s: the write carries %0d data and %0d strobe beats for AWLEN+1 = %0d",
            r.where_str(),
            t.data.size(),
            t.strb.size(),
            int'(t.len) + 1
            ));
      end
    end
    model.order_push(r);
    if (r.to_err) begin
      if (fwsb.on) fwsb.derr_req(r);
      else begin
        msg = model.derr_event(r);
        if (msg != "") err(CHK_REG, msg);
      end
      return;
    end
    // The atomic engine's read and write reach the subordinate, not the atomic itself.
    if (!r.fab_atomic) begin
      route_q[key_route(m, r.sub, t.is_write)].push_back(r);
      prst.routed(r);
      if (conv.on_path(m, r.sub)) conv.mgr_req(m, r.sub, t.is_write);
    end
    // Its verdict (possibly known already for a write whose AW went ahead of its data).
    fwsb.mgr_req(r);
    if (r.fab_atomic && eng_wait_q.size() > 0) eng_retry();
  endfunction

  // An atomic was posted: the engine reads that waited for it are taken now, then their
  // responses.
  function void eng_retry();
    hk_axi_txn   q [$];
    int unsigned qs[$];
    q  = eng_wait_q;
    qs = eng_wait_s;
    eng_wait_q.delete();
    eng_wait_s.delete();
    foreach (q[i]) begin
      int unsigned k;
      write_sub_req(qs[i], q[i]);
      k = key_sub(qs[i], 1'b0, q[i].id);
      if (eng_waits(qs[i], q[i].id) || !eng_rsp_wait.exists(k)) continue;
      begin
        hk_axi_txn rq[$];
        rq = eng_rsp_wait[k];
        eng_rsp_wait.delete(k);
        foreach (rq[j]) write_sub_rsp(qs[i], rq[j]);
      end
    end
  endfunction

  // An engine read of fabric ID fid at subordinate s waits for its atomic.
  function bit eng_waits(int unsigned s, bit [15:0] fid);
    foreach (eng_wait_q[i]) if (eng_wait_s[i] == s && eng_wait_q[i].id == fid) return 1'b1;
    return 1'b0;
  endfunction

  // The firewall denied r (hk_sb_fw): it must not reach the subordinate and gets DECERR.
  function void fw_denied(hk_model_txn r);
    int unsigned k;
    k = key_route(r.mgr, r.sub, r.is_write);
    r.to_err = 1'b1;
    r.fw_denied = 1'b1;
    if (route_q.exists(k)) begin
      foreach (route_q[k][i]) begin
        if (route_q[k][i] == r) begin
          route_q[k].delete(i);
          break;
        end
      end
      if (route_q[k].size() == 0) route_q.delete(k);
    end
    if (r.fab_atomic) begin
      model.exa.forget(r);
      r.fab_atomic = 1'b0;
    end
    deny_q[k].push_back(r);
    if (deny_q[k].size() > SEARCH_DEPTH) void'(deny_q[k].pop_front());
    if (keep_denied) denied_log.push_back(r);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Subordinate request
  // ---------------------------------------------------------------------------------------------
  function bit key_match(hk_model_txn r, hk_axi_txn t);
    return r.is_write == t.is_write && r.x_addr == (t.addr & model.addr_mask) &&
        r.x_len == t.len && r.x_size == t.size && r.x_burst == t.burst;
  endfunction

  // The header fields that pass a node unchanged agree with the model's expectation for r.
  function bit fields_match(hk_model_txn r, hk_axi_txn t);
    return t.cache == r.x_cache && t.prot == r.x_prot && t.region == r.x_region &&
        (t.user & model.user_mask) == r.x_user &&
        (r.x_qos_ok == 0 ? t.qos == r.x_qos : r.x_qos_ok[t.qos]);
  endfunction

  function hk_model_txn take_route(int unsigned k, int unsigned i);
    hk_model_txn r;
    r = route_q[k][i];
    route_q[k].delete(i);
    if (route_q[k].size() == 0) route_q.delete(k);
    return r;
  endfunction

  // Route queue access for the helper classes (hk_sb_conv, hk_sb_port_reset).
  function void route_push(int unsigned k, hk_model_txn r);
    route_q[k].push_back(r);
  endfunction

  function void route_drop_head(int unsigned k);
    void'(route_q[k].pop_front());
    if (route_q[k].size() == 0) route_q.delete(k);
  endfunction

  function bit route_head_matches(int unsigned k, hk_axi_txn t);
    return route_q.exists(k) && route_q[k].size() > 0 && key_match(route_q[k][0], t);
  endfunction

  // A fabric exclusive write still in route queue k that the monitor may fail and answer
  // without forwarding it (subordinate node page, "Ordering rules of the node"): its act is not
  // known yet, or the monitor failed it. A later write of its manager may reach the subordinate
  // first.
  function bit unfwd_excl(hk_model_txn r);
    return r.is_write && r.fab_excl && (!r.excl_decided || (r.excl_act && !r.excl_pass));
  endfunction

  // Before subordinate request t is matched in route queue k: the leading exclusive writes get
  // the monitor's outcome where it is known (hk_exatom_model::excl_act, in each pair's order);
  // those the monitor failed never reach the subordinate and are passed over, and so is one
  // whose act is not known yet when t is not its. The first request behind them that t belongs
  // to (its header on a path without a converter; its bytes on a converted path, where t is a
  // piece) moves to the head; the exclusive writes keep their order behind it.
  function void excl_skip(int unsigned k, hk_axi_txn t, bit piece);
    bit [63:0] lo;
    bit [63:0] hi;
    bit [63:0] tlo;
    bit [63:0] thi;
    hk_model_txn r;
    if (!t.is_write || !route_q.exists(k) || route_q[k].size() < 2) return;
    hk_excl_model::footprint(t.addr, t.len, t.size, t.burst, tlo, thi);
    for (int unsigned i = 0; i < route_q[k].size(); i++) begin
      bit mine;
      r = route_q[k][i];
      if (r.is_write && r.fab_excl) void'(model.exa.excl_act(r));
      if (r.excl_act && !r.excl_pass) continue;
      hk_excl_model::footprint(r.x_addr, r.x_len, r.x_size, r.x_burst, lo, hi);
      mine = piece ? (lo <= thi && tlo <= hi) : key_match(r, t);
      if (mine) begin
        if (i > 0) begin
          route_q[k].delete(i);
          route_q[k].push_front(r);
        end
        return;
      end
      if (!unfwd_excl(r)) return;
    end
  endfunction

  // Removes r from its route queue: 1 when it was there.
  function bit route_remove(hk_model_txn r);
    int unsigned k;
    k = key_route(r.mgr, r.sub, r.is_write);
    if (!route_q.exists(k)) return 1'b0;
    foreach (route_q[k][i]) begin
      if (route_q[k][i] == r) begin
        void'(take_route(k, i));
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // 1 when exclusive write r is in its route queue (no request of it reached the subordinate).
  function bit in_route(hk_model_txn r);
    int unsigned k;
    k = key_route(r.mgr, r.sub, r.is_write);
    if (!route_q.exists(k)) return 1'b0;
    foreach (route_q[k][i]) if (route_q[k][i] == r) return 1'b1;
    return 1'b0;
  endfunction

  // Errors of the model's exclusive decisions (hk_exatom_model::errs).
  function void exa_errs();
    while (model.exa.errs.size() > 0) begin
      n_chk[CHK_RESP]++;
      err(CHK_RESP, model.exa.errs.pop_front());
    end
  endfunction



  // Read i of route queue k (subordinate s) reached the subordinate before the older reads
  // 0 .. i - 1 of its manager: a legal reorder when each of them could be parked in the node
  // while i passed it (atomic engine page, "Address-range hazard lock": an AR that overlaps an
  // atomic's lock, or that has the fabric ID of a parked AR, is parked and later ARs that
  // overlap no lock pass it; exclusive monitor page, "Exclusive read": an exclusive read is
  // parked until its older overlapping writes have their B, later reads pass it): the passed
  // read has another AXI ID than read i (AXI orders one ID only) and is an exclusive read, may
  // overlap an atomic of s, or has the ID of an earlier such read.
  longint unsigned n_park_pass;

  function bit parked_pass(int unsigned s, int unsigned k, int unsigned i);
    bit [15:0] pid[$];
    bit [63:0] ea [$];
    foreach (eng_wait_q[j]) if (eng_wait_s[j] == s) ea.push_back(eng_wait_q[j].addr);
    for (int unsigned j = 0; j < i; j++) begin
      hk_model_txn r;
      bit [63:0] lo;
      bit [63:0] hi;
      bit ok;
      r = route_q[k][j];
      if (r.is_write || r.id == route_q[k][i].id) return 1'b0;
      hk_excl_model::footprint(r.x_addr, r.x_len, r.x_size, r.x_burst, lo, hi);
      ok = r.fab_excl || model.exa.park_maybe(s, lo, hi, r.mreq.t_req, ea);
      foreach (pid[q]) if (pid[q] == r.id) ok = 1'b1;
      if (!ok) return 1'b0;
      pid.push_back(r.id);
    end
    return 1'b1;
  endfunction

  // The manager request a subordinate request belongs to, or null; reports what is wrong.
  function hk_model_txn match_sub_req(int unsigned s, hk_axi_txn t, int unsigned m);
    int unsigned k;
    int unsigned ds;
    bit [3:0] dr;
    int rule;
    string what;
    what = $sformatf(
        "subordinate %0d, %s fabric ID 0x%0h, address 0x%0h",
        s,
        t.is_write ? "write" : "read",
        t.id,
        t.addr
    );
    k = key_route(m, s, t.is_write);
    if (m < model.num_fmgr && route_head_matches(
            k, t
        ) && (t.is_write || fields_match(
            route_q[k][0], t
        )))
      return take_route(k, 0);
    if (m < model.num_fmgr) begin
      hk_model_txn rs;
      rs = prst.skip_match(k, t);
      if (rs != null) return rs;
    end
    // A read of this manager that legally passed older ones parked in the node, before the
    // other managers' queues are searched for a request with the same header: one whose other
    // header fields agree too first (reads of several IDs may share an address and burst).
    if (m < model.num_fmgr && !t.is_write && route_q.exists(k)) begin
      for (int unsigned pass = 0; pass < 2; pass++) begin
        for (int unsigned i = 1; i < route_q[k].size() && i < SEARCH_DEPTH; i++) begin
          hk_model_txn c;
          c = route_q[k][i];
          if (!key_match(c, t) || (pass == 0 && !fields_match(c, t))) continue;
          if (parked_pass(s, k, i)) begin
            n_park_pass++;
            return take_route(k, i);
          end
        end
      end
    end
    if (m < model.num_fmgr && route_head_matches(k, t)) return take_route(k, 0);
    if (m < model.num_fmgr && deny_q.exists(k)) begin
      foreach (deny_q[k][i]) begin
        if (key_match(deny_q[k][i], t)) begin
          n_chk[CHK_FW]++;
          err(CHK_FW, $sformatf(
              "%s: %s, denied by the firewall in cycle %0d, reached the subordinate",
              what,
              deny_q[k][i].where_str(),
              deny_q[k][i].fw_cycle
              ));
          return null;
        end
      end
    end
    if (!model.decode(t.addr, ds, dr, rule)) begin
      err(CHK_ROUTE, $sformatf(
          {
            "%s: the address matches no rule, but the request reached the subordinate",
            " instead of the error responder"
          },
          what
          ));
      return null;
    end
    if (ds != s) begin
      for (int unsigned m2 = 0; m2 < model.num_fmgr; m2++) begin
        if (route_head_matches(key_route(m2, ds, t.is_write), t)) begin
          err(CHK_ROUTE, $sformatf(
              "%s: the address maps to subordinate %0d (request of manager %0d)", what, ds, m2));
          return take_route(key_route(m2, ds, t.is_write), 0);
        end
      end
    end
    for (int unsigned m2 = 0; m2 < model.num_fmgr; m2++) begin
      if (m2 == m) continue;
      if (route_head_matches(key_route(m2, s, t.is_write), t)) begin
        err(CHK_FID, $sformatf(
            "%s: the manager-index field names manager %0d, the request is manager %0d's",
            what,
            m,
            m2
            ));
        return take_route(key_route(m2, s, t.is_write), 0);
      end
    end
    if (m < model.num_fmgr && route_q.exists(k)) begin
      for (int unsigned i = 1; i < route_q[k].size() && i < SEARCH_DEPTH; i++) begin
        if (key_match(route_q[k][i], t)) begin
          if (!t.is_write && parked_pass(s, k, i)) begin
            n_park_pass++;
            return take_route(k, i);
          end
          err(CHK_ORDER, $sformatf(
              "%s: overtook %0d older requests of manager %0d to this subordinate", what, i, m));
          return take_route(k, i);
        end
      end
      if (route_q[k].size() > 0) return take_route(k, 0);  // header changed: field checks report
    end
    err(CHK_ROUTE, $sformatf(
        "%s: matches no outstanding manager request (duplicated or invented)", what));
    return null;
  endfunction

  function void check_sub_header(hk_model_txn r, int unsigned s, hk_axi_txn t);
    string d;
    d = "";
    n_chk[CHK_REQ_FIELDS]++;
    if ((t.addr & model.addr_mask) != r.x_addr)
      d = {d, $sformatf(" addr 0x%0h (expected 0x%0h)", t.addr, r.x_addr)};
    if (t.len != r.x_len) d = {d, $sformatf(" len %0d (expected %0d)", t.len, r.x_len)};
    if (t.size != r.x_size) d = {d, $sformatf(" size %0d (expected %0d)", t.size, r.x_size)};
    if (t.burst != r.x_burst) d = {d, $sformatf(" burst %0d (expected %0d)", t.burst, r.x_burst)};
    if (t.lock != r.x_lock) d = {d, $sformatf(" lock %0d (expected %0d)", t.lock, r.x_lock)};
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
    if (d != "") err(CHK_REQ_FIELDS, $sformatf("%s: fields changed:%s", r.where_str(), d));
    n_chk[CHK_ROUTE]++;
  endfunction

  function void check_wdata(hk_model_txn r, int unsigned s, hk_axi_txn t);
    bit [511:0] dm;
    bit [63:0] sm;
    int unsigned nb;
    int bad_d;
    int bad_s;
    int unsigned n_bad_d;
    int unsigned n_bad_s;
    hk_axi_txn q;
    n_chk[CHK_WDATA]++;
    q = r.mreq;
    if (prst.relaxed_w.exists(r.uid)) begin
      string why;
      why = prst.relaxed_wdata(r, t, model.sub_bytes[s]);
      if (why != "") err(CHK_WDATA, $sformatf("%s: (manager port reset) %s", r.where_str(), why));
      return;
    end
    if (!model.same_beats(r.mgr, s)) begin
      err(CHK_WDATA, $sformatf(
          "%s: manager and subordinate ports differ in width; width conversion is not modelled yet",
          r.where_str()
          ));
      return;
    end
    if (t.data.size() != q.data.size() || t.strb.size() != q.strb.size()) begin
      err(CHK_WDATA, $sformatf(
          "%s: %0d W beats at the subordinate, %0d at the manager",
          r.where_str(),
          t.data.size(),
          q.data.size()
          ));
    end
    dm = data_mask(model.sub_bytes[s]);
    sm = strb_mask(model.sub_bytes[s]);
    nb = (t.data.size() < q.data.size()) ? t.data.size() : q.data.size();
    bad_d = -1;
    bad_s = -1;
    n_bad_d = 0;
    n_bad_s = 0;
    for (int unsigned b = 0; b < nb; b++) begin
      if (((t.data[b] ^ q.data[b]) & dm) != '0) begin
        if (bad_d < 0) bad_d = int'(b);
        n_bad_d++;
      end
      // A forwarded exclusive write that the model fails was reported at its request; it is
      // then expected to change no byte (one report per fault).
      if (b < t.strb.size() && b < q.strb.size() &&
          ((t.strb[b] ^ ((r.fab_excl && r.excl_decided && !r.excl_pass) ? 64'd0 : q.strb[b])) & sm)
          != '0) begin
        if (bad_s < 0) bad_s = int'(b);
        n_bad_s++;
      end
    end
    if (bad_d >= 0) begin
      err(CHK_WDATA, $sformatf(
          "%s: W data of beat %0d differs (0x%0h at the subordinate, 0x%0h sent); %0d beats differ",
          r.where_str(),
          bad_d,
          t.data[bad_d] & dm,
          q.data[bad_d] & dm,
          n_bad_d
          ));
    end
    if (bad_s >= 0) begin
      err(CHK_WDATA, $sformatf(
          {
            "%s: W strobes of beat %0d differ (0x%0h at the subordinate, 0x%0h sent);",
            " %0d beats differ"
          },
          r.where_str(),
          bad_s,
          t.strb[bad_s] & sm,
          q.strb[bad_s] & sm,
          n_bad_s
          ));
    end
  endfunction

  function void write_sub_req(int unsigned s, hk_axi_txn t);
    hk_model_txn r;
    hk_model_txn settled[$];
    int unsigned m;
    string msg;
    bit xpass;
    if (s >= model.num_sub) begin
      err(CHK_ROUTE, $sformatf("request at subordinate port %0d, which the configuration lacks", s
          ));
      return;
    end
    n_chk[CHK_FID]++;
    if (!model.fid_fits(t.id)) begin
      err(CHK_FID, $sformatf(
          "subordinate %0d, address 0x%0h: fabric ID 0x%0h is wider than FID_W = %0d",
          s,
          t.addr,
          t.id,
          model.fid_w
          ));
    end
    // The atomic engine's own read or write.
    r = model.exa.eng_req(s, t, msg);
    if (r != null) begin
      n_chk[CHK_REQ_FIELDS]++;
      if (msg != "") err(CHK_REQ_FIELDS, $sformatf("%s: %s", r.where_str(), msg));
      if (t.is_write) begin
        void'(model.exa.sub_write(s, r, t, 1'b1, model.mem[s]));
        model.sub_write(s, t, now(), settled);
        foreach (settled[i]) begin
          if (settled[i].deferred && settled[i].mrsp != null) mem_check(settled[i], 1'b1);
        end
      end else begin
        model.sub_read(s, r, t, t.t_req);
      end
      sub_q[key_sub(s, t.is_write, t.id)].push_back(r);
      return;
    end
    // A read with the write-table bit is the atomic engine's (the fabric's reads have it 0); its
    // atomic is not posted yet: it waits for it.
    if (!t.is_write && model.exa.fabric && model.fid_wr(t.id)) begin
      eng_wait_q.push_back(t);
      eng_wait_s.push_back(s);
      n_eng_wait++;
      return;
    end
    m = model.fid_mgr(t.id);
    // The hazard lock of the atomic engines; on a converted path once the piece is matched to
    // its manager request (hk_sb_conv), with the range of its fabric request.
    if (!conv.on_path(m, s)) begin
      msg = model.exa.lock_check(s, t);
      n_chk[CHK_ORDER]++;
      if (msg != "") err(CHK_ORDER, $sformatf("subordinate %0d: %s", s, msg));
    end
    prst.sub_seen(s);
    if (m < model.num_fmgr && !conv.on_path(m, s)) excl_skip(key_route(m, s, t.is_write), t, 1'b0);
    if (m < model.num_fmgr && conv.on_path(m, s) && !conv.open_q.exists(key_route(m, s, 1'b1)))
      excl_skip(key_route(m, s, t.is_write), t, 1'b1);
    if (conv.on_path(m, s)) begin
      conv.sub_req(s, t, m);
      exa_errs();
      return;
    end
    r = match_sub_req(s, t, m);
    if (r == null) begin
      r = new();
      r.orphan = 1'b1;
      r.is_write = t.is_write;
      r.sub = s;
      r.mgr = m;
      r.uid = uid_cnt++;
    end
    r.sreq = t;
    r.fid  = t.id;
    r.rid  = model.fid_rid(t.id);
    xpass  = t.is_write ? model.exa.decide(s, r.orphan ? null : r, t) : 1'b1;
    if (!r.orphan) begin
      check_sub_header(r, s, t);
      if (t.is_write) check_wdata(r, s, t);
      n_chk[CHK_FID]++;
      if (model.fid_mgr(t.id) == r.mgr) begin
        msg = model.rid_issue(r);
        if (msg != "") err(CHK_FID, $sformatf("%s: %s", r.where_str(), msg));
      end
      r.lat_addr = longint'(t.t_req) - longint'(r.mreq.t_req);
      lat_add(t.is_write ? LAT_AW : LAT_AR, r.lat_addr);
      if (t.is_write) begin
        r.lat_wdata = longint'(t.t_data) - longint'(r.mreq.t_data);
        lat_add(LAT_W, r.lat_wdata);
      end
      model.arb_note(s, r.mgr, t.is_write, int'(t.len) + 1, t.t_req);
    end
    if (t.is_write) begin
      hk_axi_txn w;
      w = model.exa.sub_write(s, r.orphan ? null : r, t, xpass, model.mem[s]);
      if (w != null) model.sub_write(s, w, now(), settled);
      foreach (settled[i]) begin
        if (settled[i].deferred && settled[i].mrsp != null) mem_check(settled[i], 1'b1);
      end
    end else begin
      model.sub_read(s, r, t, t.t_req);
      model.exa.sub_read(s, r.orphan ? null : r, t);
    end
    exa_errs();
    sub_q[key_sub(s, t.is_write, t.id)].push_back(r);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Subordinate response
  // ---------------------------------------------------------------------------------------------
  function void write_sub_rsp(int unsigned s, hk_axi_txn t);
    int unsigned k;
    hk_model_txn r;
    k = key_sub(s, t.is_write, t.id);
    // The response of an engine read that waits for its atomic waits with it.
    if (!t.is_write && eng_waits(s, t.id)) begin
      eng_rsp_wait[k].push_back(t);
      return;
    end
    // The atomic engine's read or write (on any path).
    if (sub_q.exists(k) && sub_q[k].size() > 0 && sub_q[k][0].rmw_of != null) begin
      string msg;
      r = sub_q[k].pop_front();
      if (sub_q[k].size() == 0) sub_q.delete(k);
      model.exa.eng_rsp(s, r, t);
      if (!t.is_write && r.snapped && !r.snap_bad) begin
        n_chk[CHK_RDATA_MEM]++;
        if (!model.mem[s].check_read(r, t, r.resolved, msg))
          err(CHK_RDATA_MEM, $sformatf("%s (atomic engine's read): %s", r.where_str(), msg));
      end
      return;
    end
    if (conv.on_path(model.fid_mgr(t.id), s)) begin
      conv.sub_rsp(s, t);
      return;
    end
    n_chk[CHK_ORDER]++;
    if (!sub_q.exists(k) || sub_q[k].size() == 0) begin
      err(CHK_ORDER, $sformatf(
          {
            "subordinate %0d sent a %s response for fabric ID 0x%0h with no such request",
            " outstanding there"
          },
          s,
          t.is_write ? "B" : "R",
          t.id
          ));
      return;
    end
    r = sub_q[k].pop_front();
    if (sub_q[k].size() == 0) sub_q.delete(k);
    r.srsp = t;
    model.rid_retire(r);
    begin
      string msg;
      msg = model.exa.sub_rsp(s, r, t);
      n_chk[CHK_RESP]++;
      if (msg != "") err(CHK_RESP, $sformatf("%s: %s", r.where_str(), msg));
    end
    if (!t.is_write) begin
      n_chk[CHK_RLAST]++;
      if (t.data.size() != int'(r.sreq.len) + 1) begin
        err(CHK_RLAST, $sformatf(
            "%s: the subordinate returned %0d R beats for ARLEN+1 = %0d",
            r.where_str(),
            t.data.size(),
            int'(r.sreq.len) + 1
            ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Manager response
  // ---------------------------------------------------------------------------------------------
  // 1 when response t is what the subordinate returned for r (used to find where it belongs).
  function bit rsp_matches(hk_model_txn r, hk_axi_txn t);
    bit [511:0] dm;
    if (prst.active && prst.skippable(r) && (t.id & model.mgr_id_mask) == r.id && rsp_is_err(r, t))
      return 1'b1;
    if (!r.to_err && r.fab_atomic) return t.is_write;  // an atomic's ID is unique
    // A failing exclusive write, answered OKAY by the monitor.
    if (!r.to_err && unfwd_excl(r) && in_route(r)) return t.is_write && t.bresp == 2'b00;
    if (!r.to_err && conv.on_path(r.mgr, r.sub)) return conv.rsp_matches(r, t);
    if (r.to_err || r.srsp == null) return 1'b0;
    if (t.is_write) return t.bresp == model.expected_bresp(r, r.srsp.bresp);
    if (t.data.size() != r.srsp.data.size()) return 1'b0;
    dm = data_mask(model.mgr_bytes[r.mgr]);
    foreach (t.data[b]) if (((t.data[b] ^ r.srsp.data[b]) & dm) != '0) return 1'b0;
    return 1'b1;
  endfunction

  // t has the form of the clock converter's error answer (SLVERR B; R ending in SLVERR beats
  // with zero data).
  function bit rsp_is_err(hk_model_txn r, hk_axi_txn t);
    int unsigned n;
    n = t.data.size();
    if (t.is_write) return t.bresp == hk_ref_model::RESP_SLVERR;
    return n > 0 && prst.is_zero_err(t, n - 1, prst.beat_dm(r, n - 1));
  endfunction

  // Oldest request of another ID at this manager whose subordinate response equals t.
  function hk_model_txn other_id_match(int unsigned m, hk_axi_txn t, bit [15:0] id);
    hk_model_txn r;
    for (int unsigned i = 0; i <= model.mgr_id_mask; i++) begin
      if (16'(i) == id) continue;
      r = model.order_peek(m, t.is_write, 16'(i), 0);
      if (r != null && rsp_matches(r, t)) return r;
    end
    return null;
  endfunction

  function void write_mgr_rsp(int unsigned m, hk_axi_txn t);
    bit [15:0] id;
    hk_model_txn r;
    hk_model_txn r2;
    int unsigned idx;
    string what;
    id   = t.id & model.mgr_id_mask;
    what = $sformatf("manager %0d, %s ID 0x%0h", m, t.is_write ? "B" : "R", id);
    n_chk[CHK_ORDER]++;
    r = model.order_peek(m, t.is_write, id, 0);
    if (r == null) begin
      r2 = other_id_match(m, t, id);
      if (r2 != null) begin
        err(CHK_FID, $sformatf(
            {
              "%s: no request of this ID is outstanding; the response belongs to %s",
              " (ID restored wrongly)"
            },
            what,
            r2.where_str()
            ));
        model.order_take(m, t.is_write, r2.id, 0);
        finish_rsp(r2, t);
        return;
      end
      err(CHK_ORDER, $sformatf(
          "%s: response with no request of this ID outstanding (duplicated or invented)", what));
      return;
    end
    idx = 0;
    if (!r.to_err && !rsp_matches(r, t)) begin  // rsp_matches is 0 without a subordinate response
      for (int unsigned n = 1; n < SEARCH_DEPTH; n++) begin
        r2 = model.order_peek(m, t.is_write, id, n);
        if (r2 == null) break;
        if (rsp_matches(r2, t)) begin
          idx = n;
          break;
        end
      end
      if (idx != 0) begin
        err(CHK_ORDER, $sformatf(
            {
              "%s: the response belongs to %s, %0d places after the oldest outstanding",
              " request of this ID (%s): per-ID order violated"
            },
            what,
            r2.where_str(),
            idx,
            r.where_str()
            ));
        r = r2;
      end else begin
        r2 = other_id_match(m, t, id);
        if (r2 != null) begin
          err(CHK_FID, $sformatf(
              "%s: the response belongs to %s (ID restored wrongly)", what, r2.where_str()));
          model.order_take(m, t.is_write, r2.id, 0);
          finish_rsp(r2, t);
          return;
        end
      end
    end
    model.order_take(m, t.is_write, id, idx);
    finish_rsp(r, t);
  endfunction

  function void finish_rsp(hk_model_txn r, hk_axi_txn t);
    r.mrsp = t;
    if (cov != null) cov.sample_rsp(r.mgr, t, r.to_err);
    fwsb.mgr_rsp(r);
    if (r.to_err) begin
      n_done_err++;
      if (!fwsb.on) model.regs.derr_settle(r.uid, t.t_rsp);
      check_decerr(r, t);
    end else begin
      if (t.is_write) n_done_wr++;
      else n_done_rd++;
      if (!prst.mgr_rsp(r, t)) check_routed_rsp(r, t);
    end
  endfunction

  function void check_rlast(hk_model_txn r, hk_axi_txn t);
    int unsigned n;
    n = int'(r.mreq.len) + 1;
    n_chk[CHK_RLAST]++;
    if (t.data.size() != n) begin
      err(CHK_RLAST, $sformatf(
          "%s: %0d R beats at the manager (RLAST on beat %0d), expected %0d",
          r.where_str(),
          t.data.size(),
          int'(t.data.size()) - 1,
          n
          ));
      return;
    end
    if (t.rlast_seen.size() != n) begin
      err(CHK_RLAST, $sformatf(
          "%s: %0d RLAST flags for %0d beats", r.where_str(), t.rlast_seen.size(), n));
      return;
    end
    foreach (t.rlast_seen[i]) begin
      if (t.rlast_seen[i] != (i == n - 1)) begin
        err(CHK_RLAST, $sformatf(
            "%s: RLAST %0d on beat %0d of %0d", r.where_str(), t.rlast_seen[i], i, n));
        return;
      end
    end
  endfunction

  function void check_decerr(hk_model_txn r, hk_axi_txn t);
    bit [511:0] dm;
    n_chk[CHK_DECERR]++;
    if (t.is_write) begin
      if (t.bresp != hk_ref_model::RESP_DECERR) begin
        err(CHK_DECERR, $sformatf(
            "%s: B response %0d for a %s, expected DECERR",
            r.where_str(),
            t.bresp,
            r.fw_denied ? "firewall denial" : "decode error"
            ));
      end
      // One B after WLAST (the W beats are drained first).
      if (r.mreq.t_beat.size() > 0 && t.t_rsp <= r.mreq.t_beat[$]) begin
        err(CHK_DECERR, $sformatf(
            "%s: DECERR B in cycle %0d, not after the manager's WLAST (cycle %0d)",
            r.where_str(),
            t.t_rsp,
            r.mreq.t_beat[$]
            ));
      end
      // An atomic that returns data: its R beats, zero data, DECERR, RLAST on the last.
      if (r.mreq.atomic_rdata()) begin
        int unsigned nb;
        nb = r.mreq.atomic_r_beats();
        if (t.rdata.size() != nb || t.rlast_seen.size() != nb) begin
          err(CHK_DECERR, $sformatf(
              "%s: %0d atomic R beats for a DECERR atomic, expected %0d",
              r.where_str(),
              t.rdata.size(),
              nb
              ));
        end else begin
          dm = data_mask(model.mgr_bytes[r.mgr]);
          foreach (t.rdata[b]) begin
            if (t.rresp[b] != hk_ref_model::RESP_DECERR || t.rlast_seen[b] != (b == nb - 1) ||
                (model.mgr_bytes[r.mgr] == conv.fab_bytes && (t.rdata[b] & dm) != '0)) begin
              err(CHK_DECERR, $sformatf(
                  "%s: atomic R beat %0d: resp %0d, RLAST %0d, data 0x%0h (expected DECERR, zero)",
                  r.where_str(),
                  b,
                  t.rresp[b],
                  t.rlast_seen[b],
                  t.rdata[b] & dm
                  ));
              break;
            end
          end
        end
      end
      return;
    end
    check_rlast(r, t);
    dm = data_mask(model.mgr_bytes[r.mgr]);
    foreach (t.data[b]) begin
      if (b >= t.rresp.size() || t.rresp[b] != hk_ref_model::RESP_DECERR) begin
        err(CHK_DECERR, $sformatf(
            "%s: beat %0d response %0d for an unmapped address, expected DECERR",
            r.where_str(),
            b,
            (b < t.rresp.size()) ? t.rresp[b] : 2'd0
            ));
        return;
      end
      // Behind a manager port's width converter only the beat's byte lanes carry data (AMBA
      // AXI, narrow transfers); the other lanes of the manager's bus are not checked there.
      if (model.mgr_bytes[r.mgr] != conv.fab_bytes)
        dm = data_mask(
            model.mgr_bytes[r.mgr]
        ) & hk_mem_image::expand64(
            r.mreq.lane_mask(b, model.mgr_bytes[r.mgr])
        );
      if ((t.data[b] & dm) != '0) begin
        err(CHK_DECERR, $sformatf(
            "%s: beat %0d data 0x%0h for an unmapped address, expected zero",
            r.where_str(),
            b,
            t.data[b] & dm
            ));
        return;
      end
    end
  endfunction

  function void check_routed_rsp(hk_model_txn r, hk_axi_txn t);
    bit [511:0] dm;
    int bad;
    int unsigned nb;
    bit [1:0] x;
    string msg;
    if (r.fab_atomic) begin
      // Executed by the crossbar's atomic engine: its read and write at the subordinate.
      n_chk[CHK_RESP]++;
      msg = model.exa.eng_mgr_rsp(r, t);
      if (msg != "") err(CHK_RESP, $sformatf("%s: %s", r.where_str(), msg));
      return;
    end
    // A fabric exclusive write of which nothing reached the subordinate: failed by the monitor.
    if (unfwd_excl(r) && route_remove(r)) begin
      n_chk[CHK_RESP]++;
      msg = model.exa.excl_unforwarded(r, t);
      if (msg != "") err(CHK_RESP, $sformatf("%s: %s", r.where_str(), msg));
      return;
    end
    if (conv.on_path(r.mgr, r.sub)) begin
      conv.check_rsp(r, t);
      return;
    end
    if (r.sreq == null) begin
      err(CHK_ORDER, $sformatf(
          "%s: response at the manager, but the request never reached the subordinate",
          r.where_str()
          ));
      return;
    end
    if (r.srsp == null) begin
      // A read cut short by an early RLAST completes before the subordinate's burst does.
      if (!t.is_write && t.data.size() != int'(r.mreq.len) + 1) begin
        check_rlast(r, t);
        return;
      end
      err(CHK_ORDER, $sformatf(
          "%s: response at the manager before the subordinate responded (duplicated or invented)",
          r.where_str()
          ));
      return;
    end
    if (t.is_write) begin
      n_chk[CHK_RESP]++;
      x = model.expected_bresp(r, r.srsp.bresp);
      if (t.bresp != x) begin
        err(CHK_RESP, $sformatf(
            "%s: BRESP %0d at the manager, the subordinate sent %0d (expected %0d)",
            r.where_str(),
            t.bresp,
            r.srsp.bresp,
            x
            ));
      end
      r.lat_rsp = longint'(t.t_rsp) - longint'(r.srsp.t_rsp);
      lat_add(LAT_B, r.lat_rsp);
      if (r.atomic) check_atomic_rsp(r, t);
      return;
    end
    check_rlast(r, t);
    nb = (t.data.size() < r.srsp.data.size()) ? t.data.size() : r.srsp.data.size();
    n_chk[CHK_RESP]++;
    for (int unsigned b = 0; b < nb; b++) begin
      x = (b < r.srsp.rresp.size()) ? model.expected_rresp(r, b, r.srsp.rresp[b]) : 2'd0;
      if (b >= t.rresp.size() || t.rresp[b] != x) begin
        err(CHK_RESP, $sformatf(
            "%s: RRESP of beat %0d is %0d at the manager, expected %0d",
            r.where_str(),
            b,
            (b < t.rresp.size()) ? t.rresp[b] : 2'd0,
            x
            ));
        break;
      end
    end
    if (model.same_beats(r.mgr, r.sub)) begin
      n_chk[CHK_RDATA_PASS]++;
      dm  = data_mask(model.mgr_bytes[r.mgr]);
      bad = -1;
      for (int unsigned b = 0; b < nb; b++) begin
        if (((t.data[b] ^ r.srsp.data[b]) & dm) != '0) begin
          bad = int'(b);
          break;
        end
      end
      if (bad >= 0) begin
        err(CHK_RDATA_PASS, $sformatf(
            "%s: R data of beat %0d at the manager 0x%0h, the subordinate sent 0x%0h",
            r.where_str(),
            bad,
            t.data[bad] & dm,
            r.srsp.data[bad] & dm
            ));
        r.data_checked = 1'b1;  // reported once: the memory image check would repeat it
      end
    end
    r.lat_rsp = longint'(t.t_data) - longint'(r.srsp.t_data);
    lat_add(LAT_R, r.lat_rsp);
    if (!r.data_checked) mem_check(r, 1'b0);
  endfunction

  // An atomic's R data at the manager: the subordinate's unchanged (a subordinate with native
  // atomics), and the original value the model expects.
  function void check_atomic_rsp(hk_model_txn r, hk_axi_txn t);
    string msg;
    bit [511:0] dm;
    n_chk[CHK_RDATA_MEM]++;
    msg = model.exa.atomic_rsp(r, t);
    if (msg != "") err(CHK_RDATA_MEM, $sformatf("%s: %s", r.where_str(), msg));
    if (r.fab_atomic || r.srsp == null) return;
    n_chk[CHK_RDATA_PASS]++;
    dm = data_mask(model.mgr_bytes[r.mgr]);
    if (t.rdata.size() != r.srsp.rdata.size()) begin
      err(CHK_RDATA_PASS, $sformatf(
          "%s: %0d atomic R beats at the manager, %0d at the subordinate",
          r.where_str(),
          t.rdata.size(),
          r.srsp.rdata.size()
          ));
      return;
    end
    foreach (t.rdata[b]) begin
      if (((t.rdata[b] ^ r.srsp.rdata[b]) & dm) != '0 || t.rresp[b] != r.srsp.rresp[b]) begin
        err(CHK_RDATA_PASS, $sformatf(
            {
              "%s: atomic R beat %0d at the manager 0x%0h resp %0d, the subordinate sent 0x%0h",
              " resp %0d"
            },
            r.where_str(),
            b,
            t.rdata[b] & dm,
            t.rresp[b],
            r.srsp.rdata[b] & dm,
            r.srsp.rresp[b]
            ));
        return;
      end
    end
  endfunction

  // Read data against the memory image. A mismatch of a read that a later write may still
  // explain (a write in progress at its AR, not posted yet) waits for that write.
  function void mem_check(hk_model_txn r, bit final_pass);
    string msg;
    if (!r.snapped || r.mrsp == null || r.orphan) return;
    if (r.snap_bad) begin
      n_chk[CHK_RDATA_MEM]++;
      err(CHK_RDATA_MEM, $sformatf(
          "%s: the model lost the write history needed for the AR of cycle %0d",
          r.where_str(),
          r.t_ar_sub
          ));
      r.data_checked = 1'b1;
      return;
    end
    if (model.mem[r.sub].check_read(r, r.mrsp, r.resolved, msg)) begin
      n_chk[CHK_RDATA_MEM]++;
      r.data_checked = 1'b1;
      r.deferred = 1'b0;
      return;
    end
    if (!r.resolved && !final_pass) begin
      if (!r.deferred) n_deferred++;
      r.deferred = 1'b1;
      return;
    end
    n_chk[CHK_RDATA_MEM]++;
    err(CHK_RDATA_MEM, $sformatf("%s: %s", r.where_str(), msg));
    r.data_checked = 1'b1;
    r.deferred = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // End of test and reset
  // ---------------------------------------------------------------------------------------------
  function void final_check();
    hk_model_txn settled[$];
    hk_model_txn q[$];
    int unsigned n_lost[4];
    string stage;
    int unsigned c;
    final_done = 1'b1;
    drain();
    foreach (eng_wait_q[i]) begin
      n_chk[CHK_ROUTE]++;
      err(CHK_ROUTE, $sformatf(
          {
            "subordinate %0d: a read with the write-table bit (the atomic engine's) of fabric ID ",
            "0x%0h at 0x%0h, cycle %0d, and no atomic of that ID was posted"
          },
          eng_wait_s[i],
          eng_wait_q[i].id,
          eng_wait_q[i].addr,
          eng_wait_q[i].t_req
          ));
    end
    begin
      string xm[$];
      exa_errs();
      model.exa.final_errors(xm);
      foreach (xm[i]) begin
        n_chk[CHK_RESP]++;
        err(CHK_RESP, xm[i]);
      end
    end
    conv.final_check();
    fwsb.final_check();
    foreach (model.mem[s]) model.mem[s].settle_all(settled);
    foreach (settled[i]) begin
      if (settled[i].deferred && settled[i].mrsp != null) mem_check(settled[i], 1'b1);
    end
    n_chk[CHK_END]++;
    model.outstanding(q);
    foreach (q[i]) begin
      if (q[i].to_err) begin
        stage = "no DECERR response reached the manager";
        c = 0;
      end else if (q[i].sreq == null) begin
        stage = "the request never reached the subordinate";
        c = 1;
      end else if (q[i].srsp == null) begin
        stage = "the subordinate never responded";
        c = 2;
      end else begin
        stage = "the subordinate responded, the response never reached the manager";
        c = 3;
      end
      n_lost[c]++;
      if (n_lost[c] <= MAX_MSGS)
        err(CHK_END, $sformatf("%s: outstanding at the end: %s", q[i].where_str(), stage));
      else n_err[CHK_END]++;
    end
    foreach (n_lost[k]) begin
      if (n_lost[k] > MAX_MSGS)
        $error(
            "hk_scoreboard: end of test: %0d more outstanding transactions of the same kind",
            n_lost[k] - MAX_MSGS
        );
    end
    foreach (sub_q[k]) begin
      foreach (sub_q[k][i]) begin
        if (!sub_q[k][i].orphan) continue;
        err(CHK_END, $sformatf(
            "%s: a request no manager sent is outstanding at the end", sub_q[k][i].where_str()));
      end
    end
  endfunction

  // Reset of the DUT under traffic: drop every in-flight transaction and keep the memory image.
  // Bytes of writes whose W beats the manager sent but the subordinate's monitor had not
  // completed become unknown; reads waiting for such a write are not checked (counted).
  function void flush();
    hk_model_txn q[$];
    hk_model_txn dropped[$];
    drain();
    conv.flush();
    prst.flush();
    fwsb.flush();
    model.outstanding(q);
    foreach (q[i]) begin
      if (q[i].is_write && !q[i].to_err && q[i].sreq == null)
        model.forget_write(q[i].mgr, q[i].mreq);
    end
    model.reset_inflight(dropped);
    foreach (dropped[i]) if (dropped[i].deferred) n_unchecked_reset++;
    route_q.delete();
    sub_q.delete();
    n_flush++;
  endfunction

  // A write a test issued at manager m that may have been interrupted by a reset before the
  // manager's monitor saw its last W beat: its bytes become unknown (all bytes of its burst when
  // it carries no beats).
  function void forget_write(int unsigned m, hk_axi_txn t);
    model.forget_write(m, t);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------------------------
  // An APB read the test made in cycles c0..c1 (start and end of the APB transfer) returned
  // data and slverr. The mailboxes are drained first, so that every response that reached a
  // manager port before the access has reached the register model.
  function void check_apb_read(bit [15:0] addr, bit [31:0] data, bit slverr, longint unsigned c0,
                               longint unsigned c1, bit [2:0] prot = 3'b000);
    bit [31:0] x;
    bit [31:0] care;
    bit xe;
    string msg;
    drain();
    fwsb.drain(now());
    // The fault log's and the firewalls' blocks: predicted at their register-bus access.
    if (fwsb.on && fwsb.in_blocks(addr)) begin
      n_chk[CHK_REG]++;
      void'(fwsb.apb_access(1'b0, addr, 32'd0, 4'h0, prot, c0, c1, data, slverr));
      return;
    end
    // The debug manager's block: its register-level model.
    // The register check counts a read only where it compared a value (some defined bit).
    if (hk_dbg_model::in_range(addr)) begin
      msg = model.dbg.read(addr, data, slverr, c0, c1);
      if (model.dbg.last_care != '0) n_chk[CHK_REG]++;
      if (msg != "") err(CHK_REG, msg);
      return;
    end
    model.regs.read(addr, c0, c1, data, x, care, xe, msg);
    if (msg != "") err(CHK_REG, msg);
    if (care != '0) n_chk[CHK_REG]++;
    if (slverr != xe || ((data ^ x) & care) != 0) begin
      err(CHK_REG, $sformatf(
          {
            "APB read of %s in cycles %0d..%0d: 0x%08h pslverr %0d, expected 0x%08h (bits 0x%08h)",
            " pslverr %0d"
          },
          hk_reg_model::reg_name(
              addr
          ),
          c0,
          c1,
          data,
          slverr,
          x,
          care,
          xe
          ));
    end
    msg = model.regs.observed_read(addr, data, c1);
    if (msg != "") err(CHK_REG, msg);
  endfunction

  // An APB write the test made in cycles c0..c1; slverr as returned.
  function void check_apb_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, bit slverr,
                                longint unsigned c0, longint unsigned c1, bit [2:0] prot = 3'b000);
    bit xe;
    string msg;
    drain();
    fwsb.drain(now());
    if (fwsb.on && fwsb.in_blocks(addr)) begin
      n_chk[CHK_REG]++;
      void'(fwsb.apb_access(1'b1, addr, data, strb, prot, c0, c1, 32'd0, slverr));
      return;
    end
    if (hk_dbg_model::in_range(addr)) begin
      n_reg_writes++;
      msg = model.dbg.write(addr, data, strb, slverr, c0, c1, prot);
      if (msg != "") err(CHK_REG, msg);
      return;
    end
    model.regs.write(addr, data, strb, c0, c1, xe, msg, prot, fwsb.on && fwsb.fw.secure_cfg);
    if (msg != "") err(CHK_REG, msg);
    n_reg_writes++;
    // An arbiter swap under traffic can leave PSLVERR open; the answer then settles it.
    if (model.regs.slverr_unknown) void'(model.regs.observed_write(slverr));
    else if (slverr != xe) begin
      err(CHK_REG, $sformatf(
          "APB write of 0x%08h to %s in cycles %0d..%0d: pslverr %0d, expected %0d",
          data,
          hk_reg_model::reg_name(
              addr
          ),
          c0,
          c1,
          slverr,
          xe
          ));
    end
  endfunction

  // irq as sampled in cycle c.
  function void check_irq(bit irq, longint unsigned c);
    bit x;
    string msg;
    drain();
    fwsb.drain(now());
    x = model.regs.irq(c, irq, msg);
    if (msg != "") err(CHK_REG, msg);
    n_chk[CHK_REG]++;
    if (irq != x && !model.regs.irq_unknown)
      err(CHK_REG, $sformatf("irq %0d in cycle %0d, expected %0d", irq, c, x));
  endfunction
endclass
