// Hickory-AXI trace unit testbench top: one hk_trace with the parameters of the configuration
// that the file list selects (the architecture specification's values; LAT_DELAY 1 in
// smartnic-main and 0 in bringup-min, so that both alignments run), the 2 ns clock, the time
// base, and the closing line "HK_TEST smoke PASSED" or "HK_TEST smoke FAILED (<reason>)".
// The test drives each request and response event as one valid cycle (the handshake, with
// RLAST for R): the unit's ready and RLAST inputs are tied to 1.
`timescale 1ns / 1ps

module hk_trace_unit_tb;
  `include "hk_cfg.vh"

  localparam int NM = HK_NUM_MGR;
  localparam int NS = HK_NUM_SUB;
  localparam int SIW = HK_SUB_IDX_W;
  localparam int AW = HK_ADDR_W;
  localparam int IW = HK_MGR_ID_W;
  localparam int ENTRIES = HK_TRACE_ENTRIES;
`ifdef HK_CFG_SMARTNIC_MAIN
  localparam int LAT_DELAY = 1;
`else
  localparam int LAT_DELAY = 0;
`endif

  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  hk_trace_unit_if #(
      .NM (NM),
      .SIW(SIW),
      .AW (AW),
      .IW (IW)
  ) vif (
      .clk(clk)
  );

  always @(posedge clk or negedge vif.rst_n) begin
    if (!vif.rst_n) vif.time_v <= 32'hFFFF_FFF0;  // wraps early in the run
    else vif.time_v <= vif.time_v + 32'd1;
  end

  hk_trace #(
      .NUM_MGR  (NM),
      .NUM_SUB  (NS),
      .SUB_IDX_W(SIW),
      .ADDR_W   (AW),
      .MGR_ID_W (IW),
      .ENTRIES  (ENTRIES),
      .ENTRY_W  (128),
      .SRC_DEPTH(2),
      .LAT_DELAY(LAT_DELAY)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (vif.rst_n),
      .time_i         (vif.time_v),
      .req_aw_valid_i (vif.req_aw_valid),
      .req_aw_ready_i ({NM{1'b1}}),
      .req_aw_sub_i   (vif.req_aw_sub),
      .req_aw_addr_i  (vif.req_aw_addr),
      .req_aw_len_i   (vif.req_aw_len),
      .req_aw_size_i  (vif.req_aw_size),
      .req_aw_burst_i (vif.req_aw_burst),
      .req_aw_id_i    (vif.req_aw_id),
      .req_ar_valid_i (vif.req_ar_valid),
      .req_ar_ready_i ({NM{1'b1}}),
      .req_ar_sub_i   (vif.req_ar_sub),
      .req_ar_addr_i  (vif.req_ar_addr),
      .req_ar_len_i   (vif.req_ar_len),
      .req_ar_size_i  (vif.req_ar_size),
      .req_ar_burst_i (vif.req_ar_burst),
      .req_ar_id_i    (vif.req_ar_id),
      .derr_aw_valid_i(vif.derr_aw_valid),
      .derr_aw_addr_i (vif.derr_aw_addr),
      .derr_aw_id_i   (vif.derr_aw_id),
      .derr_ar_valid_i(vif.derr_ar_valid),
      .derr_ar_addr_i (vif.derr_ar_addr),
      .derr_ar_id_i   (vif.derr_ar_id),
      .rsp_b_valid_i  (vif.rsp_b_valid),
      .rsp_b_ready_i  ({NM{1'b1}}),
      .rsp_b_id_i     (vif.rsp_b_id),
      .rsp_b_resp_i   (vif.rsp_b_resp),
      .rsp_r_valid_i  (vif.rsp_r_valid),
      .rsp_r_ready_i  ({NM{1'b1}}),
      .rsp_r_last_i   ({NM{1'b1}}),
      .rsp_r_id_i     (vif.rsp_r_id),
      .rsp_r_resp_i   (vif.rsp_r_resp),
      .lat_wr_valid_i (vif.lat_wr_valid),
      .lat_wr_cycles_i(vif.lat_wr_cycles),
      .lat_rd_valid_i (vif.lat_rd_valid),
      .lat_rd_cycles_i(vif.lat_rd_cycles),
      .trig_fault_i   (vif.trig_fault),
      .trig_perf_i    (vif.trig_perf),
      .rb_req_i       (vif.rb_req),
      .rb_write_i     (vif.rb_write),
      .rb_addr_i      (vif.rb_addr),
      .rb_wdata_i     (vif.rb_wdata),
      .rb_strb_i      (vif.rb_strb),
      .rb_prot_i      (vif.rb_prot),
      .rb_ack_o       (vif.rb_ack),
      .rb_rdata_o     (vif.rb_rdata),
      .rb_err_o       (vif.rb_err),
      .irq_o          (vif.irq)
  );

  initial begin : p_main
    hk_trace_unit_test #(NM, NS, SIW, AW, IW, ENTRIES, LAT_DELAY) test;
    int seed;
    if (!$value$plusargs("HK_SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    test = new(vif);
    vif.rst_n = 1'b0;
    vif.rb_req = 1'b0;
    vif.req_aw_valid = '0;
    vif.req_ar_valid = '0;
    vif.derr_aw_valid = '0;
    vif.derr_ar_valid = '0;
    vif.rsp_b_valid = '0;
    vif.rsp_r_valid = '0;
    vif.lat_wr_valid = '0;
    vif.lat_rd_valid = '0;
    vif.trig_fault = 1'b0;
    vif.trig_perf = 1'b0;
    repeat (4) @(negedge clk);
    vif.rst_n = 1'b1;
    test.run();
    $display("HK_RESULT cycles %0d", test.cycle);
    if (test.errors == 0) $display("HK_TEST smoke PASSED");
    else $display("HK_TEST smoke FAILED (%0d errors)", test.errors);
    $finish;
  end

  // Run-time limit.
  initial begin
    #2000000;
    $display("HK_TEST smoke FAILED (time-out)");
    $finish;
  end
endmodule
