// Hickory-AXI benchmark perf_one_to_one_mon: perf_one_to_one (8 managers to 8 distinct
// subordinates, at least 0.95 data beats per cycle at each subordinate port) with trace and all
// counters enabled (requirements, "Performance targets": "With trace and all counters enabled,
// the first two targets still hold"): every counter group enabled, the trace recording every
// event, from before the traffic to after the window (hk_mon_bench). Figures and their targets
// as perf_one_to_one; the counters are reconciled with the model afterwards.
class hk_perf_one_to_one_mon extends hk_perf_one_to_one;
  hk_perf_env  pe;
  hk_mon_bench mb;

  function new();
    super.new();
    name = "perf_one_to_one_mon";
  endfunction

  virtual task run();
    $display("HK_INFO %s: start", name);
    env = new();
    configure();
    env.build();
    pe = new(env);
    mb = new(pe);
    env.start();
    pe.start();
    reset_dut(reset_cycles);
    mb.enable_all(0);
    body();
    env.wait_idle(drain_cycles);
    mb.finish(name);
    env.end_checks();
    pe.end_check();
    env.report_perf();
    report();
  endtask

  virtual function int unsigned errors();
    return super.errors() + ((pe != null) ? pe.errors() : 0);
  endfunction
endclass
