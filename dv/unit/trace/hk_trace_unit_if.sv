// Hickory-AXI trace unit testbench: the signals of one hk_trace instance, driven by the test
// at the falling clock edge and sampled by the unit at the rising edge.
interface hk_trace_unit_if #(
    parameter int NM  = 2,
    parameter int SIW = 2,
    parameter int AW  = 32,
    parameter int IW  = 4
) (
    input logic clk
);
  logic rst_n;
  logic [31:0] time_v;
  // Requests (valid per manager, the handshake: the unit's ready inputs are tied to 1; fields
  // per manager at index m)
  logic [NM-1:0] req_aw_valid, req_ar_valid;
  logic [NM*SIW-1:0] req_aw_sub, req_ar_sub;
  logic [NM*AW-1:0] req_aw_addr, req_ar_addr;
  logic [NM*8-1:0] req_aw_len, req_ar_len;
  logic [NM*3-1:0] req_aw_size, req_ar_size;
  logic [NM*2-1:0] req_aw_burst, req_ar_burst;
  logic [NM*IW-1:0] req_aw_id, req_ar_id;
  logic [NM-1:0] derr_aw_valid, derr_ar_valid;
  logic [NM*AW-1:0] derr_aw_addr, derr_ar_addr;
  logic [NM*IW-1:0] derr_aw_id, derr_ar_id;
  // Responses (valid = the handshake, with RLAST for R: ready and RLAST tied to 1) and latency
  logic [NM-1:0] rsp_b_valid, rsp_r_valid;
  logic [NM*IW-1:0] rsp_b_id, rsp_r_id;
  logic [NM*2-1:0] rsp_b_resp, rsp_r_resp;
  logic [NM-1:0] lat_wr_valid, lat_rd_valid;
  logic [NM*16-1:0] lat_wr_cycles, lat_rd_cycles;
  // Triggers
  logic trig_fault, trig_perf;
  // Register bus
  logic rb_req, rb_write;
  logic [15:0] rb_addr;
  logic [31:0] rb_wdata;
  logic [ 3:0] rb_strb;
  logic [ 2:0] rb_prot;
  logic rb_ack, rb_err;
  logic [31:0] rb_rdata;
  logic irq;
endinterface
