// Hickory-AXI width-converter unit testbench: the address, byte-lane and request rules of the
// AMBA AXI protocol specification, written from its text and independent of the design:
// section "Transfer address" (burst address equations: start address, aligned address, wrap
// boundary, lower and upper byte lane of each beat), section "Burst length", "Burst size" and
// "Burst type" (4 KB boundary, WRAP lengths, FIXED length), section "Exclusive accesses"
// (size, length and alignment) and the AXI5 section "Atomic transactions" (data size, burst
// form). Static functions only.
class hk_wconv_rules;
  localparam bit [1:0] FIXED = 2'b00;
  localparam bit [1:0] INCR = 2'b01;
  localparam bit [1:0] WRAP = 2'b10;
  localparam bit [5:0] ATOP_SWAP = 6'b110000;
  localparam bit [5:0] ATOP_COMPARE = 6'b110001;

  // Address of beat n: Address_N = Aligned_Address + (N - 1) * Number_Bytes for INCR and WRAP
  // (N counted from 1 in the specification; from 0 here, beat 0 being the start address); a
  // WRAP burst wraps back to Wrap_Boundary when it reaches Wrap_Boundary + total size; FIXED
  // repeats the start address.
  static function bit [63:0] beat_addr(bit [63:0] start, bit [7:0] len, bit [2:0] size,
                                       bit [1:0] burst, int unsigned n);
    bit [63:0] nbytes;
    bit [63:0] aligned;
    bit [63:0] total;
    bit [63:0] wrap_boundary;
    bit [63:0] a;
    nbytes = 64'd1 << size;
    if (burst == FIXED || n == 0) return start;
    aligned = (start / nbytes) * nbytes;
    a = aligned + 64'(n) * nbytes;
    if (burst == WRAP) begin
      total = nbytes * (64'(len) + 64'd1);
      wrap_boundary = (start / total) * total;
      if (a >= wrap_boundary + total) a = a - total;
    end
    return a;
  endfunction

  // Byte lanes of beat n on a bus of bus_bytes bytes: Lower_Byte_Lane = Address_N -
  // INT(Address_N / Data_Bus_Bytes) * Data_Bus_Bytes, Upper_Byte_Lane = Aligned_Address_N +
  // (Number_Bytes - 1) - INT(Address_N / Data_Bus_Bytes) * Data_Bus_Bytes.
  static function void lanes(bit [63:0] start, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                             int unsigned n, int unsigned bus_bytes, output int unsigned lower,
                             output int unsigned upper);
    bit [63:0] a;
    bit [63:0] nbytes;
    bit [63:0] bus_base;
    a = beat_addr(start, len, size, burst, n);
    nbytes = 64'd1 << size;
    bus_base = (a / 64'(bus_bytes)) * 64'(bus_bytes);
    lower = int'(a - bus_base);
    upper = int'((a / nbytes) * nbytes + nbytes - 64'd1 - bus_base);
    if (upper >= bus_bytes) upper = bus_bytes - 1;  // size wider than the bus: clipped
  endfunction

  static function bit [63:0] lane_mask(bit [63:0] start, bit [7:0] len, bit [2:0] size,
                                       bit [1:0] burst, int unsigned n, int unsigned bus_bytes);
    int unsigned lo;
    int unsigned hi;
    bit [63:0] m;
    lanes(start, len, size, burst, n, bus_bytes, lo, hi);
    m = '0;
    for (int unsigned k = lo; k <= hi; k++) m[k] = 1'b1;
    return m;
  endfunction

  // Address of byte lane 0 of the bus word that holds address a.
  static function bit [63:0] bus_base(bit [63:0] a, int unsigned bus_bytes);
    return (a / 64'(bus_bytes)) * 64'(bus_bytes);
  endfunction

  // Byte range [lo, hi) that a burst touches and how many times each byte is visited: the
  // whole wrap window of a WRAP burst, from the start address to the end of the last beat of an
  // INCR burst, the start address's container (len + 1 times) of a FIXED burst.
  static function void footprint(bit [63:0] start, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                                 output bit [63:0] lo, output bit [63:0] hi,
                                 output int unsigned visits);
    bit [63:0] nbytes;
    bit [63:0] total;
    nbytes = 64'd1 << size;
    total  = nbytes * (64'(len) + 64'd1);
    visits = 1;
    case (burst)
      WRAP: begin
        lo = (start / total) * total;
        hi = lo + total;
      end
      FIXED: begin
        lo = start;
        hi = (start / nbytes) * nbytes + nbytes;
        visits = int'(len) + 1;
      end
      default: begin
        lo = start;
        hi = (start / nbytes) * nbytes + total;
      end
    endcase
  endfunction

  // Total data bytes of an atomic transaction: (AWLEN + 1) * 2^AWSIZE.
  static function int unsigned atomic_bytes(bit [7:0] len, bit [2:0] size);
    return (int'(len) + 1) << size;
  endfunction

  // The request rules that one transaction must keep on a bus of bus_bytes bytes. Returns ""
  // when legal, otherwise the broken rules.
  static function string check_request(hk_wconv_txn t, int unsigned bus_bytes);
    string why;
    bit [63:0] nbytes;
    bit [63:0] total;
    bit [63:0] last_byte;
    int unsigned ab;
    why = "";
    nbytes = 64'd1 << t.size;
    total = nbytes * (64'(t.len) + 64'd1);
    if (nbytes > 64'(bus_bytes))
      why = {why, $sformatf("AxSIZE %0d wider than the %0d-byte bus; ", t.size, bus_bytes)};
    case (t.burst)
      FIXED:   if (t.len > 8'd15) why = {why, "FIXED burst longer than 16 beats; "};
      INCR: begin
        last_byte = (t.addr / nbytes) * nbytes + total - 64'd1;
        if ((last_byte >> 12) != (t.addr >> 12)) why = {why, "INCR burst crosses 4 KB; "};
      end
      WRAP: begin
        // An AtomicCompare aligned to half its data may be a single WRAP transfer at the upper
        // half, with its address not aligned to AxSIZE ("AtomicCompare"); its own rules follow.
        if (!(t.atop == ATOP_COMPARE && total >= 2 && t.addr % (total / 2) == 0)) begin
          if (t.len != 8'd1 && t.len != 8'd3 && t.len != 8'd7 && t.len != 8'd15)
            why = {why, "WRAP length not 2, 4, 8 or 16; "};
          if (t.addr % nbytes != 0) why = {why, "WRAP start not aligned to AxSIZE; "};
        end
      end
      default: why = {why, "reserved AxBURST; "};
    endcase
    if (t.lock) begin
      if (t.len > 8'd15) why = {why, "exclusive longer than 16 beats; "};
      if (total > 64'd128 || (total & (total - 64'd1)) != 0)
        why = {why, "exclusive total size not a power of two up to 128 bytes; "};
      else if (t.addr % total != 0) why = {why, "exclusive address not aligned to its size; "};
      if (t.atop != 0) why = {why, "exclusive atomic; "};
    end
    if (t.atop != 0) begin
      ab = atomic_bytes(t.len, t.size);
      if (t.atop == ATOP_COMPARE) begin
        if (ab != 2 && ab != 4 && ab != 8 && ab != 16 && ab != 32)
          why = {why, $sformatf("AtomicCompare of %0d bytes; ", ab)};
      end else if (ab != 1 && ab != 2 && ab != 4 && ab != 8) begin
        why = {why, $sformatf("atomic of %0d bytes; ", ab)};
      end
      if (t.atop[5:4] == 2'b11 && t.atop[3:1] != 3'd0) why = {why, "reserved AWATOP; "};
      // Atomic data that fits the bus is one transfer; larger data uses full-width beats.
      if (ab <= bus_bytes && t.len != 0)
        why = {why, "atomic that fits the bus sent as more than one beat; "};
      if (ab > bus_bytes && nbytes != 64'(bus_bytes))
        why = {why, "multi-beat atomic with beats narrower than the bus; "};
      if (t.atop != ATOP_COMPARE && t.burst != INCR) why = {why, "atomic burst not INCR; "};
      if (t.atop != ATOP_COMPARE && t.addr % ab != 0)
        why = {why, "atomic address not aligned to its data size; "};
      if (t.atop == ATOP_COMPARE && t.addr % (ab / 2) != 0)
        why = {why, "AtomicCompare address not aligned to half its data size; "};
    end
    return why;
  endfunction
endclass
