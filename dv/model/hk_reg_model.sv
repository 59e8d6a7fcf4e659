// Hickory-AXI reference model: the register block as the register map specifies it (Hickory-AXI
// registers: register map, fault log): reset values, the configuration registers, the
// decode-error records of the fault log FIFO with its fixed-priority loss rule (FLOG_STATUS,
// FLOG_LOST, the head record's INFO and address words, FLOG_POP, FLOG_CLEAR), IRQ_STATUS,
// IRQ_ENABLE and irq. Firewall denials and the fault log's other words are not modelled here.
//
// Fault-log latency: an event takes effect in the log LOG_LAT cycles after the error responder
// accepts it (the log's pipeline, firewall and fault log page, "Pipeline and timing"); the
// model moves each event window by LOG_LAT, which keeps coinciding events coinciding.
//
// Events. Each decode-error event (event index 2m for a read of manager m, 2m+1 for a write)
// is predicted from the manager-port request, with the address and ID the error responder sees
// (one event per piece where a downsizer splits the request), and carries a window of cycles
// in which the error responder accepts it: [lo, hi]. On a synchronous port at the fabric width
// the window is the single cycle of the architecture's fixed latency; behind a width or clock
// converter the converter's delay is not visible at the ports, so the window runs from that
// cycle to the response at the manager port (derr_settle), before which the acceptance must
// have happened. Events of one index keep their request order (one channel, converters keep
// request order).
//
// Accesses. The APB clock converter runs each access on aclk at an unknown cycle between the
// start of the APB transfer and its completion: an access is a window [a_lo, a_hi]. It sees
// every event whose window ends before a_lo and none that starts after a_hi; an event window
// that overlaps the access window cannot be ordered with the access and is reported (the tests
// do not access the registers while a decode error is in flight). irq sampled in cycle c sees
// the events before c.
//
// Groups. Events applied together are ordered by window. Where the windows of events of
// different indices overlap and any of them is not exact, neither their order in the log nor
// which of them coincide (and are dropped) is visible at the ports: the model opens an
// ambiguous group. It knows the number n of events and the free log entries f, so that between
// 1 and min(f, n) entries are logged (the first event always is, when the log has room) and the
// rest are dropped; the observations close it: DERR_LOG_STATUS gives the number logged (the
// drop count must then be the remainder), IRQ_STATUS and irq show whether any was dropped, and
// each head entry read (DERR_LOG_INFO, DERR_LOG_ADDR_LO/HI) is identified with an event of the
// group: the first not yet identified event of its index with that ID (or address), whose
// window ends after the start of the previously identified entry's window; the events of that
// index before it were dropped. An entry that matches no event keeps the expectation of the
// group's first open event, so the comparison fails. Events applied before the number logged
// is known join the open group. A pop of an entry that may not exist, a log head read that may
// find the log empty, and new events after a drop-count clear while the group's count is open
// are reported as beyond the model.
//
// Choices where the register map is silent: W1C bits are cleared only when byte lane 0 is
// strobed; with an empty log the head-entry
// fields of DERR_LOG_INFO other than bit 0 and both address registers are not specified (their
// care mask is 0), except DERR_LOG_ADDR_HI, which is 0 when ADDR_W <= 32.
class hk_reg_model;
  localparam bit [15:0] OFS_ID = 16'h000;
  localparam bit [15:0] OFS_VERSION = 16'h004;
  localparam bit [15:0] OFS_CFG0 = 16'h008;
  localparam bit [15:0] OFS_CFG1 = 16'h00C;
  localparam bit [15:0] OFS_CFG2 = 16'h010;
  localparam bit [15:0] OFS_CFG3 = 16'h014;
  localparam bit [15:0] OFS_IRQ_STATUS = 16'h020;
  localparam bit [15:0] OFS_IRQ_ENABLE = 16'h024;
  localparam bit [15:0] OFS_IRQ_PENDING = 16'h028;
  // Fault log words (register map, "Fault log and firewall global registers").
  localparam bit [15:0] OFS_FLOG_STATUS = 16'h0C00;
  localparam bit [15:0] OFS_FLOG_LOST = 16'h0C04;
  localparam bit [15:0] OFS_FLOG_CLEAR = 16'h0C08;
  localparam bit [15:0] OFS_FLOG_POP = 16'h0C0C;
  localparam bit [15:0] OFS_FLOG_HEAD_INFO = 16'h0C10;
  localparam bit [15:0] OFS_FLOG_HEAD_ADDR_LO = 16'h0C14;
  localparam bit [15:0] OFS_FLOG_HEAD_ADDR_HI = 16'h0C18;
  // The names the decode-error tests use, on the fault log's words.
  localparam bit [15:0] OFS_DERR_LOG_STATUS = OFS_FLOG_STATUS;
  localparam bit [15:0] OFS_DERR_LOG_INFO = OFS_FLOG_HEAD_INFO;
  localparam bit [15:0] OFS_DERR_LOG_ADDR_LO = OFS_FLOG_HEAD_ADDR_LO;
  localparam bit [15:0] OFS_DERR_LOG_ADDR_HI = OFS_FLOG_HEAD_ADDR_HI;
  localparam bit [15:0] OFS_DERR_LOG_POP = OFS_FLOG_POP;
  localparam int unsigned LOG_LAT = 3;
  localparam int unsigned ST_FULL_BIT = 8;
  localparam int unsigned ST_OVF_BIT = 16;
  localparam int unsigned ST_FIRST_BIT = 17;

  localparam bit [31:0] ID_VALUE = 32'h484B_4158;  // "HKAX"
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;  // major 0, minor 1, patch 0
  localparam int unsigned IRQ_DERR_BIT = 0;
  localparam int unsigned IRQ_DERR_DROP_BIT = 1;
  localparam int unsigned DROP_MAX = 32'hFFFF_FFFF;
  localparam longint unsigned OPEN = 64'hFFFF_FFFF_FFFF_FFFF;  // window end not known yet

  typedef struct {
    longint unsigned lo;    // earliest acceptance cycle
    longint unsigned hi;    // latest acceptance cycle (OPEN until the response)
    int unsigned     idx;   // 2m (read) or 2m+1 (write)
    bit [63:0]       addr;
    bit [15:0]       id;
    int unsigned     key;   // transaction, for derr_settle
    longint unsigned seq;   // arrival order
  } derr_ev_t;

  typedef struct {
    bit known;  // 0: an entry of the ambiguous group, event not identified yet
    derr_ev_t ev;
  } entry_t;

  // Configuration values shown in CFG0..CFG3; num_fmgr (fabric managers: the manager ports and
  // the debug manager) also sizes the arbiter blocks' slot values and send limits.
  int unsigned num_mgr;
  int unsigned num_fmgr;
  int unsigned dbg_idx;
  int unsigned num_sub;
  int unsigned data_w;
  int unsigned addr_w;
  int unsigned mgr_id_w;
  int unsigned rid_w;
  int unsigned fid_w;
  int unsigned max_out_rd;
  int unsigned max_out_wr;
  int unsigned w_order_depth;
  int unsigned user_w;
  int unsigned log_depth;

  // State.
  derr_ev_t pend[$];  // events not applied yet, arrival order
  entry_t log_q[$];  // the decode-error log, head first
  bit [15:0] irq_status;
  bit [15:0] irq_enable;
  // IRQ_ENABLE bits that exist (Hickory-AXI registers, "Interrupts"): 0, 1, 3 to 8; the others
  // are reserved and read 0.
  localparam bit [15:0] IRQ_ENABLE_MASK = 16'h01FB;
  // The debug manager's events (bits DBG_DONE and DBG_ERR), given by hk_dbg_model as pulses.
  localparam int unsigned IRQ_DBG_DONE_BIT = 7;
  localparam int unsigned IRQ_DBG_ERR_BIT = 8;
  int unsigned arb_slots;  // slots of each arbiter frame table (ARB_SLOTS)
  // The arbiter register blocks (registers chapter, "Arbiter registers"), built on first use.
  hk_arb_reg_model arb_q;
  // The QoS regulator register blocks (registers chapter, "QoS regulator registers"), set by
  // hk_ref_model.
  hk_qos_reg_model qos_q;
  // IRQ_STATUS bit HK_IRQ_QOS latches the regulators' armed elevation starts (hk_qos_model:
  // a start raises it only while its QOS_STATUS start bit is clear): the access window of its
  // last W1C clear (0, 0: none since reset).
  localparam int unsigned IRQ_QOS_BIT = 4;
  longint unsigned qirq_clr_lo;
  longint unsigned qirq_clr_hi;
  // Set by an access or irq() whose PSLVERR or irq the model cannot predict (a swap under
  // traffic, see hk_arb_reg_model).
  bit slverr_unknown;
  bit irq_unknown;
  int unsigned drop_cnt;
  bit first_valid;  // FLOG_STATUS.FIRST_VALID: an event since reset or FLOG_CLEAR.FIRST
  longint unsigned horizon;  // accesses have been evaluated up to this cycle
  longint unsigned seq_cnt;

  // Ambiguous group.
  derr_ev_t amb_ev[$];  // events of the group not identified as logged, arrival order
  bit amb_n_open;  // the number of entries it logged is not known yet
  int unsigned amb_n;  // events in the group
  int unsigned amb_lmin;  // entries logged: at least (already in log_q)
  int unsigned amb_lmax;  // at most
  int unsigned amb_free;  // free log entries when the group opened
  int unsigned amb_drop_base;  // drop count before the group
  bit amb_u_drop_bit;  // IRQ_STATUS[1] depends on the number logged
  bit amb_u_drop_cnt;  // the drop count depends on it
  bit amb_have_last;
  longint unsigned amb_last_lo;  // window start of the last identified entry

  // Statistics.
  longint unsigned n_logged;
  longint unsigned n_dropped;
  longint unsigned n_groups;  // ambiguous groups opened

  // Fault log and firewalls (set when the design has them): their interrupt pulses set
  // IRQ_STATUS bits FAULT, FAULT_OVF and FW, and the decode-error log offsets are unmapped
  // (Hickory-AXI registers, "Fault log"). Each pulse is known to the cycle range [vis_lo, vis_hi]
  // from which a read sees its bit set; an access whose window overlaps that range does not
  // check the bit, and a W1C clear in such a window leaves the bit open (irq_x) until a read
  // shows it.
  hk_flog_model flog;
  hk_fw_model fw;
  localparam int unsigned IRQ_FW_BIT = 3;
  typedef struct {
    int unsigned b;
    longint unsigned vis_lo;
    longint unsigned vis_hi;
  } pulse_t;
  pulse_t ipend[$];
  bit [15:0] irq_x;
  bit [15:0] irq_win;  // bits whose pulse falls into the current access window

  function new();
    reset();
  endfunction

  // Takes the interrupt pulses of the fault log and the firewalls up to cycle upto.
  function void irq_collect(longint unsigned upto);
    pulse_t p;
    if (flog != null) begin
      flog.advance(upto);
      while (flog.irq_fault_q.size() > 0) begin
        p.b = IRQ_DERR_BIT;
        p.vis_lo = flog.irq_fault_q[0] + 1;
        p.vis_hi = p.vis_lo;
        ipend.push_back(p);
        void'(flog.irq_fault_q.pop_front());
      end
      while (flog.irq_ovf_q.size() > 0) begin
        p.b = IRQ_DERR_DROP_BIT;
        p.vis_lo = flog.irq_ovf_q[0] + 1;
        p.vis_hi = p.vis_lo;
        ipend.push_back(p);
        void'(flog.irq_ovf_q.pop_front());
      end
    end
    if (fw != null) begin
      // The configuration event pulses in the cycle after the commit point (FW_STATUS is
      // updated then); IRQ_STATUS shows it from the cycle after the pulse. Two cycles of margin.
      while (fw.cfg_evt_q.size() > 0) begin
        p.b = IRQ_FW_BIT;
        p.vis_lo = fw.cfg_evt_q[0] + 2;
        p.vis_hi = fw.cfg_evt_q[0] + 4;
        ipend.push_back(p);
        void'(fw.cfg_evt_q.pop_front());
      end
    end
  endfunction

  // An interrupt event of another unit (the debug manager): IRQ_STATUS bit b is set from some
  // cycle in vis_lo..vis_hi on.
  function void ext_pulse(int unsigned b, longint unsigned vis_lo, longint unsigned vis_hi);
    pulse_t p;
    p.b = b;
    p.vis_lo = vis_lo;
    p.vis_hi = vis_hi;
    ipend.push_back(p);
  endfunction

  // Pulses seen by an access in cycles a_lo..a_hi: those visible before a_lo are set; those
  // that may become visible inside the window are not checked by the access (irq_win).
  function void irq_advance(longint unsigned a_lo, longint unsigned a_hi);
    pulse_t keep[$];
    irq_win = '0;
    if (flog == null && fw == null && ipend.size() == 0) return;
    irq_collect(a_hi + 1);
    foreach (ipend[i]) begin
      if (ipend[i].vis_hi <= a_lo) begin
        irq_status[ipend[i].b] = 1'b1;
        irq_x[ipend[i].b] = 1'b0;
      end else if (ipend[i].vis_lo <= a_hi) begin
        irq_win[ipend[i].b] = 1'b1;
        keep.push_back(ipend[i]);
      end else keep.push_back(ipend[i]);
    end
    ipend = keep;
  endfunction

  // After an access in cycles ..a_hi: the pulses visible by a_hi are set; a pulse that may
  // have come before or after a W1C clear of its bit in the window leaves the bit open.
  function void irq_settle(longint unsigned a_hi, bit [15:0] cleared);
    pulse_t keep[$];
    foreach (ipend[i]) begin
      if (cleared[ipend[i].b] && ipend[i].vis_lo <= a_hi) begin
        irq_x[ipend[i].b] = 1'b1;
      end else if (ipend[i].vis_hi <= a_hi) begin
        irq_status[ipend[i].b] = 1'b1;
        irq_x[ipend[i].b] = 1'b0;
      end else keep.push_back(ipend[i]);
    end
    ipend = keep;
  endfunction

  function void reset();
    pend.delete();
    log_q.delete();
    amb_ev.delete();
    amb_n_open = 1'b0;
    amb_u_drop_bit = 1'b0;
    amb_u_drop_cnt = 1'b0;
    amb_have_last = 1'b0;
    irq_status = '0;
    irq_enable = '0;
    drop_cnt = 0;
    first_valid = 1'b0;
    horizon = 0;
    ipend.delete();
    irq_x   = '0;
    irq_win = '0;
    if (arb_q != null) arb_q.reset();
    if (qos_q != null) qos_q.reset();
    qirq_clr_lo = 0;
    qirq_clr_hi = 0;
  endfunction

  static function string ev_str(derr_ev_t e);
    return $sformatf(
        "manager %0d %s address 0x%0h ID 0x%0h (cycles %0d..%s)",
        e.idx / 2,
        e.idx[0] ? "write" : "read",
        e.addr,
        e.id,
        e.lo,
        (e.hi == OPEN) ? "response" : $sformatf(
            "%0d", e.hi
        )
    );
  endfunction

  // A decode-error event of manager mgr accepted in cycles lo..hi (hi = OPEN: until
  // derr_settle(key)). Returns "" or a message when it arrives after an access that should have
  // seen it.
  function string derr_event(int unsigned mgr, bit is_write, bit [63:0] addr, bit [15:0] id,
                             longint unsigned lo, longint unsigned hi, int unsigned key);
    derr_ev_t e;
    e.lo   = lo + longint'(LOG_LAT);
    e.hi   = (hi == OPEN) ? OPEN : hi + longint'(LOG_LAT);
    e.idx  = 2 * mgr + (is_write ? 1 : 0);
    e.addr = addr;
    e.id   = id;
    e.key  = key;
    e.seq  = seq_cnt++;
    pend.push_back(e);
    if (e.lo < horizon) begin
      return $sformatf(
          {
            "decode-error event (%s) reached the register model after a register access or",
            " irq sample of cycle %0d: the register expectation is stale"
          },
          ev_str(
              e
          ),
          horizon - 1
      );
    end
    return "";
  endfunction

  // The response of transaction key reached its manager port in cycle c: its events were
  // accepted before (the error responder's response leaves its register the cycle after the
  // acceptance at the earliest).
  function void derr_settle(int unsigned key, longint unsigned c);
    foreach (pend[i]) begin
      if (pend[i].key == key && pend[i].hi == OPEN)
        pend[i].hi = (c + longint'(LOG_LAT) > pend[i].lo + 1) ? c - 1 + longint'(LOG_LAT) :
            pend[i].lo;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Applying events
  // ---------------------------------------------------------------------------------------------
  function void log_one(derr_ev_t e);
    entry_t x;
    if (log_q.size() < log_depth) begin
      x.known = 1'b1;
      x.ev = e;
      log_q.push_back(x);
      irq_status[IRQ_DERR_BIT] = 1'b1;
      n_logged++;
    end else begin
      drop_one();
    end
  endfunction

  function void drop_one();
    if (drop_cnt < DROP_MAX) drop_cnt++;
    irq_status[IRQ_DERR_DROP_BIT] = 1'b1;
    n_dropped++;
  endfunction

  // Events known to the cycle (all windows single cycles): per cycle the lowest index is
  // logged, the others dropped.
  function void apply_exact(derr_ev_t g[$]);
    g.sort() with (item.lo * 64 + longint'(item.idx));
    foreach (g[i]) begin
      if (i > 0 && g[i].lo == g[i-1].lo) drop_one();
      else log_one(g[i]);
    end
  endfunction

  // The number of entries the ambiguous group logged is l: complete the log and the counts.
  function void amb_resolve(int unsigned l);
    entry_t x;
    int unsigned d;
    x.known = 1'b0;
    x.ev = amb_ev.size() > 0 ? amb_ev[0] : x.ev;
    for (int unsigned k = amb_lmin; k < l; k++) log_q.push_back(x);
    d = amb_n - l;
    if (amb_u_drop_cnt) begin
      drop_cnt = (64'(amb_drop_base) + 64'(d) > 64'(DROP_MAX)) ? DROP_MAX : amb_drop_base + d;
    end
    if (amb_u_drop_bit) irq_status[IRQ_DERR_DROP_BIT] = (d > 0);
    n_logged += 64'(l - amb_lmin);
    n_dropped += 64'(d);
    amb_lmin = l;
    amb_lmax = l;
    amb_n_open = 1'b0;
    amb_u_drop_bit = 1'b0;
    amb_u_drop_cnt = 1'b0;
  endfunction

  // Narrow the number logged to lmin..lmax.
  function void amb_narrow(int unsigned lmin, int unsigned lmax);
    if (lmin > amb_lmin) begin
      entry_t x;
      x.known = 1'b0;
      x.ev = amb_ev.size() > 0 ? amb_ev[0] : x.ev;
      for (int unsigned k = amb_lmin; k < lmin && k < amb_lmax; k++) log_q.push_back(x);
      amb_lmin = (lmin < amb_lmax) ? lmin : amb_lmax;
    end
    if (lmax < amb_lmax) amb_lmax = (lmax > amb_lmin) ? lmax : amb_lmin;
    if (amb_lmax < amb_n && amb_u_drop_bit) begin
      irq_status[IRQ_DERR_DROP_BIT] = 1'b1;
      amb_u_drop_bit = 1'b0;
    end
    if (amb_lmin == amb_lmax) amb_resolve(amb_lmin);
  endfunction

  function string apply_ambiguous(derr_ev_t g[$]);
    int unsigned f;
    entry_t x;
    if (amb_n_open) return amb_merge(g);
    n_groups++;
    g.sort() with (item.seq);
    amb_ev = g;
    amb_have_last = 1'b0;
    amb_n = g.size();
    f = log_depth - log_q.size();
    amb_free = f;
    amb_lmin = (f > 0) ? 1 : 0;
    amb_lmax = (f < amb_n) ? f : amb_n;
    amb_drop_base = drop_cnt;
    x.known = 1'b0;
    x.ev = g[0];
    if (amb_lmin > 0) begin
      log_q.push_back(x);
      irq_status[IRQ_DERR_BIT] = 1'b1;
      n_logged++;
    end
    amb_n_open = 1'b1;
    amb_u_drop_cnt = 1'b1;
    amb_u_drop_bit = 1'b0;
    if (amb_lmax < amb_n) irq_status[IRQ_DERR_DROP_BIT] = 1'b1;
    else if (!irq_status[IRQ_DERR_DROP_BIT]) amb_u_drop_bit = 1'b1;
    if (amb_lmin == amb_lmax) amb_resolve(amb_lmin);
    return "";
  endfunction

  // Events applied while the number logged by the open group is not known yet join the group
  // (their windows start after its events', so the identification order still holds): at most
  // amb_free entries in all, at most as many more as the events added.
  function string amb_merge(derr_ev_t g[$]);
    if (!amb_u_drop_cnt) begin
      return $sformatf(
          {
            "decode-error events (%0d, the first %s) after a drop-count clear while an earlier",
            " group's count is open: beyond the register model"
          },
          g.size(),
          ev_str(
              g[0]
          )
      );
    end
    g.sort() with (item.seq);
    foreach (g[i]) amb_ev.push_back(g[i]);
    amb_n += g.size();
    amb_lmax += g.size();
    if (amb_lmax > amb_free) amb_lmax = amb_free;
    if (amb_lmax < amb_n) begin
      irq_status[IRQ_DERR_DROP_BIT] = 1'b1;
      amb_u_drop_bit = 1'b0;
    end else if (!irq_status[IRQ_DERR_DROP_BIT]) amb_u_drop_bit = 1'b1;
    if (amb_lmin == amb_lmax) amb_resolve(amb_lmin);
    return "";
  endfunction

  function string apply_group(derr_ev_t g[$]);
    bit exact;
    bit one_idx;
    exact   = 1'b1;
    one_idx = 1'b1;
    foreach (g[i]) begin
      if (g[i].lo != g[i].hi) exact = 1'b0;
      if (g[i].idx != g[0].idx) one_idx = 1'b0;
    end
    if (amb_n_open) return amb_merge(g);
    if (exact) begin
      apply_exact(g);
      return "";
    end
    if (one_idx) begin
      // One channel: one acceptance per cycle, in request order.
      g.sort() with (item.seq);
      foreach (g[i]) log_one(g[i]);
      return "";
    end
    return apply_ambiguous(g);
  endfunction

  // Apply every event accepted before an access in cycles a_lo..a_hi. Returns "" or why the
  // model cannot tell what the access sees.
  function string advance(longint unsigned a_lo, longint unsigned a_hi);
    derr_ev_t rdy[$];
    derr_ev_t keep[$];
    derr_ev_t g[$];
    string msg;
    string m2;
    longint unsigned mx;
    int unsigned i;
    msg = "";
    foreach (pend[k]) begin
      if (pend[k].hi < a_lo) rdy.push_back(pend[k]);
      else begin
        if (pend[k].lo <= a_hi && msg == "")
          msg = $sformatf(
              "register access in cycles %0d..%0d while a decode-error event may be accepted (%s)",
              a_lo,
              a_hi,
              ev_str(
                  pend[k]
              )
          );
        keep.push_back(pend[k]);
      end
    end
    pend = keep;
    rdy.sort() with (item.lo);
    i = 0;
    while (i < rdy.size()) begin
      g.delete();
      g.push_back(rdy[i]);
      mx = rdy[i].hi;
      i++;
      while (i < rdy.size() && rdy[i].lo <= mx) begin
        g.push_back(rdy[i]);
        if (rdy[i].hi > mx) mx = rdy[i].hi;
        i++;
      end
      first_valid = 1'b1;
      m2 = apply_group(g);
      if (m2 != "" && msg == "") msg = m2;
    end
    if (a_hi + 1 > horizon) horizon = a_hi + 1;
    return msg;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Identifying an entry of the ambiguous group from what a read shows
  // ---------------------------------------------------------------------------------------------
  // what: 0 DERR_LOG_INFO (index and ID), 1 DERR_LOG_ADDR_LO, 2 DERR_LOG_ADDR_HI.
  function void identify_head(int unsigned what, bit [31:0] obs);
    int found;
    found = -1;
    foreach (amb_ev[i]) begin
      bit match;
      case (what)
        0:
        match = obs[0] && amb_ev[i].idx == 32'({obs[11:8], obs[1]}) && amb_ev[i].id == obs[31:16];
        1: match = amb_ev[i].addr[31:0] == obs;
        default: match = addr_hi(amb_ev[i].addr) == obs;
      endcase
      if (match && amb_have_last && amb_ev[i].hi <= amb_last_lo) match = 1'b0;
      if (match) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      // No event fits: the expectation stays the group's first open event.
      if (amb_ev.size() > 0) log_q[0].ev = amb_ev[0];
      log_q[0].known = 1'b1;
      return;
    end
    log_q[0].ev = amb_ev[found];
    log_q[0].known = 1'b1;
    amb_have_last = 1'b1;
    amb_last_lo = amb_ev[found].lo;
    // The events of that index before it were dropped.
    for (int i = found; i >= 0; i--) begin
      if (amb_ev[i].idx == log_q[0].ev.idx) amb_ev.delete(i);
    end
  endfunction

  function bit [31:0] addr_hi(bit [63:0] a);
    if (addr_w <= 32) return '0;
    return a[63:32] & ((32'd1 << (addr_w - 32)) - 1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Accesses
  // ---------------------------------------------------------------------------------------------
  function hk_arb_reg_model arb();
    if (arb_q == null) arb_q = new(num_fmgr, num_sub, arb_slots);
    return arb_q;
  endfunction

  // IRQ_STATUS bit HK_IRQ_QOS seen by an access in [a_lo, a_hi]: 1 when some regulator surely
  // started an elevation since the bit's last clear; known = 0 when that depends on timing.
  function bit qos_irq(longint unsigned a_lo, longint unsigned a_hi, output bit known);
    bit unk;
    unk   = 1'b0;
    known = 1'b1;
    if (qos_q == null) return 1'b0;
    for (int unsigned m = 0; m < num_mgr; m++) begin
      if (qos_q.qm[m] == null) continue;
      for (int unsigned d = 0; d < 2; d++) begin
        bit k;
        bit v;
        v = qos_q.qm[m].irq_bit(d, qos_q.clr_lo_q[m][d], qos_q.clr_hi_q[m][d], qirq_clr_lo,
                                qirq_clr_hi, a_lo, a_hi, k);
        if (k && v) return 1'b1;
        if (!k) unk = 1'b1;
      end
    end
    known = !unk;
    return 1'b0;
  endfunction

  // irq in cycle c, observed as obs (used only where the model's group leaves it open).
  function bit irq(longint unsigned c, bit obs, output string msg);
    msg = advance(c, c);
    irq_advance(c, c);
    if (amb_u_drop_bit && irq_enable[IRQ_DERR_DROP_BIT] &&
        !(irq_status[IRQ_DERR_BIT] && irq_enable[IRQ_DERR_BIT])) begin
      if (obs) amb_narrow(amb_lmin, amb_n - 1);
      else amb_narrow(amb_n, amb_n);
    end
    // The arbiter blocks' interrupts join irq directly (not through IRQ_STATUS).
    begin
      bit known;
      bit a;
      bit qk;
      bit q;
      bit open_bits;
      a = arb().summary(known);
      open_bits = ((irq_x | irq_win) & irq_enable) != '0 &&
          (irq_status & ~irq_x & irq_enable) == '0;
      irq_unknown = !known || (open_bits && !a);
      q = 1'b0;
      if (irq_enable[IRQ_QOS_BIT]) begin
        q = qos_irq(c, c, qk);
        if (!qk && !(|(irq_status & ~irq_x & irq_enable) || a)) irq_unknown = 1'b1;
      end
      return |(irq_status & ~irq_x & irq_enable) || a || q;
    end
  endfunction

  // Expected result of an APB read of addr in cycles a_lo..a_hi, whose data was obs: data, the
  // mask of specified bits, and pslverr. msg: "" or why the model cannot tell.
  function void read(bit [15:0] addr, longint unsigned a_lo, longint unsigned a_hi, bit [31:0] obs,
                     output bit [31:0] data, output bit [31:0] care, output bit slverr,
                     output string msg);
    bit [15:0] a;
    msg = advance(a_lo, a_hi);
    irq_advance(a_lo, a_hi);
    a = {addr[15:2], 2'b00};
    data = '0;
    care = '1;
    slverr = 1'b0;
    slverr_unknown = 1'b0;
    if (flog != null && (a == OFS_IRQ_STATUS || a == OFS_IRQ_PENDING)) begin
      // Bits open or changing in the window are not checked; an open bit is learnt.
      bit [15:0] unk;
      unk = irq_x | irq_win;
      care[15:0] = ~unk;
      data = {16'd0, ((a == OFS_IRQ_STATUS) ? irq_status : (irq_status & irq_enable)) & ~unk};
      // HK_IRQ_QOS comes from the regulators' elevation starts, not from a pulse of ipend.
      begin
        bit qk;
        bit qv;
        qv = qos_irq(a_lo, a_hi, qk);
        data[IRQ_QOS_BIT] = qv && (a == OFS_IRQ_STATUS || irq_enable[IRQ_QOS_BIT]);
        care[IRQ_QOS_BIT] = qk || (a == OFS_IRQ_PENDING && !irq_enable[IRQ_QOS_BIT]);
      end
      for (int unsigned b = 0; b < 16; b++) begin
        if (!irq_x[b]) continue;
        if (a == OFS_IRQ_STATUS) begin
          irq_status[b] = obs[b];
          irq_x[b] = 1'b0;
        end else if (irq_enable[b]) begin
          irq_status[b] = obs[b];
          irq_x[b] = 1'b0;
        end
      end
      irq_settle(a_hi, '0);
      return;
    end
    if (flog != null && a >= OFS_DERR_LOG_STATUS && a <= OFS_DERR_LOG_POP) begin
      slverr = 1'b1;  // the decode-error log is replaced by the fault log
      irq_settle(a_hi, '0);
      return;
    end
    irq_settle(a_hi, '0);
    if (hk_arb_reg_model::in_blocks(a)) begin
      arb().read(a, a_lo, data, care, slverr);
      return;
    end
    if (qos_q != null && hk_qos_reg_model::in_range(a)) begin
      qos_q.read(a, a_lo, a_hi, data, care, slverr);
      return;
    end
    // Observations that close the ambiguous group.
    if (amb_n_open) begin
      case (a)
        OFS_DERR_LOG_STATUS: begin
          int unsigned l;
          l = amb_lmin;
          if (int'(obs[7:0]) >= log_q.size()) l = amb_lmin + (int'(obs[7:0]) - log_q.size());
          if (l > amb_lmax) l = amb_lmax;
          amb_resolve(l);
        end
        OFS_IRQ_STATUS: begin
          if (amb_u_drop_bit) begin
            if (obs[IRQ_DERR_DROP_BIT]) amb_narrow(amb_lmin, amb_n - 1);
            else amb_narrow(amb_n, amb_n);
          end
        end
        OFS_DERR_LOG_INFO, OFS_DERR_LOG_ADDR_LO, OFS_DERR_LOG_ADDR_HI: begin
          if (log_q.size() == 0 && msg == "")
            msg = {
              "head of the decode-error log read while the model does not know whether it ",
              "holds an entry"
            };
        end
        default: ;
      endcase
    end
    if (log_q.size() > 0 && !log_q[0].known) begin
      case (a)
        OFS_DERR_LOG_INFO: identify_head(0, obs);
        OFS_DERR_LOG_ADDR_LO: identify_head(1, obs);
        OFS_DERR_LOG_ADDR_HI: if (addr_w > 32) identify_head(2, obs);
        default: ;
      endcase
    end
    case (a)
      OFS_ID: data = ID_VALUE;
      OFS_VERSION: data = VERSION_VALUE;
      OFS_CFG0: data = {data_w[15:0], num_sub[7:0], num_mgr[7:0]};
      OFS_CFG1: data = {fid_w[7:0], 8'((1 << rid_w) & 'hFF), mgr_id_w[7:0], addr_w[7:0]};
      OFS_CFG2: data = {user_w[7:0], w_order_depth[7:0], max_out_wr[7:0], max_out_rd[7:0]};
      OFS_CFG3: data = {16'd0, dbg_idx[7:0], num_fmgr[7:0]};
      OFS_IRQ_STATUS: begin
        bit qk;
        data = {16'd0, irq_status};
        data[IRQ_QOS_BIT] = qos_irq(a_lo, a_hi, qk);
        care[IRQ_QOS_BIT] = qk;
      end
      OFS_IRQ_ENABLE: data = {16'd0, irq_enable};
      OFS_IRQ_PENDING: begin
        bit qk;
        data = {16'd0, irq_status & irq_enable};
        data[IRQ_QOS_BIT] = qos_irq(a_lo, a_hi, qk) && irq_enable[IRQ_QOS_BIT];
        care[IRQ_QOS_BIT] = qk || !irq_enable[IRQ_QOS_BIT];
        if (amb_n_open && amb_u_drop_bit) care[IRQ_DERR_DROP_BIT] = 1'b0;
      end
      OFS_FLOG_STATUS: begin
        data[7:0] = 8'(log_q.size());
        data[ST_FULL_BIT] = (log_q.size() == log_depth);
        data[ST_OVF_BIT] = (drop_cnt != 0);
        data[ST_FIRST_BIT] = first_valid;
      end
      OFS_FLOG_LOST: begin
        data = drop_cnt;
        if (amb_n_open && amb_u_drop_cnt) care = '0;
      end
      OFS_FLOG_CLEAR: data = '0;
      OFS_DERR_LOG_INFO: begin
        if (log_q.size() > 0) begin
          // Decode error: CAUSE 0, REGION 0, subordinate 0.
          data = {
            log_q[0].ev.id, 4'd0, 4'(log_q[0].ev.idx / 2), 4'd0, 2'd0, log_q[0].ev.idx[0], 1'b1
          };
          if (!log_q[0].known) care = 32'h0000_0001;
        end else begin
          care = 32'h0000_0001;
        end
      end
      OFS_DERR_LOG_ADDR_LO: begin
        if (log_q.size() > 0) begin
          data = log_q[0].ev.addr[31:0];
          if (!log_q[0].known) care = '0;
        end else care = '0;
      end
      OFS_DERR_LOG_ADDR_HI: begin
        if (addr_w <= 32) data = '0;
        else if (log_q.size() > 0) begin
          data = addr_hi(log_q[0].ev.addr);
          if (!log_q[0].known) care = '0;
        end else care = '0;
      end
      OFS_DERR_LOG_POP: data = '0;
      default: slverr = 1'b1;
    endcase
  endfunction

  // An APB write in cycles a_lo..a_hi. slverr: the expected pslverr; msg as for read().
  // prot and secure_cfg: the access's PPROT and FW_GLOBAL.SECURE_CFG as in force in its access
  // cycle (firewall page, "Lock and PPROT rule": once SECURE_CFG is set, a write of IRQ_STATUS
  // or IRQ_ENABLE that is not secure privileged, PPROT[1:0] = 2'b01, is refused with PSLVERR
  // and has no effect).
  function void write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, longint unsigned a_lo,
                      longint unsigned a_hi, output bit slverr, output string msg,
                      input bit [2:0] prot = 3'b001, input bit secure_cfg = 1'b0);
    bit [15:0] a;
    msg = advance(a_lo, a_hi);
    irq_advance(a_lo, a_hi);
    a = {addr[15:2], 2'b00};
    slverr = 1'b0;
    slverr_unknown = 1'b0;
    if (flog != null && a >= OFS_DERR_LOG_STATUS && a <= OFS_DERR_LOG_POP) begin
      slverr = 1'b1;  // the decode-error log is replaced by the fault log
      irq_settle(a_hi, '0);
      return;
    end
    if (flog != null && secure_cfg && prot[1:0] != 2'b01 &&
        (a == OFS_IRQ_STATUS || a == OFS_IRQ_ENABLE)) begin
      slverr = 1'b1;
      irq_settle(a_hi, '0);
      return;
    end
    if (flog != null && a == OFS_IRQ_STATUS) begin
      bit [15:0] clr;
      clr = {strb[1] ? data[15:8] : 8'h00, strb[0] ? data[7:0] : 8'h00};
      irq_status = irq_status & ~clr;
      irq_x = irq_x & ~clr;
      if (clr[IRQ_QOS_BIT]) begin
        qirq_clr_lo = a_lo;
        qirq_clr_hi = a_hi;
      end
      // A pulse visible before the window's end after a clear in it: open.
      irq_settle(a_hi, clr);
      return;
    end
    irq_settle(a_hi, '0);
    if (hk_arb_reg_model::in_blocks(a)) begin
      arb().write(a, data, strb, a_lo, slverr);
      slverr_unknown = arb().slverr_unknown;
      return;
    end
    if (qos_q != null && hk_qos_reg_model::in_range(a)) begin
      qos_q.write(a, data, strb, a_lo, a_hi, slverr);
      return;
    end
    case (a)
      OFS_ID, OFS_VERSION, OFS_CFG0, OFS_CFG1, OFS_CFG2, OFS_CFG3, OFS_IRQ_PENDING, OFS_FLOG_STATUS,
      OFS_FLOG_LOST, OFS_DERR_LOG_INFO, OFS_DERR_LOG_ADDR_LO, OFS_DERR_LOG_ADDR_HI:
      ;  // read-only: ignored without error
      OFS_IRQ_STATUS: begin
        if (strb[1]) irq_status[15:8] = irq_status[15:8] & ~data[15:8];
        if (strb[0]) begin
          irq_status[7:0] = irq_status[7:0] & ~data[7:0];
          if (data[IRQ_QOS_BIT]) begin
            qirq_clr_lo = a_lo;
            qirq_clr_hi = a_hi;
          end
          // The group's drops set the bit before the clear: what depends on them is gone.
          if (data[IRQ_DERR_DROP_BIT]) amb_u_drop_bit = 1'b0;
        end
      end
      OFS_FLOG_CLEAR: begin
        if (strb[0] && data[0]) begin
          drop_cnt = 0;
          // The group's drops are counted before the clear: what depends on them is gone.
          amb_u_drop_cnt = 1'b0;
        end
        if (strb[0] && data[1]) first_valid = 1'b0;
      end
      OFS_IRQ_ENABLE: begin
        if (strb[0]) irq_enable[7:0] = data[7:0] & IRQ_ENABLE_MASK[7:0];
        if (strb[1]) irq_enable[15:8] = data[15:8] & IRQ_ENABLE_MASK[15:8];
      end
      OFS_DERR_LOG_POP: begin
        // The range's rule: a WO action acts on a write with strobe lane 0.
        if (strb[0] && log_q.size() > 0) void'(log_q.pop_front());
        else if (strb[0] && amb_n_open && amb_lmax > amb_lmin && msg == "")
          msg = "DERR_LOG_POP while the model does not know whether the log holds an entry";
      end
      default: slverr = 1'b1;
    endcase
  endfunction

  // After an access the model could not fully predict: the observed answer settles it (see
  // hk_arb_reg_model). Returns "" or what no timing explains.
  function string observed_read(bit [15:0] addr, bit [31:0] data, longint unsigned c);
    if (!hk_arb_reg_model::in_blocks({addr[15:2], 2'b00})) return "";
    return arb().observed_read({addr[15:2], 2'b00}, data, c);
  endfunction

  function string observed_write(bit slverr);
    if (!slverr_unknown) return "";
    return arb().observed_write(slverr);
  endfunction

  // Name of a register offset, for messages.
  static function string reg_name(bit [15:0] addr);
    if (hk_arb_reg_model::in_blocks({addr[15:2], 2'b00})) return hk_arb_reg_model::reg_name(addr);
    if (hk_qos_reg_model::in_range({addr[15:2], 2'b00})) return hk_qos_reg_model::reg_name(addr);
    case ({
      addr[15:2], 2'b00
    })
      OFS_ID: return "ID";
      OFS_VERSION: return "VERSION";
      OFS_CFG0: return "CFG0";
      OFS_CFG1: return "CFG1";
      OFS_CFG2: return "CFG2";
      OFS_CFG3: return "CFG3";
      OFS_IRQ_STATUS: return "IRQ_STATUS";
      OFS_IRQ_ENABLE: return "IRQ_ENABLE";
      OFS_IRQ_PENDING: return "IRQ_PENDING";
      OFS_FLOG_STATUS: return "FLOG_STATUS";
      OFS_FLOG_LOST: return "FLOG_LOST";
      OFS_FLOG_CLEAR: return "FLOG_CLEAR";
      OFS_FLOG_HEAD_INFO: return "FLOG_HEAD_INFO";
      OFS_FLOG_HEAD_ADDR_LO: return "FLOG_HEAD_ADDR_LO";
      OFS_FLOG_HEAD_ADDR_HI: return "FLOG_HEAD_ADDR_HI";
      OFS_FLOG_POP: return "FLOG_POP";
      default: return $sformatf("unmapped offset 0x%03h", addr);
    endcase
  endfunction
endclass
