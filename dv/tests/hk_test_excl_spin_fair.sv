// Hickory-AXI test excl_spin_fair: the exclusive monitor's liveness rule among competing
// exclusives (exclusive monitor page, "Liveness rule"): with k managers spinning on one word
// (exclusive read, then the exclusive write of the value plus one, repeated), no pair fails
// more than k times in a row, for k up to the number of monitors, as long as every exclusive
// write reaches the unit within HOLD cycles of its read's forward (here the subordinate
// answers reads within 40 cycles). Each of k = min(managers, monitors) managers spins with one
// ID until it has n_succ successes; the test fails when a manager fails more than k times in a
// row or never succeeds, and checks the data exactly: the word ends at its start value plus the
// number of successes (every success added one to the value it read). The scoreboard checks
// each response and the memory against the reference model.
class hk_test_excl_spin_fair extends hk_test_exlive_base;
  int unsigned n_succ;
  int unsigned k;
  int unsigned succ[];
  int unsigned fails[];
  int unsigned worst_run[];
  int unsigned tries[];
  int unsigned n_done;

  function new();
    super.new("excl_spin_fair");
    n_succ = 12;
    max_cycles = 600_000;
  endfunction

  // Manager m spins on the word at a until it has n_succ successes (or gives up after a
  // run of failures far past the bound, which has failed the test already).
  task spin(int unsigned m, bit [63:0] a);
    int unsigned run;
    bit [15:0] id;
    hk_axi_txn rd;
    hk_axi_txn wr;
    bit [7:0] v[$];
    bit [63:0] x;
    bit ok;
    run = 0;
    id  = 16'(m % atom_id_lo());
    while (succ[m] < n_succ && run <= 4 * k + 4) begin
      excl_read(m, a, id, 3, rd);
      read_bytes(rd, a, 8, v);
      x = le_value(v) + 64'd1;
      le_bytes(x, 8, v);
      wait_cycles(urange(0, 8));
      excl_write_val(rd, v, wr, ok);
      tries[m]++;
      if (ok) begin
        succ[m]++;
        run = 0;
      end else begin
        fails[m]++;
        run++;
        if (run > worst_run[m]) worst_run[m] = run;
        if (run == k + 1)
          error(
              $sformatf(
              "manager %0d failed %0d exclusive writes in a row on 0x%0h (bound %0d)", m, run, a, k
              ));
      end
      wait_cycles(urange(0, 4));
    end
  endtask

  virtual task body();
    int s;
    bit [63:0] a;
    bit [63:0] x0;
    bit [63:0] x1;
    int unsigned total;
    if (!need_fabric_units()) return;
    s = monitor_sub(1'b0);
    if (s < 0) s = monitor_sub(1'b1);
    if (s < 0) begin
      error("no subordinate with the crossbar's exclusive monitor");
      return;
    end
    k = (hk_dv_cfg::num_mgr < hk_dv_cfg::excl_monitors) ? hk_dv_cfg::num_mgr :
        hk_dv_cfg::excl_monitors;
    if (k < 2) begin
      error("fewer than two managers or monitors to compete");
      return;
    end
    succ = new[k];
    fails = new[k];
    worst_run = new[k];
    tries = new[k];
    sub_latency(s, 10, 40, 2, 10);
    a = rand_addr_in_sub(s) & ~64'(7);
    value_write(0, a, {$urandom, $urandom} & 64'h0000_ffff_ffff_ffff, 8);
    value_read(0, a, 8, x0);
    for (int unsigned m = 0; m < k; m++) begin
      automatic int unsigned mm = m;
      fork
        begin
          spin(mm, a);
          n_done++;
        end
      join_none
    end
    // Not `wait fork`: the environment's own processes are children of this one too.
    wait (n_done == k);
    value_read(0, a, 8, x1);
    total = 0;
    for (int unsigned m = 0; m < k; m++) begin
      total += succ[m];
      if (succ[m] == 0) error($sformatf("manager %0d never succeeded", m));
    end
    if (x1 != x0 + 64'(total))
      error($sformatf(
            "the word went from 0x%0h to 0x%0h after %0d successful increments", x0, x1, total));
  endtask

  virtual function void report();
    for (int unsigned m = 0; m < k; m++)
    $display(
        {
          "HK_INFO %s: manager %0d: %0d tries, %0d successes, %0d",
          " failures, longest failure run %0d (bound %0d)"
        },
        name,
        m,
        tries[m],
        succ[m],
        fails[m],
        worst_run[m],
        k
    );
    report_exatom();
  endfunction
endclass
