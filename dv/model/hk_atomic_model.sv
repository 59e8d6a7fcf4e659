// Hickory-AXI reference model: atomic transactions, written from the AMBA AXI protocol
// specification, chapter "Atomic transactions" (AtomicStore, AtomicLoad, AtomicSwap,
// AtomicCompare; the AWATOP encoding; data placement; the eight AtomicStore/AtomicLoad
// operations and their endianness). It works on bytes by address, so the width of the bus that
// carried the data does not matter:
// - outbound(): the operand bytes of an atomic write, from its beats and byte lanes (the
//   strobed bytes at the addresses the AXI burst address equations give);
// - inbound_addr() / inbound_bytes(): where the original value lies (AWADDR, 1 to 16 bytes);
// - result(): the bytes that the operation leaves in memory, given the original bytes;
// - returns_data(): AtomicLoad, AtomicSwap and AtomicCompare return the original value.
// Rules: AtomicStore, AtomicLoad and AtomicSwap carry 1, 2, 4 or 8 bytes aligned to their size;
// AtomicCompare carries 2 to 32 bytes, the compare value at AWADDR and the swap value in the
// other half of the outbound container (aligned to the outbound size). ADD, SMAX, SMIN, UMAX,
// UMIN read the bytes as an integer in the endianness of AWATOP[3] (1 = big-endian); CLR, EOR,
// SET are bitwise and have no endianness.
// The arithmetic is written independently of the subordinate agent's native executor (bytes and
// carries here, integers there), so that the two check each other where both run.
class hk_atomic_model;
  typedef bit [7:0] bytes_t[bit [63:0]];

  static function bit is_atomic(bit [5:0] atop);
    return atop != 6'd0;
  endfunction

  static function bit returns_data(bit [5:0] atop);
    return atop[5];
  endfunction

  static function bit is_compare(bit [5:0] atop);
    return atop == 6'b110001;
  endfunction

  static function bit is_swap(bit [5:0] atop);
    return atop == 6'b110000;
  endfunction

  static function string name(bit [5:0] atop);
    string ops[8] = '{"ADD", "CLR", "EOR", "SET", "SMAX", "SMIN", "UMAX", "UMIN"};
    if (atop == 6'd0) return "none";
    if (is_swap(atop)) return "AtomicSwap";
    if (is_compare(atop)) return "AtomicCompare";
    return $sformatf(
        "%s %s %s",
        (atop[5:4] == 2'b01) ? "AtomicStore" : "AtomicLoad",
        ops[atop[2:0]],
        atop[3] ? "BE" : "LE"
    );
  endfunction

  // Bytes of write data (all beats).
  static function int unsigned outbound_bytes(hk_axi_txn t);
    return (32'd1 << t.size) * t.num_beats();
  endfunction

  static function int unsigned inbound_bytes(hk_axi_txn t);
    return is_compare(t.atop) ? outbound_bytes(t) / 2 : outbound_bytes(t);
  endfunction

  static function bit [63:0] inbound_addr(hk_axi_txn t);
    return t.addr;
  endfunction

  // Operand bytes by address: every strobed byte of every beat on a bus of bus_bytes bytes. The
  // single transfer of an AtomicCompare carries its whole container (both halves), also when
  // its address is the upper half and so not aligned to AWSIZE ("AtomicCompare").
  static function void outbound(hk_axi_txn t, int unsigned bus_bytes, ref bytes_t ob);
    bit [63:0] a0;
    ob.delete();
    a0 = t.addr;
    if (is_compare(t.atop) && t.len == 8'd0) a0 = t.addr & ~((64'd1 << t.size) - 64'd1);
    for (int unsigned b = 0; b < t.data.size(); b++) begin
      bit [63:0] base;
      int unsigned lo;
      int unsigned hi;
      base = hk_burst_addr::bus_base(hk_burst_addr::beat_addr(a0, t.len, t.size, t.burst, b),
                                     bus_bytes);
      hk_burst_addr::beat_lanes(a0, t.len, t.size, t.burst, b, bus_bytes, lo, hi);
      for (int unsigned l = lo; l <= hi; l++) begin
        if (b < t.strb.size() && t.strb[b][l]) ob[base+64'(l)] = t.data[b][8*l+:8];
      end
    end
  endfunction

  // The n operand bytes starting at address a, in address order; missing bytes (not strobed)
  // read as 0 and are reported through ok.
  static function void operand(ref bytes_t ob, input bit [63:0] a, input int unsigned n,
                               output bit [7:0] v[16], output bit ok);
    ok = 1'b1;
    for (int unsigned i = 0; i < 16; i++) v[i] = 8'd0;
    for (int unsigned i = 0; i < n && i < 16; i++) begin
      if (ob.exists(a + 64'(i))) v[i] = ob[a+64'(i)];
      else ok = 1'b0;
    end
  endfunction

  // Significance order: index i of an n-byte value in address order has significance
  // sig(i) (0 = least significant byte).
  static function int unsigned sig(int unsigned i, int unsigned n, bit big);
    return big ? n - 1 - i : i;
  endfunction

  // -1, 0, +1: a compared with b as n-byte integers, signed or not.
  static function int cmp(bit [7:0] a[16], bit [7:0] b[16], int unsigned n, bit big, bit signed_);
    for (int k = int'(n) - 1; k >= 0; k--) begin
      int unsigned i;
      bit [7:0] x;
      bit [7:0] y;
      i = big ? n - 1 - k : k;  // address index of the byte of significance k
      x = a[i];
      y = b[i];
      if (signed_ && k == int'(n) - 1) begin
        x = x ^ 8'h80;
        y = y ^ 8'h80;
      end
      if (x > y) return 1;
      if (x < y) return -1;
    end
    return 0;
  endfunction

  // New value (n bytes in address order) of an AtomicStore / AtomicLoad operation op on the
  // original o with operand x.
  static function void operate(bit [2:0] op, bit [7:0] o[16], bit [7:0] x[16], int unsigned n,
                               bit big, output bit [7:0] r[16]);
    int carry;
    for (int unsigned i = 0; i < 16; i++) r[i] = o[i];
    case (op)
      3'd0: begin  // ADD, byte by byte from the least significant, with carry
        carry = 0;
        for (int unsigned k = 0; k < n; k++) begin
          int unsigned i;
          int s;
          i = big ? n - 1 - k : k;
          s = int'(o[i]) + int'(x[i]) + carry;
          r[i] = 8'(s);
          carry = s >> 8;
        end
      end
      3'd1: for (int unsigned i = 0; i < n; i++) r[i] = o[i] & ~x[i];  // CLR
      3'd2: for (int unsigned i = 0; i < n; i++) r[i] = o[i] ^ x[i];  // EOR
      3'd3: for (int unsigned i = 0; i < n; i++) r[i] = o[i] | x[i];  // SET
      3'd4: if (cmp(x, o, n, big, 1'b1) > 0) r = x;  // SMAX
      3'd5: if (cmp(x, o, n, big, 1'b1) < 0) r = x;  // SMIN
      3'd6: if (cmp(x, o, n, big, 1'b0) > 0) r = x;  // UMAX
      default: if (cmp(x, o, n, big, 1'b0) < 0) r = x;  // UMIN
    endcase
  endfunction

  // Memory bytes at inbound_addr(t) after atomic t on original bytes orig (inbound_bytes(t) of
  // them, address order). ob: outbound(). ok = 0 when an operand byte was not strobed.
  static function void result(hk_axi_txn t, ref bytes_t ob, input bit [7:0] orig[16],
                              output bit [7:0] res[16], output bit ok);
    int unsigned n;
    int unsigned nout;
    bit [63:0] a;
    bit [7:0] x[16];
    bit [7:0] sw[16];
    bit ok2;
    bit big;
    n = inbound_bytes(t);
    nout = outbound_bytes(t);
    a = inbound_addr(t);
    for (int unsigned i = 0; i < 16; i++) res[i] = orig[i];
    operand(ob, a, n, x, ok);
    if (is_swap(t.atop)) begin
      res = x;
      return;
    end
    if (is_compare(t.atop)) begin
      // Swap value: the other half of the outbound container aligned to nout bytes.
      if (a % 64'(nout) == 0) operand(ob, a + 64'(n), n, sw, ok2);
      else operand(ob, a - 64'(n), n, sw, ok2);
      ok = ok && ok2;
      for (int unsigned i = 0; i < n; i++) begin
        if (x[i] != orig[i]) return;  // compare failed: memory unchanged
      end
      res = sw;
      return;
    end
    big = t.atop[3];
    operate(t.atop[2:0], orig, x, n, big, res);
  endfunction
endclass
