// Hickory-AXI: every bind of the assertion checkers. Each checker is bound by module name, so
// every instance of the module in the design gets one, connected to the module's own ports by
// name and given the instance's own parameter values. The checkers observe ports, except where
// a bind below names internal nets (and says so).
//
// This file brings in the checker files itself (paths from the repository root, which must be
// on the include path), so a file list needs only this file; a checker file that is also listed
// on its own is skipped here by its include guard. The top-level checker includes the
// configuration header like the top level does, so the same HK_CFG_BRINGUP_MIN or
// HK_CFG_SMARTNIC_MAIN define and rtl/include on the include path apply.
//
// The checkers' model state is reset at a rising edge that samples the unit's reset low: the
// resets are released synchronously, so every model starts from its reset state in the first
// cycle out of reset, and the rules are off while the reset is asserted. Checkers of internal
// units use the unit's own (synchronised) reset; the top-level checker uses the port resets.

`include "dv/assertions/hk_stream_chk.sv"
`include "dv/assertions/hk_axi_protocol_chk.sv"
`include "dv/assertions/hk_apb_protocol_chk.sv"
`include "dv/assertions/hk_reg_slice_chk.sv"
`include "dv/assertions/hk_atomic_rsp_chk.sv"
`include "dv/assertions/hk_fifo_sync_chk.sv"
`include "dv/assertions/hk_axi_wgate_chk.sv"
`include "dv/assertions/hk_fifo_async_chk.sv"
`include "dv/assertions/hk_axi_cdc_chk.sv"
// The width converters run on the synchronized fabric reset; their checkers judge the valids
// against the block's reset pin, aresetn of the enclosing hk_xbar.
`define HK_WCONV_PIN_RST hk_xbar.aresetn
`include "dv/unit/wconv/hk_wconv_bind.sv"
`include "dv/assertions/hk_rr_arb_chk.sv"
`include "dv/assertions/hk_sub_arb_chk.sv"
`include "dv/assertions/hk_arb_slot_chk.sv"
`include "dv/assertions/hk_rr_pick_chk.sv"
`include "dv/assertions/hk_arb_prio_chk.sv"
`include "dv/assertions/hk_id_remap_chk.sv"
`include "dv/assertions/hk_err_sub_chk.sv"
`include "dv/assertions/hk_xbar_req_chk.sv"
`include "dv/assertions/hk_xbar_resp_chk.sv"
`include "dv/assertions/hk_mgr_node_chk.sv"
`include "dv/assertions/hk_sub_port_chk.sv"
`include "dv/assertions/hk_xbar_chk.sv"
`include "dv/assertions/hk_trace_chk.sv"

// Top level: AXI protocol on every manager and subordinate port, APB4, address-map routing,
// register map.
bind hk_xbar hk_xbar_chk u_hk_xbar_chk (
    .aclk        (aclk),
    .aresetn     (aresetn),
    .mgr_aclk    (mgr_aclk),
    .mgr_aresetn (mgr_aresetn),
    .sub_aclk    (sub_aclk),
    .sub_aresetn (sub_aresetn),
    .pclk        (pclk),
    .presetn     (presetn),
    .mgr_awvalid (mgr_awvalid),
    .mgr_awready (mgr_awready),
    .mgr_awid    (mgr_awid),
    .mgr_awaddr  (mgr_awaddr),
    .mgr_awlen   (mgr_awlen),
    .mgr_awsize  (mgr_awsize),
    .mgr_awburst (mgr_awburst),
    .mgr_awlock  (mgr_awlock),
    .mgr_awcache (mgr_awcache),
    .mgr_awprot  (mgr_awprot),
    .mgr_awqos   (mgr_awqos),
    .mgr_awuser  (mgr_awuser),
    .mgr_awatop  (mgr_awatop),
    .mgr_wvalid  (mgr_wvalid),
    .mgr_wready  (mgr_wready),
    .mgr_wdata   (mgr_wdata),
    .mgr_wstrb   (mgr_wstrb),
    .mgr_wlast   (mgr_wlast),
    .mgr_bvalid  (mgr_bvalid),
    .mgr_bready  (mgr_bready),
    .mgr_bid     (mgr_bid),
    .mgr_bresp   (mgr_bresp),
    .mgr_arvalid (mgr_arvalid),
    .mgr_arready (mgr_arready),
    .mgr_arid    (mgr_arid),
    .mgr_araddr  (mgr_araddr),
    .mgr_arlen   (mgr_arlen),
    .mgr_arsize  (mgr_arsize),
    .mgr_arburst (mgr_arburst),
    .mgr_arlock  (mgr_arlock),
    .mgr_arcache (mgr_arcache),
    .mgr_arprot  (mgr_arprot),
    .mgr_arqos   (mgr_arqos),
    .mgr_aruser  (mgr_aruser),
    .mgr_rvalid  (mgr_rvalid),
    .mgr_rready  (mgr_rready),
    .mgr_rid     (mgr_rid),
    .mgr_rdata   (mgr_rdata),
    .mgr_rresp   (mgr_rresp),
    .mgr_rlast   (mgr_rlast),
    .sub_awvalid (sub_awvalid),
    .sub_awready (sub_awready),
    .sub_awid    (sub_awid),
    .sub_awaddr  (sub_awaddr),
    .sub_awlen   (sub_awlen),
    .sub_awsize  (sub_awsize),
    .sub_awburst (sub_awburst),
    .sub_awlock  (sub_awlock),
    .sub_awcache (sub_awcache),
    .sub_awprot  (sub_awprot),
    .sub_awqos   (sub_awqos),
    .sub_awregion(sub_awregion),
    .sub_awuser  (sub_awuser),
    .sub_awatop  (sub_awatop),
    .sub_wvalid  (sub_wvalid),
    .sub_wready  (sub_wready),
    .sub_wdata   (sub_wdata),
    .sub_wstrb   (sub_wstrb),
    .sub_wlast   (sub_wlast),
    .sub_bvalid  (sub_bvalid),
    .sub_bready  (sub_bready),
    .sub_bid     (sub_bid),
    .sub_bresp   (sub_bresp),
    .sub_arvalid (sub_arvalid),
    .sub_arready (sub_arready),
    .sub_arid    (sub_arid),
    .sub_araddr  (sub_araddr),
    .sub_arlen   (sub_arlen),
    .sub_arsize  (sub_arsize),
    .sub_arburst (sub_arburst),
    .sub_arlock  (sub_arlock),
    .sub_arcache (sub_arcache),
    .sub_arprot  (sub_arprot),
    .sub_arqos   (sub_arqos),
    .sub_arregion(sub_arregion),
    .sub_aruser  (sub_aruser),
    .sub_rvalid  (sub_rvalid),
    .sub_rready  (sub_rready),
    .sub_rid     (sub_rid),
    .sub_rdata   (sub_rdata),
    .sub_rresp   (sub_rresp),
    .sub_rlast   (sub_rlast),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pprot       (pprot),
    .pready      (pready),
    .prdata      (prdata),
    .pslverr     (pslverr),
    .irq         (irq)
);

