// Hickory-AXI reference model: the exclusive-access state of one subordinate, written from the
// AMBA AXI protocol specification, chapter "Exclusive accesses", and the exclusive monitor's
// unit page. Two kinds:
// - native (the subordinate has its own monitor, HK_SUB_NATIVE_EXCL): the rules of the
//   subordinate agent (hk_axi_sub_exatom) predicted from the subordinate port: one monitor per
//   AXI ID at the port, set by an exclusive read at its AR handshake, checked by an exclusive
//   write at its AW handshake (same address, size and length), cleared by every performed write
//   whose footprint overlaps it, at its AW handshake;
// - fabric (the crossbar's exclusive monitor stands in front of the subordinate; its unit
//   page, "Exclusive monitor"): HK_EXCL_MONITORS monitors keyed by {manager index, manager ID}.
//   A legal exclusive read arms, at its AR, the valid monitor of its key, else the
//   lowest-numbered invalid one, else the one at a round-robin replacement pointer (which then
//   advances by one); an error response on its R beats clears that monitor again. An exclusive
//   write passes only while its key's monitor is valid with the same start address and number
//   of bytes; a passing exclusive write and every other forwarded write clear each monitor whose
//   range their footprint overlaps; a failing exclusive write clears nothing (it reaches the
//   subordinate with every strobe 0).
// Order. Native: events come in the order the scoreboard receives them from the subordinate
// port's monitor (reads at their AR handshake, writes at their last W beat, never before their
// AW), while a write acts at its AW handshake; so the state is kept as intervals in cycles (a
// monitor set in cycle f and cleared in cycle t is valid for an AW in cycles f+1 .. t; an AW is
// handled before an AR of the same cycle), and a write reported late still closes exactly the
// intervals it closed. Fabric: the monitor forwards an exclusive read only when no write is in
// flight below it and an exclusive write only when no write is in flight, so the order at the
// subordinate port is its order and the scoreboard receives the events in that order; the
// fabric monitors are kept as the unit's slots, in that order.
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
  // Fabric: the monitors, and the replacement pointer.
  bit f_v[];
  int unsigned f_key[];
  bit [63:0] f_start[];
  bit [63:0] f_end[];
  int unsigned f_ptr;

  longint unsigned n_set;
  longint unsigned n_clear;
  longint unsigned n_evict;
  bit debug;  // +HK_EXCL_DEBUG: one line per fabric monitor event

  function new(int unsigned sub, bit native, int unsigned n_mon);
    this.sub = sub;
    this.native = native;
    this.n_mon = (n_mon == 0) ? 1 : n_mon;
    debug = $test$plusargs("HK_EXCL_DEBUG");
    f_v = new[this.n_mon];
    f_key = new[this.n_mon];
    f_start = new[this.n_mon];
    f_end = new[this.n_mon];
    reset();
  endfunction

  static function int unsigned fab_key(int unsigned mgr, bit [15:0] id);
    return (mgr << 16) | int'(id);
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
    foreach (f_v[i]) f_v[i] = 1'b0;
    f_ptr = 0;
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

  // ---------------------------------------------------------------------------------------------
  // Fabric
  // ---------------------------------------------------------------------------------------------
  // A legal exclusive read of key k arms a monitor; returns its index (-1: not legal, nothing
  // armed).
  function int fab_arm(int unsigned k, hk_axi_txn t);
    int slot;
    if (!excl_legal(t)) return -1;
    n_set++;
    slot = -1;
    foreach (f_v[i]) if (slot < 0 && f_v[i] && f_key[i] == k) slot = i;
    foreach (f_v[i]) if (slot < 0 && !f_v[i]) slot = i;
    if (slot < 0) begin
      slot  = int'(f_ptr);
      f_ptr = (f_ptr + 1) % n_mon;
      n_evict++;
    end
    f_v[slot] = 1'b1;
    f_key[slot] = k;
    f_start[slot] = t.addr;
    f_end[slot] = t.addr + (64'(t.len) + 64'd1 << t.size) - 64'd1;
    if (debug)
      $display(
          "HK_EXCL %0d sub %0d arm key 0x%0h slot %0d [0x%0h, 0x%0h] ptr %0d",
          hk_dv_cfg::cycle(),
          sub,
          k,
          slot,
          f_start[slot],
          f_end[slot],
          f_ptr
      );
    return slot;
  endfunction

  // An error response to the exclusive read of key k: the monitor it armed is cleared.
  function void fab_read_error(int unsigned k);
    if (debug) $display("HK_EXCL %0d sub %0d read error key 0x%0h", hk_dv_cfg::cycle(), sub, k);
    foreach (f_v[i]) if (f_v[i] && f_key[i] == k) f_v[i] = 1'b0;
  endfunction

  // Decision on an exclusive write of key k.
  function bit fab_pass(int unsigned k, hk_axi_txn t);
    bit [63:0] e;
    if (!excl_legal(t)) return 1'b0;
    e = t.addr + (64'(t.len) + 64'd1 << t.size) - 64'd1;
    foreach (f_v[i]) begin
      if (f_v[i] && f_key[i] == k && f_start[i] == t.addr && f_end[i] == e) begin
        if (debug)
          $display("HK_EXCL %0d sub %0d pass key 0x%0h slot %0d", hk_dv_cfg::cycle(), sub, k, i);
        return 1'b1;
      end
    end
    if (debug)
      $display("HK_EXCL %0d sub %0d fail key 0x%0h addr 0x%0h", hk_dv_cfg::cycle(), sub, k, t.addr);
    return 1'b0;
  endfunction

  // A forwarded write (not a failing exclusive one) clears every monitor it overlaps: t is the
  // write as it passes the monitor (the fabric request).
  function void fab_write(hk_axi_txn t);
    bit [63:0] lo;
    bit [63:0] hi;
    footprint(t.addr, t.len, t.size, t.burst, lo, hi);
    fab_clear(lo, hi, t.t_req);
  endfunction

  // The clear of a forwarded write whose footprint (the fabric request's) is [lo, hi]; c is the
  // cycle of the request that reported it (for the debug line).
  function void fab_clear(bit [63:0] lo, bit [63:0] hi, longint unsigned c);
    foreach (f_v[i]) begin
      if (f_v[i] && lo <= f_end[i] && f_start[i] <= hi) begin
        f_v[i] = 1'b0;
        n_clear++;
        if (debug)
          $display(
              "HK_EXCL %0d sub %0d clear slot %0d key 0x%0h by write [0x%0h, 0x%0h] AW cycle %0d",
              hk_dv_cfg::cycle(),
              sub,
              i,
              f_key[i],
              lo,
              hi,
              c
          );
      end
    end
  endfunction

  // Number of valid monitors (for tests' figures).
  function int unsigned fab_valid();
    int unsigned n;
    n = 0;
    foreach (f_v[i]) n += f_v[i];
    return n;
  endfunction
endclass
