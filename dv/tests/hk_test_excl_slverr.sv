// Hickory-AXI test excl_slverr: error responses around exclusive accesses at a subordinate with
// the crossbar's exclusive monitor (exclusive monitor page; AMBA AXI protocol specification,
// "Exclusive accesses"). Per round, in turn:
// - a passing exclusive write that the subordinate answers with SLVERR: the monitor passes the
//   error unchanged (B SLVERR at the manager, never EXOKAY), and the write was performed (the
//   subordinate agent applies a write it answers with an error; the read-back shows it);
// - a failing exclusive write (its monitor cleared by another manager's write) while the
//   subordinate answers every write with SLVERR: the monitor answers it itself with OKAY and
//   the subordinate never sees it;
// - an exclusive read answered with SLVERR: it arms nothing, so the exclusive write that
//   follows fails (OKAY);
// - a plain exclusive pair with no error succeeds (EXOKAY).
// The test checks each response code; the scoreboard checks them and the memory against the
// reference model.
class hk_test_excl_slverr extends hk_test_exlive_base;
  int unsigned n_rounds;
  int unsigned n_cases  [4];

  function new();
    super.new("excl_slverr");
    n_rounds   = 24;
    max_cycles = 300_000;
  endfunction

  task expect_resp(string what, hk_axi_txn t, bit [1:0] x);
    if (t.bresp != x)
      error($sformatf(
            "%s: B %s, expected %s: %s",
            what,
            hk_axi_txn::resp_name(
                t.bresp
            ),
            hk_axi_txn::resp_name(
                x
            ),
            t.sprint()
            ));
  endtask

  virtual task body();
    int s;
    int unsigned m;
    int unsigned om;
    int unsigned k;
    bit [63:0] x;
    hk_axi_txn rd;
    hk_axi_txn ew;
    hk_axi_txn pw;
    hk_axi_txn rb;
    if (!need_fabric_units()) return;
    s = monitor_sub(1'b0);
    if (s < 0) s = monitor_sub(1'b1);
    if (s < 0) begin
      error("no subordinate with the crossbar's exclusive monitor");
      return;
    end
    m  = 0;
    om = (hk_dv_cfg::num_mgr > 1) ? 1 : 0;
    sub_latency(s, 2, 10, 2, 10);
    for (int unsigned r = 0; r < n_rounds; r++) begin
      k = r % 4;
      n_cases[k]++;
      x = (rand_addr_in_sub(s) & ~64'(7));
      env.sub_cfg[s].slverr_rd_pct = (k == 2) ? 100 : 0;
      env.sub_cfg[s].slverr_wr_pct = 0;
      rd = excl_read_at(m, x, plain_id(m), 3, 1);
      send_wait(rd);
      env.sub_cfg[s].slverr_rd_pct = 0;
      if (k == 2 && rd.rresp.size() > 0 && rd.rresp[0] != hk_axi_txn::RESP_SLVERR)
        error($sformatf(
              "exclusive read answered %s with SLVERR injected: %s",
              hk_axi_txn::resp_name(
                  rd.rresp[0]
              ),
              rd.sprint()
              ));
      if (k == 1) begin
        pw = plain_write(om, x);
        send_wait(pw);
      end
      if (k == 0 || k == 1) env.sub_cfg[s].slverr_wr_pct = 100;
      ew = excl_write_for(rd);
      send_wait(ew);
      env.sub_cfg[s].slverr_wr_pct = 0;
      case (k)
        0:
        expect_resp("passing exclusive write answered SLVERR below", ew, hk_axi_txn::RESP_SLVERR);
        1: expect_resp("failing exclusive write (monitor cleared)", ew, hk_axi_txn::RESP_OKAY);
        2:
        expect_resp("exclusive write after an exclusive read with SLVERR", ew,
                    hk_axi_txn::RESP_OKAY);
        default: expect_resp("exclusive write", ew, hk_axi_txn::RESP_EXOKAY);
      endcase
      rb = incr_txn(m, 1'b0, x, 1, plain_id(m));
      send_wait(rb);
    end
  endtask

  virtual function void report();
    $display({"HK_INFO %s: %0d passing writes answered SLVERR, %0d failing writes",
              " under SLVERR, %0d reads answered SLVERR, %0d plain pairs"}, name, n_cases[0],
               n_cases[1], n_cases[2], n_cases[3]);
    report_exatom();
  endfunction
endclass
