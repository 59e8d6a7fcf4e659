// Hickory-AXI test lock_edges: the edges of an atomic's hazard lock and of an exclusive
// monitor's range, byte by byte.
// - Atomic lock (atomic engine page, "Address-range hazard lock": the container [C, C + OB - 1]).
//   On a subordinate whose atomics the engine executes, with reads answered after 150 to 200
//   cycles so that the lock lasts: per round an atomic of a random kind and size, then, while it
//   holds its lock, a one-byte write to the lock's first byte, its last byte, the byte before
//   it or the byte after it (in turn). The reference model fails a request inside the lock
//   that reaches the subordinate before the lock ends; the test requires that a write one byte
//   outside completes while the atomic is still in flight (the lock does not hold it), which a
//   write answered within a few cycles does unless it is held.
// - Monitor range (exclusive monitor page: [start, start + bytes - 1]). On a subordinate with
//   the crossbar's exclusive monitor: per round an exclusive read of 2, 4 or 8 bytes, a
//   one-byte write by the other manager to the range's first byte, its last byte, the byte
//   before or the byte after, then the exclusive write: it must fail (OKAY) after a write to
//   the first or the last byte and succeed (EXOKAY) after a write one byte outside. The model
//   checks the responses and the memory as well; a read-back ends each round.
class hk_test_lock_edges extends hk_test_exlive_base;
  int unsigned n_rounds;
  int unsigned n_lock_in;
  int unsigned n_lock_out;
  int unsigned n_mon_in;
  int unsigned n_mon_out;

  function new();
    super.new("lock_edges");
    n_rounds   = 16;
    max_cycles = 400_000;
  endfunction

  // The byte of case k: 0 first, 1 last, 2 one before, 3 one after the range [lo, hi].
  static function bit [63:0] edge_byte(int unsigned k, bit [63:0] lo, bit [63:0] hi);
    case (k % 4)
      0: return lo;
      1: return hi;
      2: return lo - 64'd1;
      default: return hi + 64'd1;
    endcase
  endfunction

  task lock_round(int unsigned s, int unsigned r);
    int id;
    int unsigned am;
    int unsigned om;
    int unsigned blk;
    bit [63:0] base;
    bit [63:0] lo;
    bit [63:0] hi;
    bit [63:0] a;
    bit [5:0] atop;
    int unsigned nb;
    int unsigned off;
    hk_axi_txn pw;
    hk_axi_txn at;
    hk_axi_txn bw;
    hk_axi_txn rb;
    bit ok;
    bit outside;
    am   = 0;
    om   = (hk_dv_cfg::num_mgr > 1) ? 1 : 0;
    // The 8-beat prefill, the read-back from one bus word below and the atomic stay in one
    // 4 KB page: a 256-byte block in the page's lower half, 128 bytes in.
    blk  = $urandom % 8;
    base = (rand_addr_in_sub(s) & ~64'(4095)) + 64'(256 * blk) + 64'd128;
    pw   = incr_txn(om, 1'b1, base, 8, plain_id(om));
    fill_wdata(pw, 100);
    send_wait(pw);
    wait_atom_id(am, id);
    if (id < 0) begin
      error("no atomic ID became free");
      return;
    end
    atop = rand_atop();
    nb = rand_atomic_bytes(atop);
    off = nb * ($urandom % (32 / nb));
    at = atomic_at(am, base + 64'(off), atop, nb, 16'(id));
    atom_busy[am][16'(id)] = at;
    lo = at.addr & ~64'(nb - 1);
    hi = lo + 64'(nb) - 64'd1;
    a = edge_byte(r, lo, hi);
    outside = (r % 4) >= 2;
    env.send(at);
    // The engine reads after its take; the write goes while that read is held below.
    for (int unsigned n = 0; n < 400 && env.sub[s].drv.outstanding_rd() == 0; n++) wait_cycles(1);
    wait_cycles(urange(0, 10));
    bw = byte_write(om, a);
    env.send(bw);
    env.mgr[om].wait_done(bw, ok, 20000);
    if (!ok) error($sformatf("no response: %s", bw.sprint()));
    if (outside) begin
      n_lock_out++;
      if (at.done)
        error($sformatf(
              {
                "round %0d: the write one byte outside the lock [0x%0h,",
                " 0x%0h] at 0x%0h completed only after the %s"
              },
              r,
              lo,
              hi,
              a,
              hk_atomic_model::name(
                  atop
              )
              ));
    end else begin
      n_lock_in++;  // held: the scoreboard's hazard-lock check against the model
    end
    env.mgr[am].wait_done(at, ok, 20000);
    if (!ok) error($sformatf("no response: %s", at.sprint()));
    rb = incr_txn(om, 1'b0, base - 64'(hk_dv_cfg::mgr_bytes(om)), 6, plain_id(om));
    send_wait(rb);
  endtask

  task monitor_round(int unsigned s, int unsigned r);
    int unsigned m;
    int unsigned om;
    int unsigned sz;
    int unsigned off;
    bit [63:0] x;
    bit [63:0] lo;
    bit [63:0] hi;
    bit [63:0] a;
    hk_axi_txn rd;
    hk_axi_txn bw;
    hk_axi_txn ew;
    hk_axi_txn rb;
    bit ok;
    bit outside;
    m   = 0;
    om  = (hk_dv_cfg::num_mgr > 1) ? 1 : 0;
    sz  = urange(1, 3);
    off = 16 + 8 * ($urandom % 4);
    x   = (rand_addr_in_sub(s) & ~64'(63)) + 64'(off);
    rd  = excl_read_at(m, x, plain_id(m), int'(sz), 1);
    send_wait(rd);
    lo = rd.addr;
    hi = rd.addr + (64'd1 << sz) - 64'd1;
    a = edge_byte(r, lo, hi);
    outside = (r % 4) >= 2;
    bw = byte_write(om, a);
    send_wait(bw);
    ew = excl_write_for(rd);
    send_wait(ew);
    if (outside) begin
      n_mon_out++;
      if (ew.bresp != hk_axi_txn::RESP_EXOKAY)
        error($sformatf(
              {
                "round %0d: a write one byte outside the monitored [0x%0h,",
                " 0x%0h] (at 0x%0h) failed the exclusive write (%s)"
              },
              r,
              lo,
              hi,
              a,
              hk_axi_txn::resp_name(
                  ew.bresp
              )
              ));
    end else begin
      n_mon_in++;
      if (ew.bresp != hk_axi_txn::RESP_OKAY)
        error($sformatf(
              {
                "round %0d: a write to byte 0x%0h of the monitored [0x%0h,",
                " 0x%0h] did not fail the exclusive write (%s)"
              },
              r,
              a,
              lo,
              hi,
              hk_axi_txn::resp_name(
                  ew.bresp
              )
              ));
    end
    rb = incr_txn(m, 1'b0, x & ~64'(63), 64 / hk_dv_cfg::mgr_bytes(m), plain_id(m));
    send_wait(rb);
  endtask

  virtual task body();
    int s;
    if (!need_fabric_units()) return;
    s = engine_sub();
    if (s < 0) begin
      error("no subordinate whose atomics the atomic engine executes");
      return;
    end
    sub_latency(s, 150, 200, 0, 2);
    for (int unsigned r = 0; r < n_rounds; r++) lock_round(s, r);
    sub_latency(s, 0, 4, 0, 4);
    s = monitor_sub(1'b0);
    if (s < 0) s = monitor_sub(1'b1);
    if (s < 0) begin
      error("no subordinate with the crossbar's exclusive monitor");
      return;
    end
    sub_latency(s, 0, 4, 0, 4);
    for (int unsigned r = 0; r < n_rounds; r++) monitor_round(s, r);
  endtask

  virtual function void report();
    $display({"HK_INFO %s: lock: %0d writes on its first or last byte, %0d one byte outside;",
              " monitor: %0d on its first or last byte, %0d one byte outside"}, name, n_lock_in,
               n_lock_out, n_mon_in, n_mon_out);
    report_exatom();
  endfunction
endclass
