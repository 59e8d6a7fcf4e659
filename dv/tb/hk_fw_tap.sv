// Hickory-AXI testbench tap: bound to every hk_fw, records the firewall's points in time into
// hk_fw_probe (firewall and fault log page, "Points in time"): each request handshake at the
// s_aw / s_ar inputs with its fabric ID and AX payload fields, every change of the inputs'
// waiting flags (valid and not ready), the commit pulse, and for the judgment cycle
// ("Denial, hold and ordering"): each request handshake at the m_aw / m_ar outputs, each B
// handshake, each R handshake with RLAST at s_b / s_r and each WLAST handshake at s_w. Ports only; nothing is driven. The
// subordinate index comes from the instance path (the top level's g_sub[<s>] block).
`ifndef HK_FW_TAP_SV
`define HK_FW_TAP_SV

module hk_fw_tap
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
    input logic             commit_ack_o,
    input logic             m_aw_valid_o,
    input logic             m_aw_ready_i,
    input logic [FID_W-1:0] m_aw_id_o,
    input logic [ AX_W-1:0] m_aw_payload_o,
    input logic             m_ar_valid_o,
    input logic             m_ar_ready_i,
    input logic [FID_W-1:0] m_ar_id_o,
    input logic             s_w_valid_i,
    input logic             s_w_ready_o,
    input logic             s_w_last_i,
    input logic             s_b_valid_o,
    input logic             s_b_ready_i,
    input logic [FID_W-1:0] s_b_id_o,
    input logic             s_r_valid_o,
    input logic             s_r_ready_i,
    input logic [FID_W-1:0] s_r_id_o,
    input logic             s_r_last_o
);
  // AX payload fields (architecture specification, "Fabric channels"), least significant first.
  localparam integer LEN_LSB = ADDR_W;
  localparam integer SIZE_LSB = ADDR_W + 8;
  localparam integer BURST_LSB = ADDR_W + 11;
  localparam integer LOCK_LSB = ADDR_W + 13;
  localparam integer PROT_LSB = ADDR_W + 18;
  localparam integer ATOP_LSB = ADDR_W + 29;
  localparam integer MID_LSB = ADDR_W + 35 + USER_W;

  int sub_idx;
  bit ar_wait_q;
  bit aw_wait_q;

  initial begin : p_name
    sub_idx = hk_fw_probe::sub_of_path($sformatf("%m"));
    if (sub_idx < 0) $fatal(1, "hk_fw_tap: no g_sub[<s>] in the instance path %m");
    hk_fw_probe::n_fw_taps++;
  end

  function automatic hk_fw_probe::rec_t req_rec(bit is_write, logic [FID_W-1:0] id,
                                                logic [AX_W-1:0] p);
    hk_fw_probe::rec_t r;
    r = hk_fw_probe::blank(hk_fw_probe::K_REQ, hk_dv_cfg::cycle());
    r.sub = sub_idx;
    r.is_write = is_write;
    r.fid = 16'(id);
    r.addr = 64'(p[ADDR_W-1:0]);
    r.len = p[LEN_LSB+:8];
    r.size = p[SIZE_LSB+:3];
    r.burst = p[BURST_LSB+:2];
    r.lock = p[LOCK_LSB];
    r.prot = p[PROT_LSB+:3];
    r.atop = p[ATOP_LSB+:6];
    r.mid = 16'(p[MID_LSB+:MGR_ID_W]);
    return r;
  endfunction

  always @(posedge clk_i) begin : p_tap
    hk_fw_probe::rec_t r;
    bit ar_w;
    bit aw_w;
    if (!rst_ni) begin
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
    end else begin
      ar_w = s_ar_valid_i && !s_ar_ready_o;
      aw_w = s_aw_valid_i && !s_aw_ready_o;
      if (ar_w != ar_wait_q || aw_w != aw_wait_q) begin
        r = hk_fw_probe::blank(hk_fw_probe::K_WAIT, hk_dv_cfg::cycle());
        r.sub = sub_idx;
        r.ar_wait = ar_w;
        r.aw_wait = aw_w;
        hk_fw_probe::push(r);
      end
      ar_wait_q <= ar_w;
      aw_wait_q <= aw_w;
      if (s_aw_valid_i && s_aw_ready_o) hk_fw_probe::push(req_rec(1'b1, s_aw_id_i, s_aw_payload_i));
      if (s_ar_valid_i && s_ar_ready_o) hk_fw_probe::push(req_rec(1'b0, s_ar_id_i, s_ar_payload_i));
      if (m_aw_valid_o && m_aw_ready_i) begin
        r = hk_fw_probe::blank(hk_fw_probe::K_FWD, hk_dv_cfg::cycle());
        r.sub = sub_idx;
        r.is_write = 1'b1;
        r.fid = 16'(m_aw_id_o);
        r.atop = m_aw_payload_o[ATOP_LSB+:6];
        hk_fw_probe::push(r);
      end
      if (m_ar_valid_o && m_ar_ready_i) begin
        r = hk_fw_probe::blank(hk_fw_probe::K_FWD, hk_dv_cfg::cycle());
        r.sub = sub_idx;
        r.fid = 16'(m_ar_id_o);
        hk_fw_probe::push(r);
      end
      if (s_w_valid_i && s_w_ready_o && s_w_last_i) begin
        r = hk_fw_probe::blank(hk_fw_probe::K_WLAST, hk_dv_cfg::cycle());
        r.sub = sub_idx;
        hk_fw_probe::push(r);
      end
      if (s_b_valid_o && s_b_ready_i) begin
        r = hk_fw_probe::blank(hk_fw_probe::K_B, hk_dv_cfg::cycle());
        r.sub = sub_idx;
        r.fid = 16'(s_b_id_o);
        hk_fw_probe::push(r);
      end
      if (s_r_valid_o && s_r_ready_i && s_r_last_o) begin
        r = hk_fw_probe::blank(hk_fw_probe::K_RLAST, hk_dv_cfg::cycle());
        r.sub = sub_idx;
        r.fid = 16'(s_r_id_o);
        hk_fw_probe::push(r);
      end
      if (commit_ack_o) begin
        r = hk_fw_probe::blank(hk_fw_probe::K_ACK, hk_dv_cfg::cycle());
        r.sub = sub_idx;
        hk_fw_probe::push(r);
      end
    end
  end
endmodule

`endif  // HK_FW_TAP_SV
