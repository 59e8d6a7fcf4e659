// Hickory-AXI test trace_wrap: the trace in wrap mode, decoded back to the scoreboard's
// transactions (trace page, "Filter", "Packet format", "Ring, modes, start and stop", "Reading
// the ring"). Per round: STOP, wait for ACTIVE = 0 and BUSY = 0, CLEAR, a filter (round 0 the
// reset filter, which admits every event; later rounds random masks, directions, classes, ID
// match, address window, errors only), START, random traffic with backpressure, error
// responses and decode errors, STOP; then the decoder reads the ring over APB and matches every
// packet to an admitted event of the trace model, in order per source, with every field and the
// timestamp, and on the ports without a converter to the port's transaction
// (hk_trace_decoder). Round 0 writes fewer entries than the ring holds (the unwritten entries
// read 0 and stop the read pointer); the last round writes more, so the ring wraps.
class hk_test_trace_wrap extends hk_test_mon_base;
  int unsigned n_rounds;

  function new();
    super.new("trace_wrap");
    n_rounds = 3;
    max_cycles = 800_000;
    // Minima from the body: rounds of 1, 2 and 4 times ENTRIES / 5 / NUM_MGR random
    // transactions per manager (about two events each); rounds 0 and 2 trace every event,
    // round 0 keeps all of them (under half the ring), round 2 wraps the ring (ENTRIES kept);
    // at least half of the managers are ports without a converter, whose request packets meet
    // the routing check.
    min_beats = 64'(hk_perf_map::trace_entries()) / 5 * 7;
    min_rd = min_beats / 4;
    min_wr = min_rd;
    min_trace_pkts = 64'(hk_perf_map::trace_entries());
    min_trace_routed = 64'(hk_perf_map::trace_entries()) / 10;
  endfunction

  task trace_round(int unsigned r, int unsigned n_per_mgr, bit random_filter);
    pe.trace_cmd(hk_perf_map::TCMD_STOP);
    pe.trace_wait_idle();
    pe.trace_cmd(hk_perf_map::TCMD_CLEAR);
    pe.wr_ok(hk_perf_map::TRACE_CTRL, 32'd0);
    if (random_filter) filter_random_trace();
    else pe.trace_filter(6'h0F, 8'hFF, 9'h1FF, 8'd0, 8'd0);
    pe.trace_cmd(hk_perf_map::TCMD_START);
    send_random(n_per_mgr);
    env.wait_idle(drain_cycles);
    pe.trace_cmd(hk_perf_map::TCMD_STOP);
    dec.read_ring();
    dec.check();
    $display("HK_INFO %s: round %0d: %0d events observed, %0d admitted", name, r, pe.tm.n_events,
             pe.tm.n_admitted);
  endtask

  task filter_random_trace();
    bit [5:0] c;
    bit [63:0] lo;
    bit [63:0] hi;
    int k;
    c = 6'($urandom);
    if (!c[0] && !c[1]) c[1] = 1'b1;
    if (!c[2] && !c[3]) c[3] = 1'b1;
    k  = hk_dv_cfg::rule_of_sub($urandom % hk_dv_cfg::num_sub);
    lo = hk_dv_cfg::rule_base[k];
    hi = lo + 64'(urange(1, hot_pages) * PAGE_BYTES);
    pe.trace_filter(c, 8'($urandom | 1), 9'($urandom | 9'h100), 8'($urandom), 8'($urandom % 4), lo,
                    hi);
  endtask

  virtual task body();
    int unsigned per_mgr;
    env.profile_random(40);
    env.sub_errors(5, 2);
    // Events: about two per transaction; round 0 fills under half the ring.
    per_mgr = hk_perf_map::trace_entries() / 5 / hk_dv_cfg::num_mgr;
    trace_round(0, per_mgr, 1'b0);
    trace_round(1, 2 * per_mgr, 1'b1);
    trace_round(2, 4 * per_mgr, 1'b0);
    if (!dec.wrapped) error("the last round did not wrap the ring");
  endtask
endclass
