// Hickory-AXI performance-monitor smoke check: hk_perf alone with bringup-min sizes, driven
// by hk_perf_smoke (random per-cycle observation signals, register-bus accesses) which
// computes every counter of every group from the unit page's definitions and compares. The
// closing line is "HK_TEST perf_smoke PASSED" or "... FAILED".
`timescale 1ns / 1ps

module hk_perf_tb;
  logic clk = 1'b0;
  always #1 clk = ~clk;

  hk_perf_if vif (.clk(clk));

  hk_perf #(
      .NUM_MGR (2),
      .NUM_FMGR(3),
      .NUM_SUB (3),
      .GROUPS  (4),
      .ADDR_W  (32),
      .MGR_ID_W(4),
      .FID_W   (4)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (vif.rst_n),
      .time_i            (vif.time_v),
      .rb_req_i          (vif.rb_req),
      .rb_write_i        (vif.rb_write),
      .rb_addr_i         (vif.rb_addr),
      .rb_wdata_i        (vif.rb_wdata),
      .rb_strb_i         (vif.rb_strb),
      .rb_ack_o          (vif.rb_ack),
      .rb_rdata_o        (vif.rb_rdata),
      .rb_err_o          (vif.rb_err),
      .irq_o             (vif.irq),
      .trig_o            (vif.trig),
      .m_ar_valid_i      (vif.m_ar_valid),
      .m_ar_ready_i      (vif.m_ar_ready),
      .m_ar_id_i         (vif.m_ar_id),
      .m_ar_qos_i        (vif.m_ar_qos),
      .m_ar_addr_i       (vif.m_ar_addr),
      .m_ar_len_i        (vif.m_ar_len),
      .m_r_valid_i       (vif.m_r_valid),
      .m_r_ready_i       (vif.m_r_ready),
      .m_r_id_i          (vif.m_r_id),
      .m_aw_valid_i      (vif.m_aw_valid),
      .m_aw_ready_i      (vif.m_aw_ready),
      .m_aw_id_i         (vif.m_aw_id),
      .m_aw_qos_i        (vif.m_aw_qos),
      .m_aw_addr_i       (vif.m_aw_addr),
      .m_aw_len_i        (vif.m_aw_len),
      .m_w_valid_i       (vif.m_w_valid),
      .m_w_ready_i       (vif.m_w_ready),
      .m_b_id_i          (vif.m_b_id),
      .m_ar_req_i        (vif.m_ar_req),
      .m_aw_req_i        (vif.m_aw_req),
      .m_rd_stall_full_i (vif.m_rd_stall_full),
      .m_rd_stall_dest_i (vif.m_rd_stall_dest),
      .m_rd_stall_space_i(vif.m_rd_stall_space),
      .m_wr_stall_full_i (vif.m_wr_stall_full),
      .m_rd_qos_stall_i  (vif.m_rd_qos_stall),
      .m_wr_qos_stall_i  (vif.m_wr_qos_stall),
      .m_lat_rd_valid_i  (vif.m_lat_rd_valid),
      .m_lat_rd_cycles_i (vif.m_lat_rd_cycles),
      .m_lat_wr_valid_i  (vif.m_lat_wr_valid),
      .m_lat_wr_cycles_i (vif.m_lat_wr_cycles),
      .s_ar_valid_i      (vif.s_ar_valid),
      .s_ar_ready_i      (vif.s_ar_ready),
      .s_ar_id_i         (vif.s_ar_id),
      .s_ar_qos_i        (vif.s_ar_qos),
      .s_ar_addr_i       (vif.s_ar_addr),
      .s_ar_len_i        (vif.s_ar_len),
      .s_r_valid_i       (vif.s_r_valid),
      .s_r_ready_i       (vif.s_r_ready),
      .s_aw_valid_i      (vif.s_aw_valid),
      .s_aw_ready_i      (vif.s_aw_ready),
      .s_aw_id_i         (vif.s_aw_id),
      .s_aw_qos_i        (vif.s_aw_qos),
      .s_aw_addr_i       (vif.s_aw_addr),
      .s_aw_len_i        (vif.s_aw_len),
      .s_w_valid_i       (vif.s_w_valid),
      .s_w_ready_i       (vif.s_w_ready),
      .s_ar_drain_i      (vif.s_ar_drain),
      .s_aw_drain_i      (vif.s_aw_drain),
      .arb_req_i         (vif.arb_req),
      .arb_take_i        (vif.arb_take),
      .arb_lvl1_i        (vif.arb_lvl1),
      .arb_owner_i       (vif.arb_owner),
      .arb_reserved_i    (vif.arb_reserved),
      .w_order_wait_i    (vif.w_order_wait)
  );

  initial begin : p_main
    hk_perf_smoke t;
    int unsigned  seed;
    if (!$value$plusargs("HK_SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    t = new(vif);
    t.run();
    if (t.n_err == 0) $display("HK_TEST perf_smoke PASSED");
    else $display("HK_TEST perf_smoke FAILED (%0d errors)", t.n_err);
    $finish;
  end
endmodule
