// Hickory-AXI test trace_stop: stop mode and the trace interrupt (trace page, "Ring, modes,
// start and stop", "Interrupt", "Bad programming"). MODE = 1, START, random traffic until the
// ring is full: then FULL, STOP_FULL and WRAPPED are set (the filling write into the last
// entry moves WR_PTR to 0), ACTIVE falls, IRQ_STATUS bit HK_IRQ_TRACE is set; the decoder
// matches the ENTRIES packets and explains TRACE_LOST by the events observed up to the filling
// write; START with FULL = 1 is refused (PSLVERR); STOP_FULL is cleared by writing 1; CLEAR
// and START again trace; a STOP by command raises no interrupt.
class hk_test_trace_stop extends hk_test_mon_base;
  function new();
    super.new("trace_stop");
    max_cycles = 800_000;
  endfunction

  task irq_bit(output bit v);
    bit [31:0] d;
    bit err;
    pe.rd(hk_perf_map::IRQ_STATUS, d, err);
    v = d[hk_perf_map::IRQ_TRACE];
  endtask

  virtual task body();
    bit [31:0] st;
    bit v;
    bit err;
    env.profile_random(30);
    pe.wr_ok(hk_perf_map::IRQ_STATUS, 32'h0000_FFFF);
    pe.trace_cmd(hk_perf_map::TCMD_CLEAR);
    pe.wr_ok(hk_perf_map::TRACE_CTRL, 32'd1);
    pe.tm.fill_expected = 1'b1;
    pe.trace_cmd(hk_perf_map::TCMD_START);
    // More events than entries.
    send_random(hk_perf_map::trace_entries() / hk_dv_cfg::num_mgr);
    env.wait_idle(drain_cycles);
    pe.trace_status(st);
    if (st[hk_perf_map::TS_ACTIVE] || !st[hk_perf_map::TS_FULL] ||
        !st[hk_perf_map::TS_STOP_FULL] || !st[hk_perf_map::TS_WRAPPED])
      error($sformatf("stop mode after the ring filled: TRACE_STATUS 0x%08h", st));
    irq_bit(v);
    if (!v) error("no HK_IRQ_TRACE after the ring filled in stop mode");
    if (pe.tm.n_irq != 1)
      error($sformatf("%0d trace interrupt pulses for one filling of the ring", pe.tm.n_irq));
    pe.tm.fill_expected = 1'b0;
    dec.read_ring();
    dec.check(1'b1);
    if (dec.wr_ptr != 0) error($sformatf("a full ring: TRACE_WR_PTR %0d, expected 0", dec.wr_ptr));
    // START refused while FULL.
    pe.trace_cmd(hk_perf_map::TCMD_START, 1'b1);
    pe.trace_status(st);
    if (st[hk_perf_map::TS_ACTIVE]) error("START with FULL = 1 set ACTIVE");
    // STOP_FULL is W1C.
    pe.wr_ok(hk_perf_map::TRACE_STATUS, 32'd1 << hk_perf_map::TS_STOP_FULL);
    pe.trace_status(st);
    if (st[hk_perf_map::TS_STOP_FULL]) error("STOP_FULL not cleared by writing 1");
    pe.wr_ok(hk_perf_map::IRQ_STATUS, 32'd1 << hk_perf_map::IRQ_TRACE);
    // CLEAR, START, a few events, STOP by command: no interrupt, the ring holds them.
    pe.trace_cmd(hk_perf_map::TCMD_CLEAR);
    pe.trace_status(st);
    if (st[hk_perf_map::TS_FULL] || st[hk_perf_map::TS_WRAPPED])
      error($sformatf("CLEAR left TRACE_STATUS 0x%08h", st));
    pe.trace_cmd(hk_perf_map::TCMD_START);
    send_random(4);
    env.wait_idle(drain_cycles);
    pe.trace_cmd(hk_perf_map::TCMD_STOP);
    dec.read_ring();
    dec.check();
    irq_bit(v);
    if (v) error("HK_IRQ_TRACE after a STOP command");
    pe.rd(hk_perf_map::TRACE_CTRL, st, err);
    if (st[0] != 1'b1) error("TRACE_CTRL.MODE lost");
  endtask
endclass
