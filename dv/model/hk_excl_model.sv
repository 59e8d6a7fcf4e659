// Hickory-AXI reference model: the exclusive-access state of a subordinate with its own
// exclusive monitor (HK_SUB_NATIVE_EXCL), written from the AMBA AXI protocol specification,
// chapter "Exclusive accesses": the rules of the subordinate agent (hk_axi_sub_exatom) predicted
// from the subordinate port: one monitor per AXI ID at the port, set by an exclusive read at its
// AR handshake, checked by an exclusive write at its AW handshake (same address, size and
// length), cleared by every performed write whose footprint overlaps it, at its AW handshake.
// Events come in the order the scoreboard receives them from the subordinate port's monitor
// (reads at their AR handshake, writes at their last W beat, never before their AW), while a
// write acts at its AW handshake; so the state is kept as intervals in cycles (a monitor set in
// cycle f and cleared in cycle t is valid for an AW in cycles f+1 .. t; an AW is handled before
// an AR of the same cycle), and a write reported late still closes exactly the intervals it
// closed. The crossbar's own exclusive monitor (a subordinate without native exclusives) is
// modelled by hk_excl_ref at the unit's order points; this class gives it the footprint and
// legality rules it shares.
class hk_excl_model;
  typedef struct {
    longint unsigned from;  // set in this cycle
    longint unsigned upto;  // cleared in this cycle (valid while open)
    bit open;
    bit [63:0] addr;
    bit [2:0] size;
    bit [7:0] len;
    bit [63:0] lo;
    bit [63:0] hi;
  } iv_t;
  localparam int unsigned KEEP = 8;  // intervals kept per key

  int unsigned sub;
  bit native;
  int unsigned n_mon;

  // Native: intervals per fabric ID.
  iv_t ivs[int unsigned][$];
  longint unsigned n_set;
  longint unsigned n_clear;

  function new(int unsigned sub, bit native, int unsigned n_mon);
    this.sub = sub;
    this.native = native;
    this.n_mon = (n_mon == 0) ? 1 : n_mon;
    reset();
  endfunction

  // Footprint of a burst: first and last byte it may address (the exclusive monitor's unit
  // page, "Writes and overlap").
  static function void footprint(bit [63:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                                 output bit [63:0] lo, output bit [63:0] hi);
    bit [63:0] nb;
    bit [63:0] total;
    nb = 64'd1 << size;
    total = nb * (64'(len) + 64'd1);
    if (burst == 2'b00) begin
      lo = addr & ~(nb - 64'd1);
      hi = lo + nb - 64'd1;
    end else if (burst == 2'b10) begin
      lo = addr & ~(total - 64'd1);
      hi = lo + total - 64'd1;
    end else begin
      lo = addr & ~(nb - 64'd1);
      hi = lo + total - 64'd1;
    end
  endfunction

  // AMBA AXI rules for an exclusive access: total bytes a power of two up to 128, 1, 2, 4, 8
  // or 16 beats, address aligned to the total, no FIXED burst of more than one beat.
  static function bit excl_legal(hk_axi_txn t);
    int unsigned nb;
    int unsigned total;
    nb = int'(t.len) + 1;
    total = nb << t.size;
    if (nb != 1 && nb != 2 && nb != 4 && nb != 8 && nb != 16) return 1'b0;
    if (total > 128 || (total & (total - 1)) != 0) return 1'b0;
    if ((t.addr & 64'(total - 1)) != 0) return 1'b0;
    if (t.burst == 2'b00 && nb > 1) return 1'b0;
    return 1'b1;
  endfunction

  function void reset();
    ivs.delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Native
  // ---------------------------------------------------------------------------------------------
  // An exclusive read of fabric ID k reached the subordinate in cycle c: a new exclusive read of
  // the same ID moves its monitor.
  function void excl_read(int unsigned k, hk_axi_txn t, longint unsigned c);
    iv_t v;
    n_set++;
    if (ivs.exists(k)) begin
      foreach (ivs[k][i]) begin
        if (ivs[k][i].from < c && (ivs[k][i].open || ivs[k][i].upto > c)) begin
          ivs[k][i].open = 1'b0;
          ivs[k][i].upto = c;
        end
      end
    end
    v.from = c;
    v.upto = 0;
    v.open = 1'b1;
    v.addr = t.addr;
    v.size = t.size;
    v.len  = t.len;
    footprint(t.addr, t.len, t.size, t.burst, v.lo, v.hi);
    ivs[k].push_back(v);
    while (ivs[k].size() > KEEP) void'(ivs[k].pop_front());
  endfunction

  // The monitor of fabric ID k is valid for an AW of t in cycle c with the same address, size
  // and length.
  function bit native_pass(int unsigned k, hk_axi_txn t, longint unsigned c);
    if (!ivs.exists(k)) return 1'b0;
    foreach (ivs[k][i]) begin
      iv_t v;
      v = ivs[k][i];
      if (v.addr != t.addr || v.size != t.size || v.len != t.len) continue;
      if (v.from < c && (v.open || v.upto >= c)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A performed write t with its AW in cycle c clears every native monitor it overlaps.
  function void native_write(hk_axi_txn t, longint unsigned c);
    bit [63:0] lo;
    bit [63:0] hi;
    footprint(t.addr, t.len, t.size, t.burst, lo, hi);
    foreach (ivs[k]) begin
      foreach (ivs[k][i]) begin
        if (ivs[k][i].from < c && (ivs[k][i].open || ivs[k][i].upto > c) && lo <= ivs[k][i].hi &&
            ivs[k][i].lo <= hi) begin
          ivs[k][i].open = 1'b0;
          ivs[k][i].upto = c;
          n_clear++;
        end
      end
    end
  endfunction

endclass
