// Hickory-AXI test trace_badprog: the trace page's "Bad programming" and the register map
// (trace page, "Register access"; registers chapter, "Trace registers"): reset values of every
// register; TRACE_INFO; TRACE_RD_PTR written with ENTRIES, ENTRIES + 5 and 0xFFFF is refused
// with PSLVERR and keeps its value; TRACE_CMD with several command bits is refused and has no
// effect; CLEAR and a TRACE_CTRL write while ACTIVE are refused (MODE unchanged); TRACE_TRIG
// takes every value of its four bits (no code is refused); offsets of the range
// without a register read 0 with PSLVERR and ignore writes; byte strobes on the filter
// registers; after all of it the trace still records and decodes.
class hk_test_trace_badprog extends hk_test_mon_base;
  function new();
    super.new("trace_badprog");
    max_cycles = 300_000;
  endfunction

  task expect_rd(bit [15:0] a, bit [31:0] x, bit x_err, string what, bit [31:0] care = '1);
    bit [31:0] d;
    bit err;
    pe.rd(a, d, err);
    if (err != x_err || ((d ^ x) & care) != 0)
      error($sformatf(
            "%s: read 0x%04h = 0x%08h PSLVERR %0d, expected 0x%08h PSLVERR %0d",
            what,
            a,
            d,
            err,
            x,
            x_err
            ));
  endtask

  task expect_wr(bit [15:0] a, bit [31:0] v, bit x_err, string what, bit [3:0] strb = 4'hF);
    bit err;
    pe.wr(a, v, err, strb);
    if (err != x_err)
      error($sformatf("%s: write 0x%08h to 0x%04h PSLVERR %0d, expected %0d", what, v, a, err, x_err
            ));
  endtask

  virtual task body();
    int unsigned n;
    bit [31:0] all_mgr;
    bit [31:0] all_sub;
    n = hk_perf_map::trace_entries();
    all_mgr = (32'd1 << hk_dv_cfg::num_mgr) - 1;
    all_sub = 32'h100 | ((32'd1 << hk_dv_cfg::num_sub) - 1);
    // Reset values.
    expect_rd(hk_perf_map::TRACE_CTRL, 0, 0, "TRACE_CTRL at reset", 32'h1);
    expect_rd(hk_perf_map::TRACE_STATUS, 0, 0, "TRACE_STATUS at reset", 32'h70F);
    expect_rd(hk_perf_map::TRACE_WR_PTR, 0, 0, "TRACE_WR_PTR at reset", 32'h8000_FFFF);
    expect_rd(hk_perf_map::TRACE_RD_PTR, 0, 0, "TRACE_RD_PTR at reset", 32'h0000_FFFF);
    expect_rd(hk_perf_map::TRACE_LOST, 0, 0, "TRACE_LOST at reset");
    expect_rd(hk_perf_map::TRACE_INFO, {8'd1, 8'd4, 16'(n)}, 0, "TRACE_INFO");
    expect_rd(hk_perf_map::TRACE_TRIG, 0, 0, "TRACE_TRIG at reset", 32'h33);
    expect_rd(hk_perf_map::FILT_CTRL, 32'h0F, 0, "FILT_CTRL at reset", 32'h3F);
    expect_rd(hk_perf_map::FILT_MGR, all_mgr, 0, "FILT_MGR at reset");
    expect_rd(hk_perf_map::FILT_SUB, all_sub, 0, "FILT_SUB at reset");
    expect_rd(hk_perf_map::FILT_ID, 0, 0, "FILT_ID at reset");
    expect_rd(hk_perf_map::FILT_ADDR_LO, 0, 0, "FILT_ADDR_LO at reset");
    expect_rd(hk_perf_map::FILT_ADDR_LO_HI, 0, 0, "FILT_ADDR_LO_HI at reset");
    expect_rd(hk_perf_map::FILT_ADDR_HI, 32'hFFFF_FFFF, 0, "FILT_ADDR_HI at reset");
    expect_rd(hk_perf_map::FILT_ADDR_HI_HI, 32'h0000_00FF, 0, "FILT_ADDR_HI_HI at reset");
    // Read pointer past the ring.
    pe.wr_ok(hk_perf_map::TRACE_RD_PTR, 32'(n / 2));
    expect_wr(hk_perf_map::TRACE_RD_PTR, n, 1, "TRACE_RD_PTR = ENTRIES");
    expect_wr(hk_perf_map::TRACE_RD_PTR, n + 5, 1, "TRACE_RD_PTR = ENTRIES + 5");
    expect_wr(hk_perf_map::TRACE_RD_PTR, 32'hFFFF, 1, "TRACE_RD_PTR = 0xFFFF");
    expect_rd(hk_perf_map::TRACE_RD_PTR, n / 2, 0, "TRACE_RD_PTR after refused writes",
              32'h0000_FFFF);
    pe.wr_ok(hk_perf_map::TRACE_RD_PTR, 32'(n - 1));
    expect_rd(hk_perf_map::TRACE_RD_PTR, n - 1, 0, "TRACE_RD_PTR = ENTRIES - 1", 32'h0000_FFFF);
    // Several command bits.
    expect_wr(hk_perf_map::TRACE_CMD, 32'h3, 1, "TRACE_CMD START and STOP");
    expect_wr(hk_perf_map::TRACE_CMD, 32'h5, 1, "TRACE_CMD START and CLEAR");
    expect_wr(hk_perf_map::TRACE_CMD, 32'h7, 1, "TRACE_CMD all three");
    expect_rd(hk_perf_map::TRACE_STATUS, 0, 0, "TRACE_STATUS after refused commands", 32'h1);
    expect_rd(hk_perf_map::TRACE_CMD, 0, 0, "TRACE_CMD reads 0");
    // TRACE_TRIG: every combination of the START and STOP bits is taken.
    for (int unsigned v = 0; v < 16; v++) begin
      bit [31:0] w;
      w = {26'd0, 2'(v >> 2), 2'd0, 2'(v)};
      expect_wr(hk_perf_map::TRACE_TRIG, w, 0, "TRACE_TRIG");
      expect_rd(hk_perf_map::TRACE_TRIG, w, 0, "TRACE_TRIG read back", 32'h33);
    end
    pe.wr_ok(hk_perf_map::TRACE_TRIG, 32'h00);
    // CLEAR and TRACE_CTRL while active.
    pe.trace_cmd(hk_perf_map::TCMD_START);
    expect_wr(hk_perf_map::TRACE_CMD, 32'h4, 1, "CLEAR while ACTIVE");
    expect_wr(hk_perf_map::TRACE_CTRL, 32'h1, 1, "TRACE_CTRL while ACTIVE");
    expect_rd(hk_perf_map::TRACE_CTRL, 0, 0, "TRACE_CTRL.MODE after a refused write", 32'h1);
    pe.trace_cmd(hk_perf_map::TCMD_STOP);
    pe.trace_wait_idle();
    // Offsets without a register.
    for (int unsigned o = 'h3100; o < 'h3400; o += 4) begin
      bit [15:0] a;
      a = 16'(o);
      if (a inside {hk_perf_map::TRACE_CTRL, hk_perf_map::TRACE_CMD, hk_perf_map::TRACE_STATUS,
                    hk_perf_map::TRACE_WR_PTR, hk_perf_map::TRACE_RD_PTR, hk_perf_map::TRACE_LOST,
                    hk_perf_map::TRACE_INFO, hk_perf_map::TRACE_TRIG, hk_perf_map::FILT_CTRL,
                    hk_perf_map::FILT_MGR, hk_perf_map::FILT_SUB, hk_perf_map::FILT_ID,
                    hk_perf_map::FILT_ADDR_LO, hk_perf_map::FILT_ADDR_LO_HI,
                    hk_perf_map::FILT_ADDR_HI, hk_perf_map::FILT_ADDR_HI_HI,
                    hk_perf_map::TRACE_DATA0, hk_perf_map::TRACE_DATA1, hk_perf_map::TRACE_DATA2,
                    hk_perf_map::TRACE_DATA3})
        continue;
      if (o >= 'h3200 && ($urandom % 8) != 0) continue;  // a sample of the upper part
      expect_rd(a, 0, 1, "offset without a register");
      if (($urandom % 4) == 0) expect_wr(a, $urandom, 1, "write to an offset without a register");
    end
    // Byte strobes on the filter registers.
    pe.wr_ok(hk_perf_map::FILT_ADDR_LO, 32'h1234_5678);
    expect_wr(hk_perf_map::FILT_ADDR_LO, 32'hAABB_CCDD, 0, "FILT_ADDR_LO lanes 1 and 3", 4'b1010);
    expect_rd(hk_perf_map::FILT_ADDR_LO, 32'hAA34_CC78, 0, "FILT_ADDR_LO after a strobed write");
    pe.wr_ok(hk_perf_map::FILT_ID, 32'h0000_0000);
    expect_wr(hk_perf_map::FILT_ID, 32'h00FF_00FF, 0, "FILT_ID lane 2", 4'b0100);
    expect_rd(hk_perf_map::FILT_ID, {8'd0, 8'((1 << hk_dv_cfg::mgr_id_w) - 1), 16'd0}, 0,
              "FILT_ID after a strobed write (bits at and above MGR_ID_W read 0)");
    pe.wr_ok(hk_perf_map::FILT_ADDR_LO, 32'h0);
    pe.wr_ok(hk_perf_map::FILT_ID, 32'h0);
    // Still working: a short trace, decoded.
    pe.trace_cmd(hk_perf_map::TCMD_CLEAR);
    pe.trace_cmd(hk_perf_map::TCMD_START);
    env.profile_random(30);
    send_random(6);
    env.wait_idle(drain_cycles);
    pe.trace_cmd(hk_perf_map::TCMD_STOP);
    dec.read_ring();
    dec.check();
  endtask
endclass
