// hk_nl_tb: netlist smoke test of bringup-min (plain Verilog, Icarus), run by dv/netlist/run.sh
// on the synthesized netlist with the ASAP7 cell models and on the RTL. Every signal starts at
// X (Icarus's initial value; the netlist's flops have no initial value). Checks:
// - from the 4th fabric cycle after the resets are released to the end, every control output
//   of the block is 0 or 1 at every fabric clock edge: each channel's VALID and READY, PREADY,
//   IRQ and the monitor-cleared events always, RLAST, WLAST and PSLVERR while RVALID, WVALID or
//   PREADY qualifies them;
// - the APB read of the ID register returns 0x484B_4158 without PSLVERR;
// - each manager writes an INCR4 burst to each subordinate (the 32-bit one behind the
//   downsizer, the asynchronous one at its own clock) and reads it back, then reads the other
//   manager's burst; every byte is compared with the value the writer wrote (the models'
//   byte_of), every response is OKAY with its ID.
// Ends with "HK_NL PASSED" and the byte count, or "HK_NL FAILED" and the error count; a cycle
// watchdog ends a hung run as a failure.
`timescale 1ns / 1ps
`default_nettype none

module hk_nl_tb;
  `include "hk_cfg.vh"

  localparam integer NM = HK_NUM_MGR;
  localparam integer NS = HK_NUM_SUB;
  localparam integer AW = HK_ADDR_W;
  localparam integer MIDW = HK_MGR_ID_W;
  localparam integer SIDW = HK_FID_W;
  localparam integer UW = HK_USER_W;

  // Offset of port k's data bits in a concatenation of widths w (16 bits per port).
  function integer dw_of;
    input [16*8-1:0] w;
    input integer k;
    begin
      dw_of = w[16*k+:16];
    end
  endfunction
  function integer dw_off;
    input [16*8-1:0] w;
    input integer k;
    integer j;
    begin
      dw_off = 0;
      for (j = 0; j < k; j = j + 1) dw_off = dw_off + w[16*j+:16];
    end
  endfunction
  localparam [16*8-1:0] MW = HK_MGR_PORT_DATA_W;
  localparam [16*8-1:0] SW = HK_SUB_PORT_DATA_W;
  localparam integer MDW = dw_off(MW, NM);
  localparam integer SDW = dw_off(SW, NS);

  // Clocks and resets: fabric 500 MHz, asynchronous subordinate ports 625 MHz, APB 125 MHz.
  reg aclk = 1'b0;
  reg sclk = 1'b0;
  reg pclk = 1'b0;
  reg rst_n = 1'b0;
  always #1.0 aclk = ~aclk;
  always #0.8 sclk = ~sclk;
  always #4.0 pclk = ~pclk;

  wire [NM-1:0] mgr_aclk = {NM{aclk}};
  wire [NS-1:0] sub_aclk;
  genvar g;
  generate
    for (g = 0; g < NS; g = g + 1) begin : g_sclk
      assign sub_aclk[g] = HK_SUB_PORT_ASYNC[g] ? sclk : aclk;
    end
  endgenerate

  // Manager-side wires
  wire [NM-1:0] m_awvalid, m_awready, m_awlock, m_wvalid, m_wready, m_wlast;
  wire [NM-1:0] m_bvalid, m_bready, m_arvalid, m_arready, m_arlock, m_rvalid, m_rready, m_rlast;
  wire [NM*MIDW-1:0] m_awid, m_bid, m_arid, m_rid;
  wire [NM*AW-1:0] m_awaddr, m_araddr;
  wire [NM*8-1:0] m_awlen, m_arlen;
  wire [NM*3-1:0] m_awsize, m_arsize, m_awprot, m_arprot;
  wire [NM*2-1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  wire [NM*4-1:0] m_awcache, m_arcache, m_awqos, m_arqos;
  wire [NM*UW-1:0] m_awuser, m_aruser;
  wire [NM*6-1:0] m_awatop;
  wire [MDW-1:0] m_wdata, m_rdata;
  wire [MDW/8-1:0] m_wstrb;
  // Subordinate-side wires
  wire [NS-1:0] s_awvalid, s_awready, s_awlock, s_wvalid, s_wready, s_wlast;
  wire [NS-1:0] s_bvalid, s_bready, s_arvalid, s_arready, s_arlock, s_rvalid, s_rready, s_rlast;
  wire [NS*SIDW-1:0] s_awid, s_bid, s_arid, s_rid;
  wire [NS*AW-1:0] s_awaddr, s_araddr;
  wire [NS*8-1:0] s_awlen, s_arlen;
  wire [NS*3-1:0] s_awsize, s_arsize, s_awprot, s_arprot;
  wire [NS*2-1:0] s_awburst, s_arburst, s_bresp, s_rresp;
  wire [NS*4-1:0] s_awcache, s_arcache, s_awqos, s_arqos, s_awregion, s_arregion;
  wire [NS*UW-1:0] s_awuser, s_aruser;
  wire [NS*6-1:0] s_awatop;
  wire [SDW-1:0] s_wdata, s_rdata;
  wire [SDW/8-1:0] s_wstrb;
  // APB and status
  reg psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  reg [15:0] paddr = 16'd0;
  reg [31:0] pwdata = 32'd0;
  reg [ 3:0] pstrb = 4'd0;
  reg [ 2:0] pprot = 3'd0;
  wire pready, pslverr, irq;
  wire [31:0] prdata;
  wire [HK_NUM_FMGR-1:0] excl_evt;

  hk_xbar u_dut (
      .aclk(aclk),
      .aresetn(rst_n),
      .mgr_aclk(mgr_aclk),
      .mgr_aresetn({NM{rst_n}}),
      .sub_aclk(sub_aclk),
      .sub_aresetn({NS{rst_n}}),
      .pclk(pclk),
      .presetn(rst_n),
      .mgr_awvalid(m_awvalid),
      .mgr_awready(m_awready),
      .mgr_awid(m_awid),
      .mgr_awaddr(m_awaddr),
      .mgr_awlen(m_awlen),
      .mgr_awsize(m_awsize),
      .mgr_awburst(m_awburst),
      .mgr_awlock(m_awlock),
      .mgr_awcache(m_awcache),
      .mgr_awprot(m_awprot),
      .mgr_awqos(m_awqos),
      .mgr_awuser(m_awuser),
      .mgr_awatop(m_awatop),
      .mgr_wvalid(m_wvalid),
      .mgr_wready(m_wready),
      .mgr_wdata(m_wdata),
      .mgr_wstrb(m_wstrb),
      .mgr_wlast(m_wlast),
      .mgr_bvalid(m_bvalid),
      .mgr_bready(m_bready),
      .mgr_bid(m_bid),
      .mgr_bresp(m_bresp),
      .mgr_arvalid(m_arvalid),
      .mgr_arready(m_arready),
      .mgr_arid(m_arid),
      .mgr_araddr(m_araddr),
      .mgr_arlen(m_arlen),
      .mgr_arsize(m_arsize),
      .mgr_arburst(m_arburst),
      .mgr_arlock(m_arlock),
      .mgr_arcache(m_arcache),
      .mgr_arprot(m_arprot),
      .mgr_arqos(m_arqos),
      .mgr_aruser(m_aruser),
      .mgr_rvalid(m_rvalid),
      .mgr_rready(m_rready),
      .mgr_rid(m_rid),
      .mgr_rdata(m_rdata),
      .mgr_rresp(m_rresp),
      .mgr_rlast(m_rlast),
      .sub_awvalid(s_awvalid),
      .sub_awready(s_awready),
      .sub_awid(s_awid),
      .sub_awaddr(s_awaddr),
      .sub_awlen(s_awlen),
      .sub_awsize(s_awsize),
      .sub_awburst(s_awburst),
      .sub_awlock(s_awlock),
      .sub_awcache(s_awcache),
      .sub_awprot(s_awprot),
      .sub_awqos(s_awqos),
      .sub_awregion(s_awregion),
      .sub_awuser(s_awuser),
      .sub_awatop(s_awatop),
      .sub_wvalid(s_wvalid),
      .sub_wready(s_wready),
      .sub_wdata(s_wdata),
      .sub_wstrb(s_wstrb),
      .sub_wlast(s_wlast),
      .sub_bvalid(s_bvalid),
      .sub_bready(s_bready),
      .sub_bid(s_bid),
      .sub_bresp(s_bresp),
      .sub_arvalid(s_arvalid),
      .sub_arready(s_arready),
      .sub_arid(s_arid),
      .sub_araddr(s_araddr),
      .sub_arlen(s_arlen),
      .sub_arsize(s_arsize),
      .sub_arburst(s_arburst),
      .sub_arlock(s_arlock),
      .sub_arcache(s_arcache),
      .sub_arprot(s_arprot),
      .sub_arqos(s_arqos),
      .sub_arregion(s_arregion),
      .sub_aruser(s_aruser),
      .sub_rvalid(s_rvalid),
      .sub_rready(s_rready),
      .sub_rid(s_rid),
      .sub_rdata(s_rdata),
      .sub_rresp(s_rresp),
      .sub_rlast(s_rlast),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .top_excl_evt_o(excl_evt)
  );

  generate
    for (g = 0; g < NM; g = g + 1) begin : g_mgr
      localparam integer DW = dw_of(MW, g);
      localparam integer DO = dw_off(MW, g);
      hk_nl_mgr #(
          .DW (DW),
          .IDW(MIDW),
          .AW (AW),
          .UW (UW)
      ) u_mgr (
          .clk(aclk),
          .awvalid(m_awvalid[g]),
          .awready(m_awready[g]),
          .awid(m_awid[g*MIDW+:MIDW]),
          .awaddr(m_awaddr[g*AW+:AW]),
          .awlen(m_awlen[g*8+:8]),
          .awsize(m_awsize[g*3+:3]),
          .awburst(m_awburst[g*2+:2]),
          .awlock(m_awlock[g]),
          .awcache(m_awcache[g*4+:4]),
          .awprot(m_awprot[g*3+:3]),
          .awqos(m_awqos[g*4+:4]),
          .awuser(m_awuser[g*UW+:UW]),
          .awatop(m_awatop[g*6+:6]),
          .wvalid(m_wvalid[g]),
          .wready(m_wready[g]),
          .wdata(m_wdata[DO+:DW]),
          .wstrb(m_wstrb[DO/8+:DW/8]),
          .wlast(m_wlast[g]),
          .bvalid(m_bvalid[g]),
          .bready(m_bready[g]),
          .bid(m_bid[g*MIDW+:MIDW]),
          .bresp(m_bresp[g*2+:2]),
          .arvalid(m_arvalid[g]),
          .arready(m_arready[g]),
          .arid(m_arid[g*MIDW+:MIDW]),
          .araddr(m_araddr[g*AW+:AW]),
          .arlen(m_arlen[g*8+:8]),
          .arsize(m_arsize[g*3+:3]),
          .arburst(m_arburst[g*2+:2]),
          .arlock(m_arlock[g]),
          .arcache(m_arcache[g*4+:4]),
          .arprot(m_arprot[g*3+:3]),
          .arqos(m_arqos[g*4+:4]),
          .aruser(m_aruser[g*UW+:UW]),
          .rvalid(m_rvalid[g]),
          .rready(m_rready[g]),
          .rid(m_rid[g*MIDW+:MIDW]),
          .rdata(m_rdata[DO+:DW]),
          .rresp(m_rresp[g*2+:2]),
          .rlast(m_rlast[g])
      );
    end
    for (g = 0; g < NS; g = g + 1) begin : g_sub
      localparam integer DW = dw_of(SW, g);
      localparam integer DO = dw_off(SW, g);
      hk_nl_sub #(
          .IDX(g),
          .DW (DW),
          .IDW(SIDW),
          .AW (AW)
      ) u_sub (
          .clk(sub_aclk[g]),
          .rst_n(rst_n),
          .awvalid(s_awvalid[g]),
          .awready(s_awready[g]),
          .awid(s_awid[g*SIDW+:SIDW]),
          .awaddr(s_awaddr[g*AW+:AW]),
          .awlen(s_awlen[g*8+:8]),
          .awsize(s_awsize[g*3+:3]),
          .awburst(s_awburst[g*2+:2]),
          .wvalid(s_wvalid[g]),
          .wready(s_wready[g]),
          .wdata(s_wdata[DO+:DW]),
          .wstrb(s_wstrb[DO/8+:DW/8]),
          .wlast(s_wlast[g]),
          .bvalid(s_bvalid[g]),
          .bready(s_bready[g]),
          .bid(s_bid[g*SIDW+:SIDW]),
          .bresp(s_bresp[g*2+:2]),
          .arvalid(s_arvalid[g]),
          .arready(s_arready[g]),
          .arid(s_arid[g*SIDW+:SIDW]),
          .araddr(s_araddr[g*AW+:AW]),
          .arlen(s_arlen[g*8+:8]),
          .arsize(s_arsize[g*3+:3]),
          .arburst(s_arburst[g*2+:2]),
          .rvalid(s_rvalid[g]),
          .rready(s_rready[g]),
          .rid(s_rid[g*SIDW+:SIDW]),
          .rdata(s_rdata[DO+:DW]),
          .rresp(s_rresp[g*2+:2]),
          .rlast(s_rlast[g])
      );
    end
  endgenerate

  // Control outputs known at every fabric edge once out of reset.
  // VALID, READY, IRQ and the events always; RLAST, WLAST and PSLVERR while their VALID or
  // PREADY qualifies them (the AXI and APB rules for unknown values).
  wire [5*NM+5*NS+2+HK_NUM_FMGR-1:0] ctl_out = {
    m_awready,
    m_wready,
    m_bvalid,
    m_arready,
    m_rvalid,
    s_awvalid,
    s_wvalid,
    s_bready,
    s_arvalid,
    s_rready,
    pready,
    irq,
    excl_evt
  };
  wire [NM+NS:0] ctl_qual = {m_rlast | ~m_rvalid, s_wlast | ~s_wvalid, pslverr | ~pready};
  integer cyc = 0;
  integer x_err = 0;
  reg checking = 1'b0;
  always @(posedge aclk) begin
    cyc <= cyc + 1;
    if (checking && (^ctl_out === 1'bx || ^ctl_qual === 1'bx)) begin
      if (x_err < 10)
        $display("HK_NL ERROR: control output unknown at cycle %0d: %b %b", cyc, ctl_out, ctl_qual);
      x_err = x_err + 1;
    end
    if (cyc > 20000) begin
      $display("HK_NL FAILED: watchdog at cycle %0d", cyc);
      $finish;
    end
  end

  // The subordinate windows of the address map (rule k: base, subordinate).
  function [AW-1:0] sub_base;
    input integer s;
    integer r;
    begin
      sub_base = {AW{1'b0}};
      for (r = 0; r < HK_NUM_RULES; r = r + 1)
      if (HK_RULE_SUB[4*r+:4] == s) sub_base = HK_RULE_BASE[AW*r+:AW];
    end
  endfunction

  integer err = 0;
  integer s;
  task apb_read;
    input [15:0] a;
    output [31:0] d;
    output e;
    begin
      @(posedge pclk);
      psel   <= 1'b1;
      paddr  <= a;
      pwrite <= 1'b0;
      @(posedge pclk);
      penable <= 1'b1;
      @(posedge pclk);
      while (!pready) @(posedge pclk);
      d = prdata;
      e = pslverr;
      psel <= 1'b0;
      penable <= 1'b0;
    end
  endtask

  reg [31:0] id_word;
  reg id_err;
  initial begin
    repeat (20) @(posedge aclk);
    rst_n <= 1'b1;
    repeat (4) @(posedge aclk);
    checking <= 1'b1;
    repeat (20) @(posedge aclk);
    apb_read(16'h0000, id_word, id_err);
    if (id_word !== 32'h484B_4158 || id_err !== 1'b0) begin
      $display("HK_NL ERROR: ID register %h PSLVERR %b", id_word, id_err);
      err = err + 1;
    end
    for (s = 0; s < NS; s = s + 1) begin
      fork
        g_mgr[0].u_mgr.wr(sub_base(s) + 32'h100, 8'd3, 4'h1, 10 + s);
        g_mgr[1].u_mgr.wr(sub_base(s) + 32'h200, 8'd3, 4'h2, 20 + s);
      join
      fork
        g_mgr[0].u_mgr.rd(sub_base(s) + 32'h100, 8'd3, 4'h3, 10 + s);
        g_mgr[1].u_mgr.rd(sub_base(s) + 32'h200, 8'd3, 4'h4, 20 + s);
      join
      fork
        g_mgr[0].u_mgr.rd(sub_base(s) + 32'h200, 8'd3, 4'h5, 20 + s);
        g_mgr[1].u_mgr.rd(sub_base(s) + 32'h100, 8'd3, 4'h6, 10 + s);
      join
    end
    repeat (20) @(posedge aclk);
    err = err + x_err + g_mgr[0].u_mgr.n_err + g_mgr[1].u_mgr.n_err;
    if (err == 0 && g_mgr[0].u_mgr.n_bytes + g_mgr[1].u_mgr.n_bytes == 2 * 2 * NS * 32)
      $display(
          "HK_NL PASSED: %0d bytes compared, %0d cycles",
          g_mgr[0].u_mgr.n_bytes + g_mgr[1].u_mgr.n_bytes,
          cyc
      );
    else
      $display(
          "HK_NL FAILED: %0d errors, %0d bytes compared",
          err,
          g_mgr[0].u_mgr.n_bytes + g_mgr[1].u_mgr.n_bytes
      );
    $finish;
  end

endmodule

`default_nettype wire
