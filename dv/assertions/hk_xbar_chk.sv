// Hickory-AXI checker: the top level hk_xbar, bound to it; ports only.
//
// Takes the configuration from the same include as the top level (hk_cfg.vh, selected by
// HK_CFG_BRINGUP_MIN or HK_CFG_SMARTNIC_MAIN) and checks:
//   - every manager port and every subordinate port with hk_axi_protocol_chk, sliced from the
//     flattened top-level vectors (port k of a field of width W at [k*W +: W]; data and strobe
//     vectors as the concatenation of the ports' own widths, port 0 least significant), on the
//     port's clock and reset (the fabric's for a synchronous port);
//   - the APB4 port with hk_apb_protocol_chk;
//   - at each subordinate port (architecture specification, "IDs", "Address map", "Error
//     behaviour"): the manager-index field of every AW and AR ID names an existing manager,
//     the address matches a rule of the address map, that rule maps to this subordinate, and
//     AxREGION is the rule's region (an address that maps nowhere never reaches a subordinate);
//   - the register block as the register map describes it: zero wait states, PSLVERR exactly
//     for an offset outside the map (and possibly on a write to a lockable arbiter register,
//     while a swap is pending), the read-only identification and configuration values,
//     zero from write-only and unmapped offsets and from IRQ_STATUS's unused bits, IRQ_ENABLE
//     reading back what was written (byte strobes honoured, reset 0 by aresetn, the register
//     block's reset; presetn resets only the APB side of the clock converter: integration
//     guide, "Resets"), and irq only while an interrupt is enabled;
//   - a transfer during which the fabric reset is asserted (or that starts in the 3 pclk cycles
//     after its assertion) may instead end with PSLVERR and PRDATA 0 (clock-conversion page,
//     "Argument, fabric reset alone"); if it ends normally, its access ran before the reset:
//     a read of IRQ_ENABLE returns the value before the reset, and a write leaves the models at
//     their reset value.

`ifndef HK_XBAR_CHK_SV
`define HK_XBAR_CHK_SV

