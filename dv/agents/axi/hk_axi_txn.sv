// Hickory-AXI testbench: one AXI transaction (a write: AW with its W beats and B; a read: AR with
// its R beats), as a test requests it from a manager agent and as a monitor observes it.
// Addresses of beats and byte lanes follow the AMBA AXI protocol specification, section
// "Transfer address" (burst address equations) and section "Data read and write structure"
// (byte lanes of narrow transfers). Fields wider than a port are truncated by the agent that
// drives them.
class hk_axi_txn;
  localparam bit [1:0] BURST_FIXED = 2'b00;
  localparam bit [1:0] BURST_INCR = 2'b01;
  localparam bit [1:0] BURST_WRAP = 2'b10;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_EXOKAY = 2'b01;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned MAX_BUS_BYTES = 64;

  bit is_write;
  int unsigned port;
  bit [15:0] id;
  bit [63:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
  bit [3:0] region;
  bit [15:0] user;
  bit [5:0] atop;
  bit [511:0] data[$];  // write data, or read data as received (one entry per beat)
  bit [63:0] strb[$];  // write strobes, one entry per beat
  bit [1:0] rresp[$];  // read response per beat
  bit [1:0] bresp;
  bit rlast_seen[$];  // RLAST per received beat
  // R data of an atomic that returns data (AtomicLoad, AtomicSwap, AtomicCompare), one entry per
  // beat; rresp and rlast_seen hold its responses. Empty for every other write.
  bit [511:0] rdata[$];
  bit b_seen;  // B received (an atomic that returns data completes at the later of B and RLAST)
  // Cycle stamps (hk_dv_cfg::cycle()): address handshake, first data beat handshake, last
  // response handshake (B, or the R beat with RLAST).
  longint unsigned t_req;
  longint unsigned t_data;
  longint unsigned t_rsp;
  // Handshake cycle of every W beat (writes) or R beat (reads), in beat order. Lets a model
  // apply a write beat by beat in the order the subordinate did.
  longint unsigned t_beat[$];
  // Status set by the manager driver: done when the response has completed; aborted when an
  // agent flush() dropped the transaction after its address was issued.
  bit done;
  bit aborted;
  // Fault injection by the manager driver (a test of the crossbar's protection against a
  // faulty manager; off by default): WLAST high on W beat wlast_early, a beat before the last
  // (-1: none), and WLAST low on the last beat when wlast_late is set (the manager's WLAST would
  // come later). The burst still has AWLEN + 1 beats.
  int wlast_early = -1;
  bit wlast_late;
  // As a monitor with count_w observed it: the cycle of the first W beat whose WLAST differs
  // from its place in the AWLEN + 1 beats (0: none).
  longint unsigned wlast_fault_c;
  // Serial number of the object, for messages.
  int unsigned uid;
  static int unsigned next_uid;

  function new();
    uid = next_uid;
    next_uid++;
  endfunction

  // 2**size: bytes per beat.
  function int unsigned num_bytes();
    return 32'd1 << size;
  endfunction

  function int unsigned num_beats();
    return int'(len) + 1;
  endfunction

  // A write with AWATOP that returns read data (AMBA AXI protocol specification, "Atomic
  // transactions"): AtomicLoad (AWATOP[5:4] = 0b10), AtomicSwap, AtomicCompare (0b11).
  function bit atomic_rdata();
    return is_write && atop[5];
  endfunction

  // R beats of such an atomic: as many as W beats, except AtomicCompare, whose read data is half
  // its write data (compare and swap value): half the beats when it has more than one.
  function int unsigned atomic_r_beats();
    if (!atomic_rdata()) return 0;
    if (atop == 6'b110001 && len != 8'd0) return (int'(len) + 1) / 2;
    return int'(len) + 1;
  endfunction

  // AXI address of beat n (0 is the first beat), after the burst address equations: FIXED
  // repeats the start address; INCR and WRAP continue from the start address aligned to the
  // beat size; WRAP wraps at the boundary aligned to the burst's total size. The reserved burst
  // encoding is treated as INCR.
  function bit [63:0] beat_addr(int unsigned beat);
    bit [63:0] nb;
    bit [63:0] aligned;
    bit [63:0] total;
    bit [63:0] wrap_lo;
    bit [63:0] a;
    nb = 64'(num_bytes());
    aligned = addr & ~(nb - 64'd1);
    if (burst == BURST_FIXED || beat == 0) return addr;
    a = aligned + 64'(beat) * nb;
    if (burst == BURST_WRAP) begin
      total   = nb * 64'(num_beats());
      wrap_lo = (addr / total) * total;
      if (a >= wrap_lo + total) a = a - total;
    end
    return a;
  endfunction

  // An AtomicCompare whose address is the upper half of its data in a single transfer (AMBA AXI
  // protocol specification, "AtomicCompare": WRAP, AWLEN 0, AWADDR aligned to half the
  // outbound size but not to AWSIZE).
  function bit upper_compare_single();
    return is_write && atop == 6'b110001 && len == 8'd0 && size != 3'd0 &&
        (addr & ((64'd1 << size) - 64'd1)) != 64'd0;
  endfunction

  // Byte lanes [lo, hi] that beat n uses on a data bus of bus_bytes bytes: from the beat's
  // address to the end of its size-aligned container (an unaligned first beat, or every beat of
  // an unaligned FIXED burst, uses fewer lanes). The single transfer of an AtomicCompare whose
  // address is the upper half of its data carries the whole container, both halves.
  function void beat_lanes(int unsigned beat, int unsigned bus_bytes, output int unsigned lo,
                           output int unsigned hi);
    bit [63:0] a;
    bit [63:0] nb;
    bit [63:0] bus_base;
    bit [63:0] top;
    a  = beat_addr(beat);
    nb = 64'(num_bytes());
    if (upper_compare_single()) a = a & ~(nb - 64'd1);
    bus_base = a & ~(64'(bus_bytes) - 64'd1);
    top = (a & ~(nb - 64'd1)) + nb - 64'd1;
    lo = int'(a - bus_base);
    if (top - bus_base >= 64'(bus_bytes)) hi = bus_bytes - 1;
    else hi = int'(top - bus_base);
  endfunction

  // Strobe mask of the lanes that beat n uses.
  function bit [63:0] lane_mask(int unsigned beat, int unsigned bus_bytes);
    int unsigned lo;
    int unsigned hi;
    bit [63:0] m;
    beat_lanes(beat, bus_bytes, lo, hi);
    m = '0;
    for (int unsigned l = lo; l <= hi; l++) m[l] = 1'b1;
    return m;
  endfunction

  // Checks the AMBA AXI rules that a request must keep on a port of bus_bytes bytes: burst
  // encoding, size within the bus, FIXED length at most 16, WRAP length 2/4/8/16 with an aligned
  // start (an AtomicCompare of 2 to 32 bytes whose address is aligned to half its outbound data
  // may also be a single WRAP transfer at the upper half: "AtomicCompare"), INCR within a 4 KB
  // page, exclusive size and alignment, and for writes len+1 data and strobe beats with strobes
  // only on the beat's byte lanes. AWATOP is not checked otherwise. Returns 1 when legal;
  // otherwise why lists the broken rules.
  function bit legal(output string why, input int unsigned bus_bytes = MAX_BUS_BYTES);
    bit [63:0] nb;
    bit [63:0] total;
    bit [63:0] last_byte;
    bit [63:0] bus_mask;
    why = "";
    nb = 64'(num_bytes());
    total = nb * 64'(num_beats());
    if (bus_bytes == 0 || bus_bytes > MAX_BUS_BYTES || (bus_bytes & (bus_bytes - 1)) != 0)
      why = {why, $sformatf("bad bus width %0d bytes; ", bus_bytes)};
    if (nb > 64'(bus_bytes)) why = {why, $sformatf("size %0d exceeds the bus; ", size)};
    case (burst)
      BURST_FIXED: if (len > 8'd15) why = {why, "FIXED longer than 16 beats; "};
      BURST_INCR: begin
        last_byte = (addr & ~(nb - 64'd1)) + total - 64'd1;
        if ((last_byte >> 12) != (addr >> 12)) why = {why, "INCR crosses a 4 KB boundary; "};
      end
      BURST_WRAP: begin
        if (!compare_half_aligned(total)) begin
          if (len != 8'd1 && len != 8'd3 && len != 8'd7 && len != 8'd15)
            why = {why, "WRAP length not 2, 4, 8 or 16; "};
          if ((addr & (nb - 64'd1)) != 64'd0) why = {why, "WRAP start not aligned to size; "};
        end
      end
      default: why = {why, "reserved burst type; "};
    endcase
    if (lock) begin
      if (len > 8'd15) why = {why, "exclusive longer than 16 beats; "};
      if (total > 64'd128 || (total & (total - 64'd1)) != 64'd0)
        why = {why, "exclusive size not a power of two up to 128 bytes; "};
      else if ((addr & (total - 64'd1)) != 64'd0)
        why = {why, "exclusive address not aligned to its total size; "};
    end
    if (!is_write && atop != 6'd0) why = {why, "atop on a read; "};
    if (is_write) begin
      if (data.size() != num_beats() || strb.size() != num_beats())
        why = {
          why,
          $sformatf(
              "%0d data and %0d strobe beats for len+1 = %0d; ",
              data.size(),
              strb.size(),
              num_beats()
          )
        };
      else if (nb <= 64'(bus_bytes) && bus_bytes <= MAX_BUS_BYTES) begin
        bus_mask = (bus_bytes == MAX_BUS_BYTES) ? '1 : ((64'd1 << bus_bytes) - 64'd1);
        for (int unsigned b = 0; b < num_beats(); b++) begin
          if ((strb[b] & ~(lane_mask(b, bus_bytes) & bus_mask)) != 64'd0) begin
            why = {why, $sformatf("beat %0d strobes outside its byte lanes; ", b)};
            break;
          end
        end
      end
    end
    return why == "";
  endfunction

  // An AtomicCompare of total bytes (2 to 32, a power of two) whose address is aligned to half
  // of them: as a WRAP burst its AWLEN may be 0 and its address unaligned to AWSIZE.
  function bit compare_half_aligned(bit [63:0] total);
    if (!is_write || atop != 6'b110001) return 1'b0;
    if (total != 2 && total != 4 && total != 8 && total != 16 && total != 32) return 1'b0;
    return (addr & ((total >> 1) - 64'd1)) == 64'd0;
  endfunction

  static function string burst_name(bit [1:0] b);
    case (b)
      BURST_FIXED: return "FIXED";
      BURST_INCR: return "INCR";
      BURST_WRAP: return "WRAP";
      default: return "RSVD";
    endcase
  endfunction

  static function string resp_name(bit [1:0] r);
    case (r)
      RESP_OKAY: return "OKAY";
      RESP_EXOKAY: return "EXOKAY";
      RESP_SLVERR: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  // One line: direction, port, address fields, responses. with_data adds one line per beat.
  function string sprint(bit with_data = 1'b0);
    string s;
    s = $sformatf(
        "%s #%0d port %0d id 0x%0h addr 0x%0h len %0d size %0d %s",
        is_write ? "WR" : "RD",
        uid,
        port,
        id,
        addr,
        len,
        size,
        burst_name(
            burst
        )
    );
    if (lock) s = {s, " excl"};
    s = {
      s,
      $sformatf(
          " cache 0x%0h prot %0d qos %0d region %0d user 0x%0h", cache, prot, qos, region, user
      )
    };
    if (is_write && atop != 6'd0) s = {s, $sformatf(" atop 0x%0h", atop)};
    if (is_write) s = {s, $sformatf(" bresp %s", resp_name(bresp))};
    else if (rresp.size() > 0) s = {s, $sformatf(" rresp[0] %s", resp_name(rresp[0]))};
    s = {s, $sformatf(" beats %0d t %0d/%0d/%0d", data.size(), t_req, t_data, t_rsp)};
    if (aborted) s = {s, " aborted"};
    if (with_data) begin
      foreach (data[b]) begin
        s = {s, $sformatf("\n  beat %0d data 0x%0h", b, data[b])};
        if (b < strb.size()) s = {s, $sformatf(" strb 0x%0h", strb[b])};
        if (b < rresp.size()) s = {s, $sformatf(" resp %s", resp_name(rresp[b]))};
        if (b < rlast_seen.size()) s = {s, $sformatf(" last %0d", rlast_seen[b])};
      end
      foreach (rdata[b]) s = {s, $sformatf("\n  R beat %0d data 0x%0h", b, rdata[b])};
    end
    return s;
  endfunction

  // Deep copy (queues are copied by value); the copy keeps uid of the original.
  function hk_axi_txn copy();
    hk_axi_txn t;
    t = new();
    t.is_write = is_write;
    t.port = port;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.lock = lock;
    t.cache = cache;
    t.prot = prot;
    t.qos = qos;
    t.region = region;
    t.user = user;
    t.atop = atop;
    t.data = data;
    t.strb = strb;
    t.rresp = rresp;
    t.bresp = bresp;
    t.rlast_seen = rlast_seen;
    t.rdata = rdata;
    t.b_seen = b_seen;
    t.t_req = t_req;
    t.t_data = t_data;
    t.t_rsp = t_rsp;
    t.t_beat = t_beat;
    t.done = done;
    t.aborted = aborted;
    t.wlast_early = wlast_early;
    t.wlast_late = wlast_late;
    t.wlast_fault_c = wlast_fault_c;
    t.uid = uid;
    return t;
  endfunction
endclass