// Manager node: fabric-side streams, decode, issue order, W-route order, decode errors.
bind hk_mgr_node hk_mgr_node_chk #(
    .MGR_IDX    (MGR_IDX),
    .NUM_SUB    (NUM_SUB),
    .SUB_IDX_W  (SUB_IDX_W),
    .ADDR_W     (ADDR_W),
    .DATA_W     (DATA_W),
    .USER_W     (USER_W),
    .MGR_ID_W   (MGR_ID_W),
    .RID_W      (RID_W),
    .MAX_OUT_RD (MAX_OUT_RD),
    .MAX_OUT_WR (MAX_OUT_WR),
    .NUM_RULES  (NUM_RULES),
    .RULE_BASE  (RULE_BASE),
    .RULE_MASK  (RULE_MASK),
    .RULE_SUB   (RULE_SUB),
    .RULE_REGION(RULE_REGION),
    .SLICE      (SLICE)
) u_hk_mgr_node_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .axi_awvalid_i  (axi_awvalid_i),
    .axi_awready_o  (axi_awready_o),
    .axi_awid_i     (axi_awid_i),
    .axi_awaddr_i   (axi_awaddr_i),
    .axi_awlen_i    (axi_awlen_i),
    .axi_awsize_i   (axi_awsize_i),
    .axi_awburst_i  (axi_awburst_i),
    .axi_awlock_i   (axi_awlock_i),
    .axi_awcache_i  (axi_awcache_i),
    .axi_awprot_i   (axi_awprot_i),
    .axi_awqos_i    (axi_awqos_i),
    .axi_awuser_i   (axi_awuser_i),
    .axi_awatop_i   (axi_awatop_i),
    .axi_wvalid_i   (axi_wvalid_i),
    .axi_wready_o   (axi_wready_o),
    .axi_wdata_i    (axi_wdata_i),
    .axi_wstrb_i    (axi_wstrb_i),
    .axi_wlast_i    (axi_wlast_i),
    .axi_bvalid_o   (axi_bvalid_o),
    .axi_bready_i   (axi_bready_i),
    .axi_bid_o      (axi_bid_o),
    .axi_bresp_o    (axi_bresp_o),
    .axi_arvalid_i  (axi_arvalid_i),
    .axi_arready_o  (axi_arready_o),
    .axi_arid_i     (axi_arid_i),
    .axi_araddr_i   (axi_araddr_i),
    .axi_arlen_i    (axi_arlen_i),
    .axi_arsize_i   (axi_arsize_i),
    .axi_arburst_i  (axi_arburst_i),
    .axi_arlock_i   (axi_arlock_i),
    .axi_arcache_i  (axi_arcache_i),
    .axi_arprot_i   (axi_arprot_i),
    .axi_arqos_i    (axi_arqos_i),
    .axi_aruser_i   (axi_aruser_i),
    .axi_rvalid_o   (axi_rvalid_o),
    .axi_rready_i   (axi_rready_i),
    .axi_rid_o      (axi_rid_o),
    .axi_rdata_o    (axi_rdata_o),
    .axi_rresp_o    (axi_rresp_o),
    .axi_rlast_o    (axi_rlast_o),
    .aw_valid_o     (aw_valid_o),
    .aw_ready_i     (aw_ready_i),
    .aw_rid_o       (aw_rid_o),
    .aw_sub_o       (aw_sub_o),
    .aw_payload_o   (aw_payload_o),
    .w_valid_o      (w_valid_o),
    .w_ready_i      (w_ready_i),
    .w_sub_o        (w_sub_o),
    .w_payload_o    (w_payload_o),
    .ar_valid_o     (ar_valid_o),
    .ar_ready_i     (ar_ready_i),
    .ar_rid_o       (ar_rid_o),
    .ar_sub_o       (ar_sub_o),
    .ar_payload_o   (ar_payload_o),
    .b_valid_i      (b_valid_i),
    .b_ready_o      (b_ready_o),
    .b_rid_i        (b_rid_i),
    .b_resp_i       (b_resp_i),
    .r_valid_i      (r_valid_i),
    .r_ready_o      (r_ready_o),
    .r_rid_i        (r_rid_i),
    .r_payload_i    (r_payload_i),
    .err_b_valid_o  (err_b_valid_o),
    .err_b_ready_i  (err_b_ready_i),
    .err_b_rid_o    (err_b_rid_o),
    .err_b_resp_o   (err_b_resp_o),
    .err_r_valid_o  (err_r_valid_o),
    .err_r_ready_i  (err_r_ready_i),
    .err_r_rid_o    (err_r_rid_o),
    .err_r_payload_o(err_r_payload_o),
    .derr_aw_valid_o(derr_aw_valid_o),
    .derr_aw_addr_o (derr_aw_addr_o),
    .derr_aw_id_o   (derr_aw_id_o),
    .derr_ar_valid_o(derr_ar_valid_o),
    .derr_ar_addr_o (derr_ar_addr_o),
    .derr_ar_id_o   (derr_ar_id_o),
    .wr_idle_o      (wr_idle_o),
    .rd_idle_o      (rd_idle_o)
);

