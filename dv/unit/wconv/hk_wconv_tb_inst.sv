// Hickory-AXI width-converter unit testbench: one converter instance with its upstream and
// downstream hk_axi_if, registered under index IDX in hk_wconv_test_base's tables together with
// its parameters. IS_UP selects hk_axi_upsizer or hk_axi_downsizer. With HK_WCONV_SELFTEST
// defined the converter is replaced by wires at the upstream width (M_DATA_W is then taken as
// S_DATA_W), which runs the testbench against an ideal path to check the testbench itself.
`timescale 1ns / 1ps

module hk_wconv_tb_inst #(
    parameter string  NAME     = "inst",
    parameter integer IDX      = 0,
    parameter integer IS_UP    = 1,
    parameter integer ID_W     = 8,
    parameter integer ADDR_W   = 40,
    parameter integer USER_W   = 8,
    parameter integer S_DATA_W = 64,
    parameter integer M_DATA_W = 256,
    parameter integer MAX_OUT  = 32
) (
    input logic clk,
    input logic rst_n
);
  import hk_wconv_pkg::*;

`ifdef HK_WCONV_SELFTEST
  localparam integer MW = S_DATA_W;
`else
  localparam integer MW = M_DATA_W;
`endif
  localparam integer SW = S_DATA_W;

  hk_axi_if up (
      .aclk(clk),
      .aresetn(rst_n)
  );
  hk_axi_if dn (
      .aclk(clk),
      .aresetn(rst_n)
  );

  initial begin : p_register
    hk_wconv_cfg c;
    c = new(NAME);
    c.is_up = (IS_UP != 0);
    c.id_w = ID_W;
    c.addr_w = ADDR_W;
    c.user_w = USER_W;
    c.s_data_w = SW;
    c.m_data_w = MW;
    c.max_out = MAX_OUT;
`ifdef HK_WCONV_SELFTEST
    c.ideal = 1'b1;
`endif
    hk_wconv_test_base::inst_cfg[IDX] = c;
    hk_wconv_test_base::up_vif[IDX]   = up;
    hk_wconv_test_base::dn_vif[IDX]   = dn;
    hk_wconv_test_base::n_inst++;
  end

