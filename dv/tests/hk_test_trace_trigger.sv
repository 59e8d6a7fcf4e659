// Hickory-AXI test trace_trigger: start and stop by trigger (trace page, "Ring, modes, start and
// stop": triggers, interrupt). The trace's trigger inputs come from the fault log and from a
// threshold of the performance monitor; the testbench top drives a one-cycle pulse on an input
// in their place (hk_dv_cfg::trig_pulse_req), observed by the trace model like any event.
// Sequence: TRACE_TRIG fault = start, threshold = stop; a threshold pulse while stopped (no
// effect); a fault pulse starts the trace (START_TRIG); traffic; a threshold pulse stops it
// (STOP_TRIG, HK_IRQ_TRACE); the ring is decoded against the events admitted between the two
// pulses; both sticky bits are cleared by writing 1; then the actions swapped (fault = stop,
// threshold = start, TRACE_TRIG bit 0 START, bit 1 STOP per trigger) and a trigger with no
// action bit. The test fails when the testbench cannot drive the trigger inputs.
class hk_test_trace_trigger extends hk_test_mon_base;
  function new();
    super.new("trace_trigger");
    max_cycles = 400_000;
  endfunction

  task pulse(int unsigned k);
    hk_dv_cfg::trig_pulse_req[k] = 1'b1;
    wait (!hk_dv_cfg::trig_pulse_req[k]);
    wait_cycles(3);
  endtask

  task check_status(bit active, bit stop_trig, bit start_trig, string what);
    bit [31:0] st;
    pe.trace_status(st);
    if (st[hk_perf_map::TS_ACTIVE] != active || st[hk_perf_map::TS_STOP_TRIG] != stop_trig ||
        st[hk_perf_map::TS_START_TRIG] != start_trig)
      error($sformatf(
            "%s: TRACE_STATUS 0x%08h, expected ACTIVE %0d STOP_TRIG %0d START_TRIG %0d",
            what,
            st,
            active,
            stop_trig,
            start_trig
            ));
  endtask

  task irq_check(bit x, string what);
    bit [31:0] d;
    bit err;
    pe.rd(hk_perf_map::IRQ_STATUS, d, err);
    if (d[hk_perf_map::IRQ_TRACE] != x)
      error($sformatf(
            "%s: IRQ_STATUS bit %0d is %0d", what, hk_perf_map::IRQ_TRACE, d[hk_perf_map::IRQ_TRACE]
            ));
    if (x) pe.wr_ok(hk_perf_map::IRQ_STATUS, 32'd1 << hk_perf_map::IRQ_TRACE);
  endtask

  task round(int unsigned start_k, int unsigned stop_k);
    bit [31:0] trig;
    trig = '0;
    trig[4*start_k+:2] = 2'd1;
    trig[4*stop_k+:2] = 2'd2;
    pe.trace_cmd(hk_perf_map::TCMD_CLEAR);
    pe.wr_ok(hk_perf_map::TRACE_TRIG, trig);
    pulse(stop_k);
    check_status(1'b0, 1'b0, 1'b0, "stop trigger while stopped");
    irq_check(1'b0, "stop trigger while stopped");
    pulse(start_k);
    check_status(1'b1, 1'b0, 1'b1, "after the start trigger");
    send_random(hk_perf_map::trace_entries() / 8 / hk_dv_cfg::num_mgr + 1);
    env.wait_idle(drain_cycles);
    pulse(stop_k);
    check_status(1'b0, 1'b1, 1'b1, "after the stop trigger");
    irq_check(1'b1, "after the stop trigger");
    send_random(2);  // not traced
    env.wait_idle(drain_cycles);
    dec.read_ring();
    dec.check();
    if (dec.n_matched == 0) error("nothing traced between the trigger pulses");
    pe.wr_ok(hk_perf_map::TRACE_STATUS, 32'h0000_0600);
    check_status(1'b0, 1'b0, 1'b0, "sticky bits cleared");
  endtask

  virtual task body();
    if (!hk_dv_cfg::trig_drive_ok) begin
      error("the testbench cannot drive the trace's trigger inputs in this build");
      return;
    end
    // The testbench drives the trigger input: the threshold model does not pair its pulses.
    pe.pm.thr.check_pulses = 1'b0;
    env.profile_random(30);
    pe.wr_ok(hk_perf_map::IRQ_STATUS, 32'h0000_FFFF);
    round(0, 1);
    round(1, 0);
    // Action none: no effect.
    pe.wr_ok(hk_perf_map::TRACE_TRIG, 32'h0);
    pulse(0);
    pulse(1);
    check_status(1'b0, 1'b0, 1'b0, "triggers with action none");
    if (pe.tm.n_trig_start != 2 || pe.tm.n_trig_stop != 2)
      error($sformatf(
            "the model saw %0d start and %0d stop triggers, the test made 2 each",
            pe.tm.n_trig_start,
            pe.tm.n_trig_stop
            ));
  endtask
endclass
