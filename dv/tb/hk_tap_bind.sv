// Hickory-AXI testbench: binds of the taps that record the firewall's and the fault log's
// points in time for the reference model (hk_fw_probe) and the exclusive monitors' order points
// (hk_excl_probe). Each tap observes its module's ports.
`include "dv/tb/hk_fw_tap.sv"
`include "dv/tb/hk_excl_tap.sv"
`include "dv/tb/hk_flog_tap.sv"
`include "dv/tb/hk_rb_tap.sv"

bind hk_fw hk_fw_tap #(
    .FID_W   (FID_W),
    .ADDR_W  (ADDR_W),
    .USER_W  (USER_W),
    .MGR_ID_W(MGR_ID_W)
) u_hk_fw_tap (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .s_aw_valid_i  (s_aw_valid_i),
    .s_aw_ready_o  (s_aw_ready_o),
    .s_aw_id_i     (s_aw_id_i),
    .s_aw_payload_i(s_aw_payload_i),
    .s_ar_valid_i  (s_ar_valid_i),
    .s_ar_ready_o  (s_ar_ready_o),
    .s_ar_id_i     (s_ar_id_i),
    .s_ar_payload_i(s_ar_payload_i),
    .commit_ack_o  (commit_ack_o),
    .m_aw_valid_o  (m_aw_valid_o),
    .m_aw_ready_i  (m_aw_ready_i),
    .m_aw_id_o     (m_aw_id_o),
    .m_aw_payload_o(m_aw_payload_o),
    .m_ar_valid_o  (m_ar_valid_o),
    .m_ar_ready_i  (m_ar_ready_i),
    .m_ar_id_o     (m_ar_id_o),
    .s_w_valid_i   (s_w_valid_i),
    .s_w_ready_o   (s_w_ready_o),
    .s_w_last_i    (s_w_payload_i[$bits(s_w_payload_i)-1]),
    .s_b_valid_o   (s_b_valid_o),
    .s_b_ready_i   (s_b_ready_i),
    .s_b_id_o      (s_b_id_o),
    .s_r_valid_o   (s_r_valid_o),
    .s_r_ready_i   (s_r_ready_i),
    .s_r_id_o      (s_r_id_o),
    .s_r_last_o    (s_r_payload_o[$bits(s_r_payload_o)-1])
);

bind hk_fault_log_regs hk_flog_tap #(
    .NUM_MGR (NUM_MGR),
    .NUM_SUB (NUM_SUB),
    .ADDR_W  (ADDR_W),
    .MGR_ID_W(MGR_ID_W)
) u_hk_flog_tap (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .evt_valid_i(evt_valid_i),
    .evt_rec_i  (evt_rec_i)
);

bind hk_fault_log_regs hk_rb_tap #(
    .BLK(0)
) u_hk_rb_tap (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rb_req_i  (rb_req_i),
    .rb_write_i(rb_write_i),
    .rb_addr_i (rb_addr_i),
    .rb_wdata_i(rb_wdata_i),
    .rb_strb_i (rb_strb_i),
    .rb_prot_i (rb_prot_i),
    .rb_ack_o  (rb_ack_o),
    .rb_rdata_o(rb_rdata_o),
    .rb_err_o  (rb_err_o)
);

bind hk_fw_regs hk_rb_tap #(
    .BLK(1)
) u_hk_rb_tap (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rb_req_i  (rb_req_i),
    .rb_write_i(rb_write_i),
    .rb_addr_i (rb_addr_i),
    .rb_wdata_i(rb_wdata_i),
    .rb_strb_i (rb_strb_i),
    .rb_prot_i (rb_prot_i),
    .rb_ack_o  (rb_ack_o),
    .rb_rdata_o(rb_rdata_o),
    .rb_err_o  (rb_err_o)
);

bind hk_excl_mon hk_excl_tap #(
    .FID_W   (FID_W),
    .ADDR_W  (ADDR_W),
    .USER_W  (USER_W),
    .MGR_ID_W(MGR_ID_W)
) u_hk_excl_tap (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .s_aw_valid_i  (s_aw_valid_i),
    .s_aw_ready_o  (s_aw_ready_o),
    .s_aw_id_i     (s_aw_id_i),
    .s_aw_payload_i(s_aw_payload_i),
    .s_ar_valid_i  (s_ar_valid_i),
    .s_ar_ready_o  (s_ar_ready_o),
    .s_ar_id_i     (s_ar_id_i),
    .s_ar_payload_i(s_ar_payload_i),
    .m_aw_valid_o  (m_aw_valid_o),
    .m_aw_ready_i  (m_aw_ready_i),
    .m_ar_valid_o  (m_ar_valid_o),
    .m_ar_ready_i  (m_ar_ready_i),
    .m_ar_id_o     (m_ar_id_o),
    .m_r_valid_i   (m_r_valid_i),
    .m_r_ready_o   (m_r_ready_o),
    .m_r_id_i      (m_r_id_i),
    .m_r_resp_i    (m_r_payload_i[DATA_W+:2]),
    .m_r_last_i    (m_r_payload_i[DATA_W+2])
);