// ID remapper: order, rid ownership, one destination per ID in flight, counts, stall rules.
bind hk_id_remap hk_id_remap_chk #(
    .MGR_ID_W (MGR_ID_W),
    .RID_W    (RID_W),
    .MAX_OUT  (MAX_OUT),
    .SUB_IDX_W(SUB_IDX_W),
    .PAYLOAD_W(PAYLOAD_W)
) u_hk_id_remap_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (req_valid_i),
    .req_ready_o  (req_ready_o),
    .req_id_i     (req_id_i),
    .req_sub_i    (req_sub_i),
    .req_err_i    (req_err_i),
    .req_payload_i(req_payload_i),
    .out_valid_o  (out_valid_o),
    .out_ready_i  (out_ready_i),
    .out_rid_o    (out_rid_o),
    .out_sub_o    (out_sub_o),
    .out_err_o    (out_err_o),
    .out_payload_o(out_payload_o),
    .rsp_rid_i    (rsp_rid_i),
    .rsp_id_o     (rsp_id_o),
    .cpl_valid_i  (cpl_valid_i),
    .idle_o       (idle_o),
    .cpl_rid_i    (cpl_rid_i),
    .req_space_i  (req_space_i),
    .alloc_buf_o  (alloc_buf_o)
);

// Decode-error responder: W only for an accepted AW, B after WLAST, R beat count and RLAST.
bind hk_err_sub hk_err_sub_chk #(
    .RID_W (RID_W),
    .DATA_W(DATA_W)
) u_hk_err_sub_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .aw_valid_i(aw_valid_i),
    .aw_ready_o(aw_ready_o),
    .aw_rid_i  (aw_rid_i),
    .w_valid_i (w_valid_i),
    .w_ready_o (w_ready_o),
    .w_last_i  (w_last_i),
    .b_valid_o (b_valid_o),
    .b_ready_i (b_ready_i),
    .b_rid_o   (b_rid_o),
    .ar_valid_i(ar_valid_i),
    .ar_ready_o(ar_ready_o),
    .ar_rid_i  (ar_rid_i),
    .ar_len_i  (ar_len_i),
    .r_valid_o (r_valid_o),
    .r_ready_i (r_ready_i),
    .r_rid_o   (r_rid_o),
    .r_last_o  (r_last_o)
);

// Request crossbar: grants pass requests unchanged, W follows AW grant order per subordinate.
bind hk_xbar_req hk_xbar_req_chk #(
    .NUM_MGR      (NUM_MGR),
    .NUM_SUB      (NUM_SUB),
    .MGR_IDX_W    (MGR_IDX_W),
    .SUB_IDX_W    (SUB_IDX_W),
    .RID_W        (RID_W),
    .FID_W        (FID_W),
    .AX_W         (AX_W),
    .W_W          (W_W),
    .W_ORDER_DEPTH(W_ORDER_DEPTH)
) u_hk_xbar_req_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .mgr_aw_valid_i  (mgr_aw_valid_i),
    .mgr_aw_ready_o  (mgr_aw_ready_o),
    .mgr_aw_rid_i    (mgr_aw_rid_i),
    .mgr_aw_sub_i    (mgr_aw_sub_i),
    .mgr_aw_payload_i(mgr_aw_payload_i),
    .mgr_w_valid_i   (mgr_w_valid_i),
    .mgr_w_ready_o   (mgr_w_ready_o),
    .mgr_w_sub_i     (mgr_w_sub_i),
    .mgr_w_payload_i (mgr_w_payload_i),
    .mgr_ar_valid_i  (mgr_ar_valid_i),
    .mgr_ar_ready_o  (mgr_ar_ready_o),
    .mgr_ar_rid_i    (mgr_ar_rid_i),
    .mgr_ar_sub_i    (mgr_ar_sub_i),
    .mgr_ar_payload_i(mgr_ar_payload_i),
    .sub_aw_valid_o  (sub_aw_valid_o),
    .sub_aw_ready_i  (sub_aw_ready_i),
    .sub_aw_id_o     (sub_aw_id_o),
    .sub_aw_payload_o(sub_aw_payload_o),
    .sub_w_valid_o   (sub_w_valid_o),
    .sub_w_ready_i   (sub_w_ready_i),
    .sub_w_payload_o (sub_w_payload_o),
    .sub_ar_valid_o  (sub_ar_valid_o),
    .sub_ar_ready_i  (sub_ar_ready_i),
    .sub_ar_id_o     (sub_ar_id_o),
    .sub_ar_payload_o(sub_ar_payload_o)
);

// Subordinate-port arbiter: one-hot ready, grant payload, grant hold, slot owner, AxQOS,
// send limit, swap at a frame boundary, starvation bound, events.
// The TDMA frame of each subordinate port (arbiter page, "Frame and slots", "The swap").
bind hk_arb_slot hk_arb_slot_chk #(
    .NUM_MGR  (NUM_MGR),
    .ARB_SLOTS(ARB_SLOTS)
) u_hk_arb_slot_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .frame_i       (frame_i),
    .slot_len_i    (slot_len_i),
    .table_i       (table_i),
    .swap_req_i    (swap_req_i),
    .swap_ack_o    (swap_ack_o),
    .owner_oh_o    (owner_oh_o),
    .evt_owner_o   (evt_owner_o),
    .evt_reserved_o(evt_reserved_o)
);

bind hk_sub_arb hk_sub_arb_chk #(
    .NUM_MGR  (NUM_MGR),
    .MGR_IDX_W(MGR_IDX_W),
    .PAYLOAD_W(PAYLOAD_W),
    .LEN_LSB  (LEN_LSB),
    .QOS_LSB  (QOS_LSB),
    .ARB_SLOTS(ARB_SLOTS),
    .ARB_CFG_W(ARB_CFG_W)
) u_hk_sub_arb_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (req_valid_i),
    .req_ready_o  (req_ready_o),
    .req_payload_i(req_payload_i),
    .hold_i       (hold_i),
    .gnt_valid_o  (gnt_valid_o),
    .gnt_ready_i  (gnt_ready_i),
    .gnt_mgr_o    (gnt_mgr_o),
    .gnt_payload_o(gnt_payload_o),
    .cfg_i        (cfg_i),
    .slot_owner_i (slot_owner_i)
);

