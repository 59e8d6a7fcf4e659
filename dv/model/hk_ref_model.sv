// Hickory-AXI transaction-level reference model, written from the architecture specification
// (Hickory-AXI architecture: IDs, ordering rules, error behaviour, address map,
// configurations) and the register map. It predicts; the scoreboard compares and reports.
//
// Concerns, one group of methods each:
// - configuration: a copy of hk_dv_cfg taken at construction;
// - address decode: rule table, AxREGION, decode error;
// - routing: destination of a manager request and the header the subordinate must see;
// - fabric ID: {manager index, rid} at the subordinate; the rid is checked for consistency
//   (one rid per manager ID while outstanding, no rid shared by two outstanding manager IDs),
//   not predicted, because the remapper's allocation order is its own;
// - per-ID ordering at each manager: one queue per manager, direction and manager ID;
// - memory: one hk_mem_image per subordinate;
// - register block: hk_reg_model;
// - hooks for the units not built yet: firewall, exclusive monitor, atomic engine, QoS
//   elevation, width conversion, and arbitration-share accounting.
class hk_ref_model;
  localparam int unsigned MAX_PORTS = hk_dv_cfg::MAX_PORTS;  // fabric managers, subordinates
  localparam int unsigned MAX_FMGR = MAX_PORTS + 1;  // fabric managers: the ports, the debug one
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_EXOKAY = 2'b01;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  int unsigned num_mgr;  // manager ports
  // Fabric managers (architecture specification, "Fabric managers"): the manager ports, then the
  // debug manager (fabric manager dbg_idx = num_mgr); the manager index of a fabric ID names one.
  int unsigned num_fmgr;
  int unsigned dbg_idx;
  int unsigned num_sub;
  int unsigned addr_w;
  int unsigned data_w;
  int unsigned user_w;
  int unsigned mgr_id_w;
  int unsigned rid_w;
  int unsigned mgr_idx_w;
  int unsigned fid_w;
  int unsigned max_out_rd;
  int unsigned max_out_wr;
  int unsigned num_rules;
  hk_addr_map amap;
  // Transactions in flight per manager and direction (0 read, 1 write) between their request at
  // a subordinate and its answer there, and the peak: a lower bound of what the manager's
  // remapper holds in flight, so that it never exceeds the configured limit (MAX_OUT_RD,
  // MAX_OUT_WR) in any test (rid_issue).
  int unsigned out_now[MAX_FMGR][2];  // per fabric manager
  int unsigned out_peak[MAX_FMGR][2];
  int unsigned mgr_bytes[MAX_PORTS];
  int unsigned sub_bytes[MAX_PORTS];
  bit [63:0] rule_base[$];
  bit [63:0] rule_mask[$];
  int unsigned rule_sub[$];
  bit [3:0] rule_region[$];
  bit [63:0] addr_mask;
  bit [15:0] mgr_id_mask;
  bit [15:0] user_mask;
  bit [15:0] rid_mask;
  // Cycles from the AW/AR handshake at the manager port to the error responder's acceptance
  // (the decode-error event): the manager-port slice, then decode and the remapper's output
  // register, as in the architecture's latency table with no contention.
  int unsigned derr_lat = 2;

  hk_mem_image mem[];
  hk_reg_model regs;
  hk_exatom_model exa;  // exclusives and atomics
  hk_qos_reg_model qos_regs;  // QoS regulator register blocks
  hk_qos_model qos[MAX_PORTS];  // QoS regulator of each manager
  hk_fw_model fw;  // address firewalls (verdicts, tables, registers)
  hk_flog_model flog;  // fault log
  hk_dbg_model dbg;  // debug manager registers and transfers

  // ---------------------------------------------------------------------------------------------
  // Per-ID ordering: queues keyed by {manager, direction, manager ID}.
  // ---------------------------------------------------------------------------------------------
  hk_model_txn id_q[int unsigned][$];

  // Fabric-ID consistency, keyed by {manager, direction, manager ID} and {manager, direction,
  // rid}: the rid in use and its count, the manager ID holding a rid and its count.
  int unsigned rid_of_id[int unsigned];
  int unsigned rid_of_id_cnt[int unsigned];
  int unsigned id_of_rid[int unsigned];
  int unsigned id_of_rid_cnt[int unsigned];

  // Arbitration-share accounting: data beats granted per {subordinate, manager, direction}.
  longint unsigned arb_beats[int unsigned];

  function new();
    load_cfg();
    build();
  endfunction

  function void load_cfg();
    num_mgr = hk_dv_cfg::num_mgr;
    num_fmgr = hk_dv_cfg::num_fmgr;
    dbg_idx = hk_dv_cfg::dbg_idx;
    num_sub = hk_dv_cfg::num_sub;
    addr_w = hk_dv_cfg::addr_w;
    data_w = hk_dv_cfg::data_w;
    user_w = hk_dv_cfg::user_w;
    mgr_id_w = hk_dv_cfg::mgr_id_w;
    rid_w = hk_dv_cfg::rid_w;
    mgr_idx_w = hk_dv_cfg::mgr_idx_w;
    fid_w = hk_dv_cfg::fid_w;
    max_out_rd = hk_dv_cfg::max_out_rd;
    max_out_wr = hk_dv_cfg::max_out_wr;
    for (int unsigned k = 0; k < MAX_PORTS; k++) begin
      mgr_bytes[k] = hk_dv_cfg::mgr_port_data_w[k] / 8;
      sub_bytes[k] = hk_dv_cfg::sub_port_data_w[k] / 8;
    end
    // The address map as the architecture specification states it (hk_addr_map), not the RTL's
    // configuration include.
    amap = new(hk_dv_cfg::cfg_name);
    if (!amap.known)
      $fatal(1, "hk_ref_model: no address map of configuration \"%s\"", hk_dv_cfg::cfg_name);
    num_rules = amap.num_rules;
    rule_base.delete();
    rule_mask.delete();
    rule_sub.delete();
    rule_region.delete();
    for (int unsigned k = 0; k < num_rules; k++) begin
      rule_base.push_back(amap.base[k]);
      rule_mask.push_back(amap.mask[k]);
      rule_sub.push_back(amap.sub[k]);
      rule_region.push_back(amap.region[k]);
    end
    addr_mask = (addr_w >= 64) ? '1 : ((64'd1 << addr_w) - 64'd1);
    mgr_id_mask = 16'((32'd1 << mgr_id_w) - 32'd1);
    user_mask = 16'((32'd1 << user_w) - 32'd1);
    rid_mask = 16'((32'd1 << rid_w) - 32'd1);
  endfunction

  function void build();
    mem = new[num_sub];
    foreach (mem[s]) mem[s] = new(s, sub_bytes[s]);
    exa = new(num_sub, sub_bytes, mgr_bytes);
    regs = new();
    // The firewalls' masks and the fault log's event sources cover the fabric managers.
    fw = new(num_fmgr, num_sub, addr_w, hk_dv_cfg::fw_regions);
    flog = new(hk_dv_cfg::fault_log_depth, num_fmgr, num_sub, addr_w, hk_dv_cfg::fw_regions);
    regs.num_mgr = num_mgr;
    regs.num_fmgr = hk_dv_cfg::num_fmgr;
    regs.dbg_idx = hk_dv_cfg::dbg_idx;
    regs.num_sub = num_sub;
    regs.data_w = data_w;
    regs.addr_w = addr_w;
    regs.mgr_id_w = mgr_id_w;
    regs.rid_w = rid_w;
    regs.fid_w = fid_w;
    regs.max_out_rd = max_out_rd;
    regs.max_out_wr = max_out_wr;
    regs.w_order_depth = hk_dv_cfg::w_order_depth;
    regs.user_w = user_w;
    regs.log_depth = hk_dv_cfg::derr_log_depth;
    regs.arb_slots = hk_dv_cfg::arb_slots;
    qos_regs = new(num_mgr);
    regs.qos_q = qos_regs;
    for (int unsigned m = 0; m < num_mgr; m++) begin
      // Exact where the regulator's interface is the manager port itself: a synchronous port at
      // the fabric width (the port conversion is wires).
      qos[m] = new(m, !hk_dv_cfg::mgr_port_async[m] && hk_dv_cfg::mgr_port_data_w[m] == data_w,
                   qos_regs);
      qos_regs.qm[m] = qos[m];
    end
    dbg = new(regs);
    if (hk_dv_cfg::has_fw) begin
      regs.flog = flog;
      regs.fw   = fw;
    end
  endfunction

  // Initial contents of never-written bytes: the agent's function (1), or learned from the
  // first read (0, for tests that preload subordinate memories).
  function void set_init_from_agent(bit on);
    foreach (mem[s]) mem[s].init_from_agent = on;
  endfunction

  // Order of a write beat and an AR handshake in the same cycle at a subordinate.
  function void set_same_cycle(hk_mem_image::same_cycle_e order);
    foreach (mem[s]) mem[s].same_cycle = order;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------------------------
  // The lowest matching rule wins; no match is a decode error (returns 0).
  function bit decode(bit [63:0] addr, output int unsigned sub, output bit [3:0] region,
                      output int rule);
    bit [63:0] a;
    a = addr & addr_mask;
    sub = 0;
    region = '0;
    rule = -1;
    for (int unsigned k = 0; k < num_rules; k++) begin
      if ((a & rule_mask[k]) == rule_base[k]) begin
        sub = rule_sub[k];
        region = rule_region[k];
        rule = int'(k);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Routing
  // ---------------------------------------------------------------------------------------------
  // The model's record of a manager request: destination and the header the subordinate must
  // see.
  function hk_model_txn route(int unsigned mgr, hk_axi_txn t);
    hk_model_txn r;
    int unsigned sub;
    bit [3:0] region;
    int rule;
    bit hit;
    r = new();
    r.mgr = mgr;
    r.is_write = t.is_write;
    r.id = t.id & mgr_id_mask;
    r.mreq = t;
    hit = decode(t.addr, sub, region, rule);
    r.rule = rule;
    // A burst that crosses a 4 KB boundary takes the decode-error path at the manager port
    // (manager port page, "Manager protocol faults").
    r.to_err = !hit || hk_fw_table::crosses_4k(t.addr, t.len, t.size, t.burst) ||
        !firewall_allows(mgr, t, sub, region);
    r.sub = hit ? sub : 0;
    r.region = region;
    r.x_addr = t.addr & addr_mask;
    r.x_len = t.len;
    r.x_size = t.size;
    r.x_burst = t.burst;
    r.x_lock = t.lock;
    r.x_cache = t.cache;
    r.x_prot = t.prot;
    r.x_qos = t.qos;
    r.x_qos_ok = expected_qos(mgr, t, r.x_qos_h);
    r.x_region = region;
    r.x_user = t.user & user_mask;
    r.x_atop = t.is_write ? t.atop : 6'd0;
    exa.classify(r, t);
    return r;
  endfunction

  // Hook, firewall: the verdict is not known at the manager port. The firewall judges each
  // request at its firewall-input handshake with the table in force then (firewall and fault log
  // page, "Points in time"); hk_sb_fw gives the verdict to the request and the scoreboard turns
  // a denied request into a DECERR expectation. Here every decoded request passes.
  function bit firewall_allows(int unsigned mgr, hk_axi_txn t, int unsigned sub, bit [3:0] region);
    return 1'b1;
  endfunction

  // QoS regulator (hk_qos_model): the AxQOS values allowed at the subordinate for a request
  // whose handshake at manager port mgr is in the current cycle, and per assumed window phase
  // the values of that phase.
  function bit [15:0] expected_qos(int unsigned mgr, hk_axi_txn t, output bit [15:0] per_h[16]);
    if (mgr >= num_mgr || qos[mgr] == null) begin
      foreach (per_h[h]) per_h[h] = 16'(1) << t.qos;
      return 16'(1) << t.qos;
    end
    return qos[mgr].expected_qos(
        t.is_write ? hk_qos_reg_model::WR : hk_qos_reg_model::RD, t.qos, per_h
    );
  endfunction

  // The AxQOS seen at the subordinate for r: 1 when the regulator allows it; the regulator
  // model drops the window phases that do not explain it.
  function bit qos_observed(hk_model_txn r, bit [3:0] q);
    if (r.x_qos_ok == 0) return q == r.x_qos;
    if (!r.x_qos_ok[q]) return 1'b0;
    if (r.mgr < num_mgr && qos[r.mgr] != null) qos[r.mgr].qos_seen(r.x_qos_h, q);
    return 1'b1;
  endfunction

  // Hook, width converter: 1 when the data beats of manager mgr reach subordinate sub beat for
  // beat. No converter is built; ports of different widths are reported by the scoreboard.
  function bit same_beats(int unsigned mgr, int unsigned sub);
    return mgr_bytes[mgr] == sub_bytes[sub];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------------------------
  // Hook, exclusive monitor: the B response at the manager given the subordinate's
  // (hk_exatom_model: unchanged, or EXOKAY from the crossbar's monitor).
  function bit [1:0] expected_bresp(hk_model_txn r, bit [1:0] sub_resp);
    return exa.bresp(r, sub_resp);
  endfunction

  // Hook, exclusive monitor: the R response of one beat at the manager.
  function bit [1:0] expected_rresp(hk_model_txn r, int unsigned beat, bit [1:0] sub_resp);
    return exa.rresp(r, beat, sub_resp);
  endfunction

  // Hook, atomic engine: 1 when the model predicts the memory effect of this write. No atomic
  // engine is built; an atomic reaches the subordinate, whose handling the model does not
  // predict, so its bytes become unknown.
  function bit predicts_write(hk_axi_txn t);
    return t.atop == 6'd0;
  endfunction

  // Hook, atomic engine: 1 when a write also returns read data (AtomicLoad, AtomicSwap,
  // AtomicCompare: AWATOP[5] set); hk_exatom_model predicts that data.
  function bit write_has_rdata(hk_axi_txn t);
    return t.atop[5];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Fabric ID
  // ---------------------------------------------------------------------------------------------
  function bit fid_fits(bit [15:0] fid);
    return (32'(fid) >> fid_w) == 0;
  endfunction

  // Fabric ID = {manager index, write-table bit, rid}: the bit is 1 on AW (and on the R beats
  // of an atomic), 0 on AR.
  function int unsigned fid_mgr(bit [15:0] fid);
    return int'(32'(fid) >> (rid_w + 1));
  endfunction

  function bit fid_wr(bit [15:0] fid);
    return 1'((32'(fid) >> rid_w) & 32'd1);
  endfunction

  function int unsigned fid_rid(bit [15:0] fid);
    return int'(32'(fid) & 32'(rid_mask));
  endfunction

  function bit [15:0] make_fid(int unsigned mgr, bit is_write, int unsigned rid);
    return 16'((mgr << (rid_w + 1)) | (int'(is_write) << rid_w) | rid);
  endfunction

  function int unsigned key_mdi(int unsigned mgr, bit is_write, bit [15:0] v);
    return (mgr << 17) | (int'(is_write) << 16) | int'(v);
  endfunction

  // A request reached the subordinate with rid r.rid: check it against the outstanding ones of
  // its manager and direction, then count it. Returns "" or what is inconsistent. count_limit:
  // the request is one fabric transaction, counted against its manager's outstanding limit (0
  // for a subordinate-port piece that may be one of several of a fabric transaction).
  function string rid_issue(hk_model_txn r, bit count_limit = 1'b1);
    int unsigned ki;
    int unsigned kr;
    string msg;
    msg = "";
    // The remapper keys its entries by {manager ID, destination}: one rid per pair in flight.
    ki  = key_mdi(r.mgr, r.is_write, r.id) | ((r.sub + 1) << 20);
    kr  = key_mdi(r.mgr, r.is_write, 16'(r.rid));
    if (rid_of_id_cnt.exists(ki) && rid_of_id_cnt[ki] > 0 && rid_of_id[ki] != r.rid) begin
      msg = $sformatf(
          "manager ID 0x%0h uses rid %0d while it has rid %0d outstanding",
          r.id,
          r.rid,
          rid_of_id[ki]
      );
    end else if (id_of_rid_cnt.exists(
            kr
        ) && id_of_rid_cnt[kr] > 0 && id_of_rid[kr] != 32'(r.id)) begin
      msg = $sformatf(
          "rid %0d is given to manager ID 0x%0h while manager ID 0x%0h holds it",
          r.rid,
          r.id,
          id_of_rid[kr]
      );
    end
    if (msg != "") return msg;
    r.out_counted = count_limit;
    if (count_limit) out_now[r.mgr][r.is_write]++;
    if (out_now[r.mgr][r.is_write] > out_peak[r.mgr][r.is_write])
      out_peak[r.mgr][r.is_write] = out_now[r.mgr][r.is_write];
    if (count_limit && out_now[r.mgr][r.is_write] > (r.is_write ? max_out_wr : max_out_rd))
      msg = $sformatf(
          "%0d %s of manager %0d in flight at the subordinates, above its limit of %0d",
          out_now[r.mgr][r.is_write],
          r.is_write ? "writes" : "reads",
          r.mgr,
          r.is_write ? max_out_wr : max_out_rd
      );
    rid_of_id[ki] = r.rid;
    rid_of_id_cnt[ki] = rid_of_id_cnt.exists(ki) ? rid_of_id_cnt[ki] + 1 : 1;
    id_of_rid[kr] = 32'(r.id);
    id_of_rid_cnt[kr] = id_of_rid_cnt.exists(kr) ? id_of_rid_cnt[kr] + 1 : 1;
    r.rid_held = 1'b1;
    return msg;
  endfunction

  // Peak transactions in flight per manager against the limits, for the end-of-test report.
  function string out_report();
    string s;
    s = $sformatf(
        "in flight at the subordinates, peak per manager (limits %0d reads, %0d writes):",
        max_out_rd,
        max_out_wr
    );
    for (int unsigned m = 0; m < num_fmgr; m++)
    s = {s, $sformatf(" m%0d %0d/%0d", m, out_peak[m][0], out_peak[m][1])};
    return s;
  endfunction

  // The subordinate answered: the transaction no longer holds its rid. (The remapper frees the
  // entry later, at the manager-side slice; the window checked here lies inside its window.)
  function void rid_retire(hk_model_txn r);
    int unsigned ki;
    int unsigned kr;
    if (!r.rid_held) return;
    r.rid_held = 1'b0;
    ki = key_mdi(r.mgr, r.is_write, r.id) | ((r.sub + 1) << 20);
    kr = key_mdi(r.mgr, r.is_write, 16'(r.rid));
    if (r.out_counted && out_now[r.mgr][r.is_write] > 0) out_now[r.mgr][r.is_write]--;
    r.out_counted = 1'b0;
    if (rid_of_id_cnt.exists(ki) && rid_of_id_cnt[ki] > 0) rid_of_id_cnt[ki]--;
    if (id_of_rid_cnt.exists(kr) && id_of_rid_cnt[kr] > 0) id_of_rid_cnt[kr]--;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Per-ID ordering at each manager
  // ---------------------------------------------------------------------------------------------
  // Reuse class of a new request's ID: 0 not outstanding, 1 outstanding at the same destination,
  // 2 outstanding at another destination (the reorder buffer orders it, or the remapper stalls
  // it for reorder space).
  function int unsigned id_reuse(hk_model_txn r);
    int unsigned k;
    hk_model_txn last;
    k = key_mdi(r.mgr, r.is_write, r.id);
    if (!id_q.exists(k) || id_q[k].size() == 0) return 0;
    last = id_q[k][$];
    if (last.to_err == r.to_err && (r.to_err || last.sub == r.sub)) return 1;
    return 2;
  endfunction

  function void order_push(hk_model_txn r);
    id_q[key_mdi(r.mgr, r.is_write, r.id)].push_back(r);
  endfunction

  // The n-th oldest outstanding request of an ID at a manager, or null.
  function hk_model_txn order_peek(int unsigned mgr, bit is_write, bit [15:0] id, int unsigned n);
    int unsigned k;
    k = key_mdi(mgr, is_write, id & mgr_id_mask);
    if (!id_q.exists(k) || id_q[k].size() <= n) return null;
    return id_q[k][n];
  endfunction

  function void order_take(int unsigned mgr, bit is_write, bit [15:0] id, int unsigned n);
    int unsigned k;
    k = key_mdi(mgr, is_write, id & mgr_id_mask);
    if (!id_q.exists(k) || id_q[k].size() <= n) return;
    id_q[k].delete(n);
    if (id_q[k].size() == 0) id_q.delete(k);
  endfunction

  // Every request still outstanding at a manager, oldest of each ID first.
  function void outstanding(ref hk_model_txn q[$]);
    foreach (id_q[k]) foreach (id_q[k][i]) q.push_back(id_q[k][i]);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------------------------
  // A write as subordinate sub received it, posted in cycle p_cycle. Reads it settles are
  // appended to settled.
  function void sub_write(int unsigned sub, hk_axi_txn t, longint unsigned p_cycle,
                          ref hk_model_txn settled[$]);
    mem[sub].apply_write(t, p_cycle, !predicts_write(t), settled);
  endfunction

  // A read reached subordinate sub at its AR handshake in cycle t_ar: capture the expected data
  // on the lanes of the manager port that issued it.
  function void sub_read(int unsigned sub, hk_model_txn r, hk_axi_txn t, longint unsigned t_ar);
    int unsigned lanes;
    lanes = r.orphan ? sub_bytes[sub] : mgr_bytes[r.mgr];
    mem[sub].snapshot(r, t.addr & addr_mask, t.len, t.size, t.burst, lanes, t_ar);
  endfunction

  // The bytes a manager-side write may have written become unknown (reset under traffic).
  function void forget_write(int unsigned mgr, hk_axi_txn t);
    int unsigned sub;
    bit [3:0] region;
    int rule;
    if (!decode(t.addr, sub, region, rule)) return;
    mem[sub].mark_unknown_write(t, mgr_bytes[mgr]);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------------------------
  // The decode-error event of a request answered by the error responder.
  // The decode-error events of request r: one per request the manager node's error responder
  // accepts, so one per piece behind a downsizer (width conversion unit page, "Downsizer
  // rules"), with the address the converter gives it. On a synchronous port at the fabric width
  // the event is accepted derr_lat cycles after the manager-port handshake; behind a width or
  // clock converter at the earliest then and at the latest at the response (derr_settle).
  function string derr_event(hk_model_txn r);
    bit [63:0] a[$];
    string msg;
    string m2;
    longint unsigned lo;
    longint unsigned hi;
    msg = "";
    lo  = r.mreq.t_req + longint'(derr_lat);
    hi  = (mgr_direct(r.mgr)) ? lo : hk_reg_model::OPEN;
    derr_addrs(r.mgr, r.mreq, a);
    foreach (a[i]) begin
      m2 = regs.derr_event(r.mgr, r.is_write, a[i] & addr_mask, r.id, lo, hi, r.uid);
      if (m2 != "" && msg == "") msg = m2;
    end
    return msg;
  endfunction

  // Manager port m is synchronous and at the fabric width (no converter on its path).
  function bit mgr_direct(int unsigned m);
    return !hk_dv_cfg::mgr_port_async[m] && mgr_bytes[m] == data_w / 8;
  endfunction

  // Addresses of the requests that the manager node sees for manager request t of port m: the
  // width conversion unit page, "Upsizer rules" (a packed WRAP whose container fits the fabric
  // bus starts at the container's base) and "Downsizer rules" (the pieces of a wide burst).
  function void derr_addrs(int unsigned m, hk_axi_txn t, ref bit [63:0] a[$]);
    int unsigned fb;
    int unsigned pb;
    bit [63:0] cont;
    bit [63:0] base;
    a.delete();
    fb   = data_w / 8;
    pb   = mgr_bytes[m];
    cont = 64'(int'(t.len) + 1) << t.size;
    base = t.addr & ~(cont - 64'd1);
    if (pb < fb) begin
      // Upsizer: packed when Modifiable, not exclusive, not atomic, more than one beat, and INCR
      // or a WRAP whose container fits the wide bus or whose start is aligned to it.
      if (t.burst == 2'b10 && t.cache[1] && !t.lock && t.atop == 6'd0 && t.len > 0 &&
          cont <= 64'(fb))
        a.push_back(base);
      else a.push_back(t.addr);
      return;
    end
    if (pb == fb || (1 << t.size) <= fb) begin
      a.push_back(t.addr);
      return;
    end
    // Downsizer, wide burst.
    case (t.burst)
      2'b00: for (int unsigned b = 0; b <= int'(t.len); b++) a.push_back(t.addr);
      2'b01: begin
        bit [63:0] sp;
        bit [63:0] e;
        sp = 64'(256 * fb);
        e  = (t.addr & ~((64'd1 << t.size) - 64'd1)) + cont;
        a.push_back(t.addr);
        for (bit [63:0] x = (t.addr / sp + 1) * sp; x < e; x += sp) a.push_back(x);
      end
      default: begin
        int unsigned cl;
        cl = (int'(t.len) + 1) * ((1 << t.size) / fb);
        a.push_back(t.addr);
        if (!(cl == 2 || cl == 4 || cl == 8 || cl == 16) && t.addr != base) a.push_back(base);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Arbitration shares
  // ---------------------------------------------------------------------------------------------
  // Hook, two-level arbiter: a request of manager mgr was granted at subordinate sub in cycle
  // cycle with beats data beats. Today only the beats are counted; the TDMA slot table and the
  // send limit will predict the grant order here.
  function void arb_note(int unsigned sub, int unsigned mgr, bit is_write, int unsigned beats,
                         longint unsigned cycle);
    int unsigned k;
    // Key {sub, fabric manager (4 bits: up to 9 with the debug manager), direction}.
    k = (sub << 5) | (mgr << 1) | int'(is_write);
    arb_beats[k] = (arb_beats.exists(k) ? arb_beats[k] : 0) + longint'(beats);
  endfunction

  // Share of manager mgr in the data beats granted at subordinate sub (both directions).
  function real arb_share(int unsigned sub, int unsigned mgr);
    longint unsigned tot;
    longint unsigned own;
    tot = 0;
    own = 0;
    foreach (arb_beats[k]) begin
      if ((k >> 5) != sub) continue;
      tot += arb_beats[k];
      if (((k >> 1) & 15) == mgr) own += arb_beats[k];
    end
    return (tot == 0) ? 0.0 : real'(own) / real'(tot);
  endfunction

  function void arb_clear();
    arb_beats.delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reset under traffic
  // ---------------------------------------------------------------------------------------------
  // Drop every in-flight state; the memory image stays (the caller marks the bytes of
  // interrupted writes unknown first). Reads waiting for settlement are appended to dropped.
  function void reset_inflight(ref hk_model_txn dropped[$]);
    id_q.delete();
    rid_of_id.delete();
    rid_of_id_cnt.delete();
    id_of_rid.delete();
    id_of_rid_cnt.delete();
    foreach (out_now[m, d]) out_now[m][d] = 0;
    exa.reset();
    foreach (mem[s]) mem[s].clear_history(dropped);
    regs.reset();
  endfunction
endclass