module hk_xbar_chk (
    aclk,
    aresetn,
    mgr_aclk,
    mgr_aresetn,
    sub_aclk,
    sub_aresetn,
    pclk,
    presetn,
    mgr_awvalid,
    mgr_awready,
    mgr_awid,
    mgr_awaddr,
    mgr_awlen,
    mgr_awsize,
    mgr_awburst,
    mgr_awlock,
    mgr_awcache,
    mgr_awprot,
    mgr_awqos,
    mgr_awuser,
    mgr_awatop,
    mgr_wvalid,
    mgr_wready,
    mgr_wdata,
    mgr_wstrb,
    mgr_wlast,
    mgr_bvalid,
    mgr_bready,
    mgr_bid,
    mgr_bresp,
    mgr_arvalid,
    mgr_arready,
    mgr_arid,
    mgr_araddr,
    mgr_arlen,
    mgr_arsize,
    mgr_arburst,
    mgr_arlock,
    mgr_arcache,
    mgr_arprot,
    mgr_arqos,
    mgr_aruser,
    mgr_rvalid,
    mgr_rready,
    mgr_rid,
    mgr_rdata,
    mgr_rresp,
    mgr_rlast,
    sub_awvalid,
    sub_awready,
    sub_awid,
    sub_awaddr,
    sub_awlen,
    sub_awsize,
    sub_awburst,
    sub_awlock,
    sub_awcache,
    sub_awprot,
    sub_awqos,
    sub_awregion,
    sub_awuser,
    sub_awatop,
    sub_wvalid,
    sub_wready,
    sub_wdata,
    sub_wstrb,
    sub_wlast,
    sub_bvalid,
    sub_bready,
    sub_bid,
    sub_bresp,
    sub_arvalid,
    sub_arready,
    sub_arid,
    sub_araddr,
    sub_arlen,
    sub_arsize,
    sub_arburst,
    sub_arlock,
    sub_arcache,
    sub_arprot,
    sub_arqos,
    sub_arregion,
    sub_aruser,
    sub_rvalid,
    sub_rready,
    sub_rid,
    sub_rdata,
    sub_rresp,
    sub_rlast,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    irq
);

  `include "hk_cfg.vh"
  `include "hk_axi_defs.vh"

  localparam integer NM = HK_NUM_MGR;
  // Fabric managers (architecture specification, "Fabric managers"): the manager ports, then the
  // debug manager; the fabric ID is {manager index, write-table bit, rid}.
  localparam integer NFM = HK_NUM_MGR + 1;
  localparam integer FID_MGR_LSB = HK_RID_W + 1;
  localparam integer NS = HK_NUM_SUB;
  localparam integer MIW = HK_MGR_ID_W;
  localparam integer FIW = HK_FID_W;
  localparam integer AW = HK_ADDR_W;
  localparam integer UW = HK_USER_W;
  localparam integer PORT_W_BITS = 16;  // bits per port in HK_*_PORT_DATA_W

  // Least significant bit of port k's data in the concatenated data vectors.
  function automatic integer f_mgr_data_lsb(input integer k);
    integer lsb;
    lsb = 0;
    for (int j = 0; j < k; j++) lsb = lsb + int'(HK_MGR_PORT_DATA_W[PORT_W_BITS*j+:PORT_W_BITS]);
    return lsb;
  endfunction
  function automatic integer f_sub_data_lsb(input integer k);
    integer lsb;
    lsb = 0;
    for (int j = 0; j < k; j++) lsb = lsb + int'(HK_SUB_PORT_DATA_W[PORT_W_BITS*j+:PORT_W_BITS]);
    return lsb;
  endfunction

  localparam integer MGR_DATA_TOT = f_mgr_data_lsb(NM);
  localparam integer SUB_DATA_TOT = f_sub_data_lsb(NS);

  // Clocks and resets. A port's own clock and reset are used only for an asynchronous port.
  input logic aclk;
  input logic aresetn;
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [NM-1:0] mgr_aclk;
  input logic [NM-1:0] mgr_aresetn;
  input logic [NS-1:0] sub_aclk;
  input logic [NS-1:0] sub_aresetn;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic pclk;
  input logic presetn;
  // Manager ports
  input logic [NM-1:0] mgr_awvalid;
  input logic [NM-1:0] mgr_awready;
  input logic [NM*MIW-1:0] mgr_awid;
  input logic [NM*AW-1:0] mgr_awaddr;
  input logic [NM*8-1:0] mgr_awlen;
  input logic [NM*3-1:0] mgr_awsize;
  input logic [NM*2-1:0] mgr_awburst;
  input logic [NM-1:0] mgr_awlock;
  input logic [NM*4-1:0] mgr_awcache;
  input logic [NM*3-1:0] mgr_awprot;
  input logic [NM*4-1:0] mgr_awqos;
  input logic [NM*UW-1:0] mgr_awuser;
  input logic [NM*6-1:0] mgr_awatop;
  input logic [NM-1:0] mgr_wvalid;
  input logic [NM-1:0] mgr_wready;
  input logic [MGR_DATA_TOT-1:0] mgr_wdata;
  input logic [MGR_DATA_TOT/8-1:0] mgr_wstrb;
  input logic [NM-1:0] mgr_wlast;
  input logic [NM-1:0] mgr_bvalid;
  input logic [NM-1:0] mgr_bready;
  input logic [NM*MIW-1:0] mgr_bid;
  input logic [NM*2-1:0] mgr_bresp;
  input logic [NM-1:0] mgr_arvalid;
  input logic [NM-1:0] mgr_arready;
  input logic [NM*MIW-1:0] mgr_arid;
  input logic [NM*AW-1:0] mgr_araddr;
  input logic [NM*8-1:0] mgr_arlen;
  input logic [NM*3-1:0] mgr_arsize;
  input logic [NM*2-1:0] mgr_arburst;
  input logic [NM-1:0] mgr_arlock;
  input logic [NM*4-1:0] mgr_arcache;
  input logic [NM*3-1:0] mgr_arprot;
  input logic [NM*4-1:0] mgr_arqos;
  input logic [NM*UW-1:0] mgr_aruser;
  input logic [NM-1:0] mgr_rvalid;
  input logic [NM-1:0] mgr_rready;
  input logic [NM*MIW-1:0] mgr_rid;
  input logic [MGR_DATA_TOT-1:0] mgr_rdata;
  input logic [NM*2-1:0] mgr_rresp;
  input logic [NM-1:0] mgr_rlast;
  // Subordinate ports
  input logic [NS-1:0] sub_awvalid;
  input logic [NS-1:0] sub_awready;
  input logic [NS*FIW-1:0] sub_awid;
  input logic [NS*AW-1:0] sub_awaddr;
  input logic [NS*8-1:0] sub_awlen;
  input logic [NS*3-1:0] sub_awsize;
  input logic [NS*2-1:0] sub_awburst;
  input logic [NS-1:0] sub_awlock;
  input logic [NS*4-1:0] sub_awcache;
  input logic [NS*3-1:0] sub_awprot;
  input logic [NS*4-1:0] sub_awqos;
  input logic [NS*4-1:0] sub_awregion;
  input logic [NS*UW-1:0] sub_awuser;
  input logic [NS*6-1:0] sub_awatop;
  input logic [NS-1:0] sub_wvalid;
  input logic [NS-1:0] sub_wready;
  input logic [SUB_DATA_TOT-1:0] sub_wdata;
  input logic [SUB_DATA_TOT/8-1:0] sub_wstrb;
  input logic [NS-1:0] sub_wlast;
  input logic [NS-1:0] sub_bvalid;
  input logic [NS-1:0] sub_bready;
  input logic [NS*FIW-1:0] sub_bid;
  input logic [NS*2-1:0] sub_bresp;
  input logic [NS-1:0] sub_arvalid;
  input logic [NS-1:0] sub_arready;
  input logic [NS*FIW-1:0] sub_arid;
  input logic [NS*AW-1:0] sub_araddr;
  input logic [NS*8-1:0] sub_arlen;
  input logic [NS*3-1:0] sub_arsize;
  input logic [NS*2-1:0] sub_arburst;
  input logic [NS-1:0] sub_arlock;
  input logic [NS*4-1:0] sub_arcache;
  input logic [NS*3-1:0] sub_arprot;
  input logic [NS*4-1:0] sub_arqos;
  input logic [NS*4-1:0] sub_arregion;
  input logic [NS*UW-1:0] sub_aruser;
  input logic [NS-1:0] sub_rvalid;
  input logic [NS-1:0] sub_rready;
  input logic [NS*FIW-1:0] sub_rid;
  input logic [SUB_DATA_TOT-1:0] sub_rdata;
  input logic [NS*2-1:0] sub_rresp;
  input logic [NS-1:0] sub_rlast;
  // APB4 register interface and interrupt
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [HK_APB_ADDR_W-1:0] paddr;
  input logic [HK_APB_DATA_W-1:0] pwdata;
  input logic [HK_APB_DATA_W/8-1:0] pstrb;
  input logic [2:0] pprot;
  input logic pready;
  input logic [HK_APB_DATA_W-1:0] prdata;
  input logic pslverr;
  input logic irq;

  // ------------------------------------------------------------------------------------------
  // Address map (architecture specification, "Address map"): rule k matches when
  // (addr & RULE_MASK[k]) == RULE_BASE[k]; the lowest matching rule wins.
  // ------------------------------------------------------------------------------------------
  function automatic int f_rule_of(input logic [AW-1:0] addr);
    for (int k = 0; k < HK_NUM_RULES; k++) begin
      if ((addr & HK_RULE_MASK[k*AW+:AW]) == HK_RULE_BASE[k*AW+:AW]) return k;
    end
    return -1;
  endfunction
  function automatic int f_rule_sub(input int k);
    return (k < 0) ? -1 : int'(HK_RULE_SUB[k*4+:4]);
  endfunction
  function automatic logic [3:0] f_rule_region(input int k);
    return (k < 0) ? 4'd0 : HK_RULE_REGION[k*4+:4];
  endfunction

  // ------------------------------------------------------------------------------------------
  // Manager ports
  // ------------------------------------------------------------------------------------------
  for (genvar m = 0; m < NM; m++) begin : g_mgr
    localparam integer DW = int'(HK_MGR_PORT_DATA_W[PORT_W_BITS*m+:PORT_W_BITS]);
    localparam integer DLSB = f_mgr_data_lsb(m);

    logic port_clk;
    logic port_rst_n;
    if (HK_MGR_PORT_ASYNC[m]) begin : g_async
      assign port_clk   = mgr_aclk[m];
      assign port_rst_n = mgr_aresetn[m];
    end else begin : g_sync
      assign port_clk   = aclk;
      assign port_rst_n = aresetn;
    end

    hk_axi_protocol_chk #(
        .ID_W      (MIW),
        .ADDR_W    (AW),
        .DATA_W    (DW),
        .USER_W    (UW),
        .HAS_ATOP  (1),
        .HAS_REGION(0),
        .WAIVE_MGR (m)
    ) u_protocol (
        .aclk    (port_clk),
        .aresetn (port_rst_n),
        .pin_rstn(port_rst_n),
        .awvalid (mgr_awvalid[m]),
        .awready (mgr_awready[m]),
        .awid    (mgr_awid[m*MIW+:MIW]),
        .awaddr  (mgr_awaddr[m*AW+:AW]),
        .awlen   (mgr_awlen[m*8+:8]),
        .awsize  (mgr_awsize[m*3+:3]),
        .awburst (mgr_awburst[m*2+:2]),
        .awlock  (mgr_awlock[m]),
        .awcache (mgr_awcache[m*4+:4]),
        .awprot  (mgr_awprot[m*3+:3]),
        .awqos   (mgr_awqos[m*4+:4]),
        .awregion(4'd0),
        .awuser  (mgr_awuser[m*UW+:UW]),
        .awatop  (mgr_awatop[m*6+:6]),
        .wvalid  (mgr_wvalid[m]),
        .wready  (mgr_wready[m]),
        .wdata   (mgr_wdata[DLSB+:DW]),
        .wstrb   (mgr_wstrb[DLSB/8+:DW/8]),
        .wlast   (mgr_wlast[m]),
        .bvalid  (mgr_bvalid[m]),
        .bready  (mgr_bready[m]),
        .bid     (mgr_bid[m*MIW+:MIW]),
        .bresp   (mgr_bresp[m*2+:2]),
        .arvalid (mgr_arvalid[m]),
        .arready (mgr_arready[m]),
        .arid    (mgr_arid[m*MIW+:MIW]),
        .araddr  (mgr_araddr[m*AW+:AW]),
        .arlen   (mgr_arlen[m*8+:8]),
        .arsize  (mgr_arsize[m*3+:3]),
        .arburst (mgr_arburst[m*2+:2]),
        .arlock  (mgr_arlock[m]),
        .arcache (mgr_arcache[m*4+:4]),
        .arprot  (mgr_arprot[m*3+:3]),
        .arqos   (mgr_arqos[m*4+:4]),
        .arregion(4'd0),
        .aruser  (mgr_aruser[m*UW+:UW]),
        .rvalid  (mgr_rvalid[m]),
        .rready  (mgr_rready[m]),
        .rid     (mgr_rid[m*MIW+:MIW]),
        .rdata   (mgr_rdata[DLSB+:DW]),
        .rresp   (mgr_rresp[m*2+:2]),
        .rlast   (mgr_rlast[m])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Subordinate ports
  // ------------------------------------------------------------------------------------------
  for (genvar s = 0; s < NS; s++) begin : g_sub
    localparam integer DW = int'(HK_SUB_PORT_DATA_W[PORT_W_BITS*s+:PORT_W_BITS]);
    localparam integer DLSB = f_sub_data_lsb(s);

    logic port_clk;
    logic port_rst_n;
    if (HK_SUB_PORT_ASYNC[s]) begin : g_async
      assign port_clk   = sub_aclk[s];
      assign port_rst_n = sub_aresetn[s];
    end else begin : g_sync
      assign port_clk   = aclk;
      assign port_rst_n = aresetn;
    end

    hk_axi_protocol_chk #(
        .ID_W      (FIW),
        .ADDR_W    (AW),
        .DATA_W    (DW),
        .USER_W    (UW),
        .HAS_ATOP  (1),
        .HAS_REGION(1)
    ) u_protocol (
        .aclk    (port_clk),
        .aresetn (port_rst_n),
        .pin_rstn(port_rst_n),
        .awvalid (sub_awvalid[s]),
        .awready (sub_awready[s]),
        .awid    (sub_awid[s*FIW+:FIW]),
        .awaddr  (sub_awaddr[s*AW+:AW]),
        .awlen   (sub_awlen[s*8+:8]),
        .awsize  (sub_awsize[s*3+:3]),
        .awburst (sub_awburst[s*2+:2]),
        .awlock  (sub_awlock[s]),
        .awcache (sub_awcache[s*4+:4]),
        .awprot  (sub_awprot[s*3+:3]),
        .awqos   (sub_awqos[s*4+:4]),
        .awregion(sub_awregion[s*4+:4]),
        .awuser  (sub_awuser[s*UW+:UW]),
        .awatop  (sub_awatop[s*6+:6]),
        .wvalid  (sub_wvalid[s]),
        .wready  (sub_wready[s]),
        .wdata   (sub_wdata[DLSB+:DW]),
        .wstrb   (sub_wstrb[DLSB/8+:DW/8]),
        .wlast   (sub_wlast[s]),
        .bvalid  (sub_bvalid[s]),
        .bready  (sub_bready[s]),
        .bid     (sub_bid[s*FIW+:FIW]),
        .bresp   (sub_bresp[s*2+:2]),
        .arvalid (sub_arvalid[s]),
        .arready (sub_arready[s]),
        .arid    (sub_arid[s*FIW+:FIW]),
        .araddr  (sub_araddr[s*AW+:AW]),
        .arlen   (sub_arlen[s*8+:8]),
        .arsize  (sub_arsize[s*3+:3]),
        .arburst (sub_arburst[s*2+:2]),
        .arlock  (sub_arlock[s]),
        .arcache (sub_arcache[s*4+:4]),
        .arprot  (sub_arprot[s*3+:3]),
        .arqos   (sub_arqos[s*4+:4]),
        .arregion(sub_arregion[s*4+:4]),
        .aruser  (sub_aruser[s*UW+:UW]),
        .rvalid  (sub_rvalid[s]),
        .rready  (sub_rready[s]),
        .rid     (sub_rid[s*FIW+:FIW]),
        .rdata   (sub_rdata[DLSB+:DW]),
        .rresp   (sub_rresp[s*2+:2]),
        .rlast   (sub_rlast[s])
    );

    // The rules apply from the second rising edge that samples the reset asserted: until the
    // first such edge, flops (the unit's and this checker's) hold their power-up values.
    logic reset_seen;
`ifdef FORMAL
    assign reset_seen = 1'b1;  // a formal harness starts in reset
`else
    initial begin : p_reset_seen
      reset_seen = 1'b0;
      @(posedge port_clk iff !port_rst_n);
      @(posedge port_clk);
      reset_seen = 1'b1;
    end
`endif
    logic port_in_reset;  // the reset is asserted, or has not been yet
    assign port_in_reset = !port_rst_n || !reset_seen;

    // Routing: the fabric ID names a manager, the address maps here with the rule's region.
    logic [AW-1:0] aw_addr;
    logic [AW-1:0] ar_addr;
    int            aw_rule;
    int            ar_rule;
    assign aw_addr = sub_awaddr[s*AW+:AW];
    assign ar_addr = sub_araddr[s*AW+:AW];
    assign aw_rule = f_rule_of(aw_addr);
    assign ar_rule = f_rule_of(ar_addr);
    logic aw_mapped;
    logic ar_mapped;
    assign aw_mapped = aw_rule >= 0;
    assign ar_mapped = ar_rule >= 0;

    a_aw_id_names_manager :
    assert property (@(posedge port_clk) disable iff (port_in_reset)
        !sub_awvalid[s] || 32'(sub_awid[s*FIW+FID_MGR_LSB+:HK_MGR_IDX_W]) < NFM)
    else
      $error("%m: AWID 0x%0h at subordinate %0d names no fabric manager", sub_awid[s*FIW+:FIW], s);
    a_ar_id_names_manager :
    assert property (@(posedge port_clk) disable iff (port_in_reset)
        !sub_arvalid[s] || 32'(sub_arid[s*FIW+FID_MGR_LSB+:HK_MGR_IDX_W]) < NFM)
    else
      $error("%m: ARID 0x%0h at subordinate %0d names no fabric manager", sub_arid[s*FIW+:FIW], s);

    a_aw_address_mapped :
    assert property (@(posedge port_clk) disable iff (port_in_reset) !sub_awvalid[s] || aw_mapped)
    else $error("%m: AWADDR 0x%0h at subordinate %0d matches no rule", aw_addr, s);
    a_ar_address_mapped :
    assert property (@(posedge port_clk) disable iff (port_in_reset) !sub_arvalid[s] || ar_mapped)
    else $error("%m: ARADDR 0x%0h at subordinate %0d matches no rule", ar_addr, s);

    a_aw_maps_to_this_sub :
    assert property (@(posedge port_clk) disable iff (port_in_reset)
        !(sub_awvalid[s] && aw_rule >= 0) || f_rule_sub(
        aw_rule
    ) == s)
    else
      $error(
          "%m: AWADDR 0x%0h at subordinate %0d maps to subordinate %0d",
          aw_addr,
          s,
          f_rule_sub(
              aw_rule
          )
      );
    a_ar_maps_to_this_sub :
    assert property (@(posedge port_clk) disable iff (port_in_reset)
        !(sub_arvalid[s] && ar_rule >= 0) || f_rule_sub(
        ar_rule
    ) == s)
    else
      $error(
          "%m: ARADDR 0x%0h at subordinate %0d maps to subordinate %0d",
          ar_addr,
          s,
          f_rule_sub(
              ar_rule
          )
      );

    a_aw_region_by_map :
    assert property (@(posedge port_clk) disable iff (port_in_reset)
        !sub_awvalid[s] || sub_awregion[s*4+:4] == f_rule_region(
        aw_rule
    ))
    else
      $error(
          "%m: AWREGION %0d at subordinate %0d, the map gives %0d",
          sub_awregion[s*4+:4],
          s,
          f_rule_region(
              aw_rule
          )
      );
    a_ar_region_by_map :
    assert property (@(posedge port_clk) disable iff (port_in_reset)
        !sub_arvalid[s] || sub_arregion[s*4+:4] == f_rule_region(
        ar_rule
    ))
    else
      $error(
          "%m: ARREGION %0d at subordinate %0d, the map gives %0d",
          sub_arregion[s*4+:4],
          s,
          f_rule_region(
              ar_rule
          )
      );
  end

  // ------------------------------------------------------------------------------------------
  // APB4 port and the register map (register map document, "Register map").
  // ------------------------------------------------------------------------------------------
  hk_apb_protocol_chk #(
      .ADDR_W(HK_APB_ADDR_W),
      .DATA_W(HK_APB_DATA_W)
  ) u_apb_protocol (
      .pclk   (pclk),
      .presetn(presetn),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  // The rules apply from the second rising edge that samples the reset asserted: until the
  // first such edge, flops (the unit's and this checker's) hold their power-up values.
  logic apb_reset_seen;
`ifdef FORMAL
  assign apb_reset_seen = 1'b1;  // a formal harness starts in reset
`else
  initial begin : p_apb_reset_seen
    apb_reset_seen = 1'b0;
    @(posedge pclk iff !presetn);
    @(posedge pclk);
    apb_reset_seen = 1'b1;
  end
`endif
  logic apb_in_reset;  // the reset is asserted, or has not been yet
  assign apb_in_reset = !presetn || !apb_reset_seen;

  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_VERSION = 16'h004;
  localparam logic [15:0] REG_CFG0 = 16'h008;
  localparam logic [15:0] REG_CFG1 = 16'h00C;
  localparam logic [15:0] REG_CFG2 = 16'h010;
  localparam logic [15:0] REG_CFG3 = 16'h014;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h020;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h024;
  localparam logic [15:0] REG_IRQ_PENDING = 16'h028;

  localparam logic [31:0] ID_VALUE = 32'h484B_4158;  // ASCII "HKAX"
  localparam logic [31:0] VERSION_VALUE = {8'd0, 8'd1, 16'd0};  // major 0, minor 1, patch 0
  localparam logic [31:0] CFG0_VALUE = {16'(HK_DATA_W), 8'(HK_NUM_SUB), 8'(HK_NUM_MGR)};
  localparam logic [31:0] CFG1_VALUE = {
    8'(HK_FID_W), 8'(1 << HK_RID_W), 8'(HK_MGR_ID_W), 8'(HK_ADDR_W)
  };
  localparam logic [31:0] CFG2_VALUE = {
    8'(HK_USER_W), 8'(HK_W_ORDER_DEPTH), 8'(HK_MAX_OUT_WR), 8'(HK_MAX_OUT_RD)
  };
  // CFG3: {DBG_IDX = NUM_MGR, NUM_FMGR} (registers chapter, "Register map").
  localparam logic [31:0] CFG3_VALUE = {16'd0, 8'(NM), 8'(NFM)};
  // Arbiter register blocks (registers chapter, "Arbiter registers"): one per subordinate at
  // 0x400 + 0x80 x s.
  localparam int ARB_BASE = 'h400;
  localparam int ARB_BLK = 'h80;

  // Word offset; paddr[1:0] is ignored.
  logic [15:0] reg_offset;
  assign reg_offset = {paddr[15:2], 2'b00};
  // hk_regs' own range (0x0000-0x07FF): the checks below; the units' register blocks beyond it
  // are checked by their own tests.
  logic reg_own;
  assign reg_own = (paddr[15:11] == 5'd0);

  // An arbiter block offset: mapped; lockable (a write may get PSLVERR while a swap is pending:
  // ARB_FRAME_LEN, ARB_SLOT_LEN, ARB_COMMIT, ARB_SLOT_k).
  logic arb_mapped;
  logic arb_lockable;
  always_comb begin
    int rel;
    arb_mapped = 1'b0;
    arb_lockable = 1'b0;
    rel = (32'(reg_offset) - ARB_BASE) % ARB_BLK;
    if (32'(reg_offset) >= ARB_BASE && 32'(reg_offset) < ARB_BASE + ARB_BLK * HK_NUM_SUB) begin
      if (rel <= 'h14) arb_mapped = 1'b1;
      // ARB_SEND_LIMIT_k, k < ceil(NUM_FMGR / 2): two fabric managers per word.
      if (rel >= 'h20 && rel < 'h20 + 4 * ((NFM + 1) / 2)) arb_mapped = 1'b1;
      if (rel >= 'h40 && rel < 'h40 + 4 * (HK_ARB_SLOTS / 8)) arb_mapped = 1'b1;
      arb_lockable = arb_mapped && ((rel >= 'h04 && rel <= 'h0C) || rel >= 'h40);
    end
  end

  logic reg_mapped;
  always_comb begin
    case (reg_offset)
      REG_ID, REG_VERSION, REG_CFG0, REG_CFG1, REG_CFG2, REG_CFG3, REG_IRQ_STATUS,
      REG_IRQ_ENABLE, REG_IRQ_PENDING:
      reg_mapped = 1'b1;
      default: reg_mapped = arb_mapped;
    endcase
  end

  logic apb_done;
  logic apb_read_done;
  assign apb_done      = psel && penable && pready;
  assign apb_read_done = apb_done && !pwrite;

  // Fabric resets as the APB side sees them: pclk edges are counted from time 0 (a 2-state
  // count, whatever the resets); at each assertion of aresetn the count (the edges before it)
  // and IRQ_ENABLE's value before it are kept. A transfer's start is the edge of its first
  // access phase. The transfer that ends now is in the fabric reset's window when the last
  // assertion came after its start or at most 3 edges before it.
  longint unsigned pclk_edges;
  longint unsigned fab_rst_edges;
  logic fab_rst_seen;
  logic [15:0] irq_enable_q;  // the IRQ_ENABLE model, below
  logic [15:0] irq_enable_at_rst;
  logic apb_access_q;
  longint unsigned xfer_start_edges;
  always @(posedge pclk) begin : p_pclk_edges
    pclk_edges <= pclk_edges + 1;
    if (apb_in_reset) begin
      apb_access_q <= 1'b0;
    end else begin
      apb_access_q <= psel && penable && !pready;
      if (psel && penable && !apb_access_q) xfer_start_edges <= pclk_edges;
    end
  end
  always @(negedge aresetn) begin : p_fab_rst
    fab_rst_edges = pclk_edges;
    fab_rst_seen = 1'b1;
    irq_enable_at_rst = irq_enable_q;
  end
  initial fab_rst_seen = 1'b0;
  logic first_access;  // this edge is the transfer's first access phase
  assign first_access = psel && penable && !apb_access_q;
  logic fab_rst_xfer;
  assign fab_rst_xfer = fab_rst_seen &&
      fab_rst_edges + 3 > (first_access ? pclk_edges : xfer_start_edges);

  // IRQ_ENABLE as written through the port: RW, reset 0, byte lanes with a 0 strobe unchanged;
  // the bits of the interrupt sources (registers chapter, "Interrupts": fault, fault overflow,
  // firewall, QoS, performance monitor, trace, the debug manager's DBG_DONE and DBG_ERR; bit 2
  // reserved for the arbiter blocks, which interrupt through ARB_IRQ_EN).
  localparam logic [15:0] IRQ_SRC_MASK = 16'h01FB;
  logic irq_enable_wr;  // a write to IRQ_ENABLE took effect and was not reset after its access
  assign irq_enable_wr = apb_done && pwrite && reg_offset == REG_IRQ_ENABLE && !pslverr &&
      !fab_rst_xfer;
  always @(posedge pclk or negedge aresetn) begin : p_irq_enable
    if (!aresetn) irq_enable_q <= '0;
    else if (irq_enable_wr) begin
      if (pstrb[0]) irq_enable_q[7:0] <= pwdata[7:0] & IRQ_SRC_MASK[7:0];
      if (pstrb[1]) irq_enable_q[15:8] <= pwdata[15:8] & IRQ_SRC_MASK[15:8];
    end
  end

  // The register block sits behind the APB clock converter on aclk: every access ends within
  // APB_MAX_WAIT access-phase cycles of pclk (about 10 when pclk equals aclk, plus up to 16
  // aclk cycles of a unit block's acknowledge or the register bus timeout).
  localparam int APB_MAX_WAIT = 32;
  int unsigned apb_wait_q;
  always @(posedge pclk) begin : p_apb_wait
    if (apb_in_reset || !(psel && penable) || pready) apb_wait_q <= 0;
    else apb_wait_q <= apb_wait_q + 1;
  end

  a_regs_wait_bounded :
  assert property (@(posedge pclk) disable iff (apb_in_reset) apb_wait_q < APB_MAX_WAIT)
  else $error("%m: register access without PREADY for %0d cycles", apb_wait_q);

  // IRQ_STATUS and IRQ_ENABLE refuse a write that is not secure privileged once the firewall's
  // FW_GLOBAL.SECURE_CFG is set (firewall and fault log page, "Lock and PPROT rule"); this
  // checker does not follow SECURE_CFG, the scoreboard's register model checks those answers.
  logic irq_secure_rule;
  assign irq_secure_rule = pwrite && (reg_offset == REG_IRQ_STATUS ||
                                      reg_offset == REG_IRQ_ENABLE) && pprot[1:0] != 2'b01;

  a_regs_slverr_by_map :
  assert property (@(posedge pclk) disable iff (apb_in_reset)
      !apb_done || !reg_own || pslverr == !reg_mapped || (pwrite && arb_lockable && pslverr) ||
      (irq_secure_rule && pslverr) || (fab_rst_xfer && pslverr))
  else $error("%m: PSLVERR %b for offset 0x%03h", pslverr, reg_offset);

  a_regs_read_values :
  assert property (@(posedge pclk) disable iff (apb_in_reset)
      !apb_read_done || !reg_own || (fab_rst_xfer && pslverr && prdata == '0) ||
      (reg_offset == REG_ID ? prdata == ID_VALUE :
       reg_offset == REG_VERSION ? prdata == VERSION_VALUE :
       reg_offset == REG_CFG0 ? prdata == CFG0_VALUE :
       reg_offset == REG_CFG1 ? prdata == CFG1_VALUE :
       reg_offset == REG_CFG2 ? prdata == CFG2_VALUE :
       reg_offset == REG_CFG3 ? prdata == CFG3_VALUE :
       reg_offset == REG_IRQ_STATUS ? (prdata & ~32'(IRQ_SRC_MASK)) == '0 :
       reg_offset == REG_IRQ_ENABLE ?
           prdata == 32'(fab_rst_xfer ? irq_enable_at_rst : irq_enable_q) :
       !reg_mapped ? prdata == '0 : 1'b1))
  else $error("%m: read of offset 0x%03h returned 0x%08h", reg_offset, prdata);

  // A write to IRQ_ENABLE takes effect in the register block while its access phase is still
  // waiting for PREADY (the clock converter returns PREADY afterwards).
  logic irq_enable_write_open;
  assign irq_enable_write_open = psel && penable && pwrite && pstrb[0] &&
      ((reg_offset == REG_IRQ_ENABLE && (pwdata[15:0] & IRQ_SRC_MASK) != '0) ||
       (arb_irq_en_offset && (pwdata[3:0] & 4'b1101) != 4'b0000));

  // ARB_IRQ_EN of the arbiter blocks as written through the port (their interrupts join irq
  // directly): bit s is set while block s has some enable set.
  logic arb_irq_en_offset;
  assign arb_irq_en_offset = arb_mapped && (32'(reg_offset) - ARB_BASE) % ARB_BLK == 'h14;
  logic [HK_NUM_SUB-1:0] arb_irq_en_q;
  logic arb_irq_en_wr;
  assign arb_irq_en_wr = apb_done && pwrite && arb_irq_en_offset && !pslverr && pstrb[0] &&
      !fab_rst_xfer;
  always @(posedge pclk or negedge aresetn) begin : p_arb_irq_en
    if (!aresetn) arb_irq_en_q <= '0;
    else if (arb_irq_en_wr) begin
      arb_irq_en_q[(32'(reg_offset)-ARB_BASE)/ARB_BLK] <= (pwdata[3:0] & 4'b1101) != 4'b0000;
    end
  end

  a_irq_only_when_enabled :
  assert property (@(posedge pclk) disable iff (apb_in_reset)
      !irq || irq_enable_q != '0 || arb_irq_en_q != '0 || irq_enable_write_open)
  else $error("%m: irq high while IRQ_ENABLE and every ARB_IRQ_EN are 0");

endmodule

`endif  // HK_XBAR_CHK_SV
