// Hickory-AXI benchmark base of the subordinate node's benchmarks (subordinate node page, "the
// node's design rule": a local hazard never stalls the port). The traffic: smartnic-main, every
// port on the fabric clock, one subordinate (+HK_PERF_SUB=<s>, default 4, a synchronous 256-bit
// packet-buffer SRAM port behind the atomic engine and the exclusive monitor) that answers
// every read 200 cycles after its AR (the memory latency of the requirements' "Sizing"), the
// others zero-wait; the streaming managers each keep OUTSTANDING full-width INCR8 reads and as
// many INCR8 writes in flight to their own 64 KB of that subordinate, no gaps, no backpressure.
// One simulation runs two phases on the same traffic: the baseline (the disturbing manager
// sends what a subclass gives it without its special requests) and the disturbed phase (with
// them). Each phase has a warm-up and a window. Beats per cycle of a manager: R and W data
// handshakes at its own port in the window (hk_perf_port_count, the testbench's view), over the
// window's aclk cycles. Figure: the other managers' beats per cycle in the disturbed phase over
// the same in the baseline, against 1 - MAX_COST (the review's limit: at most 5 % cost).
virtual class hk_perf_node_base extends hk_perf_base;
  localparam int unsigned R_LAT = 200;  // read latency of the subordinate, cycles
  localparam int unsigned OUTSTANDING = 32;  // per manager and direction: the crossbar's limit
  localparam int unsigned QUEUED = 4;  // waiting in the agent beyond the outstanding ones
  localparam real MAX_COST = 0.05;
  localparam bit [63:0] MGR_WINDOW = 64'h1_0000;  // each manager's own 64 KB

  int unsigned target_sub;
  bit disturb;  // 0: baseline phase, 1: disturbed phase
  bit feeding;
  hk_axi_txn live[MAX_PORTS][2][$];
  int unsigned next_slot[MAX_PORTS][2];
  hk_perf_port_count mcnt[MAX_PORTS];
  hk_perf_port_count scnt;
  // Per phase: data beats of each manager at its port, and the window's cycles.
  longint unsigned ph_beats[2][MAX_PORTS];
  longint unsigned ph_sub_r[2];
  longint unsigned ph_sub_w[2];
  longint unsigned ph_cycles[2];
  bit ph_done[2];
  string what_special;  // the disturbing requests, for the report

  function new(string test_name);
    super.new(test_name);
    target_sub = 4;
    warmup = 1000;
    window = 4000;
    void'($value$plusargs("HK_PERF_SUB=%d", target_sub));
    void'($value$plusargs("HK_PERF_WARMUP=%d", warmup));
    void'($value$plusargs("HK_PERF_WINDOW=%d", window));
    max_cycles = 400_000;
  endfunction

  virtual function void configure();
    super.configure();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      env.mgr_cfg[m].max_out_rd = OUTSTANDING;
      env.mgr_cfg[m].max_out_wr = OUTSTANDING;
    end
    if (target_sub < hk_dv_cfg::num_sub) begin
      env.sub_cfg[target_sub].r_lat_min = R_LAT;
      env.sub_cfg[target_sub].r_lat_max = R_LAT;
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // What a subclass sets
  // ------------------------------------------------------------------------------------------
  // Manager m streams in the current phase.
  virtual function bit streams(int unsigned m);
    return 1'b1;
  endfunction

  // Manager m is one of the "other managers" whose cost the figure measures.
  virtual function bit is_other(int unsigned m);
    return m != 0;
  endfunction

  // The next request of a streaming manager (is_write: its direction's queue).
  virtual function hk_axi_txn next_txn(int unsigned m, bit is_write);
    return stream_burst(m, is_write);
  endfunction

  // Before the traffic starts (firewall tables).
  virtual task setup();
  endtask

  // A process of its own while feeding (the spinning managers); reads disturb.
  virtual task disturber();
  endtask

  // ------------------------------------------------------------------------------------------
  // Traffic
  // ------------------------------------------------------------------------------------------
  // Base address of manager m's own 64 KB at the target subordinate, offset from its region.
  function bit [63:0] own_off(int unsigned m);
    return 64'(m) * MGR_WINDOW;
  endfunction

  // The next full-width INCR8 of manager m through its own 64 KB, IDs 0 to 7.
  function hk_axi_txn stream_burst(int unsigned m, bit is_write, bit [63:0] base_off = '1);
    int unsigned burst_bytes;
    int unsigned n_slots;
    int unsigned d;
    int unsigned slot_ofs;
    bit [63:0] off;
    d = is_write ? 1 : 0;
    burst_bytes = BEATS * hk_dv_cfg::mgr_bytes(m);
    n_slots = int'(MGR_WINDOW) / burst_bytes;
    if (base_off == '1) base_off = own_off(m);
    slot_ofs = (next_slot[m][d] % n_slots) * burst_bytes;
    off = base_off + 64'(slot_ofs);
    next_slot[m][d]++;
    return burst_to(m, is_write, target_sub, off, 16'(next_slot[m][d] % 8));
  endfunction

  // Address of byte offset off in the target subordinate's region.
  function bit [63:0] sub_addr(bit [63:0] off);
    int k;
    k = hk_dv_cfg::rule_of_sub(target_sub);
    if (k < 0) return off;
    return hk_dv_cfg::rule_base[k] + off;
  endfunction

  // Keeps every streaming manager at OUTSTANDING + QUEUED live transactions per direction.
  task feed();
    hk_axi_txn t;
    while (feeding) begin
      for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
        for (int unsigned d = 0; d < 2; d++) begin
          for (int i = live[m][d].size() - 1; i >= 0; i--) begin
            if (live[m][d][i].done || live[m][d][i].aborted) live[m][d].delete(i);
          end
          if (!feeding || !streams(m)) continue;
          while (live[m][d].size() < OUTSTANDING + QUEUED) begin
            t = next_txn(m, d != 0);
            if (t == null) break;
            env.send(t);
            live[m][d].push_back(t);
          end
        end
      end
      wait_cycles(1);
    end
  endtask

  // One phase: warm-up, then the window; the beats of every manager port and of the target
  // subordinate's port.
  task run_phase(int unsigned p);
    longint unsigned c0;
    wait_cycles(warmup);
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) mcnt[m].clear();
    scnt.clear();
    c0 = hk_dv_cfg::cycle();
    wait_cycles(window);
    ph_cycles[p] = hk_dv_cfg::cycle() - c0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++)
      ph_beats[p][m] = mcnt[m].r_beats + mcnt[m].w_beats;
    ph_sub_r[p] = scnt.r_beats;
    ph_sub_w[p] = scnt.w_beats;
    ph_done[p]  = 1'b1;
  endtask

  function void start_counters();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      mcnt[m] = new(hk_dv_cfg::mgr_vif[m]);
      mcnt[m].start();
    end
    scnt = new(hk_dv_cfg::sub_vif[target_sub]);
    scnt.start();
  endfunction

  virtual task body();
    if (!fabric_clock_ok()) return;
    if (target_sub >= hk_dv_cfg::num_sub || hk_dv_cfg::rule_of_sub(target_sub) < 0) begin
      error($sformatf("subordinate %0d does not exist or has no address rule", target_sub));
      return;
    end
    start_counters();
    setup();
    disturb = 1'b0;
    feeding = 1'b1;
    fork
      feed();
      disturber();
    join_none
    run_phase(0);
    disturb = 1'b1;
    run_phase(1);
    feeding  = 1'b0;
    measured = 1'b1;
  endtask

  function real bpc(int unsigned p, longint unsigned beats);
    return (ph_cycles[p] == 0) ? 0.0 : real'(beats) / real'(ph_cycles[p]);
  endfunction

  virtual function void report();
    real   others[2];
    string tag;
    if (!ph_done[0] || !ph_done[1]) begin
      error("a measurement window did not complete");
      return;
    end
    $display("HK_PERF %s: subordinate %0d (%0d bits, reads answered after %0d cycles), %s", name,
             target_sub, hk_dv_cfg::sub_port_data_w[target_sub], R_LAT,
             $sformatf("INCR8 streams, %0d per direction in flight; disturbing: %s", OUTSTANDING,
                       what_special));
    $display("HK_PERF %s: windows of %0d and %0d cycles, each after %0d warm-up cycles", name,
             ph_cycles[0], ph_cycles[1], warmup);
    others[0] = 0.0;
    others[1] = 0.0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      tag = is_other(m) ? "other" : "disturbing";
      $display("HK_PERF %s m%0d (%s, %0d bits): baseline %0.3f, disturbed %0.3f beats/cycle", name,
               m, tag, hk_dv_cfg::mgr_port_data_w[m], bpc(0, ph_beats[0][m]), bpc(1, ph_beats[1][m]
               ));
      if (is_other(m)) begin
        others[0] += bpc(0, ph_beats[0][m]);
        others[1] += bpc(1, ph_beats[1][m]);
      end
    end
    $display("HK_PERF %s s%0d: baseline R %0.3f W %0.3f, disturbed R %0.3f W %0.3f beats/cycle",
             name, target_sub, bpc(0, ph_sub_r[0]), bpc(0, ph_sub_w[0]), bpc(1, ph_sub_r[1]), bpc(
             1, ph_sub_w[1]));
    figure_ref({name, "_others_baseline_beats_per_cycle"}, others[0], others[0]);
    figure_ref({name, "_others_disturbed_beats_per_cycle"}, others[1], others[0]);
    if (others[0] <= 0.0) begin
      error("the other managers moved no beat in the baseline window");
      return;
    end
    figure({name, "_others_beats_ratio"}, others[1] / others[0], 1.0 - MAX_COST);
  endfunction
endclass
