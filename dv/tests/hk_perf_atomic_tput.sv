// Hickory-AXI benchmark perf_atomic_tput: "at least 4 atomics in flight at the subordinate
// under a stream of atomics to distinct lines". Managers 0 to 3 each keep PER_MGR one-beat
// atomics in flight (AtomicStore ADD, AtomicLoad ADD, AtomicSwap of 8 bytes, AtomicCompare of 16,
// drawn evenly), every one to a 64-byte line that no other atomic of the run uses, each with an
// ID of its own among its manager's outstanding ones, to the subordinate of hk_perf_node_base
// (reads answered 200 cycles after their AR, so that an atomic's read-modify-write takes about
// as long as the memory's latency). No other traffic goes there.
// In flight at the subordinate, counted at the subordinate port by the testbench: an atomic
// executed by the atomic engine is one read and one write at the port, its read's AR first and
// its write's B last, so the atomics in flight in a cycle are the AR handshakes so far minus
// the B handshakes so far (hk_perf_port_count, sampled every window cycle). Where the
// subordinate executes atomics itself (native) the atomic arrives as one AW and its B: the
// count is AW minus B there.
// Figure against the target of 4: the number of atomics in flight that the subordinate holds
// in at least half of the window's cycles (the median of the per-cycle count), so that a
// transient peak does not meet it and the few cycles in which an engine slot turns over do not
// miss it; the mean and the maximum of the count, the atomics completed per 1,000 cycles, and
// the atomics accepted at the manager ports and not yet answered (mean over the window, from
// the transactions' own stamps) are printed for reference.
class hk_perf_atomic_tput extends hk_perf_node_base;
  localparam int unsigned PER_MGR = 8;
  localparam int unsigned N_MGR = 4;
  localparam int unsigned ID_LO = 128;
  localparam int unsigned MIN_IN_FLIGHT = 4;  // the review's target
  localparam bit [63:0] LINE_OFF = 64'h40_0000;
  localparam bit [5:0] ATOPS[4] = '{6'b010000, 6'b100000, 6'b110000, 6'b110001};

  int unsigned next_line;
  int unsigned next_id[MAX_PORTS];
  hk_axi_txn sent[$];
  longint unsigned win_c0;
  longint unsigned win_c1;
  longint unsigned b_at_c0;
  longint unsigned b_at_c1;

  function new();
    super.new("perf_atomic_tput");
    what_special = "a stream of atomics to distinct lines";
    min_rd = 0;
  endfunction

  virtual function bit streams(int unsigned m);
    return m < N_MGR && m < hk_dv_cfg::num_mgr;
  endfunction

  virtual function hk_axi_txn next_txn(int unsigned m, bit is_write);
    hk_axi_txn t;
    bit [5:0] atop;
    bit [2:0] sz;
    bit [63:0] a;
    if (!is_write) return null;
    atop = ATOPS[$urandom%4];
    sz   = (atop == 6'b110001) ? 3'd4 : 3'd3;
    if (int'(sz) > max_size(m)) sz = 3'(max_size(m));
    a = sub_addr(LINE_OFF + 64'(next_line) * 64'd64);
    next_line++;
    // IDs from ID_LO up in turn: at most PER_MGR + QUEUED of one manager are live, far fewer
    // than the IDs, so an ID comes back only after its atomic has completed.
    t = new_txn(m, 1'b1, a, 2'b01, 8'd0, sz, 16'(ID_LO + next_id[m]));
    next_id[m] = (next_id[m] + 1) % ((1 << hk_dv_cfg::mgr_id_w) - ID_LO);
    t.cache = CACHE_NORMAL_BUF;
    t.prot = 3'b000;
    t.atop = atop;
    fill_wdata(t, 100);
    sent.push_back(t);
    return t;
  endfunction

  // Keeps PER_MGR atomics per manager live (the base keeps OUTSTANDING + QUEUED).
  task feed_atomics();
    hk_axi_txn t;
    while (feeding) begin
      for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
        if (!streams(m)) continue;
        for (int i = live[m][1].size() - 1; i >= 0; i--) begin
          if (live[m][1][i].done || live[m][1][i].aborted) live[m][1].delete(i);
        end
        while (live[m][1].size() < PER_MGR) begin
          t = next_txn(m, 1'b1);
          env.send(t);
          live[m][1].push_back(t);
        end
      end
      wait_cycles(1);
    end
  endtask

  virtual task body();
    if (!fabric_clock_ok()) return;
    if (target_sub >= hk_dv_cfg::num_sub || hk_dv_cfg::rule_of_sub(target_sub) < 0) begin
      error($sformatf("subordinate %0d does not exist or has no address rule", target_sub));
      return;
    end
    start_counters();
    scnt.mode = hk_dv_cfg::sub_native_atomic[target_sub] ? hk_perf_port_count::IN_AW_B :
        hk_perf_port_count::IN_AR_B;
    feeding = 1'b1;
    fork
      feed_atomics();
    join_none
    wait_cycles(warmup);
    scnt.sampling = 1'b1;
    win_c0 = hk_dv_cfg::cycle();
    b_at_c0 = scnt.n_b;
    wait_cycles(window);
    scnt.sampling = 1'b0;
    win_c1 = hk_dv_cfg::cycle();
    b_at_c1 = scnt.n_b;
    feeding = 1'b0;
    ph_done[0] = 1'b1;
    ph_done[1] = 1'b1;
    measured = 1'b1;
  endtask

  // Mean number of atomics accepted at the manager ports (AW handshake) and not yet answered
  // (last response), over the window's cycles.
  function real mgr_mean_in_flight();
    real s;
    longint unsigned lo;
    longint unsigned hi;
    s = 0.0;
    foreach (sent[i]) begin
      if (!sent[i].done) continue;
      lo = (sent[i].t_req > win_c0) ? sent[i].t_req : win_c0;
      hi = (sent[i].t_rsp < win_c1) ? sent[i].t_rsp : win_c1;
      if (hi > lo) s += real'(hi - lo);
    end
    return (win_c1 > win_c0) ? s / real'(win_c1 - win_c0) : 0.0;
  endfunction

  virtual function void report();
    int level;
    string hist;
    if (!measured) begin
      error("no measurement window");
      return;
    end
    hist = "";
    foreach (scnt.hist[k]) hist = {hist, $sformatf(" %0d:%0d", k, scnt.hist[k])};
    $display(
        "HK_PERF %s: %0d managers, %0d atomics each in flight at the manager port, %s", name,
        N_MGR, PER_MGR,
        $sformatf(
            "subordinate %0d (reads after %0d cycles, %s), window %0d cycles after %0d warm-up",
            target_sub, R_LAT,
            hk_dv_cfg::sub_native_atomic[target_sub] ? "native atomics" : "atomic engine",
            win_c1 - win_c0, warmup));
    $display("HK_PERF %s: atomics in flight at the subordinate, cycles per count:%s", name, hist);
    level = scnt.level_at(50);
    figure_ref("atomic_tput_in_flight_mean", scnt.mean_level(), real'(MIN_IN_FLIGHT));
    figure_ref("atomic_tput_in_flight_max", real'(scnt.max_level()), real'(MIN_IN_FLIGHT));
    figure_ref("atomic_tput_per_kcycle",
               (win_c1 > win_c0) ? 1000.0 * real'(b_at_c1 - b_at_c0) / real'(win_c1 - win_c0) : 0.0,
               1000.0 * real'(MIN_IN_FLIGHT) / real'(R_LAT));
    figure_ref("atomic_tput_mgr_in_flight_mean", mgr_mean_in_flight(), real'(MIN_IN_FLIGHT));
    figure("atomic_tput_in_flight", real'(level), real'(MIN_IN_FLIGHT));
  endfunction
endclass
