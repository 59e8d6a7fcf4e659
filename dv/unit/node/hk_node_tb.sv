// Hickory-AXI manager-node unit testbench top: one hk_mgr_node (manager index 0) with the
// parameters of the configuration that the file list selects, the clock (2 ns, the fabric's
// 500 MHz), the interface, the fabric payload packing, test selection (+HK_TEST=<name>,
// +HK_SEED=<n>, +HK_MAX_CYCLES=<n>) and the closing line "HK_TEST <name> PASSED" or
// "HK_TEST <name> FAILED (<reason>)" that run.sh reads.
// The payload packing is written here from the specification (architecture specification,
// section "Fabric channels", with its manager-ID field), not taken from
// the RTL's include, so that a packing error in the unit shows as a field mismatch.
`timescale 1ns / 1ps

module hk_node_tb;
  import hk_node_pkg::*;

  `include "hk_cfg.vh"

  localparam integer ADDR_W = HK_ADDR_W;
  localparam integer DATA_W = HK_DATA_W;
  localparam integer USER_W = HK_USER_W;
  localparam integer MGR_ID_W = HK_MGR_ID_W;
  localparam integer RID_W = HK_RID_W;
  localparam integer NUM_SUB = HK_NUM_SUB;
  localparam integer SUB_IDX_W = HK_SUB_IDX_W;
`ifdef HK_CFG_SMARTNIC_MAIN
  localparam integer ROB_BEATS = 256;  // read reorder buffer per manager (architecture, "Configurations")
  localparam string CFG_NAME = "smartnic_main";
`else
  localparam integer ROB_BEATS = 32;
  localparam string CFG_NAME = "bringup_min";
