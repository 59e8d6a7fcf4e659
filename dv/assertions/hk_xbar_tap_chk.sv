// Hickory-AXI checker: the performance monitor and the trace only observe (performance monitor
// page, introduction; trace page, "Function"): at every observation point of the two units,
// each valid and each ready reaches its consumer exactly as its producer drives it, so no
// signal of the units (or anything added for them) gates a handshake of the fabric. Bound to
// hk_xbar; the producer's output port and the consumer's input port of every stream are
// compared in every cycle:
//   - manager m's fabric-side AXI (mgc): AW, W, AR valids from the port conversion to the
//     manager node (AW and AR through the QoS regulator, checked on both of its sides), their
//     readies back; B and R valids from the node, their readies back;
//   - manager node m towards the request crossbar: AW, W, AR valids and readies;
//   - subordinate s's fabric-side streams: AW, W, AR from the request crossbar to the
//     subordinate node and their readies, B and R from the node to the response crossbar and
//     their readies.
// The instances are addressed by their names in hk_xbar (g_mgr[m].u_mgr_conv,
// g_mgr[m].u_mgr_node, u_xbar_req, u_xbar_resp, g_sub[s].u_sub_node).

`ifndef HK_XBAR_TAP_CHK_SV
`define HK_XBAR_TAP_CHK_SV

module hk_xbar_tap_chk #(
    parameter integer NM = 2,
    parameter integer NS = 3
) (
    input logic clk_i,
    input logic rst_ni
);

  for (genvar m = 0; m < NM; m++) begin : g_mgr_chk
    // Manager m's fabric-side AXI: conversion output == node input, node output == conversion
    // input.
    logic [9:0] prod;
    logic [9:0] cons;
    // AW and AR pass the QoS regulator (which gates them by design): each side of it is
    // compared, conversion output == regulator input and regulator output == node input.
    logic [3:0] qprod;
    logic [3:0] qcons;
    assign prod = {
      g_mgr[m].u_mgr_conv.m_awvalid_o,
      g_mgr[m].u_mgr_node.axi_awready_o,
      g_mgr[m].u_mgr_conv.m_wvalid_o,
      g_mgr[m].u_mgr_node.axi_wready_o,
      g_mgr[m].u_mgr_node.axi_bvalid_o,
      g_mgr[m].u_mgr_conv.m_bready_o,
      g_mgr[m].u_mgr_conv.m_arvalid_o,
      g_mgr[m].u_mgr_node.axi_arready_o,
      g_mgr[m].u_mgr_node.axi_rvalid_o,
      g_mgr[m].u_mgr_conv.m_rready_o
    };
    assign cons = {
      g_mgr[m].u_qos.s_awvalid_i,
      g_mgr[m].u_qos.m_awready_i,
      g_mgr[m].u_mgr_node.axi_wvalid_i,
      g_mgr[m].u_mgr_conv.m_wready_i,
      g_mgr[m].u_mgr_conv.m_bvalid_i,
      g_mgr[m].u_mgr_node.axi_bready_i,
      g_mgr[m].u_qos.s_arvalid_i,
      g_mgr[m].u_qos.m_arready_i,
      g_mgr[m].u_mgr_conv.m_rvalid_i,
      g_mgr[m].u_mgr_node.axi_rready_i
    };
    assign qprod = {
      g_mgr[m].u_qos.m_awvalid_o,
      g_mgr[m].u_qos.s_awready_o,
      g_mgr[m].u_qos.m_arvalid_o,
      g_mgr[m].u_qos.s_arready_o
    };
    assign qcons = {
      g_mgr[m].u_mgr_node.axi_awvalid_i,
      g_mgr[m].u_mgr_conv.m_awready_i,
      g_mgr[m].u_mgr_node.axi_arvalid_i,
      g_mgr[m].u_mgr_conv.m_arready_i
    };
    a_qos_sides_unchanged :
    assert property (@(posedge clk_i) disable iff (!rst_ni) qprod == qcons)
    else $error("%m: manager %0d regulator outputs %b, received %b", m, qprod, qcons);
    a_mgc_unchanged :
    assert property (@(posedge clk_i) disable iff (!rst_ni) prod == cons)
    else
      $error(
          {
            "%m: manager %0d fabric-side AXI: produced {AWV AWR WV WR BV BR ARV ARR RV RR} %b, ",
            "received %b"
          },
          m,
          prod,
          cons
      );

    // Manager node m towards the request crossbar.
    logic [5:0] xprod;
    logic [5:0] xcons;
    assign xprod = {
      g_mgr[m].u_mgr_node.aw_valid_o,
      u_xbar_req.mgr_aw_ready_o[m],
      g_mgr[m].u_mgr_node.w_valid_o,
      u_xbar_req.mgr_w_ready_o[m],
      g_mgr[m].u_mgr_node.ar_valid_o,
      u_xbar_req.mgr_ar_ready_o[m]
    };
    assign xcons = {
      u_xbar_req.mgr_aw_valid_i[m],
      g_mgr[m].u_mgr_node.aw_ready_i,
      u_xbar_req.mgr_w_valid_i[m],
      g_mgr[m].u_mgr_node.w_ready_i,
      u_xbar_req.mgr_ar_valid_i[m],
      g_mgr[m].u_mgr_node.ar_ready_i
    };
    a_req_unchanged :
    assert property (@(posedge clk_i) disable iff (!rst_ni) xprod == xcons)
    else
      $error(
          {
            "%m: manager %0d to the request crossbar: produced {AWV AWR WV WR ARV ARR} %b, ",
            "received %b"
          },
          m,
          xprod,
          xcons
      );
  end

  for (genvar s = 0; s < NS; s++) begin : g_sub_chk
    logic [9:0] prod;
    logic [9:0] cons;
    assign prod = {
      u_xbar_req.sub_aw_valid_o[s],
      g_sub[s].u_sub_node.aw_ready_o,
      u_xbar_req.sub_w_valid_o[s],
      g_sub[s].u_sub_node.w_ready_o,
      u_xbar_req.sub_ar_valid_o[s],
      g_sub[s].u_sub_node.ar_ready_o,
      g_sub[s].u_sub_node.b_valid_o,
      u_xbar_resp.sub_b_ready_o[s],
      g_sub[s].u_sub_node.r_valid_o,
      u_xbar_resp.sub_r_ready_o[s]
    };
    assign cons = {
      g_sub[s].u_sub_node.aw_valid_i,
      u_xbar_req.sub_aw_ready_i[s],
      g_sub[s].u_sub_node.w_valid_i,
      u_xbar_req.sub_w_ready_i[s],
      g_sub[s].u_sub_node.ar_valid_i,
      u_xbar_req.sub_ar_ready_i[s],
      u_xbar_resp.sub_b_valid_i[s],
      g_sub[s].u_sub_node.b_ready_i,
      u_xbar_resp.sub_r_valid_i[s],
      g_sub[s].u_sub_node.r_ready_i
    };
    a_sub_unchanged :
    assert property (@(posedge clk_i) disable iff (!rst_ni) prod == cons)
    else
      $error(
          {
            "%m: subordinate %0d fabric-side streams: produced ",
            "{AWV AWR WV WR ARV ARR BV BR RV RR} %b, received %b"
          },
          s,
          prod,
          cons
      );
  end
endmodule

`endif