// The arbiter's combinational parts, on the arbiter's clock: the round-robin pick and the
// AxQOS priority mask (bound in hk_sub_arb's scope to its instances u_rr_pick and u_prio).
bind hk_sub_arb hk_rr_pick_chk #(
    .N(NUM_MGR)
) u_hk_rr_pick_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (u_rr_pick.req_i),
    .mask_i (u_rr_pick.mask_i),
    .gnt_o  (u_rr_pick.gnt_o),
    .above_o(u_rr_pick.above_o)
);

bind hk_sub_arb hk_arb_prio_chk #(
    .NUM_MGR(NUM_MGR)
) u_hk_arb_prio_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(u_prio.req_valid_i),
    .req_qos_i  (u_prio.req_qos_i),
    .qos_en_i   (u_prio.qos_en_i),
    .top_o      (u_prio.top_o)
);

// Response crossbar: responses reach the manager their ID names, one source per cycle.
bind hk_xbar_resp hk_xbar_resp_chk #(
    .NUM_MGR  (NUM_MGR),
    .NUM_SUB  (NUM_SUB),
    .MGR_IDX_W(MGR_IDX_W),
    .RID_W    (RID_W),
    .FID_W    (FID_W),
    .R_W      (R_W)
) u_hk_xbar_resp_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .sub_b_valid_i  (sub_b_valid_i),
    .sub_b_ready_o  (sub_b_ready_o),
    .sub_b_id_i     (sub_b_id_i),
    .sub_b_resp_i   (sub_b_resp_i),
    .sub_r_valid_i  (sub_r_valid_i),
    .sub_r_ready_o  (sub_r_ready_o),
    .sub_r_id_i     (sub_r_id_i),
    .sub_r_payload_i(sub_r_payload_i),
    .err_b_valid_i  (err_b_valid_i),
    .err_b_ready_o  (err_b_ready_o),
    .err_b_rid_i    (err_b_rid_i),
    .err_b_resp_i   (err_b_resp_i),
    .err_r_valid_i  (err_r_valid_i),
    .err_r_ready_o  (err_r_ready_o),
    .err_r_rid_i    (err_r_rid_i),
    .err_r_payload_i(err_r_payload_i),
    .mgr_b_valid_o  (mgr_b_valid_o),
    .mgr_b_ready_i  (mgr_b_ready_i),
    .mgr_b_rid_o    (mgr_b_rid_o),
    .mgr_b_resp_o   (mgr_b_resp_o),
    .mgr_r_valid_o  (mgr_r_valid_o),
    .mgr_r_ready_i  (mgr_r_ready_i),
    .mgr_r_rid_o    (mgr_r_rid_o),
    .mgr_r_payload_o(mgr_r_payload_o)
);

// Subordinate port: each channel through its slice, with the AXI packing, in order.
bind hk_sub_port hk_sub_port_chk #(
    .FID_W(FID_W),
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W),
    .USER_W(USER_W),
    .MGR_ID_W(MGR_ID_W),
    .SLICE(SLICE)
) u_hk_sub_port_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .aw_valid_i    (aw_valid_i),
    .aw_ready_o    (aw_ready_o),
    .aw_id_i       (aw_id_i),
    .aw_payload_i  (aw_payload_i),
    .w_valid_i     (w_valid_i),
    .w_ready_o     (w_ready_o),
    .w_payload_i   (w_payload_i),
    .b_valid_o     (b_valid_o),
    .b_ready_i     (b_ready_i),
    .b_id_o        (b_id_o),
    .b_resp_o      (b_resp_o),
    .ar_valid_i    (ar_valid_i),
    .ar_ready_o    (ar_ready_o),
    .ar_id_i       (ar_id_i),
    .ar_payload_i  (ar_payload_i),
    .r_valid_o     (r_valid_o),
    .r_ready_i     (r_ready_i),
    .r_id_o        (r_id_o),
    .r_payload_o   (r_payload_o),
    .axi_awvalid_o (axi_awvalid_o),
    .axi_awready_i (axi_awready_i),
    .axi_awid_o    (axi_awid_o),
    .axi_awaddr_o  (axi_awaddr_o),
    .axi_awlen_o   (axi_awlen_o),
    .axi_awsize_o  (axi_awsize_o),
    .axi_awburst_o (axi_awburst_o),
    .axi_awlock_o  (axi_awlock_o),
    .axi_awcache_o (axi_awcache_o),
    .axi_awprot_o  (axi_awprot_o),
    .axi_awqos_o   (axi_awqos_o),
    .axi_awregion_o(axi_awregion_o),
    .axi_awuser_o  (axi_awuser_o),
    .axi_awatop_o  (axi_awatop_o),
    .axi_wvalid_o  (axi_wvalid_o),
    .axi_wready_i  (axi_wready_i),
    .axi_wdata_o   (axi_wdata_o),
    .axi_wstrb_o   (axi_wstrb_o),
    .axi_wlast_o   (axi_wlast_o),
    .axi_bvalid_i  (axi_bvalid_i),
    .axi_bready_o  (axi_bready_o),
    .axi_bid_i     (axi_bid_i),
    .axi_bresp_i   (axi_bresp_i),
    .axi_arvalid_o (axi_arvalid_o),
    .axi_arready_i (axi_arready_i),
    .axi_arid_o    (axi_arid_o),
    .axi_araddr_o  (axi_araddr_o),
    .axi_arlen_o   (axi_arlen_o),
    .axi_arsize_o  (axi_arsize_o),
    .axi_arburst_o (axi_arburst_o),
    .axi_arlock_o  (axi_arlock_o),
    .axi_arcache_o (axi_arcache_o),
    .axi_arprot_o  (axi_arprot_o),
    .axi_arqos_o   (axi_arqos_o),
    .axi_arregion_o(axi_arregion_o),
    .axi_aruser_o  (axi_aruser_o),
    .axi_rvalid_i  (axi_rvalid_i),
    .axi_rready_o  (axi_rready_o),
    .axi_rid_i     (axi_rid_i),
    .axi_rdata_i   (axi_rdata_i),
    .axi_rresp_i   (axi_rresp_i),
    .axi_rlast_i   (axi_rlast_i)
);

