// Hickory-AXI benchmark perf_latency: the requirements' third performance target, "with no
// contention on synchronous ports, AR is presented at the subordinate within 4 cycles of
// acceptance, and the first R beat reaches the manager within 3 cycles of the subordinate's".
// Paths: every manager port and subordinate port that the configuration marks synchronous and
// that runs at the fabric width (no converter on the path); every port on the fabric clock.
// One read at a time (1, 4 and 8 beats, several per path), zero-latency subordinates, no
// backpressure. AR: cycles from the AR handshake at the manager port to the AR handshake at
// the subordinate port; R: cycles from the first R beat's handshake at the subordinate port to
// the first R beat's handshake at the manager port. The maxima over all paths are printed beside
// the targets; a miss fails the test.
class hk_perf_latency extends hk_perf_base;
  localparam int unsigned REQ_AR_MAX = 4;  // requirements, performance targets
  localparam int unsigned REQ_R_MAX = 3;
  localparam int unsigned REPS = 6;

  // AR handshakes and first R beats seen at each subordinate port.
  longint unsigned ar_seen[MAX_PORTS][$];
  longint unsigned r_seen[MAX_PORTS][$];
  longint ar_max;
  longint r_max;
  longint ar_sum;
  longint r_sum;
  int unsigned n_samples;
  int unsigned n_paths;

  function new();
    super.new("perf_latency");
    max_cycles = 200_000;
    // Reads only: the traffic minimum of the test base asks for one write too.
    min_wr = 0;
  endfunction

  task watch_sub(int unsigned s);
    virtual hk_axi_if vif;
    bit r_mid;
    vif   = hk_dv_cfg::sub_vif[s];
    r_mid = 1'b0;
    forever begin
      @(vif.mon_cb);
      if (!vif.mon_cb.aresetn) continue;
      if (vif.mon_cb.arvalid && vif.mon_cb.arready) ar_seen[s].push_back(hk_dv_cfg::cycle());
      if (vif.mon_cb.rvalid && vif.mon_cb.rready) begin
        if (!r_mid) r_seen[s].push_back(hk_dv_cfg::cycle());
        r_mid = !vif.mon_cb.rlast;
      end
    end
  endtask

  function bit path_in_scope(int unsigned m, int unsigned s);
    return !hk_dv_cfg::mgr_port_async[m] && !hk_dv_cfg::sub_port_async[s] &&
        hk_dv_cfg::mgr_port_data_w[m] == hk_dv_cfg::data_w &&
        hk_dv_cfg::sub_port_data_w[s] == hk_dv_cfg::data_w;
  endfunction

  virtual task body();
    hk_axi_txn t;
    bit ok;
    longint ar_d;
    longint r_d;
    int unsigned beats;
    if (!fabric_clock_ok()) return;
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      automatic int unsigned ss = s;
      fork
        watch_sub(ss);
      join_none
    end
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
        if (!path_in_scope(m, s)) continue;
        n_paths++;
        for (int unsigned rep = 0; rep < REPS; rep++) begin
          beats = (rep % 3 == 0) ? 1 : ((rep % 3 == 1) ? 4 : 8);
          t = burst_to(m, 1'b0, s, 64'(urange(0, 255)) * 64'h100, rand_id(m), beats);
          ar_seen[s].delete();
          r_seen[s].delete();
          env.send(t);
          env.mgr[m].wait_done(t, ok, 2000);
          wait_cycles(4);
          if (!ok) begin
            error($sformatf("read did not complete: %s", t.sprint()));
            continue;
          end
          if (ar_seen[s].size() != 1 || r_seen[s].size() != 1) begin
            error($sformatf(
                  "subordinate %0d: %0d AR handshakes and %0d first R beats for one read",
                  s,
                  ar_seen[s].size(),
                  r_seen[s].size()
                  ));
            continue;
          end
          ar_d = longint'(ar_seen[s][0]) - longint'(t.t_req);
          r_d  = longint'(t.t_data) - longint'(r_seen[s][0]);
          if (n_samples == 0 || ar_d > ar_max) ar_max = ar_d;
          if (n_samples == 0 || r_d > r_max) r_max = r_d;
          ar_sum += ar_d;
          r_sum += r_d;
          n_samples++;
        end
      end
    end
  endtask

  virtual function void report();
    if (n_samples == 0) begin
      error("no latency sample: no path between synchronous ports at the fabric width");
      return;
    end
    $display("HK_PERF perf_latency: %0d paths between synchronous ports at the fabric width, %s",
             n_paths, $sformatf("%0d reads, one at a time; mean AR %0.2f, mean first R %0.2f",
                                n_samples, real'(ar_sum) / real'(n_samples),
                                real'(r_sum) / real'(n_samples)));
    figure("latency_ar_cycles_max", real'(ar_max), real'(REQ_AR_MAX), 1'b0);
    figure("latency_first_r_cycles_max", real'(r_max), real'(REQ_R_MAX), 1'b0);
  endfunction
endclass
