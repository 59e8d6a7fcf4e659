// Hickory-AXI test atomic_after_write: an atomic that waits for an older overlapping write
// (atomic engine page, "Address-range hazard lock", older traffic; subordinate node page,
// "Retirement": the write's entry retires at its B handshake at the tracker point). On
// subordinate 0, whose atomics the crossbar's atomic engine executes, per round: manager 0
// writes 256 bytes INCR at 0x3000 in subordinate 0's range; 0 to 16 cycles later (each delay
// in turn) the last manager sends an AtomicCompare of 2 to 32 outbound bytes on a container
// inside that write, whose compare value is the write's data at the container in every other
// round (so that both the compare's write and its no-write path run); a read-back of the
// 256 bytes ends the round. With the checkers on, the engine's read after the write's B at the
// tracker point is legal. The reference model and the scoreboard check the atomic's original
// value, its effect and the memory; the test requires that the write was still without its B
// at manager 0 when the atomic was sent in at least three quarters of the rounds.
class hk_test_atomic_after_write extends hk_test_exlive_base;
  localparam int unsigned MAX_DELAY = 16;
  localparam int unsigned BLOCK = 256;
  int unsigned n_rounds;
  int unsigned n_race;

  function new();
    super.new("atomic_after_write");
    n_rounds   = 2 * (MAX_DELAY + 1);
    max_cycles = 400_000;
  endfunction

  virtual task body();
    int unsigned s;
    int unsigned wm;
    int unsigned am;
    int k;
    int id;
    bit [63:0] base;
    int unsigned nb;
    int unsigned off;
    int unsigned wbb;
    hk_axi_txn pw;
    hk_axi_txn at;
    hk_axi_txn rb;
    bit ok;
    selfcheck_atomic(100);
    s  = 0;
    wm = 0;
    am = hk_dv_cfg::num_mgr - 1;
    k  = hk_dv_cfg::rule_of_sub(s);
    if (!hk_dv_cfg::fabric_exatom || hk_dv_cfg::sub_native_atomic[s] || k < 0) begin
      error("subordinate 0 has no atomic engine or no address rule");
      return;
    end
    sub_latency(s, 10, 40, 10, 40);
    base = hk_dv_cfg::rule_base[k] + 64'h3000;
    wbb  = hk_dv_cfg::mgr_bytes(wm);
    for (int unsigned r = 0; r < n_rounds; r++) begin
      wait_atom_id(am, id);
      if (id < 0) begin
        error("no atomic ID became free");
        return;
      end
      pw = incr_txn(wm, 1'b1, base, BLOCK / wbb, plain_id(wm));
      fill_wdata(pw, 100);
      nb  = rand_atomic_bytes(ATOP_COMPARE);
      off = nb * ($urandom % (BLOCK / nb));
      at  = atomic_at(am, base + 64'(off), ATOP_COMPARE, nb, 16'(id));
      if (r % 2 == 0) begin
        bit [7:0] v[$];
        for (int unsigned i = 0; i < nb / 2; i++) v.push_back(8'(wbyte_of(pw, at.addr + 64'(i))));
        set_compare_value(at, v);
      end
      atom_busy[am][16'(id)] = at;
      env.send(pw);
      wait_cycles((r / 2) % (MAX_DELAY + 1));
      if (!pw.done) n_race++;
      env.send(at);
      env.mgr[wm].wait_done(pw, ok, 20000);
      if (!ok) error($sformatf("no response: %s", pw.sprint()));
      env.mgr[am].wait_done(at, ok, 20000);
      if (!ok) error($sformatf("no response: %s", at.sprint()));
      rb = incr_txn(wm, 1'b0, base, BLOCK / wbb, plain_id(wm));
      send_wait(rb);
    end
    if (4 * n_race < 3 * n_rounds)
      error($sformatf(
            "the write had its B before the atomic was sent in %0d of %0d rounds",
            n_rounds - n_race,
            n_rounds
            ));
  endtask

  virtual function void report();
    $display("HK_INFO %s: %0d rounds, the write in flight when the atomic was sent in %0d", name,
             n_rounds, n_race);
    report_exatom();
  endfunction
endclass