// Common cells: register slice, FIFO, round-robin arbiter.
bind hk_reg_slice hk_reg_slice_chk #(
    .W   (W),
    .MODE(MODE)
) u_hk_reg_slice_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o)
);

bind hk_atomic_rsp hk_atomic_rsp_chk #(
    .W  (W),
    .REG(REG)
) u_hk_atomic_rsp_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .eng_valid_i(eng_valid_i),
    .eng_ready_o(eng_ready_o),
    .eng_data_i (eng_data_i),
    .pt_valid_i (pt_valid_i),
    .pt_ready_o (pt_ready_o),
    .pt_data_i  (pt_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o)
);

bind hk_fifo_sync hk_fifo_sync_chk #(
    .W    (W),
    .DEPTH(DEPTH)
) u_hk_fifo_sync_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (count_o)
);

bind hk_axi_wgate hk_axi_wgate_chk #(
    .AW_W   (AW_W),
    .DEPTH  (DEPTH),
    .MAX_OUT(MAX_OUT)
) u_hk_axi_wgate_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .s_awvalid_i(s_awvalid_i),
    .s_awready_o(s_awready_o),
    .s_wvalid_i (s_wvalid_i),
    .s_wready_o (s_wready_o),
    .s_wlast_i  (s_w_i[0]),
    .m_awvalid_o(m_awvalid_o),
    .m_awready_i(m_awready_i),
    .m_aw_o     (m_aw_o),
    .m_wvalid_o (m_wvalid_o),
    .m_wready_i (m_wready_i)
);

bind hk_rr_arb hk_rr_arb_chk #(
    .N    (N),
    .IDX_W(IDX_W)
) u_hk_rr_arb_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .gnt_o      (gnt_o),
    .gnt_idx_o  (gnt_idx_o),
    .gnt_valid_o(gnt_valid_o),
    .ack_i      (ack_i)
);

// Clock conversion: the asynchronous FIFO (its two gray pointer registers and their synchronized
// copies are internal nets of the FIFO, named here) and the AXI clock converter.
bind hk_fifo_async hk_fifo_async_chk #(
    .W        (W),
    .DEPTH    (DEPTH),
    .WR_COMMIT(WR_COMMIT)
) u_hk_fifo_async_chk (
    .wr_clk_i        (wr_clk_i),
    .wr_rst_ni       (wr_rst_ni),
    .wr_commit_rst_ni(wr_commit_rst_ni),
    .wr_valid_i      (wr_valid_i),
    .wr_ready_o      (wr_ready_o),
    .wr_data_i       (wr_data_i),
    .rd_clk_i        (rd_clk_i),
    .rd_rst_ni       (rd_rst_ni),
    .rd_valid_o      (rd_valid_o),
    .rd_ready_i      (rd_ready_i),
    .rd_data_o       (rd_data_o),
    .wr_gray_i       (wr_gray_q),
    .rd_gray_i       (rd_gray_q),
    .wr_rgray_i      (wr_rgray),
    .rd_wgray_i      (rd_wgray)
);

bind hk_axi_cdc hk_axi_cdc_chk #(
    .ID_W     (ID_W),
    .ADDR_W   (ADDR_W),
    .DATA_W   (DATA_W),
    .USER_W   (USER_W),
    .DEPTH    (DEPTH),
    .MAX_OUT  (MAX_OUT),
    .PORT_SIDE(PORT_SIDE)
) u_hk_axi_cdc_chk (.*);

