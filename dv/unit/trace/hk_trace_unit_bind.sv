// Hickory-AXI trace unit testbench: the checkers bound to hk_trace and to the common cells
// inside it (round-robin arbiters, source queues, register slices), as the top-level bind file
// binds them. Paths from the repository root, which must be on the include path.

`include "dv/assertions/hk_stream_chk.sv"
`include "dv/assertions/hk_reg_slice_chk.sv"
`include "dv/assertions/hk_fifo_sync_chk.sv"
`include "dv/assertions/hk_rr_arb_chk.sv"
`include "dv/assertions/hk_trace_chk.sv"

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
