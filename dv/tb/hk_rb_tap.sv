// Hickory-AXI testbench tap: bound to the register-bus blocks of the fault log (BLK = 0) and of
// the firewalls (BLK = 1); records into hk_fw_probe every register-bus request (the fault log's
// tap only, as every block sees the one shared bus: registers chapter, "Register bus") and the
// block's own acknowledges with their read data and error. Ports only.
`ifndef HK_RB_TAP_SV
`define HK_RB_TAP_SV

module hk_rb_tap
  import hk_dv_pkg::*;
#(
    parameter integer BLK = 0  // 0: hk_fault_log_regs, 1: hk_fw_regs
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        rb_req_i,
    input logic        rb_write_i,
    input logic [15:0] rb_addr_i,
    input logic [31:0] rb_wdata_i,
    input logic [ 3:0] rb_strb_i,
    input logic [ 2:0] rb_prot_i,
    input logic        rb_ack_o,
    input logic [31:0] rb_rdata_o,
    input logic        rb_err_o
);
  always @(posedge clk_i) begin : p_tap
    hk_fw_probe::rec_t r;
    if (rst_ni) begin
      if (BLK == 0 && rb_req_i) begin
        r = hk_fw_probe::blank(hk_fw_probe::K_RB_REQ, hk_dv_cfg::cycle());
        r.is_write = rb_write_i;
        r.rb_addr = rb_addr_i;
        r.rb_wdata = rb_wdata_i;
        r.rb_strb = rb_strb_i;
        r.rb_prot = rb_prot_i;
        hk_fw_probe::push(r);
      end
      if (rb_ack_o) begin
        r = hk_fw_probe::blank(hk_fw_probe::K_RB_ACK, hk_dv_cfg::cycle());
        r.blk = BLK;
        r.rb_rdata = rb_rdata_o;
        r.rb_err = rb_err_o;
        hk_fw_probe::push(r);
      end
    end
  end
endmodule

`endif  // HK_RB_TAP_SV
