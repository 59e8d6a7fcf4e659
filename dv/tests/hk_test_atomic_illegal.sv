// Hickory-AXI test atomic_illegal: atomics that the atomic engine does not take (atomic engine
// page, "Transactions and legality", "Responses, exactly"): a multi-beat AtomicCompare with an
// AWSIZE narrower than the fabric beat (16 or 32 outbound bytes in beats of 4 bytes on the
// 64-bit fabric), and an AtomicCompare of 16 bytes whose address is aligned to its compare
// value but not to its container, sent as INCR (it must be WRAP). The engine answers each with
// SLVERR and max(1, (AWLEN + 1) / 2) R beats of zero data and SLVERR, and sends nothing to the
// subordinate; the reference model predicts exactly that and fails any request of the atomic
// below. A legal AtomicCompare on the same bytes follows each illegal one, and a read-back
// shows the memory unchanged by the illegal one. Runs where the manager port is at the fabric
// width (the shape rules apply to the atomic as the engine sees it).
class hk_test_atomic_illegal extends hk_test_exlive_base;
  int unsigned n_rounds;
  int unsigned n_illegal;

  function new();
    super.new("atomic_illegal");
    n_rounds   = 12;
    max_cycles = 200_000;
  endfunction

  virtual task body();
    int s;
    int id;
    int unsigned m;
    int unsigned fb;
    int unsigned ob;
    int unsigned sz;
    bit [63:0] base;
    hk_axi_txn pw;
    hk_axi_txn at;
    hk_axi_txn ok_at;
    hk_axi_txn rb;
    if (!need_fabric_units()) return;
    s = engine_sub();
    if (s < 0) begin
      error("no subordinate whose atomics the atomic engine executes");
      return;
    end
    m  = 0;
    fb = hk_dv_cfg::data_w / 8;
    if (hk_dv_cfg::mgr_bytes(m) != fb) begin
      error("manager 0 is not at the fabric width");
      return;
    end
    sub_latency(s, 0, 8, 0, 8);
    for (int unsigned r = 0; r < n_rounds; r++) begin
      base = rand_addr_in_sub(s) & ~64'(63);
      pw   = incr_txn(m, 1'b1, base, 64 / fb, plain_id(m));
      fill_wdata(pw, 100);
      send_wait(pw);
      wait_atom_id(m, id);
      if (id < 0) begin
        error("no atomic ID became free");
        return;
      end
      if (r % 2 == 0 && fb >= 8) begin
        // Multi-beat with a narrow size: OB of 16 or 32 bytes in 4-byte beats.
        ob = (r % 4 == 0) ? 16 : 32;
        sz = 2;
        at = new_txn(m, 1'b1, base, 2'b01, 8'(ob / 4 - 1), 3'(sz), 16'(id));
      end else begin
        // 16 bytes at an address aligned to 8 but not to 16, INCR (needs WRAP on a 64-bit
        // fabric; on a wider fabric OB <= BB and AWLEN must be 0).
        ob = 16;
        sz = (fb < 16) ? $clog2(fb) : 2;
        at = new_txn(m, 1'b1, base + 64'd8, 2'b01, 8'(ob / (1 << sz) - 1), 3'(sz), 16'(id));
      end
      at.atop = ATOP_COMPARE;
      at.lock = 1'b0;
      fill_wdata(at, 100);
      atom_busy[m][16'(id)] = at;
      n_atomics++;
      n_illegal++;
      send_wait(at);
      if (at.bresp != hk_axi_txn::RESP_SLVERR)
        error($sformatf(
              "illegal AtomicCompare answered %s, expected SLVERR: %s",
              hk_axi_txn::resp_name(
                  at.bresp
              ),
              at.sprint()
              ));
      // A legal compare on the same bytes still works.
      wait_atom_id(m, id);
      ok_at = atomic_at(m, base, ATOP_COMPARE, 16, 16'(id));
      atom_busy[m][16'(id)] = ok_at;
      send_wait(ok_at);
      if (ok_at.bresp != hk_axi_txn::RESP_OKAY)
        error($sformatf(
              "legal AtomicCompare answered %s: %s",
              hk_axi_txn::resp_name(
                  ok_at.bresp
              ),
              ok_at.sprint()
              ));
      rb = incr_txn(m, 1'b0, base, 64 / fb, plain_id(m));
      send_wait(rb);
    end
  endtask

  virtual function void report();
    $display("HK_INFO %s: %0d illegal atomics sent", name, n_illegal);
    report_exatom();
  endfunction
endclass
