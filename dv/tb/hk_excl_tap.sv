// Hickory-AXI testbench tap: bound to every hk_excl_mon, records what happens at the unit's
// ports in each cycle into hk_excl_probe (exclusive monitor page, "Ordering of events"): the
// s_ar and s_aw requests (valid, handshake, fabric ID, AX fields), the m_ar and m_aw
// handshakes, the request presented on m_ar, and the R beats from below. Ports only; nothing
// is driven. A cycle with nothing valid on these channels gives no record. The subordinate
// index comes from the instance path (the top level's g_sub[<s>] block).
`ifndef HK_EXCL_TAP_SV
`define HK_EXCL_TAP_SV

module hk_excl_tap
  import hk_dv_pkg::*;
#(
    parameter  integer FID_W    = 4,
    parameter  integer ADDR_W   = 32,
    parameter  integer USER_W   = 2,
    parameter  integer MGR_ID_W = 4,
    localparam integer AX_W     = ADDR_W + 35 + USER_W + MGR_ID_W
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             s_aw_valid_i,
    input logic             s_aw_ready_o,
    input logic [FID_W-1:0] s_aw_id_i,
    input logic [ AX_W-1:0] s_aw_payload_i,
    input logic             s_ar_valid_i,
    input logic             s_ar_ready_o,
    input logic [FID_W-1:0] s_ar_id_i,
    input logic [ AX_W-1:0] s_ar_payload_i,
    input logic             m_aw_valid_o,
    input logic             m_aw_ready_i,
    input logic             m_ar_valid_o,
    input logic             m_ar_ready_i,
    input logic [FID_W-1:0] m_ar_id_o,
    input logic             m_r_valid_i,
    input logic             m_r_ready_o,
    input logic [FID_W-1:0] m_r_id_i,
    input logic [      1:0] m_r_resp_i,
    input logic             m_r_last_i
);
  // AX payload fields (architecture specification, "Fabric channels"), least significant first.
  localparam integer LEN_LSB = ADDR_W;
  localparam integer SIZE_LSB = ADDR_W + 8;
  localparam integer BURST_LSB = ADDR_W + 11;
  localparam integer LOCK_LSB = ADDR_W + 13;
  localparam integer MID_LSB = ADDR_W + 35 + USER_W;

  int sub_idx;
  bit was_rst;
  longint unsigned k_q;

  initial begin : p_name
    sub_idx = hk_fw_probe::sub_of_path($sformatf("%m"));
    if (sub_idx < 0) $fatal(1, "hk_excl_tap: no g_sub[<s>] in the instance path %m");
    hk_excl_probe::n_taps++;
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_tap
    hk_excl_probe::rec_t r;
    r     = '{default: 0};
    r.c   = hk_dv_cfg::cycle();
    r.sub = sub_idx;
    if (!rst_ni) begin
      k_q <= 0;
      if (!was_rst) begin
        r.rst = 1'b1;
        hk_excl_probe::push(r);
      end
      was_rst <= 1'b1;
    end else begin
      was_rst <= 1'b0;
      k_q <= k_q + 1;
      r.k = k_q;
      r.ar_v = s_ar_valid_i;
      r.ar_hs = s_ar_valid_i && s_ar_ready_o;
      r.ar_fid = 16'(s_ar_id_i);
      r.ar_addr = 64'(s_ar_payload_i[ADDR_W-1:0]);
      r.ar_len = s_ar_payload_i[LEN_LSB+:8];
      r.ar_size = s_ar_payload_i[SIZE_LSB+:3];
      r.ar_burst = s_ar_payload_i[BURST_LSB+:2];
      r.ar_lock = s_ar_payload_i[LOCK_LSB];
      r.ar_mid = 16'(s_ar_payload_i[MID_LSB+:MGR_ID_W]);
      r.mar_v = m_ar_valid_o;
      r.mar_hs = m_ar_valid_o && m_ar_ready_i;
      r.mar_fid = 16'(m_ar_id_o);
      r.aw_v = s_aw_valid_i;
      r.aw_hs = s_aw_valid_i && s_aw_ready_o;
      r.maw_hs = m_aw_valid_o && m_aw_ready_i;
      r.aw_fid = 16'(s_aw_id_i);
      r.aw_addr = 64'(s_aw_payload_i[ADDR_W-1:0]);
      r.aw_len = s_aw_payload_i[LEN_LSB+:8];
      r.aw_size = s_aw_payload_i[SIZE_LSB+:3];
      r.aw_burst = s_aw_payload_i[BURST_LSB+:2];
      r.aw_lock = s_aw_payload_i[LOCK_LSB];
      r.aw_mid = 16'(s_aw_payload_i[MID_LSB+:MGR_ID_W]);
      r.r_hs = m_r_valid_i && m_r_ready_o;
      r.r_fid = 16'(m_r_id_i);
      r.r_resp = m_r_resp_i;
      r.r_last = m_r_last_i;
      if (r.ar_v || r.mar_v || r.aw_v || r.r_hs) hk_excl_probe::push(r);
    end
  end
endmodule

`endif  // HK_EXCL_TAP_SV
