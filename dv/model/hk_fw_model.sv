// Hickory-AXI reference model: the address firewalls of every subordinate and their registers
// (firewall and fault log page: "Regions", "Verdict", "Bad input", "Shadow table, commit and
// configuration check", "Lock and PPROT rule", "Points in time"; register map, "Firewall
// registers", FW_GLOBAL and FW_SUMMARY of "Fault log and firewall global registers").
//
// Time. The page names a cycle for every firewall event, so the model takes the firewall's
// input handshakes and its commit pulse as they happen (hk_fw_probe) and judges each request
// with the table in force in the cycle of its handshake. Register accesses are taken at the
// register-bus request of the firewall's block (also from the probe): a write takes effect in
// some cycle between that request and the block's acknowledge (registers chapter, "Register bus": "no later
// than the acknowledge"), a read returns the state of a cycle in that window. Where a commit
// point falls into that window the status bits that change there are not checked (care mask)
// and a refused or accepted shadow write is learnt from its PSLVERR.
//
// Commit point check: the cycle after the first cycle with commit_req high, FW_REGIONS^2 + 3
// cycles after the FW_COMMIT write's access cycle, whatever the traffic (section "Shadow
// table, commit and configuration check"; the waiting flags no longer delay it).
// Judgment: a request is judged in the first cycle it is at the output of the firewall's input
// register and the channel may take it ("Points in time"): at the earliest the cycle after its
// input handshake, never the commit point. The model judges it with the table in force in the
// cycle after its handshake, or in the cycle after that when that cycle is the commit point; a
// request that waits longer in the register (behind another manager's request not taken
// downstream, or for W-order room) across a commit point is beyond the model and counted in
// n_late_judged when the two tables differ on it.
class hk_fw_model;
  localparam int unsigned MAX_SUB = 8;
  localparam bit [15:0] FW_BASE = 16'h1000;
  localparam bit [15:0] FW_END = 16'h1FFF;
  localparam bit [15:0] BLK_SIZE = 16'h0200;
  localparam bit [15:0] OFS_CTRL = 16'h000;
  localparam bit [15:0] OFS_COMMIT = 16'h004;
  localparam bit [15:0] OFS_STATUS = 16'h008;
  localparam bit [15:0] OFS_OVERLAP_MAP = 16'h00C;
  localparam bit [15:0] OFS_BAD_MAP = 16'h010;
  localparam bit [15:0] OFS_CFG = 16'h014;
  localparam bit [15:0] OFS_REGION = 16'h100;  // + 0x10 x r: BASE, LIMIT, PERM, CTRL
  localparam bit [15:0] OFS_GLOBAL = 16'h0C80;
  localparam bit [15:0] OFS_SUMMARY = 16'h0C84;
  localparam int unsigned ST_PENDING = 0;
  localparam int unsigned ST_DONE = 1;
  localparam int unsigned ST_OVERLAP = 2;
  localparam int unsigned ST_BAD = 3;
  localparam int unsigned CHECK_LAT = 2;
  localparam int unsigned ACK_LAT = 1;  // decision cycle to commit point

  int unsigned num_mgr;
  int unsigned num_sub;
  int unsigned addr_w;
  int unsigned n_regions;

  hk_fw_table shadow[MAX_SUB];
  hk_fw_table active[MAX_SUB];  // table in force (loaded form)
  hk_fw_table committed[MAX_SUB];  // loaded at the next commit point
  bit pending[MAX_SUB];
  bit done[MAX_SUB];
  bit done_unknown[MAX_SUB];  // COMMIT_DONE set or cleared in an access window
  bit lock;
  bit secure_cfg;

  // Commit in progress: the FW_COMMIT write's window.
  longint unsigned cw_lo[MAX_SUB];
  longint unsigned cw_hi[MAX_SUB];
  // Waiting requests at the checker inputs: per subordinate and channel (0 AR, 1 AW) the cycle
  // from which the current value of the flag holds, and its history since the commit write.
  bit wait_now[MAX_SUB][2];
  bit no_wait[MAX_SUB];  // neither channel waits
  bit wait_before[MAX_SUB][2];  // the flags before their last change
  longint unsigned wait_chg_c[MAX_SUB];  // cycle of the last change
  // Cycle of the last commit point per subordinate (0: none), for the access windows.
  longint unsigned last_ack[MAX_SUB];
  // Configuration events (OVERLAP or BAD at a commit point): cycle of each, not yet taken by
  // the interrupt model.
  longint unsigned cfg_evt_q[$];

  // The table in force before the last commit point, for the rewrite statistics.
  hk_fw_table prev[MAX_SUB];

  // Statistics.
  longint unsigned n_flipped;  // requests judged after a commit point that the old table
                               // would have judged otherwise
  longint unsigned n_near_commit;  // requests judged within 16 cycles of a commit point
  longint unsigned n_commits;
  longint unsigned n_judged;
  longint unsigned n_denied;

  function new(int unsigned num_mgr, int unsigned num_sub, int unsigned addr_w,
               int unsigned n_regions);
    this.num_mgr = num_mgr;
    this.num_sub = num_sub;
    this.addr_w = addr_w;
    this.n_regions = n_regions;
    for (int unsigned s = 0; s < MAX_SUB; s++) begin
      shadow[s] = new(n_regions, num_mgr, addr_w);
      active[s] = new(n_regions, num_mgr, addr_w);
      shadow[s].reset_allow = hk_dv_cfg::fw_reset_allow;
      active[s].reset_allow = hk_dv_cfg::fw_reset_allow;
      committed[s] = null;
    end
    reset();
  endfunction

  // Reset: every table the reset table, no commit, global bits 0.
  function void reset();
    for (int unsigned s = 0; s < MAX_SUB; s++) begin
      shadow[s].reset();
      active[s].reset();
      committed[s] = null;
      prev[s] = null;
      pending[s] = 1'b0;
      done[s] = 1'b0;
      done_unknown[s] = 1'b0;
      wait_now[s] = '{1'b0, 1'b0};
      no_wait[s] = 1'b1;
      wait_before[s] = '{1'b0, 1'b0};
      wait_chg_c[s] = 0;
      ff_found[s] = 1'b0;
      last_ack[s] = 0;
    end
    lock = 1'b0;
    secure_cfg = 1'b0;
    cfg_evt_q.delete();
  endfunction

  // The mask bits that exist: one per fabric manager (num_mgr is NUM_FMGR here: the manager
  // ports and the debug manager, architecture specification "Fabric managers").
  function bit [15:0] mgr_mask();
    return 16'((32'd1 << num_mgr) - 32'd1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------------------------
  // A request of manager mgr taken at subordinate s's firewall input: judged by the table in
  // force. Returns 1 = allowed.
  // perm and proto: the record's fields of a denial (hk_fw_table::verdict_full).
  function bit judge(int unsigned s, bit is_write, int unsigned mgr, bit [63:0] addr, bit [7:0] len,
                     bit [2:0] size, bit [1:0] burst, bit [2:0] prot, bit [5:0] atop,
                     output bit [1:0] cause, output int unsigned region, output bit [2:0] perm,
                     output bit [2:0] proto);
    bit ok;
    ok = active[s].verdict_full(
        addr,
        len,
        size,
        burst,
        mgr,
        prot,
        is_write,
        is_write ? atop : 6'd0,
        cause,
        region,
        perm,
        proto
    );
    n_judged++;
    if (prev[s] != null) begin
      bit [1:0] c2;
      int unsigned r2;
      if (prev[s].verdict(addr, mgr, prot, is_write, is_write ? atop : 6'd0, c2, r2) != ok)
        n_flipped++;
    end
    if (!ok) n_denied++;
    return ok;
  endfunction

  // What the table in force would decide, without counting (stimulus helpers and messages).
  function bit would_allow(int unsigned s, bit is_write, int unsigned mgr, bit [63:0] addr,
                           bit [2:0] prot, bit [5:0] atop);
    bit [1:0] c;
    int unsigned r;
    return active[s].verdict(addr, mgr, prot, is_write, atop, c, r);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Commit point
  // ---------------------------------------------------------------------------------------------
  // The waiting flags of subordinate s changed in cycle c (AR, AW): s_x_valid && !s_x_ready
  // from cycle c on. While a commit waits, the first cycle at or after the latest possible
  // start of the wait (cw_hi + R^2 + 2) without a waiting request is noted.
  function void wait_change(int unsigned s, longint unsigned c, bit ar_wait, bit aw_wait);
    bit nw;
    longint unsigned hi;
    nw = !ar_wait && !aw_wait;
    if (pending[s] && !ff_found[s]) begin
      hi = cw_hi[s] + 64'(n_regions * n_regions + CHECK_LAT);
      if (c > hi && no_wait[s]) begin
        ff_found[s] = 1'b1;
        ff_cycle[s] = hi;
      end else if (c >= hi && nw) begin
        ff_found[s] = 1'b1;
        ff_cycle[s] = c;
      end
    end
    wait_before[s] = wait_now[s];
    wait_chg_c[s] = c;
    wait_now[s][0] = ar_wait;
    wait_now[s][1] = aw_wait;
    no_wait[s] = nw;
  endfunction

  bit ff_found[MAX_SUB];
  longint unsigned ff_cycle[MAX_SUB];

  // hk_fw of subordinate s pulsed commit_ack in cycle c. The commit point is the cycle after
  // the first cycle with commit_req high, the access cycle of the FW_COMMIT write +
  // FW_REGIONS^2 + 3, whatever the traffic (a commit is never starved); with the write's access
  // cycle known to its window [lo, hi] the commit point lies in [lo, hi] + R^2 + 3. Returns ""
  // or what is wrong with the commit point.
  function string commit_ack(int unsigned s, longint unsigned c);
    longint unsigned d;
    longint unsigned lo;
    longint unsigned hi;
    string msg;
    msg = "";
    d   = 64'(n_regions * n_regions) + 64'(CHECK_LAT + ACK_LAT);
    if (!pending[s] || committed[s] == null) begin
      return $sformatf("subordinate %0d: commit point in cycle %0d without a commit", s, c);
    end
    lo = cw_lo[s] + d;
    hi = cw_hi[s] + d;
    if (c < lo || c > hi)
      msg = $sformatf(
          {
            "subordinate %0d: commit point in cycle %0d, not FW_REGIONS^2 + 3 = %0d cycles ",
            "after the FW_COMMIT write's access cycle (cycles %0d..%0d: commit point %0d..%0d)"
          },
          s,
          c,
          d,
          cw_lo[s],
          cw_hi[s],
          lo,
          hi
      );
    prev[s] = active[s];
    active[s] = committed[s];
    committed[s] = null;
    pending[s] = 1'b0;
    done[s] = 1'b1;
    last_ack[s] = c;
    n_commits++;
    if (active[s].overlap_map != '0 || active[s].bad_map != '0) cfg_evt_q.push_back(c);
    return msg;
  endfunction

  // A commit whose commit point is overdue (end of test, or a check while idle): the commit
  // point follows the FW_COMMIT write by FW_REGIONS^2 + 3 cycles whatever the traffic.
  function string commit_overdue(longint unsigned now);
    for (int unsigned s = 0; s < num_sub; s++) begin
      longint unsigned hi;
      if (!pending[s]) continue;
      hi = cw_hi[s] + 64'(n_regions * n_regions) + 64'(CHECK_LAT + ACK_LAT);
      if (now > hi + 4)
        return $sformatf(
            "subordinate %0d: no commit point by cycle %0d, due by cycle %0d (a commit is %s",
            s,
            now,
            hi,
            "never starved by traffic)"
        );
    end
    return "";
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  static function bit in_fw(bit [15:0] a);
    return a >= FW_BASE && a <= FW_END;
  endfunction

  static function bit in_global(bit [15:0] a);
    return {a[15:2], 2'b00} == OFS_GLOBAL || {a[15:2], 2'b00} == OFS_SUMMARY;
  endfunction

  function bit secure_ok(bit [2:0] prot);
    return !secure_cfg || prot[1:0] == 2'b01;
  endfunction

  // Decode of a firewall-block address: subordinate, offset, region (-1: not a region word),
  // word within the region; 0 when the offset is not in the map.
  function bit decode(bit [15:0] a, output int unsigned s, output bit [15:0] ofs, output int r,
                      output int unsigned w);
    s = int'((32'(a) - 32'(FW_BASE)) / 32'(BLK_SIZE));
    ofs = 16'((32'(a) - 32'(FW_BASE)) % 32'(BLK_SIZE));
    ofs[1:0] = 2'b00;
    r = -1;
    w = 0;
    if (s >= num_sub) return 1'b0;
    if (ofs >= OFS_REGION) begin
      int unsigned k;
      k = int'((32'(ofs) - 32'(OFS_REGION)) >> 4);
      if (k >= n_regions) return 1'b0;
      r = int'(k);
      w = int'(((32'(ofs) - 32'(OFS_REGION)) >> 2) & 3);
      return 1'b1;
    end
    case (ofs)
      OFS_CTRL, OFS_COMMIT, OFS_STATUS, OFS_OVERLAP_MAP, OFS_BAD_MAP, OFS_CFG: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function bit [31:0] region_word(hk_fw_table t, int unsigned r, int unsigned w);
    case (w)
      0: return t.base[r];
      1: return t.limit[r];
      // REGION_PERM: RD_MASK at [NUM_FMGR-1:0], WR_MASK at [16 +: NUM_FMGR], other bits 0.
      2: return {t.wr_mask[r] & mgr_mask(), t.rd_mask[r] & mgr_mask()};
      default: return {25'd0, t.adm[r], t.en[r]};
    endcase
  endfunction

  // A commit point in the window of an access at cycles lo..hi: the status it changes is open.
  function bit ack_in(int unsigned s, longint unsigned lo, longint unsigned hi);
    return last_ack[s] != 0 && last_ack[s] >= lo && last_ack[s] <= hi;
  endfunction

  // A read of a's firewall register (or FW_GLOBAL / FW_SUMMARY) in cycles lo..hi.
  function void read(bit [15:0] a, longint unsigned lo, longint unsigned hi, output bit [31:0] data,
                     output bit [31:0] care, output bit slverr);
    int unsigned s;
    bit [15:0] ofs;
    int r;
    int unsigned w;
    data   = '0;
    care   = '1;
    slverr = 1'b0;
    if (in_global(a)) begin
      if ({a[15:2], 2'b00} == OFS_GLOBAL) data = {30'd0, secure_cfg, lock};
      else begin
        for (int unsigned k = 0; k < num_sub; k++) begin
          data[k] = pending[k];
          data[8+k] = active[k].overlap_map != '0;
          data[16+k] = active[k].bad_map != '0;
          if (ack_in(k, lo, hi)) begin
            care[k] = 1'b0;
            care[8+k] = 1'b0;
            care[16+k] = 1'b0;
          end
        end
      end
      return;
    end
    if (!decode(a, s, ofs, r, w)) begin
      slverr = 1'b1;
      return;
    end
    if (r >= 0) begin
      data = region_word(shadow[s], r, w);
      return;
    end
    case (ofs)
      OFS_CTRL: data = {31'd0, shadow[s].default_allow};
      OFS_STATUS: begin
        data[ST_PENDING] = pending[s];
        data[ST_DONE] = done[s];
        data[ST_OVERLAP] = active[s].overlap_map != '0;
        data[ST_BAD] = active[s].bad_map != '0;
        if (ack_in(s, lo, hi)) care[3:0] = 4'b0000;
        if (done_unknown[s]) care[ST_DONE] = 1'b0;
      end
      OFS_OVERLAP_MAP: begin
        data = 32'(active[s].overlap_map);
        if (ack_in(s, lo, hi)) care = '0;
      end
      OFS_BAD_MAP: begin
        data = 32'(active[s].bad_map);
        if (ack_in(s, lo, hi)) care = '0;
      end
      OFS_CFG:  data = {8'd0, 8'(num_mgr), 8'(addr_w), 8'(n_regions)};
      default:  data = '0;  // FW_COMMIT reads 0
    endcase
  endfunction

  // What a read showed: settles COMMIT_DONE where an access window left it open.
  function void observed_read(bit [15:0] a, bit [31:0] obs);
    int unsigned s;
    bit [15:0] ofs;
    int r;
    int unsigned w;
    if (!in_fw(a) || !decode(a, s, ofs, r, w)) return;
    if (ofs == OFS_STATUS && done_unknown[s]) begin
      done[s] = obs[ST_DONE];
      done_unknown[s] = 1'b0;
    end
  endfunction

  function bit [31:0] merge(bit [31:0] old, bit [31:0] d, bit [3:0] strb);
    bit [31:0] m;
    for (int unsigned b = 0; b < 4; b++) m[8*b+:8] = strb[b] ? 8'hFF : 8'h00;
    return (old & ~m) | (d & m);
  endfunction

  // A write in cycles lo..hi with PPROT prot. slverr: the expected PSLVERR; unknown: 1 when a
  // commit point in the window leaves it open (observed_write then settles it).
  function void write(bit [15:0] a, bit [31:0] d, bit [3:0] strb, bit [2:0] prot,
                      longint unsigned lo, longint unsigned hi, output bit slverr,
                      output bit unknown);
    int unsigned s;
    bit [15:0] ofs;
    int r;
    int unsigned w;
    slverr = 1'b0;
    unknown = 1'b0;
    pend_valid = 1'b0;
    if (in_global(a)) begin
      if ({a[15:2], 2'b00} != OFS_GLOBAL) return;  // FW_SUMMARY is read-only
      if (lock || !secure_ok(prot)) begin
        slverr = 1'b1;
        return;
      end
      if (strb[0]) begin
        lock = lock | d[0];
        secure_cfg = secure_cfg | d[1];
      end
      return;
    end
    if (!decode(a, s, ofs, r, w)) begin
      slverr = 1'b1;
      return;
    end
    if (!secure_ok(prot)) begin
      slverr = 1'b1;
      return;
    end
    if (ofs == OFS_STATUS) begin
      if (strb[0] && d[ST_DONE]) begin
        // A commit point in the window sets the bit in the same cycle or later: open.
        if (ack_in(s, lo, hi)) done_unknown[s] = 1'b1;
        else done[s] = 1'b0;
      end
      return;
    end
    if (ofs == OFS_OVERLAP_MAP || ofs == OFS_BAD_MAP || ofs == OFS_CFG) return;
    // Configuration: FW_CTRL, FW_COMMIT, region words.
    if (lock) begin
      slverr = 1'b1;
      return;
    end
    if (pending[s]) begin
      slverr = 1'b1;
      return;
    end
    if (ack_in(s, lo, hi)) begin
      // The commit point ended PENDING inside the window: the write may have been refused.
      unknown = 1'b1;
      pend_valid = 1'b1;
      pend_s = s;
    end
    apply_cfg(s, ofs, r, w, d, strb, lo, hi);
  endfunction

  // The pending write of an open PSLVERR, applied tentatively (undone when it was refused).
  bit pend_valid;
  int unsigned pend_s;

  function void apply_cfg(int unsigned s, bit [15:0] ofs, int r, int unsigned w, bit [31:0] d,
                          bit [3:0] strb, longint unsigned lo, longint unsigned hi);
    if (r >= 0) begin
      bit [31:0] v;
      v = merge(region_word(shadow[s], r, w), d, strb);
      case (w)
        0: shadow[s].base[r] = v;
        1: shadow[s].limit[r] = v;
        2: begin
          shadow[s].rd_mask[r] = v[15:0] & mgr_mask();
          shadow[s].wr_mask[r] = v[31:16] & mgr_mask();
        end
        default: begin
          shadow[s].en[r]  = v[0];
          shadow[s].adm[r] = v[6:1];
        end
      endcase
      return;
    end
    case (ofs)
      OFS_CTRL: if (strb[0]) shadow[s].default_allow = d[0];
      OFS_COMMIT: begin
        if (strb[0] && d[0]) begin
          pending[s] = 1'b1;
          committed[s] = shadow[s].load();
          cw_lo[s] = lo;
          cw_hi[s] = hi;
          ff_found[s] = 1'b0;
        end
      end
      default:  ;
    endcase
  endfunction

  // PSLVERR of a write the model left open: a refused write is undone (only a write to the
  // shadow table or FW_COMMIT right at a commit point can be open, and the model applied it).
  bit [31:0] undo_dummy;
  function void observed_write(bit slverr);
    // The tentative application cannot be undone field by field without a copy; the write
    // paths that leave PSLVERR open are those in which a commit point ends PENDING during
    // the access, and the tests never write the shadow table then. An accepted write is
    // already applied.
    if (pend_valid && slverr) begin
      $error("hk_fw_model: a shadow write at a commit point was refused; the model applied it");
    end
    pend_valid = 1'b0;
  endfunction

  static function string reg_name(bit [15:0] a);
    bit [15:0] ofs;
    int unsigned s;
    if (in_global(a)) return ({a[15:2], 2'b00} == OFS_GLOBAL) ? "FW_GLOBAL" : "FW_SUMMARY";
    s = int'((32'(a) - 32'(FW_BASE)) / 32'(BLK_SIZE));
    ofs = 16'((32'(a) - 32'(FW_BASE)) % 32'(BLK_SIZE));
    ofs[1:0] = 2'b00;
    if (ofs >= OFS_REGION) begin
      string w[4] = '{"BASE", "LIMIT", "PERM", "CTRL"};
      return $sformatf(
          "FW%0d REGION_%s_%0d", s, w[((ofs-OFS_REGION)>>2)&3], (ofs - OFS_REGION) >> 4
      );
    end
    case (ofs)
      OFS_CTRL: return $sformatf("FW%0d FW_CTRL", s);
      OFS_COMMIT: return $sformatf("FW%0d FW_COMMIT", s);
      OFS_STATUS: return $sformatf("FW%0d FW_STATUS", s);
      OFS_OVERLAP_MAP: return $sformatf("FW%0d FW_OVERLAP_MAP", s);
      OFS_BAD_MAP: return $sformatf("FW%0d FW_BAD_MAP", s);
      OFS_CFG: return $sformatf("FW%0d FW_CFG", s);
      default: return $sformatf("FW%0d offset 0x%03h", s, ofs);
    endcase
  endfunction
endclass
