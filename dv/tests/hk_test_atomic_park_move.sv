// Hickory-AXI test atomic_park_move: an atomic whose snapshot holds an exclusive read parked in
// the exclusive monitor waits, after that read's forward, for the read's last R beat (atomic
// engine page, "Read-modify-write sequence", step 2 "Take", and "Address-range hazard lock",
// older traffic; exclusive monitor page, "Exclusive read"; subordinate node page, "Ordering
// rules of the node"). At the first synchronous fabric-width subordinate with the crossbar's
// exclusive monitor and atomic engine (smartnic-main S4, bringup-min S0), 24 rounds, each on a
// 128-byte block (two 64-byte lines) of its region:
// 1. manager A (M0) writes a pattern P into the block (responses after 0 to 4 cycles);
// 2. with writes answered after 150 to 250 cycles and reads after 100 to 200 (drawn per round),
//    A writes W into the block, every byte different from P's;
// 3. once W's AW has reached the subordinate (W is in the node's tracker), manager B (M1) reads
//    1 to 128 bytes inside the block exclusively (XR: a power of two, aligned, 1 to 16 beats):
//    it waits in the monitor's park until W has had its B;
// 4. once the reference monitor shows XR in the park, manager C (M2; bringup-min: M0 with an
//    atomic ID) sends an atomic whose read bytes overlap XR's: AtomicLoad (ADD, or another
//    operation), AtomicSwap, AtomicCompare (matching W's bytes in half of its rounds) or
//    AtomicStore, of 1, 2, 4 or 8 bytes; its snapshot holds XR's park entry;
// 5. W's B; XR is forwarded, and its tracker entry replaces the park bit in the snapshot.
// In every third round W writes only one line of the block, XR reads the whole block and the
// atomic lies in the other line: XR's park entry is then the atomic's only older overlapping
// transaction.
// Checks, at the subordinate port (fabric IDs: the engine's read carries the atomic's, with
// the write-table bit; architecture specification, "IDs") and against values the test wrote:
// (a) XR's AR reaches the subordinate after W's B there;
// (b) the atomic's AR reaches the subordinate after XR's last R beat there;
// (c) XR returns W's bytes where W wrote and P's elsewhere, never the atomic's result, and the
//     atomic's original value (AtomicLoad, AtomicSwap, AtomicCompare) is those bytes too;
// (d) a read-back shows the block's bytes outside the atomic's as W and P left them.
// A round is a race when XR was still in the park at the atomic's AW handshake at the manager
// port, reached the subordinate at least TAKE_MARGIN cycles after that handshake (after the
// atomic's take) and before the atomic's read; at least three quarters of the rounds must be
// races. The scoreboard and the reference model check every response, the atomic's result and
// the memory.
class hk_test_atomic_park_move extends hk_test_exlive_base;
  localparam int unsigned BLOCK = 128;
  localparam int unsigned LINE = 64;
  localparam bit [63:0] AREA_OFF = 64'h8000;
  localparam int unsigned AREA_BLOCKS = 256;
  // The atomic's take follows its AW handshake at the manager port after the AW path to the
  // node (4 cycles at a synchronous fabric-width port without contention: architecture
  // specification, "Transaction path and latency") and the reservation cycle; 16 cycles cover
  // that with room.
  localparam int unsigned TAKE_MARGIN = 16;
  localparam int unsigned WAIT_LIMIT = 400;

  int s;
  bit [63:0] base;
  int unsigned wm;
  int unsigned xm;
  int unsigned am;
  bit [15:0] xid;
  int unsigned n_rounds;
  int unsigned n_done;
  int unsigned n_race;
  int unsigned n_split;
  int unsigned n_split_race;
  int unsigned n_orig_checked;
  // Over the races: cycles from XR's last R beat to the atomic's AR at the subordinate, and
  // from the atomic's AW handshake at the manager port to XR's AR at the subordinate.
  longint unsigned gap_min;
  longint unsigned gap_max;
  longint unsigned park_min;
  longint unsigned park_max;

  function new();
    super.new("atomic_park_move");
    n_rounds   = 24;
    max_cycles = 200_000;
    gap_min    = '1;
    park_min   = '1;
  endfunction

  // ------------------------------------------------------------------------------------------
  // The subordinate port (handshakes recorded by the base's watch_sub_port while a round runs)
  // ------------------------------------------------------------------------------------------
  // Fields of a fabric ID {manager index, write-table bit, rid}.
  function int unsigned fid_mgr(bit [15:0] f);
    return int'(32'(f) >> (hk_dv_cfg::rid_w + 1));
  endfunction

  function bit fid_wbit(bit [15:0] f);
    return f[hk_dv_cfg::rid_w];
  endfunction

  // The first event of q with fabric ID f at or after cycle c0: its cycle, or 0.
  function longint unsigned first_of(sub_ev_t q[$], bit [15:0] f, longint unsigned c0);
    foreach (q[i]) if (q[i].id == f && q[i].c >= c0) return q[i].c;
    return 0;
  endfunction

  // The first event of q of manager m with write-table bit wb: its index, or -1.
  function int first_mgr(sub_ev_t q[$], int unsigned m, bit wb);
    foreach (q[i]) if (fid_mgr(q[i].id) == m && fid_wbit(q[i].id) == wb) return i;
    return -1;
  endfunction

  // ------------------------------------------------------------------------------------------
  // The reference monitor's park
  // ------------------------------------------------------------------------------------------
  // XR's park entry (the exclusive read of manager xm with ID xid), or null.
  function hk_excl_ref_rd xr_entry();
    hk_excl_ref x;
    x = ref_monitor(s);
    if (x == null) return null;
    foreach (x.park[e])
    if (x.park[e].x && x.park[e].mgr == xm && x.park[e].mid == xid) return x.park[e];
    return null;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Bytes
  // ------------------------------------------------------------------------------------------
  // Sets the byte at a of write t (full-width INCR from an aligned start) to v.
  function void set_wbyte(hk_axi_txn t, bit [63:0] a, bit [7:0] v);
    int unsigned bb;
    int unsigned b;
    bit [511:0] d;
    bb = hk_dv_cfg::mgr_bytes(t.port);
    b = int'((a - (t.addr & ~64'(bb - 1))) / 64'(bb));
    d = t.data[b];
    d[8*int'(a%64'(bb))+:8] = v;
    t.data[b] = d;
  endfunction

  // The byte at a as the test left the block: W's where W wrote it, else P's.
  function bit [7:0] exp_byte(hk_axi_txn p, hk_axi_txn w, bit [63:0] a);
    int v;
    v = wbyte_of(w, a);
    if (v < 0) v = wbyte_of(p, a);
    return 8'(v);
  endfunction

  // Reports, in round r, that what returned got at a where the test wrote want; 1 if so.
  function bit byte_differs(int unsigned r, string what, bit [63:0] a, bit [7:0] got,
                            bit [7:0] want);
    if (got == want) return 1'b0;
    error(
        $sformatf(
        "round %0d: %s 0x%02h at 0x%0h, the data written before it is 0x%02h", r, what, got, a, want
        ));
    return 1'b1;
  endfunction

  // The byte at a as aligned INCR read rd (any size) returned it.
  function bit [7:0] rd_byte(hk_axi_txn rd, bit [63:0] a);
    int unsigned bb;
    int unsigned k;
    bb = hk_dv_cfg::mgr_bytes(rd.port);
    k  = int'((a - rd.addr) >> rd.size);
    if (k >= rd.data.size()) return 8'h00;
    return rd.data[k][8*int'(a%64'(bb))+:8];
  endfunction

  // ------------------------------------------------------------------------------------------
  // Rounds
  // ------------------------------------------------------------------------------------------
  // The atomic kind of round r: AtomicLoad ADD, AtomicSwap, AtomicCompare, then AtomicLoad with
  // another operation or AtomicStore; endianness drawn.
  function bit [5:0] round_atop(int unsigned r);
    bit e;
    e = 1'($urandom);
    case (r % 4)
      0: return {2'b10, e, 3'd0};
      1: return ATOP_SWAP;
      2: return ATOP_COMPARE;
      default: return {chance(50) ? 2'b10 : 2'b01, e, 3'(urange(1, 7))};
    endcase
  endfunction

  task one_round(int unsigned r);
    bit split;
    bit [63:0] blk;
    bit [63:0] c;
    bit [63:0] xa;
    bit [5:0] atop;
    int unsigned bb;
    int unsigned lw;
    int unsigned la;
    int unsigned ib;
    int unsigned ob;
    int unsigned xn;
    int unsigned xsz;
    int unsigned lg;
    int unsigned lo;
    int unsigned hi;
    int unsigned blat;
    int unsigned rlat;
    int id;
    int k;
    bit ok;
    bit parked_at_aw;
    bit race;
    bit [15:0] xr_fid;
    bit [15:0] w_fid;
    longint unsigned t_parked;
    longint unsigned w_aw_c;
    longint unsigned w_b_c;
    longint unsigned xr_ar_c;
    longint unsigned xr_rl_c;
    longint unsigned at_ar_c;
    hk_axi_txn p;
    hk_axi_txn w;
    hk_axi_txn xr;
    hk_axi_txn at;
    hk_axi_txn rb;
    hk_excl_ref_rd e;
    string line;
    string mode;
    split = (r % 3) == 2;
    if (split) mode = " (W on the other line)";
    else mode = "";
    bb  = hk_dv_cfg::mgr_bytes(wm);
    blk = base + AREA_OFF + 64'(BLOCK) * 64'($urandom % AREA_BLOCKS);
    // 1. The pattern.
    sub_latency(s, 0, 4, 0, 4);
    p = incr_txn(wm, 1'b1, blk, BLOCK / bb, plain_id(wm));
    fill_wdata(p, 100);
    send_wait(p);
    if (!p.done) return;
    // The atomic: kind, size, container c inside the block (split rounds: in the line W does
    // not write), its read bytes [c, c + ib).
    atop = round_atop(r);
    ib   = 1 << urange(0, 3);
    ob   = (atop == ATOP_COMPARE) ? 2 * ib : ib;
    lw   = $urandom % 2;
    la   = (lw == 0) ? LINE : 0;
    if (split) c = blk + 64'(la + urange(0, LINE - 1));
    else c = blk + 64'(urange(0, BLOCK - 1));
    c = c & ~64'(ob - 1);
    // XR: split rounds the whole block; otherwise 2^lg bytes containing a byte of the
    // atomic's read bytes, in beats of 2^xsz bytes (at most 16 beats, at most the bus width).
    if (split) lg = $clog2(BLOCK);
    else lg = urange(0, $clog2(BLOCK));
    xn  = 1 << lg;
    lo  = (lg > 4) ? lg - 4 : 0;
    hi  = (lg < max_size(xm)) ? lg : max_size(xm);
    xsz = urange(lo, hi);
    xa  = (c + 64'(urange(0, ib - 1))) & ~64'(xn - 1);
    if (split) xa = blk;
    // 2. W, slow responses from here on.
    blat = urange(150, 250);
    rlat = urange(100, 200);
    sub_latency(s, rlat, rlat, blat, blat);
    if (split) w = incr_txn(wm, 1'b1, blk + 64'(LINE * lw), LINE / bb, plain_id(wm));
    else w = incr_txn(wm, 1'b1, blk, BLOCK / bb, plain_id(wm));
    fill_wdata(w, 100);
    for (int unsigned i = 0; i < BLOCK; i++) begin
      bit [63:0] a;
      a = blk + 64'(i);
      if (wbyte_of(w, a) >= 0) set_wbyte(w, a, 8'(wbyte_of(p, a)) ^ 8'(urange(1, 255)));
    end
    wait_atom_id(am, id);
    if (id < 0) begin
      error("no atomic ID became free");
      return;
    end
    at = atomic_at(am, c, atop, ob, 16'(id));
    if (atop == ATOP_COMPARE && ((r / 4) % 2 == 0)) begin
      bit [7:0] v[$];
      for (int unsigned i = 0; i < ib; i++) v.push_back(exp_byte(p, w, c + 64'(i)));
      set_compare_value(at, v);
    end
    xr = excl_read_at(xm, xa, xid, int'(xsz), xn >> xsz);
    clear_sub_log();
    sub_watch_on = 1'b1;
    env.send(w);
    for (int unsigned n = 0; n < WAIT_LIMIT && first_mgr(sub_aw, wm, 1'b1) < 0; n++) wait_cycles(1);
    k = first_mgr(sub_aw, wm, 1'b1);
    if (k < 0) begin
      error($sformatf("round %0d: W's AW did not reach subordinate %0d", r, s));
      return;
    end
    w_aw_c = sub_aw[k].c;
    w_fid  = sub_aw[k].id;
    // 3. XR, behind W.
    wait_cycles(urange(0, 8));
    env.send(xr);
    e = null;
    for (int unsigned n = 0; n < WAIT_LIMIT && e == null; n++) begin
      wait_cycles(1);
      e = xr_entry();
    end
    if (e == null) begin
      error($sformatf("round %0d: XR never entered the exclusive monitor's park: %s", r, xr.sprint()
            ));
      return;
    end
    t_parked = hk_dv_cfg::cycle();
    xr_fid   = e.fid;
    // 4. The atomic, while XR waits in the park.
    wait_cycles(urange(0, 24));
    atom_busy[am][16'(id)] = at;
    env.send(at);
    for (int unsigned n = 0; n < WAIT_LIMIT && at.t_req == 0; n++) wait_cycles(1);
    e = xr_entry();
    parked_at_aw = at.t_req != 0 && e != null && !e.fwd && first_of(sub_ar, xr_fid, 0) == 0;
    // 5. W's B, XR's forward and data, the atomic's read.
    env.mgr[xm].wait_done(xr, ok, 20000);
    if (!ok) error($sformatf("round %0d: no response: %s", r, xr.sprint()));
    env.mgr[am].wait_done(at, ok, 20000);
    if (!ok) error($sformatf("round %0d: no response: %s", r, at.sprint()));
    env.mgr[wm].wait_done(w, ok, 20000);
    if (!ok) error($sformatf("round %0d: no response: %s", r, w.sprint()));
    sub_watch_on = 1'b0;
    n_done++;
    if (split) n_split++;
    w_b_c = first_of(sub_b, w_fid, w_aw_c);
    xr_ar_c = first_of(sub_ar, xr_fid, 0);
    xr_rl_c = (xr_ar_c != 0) ? first_of(sub_rl, xr_fid, xr_ar_c) : 0;
    k = first_mgr(sub_ar, am, 1'b1);
    at_ar_c = (k >= 0) ? sub_ar[k].c : 0;
    if (w_b_c == 0 || xr_ar_c == 0 || xr_rl_c == 0 || at_ar_c == 0) begin
      error($sformatf(
            "round %0d: missing at the subordinate: W's B %0d, XR's AR %0d, %s %0d, %s %0d",
            r,
            w_b_c,
            xr_ar_c,
            "XR's last R beat",
            xr_rl_c,
            "the atomic's AR",
            at_ar_c
            ));
      return;
    end
    // (a) XR waited in the park for W's B (W was in the tracker when XR arrived: its AW had
    // reached the subordinate before XR was sent, and its B came after XR was seen parked).
    if (t_parked < w_b_c && xr_ar_c <= w_b_c)
      error($sformatf(
            "round %0d: XR's AR reached the subordinate at cycle %0d, %s at %0d",
            r,
            xr_ar_c,
            "not after the B of the older overlapping write W",
            w_b_c
            ));
    // (b) The atomic's read after XR's last R beat.
    if (at_ar_c <= xr_rl_c)
      error($sformatf(
            "round %0d: the %s's read reached the subordinate at cycle %0d, %s (AR at %0d) at %0d",
            r,
            hk_atomic_model::name(
                atop
            ),
            at_ar_c,
            "not after the last R beat of the older XR",
            xr_ar_c,
            xr_rl_c
            ));
    race = parked_at_aw && xr_ar_c >= at.t_req + 64'(TAKE_MARGIN) && xr_ar_c < at_ar_c;
    if (race) begin
      n_race++;
      if (split) n_split_race++;
      if (at_ar_c - xr_rl_c < gap_min) gap_min = at_ar_c - xr_rl_c;
      if (at_ar_c - xr_rl_c > gap_max) gap_max = at_ar_c - xr_rl_c;
      if (xr_ar_c - at.t_req < park_min) park_min = xr_ar_c - at.t_req;
      if (xr_ar_c - at.t_req > park_max) park_max = xr_ar_c - at.t_req;
    end
    // (A $display whose format is a concatenation prints nothing in Verilator 5.052.)
    line = $sformatf(
        {
          "HK_INFO %s: round %0d%s: %s %0d bytes at 0x%0h, XR %0d bytes at 0x%0h (%0d-byte",
          " beats); latency R %0d B %0d; W AW %0d B %0d; atomic AW %0d; XR AR %0d last R",
          " %0d; atomic AR %0d; race %0d"
        },
        name,
        r,
        mode,
        hk_atomic_model::name(
            atop
        ),
        ib,
        c,
        xn,
        xa,
        1 << xsz,
        rlat,
        blat,
        w_aw_c,
        w_b_c,
        at.t_req,
        xr_ar_c,
        xr_rl_c,
        at_ar_c,
        race
    );
    $display("%s", line);
    // (c) XR's data and the atomic's original value: the bytes W and P left.
    if (xr.done) begin
      for (int unsigned i = 0; i < xn; i++) begin
        bit [63:0] a;
        a = xa + 64'(i);
        if (byte_differs(r, "XR returned", a, rd_byte(xr, a), exp_byte(p, w, a))) break;
      end
    end
    if (at.done && hk_atomic_model::returns_data(atop)) begin
      if (at.rdata.size() == 0) begin
        error($sformatf("round %0d: the %s returned no data", r, hk_atomic_model::name(atop)));
      end else begin
        int unsigned abb;
        abb = hk_dv_cfg::mgr_bytes(am);
        for (int unsigned i = 0; i < ib; i++) begin
          bit [63:0] a;
          bit [ 7:0] v;
          a = c + 64'(i);
          v = at.rdata[0][8*int'(a%64'(abb))+:8];
          if (byte_differs(
                  r,
                  {
                    "the", hk_atomic_model::name(atop), " returned original"
                  },
                  a,
                  v,
                  exp_byte(
                      p, w, a)
              ))
            break;
        end
        n_orig_checked++;
      end
    end
    // (d) The read-back: the bytes outside the atomic's as written (the atomic's bytes are the
    // model's to check).
    sub_latency(s, 0, 4, 0, 4);
    rb = incr_txn(wm, 1'b0, blk, BLOCK / bb, plain_id(wm));
    send_wait(rb);
    if (rb.done) begin
      for (int unsigned i = 0; i < BLOCK; i++) begin
        bit [63:0] a;
        a = blk + 64'(i);
        if (a >= c && a < c + 64'(ib)) continue;
        if (byte_differs(
                r,
                "the read-back (outside the atomic) returned",
                a,
                byte_of(
                    rb, a
                ),
                exp_byte(
                    p, w, a)
            ))
          break;
      end
    end
  endtask

  virtual task body();
    if (!need_fabric_units()) return;
    s = liveness_sub(AREA_OFF + 64'(BLOCK * AREA_BLOCKS), base);
    if (s < 0) return;
    if (hk_dv_cfg::num_mgr < 2) begin
      error("needs two managers");
      return;
    end
    if (!fid_has_wbit()) begin
      error("the fabric ID has no write-table bit: the engine's read cannot be told from XR");
      return;
    end
    wm  = 0;
    xm  = 1;
    am  = (hk_dv_cfg::num_mgr > 2) ? 2 : 0;
    xid = plain_id(xm);
    if (hk_dv_cfg::mgr_bytes(
            wm
        ) != hk_dv_cfg::data_w / 8 || hk_dv_cfg::mgr_bytes(
            xm
        ) != hk_dv_cfg::data_w / 8 || hk_dv_cfg::mgr_bytes(
            am
        ) != hk_dv_cfg::data_w / 8) begin
      error("managers 0, 1 and the atomic's manager must be at the fabric width");
      return;
    end
    $display("HK_INFO %s: subordinate %0d, W from M%0d, XR from M%0d (ID %0d), atomics from M%0d",
             name, s, wm, xm, xid, am);
    fork
      watch_sub_port(s);
    join_none
    for (int unsigned r = 0; r < n_rounds; r++) one_round(r);
    if (n_done < n_rounds) error($sformatf("%0d of %0d rounds completed", n_done, n_rounds));
    if (4 * n_race < 3 * n_rounds)
      error($sformatf(
            "the atomic met XR in the park in %0d of %0d rounds (at least 3/4 required)",
            n_race,
            n_rounds
            ));
  endtask

  virtual function void report();
    string line;
    $display("HK_INFO %s: races %0d of %0d rounds (%0d of %0d with W on the other line)", name,
             n_race, n_rounds, n_split_race, n_split);
    if (n_race > 0) begin
      line = $sformatf(
          {
            "HK_INFO %s: in the races XR reached the subordinate %0d to %0d cycles after the",
            " atomic's AW; the atomic's read followed XR's last R beat by %0d to %0d cycles;",
            " original values checked in %0d rounds"
          },
          name,
          park_min,
          park_max,
          gap_min,
          gap_max,
          n_orig_checked
      );
      $display("%s", line);
    end
    report_exatom();
  endfunction
endclass