`endif
  // Fabric payloads: AX {mid, user, atop, region, qos, prot, cache, lock, burst, size, len,
  // addr}, W {last, strb, data}, R {last, resp, data}, least significant field first.
  localparam integer AX_ADDR_LSB = 0;
  localparam integer AX_LEN_LSB = AX_ADDR_LSB + ADDR_W;
  localparam integer AX_SIZE_LSB = AX_LEN_LSB + 8;
  localparam integer AX_BURST_LSB = AX_SIZE_LSB + 3;
  localparam integer AX_LOCK_LSB = AX_BURST_LSB + 2;
  localparam integer AX_CACHE_LSB = AX_LOCK_LSB + 1;
  localparam integer AX_PROT_LSB = AX_CACHE_LSB + 4;
  localparam integer AX_QOS_LSB = AX_PROT_LSB + 3;
  localparam integer AX_REGION_LSB = AX_QOS_LSB + 4;
  localparam integer AX_ATOP_LSB = AX_REGION_LSB + 4;
  localparam integer AX_USER_LSB = AX_ATOP_LSB + 6;
  localparam integer AX_MID_LSB = AX_USER_LSB + USER_W;
  localparam integer AX_W = AX_MID_LSB + MGR_ID_W;
  localparam integer RRID_W = RID_W + 1;  // R rid {write-table bit, rid}
  localparam integer STRB_W = DATA_W / 8;
  localparam integer W_W = DATA_W + STRB_W + 1;
  localparam integer R_W = DATA_W + 3;

  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  hk_node_if vif (.clk(clk));

  wire [     AX_W-1:0] aw_payload;
  wire [     AX_W-1:0] ar_payload;
  wire [      W_W-1:0] w_payload;
  wire [      R_W-1:0] r_payload;
  wire [      R_W-1:0] err_r_payload;
  wire [    RID_W-1:0] aw_rid;
  wire [    RID_W-1:0] ar_rid;
  wire [SUB_IDX_W-1:0] aw_sub;
  wire [SUB_IDX_W-1:0] ar_sub;
  wire [SUB_IDX_W-1:0] w_sub;
  wire [    RID_W-1:0] err_b_rid;
  wire [   RRID_W-1:0] err_r_rid;
  wire [ MGR_ID_W-1:0] bid;
  wire [ MGR_ID_W-1:0] rid;
  wire [   DATA_W-1:0] rdata;
  wire [   ADDR_W-1:0] derr_aw_addr;
  wire [   ADDR_W-1:0] derr_ar_addr;
  wire [ MGR_ID_W-1:0] derr_aw_id;
  wire [ MGR_ID_W-1:0] derr_ar_id;
  // Decode-error record fields for the fault log: not checked by this testbench.
  wire [          2:0] derr_aw_prot;
  wire [          7:0] derr_aw_len;
  wire [          2:0] derr_aw_size;
  wire [          2:0] derr_ar_prot;
  wire [          7:0] derr_ar_len;
  wire [          2:0] derr_ar_size;
  wire [          1:0] derr_aw_cause;
  wire [          2:0] derr_aw_proto;
  wire                 derr_aw_lock;
  wire [          5:0] derr_aw_atop;
  wire [          1:0] derr_ar_cause;
  wire [          2:0] derr_ar_proto;
  wire                 derr_ar_lock;
  // WLAST-fault event of the node's W beat count: not checked by this testbench.
  wire                 wflt_valid;
  wire [          7:0] wflt_len;
  // Latency unit beside the node (smoke check of hk_perf_lat).
  localparam integer TAG_RD_W = (HK_MAX_OUT_RD > 1) ? $clog2(HK_MAX_OUT_RD) : 1;
  localparam integer TAG_WR_W = (HK_MAX_OUT_WR > 1) ? $clog2(HK_MAX_OUT_WR) : 1;
  wire                lat_rd_alloc;
  wire [TAG_RD_W-1:0] lat_rd_alloc_tag;
  wire                lat_r_last;
  wire                lat_r_read;
  wire [TAG_RD_W-1:0] lat_r_tag;
  wire                lat_wr_alloc;
  wire [TAG_WR_W-1:0] lat_wr_alloc_tag;
  wire                lat_b_dlv;
  wire [TAG_WR_W-1:0] lat_b_tag;
  wire                lat_rd_valid;
  wire [        15:0] lat_rd_cycles;
  wire                lat_wr_valid;
  wire [        15:0] lat_wr_cycles;
  wire [        31:0] lat_time;
  // Snapshot observation outputs (remapper tables, totals, reorder occupancy): not checked by
  // this testbench.
  localparam integer NUM_RID = 1 << RID_W;
  wire [              NUM_RID-1:0] obs_rd_valid;
  wire [     NUM_RID*MGR_ID_W-1:0] obs_rd_id;
  wire [NUM_RID*(SUB_IDX_W+1)-1:0] obs_rd_dest;
  wire [            NUM_RID*8-1:0] obs_rd_cnt;
  wire [                      7:0] obs_rd_total;
  wire [                     15:0] obs_rd_beats;
  wire [              NUM_RID-1:0] obs_wr_valid;
  wire [     NUM_RID*MGR_ID_W-1:0] obs_wr_id;
  wire [NUM_RID*(SUB_IDX_W+1)-1:0] obs_wr_dest;
  wire [            NUM_RID*8-1:0] obs_wr_cnt;
  wire [                      7:0] obs_wr_total;
  wire [                      7:0] obs_wr_held;

  hk_mgr_node #(
      .MGR_IDX     (0),
      .NUM_SUB     (NUM_SUB),
      .SUB_IDX_W   (SUB_IDX_W),
      .ADDR_W      (ADDR_W),
      .DATA_W      (DATA_W),
      .USER_W      (USER_W),
      .MGR_ID_W    (MGR_ID_W),
      .RID_W       (RID_W),
      .MAX_OUT_RD  (HK_MAX_OUT_RD),
      .MAX_OUT_WR  (HK_MAX_OUT_WR),
      .ROB_RD_BEATS(ROB_BEATS),
      .NUM_RULES   (HK_NUM_RULES),
      .RULE_BASE   (HK_RULE_BASE),
      .RULE_MASK   (HK_RULE_MASK),
      .RULE_SUB    (HK_RULE_SUB),
      .RULE_REGION (HK_RULE_REGION),
      .SLICE       (HK_MGR_SLICE)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (vif.rst_n),
      .axi_awvalid_i     (vif.awvalid),
      .axi_awready_o     (vif.awready),
      .axi_awid_i        (vif.awid[MGR_ID_W-1:0]),
      .axi_awaddr_i      (vif.awaddr[ADDR_W-1:0]),
      .axi_awlen_i       (vif.awlen),
      .axi_awsize_i      (vif.awsize),
      .axi_awburst_i     (vif.awburst),
      .axi_awlock_i      (vif.awlock),
      .axi_awcache_i     (vif.awcache),
      .axi_awprot_i      (vif.awprot),
      .axi_awqos_i       (vif.awqos),
      .axi_awuser_i      (vif.awuser[USER_W-1:0]),
      .axi_awatop_i      (vif.awatop),
      .axi_wvalid_i      (vif.wvalid),
      .axi_wready_o      (vif.wready),
      .axi_wdata_i       (vif.wdata[DATA_W-1:0]),
      .axi_wstrb_i       (vif.wstrb[STRB_W-1:0]),
      .axi_wlast_i       (vif.wlast),
      .axi_bvalid_o      (vif.bvalid),
      .axi_bready_i      (vif.bready),
      .axi_bid_o         (bid),
      .axi_bresp_o       (vif.bresp),
      .axi_arvalid_i     (vif.arvalid),
      .axi_arready_o     (vif.arready),
      .axi_arid_i        (vif.arid[MGR_ID_W-1:0]),
      .axi_araddr_i      (vif.araddr[ADDR_W-1:0]),
      .axi_arlen_i       (vif.arlen),
      .axi_arsize_i      (vif.arsize),
      .axi_arburst_i     (vif.arburst),
      .axi_arlock_i      (vif.arlock),
      .axi_arcache_i     (vif.arcache),
      .axi_arprot_i      (vif.arprot),
      .axi_arqos_i       (vif.arqos),
      .axi_aruser_i      (vif.aruser[USER_W-1:0]),
      .axi_rvalid_o      (vif.rvalid),
      .axi_rready_i      (vif.rready),
      .axi_rid_o         (rid),
      .axi_rdata_o       (rdata),
      .axi_rresp_o       (vif.rresp),
      .axi_rlast_o       (vif.rlast),
      .aw_valid_o        (vif.f_aw_valid),
      .aw_ready_i        (vif.f_aw_ready),
      .aw_rid_o          (aw_rid),
      .aw_sub_o          (aw_sub),
      .aw_payload_o      (aw_payload),
      .w_valid_o         (vif.f_w_valid),
      .w_ready_i         (vif.f_w_ready),
      .w_sub_o           (w_sub),
      .w_payload_o       (w_payload),
      .ar_valid_o        (vif.f_ar_valid),
      .ar_ready_i        (vif.f_ar_ready),
      .ar_rid_o          (ar_rid),
      .ar_sub_o          (ar_sub),
      .ar_payload_o      (ar_payload),
      .b_valid_i         (vif.f_b_valid),
      .b_ready_o         (vif.f_b_ready),
      .b_rid_i           (vif.f_b_rid[RID_W-1:0]),
      .b_resp_i          (vif.f_b_resp),
      .r_valid_i         (vif.f_r_valid),
      .r_ready_o         (vif.f_r_ready),
      .r_rid_i           (vif.f_r_rid[RRID_W-1:0]),
      .r_payload_i       (r_payload),
      .err_b_valid_o     (vif.e_b_valid),
      .err_b_ready_i     (vif.e_b_ready),
      .err_b_rid_o       (err_b_rid),
      .err_b_resp_o      (vif.e_b_resp),
      .err_r_valid_o     (vif.e_r_valid),
      .err_r_ready_i     (vif.e_r_ready),
      .err_r_rid_o       (err_r_rid),
      .err_r_payload_o   (err_r_payload),
      .derr_aw_valid_o   (vif.derr_aw_valid),
      .derr_aw_addr_o    (derr_aw_addr),
      .derr_aw_id_o      (derr_aw_id),
      .derr_aw_prot_o    (derr_aw_prot),
      .derr_aw_len_o     (derr_aw_len),
      .derr_aw_size_o    (derr_aw_size),
      .derr_ar_valid_o   (vif.derr_ar_valid),
      .derr_ar_addr_o    (derr_ar_addr),
      .derr_ar_id_o      (derr_ar_id),
      .derr_ar_prot_o    (derr_ar_prot),
      .derr_ar_len_o     (derr_ar_len),
      .derr_ar_size_o    (derr_ar_size),
      .derr_aw_cause_o   (derr_aw_cause),
      .derr_aw_proto_o   (derr_aw_proto),
      .derr_aw_lock_o    (derr_aw_lock),
      .derr_aw_atop_o    (derr_aw_atop),
      .derr_ar_cause_o   (derr_ar_cause),
      .derr_ar_proto_o   (derr_ar_proto),
      .derr_ar_lock_o    (derr_ar_lock),
      .wflt_valid_o      (wflt_valid),
      .wflt_len_o        (wflt_len),
      .wr_idle_o         (vif.wr_idle),
      .rd_idle_o         (vif.rd_idle),
      .rd_stall_full_o   (vif.rd_stall_full),
      .rd_stall_dest_o   (vif.rd_stall_dest),
      .rd_stall_space_o  (vif.rd_stall_space),
      .wr_stall_full_o   (vif.wr_stall_full),
      .lat_rd_alloc_o    (lat_rd_alloc),
      .lat_rd_alloc_tag_o(lat_rd_alloc_tag),
      .lat_r_last_o      (lat_r_last),
      .lat_r_read_o      (lat_r_read),
      .lat_r_tag_o       (lat_r_tag),
      .lat_wr_alloc_o    (lat_wr_alloc),
      .lat_wr_alloc_tag_o(lat_wr_alloc_tag),
      .lat_b_dlv_o       (lat_b_dlv),
      .lat_b_tag_o       (lat_b_tag),
      .obs_rd_valid_o    (obs_rd_valid),
      .obs_rd_id_o       (obs_rd_id),
      .obs_rd_dest_o     (obs_rd_dest),
      .obs_rd_cnt_o      (obs_rd_cnt),
      .obs_rd_total_o    (obs_rd_total),
      .obs_rd_beats_o    (obs_rd_beats),
      .obs_wr_valid_o    (obs_wr_valid),
      .obs_wr_id_o       (obs_wr_id),
      .obs_wr_dest_o     (obs_wr_dest),
      .obs_wr_cnt_o      (obs_wr_cnt),
      .obs_wr_total_o    (obs_wr_total),
      .obs_wr_held_o     (obs_wr_held)
  );

  hk_timestamp #(
      .WIDTH(32)
  ) u_time (
      .clk_i (clk),
      .rst_ni(vif.rst_n),
      .time_o(lat_time)
  );

  hk_perf_lat #(
      .MAX_OUT_RD(HK_MAX_OUT_RD),
      .MAX_OUT_WR(HK_MAX_OUT_WR),
      .TAG_RD_W  (TAG_RD_W),
      .TAG_WR_W  (TAG_WR_W),
      .TIME_W    (32),
      .SLICE     (HK_MGR_SLICE)
  ) u_lat (
      .clk_i          (clk),
      .rst_ni         (vif.rst_n),
      .time_i         (lat_time),
      .ar_valid_i     (vif.arvalid),
      .ar_ready_i     (vif.arready),
      .r_valid_i      (vif.rvalid),
      .r_ready_i      (vif.rready),
      .r_last_i       (vif.rlast),
      .aw_valid_i     (vif.awvalid),
      .aw_ready_i     (vif.awready),
      .b_valid_i      (vif.bvalid),
      .b_ready_i      (vif.bready),
      .rd_alloc_i     (lat_rd_alloc),
      .rd_alloc_tag_i (lat_rd_alloc_tag),
      .r_last_in_i    (lat_r_last),
      .r_read_in_i    (lat_r_read),
      .r_tag_in_i     (lat_r_tag),
      .wr_alloc_i     (lat_wr_alloc),
      .wr_alloc_tag_i (lat_wr_alloc_tag),
      .b_in_i         (lat_b_dlv),
      .b_tag_in_i     (lat_b_tag),
      .lat_rd_valid_o (lat_rd_valid),
      .lat_rd_cycles_o(lat_rd_cycles),
      .lat_wr_valid_o (lat_wr_valid),
      .lat_wr_cycles_o(lat_wr_cycles)
  );

  hk_node_lat_chk #(
      .MGR_ID_W(MGR_ID_W)
  ) u_lat_chk (
      .clk          (clk),
      .rst_n        (vif.rst_n),
      .now          (lat_time),
      .ar_fire      (vif.arvalid && vif.arready),
      .arid         (vif.arid[MGR_ID_W-1:0]),
      .rlast_fire   (vif.rvalid && vif.rready && vif.rlast),
      .rid          (rid),
      .aw_fire      (vif.awvalid && vif.awready),
      .awid         (vif.awid[MGR_ID_W-1:0]),
      .b_fire       (vif.bvalid && vif.bready),
      .bid          (bid),
      .lat_rd_valid (lat_rd_valid),
      .lat_rd_cycles(lat_rd_cycles),
      .lat_wr_valid (lat_wr_valid),
      .lat_wr_cycles(lat_wr_cycles)
  );

  // Unpacking of the outputs into the interface's fields.
  assign vif.bid = 8'(bid);
  assign vif.rid = 8'(rid);
  assign vif.rdata = 256'(rdata);
  assign vif.f_aw_rid = 5'(aw_rid);
  assign vif.f_aw_sub = 3'(aw_sub);
  assign vif.f_aw_addr = 64'(aw_payload[AX_ADDR_LSB+:ADDR_W]);
  assign vif.f_aw_len = aw_payload[AX_LEN_LSB+:8];
  assign vif.f_aw_size = aw_payload[AX_SIZE_LSB+:3];
  assign vif.f_aw_burst = aw_payload[AX_BURST_LSB+:2];
  assign vif.f_aw_lock = aw_payload[AX_LOCK_LSB];
  assign vif.f_aw_cache = aw_payload[AX_CACHE_LSB+:4];
  assign vif.f_aw_prot = aw_payload[AX_PROT_LSB+:3];
  assign vif.f_aw_qos = aw_payload[AX_QOS_LSB+:4];
  assign vif.f_aw_region = aw_payload[AX_REGION_LSB+:4];
  assign vif.f_aw_atop = aw_payload[AX_ATOP_LSB+:6];
  assign vif.f_aw_user = 8'(aw_payload[AX_USER_LSB+:USER_W]);

  assign vif.f_ar_rid = 5'(ar_rid);
  assign vif.f_ar_sub = 3'(ar_sub);
  assign vif.f_ar_addr = 64'(ar_payload[AX_ADDR_LSB+:ADDR_W]);
  assign vif.f_ar_len = ar_payload[AX_LEN_LSB+:8];
  assign vif.f_ar_size = ar_payload[AX_SIZE_LSB+:3];
  assign vif.f_ar_burst = ar_payload[AX_BURST_LSB+:2];
  assign vif.f_ar_lock = ar_payload[AX_LOCK_LSB];
  assign vif.f_ar_cache = ar_payload[AX_CACHE_LSB+:4];
  assign vif.f_ar_prot = ar_payload[AX_PROT_LSB+:3];
  assign vif.f_ar_qos = ar_payload[AX_QOS_LSB+:4];
  assign vif.f_ar_region = ar_payload[AX_REGION_LSB+:4];
  assign vif.f_ar_atop = ar_payload[AX_ATOP_LSB+:6];
  assign vif.f_ar_user = 8'(ar_payload[AX_USER_LSB+:USER_W]);
  assign vif.f_aw_mid = 8'(aw_payload[AX_MID_LSB+:MGR_ID_W]);
  assign vif.f_ar_mid = 8'(ar_payload[AX_MID_LSB+:MGR_ID_W]);
  assign vif.f_w_sub = 3'(w_sub);
  assign vif.f_w_data = 256'(w_payload[DATA_W-1:0]);
  assign vif.f_w_strb = 32'(w_payload[DATA_W+:STRB_W]);
  assign vif.f_w_last = w_payload[DATA_W+STRB_W];
  assign r_payload = {vif.f_r_last, vif.f_r_resp, vif.f_r_data[DATA_W-1:0]};
  assign vif.e_b_rid = 5'(err_b_rid);
  assign vif.e_r_rid = 5'(err_r_rid);
  assign vif.e_r_data = 256'(err_r_payload[DATA_W-1:0]);
  assign vif.e_r_resp = err_r_payload[DATA_W+:2];
  assign vif.e_r_last = err_r_payload[DATA_W+2];
  assign vif.derr_aw_addr = 64'(derr_aw_addr);
  assign vif.derr_aw_id = 8'(derr_aw_id);
  assign vif.derr_ar_addr = 64'(derr_ar_addr);
  assign vif.derr_ar_id = 8'(derr_ar_id);

  // Test selection and the closing line.
  hk_node_cfg cfg;
  hk_node_env env;
  hk_node_test_base test;

  initial begin : p_main
    string name;
    int unsigned seed;
    int unsigned max_cycles;
    vif.rst_n = 1'b0;
    if (!$value$plusargs("HK_TEST=%s", name)) name = "rand";
    if (!$value$plusargs("HK_SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("HK_MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    void'($urandom(seed));
    cfg = new();
    cfg.name = CFG_NAME;
    cfg.seed = seed;
    cfg.num_sub = NUM_SUB;
    cfg.addr_w = ADDR_W;
    cfg.data_w = DATA_W;
    cfg.user_w = USER_W;
    cfg.mgr_id_w = MGR_ID_W;
    cfg.rid_w = RID_W;
    cfg.sub_idx_w = SUB_IDX_W;
    cfg.max_out_rd = HK_MAX_OUT_RD;
    cfg.max_out_wr = HK_MAX_OUT_WR;
    cfg.rob_beats = ROB_BEATS;
    cfg.num_rules = HK_NUM_RULES;
    for (int k = 0; k < HK_NUM_RULES; k++) begin
      cfg.rule_base.push_back(64'(HK_RULE_BASE[k*ADDR_W+:ADDR_W]));
      cfg.rule_mask.push_back(64'(HK_RULE_MASK[k*ADDR_W+:ADDR_W]));
      cfg.rule_sub.push_back(int'(HK_RULE_SUB[k*4+:4]));
      cfg.rule_region.push_back(int'(HK_RULE_REGION[k*4+:4]));
    end
    env  = new(cfg, vif);
    test = hk_node_test_registry::create(name);
    if (test == null) begin
      $display("HK_TEST %s FAILED (no such test)", name);
      $fatal(1, "unknown test %s", name);
    end
    test.bind_env(env);
    env.drv.flush();
    env.fab.flush();
    $display("HK_NODE_INFO test %s, configuration %s, seed %0d", name, CFG_NAME, seed);
    fork
      env.run();
      begin
        repeat (max_cycles) @(posedge clk);
        env.sb.error($sformatf("cycle limit %0d reached", max_cycles));
        env.report_pending();
        $display("HK_RESULT cycles %0d", hk_node_clock::now());
        $display("HK_TEST %s FAILED (cycle limit)", name);
        $finish;
      end
    join_none
    repeat (8) @(posedge clk);
    #0.5;
    vif.rst_n = 1'b1;
    test.run();
    env.wait_cycles(20);
    $display("HK_RESULT cycles %0d", hk_node_clock::now());
    $display("HK_RESULT done reads %0d writes %0d atomics %0d decerr %0d; in flight rd %0d wr %0d",
             env.sb.n_done_rd, env.sb.n_done_wr, env.sb.n_done_atomic, env.sb.n_done_derr,
             env.sb.max_inflight_rd, env.sb.max_inflight_wr);
    $display("HK_RESULT reads direct %0d buffered %0d (converted %0d)", env.sb.n_cls_direct,
             env.sb.n_cls_buf, env.sb.n_cls_conv);
    $display("HK_RESULT stall cycles rd_full %0d rd_dest %0d rd_space %0d wr_full %0d",
             env.n_stall_rd_full, env.n_stall_rd_dest, env.n_stall_rd_space, env.n_stall_wr_full);
    if (u_lat_chk.n_err != 0)
      $display("HK_TEST %s FAILED (%0d latency errors)", name, u_lat_chk.n_err);
    else if (env.sb.n_err != 0) $display("HK_TEST %s FAILED (%0d errors)", name, env.sb.n_err);
    else $display("HK_TEST %s PASSED", name);
    $finish;
  end
endmodule
