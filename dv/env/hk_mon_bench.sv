// Hickory-AXI testbench: "trace and all counters enabled" for the benchmarks (requirements,
// "Performance targets": with trace and all counters enabled, the first two targets still
// hold). Before the traffic: every group enabled, bound to distinct sources (the subordinate
// under load and the managers first), the monitor cleared and started, the trace cleared and
// started in wrap mode with the reset filter (every event admitted). After the measurement:
// the monitor stopped, a snapshot read back and compared with the model (the counters are
// reconciled under the benchmark's traffic as well), the trace stopped, TRACE_LOST and the
// write pointer reported.
class hk_mon_bench;
  hk_perf_env pe;

  function new(hk_perf_env e);
    pe = e;
  endfunction

  task enable_all(int unsigned first_sub);
    int unsigned n_src;
    n_src = 2 * (hk_dv_cfg::num_mgr + hk_dv_cfg::num_sub);
    pe.perf_ctrl(1'b0);
    for (int unsigned g = 0; g < pe.pm.n_grp; g++) begin
      int unsigned k;
      bit sub;
      int unsigned port;
      // Sources from the subordinate under load on: {sub, port, dir} in that order, wrapping.
      k = (2 * hk_dv_cfg::num_mgr + 2 * first_sub + g) % n_src;
      sub = k >= 2 * hk_dv_cfg::num_mgr;
      port = sub ? (k - 2 * hk_dv_cfg::num_mgr) / 2 : k / 2;
      // The binding rule (BIND > 1): group g observes port g mod BIND; the subordinate ports,
      // reads in the first BIND groups, writes in the next.
      if (hk_perf_map::perf_bind() > 1) begin
        sub  = 1'b1;
        port = g % hk_perf_map::perf_bind();
        k    = (g / hk_perf_map::perf_bind()) % 2;
      end
      pe.grp_wr(g, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(1'b1, sub, port, k[0]));
    end
    pe.perf_cmd(1'b0, 1'b1);
    pe.perf_ctrl(1'b1);
    pe.trace_cmd(hk_perf_map::TCMD_CLEAR);
    pe.wr_ok(hk_perf_map::TRACE_CTRL, 32'd0);
    pe.trace_cmd(hk_perf_map::TCMD_START);
  endtask

  task finish(string name);
    bit [31:0] lost;
    bit [31:0] wp;
    bit err;
    // Stopped: every read shows the same cycle (the monitor has no snapshot copy).
    pe.perf_ctrl(1'b0);
    pe.perf_check_all();
    pe.trace_cmd(hk_perf_map::TCMD_STOP);
    pe.trace_wait_idle();
    pe.rd(hk_perf_map::TRACE_LOST, lost, err);
    pe.rd(hk_perf_map::TRACE_WR_PTR, wp, err);
    $display("HK_PERF %s: every group enabled (%0d), trace active in wrap mode: %0d events %s",
             name, pe.pm.n_grp, pe.tm.n_admitted,
             $sformatf(
                 "admitted, %0d lost, write pointer %0d%s; counters reconciled after %0d cycles",
                 lost, wp[15:0], wp[31] ? " (wrapped)" : "", 32'(pe.pm.elapsed)));
  endtask
endclass
