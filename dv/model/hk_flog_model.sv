// Hickory-AXI reference model: the fault log (firewall and fault log page, "Fault log": event
// sources, record, logging rules, pipeline and timing; register map, "Fault log and firewall
// global registers").
//
// Selection. Of the events of one cycle one is selected, round-robin over the sources in two
// levels: per group of 8 sources the first valid source at or after the group's pointer, else
// the lowest valid one (L1); of the groups with a valid source the first at or after the group
// pointer, else the lowest (L2). The L2 selection moves the group pointer past the selected
// group (used by the next L2) and the selected group's pointer past its selected source; L1 uses
// that group pointer from the cycle after the L2 (the pointers are registers), so the events of
// input cycle c see the group pointers as moved by the selections of input cycles up to c - 2.
// Every event of the cycle but the pushed one is lost: counted in FLOG_LOST and marked in the
// lost-event bitmap (FLOG_LOST_MAP0/1) at L4.
//
// Time. The model takes the events at the log's inputs as they happen (hk_fw_probe: the cycle
// and every valid source with its record), never a latency from a port handshake, and runs
// the log's rules on them: for events reaching the log in cycle c, stage L3 in cycle c + 2
// selects the lowest index, pushes it if the FIFO has room or is popped in that cycle, captures
// the first fault, and counts the others as lost; the record is visible from cycle c + 3
// (COUNT, head words, first fault), FLOG_LOST from c + 4 (L4), the interrupt status bits from
// c + 4. A register access is taken at its register-bus request (cycle q): a pop or clear
// takes effect in cycle q + WR_OFS, a read returns the state at the start of cycle q + RD_OFS.
// OVF is set by the lost events' L4 add or by L3 (the page names the counter's cycle only):
// a read in the one cycle between does not check OVF.
// Clear of FLOG_LOST in cycle k: events whose L3 is in cycle k are counted after it; those
// whose L3 is in cycle k - 1 (their L4 add in cycle k) may be counted before or after (the page
// defines "the same cycle" by L3, the counter is added in L4), so the count is a range then,
// settled by the next read of FLOG_LOST.
class hk_flog_model;
  localparam bit [15:0] FLOG_BASE = 16'h0C00;
  localparam bit [15:0] FLOG_END = 16'h0FFF;
  localparam bit [15:0] OFS_STATUS = 16'h0C00;
  localparam bit [15:0] OFS_LOST = 16'h0C04;
  localparam bit [15:0] OFS_CLEAR = 16'h0C08;
  localparam bit [15:0] OFS_POP = 16'h0C0C;
  localparam bit [15:0] OFS_HEAD = 16'h0C10;  // INFO, ADDR_LO, ADDR_HI, ATTR, TIME
  localparam bit [15:0] OFS_FIRST = 16'h0C30;
  localparam bit [15:0] OFS_CFG = 16'h0C44;
  localparam bit [15:0] OFS_LOST_MAP0 = 16'h0C48;
  localparam bit [15:0] OFS_LOST_MAP1 = 16'h0C4C;
  localparam int unsigned GRP = 8;  // sources per group of the round-robin selection
  localparam int unsigned MAX_EVT = 43;  // 3 x 9 fabric managers + 2 x 8 subordinates
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef struct {
    bit [63:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [2:0] prot;
    bit [15:0] mid;
    int unsigned mgr;
    bit [1:0] cause;
    int unsigned region;
    bit lock;  // AxLOCK (firewall records; decode errors of a manager node)
    bit [5:0] atop;  // AWATOP, 0 for a read
    bit [2:0] perm;  // the failed permission of the lowest denying region (cause 1), else 0
    bit [2:0] proto;  // the protocol fault (cause 3), else 0
    bit is_write;
    int unsigned sub;
    bit [31:0] time_v;
  } rec_t;

  typedef struct {
    longint unsigned c;  // cycle the events reached the log
    int unsigned n;  // number of valid events
    int unsigned idx[$];  // their sources, ascending
    rec_t recs[$];  // their records, in the order of idx
    rec_t sel;  // the selected one (set at L3)
    int unsigned sel_idx;
  } evt_cycle_t;

  typedef struct {
    longint unsigned k;  // effect cycle
    bit pop;
    bit clr_lost;
    bit clr_first;
  } act_t;

  // Register-bus timing of the block (see the header).
  int unsigned rd_ofs = 1;
  int unsigned wr_ofs = 1;

  int unsigned depth;
  int unsigned num_mgr;  // fabric managers (NUM_FMGR): decode-error sources 2m, 2m + 1
  int unsigned num_sub;
  int unsigned addr_w;
  int unsigned n_regions;

  // State at the start of cycle now_c.
  longint unsigned now_c;
  rec_t fifo[$];
  bit [31:0] lost_lo;  // FLOG_LOST, a range where a clear left it open
  bit [31:0] lost_hi;
  bit ovf;
  bit ovf_open;  // OVF may change within one cycle of a read (see the header)
  bit first_valid;
  rec_t first;
  // Lost-event bitmap (bit e: source e), and its bits that a clear left open (see lost_lo).
  bit [63:0] lost_map;
  bit [63:0] lost_map_open;
  // Round-robin pointers: per group (as L1 uses them, and the value the last L2 gave, not yet
  // seen by L1), and the group pointer of L2.
  int unsigned l1_ptr[8];
  int unsigned l1_next[8];
  bit l1_next_valid[8];
  longint unsigned l1_next_c[8];  // input cycle of the selection that set l1_next
  int unsigned grp_ptr;
  longint unsigned sel_upto;  // input cycles up to this one are selected
  bit sel_any;
  // Pipeline: event cycles not through L3 yet, L4 adds due (cycle, number).
  evt_cycle_t evq[$];
  longint unsigned l4_c[$];
  int unsigned l4_n[$];
  bit [63:0] l4_map[$];  // the sources of each L4 add
  act_t actq[$];
  // Interrupt pulses (cycle in which IRQ_STATUS is set) for the interrupt model.
  longint unsigned irq_fault_q[$];
  longint unsigned irq_ovf_q[$];

  // Statistics.
  longint unsigned n_events;
  longint unsigned n_logged;
  longint unsigned n_lost;
  longint unsigned n_pop_same;  // pops in the L3 cycle of a push into a full log
  longint unsigned n_full_lost;  // events lost to a full FIFO
  longint unsigned n_coincide;  // events lost to another event of the same cycle

  function new(int unsigned depth, int unsigned num_mgr, int unsigned num_sub, int unsigned addr_w,
               int unsigned n_regions);
    this.depth = depth;
    this.num_mgr = num_mgr;
    this.num_sub = num_sub;
    this.addr_w = addr_w;
    this.n_regions = n_regions;
    reset(0);
  endfunction

  // Reset in cycle c: FIFO empty, first fault cleared, FLOG_LOST and OVF 0, the pipeline
  // discarded.
  function void reset(longint unsigned c);
    fifo.delete();
    evq.delete();
    l4_c.delete();
    l4_n.delete();
    l4_map.delete();
    actq.delete();
    irq_fault_q.delete();
    irq_ovf_q.delete();
    lost_lo = 0;
    lost_hi = 0;
    ovf = 1'b0;
    ovf_open = 1'b0;
    first_valid = 1'b0;
    lost_map = '0;
    lost_map_open = '0;
    foreach (l1_ptr[g]) begin
      l1_ptr[g] = 0;
      l1_next[g] = 0;
      l1_next_valid[g] = 1'b0;
    end
    grp_ptr = 0;
    sel_any = 1'b0;
    now_c   = c;
  endfunction

  function int unsigned num_grp();
    return (num_evt() + GRP - 1) / GRP;
  endfunction

  // The round-robin selection of the events of input cycle e.c (the page's L1 and L2), with the
  // pointers' delays; moves the pointers. Event cycles are selected in cycle order.
  function void select(ref evt_cycle_t e);
    int g_pick [8];
    int best_g;
    for (int unsigned g = 0; g < 8; g++) begin
      // A group pointer set by the L2 of input cycle c' (L2 in c' + 1) is seen by L1 from
      // c' + 2.
      if (l1_next_valid[g] && l1_next_c[g] + 2 <= e.c) begin
        l1_ptr[g] = l1_next[g];
        l1_next_valid[g] = 1'b0;
      end
      g_pick[g] = -1;
    end
    // L1: per group, the first valid source at or after the pointer, else the lowest.
    foreach (e.idx[i]) begin
      int unsigned g;
      int unsigned o;
      g = e.idx[i] / GRP;
      o = e.idx[i] % GRP;
      if (g_pick[g] < 0) g_pick[g] = int'(i);  // lowest so far (idx ascending)
    end
    foreach (e.idx[i]) begin
      int unsigned g;
      int unsigned o;
      g = e.idx[i] / GRP;
      o = e.idx[i] % GRP;
      if (o >= l1_ptr[g] && (e.idx[g_pick[g]] % GRP < l1_ptr[g])) g_pick[g] = int'(i);
    end
    // L2: the first group with a pick at or after the group pointer, else the lowest.
    best_g = -1;
    for (int unsigned g = 0; g < 8; g++) begin
      if (g_pick[g] >= 0 && g >= grp_ptr) begin
        best_g = int'(g);
        break;
      end
    end
    if (best_g < 0) begin
      for (int unsigned g = 0; g < 8; g++) begin
        if (g_pick[g] >= 0) begin
          best_g = int'(g);
          break;
        end
      end
    end
    if (best_g < 0) return;
    e.sel = e.recs[g_pick[best_g]];
    e.sel_idx = e.idx[g_pick[best_g]];
    grp_ptr = int'(best_g) + 1;
    if (l1_next_valid[best_g]) l1_ptr[best_g] = l1_next[best_g];
    l1_next[best_g] = (e.sel_idx % GRP) + 1;
    l1_next_valid[best_g] = 1'b1;
    l1_next_c[best_g] = e.c;
  endfunction

  // Sources: 2m / 2m + 1 decode error (and 4 KB crossing) of a read / write of fabric manager
  // m; 2 NUM_MGR + 2s / + 1 firewall denial of a read / write at subordinate s; 2 NUM_MGR +
  // 2 NUM_SUB + m WLAST fault of fabric manager m (logged as a write, subordinate 0).
  function int unsigned num_evt();
    return 3 * num_mgr + 2 * num_sub;
  endfunction

  function int unsigned wlast_src(int unsigned m);
    return 2 * num_mgr + 2 * num_sub + m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------------------------
  // The events of cycle c at the log's inputs: their sources (ascending) and records.
  function void events(longint unsigned c, int unsigned idx[$], rec_t recs[$]);
    evt_cycle_t e;
    e.c = c;
    e.n = idx.size();
    e.idx = idx;
    e.recs = recs;
    select(e);
    evq.push_back(e);
    n_events += 64'(e.n);
  endfunction

  // The lost-event sources of an L3: every event of the cycle but the pushed one.
  function bit [63:0] lost_sources(evt_cycle_t e, bit pushed);
    bit [63:0] m;
    m = '0;
    foreach (e.idx[i]) if (!(pushed && e.idx[i] == e.sel_idx)) m[e.idx[i]] = 1'b1;
    return m;
  endfunction

  // A register-bus write of the block requested in cycle q (one that the block accepts: see
  // write_err).
  function void reg_write(bit [15:0] a, bit [31:0] d, bit [3:0] strb, longint unsigned q);
    act_t x;
    x.k = q + 64'(wr_ofs);
    x.pop = 1'b0;
    x.clr_lost = 1'b0;
    x.clr_first = 1'b0;
    case ({
      a[15:2], 2'b00
    })
      OFS_POP: x.pop = strb[0];
      OFS_CLEAR: begin
        x.clr_lost  = strb[0] && d[0];
        x.clr_first = strb[0] && d[1];
      end
      default: return;
    endcase
    actq.push_back(x);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stepping
  // ---------------------------------------------------------------------------------------------
  function bit [31:0] sat_add(bit [31:0] a, int unsigned n);
    longint unsigned s;
    s = longint'(a) + longint'(n);
    return (s > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(s);
  endfunction

  // Runs the transitions of cycle k (the state becomes that of the start of k + 1). Order in
  // the cycle: pop, then the L3 push (which may use the popped entry), first-fault clear and
  // capture, lost-count clear and the L4 add.
  function void step(longint unsigned k);
    bit pop;
    bit clr_lost;
    bit clr_first;
    bit have_l3;
    evt_cycle_t e;
    bit pushed;
    int unsigned lost;
    bit [63:0] lmap;
    int unsigned l4;
    bit [63:0] l4m;
    bit l4_prev;  // an L4 add of this cycle whose events' L3 was the previous cycle
    pop = 1'b0;
    clr_lost = 1'b0;
    clr_first = 1'b0;
    while (actq.size() > 0 && actq[0].k == k) begin
      pop = pop | actq[0].pop;
      clr_lost = clr_lost | actq[0].clr_lost;
      clr_first = clr_first | actq[0].clr_first;
      void'(actq.pop_front());
    end
    have_l3 = evq.size() > 0 && evq[0].c + 2 == k;
    if (have_l3) e = evq.pop_front();
    if (pop && fifo.size() > 0) begin
      if (have_l3 && fifo.size() >= depth) n_pop_same++;
      void'(fifo.pop_front());
    end
    pushed = 1'b0;
    lost   = 0;
    lmap   = '0;
    if (have_l3) begin
      pushed = fifo.size() < depth;
      if (pushed) begin
        fifo.push_back(e.sel);
        n_logged++;
        irq_fault_q.push_back(k + 1);
      end else n_full_lost++;
      lost = e.n - (pushed ? 1 : 0);
      lmap = lost_sources(e, pushed);
      n_coincide += 64'(e.n - 1);
      n_lost += 64'(lost);
    end
    if (clr_first) first_valid = 1'b0;
    if (have_l3 && !first_valid) begin
      first_valid = 1'b1;
      first = e.sel;
    end
    // L4: the add of the events whose L3 was the previous cycle.
    l4 = 0;
    l4m = '0;
    l4_prev = 1'b0;
    while (l4_c.size() > 0 && l4_c[0] == k) begin
      l4 += l4_n[0];
      l4m |= l4_map[0];
      l4_prev = 1'b1;
      void'(l4_c.pop_front());
      void'(l4_n.pop_front());
      void'(l4_map.pop_front());
    end
    if (clr_lost) begin
      // Adds of this cycle may be counted before the clear (their L3 was the previous cycle):
      // FLOG_LOST is 0 or their number, OVF open until a read shows it.
      lost_lo = 0;
      lost_hi = sat_add(0, l4);
      ovf = l4 > 0;
      ovf_open = l4 > 0;
      // The bitmaps likewise: the sources of this cycle's adds may be marked or not.
      lost_map = l4m;
      lost_map_open = l4m;
    end else if (l4 > 0) begin
      lost_lo = sat_add(lost_lo, l4);
      lost_hi = sat_add(lost_hi, l4);
      ovf = 1'b1;
      ovf_open = 1'b0;
      lost_map |= l4m;
      lost_map_open &= ~l4m;
    end
    if (lost > 0) begin
      l4_c.push_back(k + 1);
      l4_n.push_back(lost);
      l4_map.push_back(lmap);
      irq_ovf_q.push_back(k + 1);
      // OVF may already be set by L3 (the page names only the counter's cycle): open for the
      // one cycle until the L4 add.
      if (!ovf) ovf_open = 1'b1;
    end
  endfunction

  // The state at the start of cycle c: every transition before c applied. Only cycles in which
  // something happens need a step.
  function void advance(longint unsigned c);
    while (now_c < c) begin
      longint unsigned nxt;
      nxt = NEVER;
      if (actq.size() > 0 && actq[0].k < nxt) nxt = actq[0].k;
      if (evq.size() > 0 && evq[0].c + 2 < nxt) nxt = evq[0].c + 2;
      if (l4_c.size() > 0 && l4_c[0] < nxt) nxt = l4_c[0];
      if (nxt < now_c) nxt = now_c;
      if (nxt >= c) begin
        now_c = c;
        return;
      end
      step(nxt);
      now_c = nxt + 1;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  static function bit in_range(bit [15:0] a);
    return a >= FLOG_BASE && a <= FLOG_END;
  endfunction

  function bit [31:0] info_word(rec_t r);
    bit [31:0] w;
    w = '0;
    w[0] = 1'b1;
    w[1] = r.is_write;
    w[3:2] = r.cause;
    w[7:4] = (r.cause == hk_fw_table::CAUSE_REGION) ? 4'(r.region) : 4'd0;
    w[11:8] = 4'(r.mgr);
    w[15:12] = 4'(r.sub);  // 0 in a manager node's record
    w[31:16] = r.mid;
    return w;
  endfunction

  // ATTR: [7:0] AxLEN, [10:8] AxSIZE, [11] AxLOCK, [14:12] AxPROT, [21:16] AWATOP, [26:24]
  // PERM (cause 1 only), [30:28] PROTO (cause 3 only).
  function bit [31:0] attr_word(rec_t r);
    bit [31:0] w;
    w = '0;
    w[7:0] = r.len;
    w[10:8] = r.size;
    w[11] = r.lock;
    w[14:12] = r.prot;
    w[21:16] = r.is_write ? r.atop : 6'd0;
    w[26:24] = (r.cause == hk_fw_table::CAUSE_REGION) ? r.perm : 3'd0;
    w[30:28] = (r.cause == hk_fw_table::CAUSE_PROTO) ? r.proto : 3'd0;
    return w;
  endfunction

  function bit [31:0] rec_word(rec_t r, int unsigned w);
    case (w)
      0: return info_word(r);
      1: return r.addr[31:0];
      2: return (addr_w <= 32) ? 32'd0 : 32'(r.addr[63:32] & ((64'd1 << (addr_w - 32)) - 1));
      3: return attr_word(r);
      default: return r.time_v;
    endcase
  endfunction

  // A read of a in the block, requested in cycle q. care: the bits the model predicts. Returns
  // 0 when the offset is not one of the fault log's own (FW_GLOBAL and FW_SUMMARY are the
  // firewall model's).
  function bit read(bit [15:0] a, longint unsigned q, output bit [31:0] data,
                    output bit [31:0] care, output bit slverr);
    bit [15:0] o;
    o = {a[15:2], 2'b00};
    data = '0;
    care = '1;
    slverr = 1'b0;
    advance(q + 64'(rd_ofs));
    if (o == OFS_STATUS) begin
      data[7:0] = 8'(fifo.size());
      data[8]   = fifo.size() == depth;
      data[16]  = ovf;
      data[17]  = first_valid;
      if (ovf_open) care[16] = 1'b0;
    end else if (o == OFS_LOST) begin
      data = lost_lo;
      if (lost_lo != lost_hi) care = '0;
    end else if (o == OFS_CLEAR || o == OFS_POP) begin
      data = '0;
    end else if (o >= OFS_HEAD && o < OFS_HEAD + 16'h14) begin
      if (fifo.size() > 0) data = rec_word(fifo[0], (32'(o) - 32'(OFS_HEAD)) >> 2);
    end else if (o >= OFS_FIRST && o < OFS_FIRST + 16'h14) begin
      if (first_valid) data = rec_word(first, (32'(o) - 32'(OFS_FIRST)) >> 2);
    end else if (o == OFS_CFG) begin
      data = {8'd0, 8'(num_evt()), 8'(n_regions), 8'(depth)};
    end else if (o == OFS_LOST_MAP0 || o == OFS_LOST_MAP1) begin
      bit [63:0] valid_src;
      valid_src = (num_evt() >= 64) ? '1 : ((64'd1 << num_evt()) - 64'd1);
      data = (o == OFS_LOST_MAP0) ? lost_map[31:0] : lost_map[63:32];
      data &= (o == OFS_LOST_MAP0) ? valid_src[31:0] : valid_src[63:32];
      care = (o == OFS_LOST_MAP0) ? ~lost_map_open[31:0] : ~lost_map_open[63:32];
    end else begin
      slverr = 1'b1;
    end
    return 1'b1;
  endfunction

  // What a read showed: settles an open FLOG_LOST (within its range) or OVF.
  function void observed(bit [15:0] a, bit [31:0] obs);
    bit [15:0] o;
    o = {a[15:2], 2'b00};
    if (o == OFS_LOST && lost_lo != lost_hi && obs >= lost_lo && obs <= lost_hi) begin
      lost_lo = obs;
      lost_hi = obs;
    end
    if (o == OFS_LOST_MAP0) begin
      lost_map[31:0] = (lost_map[31:0] & ~lost_map_open[31:0]) | (obs & lost_map_open[31:0]);
      lost_map_open[31:0] = '0;
    end
    if (o == OFS_LOST_MAP1) begin
      lost_map[63:32] = (lost_map[63:32] & ~lost_map_open[63:32]) | (obs & lost_map_open[63:32]);
      lost_map_open[63:32] = '0;
    end
    if (o == OFS_STATUS && ovf_open && (l4_c.size() == 0)) begin
      ovf = obs[16];
      ovf_open = 1'b0;
    end
  endfunction

  // Writes that the block answers with PSLVERR: offsets outside its map (FW_GLOBAL aside), and,
  // while FW_GLOBAL.SECURE_CFG is set (secure_cfg, as in force in the access cycle), a write of
  // FLOG_POP or FLOG_CLEAR that is not secure privileged (PPROT[1:0] = 2'b01): such a write pops
  // or clears nothing (firewall and fault log page, "Lock and PPROT rule").
  function bit write_err(bit [15:0] a, bit [2:0] prot = 3'b001, bit secure_cfg = 1'b0);
    bit [15:0] o;
    o = {a[15:2], 2'b00};
    if ((o == OFS_CLEAR || o == OFS_POP) && secure_cfg && prot[1:0] != 2'b01) return 1'b1;
    if (o == OFS_STATUS || o == OFS_LOST || o == OFS_CLEAR || o == OFS_POP || o == OFS_CFG ||
        o == OFS_LOST_MAP0 || o == OFS_LOST_MAP1)
      return 1'b0;
    if (o >= OFS_HEAD && o < OFS_HEAD + 16'h14) return 1'b0;
    if (o >= OFS_FIRST && o < OFS_FIRST + 16'h14) return 1'b0;
    return 1'b1;
  endfunction

  static function string reg_name(bit [15:0] a);
    string hw[5] = '{"INFO", "ADDR_LO", "ADDR_HI", "ATTR", "TIME"};
    bit [15:0] o;
    o = {a[15:2], 2'b00};
    if (o == OFS_STATUS) return "FLOG_STATUS";
    if (o == OFS_LOST) return "FLOG_LOST";
    if (o == OFS_CLEAR) return "FLOG_CLEAR";
    if (o == OFS_POP) return "FLOG_POP";
    if (o == OFS_CFG) return "FLOG_CFG";
    if (o == OFS_LOST_MAP0) return "FLOG_LOST_MAP0";
    if (o == OFS_LOST_MAP1) return "FLOG_LOST_MAP1";
    if (o >= OFS_HEAD && o < OFS_HEAD + 16'h14) return {"FLOG_HEAD_", hw[3'((o-OFS_HEAD)>>2)]};
    if (o >= OFS_FIRST && o < OFS_FIRST + 16'h14) return {"FLOG_FIRST_", hw[3'((o-OFS_FIRST)>>2)]};
    return $sformatf("fault-log offset 0x%04h", o);
  endfunction

  static function string rec_str(rec_t r);
    return $sformatf(
        {
          "%s manager %0d ID 0x%0h address 0x%0h len %0d size %0d prot %0d cause %0d ",
          "region %0d sub %0d lock %0d atop 0x%0h perm %0d proto %0d time %0d"
        },
        r.is_write ? "write" : "read",
        r.mgr,
        r.mid,
        r.addr,
        r.len,
        r.size,
        r.prot,
        r.cause,
        r.region,
        r.sub,
        r.lock,
        r.atop,
        r.perm,
        r.proto,
        r.time_v
    );
  endfunction
endclass
