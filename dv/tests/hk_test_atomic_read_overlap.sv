// Hickory-AXI test atomic_read_overlap: the requirements' directed corner case "an atomic
// overlapping an in-flight read to the same bytes", with the race created in both orders. On a
// subordinate whose atomics the crossbar's atomic engine executes (else one with native
// atomics), answering reads after 60 to 120 cycles, per round: manager 1 writes a known pattern
// into a 4-beat block; manager 0's atomic of a random kind and size covers bytes inside it (an
// AtomicCompare matches the pattern in half of the rounds).
// - Even rounds, the read older: manager 1 reads the block; once the subordinate holds that
//   read (its AR was accepted there and its data not yet returned), the atomic is sent. The
//   atomic must wait for the read (atomic engine page, "Address-range hazard lock", older
//   traffic): the read returns the pattern, and the atomic's original value (AtomicLoad,
//   AtomicSwap, AtomicCompare) is the pattern too; the test checks both against the pattern
//   it wrote.
// - Odd rounds, the atomic older: the atomic is sent, and while it is in flight (no response
//   yet) manager 1 reads the block and writes its first beat; the hazard lock holds both until
//   the atomic's write is done, so the read returns the atomic's result (checked by the
//   scoreboard against the model's memory) and the atomic's original value is the pattern.
// A round counts as a race only when the overlap was in flight (the read held at the
// subordinate when the atomic was sent; the atomic without its response when the read was
// sent); the test requires a race in at least three quarters of the rounds of each order. A
// read-back after each round checks the memory. The scoreboard checks the data against the
// memory at each request, the atomic's result and the hazard lock against the reference model.
class hk_test_atomic_read_overlap extends hk_test_exlive_base;
  int unsigned n_rounds;
  int unsigned n_race[2];  // rounds with the overlap in flight: [0] read older, [1] atomic older
  int unsigned n_tried[2];
  int unsigned n_checked;

  function new();
    super.new("atomic_read_overlap");
    n_rounds   = 32;
    max_cycles = 400_000;
  endfunction

  // The atomic's original value (its R data) at the bytes of the pattern pw; returns 0 on a
  // difference (reported).
  function bit check_original(int unsigned r, hk_axi_txn pw, hk_axi_txn at, int unsigned am,
                              bit [5:0] atop, int unsigned nb);
    int unsigned ib;
    int unsigned bb;
    ib = (atop == ATOP_COMPARE) ? nb / 2 : nb;
    bb = hk_dv_cfg::mgr_bytes(am);
    if (!hk_atomic_model::returns_data(atop) || at.rdata.size() == 0) return 1'b1;
    for (int unsigned i = 0; i < ib; i++) begin
      bit [63:0] a;
      int unsigned b;
      int v;
      a = at.addr + 64'(i);
      b = int'((a - (at.addr & ~64'(bb - 1))) / 64'(bb));
      v = wbyte_of(pw, a);
      if (v < 0 || b >= at.rdata.size()) continue;
      if (at.rdata[b][8*int'(a%64'(bb))+:8] != 8'(v)) begin
        error($sformatf(
              "round %0d: %s returned original 0x%02h at 0x%0h, the pattern is 0x%02h",
              r,
              hk_atomic_model::name(
                  atop
              ),
              at.rdata[b][8*int'(a%64'(bb))+:8],
              a,
              v
              ));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  virtual task body();
    int s;
    int unsigned rm;
    int unsigned am;
    int id;
    bit [63:0] base;
    bit [5:0] atop;
    int unsigned nb;
    int unsigned off;
    int unsigned bb;
    int unsigned ord;
    hk_axi_txn pw;
    hk_axi_txn rd;
    hk_axi_txn at;
    hk_axi_txn rb;
    hk_axi_txn ow;
    bit ok;
    bit race;
    selfcheck_atomic(100);
    s = engine_sub();
    if (s < 0) s = rand_atomic_sub();
    if (s < 0) begin
      void'(need_fabric_units());
      return;
    end
    sub_latency(s, 60, 120, 0, 4);
    am = 0;
    rm = (hk_dv_cfg::num_mgr > 1) ? 1 : 0;
    bb = hk_dv_cfg::mgr_bytes(rm);
    for (int unsigned r = 0; r < n_rounds; r++) begin
      ord  = r % 2;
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
      if (atop == ATOP_COMPARE && ((r / 2) % 2 == 0)) begin
        bit [7:0] v[$];
        for (int unsigned i = 0; i < nb / 2; i++) v.push_back(8'(wbyte_of(pw, at.addr + 64'(i))));
        set_compare_value(at, v);
      end
      atom_busy[am][16'(id)] = at;
      rd = incr_txn(rm, 1'b0, base, 4, plain_id(rm));
      ow = null;
      n_tried[ord]++;
      if (ord == 0) begin
        env.send(rd);
        for (int unsigned n = 0; n < 400 && env.sub[s].drv.outstanding_rd() == 0; n++)
        wait_cycles(1);
        if (env.sub[s].drv.outstanding_rd() == 0) error("the read never reached the subordinate");
        wait_cycles(urange(0, 20));
        // The race: the read is still held at the subordinate as the atomic is sent.
        race = env.sub[s].drv.outstanding_rd() != 0 && !rd.done;
        env.send(at);
      end else begin
        env.send(at);
        wait_cycles(urange(1, 6));
        race = !at.done;
        env.send(rd);
        // And an overlapping write behind it, which the hazard lock must hold as well.
        ow = incr_txn(rm, 1'b1, base, 1, plain_id(rm));
        fill_wdata(ow, 100);
        env.send(ow);
      end
      if (race) n_race[ord]++;
      env.mgr[rm].wait_done(rd, ok, 20000);
      if (!ok) error($sformatf("no response: %s", rd.sprint()));
      env.mgr[am].wait_done(at, ok, 20000);
      if (!ok) error($sformatf("no response: %s", at.sprint()));
      if (ow != null) begin
        env.mgr[rm].wait_done(ow, ok, 20000);
        if (!ok) error($sformatf("no response: %s", ow.sprint()));
      end
      // The older read returns the pattern, never the atomic's result.
      if (ord == 0 && !hk_dv_cfg::sub_native_atomic[s]) begin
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
      end
      // The atomic's original value is the pattern in both orders (the read does not change it,
      // and the younger write waits for the atomic).
      if (!hk_dv_cfg::sub_native_atomic[s] && check_original(r, pw, at, am, atop, nb)) n_checked++;
      rb = incr_txn(rm, 1'b0, base, 4, plain_id(rm));
      send_wait(rb);
    end
    for (int unsigned o = 0; o < 2; o++) begin
      if (4 * n_race[o] < 3 * n_tried[o])
        error($sformatf(
              "%s older: the overlap was in flight in %0d of %0d rounds (at least 3/4 required)",
              o == 0 ? "read" : "atomic",
              n_race[o],
              n_tried[o]
              ));
    end
  endtask

  virtual function void report();
    $display("HK_INFO %s: races %0d of %0d rounds with the read older, %0d of %0d with the %s %0d",
             name, n_race[0], n_tried[0], n_race[1], n_tried[1],
             "atomic older; original values checked in", n_checked);
    report_exatom();
  endfunction
endclass
