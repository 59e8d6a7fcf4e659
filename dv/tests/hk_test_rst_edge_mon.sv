// Hickory-AXI testbench: the reset edge of one port, watched at every edge of the port's clock
// (a client of its interface, after the port's agent). With E1 the first edge that samples the
// port's reset pin high and E2 the next one:
// - the crossbar's ready outputs at the port (AWREADY, WREADY and ARREADY at a manager port,
//   BREADY and RREADY at a subordinate port) are low at every edge that samples the reset low,
//   at E1 and at E2 (integration guide, "Resets": during reset and in the cycle after, every
//   ready output is low), when check_ready is set;
// - at a manager port whose agent presents a write and a read from E1 (AMBA AXI, "Reset": the
//   earliest a manager may raise a VALID is after a rising edge that samples ARESETn high),
//   AWVALID, WVALID and ARVALID are high at E2, so that the stimulus is shown to be that early.
// Failures go to the owning test; counts of the checked edges are kept for its report.
typedef class hk_test_base;

class hk_test_rst_edge_mon extends hk_axi_client_pkg::hk_axi_client;
  hk_test_base owner;
  string name;
  bit sub_side;  // 1: a subordinate port
  virtual hk_axi_if vif;
  bit check_ready;
  bit expect_e1;  // manager port: AW, W and AR presented from E1
  // Samples of the reset pin at the last two edges (0 before the first edge).
  bit rst_q1;
  bit rst_q2;
  int unsigned n_ready_checked;  // edges at which the ready outputs were checked
  int unsigned n_e2;  // E2 edges seen
  int unsigned n_e2_valid;  // E2 edges with AWVALID, WVALID and ARVALID all high
  int unsigned n_fail;

  function new(hk_test_base test, string port_name, bit is_sub, virtual hk_axi_if port_vif,
               bit ready_rule, bit valids_from_e1);
    owner = test;
    name = port_name;
    sub_side = is_sub;
    vif = port_vif;
    check_ready = ready_rule;
    expect_e1 = valids_from_e1 && !is_sub;
  endfunction

  virtual function void on_edge();
    bit r0;
    bit [2:0] rdy;
    r0 = vif.mon_cb.aresetn;
    if (sub_side) rdy = {1'b0, vif.mon_cb.bready, vif.mon_cb.rready};
    else rdy = {vif.mon_cb.awready, vif.mon_cb.wready, vif.mon_cb.arready};
    if (check_ready && (!r0 || !rst_q1 || !rst_q2)) begin
      n_ready_checked++;
      if (rdy != 3'b000) fail_ready(r0, rdy);
    end
    // E2: the reset pin high at this edge and the previous one, low at the one before.
    if (r0 && rst_q1 && !rst_q2) begin
      n_e2++;
      if (vif.mon_cb.awvalid && vif.mon_cb.wvalid && vif.mon_cb.arvalid) n_e2_valid++;
      else if (expect_e1) begin
        n_fail++;
        owner.error($sformatf(
                    "%s: at E2 (cycle %0d) AWVALID %0d WVALID %0d ARVALID %0d: %s",
                    name,
                    hk_dv_cfg::cycle(),
                    vif.mon_cb.awvalid,
                    vif.mon_cb.wvalid,
                    vif.mon_cb.arvalid,
                    "the write and the read were not presented from E1"
                    ));
      end
    end
    rst_q2 = rst_q1;
    rst_q1 = r0;
  endfunction

  virtual function void on_reset();
  endfunction

  protected function void fail_ready(bit r0, bit [2:0] rdy);
    string when;
    n_fail++;
    if (n_fail > 8) return;  // the first failures say enough
    when = !r0 ? "in reset" : (!rst_q1 ? "at E1" : "at E2, the cycle after reset");
    if (sub_side)
      owner.error($sformatf(
                  "%s: cycle %0d, %s: BREADY %0d RREADY %0d (every ready output low)",
                  name,
                  hk_dv_cfg::cycle(),
                  when,
                  rdy[1],
                  rdy[0]
                  ));
    else
      owner.error($sformatf(
                  "%s: cycle %0d, %s: AWREADY %0d WREADY %0d ARREADY %0d (every ready output low)",
                  name,
                  hk_dv_cfg::cycle(),
                  when,
                  rdy[2],
                  rdy[1],
                  rdy[0]
                  ));
  endfunction
endclass
