// Hickory-AXI benchmark perf_deny_flood: "one manager issuing only denied requests costs the
// others at most 5 %". The firewall of the subordinate of hk_perf_node_base gets one region over
// 64 KB of its own that every fabric manager but manager 0 may read and write (default action
// allow), loaded before the traffic starts and kept for both phases. Managers 1 to 7 stream
// INCR8 reads and writes to their own 64 KB; in the disturbed phase manager 0 streams INCR8
// reads and writes into the region, each denied (DECERR from the firewall, the writes' W beats
// drained), with OUTSTANDING of each direction in flight; in the baseline it sends nothing (its
// only requests are the denied ones). Figure: managers 1 to 7's beats per cycle, disturbed over
// baseline, at least 0.95.
class hk_perf_deny_flood extends hk_perf_node_base;
  localparam bit [63:0] DENY_OFF = 64'h100_0000;

  hk_fw_prog prog;
  longint unsigned n_denied;

  function new();
    super.new("perf_deny_flood");
    what_special = "manager 0, every request denied by the firewall";
  endfunction

  virtual function bit streams(int unsigned m);
    return m != 0 || disturb;
  endfunction

  virtual function hk_axi_txn next_txn(int unsigned m, bit is_write);
    hk_axi_txn t;
    if (m != 0) return stream_burst(m, is_write);
    t = stream_burst(m, is_write, DENY_OFF);
    n_denied++;
    return t;
  endfunction

  virtual task setup();
    hk_fw_table t;
    bit ok;
    bit [15:0] all;
    if (!hk_dv_cfg::has_fw) begin
      error("the design has no firewall");
      return;
    end
    prog = new(env);
    all = 16'((32'd1 << hk_dv_cfg::num_fmgr) - 32'd1);
    t = new(hk_dv_cfg::fw_regions, hk_dv_cfg::num_fmgr, hk_dv_cfg::addr_w);
    t.default_allow = 1'b1;
    t.en[0] = 1'b1;
    t.base[0] = 32'(sub_addr(DENY_OFF) >> 12);
    t.limit[0] = 32'((sub_addr(DENY_OFF) + MGR_WINDOW - 1) >> 12);
    t.rd_mask[0] = all & ~16'd1;
    t.wr_mask[0] = all & ~16'd1;
    t.adm[0] = 6'b111111;
    prog.load_table(target_sub, t, 20000, ok);
    if (!ok) error("the firewall commit did not complete");
  endtask

  virtual function void report();
    $display("HK_PERF %s: manager 0 sent %0d requests into the denied region", name, n_denied);
    if (n_denied == 0) error("no denied request was sent");
    super.report();
  endfunction
endclass