`ifdef HK_WCONV_SELFTEST
  assign dn.awvalid = up.awvalid;
  assign up.awready = dn.awready;
  assign dn.awid = up.awid;
  assign dn.awaddr = up.awaddr;
  assign dn.awlen = up.awlen;
  assign dn.awsize = up.awsize;
  assign dn.awburst = up.awburst;
  assign dn.awlock = up.awlock;
  assign dn.awcache = up.awcache;
  assign dn.awprot = up.awprot;
  assign dn.awqos = up.awqos;
  assign dn.awregion = up.awregion;
  assign dn.awuser = up.awuser;
  assign dn.awatop = up.awatop;
  assign dn.wvalid = up.wvalid;
  assign up.wready = dn.wready;
  assign dn.wdata = up.wdata;
  assign dn.wstrb = up.wstrb;
  assign dn.wlast = up.wlast;
  assign up.bvalid = dn.bvalid;
  assign dn.bready = up.bready;
  assign up.bid = dn.bid;
  assign up.bresp = dn.bresp;
  assign dn.arvalid = up.arvalid;
  assign up.arready = dn.arready;
  assign dn.arid = up.arid;
  assign dn.araddr = up.araddr;
  assign dn.arlen = up.arlen;
  assign dn.arsize = up.arsize;
  assign dn.arburst = up.arburst;
  assign dn.arlock = up.arlock;
  assign dn.arcache = up.arcache;
  assign dn.arprot = up.arprot;
  assign dn.arqos = up.arqos;
  assign dn.arregion = up.arregion;
  assign dn.aruser = up.aruser;
  assign up.rvalid = dn.rvalid;
  assign dn.rready = up.rready;
  assign up.rid = dn.rid;
  assign up.rdata = dn.rdata;
  assign up.rresp = dn.rresp;
  assign up.rlast = dn.rlast;
  // Protocol checkers on both sides of the ideal path: the testbench's own traffic and
  // responses must be legal.
  for (genvar side = 0; side < 2; side++) begin : g_chk
    hk_axi_protocol_chk #(
        .ID_W  (ID_W),
        .ADDR_W(ADDR_W),
        .DATA_W(SW),
        .USER_W(USER_W)
    ) u_chk (
        .aclk    (clk),
        .aresetn (rst_n),
        .pin_rstn(rst_n),
        .awvalid (side == 0 ? up.awvalid : dn.awvalid),
        .awready (side == 0 ? up.awready : dn.awready),
        .awid    (side == 0 ? up.awid[ID_W-1:0] : dn.awid[ID_W-1:0]),
        .awaddr  (side == 0 ? up.awaddr[ADDR_W-1:0] : dn.awaddr[ADDR_W-1:0]),
        .awlen   (side == 0 ? up.awlen : dn.awlen),
        .awsize  (side == 0 ? up.awsize : dn.awsize),
        .awburst (side == 0 ? up.awburst : dn.awburst),
        .awlock  (side == 0 ? up.awlock : dn.awlock),
        .awcache (side == 0 ? up.awcache : dn.awcache),
        .awprot  (side == 0 ? up.awprot : dn.awprot),
        .awqos   (side == 0 ? up.awqos : dn.awqos),
        .awregion(side == 0 ? up.awregion : dn.awregion),
        .awuser  (side == 0 ? up.awuser[USER_W-1:0] : dn.awuser[USER_W-1:0]),
        .awatop  (side == 0 ? up.awatop : dn.awatop),
        .wvalid  (side == 0 ? up.wvalid : dn.wvalid),
        .wready  (side == 0 ? up.wready : dn.wready),
        .wdata   (side == 0 ? up.wdata[SW-1:0] : dn.wdata[SW-1:0]),
        .wstrb   (side == 0 ? up.wstrb[SW/8-1:0] : dn.wstrb[SW/8-1:0]),
        .wlast   (side == 0 ? up.wlast : dn.wlast),
        .bvalid  (side == 0 ? up.bvalid : dn.bvalid),
        .bready  (side == 0 ? up.bready : dn.bready),
        .bid     (side == 0 ? up.bid[ID_W-1:0] : dn.bid[ID_W-1:0]),
        .bresp   (side == 0 ? up.bresp : dn.bresp),
        .arvalid (side == 0 ? up.arvalid : dn.arvalid),
        .arready (side == 0 ? up.arready : dn.arready),
        .arid    (side == 0 ? up.arid[ID_W-1:0] : dn.arid[ID_W-1:0]),
        .araddr  (side == 0 ? up.araddr[ADDR_W-1:0] : dn.araddr[ADDR_W-1:0]),
        .arlen   (side == 0 ? up.arlen : dn.arlen),
        .arsize  (side == 0 ? up.arsize : dn.arsize),
        .arburst (side == 0 ? up.arburst : dn.arburst),
        .arlock  (side == 0 ? up.arlock : dn.arlock),
        .arcache (side == 0 ? up.arcache : dn.arcache),
        .arprot  (side == 0 ? up.arprot : dn.arprot),
        .arqos   (side == 0 ? up.arqos : dn.arqos),
        .arregion(side == 0 ? up.arregion : dn.arregion),
        .aruser  (side == 0 ? up.aruser[USER_W-1:0] : dn.aruser[USER_W-1:0]),
        .rvalid  (side == 0 ? up.rvalid : dn.rvalid),
        .rready  (side == 0 ? up.rready : dn.rready),
        .rid     (side == 0 ? up.rid[ID_W-1:0] : dn.rid[ID_W-1:0]),
        .rdata   (side == 0 ? up.rdata[SW-1:0] : dn.rdata[SW-1:0]),
        .rresp   (side == 0 ? up.rresp : dn.rresp),
        .rlast   (side == 0 ? up.rlast : dn.rlast)
    );
  end
`else
  if (IS_UP != 0) begin : g_up
    hk_axi_upsizer #(
        .ID_W    (ID_W),
        .ADDR_W  (ADDR_W),
        .USER_W  (USER_W),
        .S_DATA_W(SW),
        .M_DATA_W(MW),
        .MAX_OUT (MAX_OUT)
    ) u_dut (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .s_awvalid_i (up.awvalid),
        .s_awready_o (up.awready),
        .s_awid_i    (up.awid[ID_W-1:0]),
        .s_awaddr_i  (up.awaddr[ADDR_W-1:0]),
        .s_awlen_i   (up.awlen),
        .s_awsize_i  (up.awsize),
        .s_awburst_i (up.awburst),
        .s_awlock_i  (up.awlock),
        .s_awcache_i (up.awcache),
        .s_awprot_i  (up.awprot),
        .s_awqos_i   (up.awqos),
        .s_awregion_i(up.awregion),
        .s_awuser_i  (up.awuser[USER_W-1:0]),
        .s_awatop_i  (up.awatop),
        .s_wvalid_i  (up.wvalid),
        .s_wready_o  (up.wready),
        .s_wdata_i   (up.wdata[SW-1:0]),
        .s_wstrb_i   (up.wstrb[SW/8-1:0]),
        .s_wlast_i   (up.wlast),
        .s_bvalid_o  (up.bvalid),
        .s_bready_i  (up.bready),
        .s_bid_o     (up.bid[ID_W-1:0]),
        .s_bresp_o   (up.bresp),
        .s_arvalid_i (up.arvalid),
        .s_arready_o (up.arready),
        .s_arid_i    (up.arid[ID_W-1:0]),
        .s_araddr_i  (up.araddr[ADDR_W-1:0]),
        .s_arlen_i   (up.arlen),
        .s_arsize_i  (up.arsize),
        .s_arburst_i (up.arburst),
        .s_arlock_i  (up.arlock),
        .s_arcache_i (up.arcache),
        .s_arprot_i  (up.arprot),
        .s_arqos_i   (up.arqos),
        .s_arregion_i(up.arregion),
        .s_aruser_i  (up.aruser[USER_W-1:0]),
        .s_rvalid_o  (up.rvalid),
        .s_rready_i  (up.rready),
        .s_rid_o     (up.rid[ID_W-1:0]),
        .s_rdata_o   (up.rdata[SW-1:0]),
        .s_rresp_o   (up.rresp),
        .s_rlast_o   (up.rlast),
        .m_awvalid_o (dn.awvalid),
        .m_awready_i (dn.awready),
        .m_awid_o    (dn.awid[ID_W-1:0]),
        .m_awaddr_o  (dn.awaddr[ADDR_W-1:0]),
        .m_awlen_o   (dn.awlen),
        .m_awsize_o  (dn.awsize),
        .m_awburst_o (dn.awburst),
        .m_awlock_o  (dn.awlock),
        .m_awcache_o (dn.awcache),
        .m_awprot_o  (dn.awprot),
        .m_awqos_o   (dn.awqos),
        .m_awregion_o(dn.awregion),
        .m_awuser_o  (dn.awuser[USER_W-1:0]),
        .m_awatop_o  (dn.awatop),
        .m_wvalid_o  (dn.wvalid),
        .m_wready_i  (dn.wready),
        .m_wdata_o   (dn.wdata[MW-1:0]),
        .m_wstrb_o   (dn.wstrb[MW/8-1:0]),
        .m_wlast_o   (dn.wlast),
        .m_bvalid_i  (dn.bvalid),
        .m_bready_o  (dn.bready),
        .m_bid_i     (dn.bid[ID_W-1:0]),
        .m_bresp_i   (dn.bresp),
        .m_arvalid_o (dn.arvalid),
        .m_arready_i (dn.arready),
        .m_arid_o    (dn.arid[ID_W-1:0]),
        .m_araddr_o  (dn.araddr[ADDR_W-1:0]),
        .m_arlen_o   (dn.arlen),
        .m_arsize_o  (dn.arsize),
        .m_arburst_o (dn.arburst),
        .m_arlock_o  (dn.arlock),
        .m_arcache_o (dn.arcache),
        .m_arprot_o  (dn.arprot),
        .m_arqos_o   (dn.arqos),
        .m_arregion_o(dn.arregion),
        .m_aruser_o  (dn.aruser[USER_W-1:0]),
        .m_rvalid_i  (dn.rvalid),
        .m_rready_o  (dn.rready),
        .m_rid_i     (dn.rid[ID_W-1:0]),
        .m_rdata_i   (dn.rdata[MW-1:0]),
        .m_rresp_i   (dn.rresp),
        .m_rlast_i   (dn.rlast)
    );
  end else begin : g_down
    hk_axi_downsizer #(
        .ID_W    (ID_W),
        .ADDR_W  (ADDR_W),
        .USER_W  (USER_W),
        .S_DATA_W(SW),
        .M_DATA_W(MW),
        .MAX_OUT (MAX_OUT)
    ) u_dut (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .s_awvalid_i (up.awvalid),
        .s_awready_o (up.awready),
        .s_awid_i    (up.awid[ID_W-1:0]),
        .s_awaddr_i  (up.awaddr[ADDR_W-1:0]),
        .s_awlen_i   (up.awlen),
        .s_awsize_i  (up.awsize),
        .s_awburst_i (up.awburst),
        .s_awlock_i  (up.awlock),
        .s_awcache_i (up.awcache),
        .s_awprot_i  (up.awprot),
        .s_awqos_i   (up.awqos),
        .s_awregion_i(up.awregion),
        .s_awuser_i  (up.awuser[USER_W-1:0]),
        .s_awatop_i  (up.awatop),
        .s_wvalid_i  (up.wvalid),
        .s_wready_o  (up.wready),
        .s_wdata_i   (up.wdata[SW-1:0]),
        .s_wstrb_i   (up.wstrb[SW/8-1:0]),
        .s_wlast_i   (up.wlast),
        .s_bvalid_o  (up.bvalid),
        .s_bready_i  (up.bready),
        .s_bid_o     (up.bid[ID_W-1:0]),
        .s_bresp_o   (up.bresp),
        .s_arvalid_i (up.arvalid),
        .s_arready_o (up.arready),
        .s_arid_i    (up.arid[ID_W-1:0]),
        .s_araddr_i  (up.araddr[ADDR_W-1:0]),
        .s_arlen_i   (up.arlen),
        .s_arsize_i  (up.arsize),
        .s_arburst_i (up.arburst),
        .s_arlock_i  (up.arlock),
        .s_arcache_i (up.arcache),
        .s_arprot_i  (up.arprot),
        .s_arqos_i   (up.arqos),
        .s_arregion_i(up.arregion),
        .s_aruser_i  (up.aruser[USER_W-1:0]),
        .s_rvalid_o  (up.rvalid),
        .s_rready_i  (up.rready),
        .s_rid_o     (up.rid[ID_W-1:0]),
        .s_rdata_o   (up.rdata[SW-1:0]),
        .s_rresp_o   (up.rresp),
        .s_rlast_o   (up.rlast),
        .m_awvalid_o (dn.awvalid),
        .m_awready_i (dn.awready),
        .m_awid_o    (dn.awid[ID_W-1:0]),
        .m_awaddr_o  (dn.awaddr[ADDR_W-1:0]),
        .m_awlen_o   (dn.awlen),
        .m_awsize_o  (dn.awsize),
        .m_awburst_o (dn.awburst),
        .m_awlock_o  (dn.awlock),
        .m_awcache_o (dn.awcache),
        .m_awprot_o  (dn.awprot),
        .m_awqos_o   (dn.awqos),
        .m_awregion_o(dn.awregion),
        .m_awuser_o  (dn.awuser[USER_W-1:0]),
        .m_awatop_o  (dn.awatop),
        .m_wvalid_o  (dn.wvalid),
        .m_wready_i  (dn.wready),
        .m_wdata_o   (dn.wdata[MW-1:0]),
        .m_wstrb_o   (dn.wstrb[MW/8-1:0]),
        .m_wlast_o   (dn.wlast),
        .m_bvalid_i  (dn.bvalid),
        .m_bready_o  (dn.bready),
        .m_bid_i     (dn.bid[ID_W-1:0]),
        .m_bresp_i   (dn.bresp),
        .m_arvalid_o (dn.arvalid),
        .m_arready_i (dn.arready),
        .m_arid_o    (dn.arid[ID_W-1:0]),
        .m_araddr_o  (dn.araddr[ADDR_W-1:0]),
        .m_arlen_o   (dn.arlen),
        .m_arsize_o  (dn.arsize),
        .m_arburst_o (dn.arburst),
        .m_arlock_o  (dn.arlock),
        .m_arcache_o (dn.arcache),
        .m_arprot_o  (dn.arprot),
        .m_arqos_o   (dn.arqos),
        .m_arregion_o(dn.arregion),
        .m_aruser_o  (dn.aruser[USER_W-1:0]),
        .m_rvalid_i  (dn.rvalid),
        .m_rready_o  (dn.rready),
        .m_rid_i     (dn.rid[ID_W-1:0]),
        .m_rdata_i   (dn.rdata[MW-1:0]),
        .m_rresp_i   (dn.rresp),
        .m_rlast_i   (dn.rlast)
    );
  end
`endif
endmodule
