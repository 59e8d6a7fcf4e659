// Hickory-AXI test exatom_pairs: random exclusives and atomics with more {manager, ID} pairs
// than monitors, on a few words of one subordinate with the crossbar's exclusive monitor and
// atomic engine (exclusive monitor page, "Exclusive read": replacement protection; atomic
// engine page). Every manager runs two exclusive pairs (two IDs), so that pairs outnumber the
// monitors, and one atomic process. Each exclusive pair increments a random word of four by one
// with exclusive read-write sequences until it succeeds, n_incr times; each atomic process adds
// a random amount to a random word with AtomicStore or AtomicLoad ADD (the engine's write
// clears the monitors it overlaps). Checks:
// - no livelock within the page's bound: replacement protection lets no pair lose its monitor by
//   replacement while its exclusive write comes within PROT cycles of its read's forward (here
//   within about 100), so some pair succeeds at least every PROT + HOLD cycles plus the
//   round trips (test bound: 2 * (PROT + HOLD) = 2,048 cycles between successes on the
//   subordinate), and every pair reaches its count;
// - data exact: each word ends at its start value plus the pairs' successful increments and
//   the atomics' operands, and every AtomicLoad returned a value that the test can account for
//   (the scoreboard checks its exact original value against the reference model).
class hk_test_exatom_pairs extends hk_test_exlive_base;
  localparam int unsigned N_WORDS = 4;
  localparam longint unsigned PROGRESS_BOUND = 2048;
  int unsigned n_incr;
  int unsigned n_atom;
  int unsigned n_pairs;
  int unsigned n_done;
  int unsigned n_pairs_done;
  int s;
  bit [63:0] words[N_WORDS];
  longint unsigned w_incr[N_WORDS];
  bit [63:0] w_add[N_WORDS];
  longint unsigned last_succ;
  longint unsigned worst_gap;
  longint unsigned n_tries;
  longint unsigned n_fail;
  bit stop;

  function new();
    super.new("exatom_pairs");
    n_incr = 6;
    n_atom = 10;
    max_cycles = 800_000;
  endfunction

  task pair(int unsigned m, bit [15:0] id);
    int unsigned done_incr;
    int unsigned w;
    hk_axi_txn rd;
    hk_axi_txn wr;
    bit [7:0] v[$];
    bit ok;
    done_incr = 0;
    while (done_incr < n_incr && !stop) begin
      w  = $urandom % N_WORDS;
      ok = 1'b0;
      for (int unsigned t = 0; t < 1000 && !ok && !stop; t++) begin
        excl_read(m, words[w], id, 3, rd);
        read_bytes(rd, words[w], 8, v);
        le_bytes(le_value(v) + 64'd1, 8, v);
        wait_cycles(urange(0, 6));
        excl_write_val(rd, v, wr, ok);
        n_tries++;
        if (ok) begin
          w_incr[w]++;
          if (hk_dv_cfg::cycle() - last_succ > worst_gap)
            worst_gap = hk_dv_cfg::cycle() - last_succ;
          last_succ = hk_dv_cfg::cycle();
        end else begin
          n_fail++;
        end
        wait_cycles(urange(0, 4));
      end
      done_incr++;
    end
  endtask

  task atomics(int unsigned m);
    int id;
    int unsigned w;
    bit [5:0] atop;
    bit [63:0] d;
    bit [7:0] v[$];
    hk_axi_txn at;
    for (int unsigned i = 0; i < n_atom && !stop; i++) begin
      wait_atom_id(m, id);
      if (id < 0) begin
        error("no atomic ID became free");
        return;
      end
      w = $urandom % N_WORDS;
      atop = chance(50) ? 6'b010000 : 6'b100000;  // AtomicStore / AtomicLoad ADD, little-endian
      at = atomic_at(m, words[w], atop, 8, 16'(id));
      d = 64'($urandom % 1000) + 64'd1;
      le_bytes(d, 8, v);
      put_bytes(at, words[w], v);
      atom_busy[m][16'(id)] = at;
      send_wait(at);
      if (at.bresp == hk_axi_txn::RESP_OKAY) w_add[w] += d;
      else
        error($sformatf("atomic ADD answered %s: %s", hk_axi_txn::resp_name(at.bresp), at.sprint()
              ));
      wait_cycles(urange(10, 80));
    end
  endtask

  // Watchdog of progress: some pair succeeds at least every PROGRESS_BOUND cycles.
  task progress_watch();
    while (n_pairs_done < n_pairs && !stop) begin
      wait_cycles(64);
      if (n_pairs_done < n_pairs && hk_dv_cfg::cycle() - last_succ > PROGRESS_BOUND) begin
        error($sformatf(
              "no exclusive write succeeded for %0d cycles (bound %0d): livelock",
              hk_dv_cfg::cycle() - last_succ,
              PROGRESS_BOUND
              ));
        stop = 1'b1;
      end
    end
  endtask

  virtual task body();
    bit [63:0] base;
    bit [63:0] x0[N_WORDS];
    bit [63:0] x1;
    int unsigned ids_per_mgr;
    if (!need_fabric_units()) return;
    s = monitor_sub(1'b0);
    if (s < 0 || !atomic_ok(s)) begin
      error("no subordinate with the crossbar's exclusive monitor and atomic engine");
      return;
    end
    ids_per_mgr = 2;
    while (hk_dv_cfg::num_mgr * ids_per_mgr <= hk_dv_cfg::excl_monitors) ids_per_mgr++;
    n_pairs = hk_dv_cfg::num_mgr * ids_per_mgr;
    sub_latency(s, 10, 40, 2, 10);
    base = rand_addr_in_sub(s) & ~64'(255);
    for (int unsigned w = 0; w < N_WORDS; w++) begin
      words[w] = base + 64'(8 * w) + ((w >= 2) ? 64'd64 : 64'd0);  // two words in each of two lines
      value_write(0, words[w], {$urandom, $urandom} & 64'h0000_ffff_ffff_ffff, 8);
      value_read(0, words[w], 8, x0[w]);
    end
    last_succ = hk_dv_cfg::cycle();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      for (int unsigned j = 0; j < ids_per_mgr; j++) begin
        automatic int unsigned mm = m;
        automatic bit [15:0] id = 16'(j);
        fork
          begin
            pair(mm, id);
            n_pairs_done++;
            n_done++;
          end
        join_none
      end
      begin
        automatic int unsigned mm = m;
        fork
          begin
            atomics(mm);
            n_done++;
          end
        join_none
      end
    end
    fork
      progress_watch();
    join_none
    wait (n_done == n_pairs + hk_dv_cfg::num_mgr);
    stop = 1'b1;
    for (int unsigned w = 0; w < N_WORDS; w++) begin
      value_read(0, words[w], 8, x1);
      if (x1 != x0[w] + 64'(w_incr[w]) + w_add[w])
        error($sformatf(
              "word 0x%0h: 0x%0h at the end, expected 0x%0h + %0d increments + %0d added = 0x%0h",
              words[w],
              x1,
              x0[w],
              w_incr[w],
              w_add[w],
              x0[w] + 64'(w_incr[w]) + w_add[w]
              ));
    end
  endtask

  virtual function void report();
    string line;
    line = $sformatf(
        {
          "HK_INFO %s: %0d pairs on %0d monitors, %0d exclusive tries, %0d failed,",
          " longest time between successes %0d cycles (bound %0d)"
        },
        name,
        n_pairs,
        hk_dv_cfg::excl_monitors,
        n_tries,
        n_fail,
        worst_gap,
        PROGRESS_BOUND
    );
    $display("%s", line);
    report_exatom();
  endfunction
endclass