// In-flight tracker of the subordinate node: full flags, capacity, allocation into the lowest
// free entry, retirement of the oldest entry of an ID, free pulses, query vectors.
`include "dv/assertions/hk_sub_track_chk.sv"

bind hk_sub_track hk_sub_track_chk #(
    .FID_W (FID_W),
    .ADDR_W(ADDR_W),
    .TRK_RD(TRK_RD),
    .TRK_WR(TRK_WR),
    .TAG_W (TAG_W),
    .NUM_Q (NUM_Q)
) u_hk_sub_track_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .ar_valid_i(ar_hs_i),
    .ar_ready_i(1'b1),
    .ar_id_i   (ar_fid_i),
    .ar_addr_i (ar_addr_i),
    .ar_len_i  (ar_len_i),
    .ar_size_i (ar_size_i),
    .ar_burst_i(ar_burst_i),
    .aw_valid_i(aw_hs_i),
    .aw_ready_i(1'b1),
    .aw_id_i   (aw_fid_i),
    .aw_addr_i (aw_addr_i),
    .aw_len_i  (aw_len_i),
    .aw_size_i (aw_size_i),
    .aw_burst_i(aw_burst_i),
    .r_valid_i (r_hs_i),
    .r_ready_i (1'b1),
    .r_id_i    (r_id_i),
    .r_last_i  (r_last_i),
    .b_valid_i (b_hs_i),
    .b_ready_i (1'b1),
    .b_id_i    (b_id_i),
    .rd_full_o (rd_full_o),
    .wr_full_o (wr_full_o),
    .rd_free_o (rd_free_o),
    .wr_free_o (wr_free_o),
    .q_addr_i  (q_addr_i),
    .q_len_i   (q_len_i),
    .q_size_i  (q_size_i),
    .q_burst_i (q_burst_i),
    .q_fid_i   (q_fid_i),
    .q_rd_ovl_o(q_rd_ovl_o),
    .q_wr_ovl_o(q_wr_ovl_o),
    .q_rd_fid_o(q_rd_fid_o),
    .q_wr_fid_o(q_wr_fid_o)
);

// Exclusive monitor and atomic engine (subordinate side): streams, lock and atop towards the
// subordinate, one B per AW, R beat counts, response substitutions, hazard lock. The engine's
// checker also sees the handshakes at the tracker point (the subordinate node's nets between
// the exclusive monitor and hk_sub_port, named here through the enclosing hk_sub_node), where
// its older-traffic rule is judged.
`include "dv/assertions/hk_excl_mon_chk.sv"
`include "dv/assertions/hk_atomic_eng_chk.sv"

bind hk_excl_mon hk_excl_mon_chk #(
    .FID_W    (FID_W),
    .MGR_IDX_W(MGR_IDX_W),
    .RID_W    (RID_W),
    .MGR_ID_W (MGR_ID_W),
    .ADDR_W   (ADDR_W),
    .DATA_W   (DATA_W),
    .USER_W   (USER_W),
    .HOLD     (HOLD)
) u_hk_excl_mon_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .s_aw_valid_i  (s_aw_valid_i),
    .s_aw_ready_o  (s_aw_ready_o),
    .s_aw_id_i     (s_aw_id_i),
    .s_aw_payload_i(s_aw_payload_i),
    .s_w_valid_i   (s_w_valid_i),
    .s_w_ready_o   (s_w_ready_o),
    .s_w_payload_i (s_w_payload_i),
    .s_b_valid_o   (s_b_valid_o),
    .s_b_ready_i   (s_b_ready_i),
    .s_b_id_o      (s_b_id_o),
    .s_b_resp_o    (s_b_resp_o),
    .s_ar_valid_i  (s_ar_valid_i),
    .s_ar_ready_o  (s_ar_ready_o),
    .s_ar_id_i     (s_ar_id_i),
    .s_ar_payload_i(s_ar_payload_i),
    .s_r_valid_o   (s_r_valid_o),
    .s_r_ready_i   (s_r_ready_i),
    .s_r_id_o      (s_r_id_o),
    .s_r_payload_o (s_r_payload_o),
    .m_aw_valid_o  (m_aw_valid_o),
    .m_aw_ready_i  (m_aw_ready_i),
    .m_aw_id_o     (m_aw_id_o),
    .m_aw_payload_o(m_aw_payload_o),
    .m_w_valid_o   (m_w_valid_o),
    .m_w_ready_i   (m_w_ready_i),
    .m_w_payload_o (m_w_payload_o),
    .m_b_valid_i   (m_b_valid_i),
    .m_b_ready_o   (m_b_ready_o),
    .m_b_id_i      (m_b_id_i),
    .m_b_resp_i    (m_b_resp_i),
    .m_ar_valid_o  (m_ar_valid_o),
    .m_ar_ready_i  (m_ar_ready_i),
    .m_ar_id_o     (m_ar_id_o),
    .m_ar_payload_o(m_ar_payload_o),
    .m_r_valid_i   (m_r_valid_i),
    .m_r_ready_o   (m_r_ready_o),
    .m_r_id_i      (m_r_id_i),
    .m_r_payload_i (m_r_payload_i)
);

bind hk_atomic_eng hk_atomic_eng_chk #(
    .FID_W    (FID_W),
    .MGR_IDX_W(MGR_IDX_W),
    .RID_W    (RID_W),
    .MGR_ID_W (MGR_ID_W),
    .ADDR_W   (ADDR_W),
    .DATA_W   (DATA_W),
    .USER_W   (USER_W)
) u_hk_atomic_eng_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .s_aw_valid_i  (s_aw_valid_i),
    .s_aw_ready_o  (s_aw_ready_o),
    .s_aw_id_i     (s_aw_id_i),
    .s_aw_payload_i(s_aw_payload_i),
    .s_w_valid_i   (s_w_valid_i),
    .s_w_ready_o   (s_w_ready_o),
    .s_w_payload_i (s_w_payload_i),
    .s_b_valid_o   (s_b_valid_o),
    .s_b_ready_i   (s_b_ready_i),
    .s_b_id_o      (s_b_id_o),
    .s_b_resp_o    (s_b_resp_o),
    .s_ar_valid_i  (s_ar_valid_i),
    .s_ar_ready_o  (s_ar_ready_o),
    .s_ar_id_i     (s_ar_id_i),
    .s_ar_payload_i(s_ar_payload_i),
    .s_r_valid_o   (s_r_valid_o),
    .s_r_ready_i   (s_r_ready_i),
    .s_r_id_o      (s_r_id_o),
    .s_r_payload_o (s_r_payload_o),
    .m_aw_valid_o  (m_aw_valid_o),
    .m_aw_ready_i  (m_aw_ready_i),
    .m_aw_id_o     (m_aw_id_o),
    .m_aw_payload_o(m_aw_payload_o),
    .m_w_valid_o   (m_w_valid_o),
    .m_w_ready_i   (m_w_ready_i),
    .m_w_payload_o (m_w_payload_o),
    .m_b_valid_i   (m_b_valid_i),
    .m_b_ready_o   (m_b_ready_o),
    .m_b_id_i      (m_b_id_i),
    .m_b_resp_i    (m_b_resp_i),
    .m_ar_valid_o  (m_ar_valid_o),
    .m_ar_ready_i  (m_ar_ready_i),
    .m_ar_id_o     (m_ar_id_o),
    .m_ar_payload_o(m_ar_payload_o),
    .m_r_valid_i   (m_r_valid_i),
    .m_r_ready_o   (m_r_ready_o),
    .m_r_id_i      (m_r_id_i),
    .m_r_payload_i (m_r_payload_i),
    .tp_aw_valid_i (hk_sub_node.sbn_e_aw_valid),
    .tp_aw_ready_i (hk_sub_node.sbn_e_aw_ready),
    .tp_aw_id_i    (hk_sub_node.sbn_e_aw_id),
    .tp_ar_valid_i (hk_sub_node.sbn_e_ar_valid),
    .tp_ar_ready_i (hk_sub_node.sbn_e_ar_ready),
    .tp_ar_id_i    (hk_sub_node.sbn_e_ar_id),
    .tp_b_valid_i  (hk_sub_node.sbn_e_b_valid),
    .tp_b_ready_i  (hk_sub_node.sbn_e_b_ready),
    .tp_b_id_i     (hk_sub_node.sbn_e_b_id),
    .tp_r_valid_i  (hk_sub_node.sbn_e_r_valid),
    .tp_r_ready_i  (hk_sub_node.sbn_e_r_ready),
    .tp_r_id_i     (hk_sub_node.sbn_e_r_id),
    .tp_r_payload_i(hk_sub_node.sbn_e_r_payload)
);

// QoS regulator of each manager: gate handshakes, held requests stable, outstanding limits,
// AxQOS never lowered, stall events, elevation interrupt.
`include "dv/assertions/hk_qos_chk.sv"
bind hk_qos hk_qos_chk #(
    .DATA_W   (DATA_W),
    .QOS_CFG_W(QOS_CFG_W),
    .QOS_ST_W (QOS_ST_W)
) u_hk_qos_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .s_awvalid_i         (s_awvalid_i),
    .s_awready_o         (s_awready_o),
    .s_awlen_i           (s_awlen_i),
    .s_awsize_i          (s_awsize_i),
    .s_awqos_i           (s_awqos_i),
    .s_awatop_i          (s_awatop_i),
    .m_awvalid_o         (m_awvalid_o),
    .m_awready_i         (m_awready_i),
    .m_awqos_o           (m_awqos_o),
    .s_arvalid_i         (s_arvalid_i),
    .s_arready_o         (s_arready_o),
    .s_arlen_i           (s_arlen_i),
    .s_arsize_i          (s_arsize_i),
    .s_arqos_i           (s_arqos_i),
    .m_arvalid_o         (m_arvalid_o),
    .m_arready_i         (m_arready_i),
    .m_arqos_o           (m_arqos_o),
    .b_valid_i           (b_valid_i),
    .b_ready_i           (b_ready_i),
    .r_valid_i           (r_valid_i),
    .r_ready_i           (r_ready_i),
    .r_last_i            (r_last_i),
    .cfg_i               (cfg_i),
    .status_o            (status_o),
    .irq_o               (irq_o),
    .evt_rd_stall_bytes_o(evt_rd_stall_bytes_o),
    .evt_rd_stall_txns_o (evt_rd_stall_txns_o),
    .evt_rd_stall_out_o  (evt_rd_stall_out_o),
    .evt_wr_stall_bytes_o(evt_wr_stall_bytes_o),
    .evt_wr_stall_txns_o (evt_wr_stall_txns_o),
    .evt_wr_stall_out_o  (evt_wr_stall_out_o),
    .evt_rd_elevated_o   (evt_rd_elevated_o),
    .evt_wr_elevated_o   (evt_wr_elevated_o)
);

