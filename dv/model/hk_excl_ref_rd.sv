// Hickory-AXI reference model: one read parked in or forwarded by the crossbar's exclusive
// monitor, as the reference monitor (hk_excl_ref) follows it from its arrival in the park to
// its RLAST.
class hk_excl_ref_rd;
  bit x;  // a legal exclusive read (else a read parked behind one of its fabric ID)
  bit fwd;  // forwarded on m_ar
  bit lost;  // overlapped by a write ordered after it while parked
  bit fresh;  // its first cycle in the park
  bit [15:0] fid;
  int unsigned mgr;
  bit [15:0] mid;
  bit [63:0] start;
  bit [6:0] span;
  int mon;  // the monitor it armed (-1: none)
endclass
