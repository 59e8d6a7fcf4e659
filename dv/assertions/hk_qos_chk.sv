// Hickory-AXI checker: hk_qos (the QoS regulator of one manager), bound to every instance;
// ports only. Written from the QoS regulator page ("Ports of hk_qos", "Outstanding limits",
// "Gate and admission", "Latency, moving average and AxQOS elevation", "Events",
// "Handshakes"), not from the RTL. The checker keeps its own outstanding counts from the
// admissions and completions at the ports, and takes the limits, enables and override from the
// configuration bus (fields of hk_qos.vh).
//
// Rules:
//   - gate: a handshake towards the node is a handshake from the port conversion in the same
//     cycle and the other way round; m_axvalid_o only with s_axvalid_i; s_axready_o only with
//     m_axready_i (the page's port equations; its "Handshakes" section also says s_axready_o
//     is high only in a handshake cycle, which the port equations and the reset state, ready
//     equal to the node's ready, contradict: not checked);
//   - stability through the gate: a request presented and not taken stays presented in the
//     next cycle with the same AxQOS (its valid never falls before the handshake);
//   - outstanding limits: with the limit enabled, the read count (ARs and atomics with read
//     data, less RLAST completions) never exceeds the effective read limit, nor the write
//     count (AWs less B completions) the write limit; after a limit was lowered (or enabled)
//     below the count, the count may not grow beyond its value then plus the requests held
//     presented then, until it has fallen to the limit or the limit is disabled (the gate term
//     is !RD_OUT_EN || ..., !WR_OUT_EN || ...: a disabled limit holds nothing);
//   - AxQOS: a request presented for the first time carries at least its base value (the
//     override with OVR_EN, else its own AxQOS); with neither override nor latency monitor
//     enabled (now and in the cycle before), exactly the request's AxQOS;
//   - events: the stall events of a channel are high exactly in the cycles in which its request
//     waits at the input without being presented (the gate closed, nothing held);
//   - irq_o only in the first cycle of an elevation (an elevated event that rises).
// Not checked here: the bucket levels and the elevation decisions (the reference model,
// hk_qos_model, checks them at the ports), W (the regulator has no W port: W passes from the
// port conversion to the node by wire in the top level).

`ifndef HK_QOS_CHK_SV
`define HK_QOS_CHK_SV