// Performance monitor and trace.
`include "dv/assertions/hk_trace_ring_chk.sv"

bind hk_trace_ring hk_trace_ring_chk #(
    .ENTRIES(ENTRIES),
    .PTR_W  (PTR_W)
) u_hk_trace_ring_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .mode_stop_i(mode_stop_i),
    .clear_i    (clear_i),
    .rd_req_i   (rd_req_i),
    .rd_addr_i  (rd_addr_i),
    .wr_ptr_o   (wr_ptr_o),
    .wrapped_o  (wrapped_o),
    .fill_o     (fill_o),
    .lost_o     (lost_o)
);
`include "dv/assertions/hk_xbar_tap_chk.sv"

bind hk_xbar hk_xbar_tap_chk #(
    .NM(NM),
    .NS(NS)
) u_hk_xbar_tap_chk (
    .clk_i (aclk),
    .rst_ni(aresetn)
);
`include "dv/assertions/hk_perf_cnt_chk.sv"
`include "dv/assertions/hk_perf_chk.sv"

// Performance monitor: every flop counter against the page's update rule, and the monitor's
// register-bus answer (acknowledge in T + 4).
bind hk_perf_acc hk_perf_cnt_chk #(
    .W    (W),
    .INC_W(INC_W)
) u_hk_perf_cnt_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .inc_i      (inc_i),
    .clr_i      (clr_i),
    .load_i     (load_i),
    .load_data_i(load_data_i),
    .sat_i      (sat_i),
    .cnt_o      (cnt_o),
    .ovf_o      (ovf_o)
);

bind hk_perf hk_perf_chk u_hk_perf_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rb_req_i  (rb_req_i),
    .rb_addr_i (rb_addr_i),
    .rb_ack_o  (rb_ack_o),
    .rb_rdata_o(rb_rdata_o),
    .rb_err_o  (rb_err_o)
);

// Transaction trace: the register-bus answer and the interrupt pulse.
bind hk_trace hk_trace_chk u_hk_trace_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rb_req_i  (rb_req_i),
    .rb_addr_i (rb_addr_i),
    .rb_ack_o  (rb_ack_o),
    .rb_rdata_o(rb_rdata_o),
    .rb_err_o  (rb_err_o),
    .irq_o     (irq_o)
);

// Firewall: its own verdict from the table in force, denied requests never at m_, W drain of
// AxLEN + 1 beats, the DECERR responses, the event timing and the commit point.
// Fault log: FIFO count bounds, the lost counter and the first-fault register.
`include "dv/assertions/hk_fw_chk.sv"
`include "dv/assertions/hk_fault_log_chk.sv"

