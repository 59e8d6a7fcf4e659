// hk_perf: performance monitor (doc/units/perf.rst). HK_PERF_GROUPS counter groups, each bound
// at run time to one port and direction, counting data beats, the cycle accounting of idle,
// arbitration and transfer time, stall cycles by cause, TDMA slot use, filtered transactions
// and a latency histogram with minimum, maximum, sum and count; global start, stop, freeze,
// snapshot and clear; a counter threshold trigger; registers on the register bus at 0x2000 -
// 0x30FF. Structure: hk_perf_src (stage 0, one bundle register per source), GROUPS x
// hk_perf_grp (stages 1 to 3), hk_perf_store (counter RAM and its flush), hk_perf_regs
// (register block, commands, interrupt), hk_perf_thr.
// Latency: an event of cycle t is in the counters at the end of cycle t+3; register accesses
// are acknowledged 3 cycles after the request; trig_o pulses 3 cycles after the cycle in which
// the selected live counter first holds a value >= the threshold (cycle t+7 for an event of t).
// Handshakes: register bus (rb_req_i pulse, rb_ack_o pulse); observation only towards the
// fabric: no output of this unit reaches a valid, ready or payload of the fabric.
// Parameters: NUM_MGR (manager ports), NUM_SUB 1..8; NUM_FMGR = NUM_MGR + 1 (fabric managers, the
// arbiter vectors); GROUPS 1..16; ADDR_W 32..63; MGR_ID_W, FID_W 1..16.
`default_nettype none

module hk_perf #(
    parameter integer NUM_MGR  = 2,
    parameter integer NUM_FMGR = NUM_MGR + 1,
    parameter integer NUM_SUB  = 3,
    parameter integer GROUPS   = 4,
    parameter integer ADDR_W   = 32,
    parameter integer MGR_ID_W = 4,
    parameter integer FID_W    = 4
) (
    input  wire                          clk_i,               // fabric clock
    input  wire                          rst_ni,              // asynchronous reset, active low
    input  wire [                  31:0] time_i,              // shared time base
    // Register bus
    input  wire                          rb_req_i,            // request pulse
    input  wire                          rb_write_i,          // write
    input  wire [                  15:0] rb_addr_i,           // byte address
    input  wire [                  31:0] rb_wdata_i,          // write data
    input  wire [                   3:0] rb_strb_i,           // write strobes
    output wire                          rb_ack_o,            // acknowledge pulse
    output wire [                  31:0] rb_rdata_o,          // read data (0 without ack)
    output wire                          rb_err_o,            // PSLVERR with the ack
    output wire                          irq_o,               // HK_IRQ_PERF: a counter overflowed
    output wire                          trig_o,              // counter crossed its threshold
    // Manager ports: fabric-side AXI (mgc), per manager m
    input  wire [           NUM_MGR-1:0] m_ar_valid_i,        // ARVALID
    input  wire [           NUM_MGR-1:0] m_ar_ready_i,        // ARREADY
    input  wire [  NUM_MGR*MGR_ID_W-1:0] m_ar_id_i,           // ARID
    input  wire [         NUM_MGR*4-1:0] m_ar_qos_i,          // ARQOS
    input  wire [    NUM_MGR*ADDR_W-1:0] m_ar_addr_i,         // ARADDR
    input  wire [         NUM_MGR*8-1:0] m_ar_len_i,          // ARLEN
    input  wire [           NUM_MGR-1:0] m_r_valid_i,         // RVALID
    input  wire [           NUM_MGR-1:0] m_r_ready_i,         // RREADY
    input  wire [  NUM_MGR*MGR_ID_W-1:0] m_r_id_i,            // RID
    input  wire [           NUM_MGR-1:0] m_aw_valid_i,        // AWVALID
    input  wire [           NUM_MGR-1:0] m_aw_ready_i,        // AWREADY
    input  wire [  NUM_MGR*MGR_ID_W-1:0] m_aw_id_i,           // AWID
    input  wire [         NUM_MGR*4-1:0] m_aw_qos_i,          // AWQOS
    input  wire [    NUM_MGR*ADDR_W-1:0] m_aw_addr_i,         // AWADDR
    input  wire [         NUM_MGR*8-1:0] m_aw_len_i,          // AWLEN
    input  wire [           NUM_MGR-1:0] m_w_valid_i,         // WVALID
    input  wire [           NUM_MGR-1:0] m_w_ready_i,         // WREADY
    input  wire [  NUM_MGR*MGR_ID_W-1:0] m_b_id_i,            // BID
    // Manager nodes, regulators and latency units, per manager m
    input  wire [           NUM_MGR-1:0] m_ar_req_i,          // AR at the request crossbar
    input  wire [           NUM_MGR-1:0] m_aw_req_i,          // AW at the request crossbar
    input  wire [           NUM_MGR-1:0] m_rd_stall_full_i,   // read remapper full
    input  wire [           NUM_MGR-1:0] m_rd_stall_dest_i,   // AR needs reorder space
    input  wire [           NUM_MGR-1:0] m_rd_stall_space_i,  // AR needs reorder space
    input  wire [           NUM_MGR-1:0] m_wr_stall_full_i,   // write remapper full
    input  wire [           NUM_MGR-1:0] m_rd_qos_stall_i,    // regulator holds the AR
    input  wire [           NUM_MGR-1:0] m_wr_qos_stall_i,    // regulator holds the AW
    input  wire [           NUM_MGR-1:0] m_lat_rd_valid_i,    // read completes
    input  wire [        NUM_MGR*16-1:0] m_lat_rd_cycles_i,   // its latency
    input  wire [           NUM_MGR-1:0] m_lat_wr_valid_i,    // write completes
    input  wire [        NUM_MGR*16-1:0] m_lat_wr_cycles_i,   // its latency
    // Subordinate ports: the subordinate nodes' fabric-side streams, per subordinate s
    input  wire [           NUM_SUB-1:0] s_ar_valid_i,        // AR valid
    input  wire [           NUM_SUB-1:0] s_ar_ready_i,        // AR ready
    input  wire [     NUM_SUB*FID_W-1:0] s_ar_id_i,           // fabric ID
    input  wire [         NUM_SUB*4-1:0] s_ar_qos_i,          // AxQOS
    input  wire [    NUM_SUB*ADDR_W-1:0] s_ar_addr_i,         // AxADDR
    input  wire [         NUM_SUB*8-1:0] s_ar_len_i,          // AxLEN
    input  wire [           NUM_SUB-1:0] s_r_valid_i,         // R valid
    input  wire [           NUM_SUB-1:0] s_r_ready_i,         // R ready
    input  wire [           NUM_SUB-1:0] s_aw_valid_i,        // AW valid
    input  wire [           NUM_SUB-1:0] s_aw_ready_i,        // AW ready
    input  wire [     NUM_SUB*FID_W-1:0] s_aw_id_i,           // fabric ID
    input  wire [         NUM_SUB*4-1:0] s_aw_qos_i,          // AxQOS
    input  wire [    NUM_SUB*ADDR_W-1:0] s_aw_addr_i,         // AxADDR
    input  wire [         NUM_SUB*8-1:0] s_aw_len_i,          // AxLEN
    input  wire [           NUM_SUB-1:0] s_w_valid_i,         // W valid
    input  wire [           NUM_SUB-1:0] s_w_ready_i,         // W ready
    input  wire [           NUM_SUB-1:0] s_ar_drain_i,        // firewall holds AR
    input  wire [           NUM_SUB-1:0] s_aw_drain_i,        // firewall holds AW
    // Arbiters, index c = 2s (AW of s) or 2s + 1 (AR of s); [c][m] at c*NUM_FMGR+m
    input  wire [2*NUM_SUB*NUM_FMGR-1:0] arb_req_i,           // m requests channel c
    input  wire [2*NUM_SUB*NUM_FMGR-1:0] arb_take_i,          // m's request is taken
    input  wire [         2*NUM_SUB-1:0] arb_lvl1_i,          // first-level grant
    input  wire [2*NUM_SUB*NUM_FMGR-1:0] arb_owner_i,         // m owns the current slot
    input  wire [         2*NUM_SUB-1:0] arb_reserved_i,      // the current slot is reserved
    input  wire [  NUM_SUB*NUM_FMGR-1:0] w_order_wait_i       // [s][m]: m's W waits at s
);

  `include "hk_perf.vh"

  localparam integer ID_W = (MGR_ID_W > FID_W) ? MGR_ID_W : FID_W;
  localparam integer B_W = HK_PERF_E_NUM + ID_W + 4 + ADDR_W + 8 + 16 + ID_W;
  localparam integer NSRC = 2 * (NUM_MGR + NUM_SUB);

  generate
    if ((NUM_MGR < 1) || (NUM_MGR > 8) || (NUM_SUB < 1) || (NUM_SUB > 8)) begin : g_err_ports
      initial begin
        $display("ERROR: hk_perf: NUM_MGR = %0d, NUM_SUB = %0d must be 1..8", NUM_MGR, NUM_SUB);
        $finish;
      end
    end
    if (NUM_FMGR != NUM_MGR + 1) begin : g_err_num_fmgr
      initial begin
        $display("ERROR: hk_perf: NUM_FMGR = %0d must be NUM_MGR + 1", NUM_FMGR);
        $finish;
      end
    end
    if ((GROUPS < 1) || (GROUPS > 16)) begin : g_err_groups
      initial begin
        $display("ERROR: hk_perf: GROUPS = %0d must be 1..16", GROUPS);
        $finish;
      end
    end
  endgenerate

  wire [NSRC*B_W-1:0] prf_src;

  hk_perf_src #(
      .NUM_MGR (NUM_MGR),
      .NUM_FMGR(NUM_FMGR),
      .NUM_SUB (NUM_SUB),
      .ADDR_W  (ADDR_W),
      .MGR_ID_W(MGR_ID_W),
      .FID_W   (FID_W),
      .ID_W    (ID_W),
      .B_W     (B_W)
  ) u_src (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .m_ar_valid_i      (m_ar_valid_i),
      .m_ar_ready_i      (m_ar_ready_i),
      .m_ar_id_i         (m_ar_id_i),
      .m_ar_qos_i        (m_ar_qos_i),
      .m_ar_addr_i       (m_ar_addr_i),
      .m_ar_len_i        (m_ar_len_i),
      .m_r_valid_i       (m_r_valid_i),
      .m_r_ready_i       (m_r_ready_i),
      .m_r_id_i          (m_r_id_i),
      .m_aw_valid_i      (m_aw_valid_i),
      .m_aw_ready_i      (m_aw_ready_i),
      .m_aw_id_i         (m_aw_id_i),
      .m_aw_qos_i        (m_aw_qos_i),
      .m_aw_addr_i       (m_aw_addr_i),
      .m_aw_len_i        (m_aw_len_i),
      .m_w_valid_i       (m_w_valid_i),
      .m_w_ready_i       (m_w_ready_i),
      .m_b_id_i          (m_b_id_i),
      .m_ar_req_i        (m_ar_req_i),
      .m_aw_req_i        (m_aw_req_i),
      .m_rd_stall_full_i (m_rd_stall_full_i),
      .m_rd_stall_dest_i (m_rd_stall_dest_i),
      .m_rd_stall_space_i(m_rd_stall_space_i),
      .m_wr_stall_full_i (m_wr_stall_full_i),
      .m_rd_qos_stall_i  (m_rd_qos_stall_i),
      .m_wr_qos_stall_i  (m_wr_qos_stall_i),
      .m_lat_rd_valid_i  (m_lat_rd_valid_i),
      .m_lat_rd_cycles_i (m_lat_rd_cycles_i),
      .m_lat_wr_valid_i  (m_lat_wr_valid_i),
      .m_lat_wr_cycles_i (m_lat_wr_cycles_i),
      .s_ar_valid_i      (s_ar_valid_i),
      .s_ar_ready_i      (s_ar_ready_i),
      .s_ar_id_i         (s_ar_id_i),
      .s_ar_qos_i        (s_ar_qos_i),
      .s_ar_addr_i       (s_ar_addr_i),
      .s_ar_len_i        (s_ar_len_i),
      .s_r_valid_i       (s_r_valid_i),
      .s_r_ready_i       (s_r_ready_i),
      .s_aw_valid_i      (s_aw_valid_i),
      .s_aw_ready_i      (s_aw_ready_i),
      .s_aw_id_i         (s_aw_id_i),
      .s_aw_qos_i        (s_aw_qos_i),
      .s_aw_addr_i       (s_aw_addr_i),
      .s_aw_len_i        (s_aw_len_i),
      .s_w_valid_i       (s_w_valid_i),
      .s_w_ready_i       (s_w_ready_i),
      .s_ar_drain_i      (s_ar_drain_i),
      .s_aw_drain_i      (s_aw_drain_i),
      .arb_req_i         (arb_req_i),
      .arb_take_i        (arb_take_i),
      .arb_lvl1_i        (arb_lvl1_i),
      .arb_owner_i       (arb_owner_i),
      .arb_reserved_i    (arb_reserved_i),
      .w_order_wait_i    (w_order_wait_i),
      .src_o             (prf_src)
  );

  wire [   GROUPS-1:0] prf_grp_wr;
  wire [          7:0] prf_wr_off;
  wire [         31:0] prf_wr_data;
  wire [          3:0] prf_wr_strb;
  wire [   GROUPS-1:0] prf_grp_rd;
  wire [          7:0] prf_rd_off;
  wire [GROUPS*32-1:0] prf_grp_rdata;
  wire                 prf_snap;
  wire                 prf_clr;
  wire [   GROUPS-1:0] prf_grp_load;
  wire [          4:0] prf_load_idx;
  wire [         31:0] prf_load_data;
  wire [          3:0] prf_load_strb;
  wire                 prf_counting;
  wire                 prf_sat;
  wire [   GROUPS-1:0] prf_ovf_any;
  wire [   GROUPS-1:0] prf_ovf_new;
  wire [   GROUPS-1:0] prf_ovf_evt;
  wire                 prf_thr_en;
  wire [          3:0] prf_thr_grp;
  wire [          4:0] prf_thr_cnt;
  wire [         31:0] prf_thr_val;
  wire                 prf_thr_rearm;
  wire                 prf_thr_grp_en;
  wire [GROUPS*32-1:0] prf_thr_grp_val;
  wire                 prf_thr_trig;
  wire                 prf_thr_sel_wr;
  wire [          3:0] prf_thr_sel_grp;
  wire [          4:0] prf_thr_sel_cnt;
  wire [GROUPS*10-1:0] prf_thr_grp_lo;
  wire [   GROUPS-1:0] prf_thr_grp_cp;
  wire [   GROUPS-1:0] prf_thr_grp_z;
  wire [   GROUPS-1:0] prf_thr_grp_sat;
  wire [         21:0] prf_thr_hi;
  // Counter RAM (hk_perf_store)
  wire                 prf_op_s2;
  wire                 prf_ld_s2;
  wire [          3:0] prf_ld_grp_s2;
  wire [          4:0] prf_ld_idx_s2;
  wire                 prf_op_s3;
  wire                 prf_ld_s3;
  wire [          3:0] prf_ld_grp_s3;
  wire [         21:0] prf_side_live;
  wire [         21:0] prf_side_live_p1;
  wire [         21:0] prf_side_snap;
  wire [   GROUPS-1:0] prf_cm;
  wire [          4:0] prf_cm_idx;
  wire [         21:0] prf_cm_live;
  wire [         21:0] prf_cm_live_p1;
  wire                 prf_cm_ones;
  wire                 prf_cm_m1;
  wire [         21:0] prf_cm_snap;
  wire [   GROUPS-1:0] prf_wr;
  wire [GROUPS*44-1:0] prf_wr_word;

  genvar gg;
  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_grp
      hk_perf_grp #(
          .NUM_MGR(NUM_MGR),
          .NUM_SUB(NUM_SUB),
          .ADDR_W (ADDR_W),
          .ID_W   (ID_W),
          .B_W    (B_W)
      ) u_grp (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .src_i         (prf_src),
          .counting_i    (prf_counting),
          .sat_i         (prf_sat),
          .wr_i          (prf_grp_wr[gg]),
          .wr_off_i      (prf_wr_off),
          .wr_data_i     (prf_wr_data),
          .wr_strb_i     (prf_wr_strb),
          .rd_sel_i      (prf_grp_rd[gg]),
          .rd_off_i      (prf_rd_off),
          .rd_data_o     (prf_grp_rdata[gg*32+:32]),
          .snap_i        (prf_snap),
          .clr_i         (prf_clr),
          .load_i        (prf_grp_load[gg]),
          .load_idx_i    (prf_load_idx),
          .load_data_i   (prf_load_data),
          .load_strb_i   (prf_load_strb),
          .ovf_any_o     (prf_ovf_any[gg]),
          .ovf_new_o     (prf_ovf_new[gg]),
          .ovf_evt_o     (prf_ovf_evt[gg]),
          .side_live_i   (prf_side_live),
          .side_live_p1_i(prf_side_live_p1),
          .side_snap_i   (prf_side_snap),
          .cm_i          (prf_cm[gg]),
          .cm_idx_i      (prf_cm_idx),
          .cm_live_i     (prf_cm_live),
          .cm_live_p1_i  (prf_cm_live_p1),
          .cm_ones_i     (prf_cm_ones),
          .cm_m1_i       (prf_cm_m1),
          .cm_snap_i     (prf_cm_snap),
          .wr_o          (prf_wr[gg]),
          .wr_word_o     (prf_wr_word[gg*44+:44]),
          .thr_en_i      (prf_thr_grp_en),
          .thr_cnt_i     (prf_thr_cnt),
          .thr_val_o     (prf_thr_grp_val[gg*32+:32]),
          .thr_lo_o      (prf_thr_grp_lo[gg*10+:10]),
          .thr_cp_o      (prf_thr_grp_cp[gg]),
          .thr_z_o       (prf_thr_grp_z[gg]),
          .thr_sat_o     (prf_thr_grp_sat[gg])
      );
    end
  endgenerate

  hk_perf_regs #(
      .GROUPS(GROUPS)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .time_i       (time_i),
      .rb_req_i     (rb_req_i),
      .rb_write_i   (rb_write_i),
      .rb_addr_i    (rb_addr_i),
      .rb_wdata_i   (rb_wdata_i),
      .rb_strb_i    (rb_strb_i),
      .rb_ack_o     (rb_ack_o),
      .rb_rdata_o   (rb_rdata_o),
      .rb_err_o     (rb_err_o),
      .grp_wr_o     (prf_grp_wr),
      .wr_off_o     (prf_wr_off),
      .wr_data_o    (prf_wr_data),
      .wr_strb_o    (prf_wr_strb),
      .grp_rd_o     (prf_grp_rd),
      .rd_off_o     (prf_rd_off),
      .grp_rdata_i  (prf_grp_rdata),
      .snap_o       (prf_snap),
      .clr_o        (prf_clr),
      .grp_load_o   (prf_grp_load),
      .load_idx_o   (prf_load_idx),
      .load_data_o  (prf_load_data),
      .load_strb_o  (prf_load_strb),
      .op_s2_o      (prf_op_s2),
      .ld_s2_o      (prf_ld_s2),
      .ld_grp_s2_o  (prf_ld_grp_s2),
      .ld_idx_s2_o  (prf_ld_idx_s2),
      .op_s3_o      (prf_op_s3),
      .ld_s3_o      (prf_ld_s3),
      .ld_grp_s3_o  (prf_ld_grp_s3),
      .counting_o   (prf_counting),
      .sat_o        (prf_sat),
      .ovf_any_i    (prf_ovf_any),
      .ovf_new_i    (prf_ovf_new),
      .ovf_evt_i    (prf_ovf_evt),
      .irq_o        (irq_o),
      .thr_en_o     (prf_thr_en),
      .thr_grp_o    (prf_thr_grp),
      .thr_cnt_o    (prf_thr_cnt),
      .thr_val_o    (prf_thr_val),
      .thr_rearm_o  (prf_thr_rearm),
      .thr_sel_wr_o (prf_thr_sel_wr),
      .thr_sel_grp_o(prf_thr_sel_grp),
      .thr_sel_cnt_o(prf_thr_sel_cnt),
      .thr_trig_i   (prf_thr_trig)
  );

  hk_perf_thr #(
      .GROUPS(GROUPS)
  ) u_thr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (prf_thr_en),
      .grp_i    (prf_thr_grp),
      .cnt_i    (prf_thr_cnt),
      .thr_i    (prf_thr_val),
      .rearm_i  (prf_thr_rearm),
      .grp_en_o (prf_thr_grp_en),
      .grp_val_i(prf_thr_grp_val),
      .grp_lo_i (prf_thr_grp_lo),
      .grp_cp_i (prf_thr_grp_cp),
      .grp_z_i  (prf_thr_grp_z),
      .grp_sat_i(prf_thr_grp_sat),
      .hi_i     (prf_thr_hi),
      .trig_o   (prf_thr_trig)
  );

  hk_perf_store #(
      .GROUPS(GROUPS)
  ) u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rb_req_i      (rb_req_i),
      .rb_write_i    (rb_write_i),
      .rb_addr_i     (rb_addr_i),
      .thr_sel_wr_i  (prf_thr_sel_wr),
      .thr_sel_grp_i (prf_thr_sel_grp),
      .thr_sel_cnt_i (prf_thr_sel_cnt),
      .thr_grp_i     (prf_thr_grp),
      .thr_cnt_i     (prf_thr_cnt),
      .thr_en_i      (prf_thr_en),
      .op_s2_i       (prf_op_s2),
      .ld_s2_i       (prf_ld_s2),
      .ld_grp_s2_i   (prf_ld_grp_s2),
      .ld_idx_s2_i   (prf_ld_idx_s2),
      .op_s3_i       (prf_op_s3),
      .ld_s3_i       (prf_ld_s3),
      .ld_grp_s3_i   (prf_ld_grp_s3),
      .ld_idx_s3_i   (prf_load_idx),
      .side_live_o   (prf_side_live),
      .side_live_p1_o(prf_side_live_p1),
      .side_snap_o   (prf_side_snap),
      .cm_o          (prf_cm),
      .cm_idx_o      (prf_cm_idx),
      .cm_live_o     (prf_cm_live),
      .cm_live_p1_o  (prf_cm_live_p1),
      .cm_ones_o     (prf_cm_ones),
      .cm_m1_o       (prf_cm_m1),
      .cm_snap_o     (prf_cm_snap),
      .wr_i          (prf_wr),
      .wr_word_i     (prf_wr_word),
      .thr_hi_o      (prf_thr_hi)
  );

  assign trig_o = prf_thr_trig;

endmodule

`default_nettype wire
