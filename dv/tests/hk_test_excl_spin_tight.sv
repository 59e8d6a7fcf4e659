// Hickory-AXI test excl_spin_tight: the exclusive monitor's liveness rule (exclusive monitor
// page, "Liveness rule": with k managers spinning on one word, no pair fails more than k times
// in a row, for k up to the number of monitors) with the tightest spin and at both kinds of
// subordinate port. k = min(managers, monitors) managers each spin with one ID on one 4-byte
// word: an exclusive read, and as soon as its data is back the exclusive write of the same
// address and size (the value read plus one), repeated without a pause, until each has n_succ
// successes. The test runs once at the first synchronous subordinate at the fabric width that
// has the crossbar's monitor and once at the first asynchronous one (smartnic-main: S4 and S0;
// bringup-min: S0 and S1); reads are answered within 40 subordinate cycles, so every exclusive
// write reaches the monitor well within its HOLD of the read's forward. Checks per phase: no
// manager fails more than k times in a row (the page's bound, exactly); every manager succeeds;
// the word ends at its start value plus the number of successes (modulo 2^32). The scoreboard
// checks every response and the memory against the reference model (its exclusive model).
class hk_test_excl_spin_tight extends hk_test_exlive_base;
  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned WORD_SIZE = 2;  // AxSIZE of 4 bytes

  int unsigned n_succ;
  int unsigned k;
  int sub_now;
  int unsigned succ[];
  int unsigned fails[];
  int unsigned worst_run[];
  int unsigned tries[];
  bit over[];  // the manager has failed more than k in a row in this phase
  int unsigned n_done;
  // Per phase, for the report: its subordinate, the longest failure run of any manager, tries.
  int unsigned phase_sub[$];
  int unsigned phase_worst[$];
  int unsigned phase_tries[$];

  function new();
    super.new("excl_spin_tight");
    n_succ = 12;
    max_cycles = 1_200_000;
  endfunction

  // The first subordinate with the crossbar's exclusive monitor that is asynchronous (async = 1)
  // or synchronous at the fabric width (async = 0); -1 if none.
  function int spin_sub(bit async);
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      if (!has_monitor(s)) continue;
      if (async && hk_dv_cfg::sub_port_async[s]) return int'(s);
      if (!async && !hk_dv_cfg::sub_port_async[s] &&
          hk_dv_cfg::sub_port_data_w[s] == hk_dv_cfg::data_w)
        return int'(s);
    end
    return -1;
  endfunction

  // Manager m spins on the word at a until it has n_succ successes (or gives up after a run of
  // failures far past the bound, which has failed the test already).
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
      excl_read(m, a, id, WORD_SIZE, rd);
      read_bytes(rd, a, WORD_BYTES, v);
      x = (le_value(v) + 64'd1) & 64'hffff_ffff;
      le_bytes(x, WORD_BYTES, v);
      excl_write_val(rd, v, wr, ok);
      tries[m]++;
      if (ok) begin
        succ[m]++;
        run = 0;
      end else begin
        fails[m]++;
        run++;
        if (run > worst_run[m]) worst_run[m] = run;
        // Once per manager and phase (the run's error limit must leave room for the next
        // phase); the phase's report gives each manager's longest run.
        if (run == k + 1 && !over[m]) begin
          over[m] = 1'b1;
          error($sformatf(
                "manager %0d failed %0d exclusive writes in a row on 0x%0h at subordinate %0d %s",
                m,
                run,
                a,
                sub_now,
                $sformatf(
                    "(bound %0d)", k
                )
                ));
        end
      end
    end
  endtask

  // One phase: k managers spin on a word of subordinate s.
  task phase(int unsigned s);
    bit [63:0] a;
    bit [63:0] x0;
    bit [63:0] x1;
    int unsigned total;
    int unsigned n_try;
    int unsigned worst;
    sub_now = int'(s);
    succ = new[k];
    fails = new[k];
    worst_run = new[k];
    tries = new[k];
    over = new[k];
    n_done = 0;
    sub_latency(s, 10, 40, 2, 10);
    a = rand_addr_in_sub(s) & ~64'(WORD_BYTES - 1);
    value_write(0, a, 64'($urandom), WORD_BYTES);
    value_read(0, a, WORD_BYTES, x0);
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
    value_read(0, a, WORD_BYTES, x1);
    total = 0;
    n_try = 0;
    worst = 0;
    for (int unsigned m = 0; m < k; m++) begin
      total += succ[m];
      n_try += tries[m];
      if (worst_run[m] > worst) worst = worst_run[m];
      if (succ[m] == 0) error($sformatf("subordinate %0d: manager %0d never succeeded", s, m));
    end
    if (x1 != ((x0 + 64'(total)) & 64'hffff_ffff))
      error($sformatf(
            "subordinate %0d: the word went from 0x%0h to 0x%0h after %0d successful increments",
            s,
            x0,
            x1,
            total
            ));
    phase_sub.push_back(s);
    phase_worst.push_back(worst);
    phase_tries.push_back(n_try);
    for (int unsigned m = 0; m < k; m++)
      $display(
          "HK_INFO %s: subordinate %0d, manager %0d: %0d tries, %0d successes, %0d %s %0d %s",
          name,
          s,
          m,
          tries[m],
          succ[m],
          fails[m],
          "failures, longest failure run",
          worst_run[m],
          $sformatf(
              "(bound %0d)", k
          )
      );
  endtask

  virtual task body();
    int s_sync;
    int s_async;
    if (!need_fabric_units()) return;
    k = (hk_dv_cfg::num_mgr < hk_dv_cfg::excl_monitors) ? hk_dv_cfg::num_mgr :
        hk_dv_cfg::excl_monitors;
    if (k < 2) begin
      error("fewer than two managers or monitors to compete");
      return;
    end
    s_sync  = spin_sub(1'b0);
    s_async = spin_sub(1'b1);
    if (s_sync < 0 || s_async < 0) begin
      error($sformatf(
            "needs a synchronous fabric-width and an asynchronous subordinate %s (%0d, %0d)",
            "with the crossbar's exclusive monitor",
            s_sync,
            s_async
            ));
      return;
    end
    phase(s_sync);
    phase(s_async);
  endtask

  virtual function void report();
    foreach (phase_sub[i])
    $display(
        "HK_INFO %s: subordinate %0d: %0d spinners, %0d tries, longest failure run %0d %s",
        name,
        phase_sub[i],
        k,
        phase_tries[i],
        phase_worst[i],
        $sformatf(
            "(bound %0d)", k
        )
    );
    report_exatom();
  endfunction
endclass