bind hk_fw hk_fw_chk #(
    .FID_W      (FID_W),
    .MGR_IDX_W  (MGR_IDX_W),
    .RID_W      (RID_W),
    .NUM_MGR    (NUM_MGR),
    .MGR_ID_W   (MGR_ID_W),
    .ADDR_W     (ADDR_W),
    .DATA_W     (DATA_W),
    .USER_W     (USER_W),
    .FW_REGIONS (FW_REGIONS),
    .W_DEPTH    (W_DEPTH),
    .RESET_ALLOW(RESET_ALLOW)
) u_hk_fw_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (cfg_i),
    .commit_req_i  (commit_req_i),
    .commit_ack_o  (commit_ack_o),
    .s_aw_valid_i  (s_aw_valid_i),
    .s_aw_ready_o  (s_aw_ready_o),
    .s_aw_id_i     (s_aw_id_i),
    .s_aw_payload_i(s_aw_payload_i),
    .s_w_valid_i   (s_w_valid_i),
    .s_w_ready_o   (s_w_ready_o),
    .s_w_payload_i (s_w_payload_i),
    .s_b_valid_o   (s_b_valid_o),
    .s_b_ready_i   (s_b_ready_i),
    .s_b_id_o      (s_b_id_o),
    .s_b_resp_o    (s_b_resp_o),
    .s_ar_valid_i  (s_ar_valid_i),
    .s_ar_ready_o  (s_ar_ready_o),
    .s_ar_id_i     (s_ar_id_i),
    .s_ar_payload_i(s_ar_payload_i),
    .s_r_valid_o   (s_r_valid_o),
    .s_r_ready_i   (s_r_ready_i),
    .s_r_id_o      (s_r_id_o),
    .s_r_payload_o (s_r_payload_o),
    .m_aw_valid_o  (m_aw_valid_o),
    .m_aw_ready_i  (m_aw_ready_i),
    .m_aw_id_o     (m_aw_id_o),
    .m_aw_payload_o(m_aw_payload_o),
    .m_w_valid_o   (m_w_valid_o),
    .m_w_ready_i   (m_w_ready_i),
    .m_w_payload_o (m_w_payload_o),
    .m_b_valid_i   (m_b_valid_i),
    .m_b_ready_o   (m_b_ready_o),
    .m_b_id_i      (m_b_id_i),
    .m_b_resp_i    (m_b_resp_i),
    .m_ar_valid_o  (m_ar_valid_o),
    .m_ar_ready_i  (m_ar_ready_i),
    .m_ar_id_o     (m_ar_id_o),
    .m_ar_payload_o(m_ar_payload_o),
    .m_r_valid_i   (m_r_valid_i),
    .m_r_ready_o   (m_r_ready_o),
    .m_r_id_i      (m_r_id_i),
    .m_r_payload_i (m_r_payload_i),
    .flt_aw_valid_o(flt_aw_valid_o),
    .flt_aw_rec_o  (flt_aw_rec_o),
    .flt_ar_valid_o(flt_ar_valid_o),
    .flt_ar_rec_o  (flt_ar_rec_o),
    .evt_aw_deny_o (evt_aw_deny_o),
    .evt_ar_deny_o (evt_ar_deny_o),
    .evt_aw_drain_o(evt_aw_drain_o),
    .evt_ar_drain_o(evt_ar_drain_o),
    .hold_aw_o     (hold_aw_o),
    .hold_ar_o     (hold_ar_o)
);

bind hk_fault_log hk_fault_log_chk #(
    .NUM_MGR   (NUM_MGR),
    .NUM_SUB   (NUM_SUB),
    .ADDR_W    (ADDR_W),
    .MGR_ID_W  (MGR_ID_W),
    .FW_REGIONS(FW_REGIONS),
    .DEPTH     (DEPTH)
) u_hk_fault_log_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .evt_valid_i  (evt_valid_i),
    .evt_rec_i    (evt_rec_i),
    .time_i       (time_i),
    .head_valid_o (head_valid_o),
    .head_o       (head_o),
    .pop_i        (pop_i),
    .first_valid_o(first_valid_o),
    .first_o      (first_o),
    .clr_first_i  (clr_first_i),
    .count_o      (count_o),
    .lost_o       (lost_o),
    .lost_map_o   (lost_map_o),
    .ovf_o        (ovf_o),
    .clr_lost_i   (clr_lost_i),
    .logged_o     (logged_o),
    .lost_evt_o   (lost_evt_o)
);

// Debug AXI manager: AXI manager rules on its outputs (valid held, payload stable, one
// transaction in flight, W after AW, WLAST on beat AWLEN, fixed ID, lock, user and atop, the
// readies high) and its register-bus answers. Snapshot: its register-bus answers.
`include "dv/assertions/hk_dbg_mgr_chk.sv"
`include "dv/assertions/hk_snap_chk.sv"

bind hk_dbg_mgr hk_dbg_mgr_chk #(
    .ADDR_W  (ADDR_W),
    .DATA_W  (DATA_W),
    .USER_W  (USER_W),
    .MGR_ID_W(MGR_ID_W)
) u_hk_dbg_mgr_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rb_req_i   (rb_req_i),
    .rb_addr_i  (rb_addr_i),
    .rb_ack_o   (rb_ack_o),
    .rb_rdata_o (rb_rdata_o),
    .rb_err_o   (rb_err_o),
    .m_awvalid_o(m_awvalid_o),
    .m_awready_i(m_awready_i),
    .m_awid_o   (m_awid_o),
    .m_awaddr_o (m_awaddr_o),
    .m_awlen_o  (m_awlen_o),
    .m_awsize_o (m_awsize_o),
    .m_awburst_o(m_awburst_o),
    .m_awlock_o (m_awlock_o),
    .m_awcache_o(m_awcache_o),
    .m_awprot_o (m_awprot_o),
    .m_awqos_o  (m_awqos_o),
    .m_awuser_o (m_awuser_o),
    .m_awatop_o (m_awatop_o),
    .m_wvalid_o (m_wvalid_o),
    .m_wready_i (m_wready_i),
    .m_wdata_o  (m_wdata_o),
    .m_wstrb_o  (m_wstrb_o),
    .m_wlast_o  (m_wlast_o),
    .m_bvalid_i (m_bvalid_i),
    .m_bready_o (m_bready_o),
    .m_arvalid_o(m_arvalid_o),
    .m_arready_i(m_arready_i),
    .m_arid_o   (m_arid_o),
    .m_araddr_o (m_araddr_o),
    .m_arlen_o  (m_arlen_o),
    .m_arsize_o (m_arsize_o),
    .m_arburst_o(m_arburst_o),
    .m_arlock_o (m_arlock_o),
    .m_arcache_o(m_arcache_o),
    .m_arprot_o (m_arprot_o),
    .m_arqos_o  (m_arqos_o),
    .m_aruser_o (m_aruser_o),
    .m_rvalid_i (m_rvalid_i),
    .m_rready_o (m_rready_o),
    .m_rlast_i  (m_rlast_i)
);

bind hk_snap hk_snap_chk u_hk_snap_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rb_req_i  (rb_req_i),
    .rb_addr_i (rb_addr_i),
    .rb_ack_o  (rb_ack_o),
    .rb_rdata_o(rb_rdata_o),
    .rb_err_o  (rb_err_o)
);
