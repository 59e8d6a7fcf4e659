// Hickory-AXI performance-monitor smoke check: the signals between the test class and hk_perf
// (bringup-min sizes: 2 managers, 3 fabric managers with the debug manager, 3 subordinates, 4
// groups, 32-bit addresses, 4-bit IDs).
interface hk_perf_if (
    input logic clk
);
  localparam int NM = 2;
  localparam int NFM = NM + 1;  // fabric managers: the arbiter vectors
  localparam int NS = 3;
  localparam int G = 4;
  localparam int AW = 32;
  localparam int IW = 4;

  logic rst_n;
  logic [31:0] time_v;
  logic rb_req, rb_write;
  logic [15:0] rb_addr;
  logic [31:0] rb_wdata;
  logic [ 3:0] rb_strb;
  logic rb_ack, rb_err, irq;
  logic trig;  // threshold trigger (not checked by the smoke test)
  logic [31:0] rb_rdata;
  // Manager ports
  logic [NM-1:0] m_ar_valid, m_ar_ready, m_r_valid, m_r_ready, m_aw_valid, m_aw_ready;
  logic [NM-1:0] m_w_valid, m_w_ready, m_ar_req, m_aw_req;
  logic [NM*IW-1:0] m_ar_id, m_aw_id, m_r_id, m_b_id;
  logic [NM*4-1:0] m_ar_qos, m_aw_qos;
  logic [NM*AW-1:0] m_ar_addr, m_aw_addr;
  logic [NM*8-1:0] m_ar_len, m_aw_len;
  logic [NM-1:0] m_rd_stall_full, m_rd_stall_dest, m_rd_stall_space, m_wr_stall_full;
  logic [NM-1:0] m_rd_qos_stall, m_wr_qos_stall, m_lat_rd_valid, m_lat_wr_valid;
  logic [NM*16-1:0] m_lat_rd_cycles, m_lat_wr_cycles;
  // Subordinate ports
  logic [NS-1:0] s_ar_valid, s_ar_ready, s_r_valid, s_r_ready, s_aw_valid, s_aw_ready;
  logic [NS-1:0] s_w_valid, s_w_ready, s_ar_drain, s_aw_drain;
  logic [NS*IW-1:0] s_ar_id, s_aw_id;
  logic [NS*4-1:0] s_ar_qos, s_aw_qos;
  logic [NS*AW-1:0] s_ar_addr, s_aw_addr;
  logic [NS*8-1:0] s_ar_len, s_aw_len;
  // Arbiters
  logic [2*NS*NFM-1:0] arb_req, arb_take, arb_owner;
  logic [2*NS-1:0] arb_lvl1, arb_reserved;
  logic [NS*NFM-1:0] w_order_wait;
endinterface
