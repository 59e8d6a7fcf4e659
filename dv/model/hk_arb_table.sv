// Hickory-AXI reference model: the arbitration settings of one subordinate port as software
// programs them (registers chapter, "Arbiter registers"; arbiter page, "Frame and slots"): the
// frame length in slots (0 = TDMA off), the slot length in fabric clock cycles, the slot table (per slot:
// reserved, owner fabric manager index), AxQOS priority on or off and the send limit per fabric
// manager in beats. Fabric managers (architecture specification, "Fabric managers"): the manager
// ports 0 to NUM_MGR - 1, then the debug manager; the arbiter serves NUM_FMGR = NUM_MGR + 1.
// The frame and slots follow the time frame length and timeslot parameters of Lahtinen, "Design
// and Analysis of Interconnection Architectures for On-Chip Digital Systems", section 6.3
// "Arbitration of HIBI", table 6.3: the frame is counted in clock cycles.
// Plain data with the load rules of the arbiter page, "Bad programming"; no timing.
class hk_arb_table;
  localparam int unsigned MAX_SLOTS = 64;
  localparam int unsigned MAX_MGR = 9;  // most fabric managers
  localparam int NO_OWNER = -1;

  int unsigned frame_len;  // slots per frame; 0 = TDMA off
  int unsigned slot_cycles;  // fabric clock cycles per slot, 1 to 256 (ARB_SLOT_LEN + 1)
  bit slot_res[MAX_SLOTS];  // slot reserved
  // Owner fabric manager of a reserved slot, 0 to 14 (slot value owner + 1 in 4 bits); an owner
  // >= NUM_FMGR is bad programming.
  int unsigned slot_mgr[MAX_SLOTS];
  bit qos_en;  // AxQOS priority on the second level
  int unsigned send_limit[MAX_MGR];  // beats; 0 and 1: one grant per sequence

  function new();
    frame_len = 0;
    slot_cycles = 8;
    qos_en = 1'b0;
    clear_slots();
    for (int unsigned m = 0; m < MAX_MGR; m++) send_limit[m] = 0;
  endfunction

  function void clear_slots();
    for (int unsigned i = 0; i < MAX_SLOTS; i++) begin
      slot_res[i] = 1'b0;
      slot_mgr[i] = 0;
    end
  endfunction

  function hk_arb_table copy();
    hk_arb_table t = new();
    t.frame_len = frame_len;
    t.slot_cycles = slot_cycles;
    t.slot_res = slot_res;
    t.slot_mgr = slot_mgr;
    t.qos_en = qos_en;
    t.send_limit = send_limit;
    return t;
  endfunction

  // Consecutive reserved slots from slot 0: manager m gets n_of[m] slots, managers in index
  // order, then n_free unreserved slots; the frame is their sum.
  function void set_split(int unsigned n_of[MAX_MGR], int unsigned n_mgr, int unsigned n_free,
                          int unsigned cycles);
    int unsigned k;
    clear_slots();
    k = 0;
    for (int unsigned m = 0; m < n_mgr; m++) begin
      for (int unsigned j = 0; j < n_of[m]; j++) begin
        slot_res[k] = 1'b1;
        slot_mgr[k] = m;
        k++;
      end
    end
    frame_len   = k + n_free;
    slot_cycles = cycles;
  endfunction

  // Cycles of the frame (0 with TDMA off).
  function int unsigned frame_cycles();
    return frame_len * slot_cycles;
  endfunction

  // The table the swap loads from these shadow values (arbiter page, "Bad programming"): a
  // frame longer than n_slots gives TDMA off; a reserved slot within the frame that names a
  // fabric manager >= n_mgr (n_mgr = NUM_FMGR) is loaded as unreserved.
  function hk_arb_table loaded(int unsigned n_slots, int unsigned n_mgr);
    hk_arb_table t = copy();
    if (t.frame_len > n_slots) t.frame_len = 0;
    for (int unsigned i = 0; i < MAX_SLOTS; i++) begin
      if (t.slot_res[i] && t.slot_mgr[i] >= n_mgr) t.slot_res[i] = 1'b0;
    end
    return t;
  endfunction

  // Owner of slot k, or NO_OWNER for an unreserved slot or with TDMA off.
  function int owner(int unsigned k);
    if (frame_len == 0 || k >= frame_len) return NO_OWNER;
    return slot_res[k] ? int'(slot_mgr[k]) : NO_OWNER;
  endfunction

  // Slots of the frame reserved for manager m.
  function int unsigned owned_slots(int unsigned m);
    int unsigned n = 0;
    for (int unsigned k = 0; k < frame_len; k++) if (owner(k) == int'(m)) n++;
    return n;
  endfunction

  function string sprint();
    string s;
    s = $sformatf("frame %0d slots of %0d cycles, QoS %0d; owners", frame_len, slot_cycles, qos_en);
    for (int unsigned k = 0; k < frame_len && k < MAX_SLOTS; k++) begin
      s = {s, slot_res[k] ? $sformatf(" %0d", slot_mgr[k]) : " -"};
    end
    s = {s, "; send limits"};
    for (int unsigned m = 0; m < MAX_MGR; m++) s = {s, $sformatf(" %0d", send_limit[m])};
    return s;
  endfunction
endclass
