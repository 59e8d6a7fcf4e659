// Hickory-AXI test decerr_atomic: manager 0 sends atomics that return read data to addresses
// that match no rule of the address map: AtomicLoad (little- and big-endian operations),
// AtomicSwap and AtomicCompare of 4 and 8 bytes (AtomicCompare also of 16 and 32, several
// beats on a 64-bit port). The manager's error responder answers each (architecture
// specification, "Error behaviour"; the atomic engine page's R-beat rule): W drained, a DECERR B,
// and AWLEN + 1 R beats (AtomicCompare: max(1, (AWLEN + 1) / 2)) of zero data with DECERR and
// RLAST on the last. The reference model routes each to the error responder and the scoreboard
// checks the B and every R beat; the manager node's checker counts those R beats as answers to
// decode-error requests.
class hk_test_decerr_atomic extends hk_test_exatom_base;
  int unsigned n_rounds;
  longint unsigned n_sent_err;

  function new();
    super.new("decerr_atomic");
    n_rounds   = 2;
    max_cycles = 200_000;
  endfunction

  virtual task body();
    bit [5:0] kinds[$];
    int unsigned sizes[$];
    int id;
    int unsigned m;
    m = 0;
    kinds = '{6'b100000, 6'b100110, 6'b101100, ATOP_SWAP, ATOP_COMPARE};
    for (int unsigned r = 0; r < n_rounds; r++) begin
      foreach (kinds[k]) begin
        sizes = '{4, 8};
        if (kinds[k] == ATOP_COMPARE) sizes = '{4, 8, 16, 32};
        foreach (sizes[z]) begin
          hk_axi_txn at;
          wait_atom_id(m, id);
          if (id < 0) begin
            error("no atomic ID became free");
            return;
          end
          at = atomic_at(m, rand_unmapped_addr(), kinds[k], sizes[z], 16'(id));
          atom_busy[m][16'(id)] = at;
          n_sent_err++;
          send_wait(at, drain_cycles);
          if (at.done && at.bresp != hk_axi_txn::RESP_DECERR)
            error(
                $sformatf(
                "decode-error atomic answered %s: %s", hk_axi_txn::resp_name(at.bresp), at.sprint()
                ));
          if (at.done && at.rdata.size() != at.atomic_r_beats())
            error($sformatf(
                  "decode-error atomic got %0d R beats, the R-beat rule gives %0d: %s",
                  at.rdata.size(),
                  at.atomic_r_beats(),
                  at.sprint()
                  ));
        end
      end
    end
    min_wr = n_sent_err;
    min_rd = 0;
    min_beats = n_sent_err;
  endtask

  virtual function void report();
    $display("HK_INFO %s: %0d atomics with read data sent to unmapped addresses", name, n_sent_err);
    report_exatom();
  endfunction
endclass
