// Hickory-AXI test atomic_overlap_read: the requirements' directed corner case "an atomic
// overlapping an in-flight read to the same bytes", with the read older. On a subordinate whose
// atomics the crossbar's atomic engine executes, answering reads after 60 to 120 cycles: per
// round manager 1 writes a known pattern into a 4-beat block and reads the block back; once the
// subordinate holds that read (its AR has been accepted there), manager 0 sends an atomic of a
// random kind and size on bytes inside the block (an AtomicCompare matches the pattern in half
// of the rounds). The atomic is younger than the read, so the engine must wait for the read
// (subordinate node page, "Ordering rules of the node"): the read returns the pre-atomic data,
// which is the pattern the test wrote, and the atomic's original value (AtomicLoad, AtomicSwap,
// AtomicCompare) is the pattern too; the test checks both against its own pattern, the
// scoreboard checks the result and the hazard lock against the reference model, and a
// read-back after each round checks the memory.
class hk_test_atomic_overlap_read extends hk_test_exlive_base;
  int unsigned n_rounds;
  int unsigned n_checked;

  function new();
    super.new("atomic_overlap_read");
    n_rounds   = 32;
    max_cycles = 400_000;
  endfunction

  virtual task body();
    int s;
    int unsigned rm;
    int unsigned am;
    int id;
    bit [63:0] base;
    bit [5:0] atop;
    int unsigned nb;
    int unsigned ib;
    int unsigned off;
    int unsigned bb;
    hk_axi_txn pw;
    hk_axi_txn rd;
    hk_axi_txn at;
    hk_axi_txn rb;
    bit ok;
    if (!need_fabric_units()) return;
    s = engine_sub();
    if (s < 0) begin
      error("no subordinate whose atomics the atomic engine executes");
      return;
    end
    sub_latency(s, 60, 120, 0, 4);
    am = 0;
    rm = (hk_dv_cfg::num_mgr > 1) ? 1 : 0;
    bb = hk_dv_cfg::mgr_bytes(rm);
    for (int unsigned r = 0; r < n_rounds; r++) begin
      base = rand_addr_in_sub(s) & ~64'(4 * bb - 1);
      pw   = incr_txn(rm, 1'b1, base, 4, plain_id(rm));
      fill_wdata(pw, 100);
      send_wait(pw);
      wait_atom_id(am, id);
      if (id < 0) begin
        error("no atomic ID became free");
        return;
      end
      atop = rand_atop();
      nb   = rand_atomic_bytes(atop);
      if (nb > 4 * bb) nb = 4 * bb;
      off = nb * ($urandom % (4 * bb / nb));
      at  = atomic_at(am, base + 64'(off), atop, nb, 16'(id));
      if (atop == ATOP_COMPARE && (r % 2 == 0)) begin
        bit [7:0] v[$];
        for (int unsigned i = 0; i < nb / 2; i++) v.push_back(8'(wbyte_of(pw, at.addr + 64'(i))));
        set_compare_value(at, v);
      end
      atom_busy[am][16'(id)] = at;
      rd = incr_txn(rm, 1'b0, base, 4, plain_id(rm));
      env.send(rd);
      for (int unsigned n = 0; n < 400 && env.sub[s].drv.outstanding_rd() == 0; n++) wait_cycles(1);
      if (env.sub[s].drv.outstanding_rd() == 0) error("the read never reached the subordinate");
      wait_cycles(urange(0, 20));
      env.send(at);
      env.mgr[rm].wait_done(rd, ok, 20000);
      if (!ok) error($sformatf("no response: %s", rd.sprint()));
      env.mgr[am].wait_done(at, ok, 20000);
      if (!ok) error($sformatf("no response: %s", at.sprint()));
      // The older read returns the pattern, never the atomic's result.
      for (int unsigned i = 0; i < 4 * bb; i++) begin
        int v;
        v = wbyte_of(pw, base + 64'(i));
        if (v >= 0 && byte_of(rd, base + 64'(i)) != 8'(v)) begin
          error($sformatf(
                {
                  "round %0d: the read older than the %s returned 0x%02h",
                  " at 0x%0h, the data before it is 0x%02h"
                },
                r,
                hk_atomic_model::name(
                    atop
                ),
                byte_of(
                    rd, base + 64'(i)
                ),
                base + 64'(i),
                v
                ));
          break;
        end
      end
      // The atomic's original value is the pattern as well.
      ib = (atop == ATOP_COMPARE) ? nb / 2 : nb;
      if (hk_atomic_model::returns_data(atop) && at.rdata.size() > 0) begin
        for (int unsigned i = 0; i < ib; i++) begin
          bit [63:0] a;
          int unsigned b;
          int v;
          a = at.addr + 64'(i);
          b = int'((a - (at.addr & ~64'(hk_dv_cfg::mgr_bytes(am) - 1))) /
                   64'(hk_dv_cfg::mgr_bytes(am)));
          v = wbyte_of(pw, a);
          if (v < 0 || b >= at.rdata.size()) continue;
          if (at.rdata[b][8*int'(a%64'(hk_dv_cfg::mgr_bytes(am)))+:8] != 8'(v)) begin
            error($sformatf(
                  "round %0d: %s returned original 0x%02h at 0x%0h, the pattern is 0x%02h",
                  r,
                  hk_atomic_model::name(
                      atop
                  ),
                  at.rdata[b][8*int'(a%64'(hk_dv_cfg::mgr_bytes(
                      am
                  )))+:8],
                  a,
                  v
                  ));
            break;
          end
        end
      end
      n_checked++;
      rb = incr_txn(rm, 1'b0, base, 4, plain_id(rm));
      send_wait(rb);
    end
  endtask

  virtual function void report();
    $display("HK_INFO %s: %0d rounds with the read older than the atomic", name, n_checked);
    report_exatom();
  endfunction
endclass
