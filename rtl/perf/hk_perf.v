// hk_perf: performance monitor (doc/units/perf.rst). HK_PERF_GROUPS counter groups, each bound
// at run time to one port and direction (group g reaches the ports p with p mod BIND = g mod
// BIND), counting data beats, the cycle accounting of arbitration and transfer time (idle time
// derived), stall cycles by cause, TDMA slot use, filtered transactions and a power-of-two
// latency histogram with minimum, maximum, sum and count; global start, stop, freeze and clear;
// live counter reads; the threshold trigger as the selected counter's overflow; registers on
// the register bus at 0x2000 - 0x30FF. Structure: hk_perf_src (stage 0: the condition bits of
// every source), GROUPS x hk_perf_grp (selects, filter, classification, counters' low bits),
// hk_perf_store (the counter RAM with the counters' upper bits, its flush), hk_perf_regs.
// Latency: an event of cycle t is counted in the update of cycle t+2 (read back from t+3);
// register accesses are acknowledged 4 cycles after the request and sample in T+2; trig_o
// pulses in cycle t+4 for an overflow by an event of cycle t.
// Handshakes: register bus (rb_req_i pulse, rb_ack_o pulse); observation only towards the
// fabric: no output of this unit reaches a valid, ready or payload of the fabric.
// Parameters: NUM_MGR (manager ports), NUM_SUB 1..8; NUM_FMGR = NUM_MGR + 1 (fabric managers, the
// arbiter vectors); GROUPS 1..16; BIND 1, 2, 4, 8; ADDR_W 32..63; MGR_ID_W, FID_W 1..16.
`default_nettype none

module hk_perf #(
    parameter integer NUM_MGR  = 2,
    parameter integer NUM_FMGR = NUM_MGR + 1,
    parameter integer NUM_SUB  = 3,
    parameter integer GROUPS   = 4,
    parameter integer BIND     = 1,
    parameter integer ADDR_W   = 32,
    parameter integer MGR_ID_W = 4,
    parameter integer FID_W    = 4
) (
    input  wire                          clk_i,               // fabric clock
    input  wire                          rst_ni,              // asynchronous reset, active low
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
  localparam integer E_W = HK_PERF_E_NUM;
  localparam integer B_W = E_W + ID_W + 4 + ADDR_W + 8 + 16 + ID_W;
  localparam integer F_W = B_W - E_W + 2;
  localparam integer NSRC = 2 * (NUM_MGR + NUM_SUB);
  // Low bits of a RAM-backed counter: 2**LO_W - 2 above the longest time between two commits
  // of one word (doc: "Counter storage"): the pointer loses at most 3 of every 7 cycles to
  // register accesses.
  localparam integer NWORDS = HK_PERF_WORDS * GROUPS;
  localparam integer ROUND_MAX = (NWORDS * 7 + 3) / 4 + 3;
  localparam integer LO_W = $clog2(ROUND_MAX + 3);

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
    if ((GROUPS < 1) || (GROUPS > 16) || (GROUPS < BIND)) begin : g_err_groups
      initial begin
        $display("ERROR: hk_perf: GROUPS = %0d must be 1..16 and at least BIND = %0d", GROUPS,
                 BIND);
        $finish;
      end
    end
  endgenerate

  wire [NSRC*E_W-1:0] prf_evt;
  wire [NSRC*F_W-1:0] prf_fld;

  hk_perf_src #(
      .NUM_MGR (NUM_MGR),
      .NUM_FMGR(NUM_FMGR),
      .NUM_SUB (NUM_SUB),
      .ADDR_W  (ADDR_W),
      .MGR_ID_W(MGR_ID_W),
      .FID_W   (FID_W),
      .ID_W    (ID_W),
      .E_W     (E_W),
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
      .evt_o             (prf_evt),
      .fld_o             (prf_fld)
  );

  wire [       GROUPS-1:0] prf_grp_wr;
  wire [              7:0] prf_wr_off;
  wire [             31:0] prf_wr_data;
  wire [              3:0] prf_wr_strb;
  wire [       GROUPS-1:0] prf_grp_rd;
  wire [              7:0] prf_rd_off;
  wire [    GROUPS*32-1:0] prf_grp_rdata;
  wire                     prf_clr;
  wire [       GROUPS-1:0] prf_grp_load;
  wire [              4:0] prf_load_k;
  wire [             24:0] prf_load_j_oh;
  wire [             31:0] prf_load_data;
  wire                     prf_counting;
  wire                     prf_sat;
  wire [       GROUPS-1:0] prf_ovf_any;
  wire [       GROUPS-1:0] prf_ovf_new;
  wire [       GROUPS-1:0] prf_ovf_evt;
  wire [       GROUPS-1:0] prf_thr_sel;
  wire [              4:0] prf_thr_cnt;
  wire [       GROUPS-1:0] prf_thr_hit;
  // Counter RAM (hk_perf_store)
  wire                     prf_steal_next;
  wire                     prf_steal;
  wire [              3:0] prf_steal_g;
  wire [              2:0] prf_steal_w;
  wire                     prf_st_load;
  wire [              1:0] prf_st_lane;
  wire [      32-LO_W-1:0] prf_st_hi;
  wire                     prf_cm_v;
  wire [              3:0] prf_cm_g;
  wire [              2:0] prf_cm_w;
  wire [              3:0] prf_cm_f1;
  wire [         4*32-1:0] prf_cm_val;
  wire [     GROUPS*4-1:0] prf_grp_cp;
  wire [       GROUPS-1:0] prf_grp_z;
  wire [GROUPS*4*LO_W-1:0] prf_grp_lo;
  reg  [              3:0] prf_cm_cp;
  reg                      prf_cm_z;
  reg  [       4*LO_W-1:0] prf_cm_lo;

  genvar gg;
  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_grp
      hk_perf_grp #(
          .NUM_MGR(NUM_MGR),
          .NUM_SUB(NUM_SUB),
          .GRP    (gg),
          .BIND   (BIND),
          .ADDR_W (ADDR_W),
          .ID_W   (ID_W),
          .E_W    (E_W),
          .F_W    (F_W),
          .LO_W   (LO_W)
      ) u_grp (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .evt_i      (prf_evt),
          .fld_i      (prf_fld),
          .counting_i (prf_counting),
          .sat_i      (prf_sat),
          .wr_i       (prf_grp_wr[gg]),
          .wr_off_i   (prf_wr_off),
          .wr_data_i  (prf_wr_data),
          .wr_strb_i  (prf_wr_strb),
          .rd_sel_i   (prf_grp_rd[gg]),
          .rd_off_i   (prf_rd_off),
          .rd_data_o  (prf_grp_rdata[gg*32+:32]),
          .clr_i      (prf_clr),
          .load_i     (prf_grp_load[gg]),
          .load_k_i   (prf_load_k),
          .load_j_oh_i(prf_load_j_oh),
          .load_data_i(prf_load_data),
          .cm_v_i     (prf_cm_v),
          .cm_g_i     (prf_cm_g),
          .cm_w_i     (prf_cm_w),
          .cm_f1_i    (prf_cm_f1),
          .cm_cp_o    (prf_grp_cp[gg*4+:4]),
          .cm_z_o     (prf_grp_z[gg]),
          .cm_lo_o    (prf_grp_lo[gg*4*LO_W+:4*LO_W]),
          .ovf_any_o  (prf_ovf_any[gg]),
          .ovf_new_o  (prf_ovf_new[gg]),
          .ovf_evt_o  (prf_ovf_evt[gg]),
          .thr_sel_i  (prf_thr_sel[gg]),
          .thr_cnt_i  (prf_thr_cnt),
          .thr_hit_o  (prf_thr_hit[gg])
      );
    end
  endgenerate

  // The committed word's state: only the committed group drives its outputs (they are gated
  // there), so an OR over the groups selects it.
  always @(*) begin : p_cm_or
    integer g;
    prf_cm_cp = 4'd0;
    prf_cm_z  = 1'b0;
    prf_cm_lo = {(4 * LO_W) {1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      prf_cm_cp = prf_cm_cp | prf_grp_cp[g*4+:4];
      prf_cm_z  = prf_cm_z | prf_grp_z[g];
      prf_cm_lo = prf_cm_lo | prf_grp_lo[g*4*LO_W+:4*LO_W];
    end
  end

  hk_perf_store #(
      .GROUPS(GROUPS),
      .LO_W  (LO_W)
  ) u_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .steal_next_i(prf_steal_next),
      .steal_i     (prf_steal),
      .steal_g_i   (prf_steal_g),
      .steal_w_i   (prf_steal_w),
      .load_i      (prf_st_load),
      .load_lane_i (prf_st_lane),
      .load_hi_i   (prf_st_hi),
      .cm_v_o      (prf_cm_v),
      .cm_g_o      (prf_cm_g),
      .cm_w_o      (prf_cm_w),
      .cm_cp_i     (prf_cm_cp),
      .cm_z_i      (prf_cm_z),
      .cm_lo_i     (prf_cm_lo),
      .cm_f1_o     (prf_cm_f1),
      .cm_val_o    (prf_cm_val)
  );

  hk_perf_regs #(
      .GROUPS(GROUPS),
      .BIND  (BIND),
      .LO_W  (LO_W)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rb_req_i    (rb_req_i),
      .rb_write_i  (rb_write_i),
      .rb_addr_i   (rb_addr_i),
      .rb_wdata_i  (rb_wdata_i),
      .rb_strb_i   (rb_strb_i),
      .rb_ack_o    (rb_ack_o),
      .rb_rdata_o  (rb_rdata_o),
      .rb_err_o    (rb_err_o),
      .grp_wr_o    (prf_grp_wr),
      .wr_off_o    (prf_wr_off),
      .wr_data_o   (prf_wr_data),
      .wr_strb_o   (prf_wr_strb),
      .grp_rd_o    (prf_grp_rd),
      .rd_off_o    (prf_rd_off),
      .grp_rdata_i (prf_grp_rdata),
      .clr_o       (prf_clr),
      .grp_load_o  (prf_grp_load),
      .load_k_o    (prf_load_k),
      .load_j_oh_o (prf_load_j_oh),
      .load_data_o (prf_load_data),
      .steal_next_o(prf_steal_next),
      .steal_o     (prf_steal),
      .steal_g_o   (prf_steal_g),
      .steal_w_o   (prf_steal_w),
      .st_load_o   (prf_st_load),
      .st_lane_o   (prf_st_lane),
      .st_hi_o     (prf_st_hi),
      .cm_val_i    (prf_cm_val),
      .counting_o  (prf_counting),
      .sat_o       (prf_sat),
      .ovf_any_i   (prf_ovf_any),
      .ovf_new_i   (prf_ovf_new),
      .ovf_evt_i   (prf_ovf_evt),
      .irq_o       (irq_o),
      .thr_sel_o   (prf_thr_sel),
      .thr_cnt_o   (prf_thr_cnt),
      .thr_hit_i   (prf_thr_hit),
      .trig_o      (trig_o)
  );

endmodule

`default_nettype wire
