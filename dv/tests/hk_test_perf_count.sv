// Hickory-AXI test perf_count: counter reconciliation. Every counter of every group against the
// testbench's own count (hk_perf_model, from the observed fabric signals and the testbench's
// own latency list), exactly, over random traffic with backpressure: per round the groups are
// bound to distinct sources (rounds shift the binding, so every source of the configuration is
// observed) with random filters and histogram bins, cleared and started; random traffic with
// random valid gaps, ready backpressure, latency, reordering, error responses and decode errors
// runs on every manager; a snapshot is taken and every register read back while the traffic
// runs (the live counters go on) and again after it has drained and the monitor is stopped.
// One round runs with a TDMA table on two subordinates so that the slot counters count. The
// model also checks idle + arbitration + transfer = the counted cycles of every group.
// Covers: performance monitor page, "Cycle accounting", "Stall causes", "TDMA slot use",
// "Filter", "Latency histogram and statistics", "Control" (start, stop, snapshot, clear).
class hk_test_perf_count extends hk_test_mon_base;
  int unsigned n_rounds;
  int unsigned n_per_mgr;

  function new();
    super.new("perf_count");
    n_rounds = 4;
    n_per_mgr = (hk_dv_cfg::num_mgr > 2) ? 40 : 250;
    max_cycles = 600_000;
    // Minima from the body: n_rounds x n_per_mgr random transactions per manager, half of
    // them reads; two snapshots a round, each reading every counter of every group (at least
    // 20 of a group's 30 words exact), every group enabled from its round's clear; after each
    // drain at least one group of the round has a filter that the port count can apply.
    min_rd = 64'(n_rounds * n_per_mgr * hk_dv_cfg::num_mgr / 4);
    min_wr = min_rd;
    min_beats = 64'(n_rounds * n_per_mgr * hk_dv_cfg::num_mgr);
    min_perf_words = 64'(2 * n_rounds * hk_perf_map::perf_groups() * 20);
    min_dsn_identity = 64'(2 * n_rounds * hk_perf_map::perf_groups());
    min_dsn_counts = 64'(n_rounds);
  endfunction

  virtual task body();
    int unsigned n_src;
    n_src = 2 * (hk_dv_cfg::num_mgr + hk_dv_cfg::num_sub);
    for (int unsigned r = 0; r < n_rounds; r++) begin
      env.profile_random(urange(20, 80));
      env.sub_errors(urange(0, 5), urange(0, 3));
      if (r == 1) begin
        tdma_on(0);
        tdma_on(hk_dv_cfg::num_sub - 1);
      end
      pe.perf_ctrl(1'b0);
      bind_spread((r * pe.pm.n_grp) % n_src);
      pe.perf_cmd(1'b0, 1'b1);
      pe.perf_ctrl(1'b1, 1'b0, r[0]);
      send_random(n_per_mgr);
      wait_cycles(urange(200, 600));
      freeze_and_check($sformatf("round %0d under traffic", r));
      env.wait_idle(drain_cycles);
      pe.perf_ctrl(1'b0, 1'b0, r[0]);
      freeze_and_check($sformatf("round %0d after the drain", r), 1'b1);
    end
  endtask
endclass
