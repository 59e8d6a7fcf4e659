// Hickory-AXI test perf_overflow: counter width, overflow flags and the interrupt (performance
// monitor page, "Counters, width and overflow"). Every counter of one group per phase, and
// ELAPSED, are loaded a little below all ones (LAT_SUM below 2**48) and counting runs under
// traffic, so that they pass all ones:
// - wrap mode: the counters wrap modulo 2**32 (2**48), the GRP_OVF bits of the counters that
//   passed are set, PERF_OVF shows the group, PERF_STATUS.ELAPSED_OVF is set; the unit's
//   interrupt event pulses after each rising flag (the model checks every pulse and every
//   missing one); IRQ_STATUS bit HK_IRQ_PERF is set, and with IRQ_ENABLE's bit the irq output
//   is high; GRP_OVF, ELAPSED_OVF and IRQ_STATUS are cleared by writing 1;
// - saturate mode: the same loads reach all ones and stay there, each with one overflow (the
//   flags are set alike);
// - FREEZE_ON_OVF: counting stops four cycles after the overflowing event, FREEZE and
//   OVF_FROZEN read 1, every group stops at one cycle; CLEAR clears the flags and OVF_FROZEN.
//   The first overflow freezes every counter, so the group must overflow before ELAPSED: its
//   counters are loaded at most 3 below all ones (every counter with an event passes within 4
//   of them) and ELAPSED thousands of cycles below.
// The write to CYC_IDLE (derived, read-only) among the loads is ignored. Every register is
// compared with the model after each phase.
class hk_test_perf_overflow extends hk_test_mon_base;
  function new();
    super.new("perf_overflow");
    max_cycles = 300_000;
  endfunction

  // Loads every counter of group g to a little below all ones (margin below the increments a
  // window brings), ELAPSED too.
  task load_high(int unsigned g, int unsigned margin);
    for (int unsigned k = 0; k < hk_perf_map::N_CNT; k++) begin
      case (k)
        hk_perf_map::C_LAT_SUM_HI: pe.perf_wr(hk_perf_map::cnt_addr(g, k), 32'h0000_FFFF);
        hk_perf_map::C_LAT_MINMAX: ;
        default: pe.perf_wr(hk_perf_map::cnt_addr(g, k), 32'hFFFF_FFFF - 32'(urange(0, margin)));
      endcase
    end
  endtask

  task irq_status(output bit [31:0] v);
    bit err;
    pe.rd(hk_perf_map::IRQ_STATUS, v, err);
    if (err) error("IRQ_STATUS read: PSLVERR");
  endtask

  task phase(string what, bit sat, bit foo);
    bit [31:0] v;
    int unsigned g;
    int unsigned el_margin;
    g = $urandom % pe.pm.n_grp;
    pe.perf_ctrl(1'b0, 1'b0, sat, foo);
    pe.perf_cmd(1'b0, 1'b1);
    bind_spread($urandom % 8);
    el_margin = foo ? urange(5000, 9000) : urange(0, 100);
    load_high(g, foo ? 3 : 40);
    pe.perf_wr(hk_perf_map::PERF_ELAPSED, 32'hFFFF_FFFF - 32'(el_margin));
    pe.wr_ok(hk_perf_map::IRQ_STATUS, 32'h0000_FFFF);
    pe.perf_ctrl(1'b1, 1'b0, sat, foo);
    send_random((hk_dv_cfg::num_mgr > 2) ? 10 : 40);
    env.wait_idle(drain_cycles);
    pe.perf_ctrl(1'b0, pe.pm.frozen(), sat, foo);
    freeze_and_check(what);
    if (pe.pm.grp[g].ovf == 0) error($sformatf("%s: group %0d did not overflow", what, g));
    irq_status(v);
    if (!v[hk_perf_map::IRQ_PERF])
      error(
          $sformatf(
          "%s: IRQ_STATUS 0x%08h without bit %0d after an overflow", what, v, hk_perf_map::IRQ_PERF
          ));
    pe.wr_ok(hk_perf_map::IRQ_ENABLE, 32'd1 << hk_perf_map::IRQ_PERF);
    wait_cycles(4);
    if (!hk_dv_cfg::irq()) error($sformatf("%s: irq low with IRQ_PERF pending and enabled", what));
    pe.wr_ok(hk_perf_map::IRQ_STATUS, 32'd1 << hk_perf_map::IRQ_PERF);
    wait_cycles(4);
    if (hk_dv_cfg::irq()) error($sformatf("%s: irq high after IRQ_PERF was cleared", what));
    pe.wr_ok(hk_perf_map::IRQ_ENABLE, 32'd0);
    // Flags cleared by writing 1 (strobes honoured: lane 0 only first, then all).
    pe.grp_wr(g, hk_perf_map::GRP_OVF, 32'hFFFF_FFFF);
    pe.perf_wr(hk_perf_map::PERF_STATUS, 32'h0000_0006);
    pe.perf_check_all();
    if (foo) begin
      pe.perf_cmd(1'b0, 1'b1);
      pe.perf_check_all();
      pe.perf_ctrl(1'b0, 1'b0, sat, 1'b0);
    end
  endtask

  virtual task body();
    env.profile_random(30);
    phase("wrap", 1'b0, 1'b0);
    phase("saturate", 1'b1, 1'b0);
    phase("freeze on overflow, wrap", 1'b0, 1'b1);
    phase("freeze on overflow, saturate", 1'b1, 1'b1);
  endtask
endclass
