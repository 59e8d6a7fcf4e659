// Hickory-AXI test perf_badprog: the performance monitor page's "Bad programming" and the
// register map's access rules, each checked against the model:
// - any HIST_CFG.SHIFT is valid: SHIFT 15 in group 0 (every latency in HIST_0), GRP_STATUS bit
//   1 (formerly BAD_BIN) reads 0;
// - a group bound to a port that does not exist (bringup-min: managers 2 to 7, subordinates 3
//   to 7) or, with BIND > 1 (smartnic-main), to a port p with p mod BIND other than g mod BIND:
//   BAD_PORT reads 1 and every counted cycle is idle (CYC_IDLE follows ELAPSED), nothing else
//   counts;
// - filter ranges with LO > HI and BASE > LIMIT match nothing;
// - every offset of the monitor's range without a register and every group block at or above
//   HK_PERF_GROUPS answer PSLVERR and read 0 (sampled: every word of the unused group offsets,
//   of the global block, among them 0x3018 and 0x3024 (formerly SNAP_TIME and PERF_THR_VAL),
//   and of one absent group, and random offsets); writes to read-only registers, to CYC_IDLE
//   and to a counter with a strobe low are ignored without error; byte strobes on RW registers;
//   GRP_CTRL's bits without a field read 0.
class hk_test_perf_badprog extends hk_test_mon_base;
  function new();
    super.new("perf_badprog");
    max_cycles = 400_000;
  endfunction

  virtual task body();
    env.profile_random(40);
    pe.perf_ctrl(1'b0);
    bind_spread(0);
    // SHIFT 15 in group 0, a bad port in group 1 (a missing port, or one outside the binding
    // rule in smartnic-main), LO > HI filters in groups 2 and 3.
    pe.grp_wr(0, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(1'b1, 1'b0, 0, 1'b0));
    pe.grp_wr(0, hk_perf_map::HIST_CFG, 32'd15);
    if (hk_dv_cfg::num_mgr < 8)
      pe.grp_wr(1, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(
                1'b1, 1'b0, urange(hk_dv_cfg::num_mgr, 7), 1'b1));
    else if (hk_perf_map::perf_bind() > 1)
      pe.grp_wr(1, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(1'b1, 1'b0, 2, 1'b1));
    if (hk_dv_cfg::num_sub < 8 && pe.pm.n_grp > 4)
      pe.grp_wr(4, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(
                1'b1, 1'b1, urange(hk_dv_cfg::num_sub, 7), 1'b0));
    else if (hk_dv_cfg::num_sub < 8)
      pe.grp_wr(3, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(
                1'b1, 1'b1, urange(hk_dv_cfg::num_sub, 7), 1'b0));
    pe.grp_wr(2, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(
              1'b1, 1'b0, 0, 1'b1, hk_perf_map::FLT_IDR));
    pe.grp_wr(2, hk_perf_map::FLT_ID, {16'd1, 16'd2});
    if (pe.pm.n_grp > 4) begin
      pe.grp_wr(3, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(
                1'b1, 1'b1, 0, 1'b0, hk_perf_map::FLT_ADDRW));
      pe.grp_wr(3, hk_perf_map::FLT_ADDR_BASE_LO, 32'h0000_2000);
      pe.grp_wr(3, hk_perf_map::FLT_ADDR_BASE_HI, 32'h0);
      pe.grp_wr(3, hk_perf_map::FLT_ADDR_LIMIT_LO, 32'h0000_1000);
      pe.grp_wr(3, hk_perf_map::FLT_ADDR_LIMIT_HI, 32'h0);
    end
    for (int unsigned g = 0; g < pe.pm.n_grp; g++) begin
      pe.perf_check(hk_perf_map::grp_addr(g, hk_perf_map::GRP_STATUS), "GRP_STATUS");
    end
    pe.perf_cmd(1'b0, 1'b1);
    pe.perf_ctrl(1'b1);
    send_random((hk_dv_cfg::num_mgr > 2) ? 30 : 200);
    env.wait_idle(drain_cycles);
    pe.perf_ctrl(1'b0);
    freeze_and_check("bad programming window");
    check_bad_groups();
    unmapped();
    ro_writes();
    strobes();
  endtask

  // The model's view of the bad bindings, stated directly: a bad port counts only idle cycles;
  // a LO > HI filter matches no transaction.
  function void check_bad_groups();
    for (int unsigned g = 0; g < pe.pm.n_grp; g++) begin
      hk_perf_grp_model gm;
      gm = pe.pm.grp[g];
      if (gm.bad_port()) begin
        if (gm.n_idle != gm.n_cycles || gm.live[hk_perf_map::C_XFER] != 0)
          error($sformatf("group %0d bound to a missing port: the model counts other than idle", g
                ));
        $display("HK_INFO %s: group %0d bound to %s: %0d idle cycles", name, g, gm.src_str(),
                 gm.n_idle);
      end
      if (g == 2 && gm.live[hk_perf_map::C_TXNS] != 0)
        error("group 2 (ID range 2..1) counts transactions in the model");
    end
  endfunction

  task unmapped();
    bit [15:0] a;
    // Unused offsets of group 0 and the global block, every word.
    for (int unsigned o = 0; o < 256; o += 4) begin
      a = hk_perf_map::grp_addr(0, 8'(o));
      if (!hk_perf_grp_model::mapped(8'(o))) pe.perf_check(a, "unmapped group offset");
      a = hk_perf_map::PERF_GLB + 16'(o);
      if (!(o <= 32'h14 || o == 32'h20 || o == 32'h28)) pe.perf_check(a, "unmapped global offset");
    end
    // A group block beyond HK_PERF_GROUPS (bringup-min), and random offsets of the range.
    if (pe.pm.n_grp < 16) begin
      for (int unsigned o = 0; o < 256; o += 4)
      pe.perf_check(hk_perf_map::grp_addr(pe.pm.n_grp, 8'(o)), "absent group");
      pe.perf_wr(hk_perf_map::grp_addr(pe.pm.n_grp, hk_perf_map::GRP_CTRL), 32'h1);
    end
    for (int i = 0; i < 60; i++) begin
      a = 16'h2000 + 16'(($urandom % 'h1100) & ~32'h3);
      pe.perf_check(a, "random offset");
    end
    // Writes to unmapped offsets are refused and change nothing.
    pe.perf_wr(hk_perf_map::grp_addr(0, 8'h0C), 32'hFFFF_FFFF);
    pe.perf_wr(hk_perf_map::PERF_GLB + 16'h40, 32'hFFFF_FFFF);
  endtask

  // Read-only registers: writes ignored without PSLVERR.
  task ro_writes();
    pe.perf_wr(hk_perf_map::grp_addr(1, hk_perf_map::GRP_STATUS), 32'hFFFF_FFFF);
    pe.perf_wr(hk_perf_map::PERF_OVF, 32'hFFFF_FFFF);
    pe.perf_wr(hk_perf_map::PERF_INFO, 32'hFFFF_FFFF);
    pe.perf_wr(hk_perf_map::PERF_FORMER_SNAP_TIME, 32'hFFFF_FFFF);
    pe.perf_wr(hk_perf_map::PERF_FORMER_THR_VAL, 32'hFFFF_FFFF);
    pe.perf_wr(hk_perf_map::cnt_addr(1, hk_perf_map::C_IDLE), 32'h1234_5678);
    pe.perf_wr(hk_perf_map::cnt_addr(1, hk_perf_map::C_TXNS), 32'h1234_5678, 4'b0111);
    pe.perf_wr(hk_perf_map::PERF_ELAPSED, 32'h1234_5678, 4'b1110);
    pe.perf_check(hk_perf_map::grp_addr(1, hk_perf_map::GRP_STATUS), "GRP_STATUS after a write");
    pe.perf_check(hk_perf_map::PERF_OVF, "PERF_OVF after a write");
    pe.perf_check(hk_perf_map::PERF_INFO, "PERF_INFO after a write");
    pe.perf_check(hk_perf_map::PERF_FORMER_SNAP_TIME, "0x3018 after a write");
    pe.perf_check(hk_perf_map::PERF_FORMER_THR_VAL, "0x3024 after a write");
    pe.perf_check(hk_perf_map::cnt_addr(1, hk_perf_map::C_IDLE), "CYC_IDLE after a write");
    pe.perf_check(hk_perf_map::cnt_addr(1, hk_perf_map::C_TXNS), "TXNS after a strobed write");
    pe.perf_check(hk_perf_map::PERF_ELAPSED, "ELAPSED after a strobed write");
    pe.perf_check(hk_perf_map::PERF_CMD, "PERF_CMD reads 0");
  endtask

  // Byte strobes on RW registers.
  task strobes();
    for (int unsigned i = 0; i < 12; i++) begin
      int unsigned g;
      bit [7:0] ofs;
      bit [7:0] rw[7] = '{
          hk_perf_map::FLT_ID,
          hk_perf_map::FLT_QOS,
          hk_perf_map::FLT_ADDR_BASE_LO,
          hk_perf_map::FLT_ADDR_BASE_HI,
          hk_perf_map::FLT_ADDR_LIMIT_LO,
          hk_perf_map::FLT_ADDR_LIMIT_HI,
          hk_perf_map::HIST_CFG
      };
      g   = $urandom % pe.pm.n_grp;
      ofs = rw[$urandom%7];
      pe.perf_wr(hk_perf_map::grp_addr(g, ofs), $urandom, 4'($urandom));
      pe.perf_check(hk_perf_map::grp_addr(g, ofs), "after a strobed write");
    end
    // GRP_CTRL written with ones (EN = 0; the monitor is stopped): the bits without a field read
    // 0. The group's binding is restored afterwards.
    for (int unsigned g = 0; g < pe.pm.n_grp; g++) begin
      bit [31:0] keep;
      keep = pe.pm.grp[g].grp_ctrl;
      pe.perf_wr(hk_perf_map::grp_addr(g, hk_perf_map::GRP_CTRL), 32'hFFFF_FFFE);
      pe.perf_check(hk_perf_map::grp_addr(g, hk_perf_map::GRP_CTRL), "GRP_CTRL written with ones");
      pe.perf_wr(hk_perf_map::grp_addr(g, hk_perf_map::GRP_CTRL), keep);
    end
  endtask
endclass
