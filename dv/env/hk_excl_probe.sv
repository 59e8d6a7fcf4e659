// Hickory-AXI testbench: the order points of the crossbar's exclusive monitors, as they happen.
// The exclusive monitor page states the monitor's state as if each event took effect at its
// order point at the unit ("Ordering of events": a read's arrival in the park and its forward,
// a write's forward and its clear two cycles later, an exclusive write's act one cycle after
// its decision), and its observable properties ask for a reference monitor updated at those
// points. The subordinate port shows them late and out of order (writes at their last W beat,
// behind the clock and width converters), so the tap bound to every hk_excl_mon
// (dv/tb/hk_excl_tap.sv) pushes one record per cycle of what happened at the unit's ports: the
// request handshakes with their fabric IDs and AX fields, the requests waiting there, and the
// R beats from below. What the unit should have done with them comes from the reference
// monitor (hk_excl_ref); the records carry no state of the unit.
class hk_excl_probe;
  typedef struct {
    longint unsigned c;  // aclk cycle (hk_dv_cfg::cycle())
    int unsigned sub;
    bit rst;  // the unit's reset was asserted in this cycle (nothing else is valid)
    longint unsigned k;  // cycles of the unit's clock since the end of its reset (0 first)
    // s_ar: valid, handshake, fabric ID and AX fields.
    bit ar_v;
    bit ar_hs;
    bit [15:0] ar_fid;
    bit [63:0] ar_addr;
    bit [7:0] ar_len;
    bit [2:0] ar_size;
    bit [1:0] ar_burst;
    bit ar_lock;
    bit [15:0] ar_mid;
    // m_ar: valid, handshake, fabric ID.
    bit mar_v;
    bit mar_hs;
    bit [15:0] mar_fid;
    // s_aw: valid, handshake, fabric ID and AX fields; m_aw handshake (the write forwarded).
    bit aw_v;
    bit aw_hs;
    bit maw_hs;
    bit [15:0] aw_fid;
    bit [63:0] aw_addr;
    bit [7:0] aw_len;
    bit [2:0] aw_size;
    bit [1:0] aw_burst;
    bit aw_lock;
    bit [15:0] aw_mid;
    // m_r: handshake, fabric ID, RRESP, RLAST.
    bit r_hs;
    bit [15:0] r_fid;
    bit [1:0] r_resp;
    bit r_last;
  } rec_t;

  static rec_t q[$];
  static int unsigned n_taps;  // hk_excl_mon instances that announced themselves
  static longint unsigned n_records;

  static function void push(rec_t r);
    q.push_back(r);
    n_records++;
  endfunction
endclass
