// Hickory-AXI testbench: the environment of the performance-monitor and trace tests, beside
// hk_env: the fabric observer (hk_fab_obs), the performance and trace models it drives, the
// trace link to the scoreboard's transactions, and register access to the two units over APB
// with every performance-monitor read checked against the model. The two units' registers are
// accessed through the APB requester directly: the register model of hk_regs answers for
// hk_regs' own range only.
class hk_perf_env;
  hk_env env;
  hk_fab_obs obs;
  hk_perf_model pm;
  hk_trace_model tm;
  hk_trace_link link;
  int unsigned n_errors;
  longint unsigned n_perf_reads;  // performance-monitor reads checked against the model
  longint unsigned n_perf_words;  // of them counter words compared exactly

  function new(hk_env e);
    env  = e;
    obs  = new(hk_dv_cfg::obs_vif);
    pm   = new(obs);
    tm   = new(obs);
    link = new();
    obs.add_listener(pm);
    obs.add_listener(tm);
    env.taps.push_back(link);
  endfunction

  // After env.start(): the observer joins the observation interface's clients.
  function void start();
    obs.start();
  endfunction

  function void error(string msg);
    n_errors++;
    $error("hk_perf_env: %s", msg);
  endfunction

  function int unsigned errors();
    return n_errors + obs.n_errors + pm.n_errors + pm.thr.n_errors + tm.n_errors;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Raw register access
  // ------------------------------------------------------------------------------------------
  task rd(bit [15:0] addr, output bit [31:0] data, output bit err);
    env.apb.read(addr, data, err);
  endtask

  task wr(bit [15:0] addr, bit [31:0] data, output bit err, input bit [3:0] strb = 4'hF);
    env.apb.write(addr, data, strb);
    err = env.apb.last_slverr;
  endtask

  // A write that must not be refused.
  task wr_ok(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    wr(addr, data, err, strb);
    if (err) error($sformatf("write 0x%08h to 0x%04h: PSLVERR", data, addr));
  endtask

  // ------------------------------------------------------------------------------------------
  // Performance monitor
  // ------------------------------------------------------------------------------------------
  static function bit in_perf(bit [15:0] addr);
    return addr >= hk_perf_map::PERF_FIRST && addr <= hk_perf_map::PERF_LAST;
  endfunction

  // A read checked against the model (data on the defined bits, PSLVERR); returns the data.
  task perf_rd(bit [15:0] addr, output bit [31:0] data, input string what = "");
    bit err;
    bit [31:0] x;
    bit [31:0] care;
    bit x_err;
    rd(addr, data, err);
    pm.read_expect(addr, x, care, x_err);
    n_perf_reads++;
    if (care == '1 && !x_err) n_perf_words++;
    if (err != x_err || ((data ^ x) & care) != 0)
      error($sformatf(
            "read 0x%04h%s: 0x%08h%s, expected 0x%08h%s (defined bits 0x%08h)",
            addr,
            (what == "") ? "" : {" (", what, ")"},
            data,
            err ? " PSLVERR" : "",
            x,
            x_err ? " PSLVERR" : "",
            care
            ));
  endtask

  task perf_check(bit [15:0] addr, input string what = "");
    bit [31:0] d;
    perf_rd(addr, d, what);
  endtask

  // A write whose PSLVERR is checked: only offsets without a register are refused.
  task perf_wr(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    bit [31:0] x;
    bit [31:0] care;
    bit x_err;
    pm.read_expect(addr, x, care, x_err);
    wr(addr, data, err, strb);
    if (err != x_err)
      error($sformatf("write 0x%08h to 0x%04h: PSLVERR %0d, expected %0d", data, addr, err, x_err));
  endtask

  task perf_ctrl(bit run, bit freeze = 1'b0, bit sat = 1'b0, bit freeze_on_ovf = 1'b0);
    bit [31:0] v;
    v = '0;
    v[hk_perf_map::CTRL_RUN] = run;
    v[hk_perf_map::CTRL_FREEZE] = freeze;
    v[hk_perf_map::CTRL_SAT] = sat;
    v[hk_perf_map::CTRL_FREEZE_ON_OVF] = freeze_on_ovf;
    perf_wr(hk_perf_map::PERF_CTRL, v);
  endtask

  task perf_cmd(bit snapshot, bit clear);
    bit [31:0] v;
    v = '0;
    v[hk_perf_map::CMD_SNAPSHOT] = snapshot;
    v[hk_perf_map::CMD_CLEAR] = clear;
    perf_wr(hk_perf_map::PERF_CMD, v);
  endtask

  // GRP_CTRL value of a binding.
  static function bit [31:0] grp_ctrl_val(bit en, bit sub, int unsigned port, bit wr,
                                          int unsigned flt = 0);
    bit [31:0] v;
    v = '0;
    v[hk_perf_map::GC_EN] = en;
    v[hk_perf_map::GC_DIR] = wr;
    v[hk_perf_map::GC_SUB] = sub;
    v[hk_perf_map::GC_PORT_LSB+:3] = 3'(port);
    v[hk_perf_map::GC_FLT_LSB+:2] = 2'(flt);
    return v;
  endfunction

  task grp_wr(int unsigned g, bit [7:0] ofs, bit [31:0] v);
    perf_wr(hk_perf_map::grp_addr(g, ofs), v);
  endtask

  // Every register of group g against the model: control, status, overflow flags, filters,
  // histogram configuration and every counter's snapshot copy.
  task grp_check(int unsigned g);
    string b;
    b = $sformatf("group %0d, %s", g, pm.grp[g].src_str());
    perf_check(hk_perf_map::grp_addr(g, hk_perf_map::GRP_CTRL), {b, " GRP_CTRL"});
    perf_check(hk_perf_map::grp_addr(g, hk_perf_map::GRP_STATUS), {b, " GRP_STATUS"});
    perf_check(hk_perf_map::grp_addr(g, hk_perf_map::GRP_OVF), {b, " GRP_OVF"});
    for (int unsigned k = 0; k < hk_perf_map::N_CNT; k++)
      perf_check(hk_perf_map::cnt_addr(g, k), {b, " ", hk_perf_map::cnt_name(k)});
  endtask

  // The global block and every group (the counters as the last snapshot copied them).
  task perf_check_all();
    perf_check(hk_perf_map::PERF_CTRL, "PERF_CTRL");
    perf_check(hk_perf_map::PERF_STATUS, "PERF_STATUS");
    perf_check(hk_perf_map::PERF_OVF, "PERF_OVF");
    perf_check(hk_perf_map::PERF_INFO, "PERF_INFO");
    perf_check(hk_perf_map::PERF_ELAPSED, "ELAPSED");
    perf_check(hk_perf_map::PERF_SNAP_TIME, "SNAP_TIME");
    for (int unsigned g = 0; g < pm.n_grp; g++) grp_check(g);
  endtask

  // The sum identity of a group in the model (unit page, "Cycle accounting"): idle + arbitration
  // + transfer = the cycles it counted, and transfer = its data beats.
  function void check_identity(int unsigned g);
    longint unsigned s;
    if (pm.grp[g].loaded) return;  // loaded counters start elsewhere
    s = pm.grp[g].live[hk_perf_map::C_IDLE] + pm.grp[g].live[hk_perf_map::C_ARB] +
        pm.grp[g].live[hk_perf_map::C_XFER];
    if (s != pm.grp[g].n_cycles)
      error($sformatf(
            "model group %0d: idle + arbitration + transfer = %0d, counted %0d",
            g,
            s,
            pm.grp[g].n_cycles
            ));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Trace
  // ------------------------------------------------------------------------------------------
  task trace_cmd(int unsigned bit_idx, bit expect_err = 1'b0);
    bit err;
    wr(hk_perf_map::TRACE_CMD, 32'd1 << bit_idx, err);
    if (err != expect_err)
      error($sformatf("TRACE_CMD bit %0d: PSLVERR %0d, expected %0d", bit_idx, err, expect_err));
  endtask

  task trace_status(output bit [31:0] st);
    bit err;
    rd(hk_perf_map::TRACE_STATUS, st, err);
    if (err) error("TRACE_STATUS read: PSLVERR");
  endtask

  // Polls TRACE_STATUS until ACTIVE = 0 and BUSY = 0 (the page's programming sequence).
  task trace_wait_idle(int unsigned max_polls = 200);
    bit [31:0] st;
    for (int unsigned i = 0; i < max_polls; i++) begin
      trace_status(st);
      if (!st[hk_perf_map::TS_ACTIVE] && !st[hk_perf_map::TS_BUSY]) return;
    end
    error($sformatf("trace not idle after %0d polls (TRACE_STATUS 0x%08h)", max_polls, st));
  endtask

  // The filter registers: FILT_CTRL, manager and subordinate masks, ID match and mask, window.
  task trace_filter(bit [5:0] ctrl, bit [7:0] mgr_mask, bit [8:0] sub_mask, bit [7:0] id_match,
                    bit [7:0] id_mask, bit [63:0] lo = 0, bit [63:0] hi = '1);
    wr_ok(hk_perf_map::FILT_CTRL, {26'd0, ctrl});
    wr_ok(hk_perf_map::FILT_MGR, {24'd0, mgr_mask});
    wr_ok(hk_perf_map::FILT_SUB, {23'd0, sub_mask});
    wr_ok(hk_perf_map::FILT_ID, {8'd0, id_mask, 8'd0, id_match});
    wr_ok(hk_perf_map::FILT_ADDR_LO, lo[31:0]);
    wr_ok(hk_perf_map::FILT_ADDR_LO_HI, lo[63:32]);
    wr_ok(hk_perf_map::FILT_ADDR_HI, hi[31:0]);
    wr_ok(hk_perf_map::FILT_ADDR_HI_HI, hi[63:32]);
  endtask

  function void end_check();
    pm.end_check();
  endfunction
endclass
