// Hickory-AXI test drv_smoke: the C driver (sw/hk_driver.c) runs against the RTL through the
// DPI-C bridge (hk_drv_bridge; program dv/dpi/hk_drv_prog.c). Every register access it makes
// is checked by the models (hk_drv_bridge's header); on top of that the test checks what the
// driver returns:
// - INIT: hk_init returns HK_OK and its configuration equals the testbench's (the
//   configuration include: port counts, widths, depths; NUM_FMGR = NUM_MGR + 1, DBG_IDX =
//   NUM_MGR; firewall regions, fault-log depth, counter groups, trace entries);
// - SETUP: a firewall table of two regions on subordinate 0 (manager 0 may not write pages 2-3
//   of its range, the next manager may not read page 0), committed and waited for; a slot table
//   on another subordinate (slots of managers 0 and 1, the debug manager, unreserved ones,
//   owners in the fabric-manager encoding), committed and waited for; a send limit; every
//   counter group bound and started; the trace started in wrap mode with every event admitted;
//   the FAULT interrupt enabled. Every step's return code is HK_OK and the status words show no
//   overlap, bad region, bad frame or bad slot;
// - traffic: four directed accesses with the test's own expectation (the two denied ones
//   DECERR, two allowed ones not), then random traffic with backpressure and decode errors,
//   checked by the scoreboard and the firewall model;
// - COLLECT: the counter snapshot as the driver returns it equals the performance model's
//   snapshot word for word, and the slot counters of managers 0 and 1 show reserved slots (the
//   table is in force); the trace dump, loaded into the trace decoder, matches the trace
//   model's admitted events (hk_trace_decoder::check); the fault-log records as the driver
//   decodes them equal the test's own decoding of the raw words that the fault-log model
//   checked, and the first two are the two directed denials.
class hk_test_drv_smoke extends hk_test_mon_base;
  localparam int unsigned STEP_INIT = 0;
  localparam int unsigned STEP_SETUP = 1;
  localparam int unsigned STEP_COLLECT = 2;
  // Parameter indices of SETUP (hk_drv_prog.c).
  localparam int unsigned P_FW_SUB = 0;
  localparam int unsigned P_FW_REGION = 1;
  localparam int unsigned P_FW_COUNT = 9;
  localparam int unsigned P_ARB_SUB = 10;
  localparam int unsigned P_ARB_SLOTS = 11;
  localparam int unsigned P_ARB_FRAME = 12;
  localparam int unsigned P_ARB_BEATS = 13;
  localparam int unsigned P_ARB_LIMIT_MGR = 14;
  localparam int unsigned P_ARB_LIMIT = 15;
  localparam int unsigned P_ARB_OWNER = 16;
  localparam int unsigned FRAME = 8;
  localparam int unsigned SLOT_BEATS = 4;
  localparam int unsigned FLOG_WORDS = 5;  // INFO, ADDR_LO, ADDR_HI, ATTR, TIME
  localparam int unsigned REC_WORDS = 12;  // words per record in the COLLECT results

  hk_drv_bridge drv;
  int unsigned fw_sub;
  int unsigned arb_sub;
  int unsigned m_other;  // the second manager (manager 0 when there is only one)
  bit [31:0] page0;  // first page of subordinate fw_sub's range
  bit [63:0] deny_wr_addr;
  bit [63:0] deny_rd_addr;
  int unsigned n_per_mgr;

  function new(string test_name = "drv_smoke");
    super.new(test_name);
    max_cycles = 3_000_000;
    decerr_pct = 2;
  endfunction

  virtual function int unsigned errors();
    return super.errors() + ((drv != null) ? drv.n_errors : 0);
  endfunction

  function bit [31:0] fmgr_mask();
    return (32'd1 << (hk_dv_cfg::num_mgr + 1)) - 32'd1;
  endfunction

  task expect_rc(int rc, string what);
    if (rc != 0) error($sformatf("%s returned %0d, expected 0 (HK_OK)", what, rc));
  endtask

  // ------------------------------------------------------------------------------------------
  // INIT
  // ------------------------------------------------------------------------------------------
  task do_init();
    int rc;
    bit [31:0] version;
    bit [31:0] x[17];
    string nm[17];
    drv.run_step(STEP_INIT, rc);
    expect_rc(rc, "hk_init");
    version = drv.take();
    if (version[31:24] != 8'd0) error($sformatf("VERSION 0x%08h: major number not 0", version));
    x = '{
        hk_dv_cfg::num_mgr,
        hk_dv_cfg::num_sub,
        hk_dv_cfg::data_w,
        hk_dv_cfg::addr_w,
        hk_dv_cfg::mgr_id_w,
        32'd1 << hk_dv_cfg::rid_w,
        hk_dv_cfg::fid_w,
        hk_dv_cfg::max_out_rd,
        hk_dv_cfg::max_out_wr,
        hk_dv_cfg::w_order_depth,
        hk_dv_cfg::user_w,
        hk_dv_cfg::num_mgr + 1,
        hk_dv_cfg::num_mgr,
        hk_dv_cfg::fw_regions,
        hk_dv_cfg::fault_log_depth,
        hk_perf_map::perf_groups(),
        hk_perf_map::trace_entries()
    };
    nm = '{
        "num_mgr",
        "num_sub",
        "data_w",
        "addr_w",
        "mgr_id_w",
        "rid_entries",
        "fid_w",
        "max_out_rd",
        "max_out_wr",
        "w_order_depth",
        "user_w",
        "num_fmgr",
        "dbg_idx",
        "fw_regions",
        "fault_log_depth",
        "perf_groups",
        "trace_entries"
    };
    for (int i = 0; i < 17; i++) begin
      bit [31:0] v;
      v = drv.take();
      if (v != x[i])
        error($sformatf("hk_init: cfg.%s = %0d, the configuration has %0d", nm[i], v, x[i]));
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // SETUP
  // ------------------------------------------------------------------------------------------
  task do_setup();
    int rc;
    bit [31:0] st;
    int owner[FRAME];
    int k;
    fw_sub = 0;
    arb_sub = (hk_dv_cfg::num_sub > 1) ? 1 : 0;
    m_other = (hk_dv_cfg::num_mgr > 1) ? 1 : 0;
    k = hk_dv_cfg::rule_of_sub(fw_sub);
    page0 = 32'(hk_dv_cfg::rule_base[k] >> 12);
    deny_wr_addr = {20'd0, page0 + 32'd2, 12'h040};
    deny_rd_addr = {20'd0, page0, 12'h080};
    // Region 0: pages 2-3, every fabric manager reads, all but manager 0 write.
    drv.set_param(P_FW_SUB, fw_sub);
    drv.set_param(P_FW_REGION + 0, page0 + 2);
    drv.set_param(P_FW_REGION + 1, page0 + 3);
    drv.set_param(P_FW_REGION + 2, fmgr_mask());
    drv.set_param(P_FW_REGION + 3, fmgr_mask() & ~32'd1);
    // Region 1: page 0, every fabric manager writes, all but m_other read.
    drv.set_param(P_FW_REGION + 4, page0);
    drv.set_param(P_FW_REGION + 5, page0);
    drv.set_param(P_FW_REGION + 6, fmgr_mask() & ~(32'd1 << m_other));
    drv.set_param(P_FW_REGION + 7, fmgr_mask());
    drv.set_param(P_FW_COUNT, 2);
    // Slot table: managers 0 and m_other, the debug manager (fabric manager NUM_MGR) and
    // unreserved slots.
    owner = '{0, m_other, -1, hk_dv_cfg::num_mgr, 0, -1, m_other, -1};
    drv.set_param(P_ARB_SUB, arb_sub);
    drv.set_param(P_ARB_SLOTS, hk_dv_cfg::arb_slots);
    drv.set_param(P_ARB_FRAME, FRAME);
    drv.set_param(P_ARB_BEATS, SLOT_BEATS);
    drv.set_param(P_ARB_LIMIT_MGR, 0);
    drv.set_param(P_ARB_LIMIT, 4);
    for (int i = 0; i < FRAME; i++) drv.set_param(P_ARB_OWNER + i, 32'(owner[i]));
    drv.run_step(STEP_SETUP, rc);
    expect_rc(rc, "the SETUP step");
    expect_rc(int'(drv.take()), "hk_fw_program");
    expect_rc(int'(drv.take()), "hk_fw_wait_commit");
    st = drv.take();
    if (st[2] || st[3]) error($sformatf("FW_STATUS 0x%08h after the commit: OVERLAP or BAD", st));
    expect_rc(int'(drv.take()), "hk_arb_set_send_limit");
    expect_rc(int'(drv.take()), "hk_arb_program");
    expect_rc(int'(drv.take()), "hk_arb_wait_swap");
    st = drv.take();
    if (st[2] || st[3])
      error($sformatf("ARB_STATUS 0x%08h after the swap: BAD_FRAME or BAD_SLOT", st));
    expect_rc(int'(drv.take()), "hk_perf_bind");
    expect_rc(int'(drv.take()), "hk_trace_start");
  endtask

  // ------------------------------------------------------------------------------------------
  // Traffic
  // ------------------------------------------------------------------------------------------
  task directed(int unsigned m, bit is_write, bit [63:0] addr, bit deny, string what);
    hk_axi_txn t;
    bit ok;
    bit d;
    t = new_txn(m, is_write, addr, 2'b01, 8'd0, 3'(max_size(m)), 16'd0);
    t.cache = 4'b0011;
    if (is_write) fill_wdata(t, 100);
    env.send(t);
    env.mgr[m].wait_done(t, ok, drain_cycles);
    if (!ok) begin
      error($sformatf("%s: no response within %0d cycles", what, drain_cycles));
      return;
    end
    d = is_write ? (t.bresp == hk_axi_txn::RESP_DECERR) :
        (t.rresp.size() > 0 && t.rresp[0] == hk_axi_txn::RESP_DECERR);
    if (d != deny)
      error($sformatf(
            "%s: %s, expected %s: %s",
            what,
            d ? "DECERR" : "no DECERR",
            deny ? "DECERR" : "no DECERR",
            t.sprint()
            ));
  endtask

  // ------------------------------------------------------------------------------------------
  // COLLECT
  // ------------------------------------------------------------------------------------------
  task do_collect();
    int rc;
    bit [31:0] v;
    bit [31:0] x;
    bit [31:0] care;
    bit xe;
    longint unsigned slot_use[hk_dv_cfg::MAX_PORTS];
    drv.run_step(STEP_COLLECT, rc);
    expect_rc(rc, "the COLLECT step");
    // Counters (the monitor is stopped): the driver's reads against the model's live counters.
    // The monitor has no SNAP_TIME any more: the driver's second word is not compared.
    v = drv.take();
    if (v != 32'(pe.pm.elapsed))
      error($sformatf("hk_perf_snapshot: ELAPSED %0d, model %0d", v, 32'(pe.pm.elapsed)));
    v = drv.take();
    slot_use = '{default: 0};
    for (int unsigned g = 0; g < pe.pm.n_grp; g++) begin
      v = drv.take();
      pe.pm.read_expect(hk_perf_map::grp_addr(g, hk_perf_map::GRP_STATUS), x, care, xe);
      if (((v ^ x) & care) != 0)
        error($sformatf("group %0d: GRP_STATUS 0x%08h, model 0x%08h", g, v, x));
      v = drv.take();
      pe.pm.read_expect(hk_perf_map::grp_addr(g, hk_perf_map::GRP_OVF), x, care, xe);
      if (((v ^ x) & care) != 0)
        error($sformatf("group %0d: GRP_OVF 0x%08h, model 0x%08h", g, v, x));
      for (int unsigned k = 0; k < hk_perf_map::N_CNT; k++) begin
        v = drv.take();
        pe.pm.read_expect(hk_perf_map::cnt_addr(g, k), x, care, xe);
        if (((v ^ x) & care) != 0)
          error($sformatf(
                "group %0d (%s): the driver returned %s = %0d, model %0d",
                g,
                pe.pm.grp[g].src_str(),
                hk_perf_map::cnt_name(
                    k
                ),
                v,
                x
                ));
        // Groups 2m and 2m + 1 are manager m's (hk_drv_prog.c binds them so).
        if (g < 2 * hk_dv_cfg::num_mgr &&
            k inside {hk_perf_map::C_OWN_USED, hk_perf_map::C_OWN_UNUSED, hk_perf_map::C_OTHER_USED})
          slot_use[g/2] += 64'(x);
      end
    end
    if (pe.pm.n_grp >= 2 * (m_other + 1)) begin
      if (slot_use[0] == 0 || slot_use[m_other] == 0)
        error($sformatf(
              {
                "the model's slot counters show no reserved slot of manager 0 (%0d) or ",
                "manager %0d (%0d): the slot table is not in force"
              },
              slot_use[0],
              m_other,
              slot_use[m_other]
              ));
    end
    collect_trace();
    collect_faults();
    void'(drv.take());  // IRQ_STATUS (checked by the register model at its read)
    if (drv.res_pos != drv.n_results())
      error($sformatf("COLLECT returned %0d words, %0d read", drv.n_results(), drv.res_pos));
  endtask

  // The dump into the trace decoder, which matches it against the trace model.
  task collect_trace();
    int unsigned n;
    bit [31:0] entries;
    n = drv.take();
    dec.wr_ptr = 16'(drv.take());
    dec.wrapped = drv.take() != 0;
    dec.lost = drv.take();
    entries = drv.take();
    dec.status = drv.take();
    if (entries != hk_perf_map::trace_entries())
      error($sformatf(
            "hk_trace_read: %0d entries, the ring has %0d", entries, hk_perf_map::trace_entries()));
    if (n != (dec.wrapped ? entries : 32'(dec.wr_ptr)))
      error(
          $sformatf(
          "hk_trace_read returned %0d entries; WR_PTR %0d, wrapped %0d", n, dec.wr_ptr, dec.wrapped
          ));
    dec.ring.delete();
    for (int unsigned i = 0; i < n; i++) begin
      hk_trace_pkt p;
      bit [31:0] w[4];
      for (int k = 0; k < 4; k++) w[k] = drv.take();
      p = new();
      p.unpack({w[3], w[2], w[1], w[0]});
      dec.ring.push_back(p);
    end
    dec.check();
    if (dec.n_matched == 0) error("the trace dump matched no admitted event");
  endtask

  // The driver's records against the test's decoding of the raw head words (registers chapter,
  // "Record words"), which the fault-log model checked at their reads.
  task collect_faults();
    int unsigned n;
    int unsigned n_raw;
    int unsigned pos;
    bit [31:0] r[REC_WORDS];
    bit [31:0] x[REC_WORDS];
    n = drv.take();
    void'(drv.take());  // FLOG_LOST, checked by the model at its read
    n_raw = 0;
    foreach (drv.flog_addr[i]) if (drv.flog_addr[i] == 16'h0C10 && drv.flog_data[i][0]) n_raw++;
    if (n != n_raw)
      error($sformatf("hk_fault_drain returned %0d records, %0d valid heads were read", n, n_raw));
    pos = 0;
    for (int unsigned i = 0; i < n; i++) begin
      bit [31:0] w[FLOG_WORDS];
      for (int k = 0; k < REC_WORDS; k++) r[k] = drv.take();
      while (pos < drv.flog_addr.size() &&
             !(drv.flog_addr[pos] == 16'h0C10 && drv.flog_data[pos][0]))
      pos++;
      if (pos + FLOG_WORDS > drv.flog_addr.size()) begin
        error($sformatf("record %0d: the raw head words are missing", i));
        break;
      end
      for (int k = 0; k < FLOG_WORDS; k++) begin
        if (drv.flog_addr[pos+k] != 16'h0C10 + 16'(4 * k))
          error($sformatf("record %0d: head word %0d read at 0x%04h", i, k, drv.flog_addr[pos+k]));
        w[k] = drv.flog_data[pos+k];
      end
      pos += FLOG_WORDS;
      x = '{
          w[1],
          w[2],
          32'(w[0][31:16]),
          32'(w[0][11:8]),
          32'(w[0][15:12]),
          32'(w[0][3:2]),
          32'(w[0][7:4]),
          32'(w[3][7:0]),
          32'(w[3][10:8]),
          32'(w[3][14:12]),
          w[4],
          32'(w[0][1])
      };
      for (int k = 0; k < REC_WORDS; k++)
      if (r[k] != x[k])
        error($sformatf(
              "record %0d, field %0d: the driver returned 0x%08h, the words give 0x%08h",
              i,
              k,
              r[k],
              x[k]
              ));
      // The first two records are the directed denials (nothing was denied before them).
      if (i == 0 && !(r[11] == 1 && r[3] == 0 && r[5] == 1 && r[6] == 0 && r[4] == fw_sub &&
                      {r[1], r[0]} == deny_wr_addr))
        error($sformatf("record 0 is not manager 0's denied write at 0x%0h: %p", deny_wr_addr, r));
      if (i == 1 && !(r[11] == 0 && r[3] == m_other && r[5] == 1 && r[6] == 1 &&
                      r[4] == fw_sub && {r[1], r[0]} == deny_rd_addr))
        error($sformatf(
              "record 1 is not manager %0d's denied read at 0x%0h: %p", m_other, deny_rd_addr, r));
    end
    if (n < 2) error($sformatf("hk_fault_drain returned %0d records, the two denials at least", n));
  endtask

  virtual task body();
    drv = new(env, pe);
    env.profile_random(30);
    do_init();
    do_setup();
    directed(0, 1'b1, deny_wr_addr, 1'b1, "manager 0 write to region 0");
    directed(m_other, 1'b0, deny_rd_addr, 1'b1, "read to region 1 by the manager it excludes");
    directed(0, 1'b0, deny_wr_addr, 1'b0, "manager 0 read of region 0");
    if (m_other != 0) directed(m_other, 1'b1, deny_wr_addr, 1'b0, "write to region 0");
    // Under a third of the ring in events (about two per transaction).
    n_per_mgr = hk_perf_map::trace_entries() / 6 / hk_dv_cfg::num_mgr;
    send_random(n_per_mgr);
    env.wait_idle(drain_cycles);
    do_collect();
    env.check_irq();
    $display("HK_INFO %s: %0d driver reads, %0d writes (%0d unchecked), %0d PSLVERR", name,
             drv.n_reads, drv.n_writes, drv.n_raw, drv.n_slverr);
  endtask
endclass