module hk_qos_chk #(
    parameter integer DATA_W    = 64,
    parameter integer QOS_CFG_W = 1,
    parameter integer QOS_ST_W  = 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 s_awvalid_i,
    input logic                 s_awready_o,
    input logic [          7:0] s_awlen_i,
    input logic [          2:0] s_awsize_i,
    input logic [          3:0] s_awqos_i,
    input logic [          5:0] s_awatop_i,
    input logic                 m_awvalid_o,
    input logic                 m_awready_i,
    input logic [          3:0] m_awqos_o,
    input logic                 s_arvalid_i,
    input logic                 s_arready_o,
    input logic [          7:0] s_arlen_i,
    input logic [          2:0] s_arsize_i,
    input logic [          3:0] s_arqos_i,
    input logic                 m_arvalid_o,
    input logic                 m_arready_i,
    input logic [          3:0] m_arqos_o,
    input logic                 b_valid_i,
    input logic                 b_ready_i,
    input logic                 r_valid_i,
    input logic                 r_ready_i,
    input logic                 r_last_i,
    input logic [QOS_CFG_W-1:0] cfg_i,
    input logic [ QOS_ST_W-1:0] status_o,
    input logic                 irq_o,
    input logic                 evt_rd_stall_bytes_o,
    input logic                 evt_rd_stall_txns_o,
    input logic                 evt_rd_stall_out_o,
    input logic                 evt_wr_stall_bytes_o,
    input logic                 evt_wr_stall_txns_o,
    input logic                 evt_wr_stall_out_o,
    input logic                 evt_rd_elevated_o,
    input logic                 evt_wr_elevated_o
);

  `include "hk_qos.vh"

  // The rules apply from the second rising edge that samples the reset asserted.
  logic reset_seen;
  initial begin : p_reset_seen
    reset_seen = 1'b0;
    @(posedge clk_i iff !rst_ni);
    @(posedge clk_i);
    reset_seen = 1'b1;
  end
  logic in_reset;
  assign in_reset = !rst_ni || !reset_seen;

  // Configuration fields.
  logic rd_out_en;
  logic wr_out_en;
  logic [7:0] rd_lim;
  logic [7:0] wr_lim;
  logic rd_ovr_en;
  logic wr_ovr_en;
  logic [3:0] rd_ovr;
  logic [3:0] wr_ovr;
  logic rd_lat_en;
  logic wr_lat_en;
  assign rd_out_en = cfg_i[HK_QOS_CFG_RD_LSB+HK_QOS_D_OUT_EN];
  assign wr_out_en = cfg_i[HK_QOS_CFG_WR_LSB+HK_QOS_D_OUT_EN];
  assign rd_lim = cfg_i[HK_QOS_CFG_RD_LSB+HK_QOS_D_OUT_LIM+:HK_QOS_OUT_W];
  assign wr_lim = cfg_i[HK_QOS_CFG_WR_LSB+HK_QOS_D_OUT_LIM+:HK_QOS_OUT_W];
  assign rd_ovr_en = cfg_i[HK_QOS_CFG_RD_LSB+HK_QOS_D_OVR_EN];
  assign wr_ovr_en = cfg_i[HK_QOS_CFG_WR_LSB+HK_QOS_D_OVR_EN];
  assign rd_ovr = cfg_i[HK_QOS_CFG_RD_LSB+HK_QOS_D_OVR+:HK_QOS_LEVEL_W];
  assign wr_ovr = cfg_i[HK_QOS_CFG_WR_LSB+HK_QOS_D_OVR+:HK_QOS_LEVEL_W];
  assign rd_lat_en = cfg_i[HK_QOS_CFG_RD_LSB+HK_QOS_D_LAT_EN];
  assign wr_lat_en = cfg_i[HK_QOS_CFG_WR_LSB+HK_QOS_D_LAT_EN];

  // Handshakes and the checker's own counts.
  logic ar_adm;
  logic aw_adm;
  logic aw_rdata;
  logic r_cpl;
  logic b_cpl;
  assign ar_adm = m_arvalid_o && m_arready_i;
  assign aw_adm = m_awvalid_o && m_awready_i;
  assign aw_rdata = s_awatop_i[HK_QOS_ATOP_RDATA_BIT];
  assign r_cpl = r_valid_i && r_ready_i && r_last_i;
  assign b_cpl = b_valid_i && b_ready_i;

  int unsigned rd_cnt;
  int unsigned wr_cnt;
  int unsigned rd_next;
  int unsigned wr_next;
  always_comb begin
    rd_next = rd_cnt + (ar_adm ? 1 : 0) + ((aw_adm && aw_rdata) ? 1 : 0);
    if (r_cpl && rd_next > 0) rd_next = rd_next - 1;
    wr_next = wr_cnt + (aw_adm ? 1 : 0);
    if (b_cpl && wr_next > 0) wr_next = wr_next - 1;
  end

  // A presented request not taken (the checker's held flags) and the limits of the last cycle.
  logic ar_held;
  logic aw_held;
  logic [3:0] ar_qos_held;
  logic [3:0] aw_qos_held;
  logic [7:0] rd_lim_q;
  logic [7:0] wr_lim_q;
  logic rd_out_en_q;
  logic wr_out_en_q;
  logic lat_any_q;
  // Relaxed limits: lowered below the count; the count may reach at most the ceiling while the
  // limit stays enabled.
  logic rd_relax;
  logic wr_relax;
  int unsigned rd_ceil;
  int unsigned wr_ceil;

  always_ff @(posedge clk_i) begin
    if (in_reset) begin
      rd_cnt <= 0;
      wr_cnt <= 0;
      ar_held <= 1'b0;
      aw_held <= 1'b0;
      rd_relax <= 1'b0;
      wr_relax <= 1'b0;
      rd_lim_q <= '0;
      wr_lim_q <= '0;
      rd_out_en_q <= 1'b0;
      wr_out_en_q <= 1'b0;
      lat_any_q <= 1'b0;
    end else begin
      rd_cnt <= rd_next;
      wr_cnt <= wr_next;
      ar_held <= m_arvalid_o && !m_arready_i;
      aw_held <= m_awvalid_o && !m_awready_i;
      ar_qos_held <= m_arqos_o;
      aw_qos_held <= m_awqos_o;
      rd_lim_q <= rd_lim;
      wr_lim_q <= wr_lim;
      rd_out_en_q <= rd_out_en;
      wr_out_en_q <= wr_out_en;
      lat_any_q <= rd_lat_en || wr_lat_en;
      // A limit lowered or enabled in this cycle below the count.
      if (rd_out_en && (!rd_out_en_q || rd_lim < rd_lim_q) && rd_cnt > 32'(rd_lim)) begin
        rd_relax <= 1'b1;
        rd_ceil  <= rd_cnt + 2;
      end else if (rd_relax && (!rd_out_en || rd_next <= 32'(rd_lim))) begin
        rd_relax <= 1'b0;
      end
      if (wr_out_en && (!wr_out_en_q || wr_lim < wr_lim_q) && wr_cnt > 32'(wr_lim)) begin
        wr_relax <= 1'b1;
        wr_ceil  <= wr_cnt + 1;
      end else if (wr_relax && (!wr_out_en || wr_next <= 32'(wr_lim))) begin
        wr_relax <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Gate and handshakes
  // ------------------------------------------------------------------------------------------
  a_aw_handshake_same :
  assert property (@(posedge clk_i) disable iff (in_reset)
      (m_awvalid_o && m_awready_i) == (s_awvalid_i && s_awready_o))
  else $error("%m: AW handshakes differ between the port side and the node side");

  a_ar_handshake_same :
  assert property (@(posedge clk_i) disable iff (in_reset)
      (m_arvalid_o && m_arready_i) == (s_arvalid_i && s_arready_o))
  else $error("%m: AR handshakes differ between the port side and the node side");

  a_aw_valid_from_input :
  assert property (@(posedge clk_i) disable iff (in_reset) !m_awvalid_o || s_awvalid_i)
  else $error("%m: AW presented to the node without a request at the input");

  a_ar_valid_from_input :
  assert property (@(posedge clk_i) disable iff (in_reset) !m_arvalid_o || s_arvalid_i)
  else $error("%m: AR presented to the node without a request at the input");

  a_aw_ready_from_node :
  assert property (@(posedge clk_i) disable iff (in_reset) !s_awready_o || m_awready_i)
  else $error("%m: s_awready_o high while the node's ready is low");

  a_ar_ready_from_node :
  assert property (@(posedge clk_i) disable iff (in_reset) !s_arready_o || m_arready_i)
  else $error("%m: s_arready_o high while the node's ready is low");

  a_aw_held_stable :
  assert property (@(posedge clk_i) disable iff (in_reset)
      m_awvalid_o && !m_awready_i |=> m_awvalid_o && $stable(
      m_awqos_o
  ))
  else $error("%m: a presented AW was withdrawn or changed its AxQOS before its handshake");

  a_ar_held_stable :
  assert property (@(posedge clk_i) disable iff (in_reset)
      m_arvalid_o && !m_arready_i |=> m_arvalid_o && $stable(
      m_arqos_o
  ))
  else $error("%m: a presented AR was withdrawn or changed its AxQOS before its handshake");

  // ------------------------------------------------------------------------------------------
  // Outstanding limits
  // ------------------------------------------------------------------------------------------
  a_rd_out_limit :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !(rd_out_en && rd_out_en_q && !rd_relax && rd_lim == rd_lim_q) || rd_cnt <= 32'(rd_lim))
  else $error("%m: read count %0d above the read limit %0d", rd_cnt, rd_lim);

  a_wr_out_limit :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !(wr_out_en && wr_out_en_q && !wr_relax && wr_lim == wr_lim_q) || wr_cnt <= 32'(wr_lim))
  else $error("%m: write count %0d above the write limit %0d", wr_cnt, wr_lim);

  a_rd_out_lowered :
  assert property (@(posedge clk_i) disable iff (in_reset) !rd_relax || rd_cnt <= rd_ceil)
  else $error("%m: read count %0d grew past %0d after its limit was lowered", rd_cnt, rd_ceil);

  a_wr_out_lowered :
  assert property (@(posedge clk_i) disable iff (in_reset) !wr_relax || wr_cnt <= wr_ceil)
  else $error("%m: write count %0d grew past %0d after its limit was lowered", wr_cnt, wr_ceil);

  // ------------------------------------------------------------------------------------------
  // AxQOS
  // ------------------------------------------------------------------------------------------
  logic [3:0] ar_base;
  logic [3:0] aw_base;
  assign ar_base = rd_ovr_en ? rd_ovr : s_arqos_i;
  assign aw_base = wr_ovr_en ? wr_ovr : s_awqos_i;

  a_ar_qos_not_lowered :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !(m_arvalid_o && !ar_held) || m_arqos_o >= ar_base)
  else $error("%m: AR presented with AxQOS %0d below its base %0d", m_arqos_o, ar_base);

  a_aw_qos_not_lowered :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !(m_awvalid_o && !aw_held) || m_awqos_o >= aw_base)
  else $error("%m: AW presented with AxQOS %0d below its base %0d", m_awqos_o, aw_base);

  a_ar_qos_unchanged :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !(m_arvalid_o && !ar_held && !rd_ovr_en && !rd_lat_en && !lat_any_q) ||
      m_arqos_o == s_arqos_i)
  else
    $error("%m: AR AxQOS %0d changed to %0d with no override or elevation", s_arqos_i, m_arqos_o);

  a_aw_qos_unchanged :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !(m_awvalid_o && !aw_held && !wr_ovr_en && !wr_lat_en && !lat_any_q) ||
      m_awqos_o == s_awqos_i)
  else
    $error("%m: AW AxQOS %0d changed to %0d with no override or elevation", s_awqos_i, m_awqos_o);

  // ------------------------------------------------------------------------------------------
  // Events and interrupt
  // ------------------------------------------------------------------------------------------
  a_rd_stall_events :
  assert property (@(posedge clk_i) disable iff (in_reset)
      (evt_rd_stall_bytes_o || evt_rd_stall_txns_o || evt_rd_stall_out_o) ==
      (s_arvalid_i && !m_arvalid_o))
  else
    $error(
        "%m: read stall events %b%b%b while AR waits %b",
        evt_rd_stall_bytes_o,
        evt_rd_stall_txns_o,
        evt_rd_stall_out_o,
        s_arvalid_i && !m_arvalid_o
    );

  a_wr_stall_events :
  assert property (@(posedge clk_i) disable iff (in_reset)
      (evt_wr_stall_bytes_o || evt_wr_stall_txns_o || evt_wr_stall_out_o) ==
      (s_awvalid_i && !m_awvalid_o))
  else
    $error(
        "%m: write stall events %b%b%b while AW waits %b",
        evt_wr_stall_bytes_o,
        evt_wr_stall_txns_o,
        evt_wr_stall_out_o,
        s_awvalid_i && !m_awvalid_o
    );

  a_irq_at_elevation_start :
  assert property (@(posedge clk_i) disable iff (in_reset) !irq_o || (evt_rd_elevated_o && !$past(
      evt_rd_elevated_o
  )) || (evt_wr_elevated_o && !$past(
      evt_wr_elevated_o
  )))
  else $error("%m: irq_o outside the first cycle of an elevation");

  a_elevated_needs_lat_en_rd :
  assert property (@(posedge clk_i) disable iff (in_reset) !evt_rd_elevated_o || rd_lat_en || $past(
      rd_lat_en
  ))
  else $error("%m: read elevated with RD_LAT_EN off");

  a_elevated_needs_lat_en_wr :
  assert property (@(posedge clk_i) disable iff (in_reset) !evt_wr_elevated_o || wr_lat_en || $past(
      wr_lat_en
  ))
  else $error("%m: write elevated with WR_LAT_EN off");
endmodule

`endif
