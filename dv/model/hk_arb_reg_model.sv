// Hickory-AXI reference model: the arbiter register blocks (registers chapter, "Arbiter
// registers"), one per subordinate port at 0x400 + 0x80 x s: ARB_CTRL, the shadow ARB_FRAME_LEN,
// ARB_SLOT_LEN and ARB_SLOT_k, ARB_COMMIT, ARB_STATUS (SWAP_DONE, PENDING, BAD_FRAME, BAD_SLOT),
// ARB_IRQ_EN, ARB_SEND_LIMIT_k; hk_reg_model delegates the block offsets here and ORs the
// blocks' interrupt (some ARB_STATUS & ARB_IRQ_EN not zero) into irq.
//
// Time of a swap (arbiter page, "The swap (shadow tables)"): both channels of a port swap
// together at the port's next frame boundary, which the frame (counted in fabric cycles, whatever
// the traffic) reaches at most F = FRAME_LEN x slot cycles of the active table after the commit;
// with TDMA off every cycle is a boundary. A block whose active table has TDMA off swaps at the
// commit (the next APB access comes later). With TDMA on the model does not know the frame's
// phase (busy[s], set by a test, is kept for the same case); from the commit until an
// observation settles it, PENDING and
// SWAP_DONE are unknown (read care 0, the irq summary unknown where they are enabled), and a
// write to a locked register may or may not get PSLVERR: the model then takes the observed
// answer (observed_read / observed_write) as the end of the swap or as proof that it is still
// pending, and reports an observation that no timing explains (PENDING cleared without
// SWAP_DONE, PSLVERR on a write after the swap was seen done, PENDING still set more than F
// cycles and the APB access after the commit).
// Choices where the chapter is silent: BAD_SLOT of a commit that also sets BAD_FRAME is not
// specified (unknown until read); a write to ARB_COMMIT with bit 0 = 0 does nothing.
class hk_arb_reg_model;
  localparam bit [15:0] BLK_BASE = 16'h400;
  localparam int unsigned BLK_SIZE = 'h80;
  localparam bit [6:0] OFS_CTRL = 7'h00;
  localparam bit [6:0] OFS_FRAME_LEN = 7'h04;
  localparam bit [6:0] OFS_SLOT_LEN = 7'h08;
  localparam bit [6:0] OFS_COMMIT = 7'h0C;
  localparam bit [6:0] OFS_STATUS = 7'h10;
  localparam bit [6:0] OFS_IRQ_EN = 7'h14;
  localparam bit [6:0] OFS_SEND_LIMIT = 7'h20;
  localparam bit [6:0] OFS_SLOT = 7'h40;
  localparam int unsigned ST_DONE = 0;
  localparam int unsigned ST_PENDING = 1;
  localparam int unsigned ST_BAD_FRAME = 2;
  localparam int unsigned ST_BAD_SLOT = 3;
  localparam bit [3:0] IRQ_EN_MASK = 4'b1101;
  localparam int unsigned MAX_SUB = 8;
  localparam int unsigned MAX_SLOT_WORDS = hk_arb_table::MAX_SLOTS / 8;
  localparam int unsigned MAX_LIMIT_WORDS = (hk_arb_table::MAX_MGR + 1) / 2;

  // Fabric managers (NUM_FMGR, architecture specification "Fabric managers"): the slot values
  // and send limits name them.
  int unsigned num_fmgr;
  int unsigned num_sub;
  int unsigned arb_slots;

  bit qos_en[MAX_SUB];
  bit [6:0] frame_len[MAX_SUB];
  bit [7:0] slot_len[MAX_SUB];
  bit [31:0] slot_w[MAX_SUB][MAX_SLOT_WORDS];
  bit [31:0] limit_w[MAX_SUB][MAX_LIMIT_WORDS];
  bit [3:0] status[MAX_SUB];
  bit [3:0] status_unk[MAX_SUB];  // bits whose value the model does not know
  bit [3:0] irq_en[MAX_SUB];
  bit busy[MAX_SUB];
  bit done_cleared[MAX_SUB];  // a W1C of SWAP_DONE while the swap was unknown
  longint unsigned commit_cycle[MAX_SUB];
  // Frame cycles of each block's active table (0: TDMA off), loaded at each swap.
  longint unsigned act_frame[MAX_SUB];
  longint unsigned pend_frame[MAX_SUB];  // of the table a pending swap loads
  localparam longint unsigned SWAP_SLACK = 64;  // commit write's and status read's APB windows
  // Commits and swaps seen, per block (for the tests).
  int unsigned n_commits[MAX_SUB];
  int unsigned n_swaps[MAX_SUB];
  // Set by read() / write() when the answer cannot be predicted.
  bit slverr_unknown;
  // A write whose PSLVERR was unknown, kept until observed_write().
  protected int unsigned tent_s;
  protected bit [6:0] tent_ofs;
  protected bit [31:0] tent_data;
  protected bit [31:0] tent_mask;
  protected bit [3:0] tent_strb;
  protected longint unsigned tent_c;

  function new(int unsigned n_fmgr, int unsigned n_sub, int unsigned slots);
    num_fmgr  = n_fmgr;
    num_sub   = n_sub;
    arb_slots = slots;
    reset();
  endfunction

  function void reset();
    for (int unsigned s = 0; s < MAX_SUB; s++) begin
      qos_en[s] = 1'b0;
      frame_len[s] = '0;
      slot_len[s] = 8'd7;
      for (int unsigned k = 0; k < MAX_SLOT_WORDS; k++) slot_w[s][k] = '0;
      for (int unsigned k = 0; k < MAX_LIMIT_WORDS; k++) limit_w[s][k] = '0;
      status[s] = '0;
      status_unk[s] = '0;
      irq_en[s] = '0;
      done_cleared[s] = 1'b0;
      act_frame[s] = 0;
      pend_frame[s] = 0;
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Decoding
  // ------------------------------------------------------------------------------------------
  // addr is in some subordinate's block (existing or not).
  static function bit in_blocks(bit [15:0] addr);
    return addr >= BLK_BASE && addr <= 16'h7FF;
  endfunction

  // Subordinate and offset of a block address; 0 when the offset is not a register.
  function bit decode(bit [15:0] addr, output int unsigned s, output bit [6:0] ofs);
    bit [15:0] a;
    a   = {addr[15:2], 2'b00};
    s   = (32'(a) - 32'(BLK_BASE)) / BLK_SIZE;
    ofs = 7'((32'(a) - 32'(BLK_BASE)) % BLK_SIZE);
    if (s >= num_sub) return 1'b0;
    case (ofs)
      OFS_CTRL, OFS_FRAME_LEN, OFS_SLOT_LEN, OFS_COMMIT, OFS_STATUS, OFS_IRQ_EN: return 1'b1;
      default: ;
    endcase
    // ARB_SEND_LIMIT_k, k < ceil(NUM_FMGR / 2).
    if (ofs >= OFS_SEND_LIMIT && ofs < OFS_SEND_LIMIT + 7'(4 * ((num_fmgr + 1) / 2))) return 1'b1;
    if (ofs >= OFS_SLOT && ofs < OFS_SLOT + 7'(4 * (arb_slots / 8))) return 1'b1;
    return 1'b0;
  endfunction

  static function bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function bit pending_unknown(int unsigned s);
    return status_unk[s][ST_PENDING];
  endfunction

  // ------------------------------------------------------------------------------------------
  // Accesses
  // ------------------------------------------------------------------------------------------
  function void read(bit [15:0] addr, longint unsigned c, output bit [31:0] data,
                     output bit [31:0] care, output bit slverr);
    int unsigned s;
    bit [6:0] ofs;
    data = '0;
    care = '1;
    slverr = 1'b0;
    slverr_unknown = 1'b0;
    if (!decode(addr, s, ofs)) begin
      slverr = 1'b1;
      return;
    end
    case (ofs)
      OFS_CTRL: data = {31'd0, qos_en[s]};
      OFS_FRAME_LEN: data = {25'd0, frame_len[s]};
      OFS_SLOT_LEN: data = {24'd0, slot_len[s]};
      OFS_COMMIT: data = '0;
      OFS_STATUS: begin
        data = {28'd0, status[s]};
        care = ~{28'd0, status_unk[s]};
      end
      OFS_IRQ_EN: data = {28'd0, irq_en[s]};
      default: begin
        if (ofs >= OFS_SLOT) data = slot_w[s][(ofs-OFS_SLOT)/4];
        else data = limit_w[s][(ofs-OFS_SEND_LIMIT)/4] & 32'h0FFF_0FFF;
      end
    endcase
  endfunction

  function void write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, longint unsigned c,
                      output bit slverr);
    int unsigned s;
    bit [6:0] ofs;
    bit [31:0] m;
    slverr = 1'b0;
    slverr_unknown = 1'b0;
    if (!decode(addr, s, ofs)) begin
      slverr = 1'b1;
      return;
    end
    m = strobe_mask(strb);
    if (ofs == OFS_FRAME_LEN || ofs == OFS_SLOT_LEN || ofs == OFS_COMMIT || ofs >= OFS_SLOT) begin
      if (status_unk[s][ST_PENDING]) begin
        // Locked or not, depending on whether the swap has happened: observed_write() decides.
        slverr_unknown = 1'b1;
        tent_s = s;
        tent_ofs = ofs;
        tent_data = data;
        tent_mask = m;
        tent_strb = strb;
        tent_c = c;
        return;
      end
      if (status[s][ST_PENDING]) begin
        slverr = 1'b1;
        return;
      end
    end
    apply_write(s, ofs, data, m, strb, c);
  endfunction

  protected function void apply_write(int unsigned s, bit [6:0] ofs, bit [31:0] data, bit [31:0] m,
                                      bit [3:0] strb, longint unsigned c);
    case (ofs)
      OFS_CTRL: if (strb[0]) qos_en[s] = data[0];
      OFS_FRAME_LEN: if (strb[0]) frame_len[s] = data[6:0];
      OFS_SLOT_LEN: if (strb[0]) slot_len[s] = data[7:0];
      OFS_COMMIT: if (strb[0] && data[0]) commit(s, c);
      OFS_STATUS: begin
        if (strb[0]) begin
          if (data[ST_DONE]) begin
            if (status_unk[s][ST_DONE]) done_cleared[s] = 1'b1;
            status[s][ST_DONE] = 1'b0;
          end
          if (data[ST_BAD_FRAME]) status[s][ST_BAD_FRAME] = 1'b0;
          if (data[ST_BAD_SLOT]) begin
            status[s][ST_BAD_SLOT] = 1'b0;
            status_unk[s][ST_BAD_SLOT] = 1'b0;
          end
        end
      end
      OFS_IRQ_EN: if (strb[0]) irq_en[s] = data[3:0] & IRQ_EN_MASK;
      default: begin
        if (ofs >= OFS_SLOT) begin
          slot_w[s][(ofs-OFS_SLOT)/4] = (slot_w[s][(ofs-OFS_SLOT)/4] & ~m) | (data & m);
        end else begin
          limit_w[s][(ofs-OFS_SEND_LIMIT)/4] = (limit_w[s][(ofs-OFS_SEND_LIMIT)/4] & ~m) |
              (data & m & 32'h0FFF_0FFF);
        end
      end
    endcase
  endfunction

  // A commit of block s in cycle c: PENDING, the bad-programming bits, then the swap at once
  // (no traffic) or at an unknown later cycle (busy).
  protected function void commit(int unsigned s, longint unsigned c);
    hk_arb_table t;
    bit bad_slot;
    n_commits[s]++;
    commit_cycle[s] = c;
    t = shadow_table(s);
    if (t.frame_len > arb_slots) begin
      status[s][ST_BAD_FRAME] = 1'b1;
      status_unk[s][ST_BAD_SLOT] = 1'b1;  // not specified for a frame beyond the table
    end else begin
      bad_slot = 1'b0;
      for (int unsigned k = 0; k < t.frame_len; k++) begin
        if (t.slot_res[k] && t.slot_mgr[k] >= num_fmgr) bad_slot = 1'b1;
      end
      if (bad_slot) status[s][ST_BAD_SLOT] = 1'b1;
    end
    pend_frame[s] = (t.frame_len > arb_slots) ? 0 : 64'(t.frame_len) * 64'(t.slot_cycles);
    if (busy[s] || act_frame[s] != 0) begin
      status[s][ST_PENDING] = 1'b1;
      status_unk[s][ST_PENDING] = 1'b1;
      status_unk[s][ST_DONE] = 1'b1;
      done_cleared[s] = 1'b0;
    end else begin
      swap_done(s);
    end
  endfunction

  protected function void swap_done(int unsigned s);
    act_frame[s] = pend_frame[s];
    status[s][ST_PENDING] = 1'b0;
    status[s][ST_DONE] = 1'b1;
    status_unk[s][ST_PENDING] = 1'b0;
    status_unk[s][ST_DONE] = 1'b0;
    n_swaps[s]++;
  endfunction

  // After a read of ARB_STATUS that the model could not fully predict: the value read settles
  // the unknown bits. Returns "" or what no timing of the swap explains.
  function string observed_read(bit [15:0] addr, bit [31:0] data, longint unsigned c);
    int unsigned s;
    bit [6:0] ofs;
    string msg;
    msg = "";
    if (!decode(addr, s, ofs) || ofs != OFS_STATUS) return "";
    if (status_unk[s][ST_BAD_SLOT]) begin
      status[s][ST_BAD_SLOT] = data[ST_BAD_SLOT];
      status_unk[s][ST_BAD_SLOT] = 1'b0;
    end
    if (!status_unk[s][ST_PENDING]) return "";
    if (data[ST_PENDING]) begin
      // Still pending: SWAP_DONE is that of an earlier swap (or cleared since); at most one
      // frame of the active table after the commit.
      if (c > commit_cycle[s] + act_frame[s] + SWAP_SLACK)
        return $sformatf(
            {
              "ARB_STATUS of subordinate %0d in cycle %0d: PENDING still set %0d cycles after ",
              "the commit in cycle %0d, past the active frame of %0d cycles"
            },
            s,
            c,
            c - commit_cycle[s],
            commit_cycle[s],
            act_frame[s]
        );
      return "";
    end
    if (!data[ST_DONE] && !done_cleared[s]) begin
      msg = $sformatf(
          "ARB_STATUS of subordinate %0d in cycle %0d: PENDING cleared but SWAP_DONE not set", s,
              c);
    end
    swap_done(s);
    status[s][ST_DONE] = data[ST_DONE];
    return msg;
  endfunction

  // After a write whose PSLVERR the model could not predict: PSLVERR 1 means the swap was
  // still pending (the write was ignored); 0 that it was done (the write takes effect).
  function string observed_write(bit slverr);
    if (!slverr) begin
      swap_done(tent_s);
      // SWAP_DONE may have been cleared meanwhile: unknown until read.
      if (done_cleared[tent_s]) status_unk[tent_s][ST_DONE] = 1'b1;
      apply_write(tent_s, tent_ofs, tent_data, tent_mask, tent_strb, tent_c);
    end
    return "";
  endfunction

  // ------------------------------------------------------------------------------------------
  // Summary, tables
  // ------------------------------------------------------------------------------------------
  // The blocks' interrupt: some block has ARB_STATUS & ARB_IRQ_EN not zero; known = 0 when an
  // unknown enabled bit could decide it.
  function bit summary(output bit known);
    bit v;
    bit u;
    v = 1'b0;
    u = 1'b0;
    for (int unsigned s = 0; s < num_sub; s++) begin
      v |= |(status[s] & irq_en[s] & ~status_unk[s]);
      u |= |(irq_en[s] & status_unk[s]);
    end
    known = v || !u;
    return v;
  endfunction

  // The shadow registers of block s as a table (with the live QoS and send limits). Slot value
  // (4 bits): 0 = unreserved, m + 1 = reserved for fabric manager m.
  function hk_arb_table shadow_table(int unsigned s);
    hk_arb_table t = new();
    t.frame_len   = 32'(frame_len[s]);
    t.slot_cycles = int'(slot_len[s]) + 1;
    for (int unsigned k = 0; k < arb_slots; k++) begin
      bit [3:0] e;
      e = slot_w[s][k/8][4*(k%8)+:4];
      t.slot_res[k] = (e != 4'd0);
      t.slot_mgr[k] = (e != 4'd0) ? 32'(e) - 1 : 0;
    end
    t.qos_en = qos_en[s];
    for (int unsigned m = 0; m < num_fmgr; m++) begin
      t.send_limit[m] = 32'((m % 2 == 0) ? limit_w[s][m/2][11:0] : limit_w[s][m/2][27:16]);
    end
    return t;
  endfunction

  static function string reg_name(bit [15:0] addr);
    bit [15:0] a;
    int unsigned s;
    bit [6:0] ofs;
    a   = {addr[15:2], 2'b00};
    s   = (32'(a) - 32'(BLK_BASE)) / BLK_SIZE;
    ofs = 7'((32'(a) - 32'(BLK_BASE)) % BLK_SIZE);
    case (ofs)
      OFS_CTRL: return $sformatf("ARB%0d_CTRL", s);
      OFS_FRAME_LEN: return $sformatf("ARB%0d_FRAME_LEN", s);
      OFS_SLOT_LEN: return $sformatf("ARB%0d_SLOT_LEN", s);
      OFS_COMMIT: return $sformatf("ARB%0d_COMMIT", s);
      OFS_STATUS: return $sformatf("ARB%0d_STATUS", s);
      OFS_IRQ_EN: return $sformatf("ARB%0d_IRQ_EN", s);
      default: ;
    endcase
    if (ofs >= OFS_SLOT) return $sformatf("ARB%0d_SLOT_%0d", s, (ofs - OFS_SLOT) / 4);
    if (ofs >= OFS_SEND_LIMIT)
      return $sformatf("ARB%0d_SEND_LIMIT_%0d", s, (ofs - OFS_SEND_LIMIT) / 4);
    return $sformatf("ARB%0d offset 0x%02h", s, ofs);
  endfunction
endclass
