// Hickory-AXI test fw_commit_starve: a commit under continuous traffic is not starved (firewall
// and fault log page, "Shadow table, commit and configuration check": the commit point is the
// cycle after the first cycle with commit_req high, FW_REGIONS^2 + 3 cycles after the FW_COMMIT
// write's access cycle, whatever the traffic). Both managers keep subordinate 0's AW and AR
// channels busy without a gap while the subordinate takes a request only now and then (AWREADY
// and ARREADY 20 %), so that requests wait at the firewall in almost every cycle; the test then
// commits tables to subordinate 0 several times, alternating two tables (one denies manager 0 a
// page that no traffic uses). Expected: the firewall model checks every commit point's cycle
// exactly; the test's own check: from the FW_COMMIT write to the FW_STATUS read that shows
// PENDING = 0 takes at most BOUND cycles (the commit point plus the APB polls), and the traffic
// keeps completing.
class hk_test_fw_commit_starve extends hk_test_fw_base;
  localparam int unsigned N_COMMITS = 4;
  bit feeding;
  int unsigned bound;

  function new();
    super.new("fw_commit_starve");
    bound = hk_dv_cfg::fw_regions * hk_dv_cfg::fw_regions + 3 + 400;
  endfunction

  virtual function void configure();
    super.configure();
    env.profile_quiet();
    env.sub_cfg[0].awready_pct = 20;
    env.sub_cfg[0].arready_pct = 20;
  endfunction

  task feed(int unsigned m);
    hk_axi_txn   live[$];
    int unsigned i;
    i = 0;
    while (feeding) begin
      for (int k = live.size() - 1; k >= 0; k--) if (live[k].done) live.delete(k);
      while (live.size() < 8) begin
        hk_axi_txn t;
        t = txn(m, (i % 2) != 0, page_addr(0, m, 64 * (i % 32)), 3'b000, 8'd0, -1, 16'(i % 4));
        env.send(t);
        live.push_back(t);
        i++;
      end
      wait_cycles(1);
    end
  endtask

  virtual task body();
    hk_fw_table t[2];
    t[0] = empty_table(1'b1);
    t[1] = empty_table(1'b1);
    set_region(t[1], 0, page_of(page_addr(0, 9)), page_of(page_addr(0, 9)), all_mgrs() & ~16'd1,
               all_mgrs() & ~16'd1, ADM_ALL);
    feeding = 1'b1;
    fork
      feed(0);
      feed(1);
    join_none
    wait_cycles(200);
    for (int unsigned k = 0; k < N_COMMITS; k++) begin
      bit ok;
      bit [31:0] st;
      longint unsigned c0;
      prog.write_table(0, t[(k+1)%2]);
      c0 = hk_dv_cfg::cycle();
      prog.commit(0, bound, ok);
      if (!ok)
        error($sformatf("commit %0d: PENDING still 1 after %0d cycles under traffic", k, bound));
      else
        $display(
            "HK_INFO %s: commit %0d: PENDING 0 seen %0d cycles after the FW_COMMIT write",
            name,
            k,
            hk_dv_cfg::cycle() - c0
        );
    end
    feeding = 1'b0;
    min_rd  = 1;
    min_wr  = 1;
  endtask
endclass
