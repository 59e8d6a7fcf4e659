// Hickory-AXI testbench top: clocks, reset controller, the crossbar hk_xbar, one hk_axi_if per
// manager and subordinate port, the APB interface, the cycle counter, the cycle watchdog, test
// selection (+HK_TEST=<name>, +HK_SEED=<n>, +HK_MAX_CYCLES=<n>) and the closing summary line
// "HK_TEST <name> PASSED" or "HK_TEST <name> FAILED (<n> errors)" that the test runner reads.
//
// Clocks: aclk has a 2 ns period (500 MHz, the reference flow's fabric clock). A port that the
// configuration marks asynchronous gets its own clock (periods and phases from hk_dv_clk); a
// synchronous port is clocked by aclk. pclk runs at 125 MHz (the APB clock converter takes each
// access to the register block on aclk); +HK_PCLK_SYNC drives it from aclk instead. Each port's
// interface, and so its agent and monitor, runs on the port's own clock.
// Resets: one controller drives aresetn, presetn and every per-port reset low from 0.1 ns, and
// later while hk_dv_cfg::reset_req (or the port's bit of mgr_reset_req / sub_reset_req, or
// fabric_reset_req for aresetn alone, apb_reset_req for presetn alone) is 1; it samples the
// requests on the falling edge of aclk, so assertion is asynchronous to the rising edge and
// release is one half cycle before a rising edge.
`timescale 1ns / 1ps

module hk_tb_top;
  import hk_dv_pkg::*;

  `include "hk_cfg.vh"

  localparam integer PORT_W_BITS = 16;  // bits per port in HK_*_PORT_DATA_W
  localparam integer IF_ID_W = 16;  // maximum widths of hk_axi_if
  localparam integer IF_ADDR_W = 64;
  localparam integer IF_USER_W = 16;
  localparam integer IF_DATA_W = 512;
  localparam integer IF_STRB_W = 64;

  // Least significant bit of manager port k's data in the concatenated data vectors.
  function automatic integer f_mgr_data_lsb(input integer k);
    integer j;
    f_mgr_data_lsb = 0;
    for (j = 0; j < k; j = j + 1) begin
      f_mgr_data_lsb = f_mgr_data_lsb + 32'(HK_MGR_PORT_DATA_W[PORT_W_BITS*j+:PORT_W_BITS]);
    end
  endfunction

  function automatic integer f_sub_data_lsb(input integer k);
    integer j;
    f_sub_data_lsb = 0;
    for (j = 0; j < k; j = j + 1) begin
      f_sub_data_lsb = f_sub_data_lsb + 32'(HK_SUB_PORT_DATA_W[PORT_W_BITS*j+:PORT_W_BITS]);
    end
  endfunction

  localparam integer MGR_DATA_TOT_W = f_mgr_data_lsb(HK_NUM_MGR);
  localparam integer SUB_DATA_TOT_W = f_sub_data_lsb(HK_NUM_SUB);
  localparam integer NM = HK_NUM_MGR;
  // Fabric managers (architecture specification, "Fabric managers"): the manager ports, then the
  // debug manager.
  localparam integer NFM = HK_NUM_MGR + 1;
  localparam integer NS = HK_NUM_SUB;
  localparam integer MIW = HK_MGR_ID_W;
  localparam integer SIW = HK_FID_W;
  localparam integer AW = HK_ADDR_W;
  localparam integer UW = HK_USER_W;

  // ------------------------------------------------------------------------------------------
  // Clocks and resets
  // ------------------------------------------------------------------------------------------
  logic aclk;
  logic rst_n_q;
  logic fabric_rst_n_q;
  logic apb_rst_n_q;
  wire aresetn = rst_n_q && fabric_rst_n_q;
  wire pclk;
  wire presetn = rst_n_q && apb_rst_n_q;
  wire [NM-1:0] mgr_aclk;
  wire [NS-1:0] sub_aclk;
  logic [NM-1:0] mgr_aresetn;
  logic [NS-1:0] sub_aresetn;
  longint unsigned hk_tb_cycle;

  initial begin : p_aclk
    aclk = 1'b0;
    forever #1 aclk = ~aclk;
  end

  // Port clocks and pclk (hk_dv_clk): a generator per asynchronous port, which waits for the
  // clock plan, starts after its own offset and reads its period every half cycle; aclk for a
  // synchronous port, and for every port whose planned period is 0 (+HK_FABRIC_CLK). The delays
  // come from the plan at run time (never zero: a generator runs only on a period of at least
  // 1 ns), which Verilator cannot see at compile time.
  /* verilator lint_off ZERODLY */
  for (genvar k = 0; k < NM; k++) begin : g_mgr_clk
    if (HK_MGR_PORT_ASYNC[k]) begin : g_async
      logic clk;
      logic on_aclk;  // period 0 in the plan (+HK_FABRIC_CLK): the port runs on aclk itself
      initial begin : p_clk
        clk = 1'b0;
        on_aclk = 1'b0;
        wait (hk_dv_clk::planned);
        if (hk_dv_clk::mgr_ps[k] == 0) begin
          on_aclk = 1'b1;
        end else begin
          #(real'(hk_dv_clk::mgr_phase_ps[k]) / 1000.0);
          forever begin
            clk = ~clk;
            #(hk_dv_clk::half_ns(hk_dv_clk::mgr_ps[k]));
          end
        end
      end
      assign mgr_aclk[k] = on_aclk ? aclk : clk;
    end else begin : g_sync
      assign mgr_aclk[k] = aclk;
    end
  end

  for (genvar k = 0; k < NS; k++) begin : g_sub_clk
    if (HK_SUB_PORT_ASYNC[k]) begin : g_async
      logic clk;
      logic on_aclk;  // period 0 in the plan (+HK_FABRIC_CLK): the port runs on aclk itself
      initial begin : p_clk
        clk = 1'b0;
        on_aclk = 1'b0;
        wait (hk_dv_clk::planned);
        if (hk_dv_clk::sub_ps[k] == 0) begin
          on_aclk = 1'b1;
        end else begin
          #(real'(hk_dv_clk::sub_phase_ps[k]) / 1000.0);
          forever begin
            clk = ~clk;
            #(hk_dv_clk::half_ns(hk_dv_clk::sub_ps[k]));
          end
        end
      end
      assign sub_aclk[k] = on_aclk ? aclk : clk;
    end else begin : g_sync
      assign sub_aclk[k] = aclk;
    end
  end

  // pclk has its own generator (125 MHz unless a plusarg says otherwise); the APB clock
  // converter in the top level takes each access across to aclk.
  localparam bit PCLK_GEN = 1'b1;
  logic pclk_gen;
  initial begin : p_pclk
    pclk_gen = 1'b0;
    wait (hk_dv_clk::planned);
    if (hk_dv_clk::pclk_async) begin
      #(real'(hk_dv_clk::pclk_phase_ps) / 1000.0);
      forever begin
        pclk_gen = ~pclk_gen;
        #(hk_dv_clk::half_ns(hk_dv_clk::pclk_ps));
      end
    end else begin
      forever @(aclk) pclk_gen = aclk;
    end
  end
  /* verilator lint_on ZERODLY */
  assign pclk = PCLK_GEN ? pclk_gen : aclk;

  // Reset controller. Every reset starts high and falls at 0.1 ns, before the first rising edge
  // of aclk at 1 ns: a real falling edge, so that every asynchronously reset register leaves its
  // random initial state before any clock edge. Held until the test releases
  // hk_dv_cfg::reset_req.
  initial begin : p_reset
    rst_n_q = 1'b1;
    fabric_rst_n_q = 1'b1;
    apb_rst_n_q = 1'b1;
    mgr_aresetn = '1;
    sub_aresetn = '1;
    hk_dv_cfg::reset_done_q = 1'b0;
    #0.1;
    rst_n_q = 1'b0;
    mgr_aresetn = '0;
    sub_aresetn = '0;
    forever begin
      @(negedge aclk);
      rst_n_q = !hk_dv_cfg::reset_req;
      fabric_rst_n_q = !hk_dv_cfg::fabric_reset_req;
      apb_rst_n_q = !hk_dv_cfg::apb_reset_req;
      for (int k = 0; k < NM; k++) begin
        mgr_aresetn[k] = !(hk_dv_cfg::reset_req || hk_dv_cfg::mgr_reset_req[k]);
      end
      for (int k = 0; k < NS; k++) begin
        sub_aresetn[k] = !(hk_dv_cfg::reset_req || hk_dv_cfg::sub_reset_req[k]);
      end
      hk_dv_cfg::reset_done_q = rst_n_q && fabric_rst_n_q && apb_rst_n_q && (&mgr_aresetn) &&
          (&sub_aresetn);
    end
  end

  // ------------------------------------------------------------------------------------------
  // DUT port vectors (port k at [k*W +: W]; data at the per-port offsets)
  // ------------------------------------------------------------------------------------------
  wire [NM-1:0] mgr_awvalid;
  wire [NM-1:0] mgr_awready;
  wire [NM*MIW-1:0] mgr_awid;
  wire [NM*AW-1:0] mgr_awaddr;
  wire [NM*8-1:0] mgr_awlen;
  wire [NM*3-1:0] mgr_awsize;
  wire [NM*2-1:0] mgr_awburst;
  wire [NM-1:0] mgr_awlock;
  wire [NM*4-1:0] mgr_awcache;
  wire [NM*3-1:0] mgr_awprot;
  wire [NM*4-1:0] mgr_awqos;
  wire [NM*UW-1:0] mgr_awuser;
  wire [NM*6-1:0] mgr_awatop;
  wire [NM-1:0] mgr_wvalid;
  wire [NM-1:0] mgr_wready;
  wire [MGR_DATA_TOT_W-1:0] mgr_wdata;
  wire [MGR_DATA_TOT_W/8-1:0] mgr_wstrb;
  wire [NM-1:0] mgr_wlast;
  wire [NM-1:0] mgr_bvalid;
  wire [NM-1:0] mgr_bready;
  wire [NM*MIW-1:0] mgr_bid;
  wire [NM*2-1:0] mgr_bresp;
  wire [NM-1:0] mgr_arvalid;
  wire [NM-1:0] mgr_arready;
  wire [NM*MIW-1:0] mgr_arid;
  wire [NM*AW-1:0] mgr_araddr;
  wire [NM*8-1:0] mgr_arlen;
  wire [NM*3-1:0] mgr_arsize;
  wire [NM*2-1:0] mgr_arburst;
  wire [NM-1:0] mgr_arlock;
  wire [NM*4-1:0] mgr_arcache;
  wire [NM*3-1:0] mgr_arprot;
  wire [NM*4-1:0] mgr_arqos;
  wire [NM*UW-1:0] mgr_aruser;
  wire [NM-1:0] mgr_rvalid;
  wire [NM-1:0] mgr_rready;
  wire [NM*MIW-1:0] mgr_rid;
  wire [MGR_DATA_TOT_W-1:0] mgr_rdata;
  wire [NM*2-1:0] mgr_rresp;
  wire [NM-1:0] mgr_rlast;

  wire [NS-1:0] sub_awvalid;
  wire [NS-1:0] sub_awready;
  wire [NS*SIW-1:0] sub_awid;
  wire [NS*AW-1:0] sub_awaddr;
  wire [NS*8-1:0] sub_awlen;
  wire [NS*3-1:0] sub_awsize;
  wire [NS*2-1:0] sub_awburst;
  wire [NS-1:0] sub_awlock;
  wire [NS*4-1:0] sub_awcache;
  wire [NS*3-1:0] sub_awprot;
  wire [NS*4-1:0] sub_awqos;
  wire [NS*4-1:0] sub_awregion;
  wire [NS*UW-1:0] sub_awuser;
  wire [NS*6-1:0] sub_awatop;
  wire [NS-1:0] sub_wvalid;
  wire [NS-1:0] sub_wready;
  wire [SUB_DATA_TOT_W-1:0] sub_wdata;
  wire [SUB_DATA_TOT_W/8-1:0] sub_wstrb;
  wire [NS-1:0] sub_wlast;
  wire [NS-1:0] sub_bvalid;
  wire [NS-1:0] sub_bready;
  wire [NS*SIW-1:0] sub_bid;
  wire [NS*2-1:0] sub_bresp;
  wire [NS-1:0] sub_arvalid;
  wire [NS-1:0] sub_arready;
  wire [NS*SIW-1:0] sub_arid;
  wire [NS*AW-1:0] sub_araddr;
  wire [NS*8-1:0] sub_arlen;
  wire [NS*3-1:0] sub_arsize;
  wire [NS*2-1:0] sub_arburst;
  wire [NS-1:0] sub_arlock;
  wire [NS*4-1:0] sub_arcache;
  wire [NS*3-1:0] sub_arprot;
  wire [NS*4-1:0] sub_arqos;
  wire [NS*4-1:0] sub_arregion;
  wire [NS*UW-1:0] sub_aruser;
  wire [NS-1:0] sub_rvalid;
  wire [NS-1:0] sub_rready;
  wire [NS*SIW-1:0] sub_rid;
  wire [SUB_DATA_TOT_W-1:0] sub_rdata;
  wire [NS*2-1:0] sub_rresp;
  wire [NS-1:0] sub_rlast;

  wire psel;
  wire penable;
  wire pwrite;
  wire [15:0] paddr;
  wire [31:0] pwdata;
  wire [3:0] pstrb;
  wire [2:0] pprot;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire irq;
  // exclusive monitor events (one bit per fabric manager; no reader in the testbench yet)
  wire [HK_NUM_FMGR-1:0] top_excl_evt;

  // ------------------------------------------------------------------------------------------
  // Interfaces. Fields driven by the testbench feed the DUT with their low bits; fields driven
  // by the DUT fill the low bits and tie the rest to 0.
  // ------------------------------------------------------------------------------------------
  integer vif_count = 0;

  for (genvar k = 0; k < NM; k++) begin : g_mgr
    localparam integer DW = 32'(HK_MGR_PORT_DATA_W[PORT_W_BITS*k+:PORT_W_BITS]);
    localparam integer DL = f_mgr_data_lsb(k);
    hk_axi_if u_if (
        .aclk   (mgr_aclk[k]),
        .aresetn(mgr_aresetn[k])
    );
    assign mgr_awvalid[k] = u_if.awvalid;
    assign u_if.awready = mgr_awready[k];
    assign mgr_awid[k*MIW+:MIW] = u_if.awid[MIW-1:0];
    assign mgr_awaddr[k*AW+:AW] = u_if.awaddr[AW-1:0];
    assign mgr_awlen[k*8+:8] = u_if.awlen;
    assign mgr_awsize[k*3+:3] = u_if.awsize;
    assign mgr_awburst[k*2+:2] = u_if.awburst;
    assign mgr_awlock[k] = u_if.awlock;
    assign mgr_awcache[k*4+:4] = u_if.awcache;
    assign mgr_awprot[k*3+:3] = u_if.awprot;
    assign mgr_awqos[k*4+:4] = u_if.awqos;
    assign mgr_awuser[k*UW+:UW] = u_if.awuser[UW-1:0];
    assign mgr_awatop[k*6+:6] = u_if.awatop;
    assign mgr_wvalid[k] = u_if.wvalid;
    assign u_if.wready = mgr_wready[k];
    assign mgr_wdata[DL+:DW] = u_if.wdata[DW-1:0];
    assign mgr_wstrb[DL/8+:DW/8] = u_if.wstrb[DW/8-1:0];
    assign mgr_wlast[k] = u_if.wlast;
    assign u_if.bvalid = mgr_bvalid[k];
    assign mgr_bready[k] = u_if.bready;
    assign u_if.bid = IF_ID_W'(mgr_bid[k*MIW+:MIW]);
    assign u_if.bresp = mgr_bresp[k*2+:2];
    assign mgr_arvalid[k] = u_if.arvalid;
    assign u_if.arready = mgr_arready[k];
    assign mgr_arid[k*MIW+:MIW] = u_if.arid[MIW-1:0];
    assign mgr_araddr[k*AW+:AW] = u_if.araddr[AW-1:0];
    assign mgr_arlen[k*8+:8] = u_if.arlen;
    assign mgr_arsize[k*3+:3] = u_if.arsize;
    assign mgr_arburst[k*2+:2] = u_if.arburst;
    assign mgr_arlock[k] = u_if.arlock;
    assign mgr_arcache[k*4+:4] = u_if.arcache;
    assign mgr_arprot[k*3+:3] = u_if.arprot;
    assign mgr_arqos[k*4+:4] = u_if.arqos;
    assign mgr_aruser[k*UW+:UW] = u_if.aruser[UW-1:0];
    assign u_if.rvalid = mgr_rvalid[k];
    assign mgr_rready[k] = u_if.rready;
    assign u_if.rid = IF_ID_W'(mgr_rid[k*MIW+:MIW]);
    assign u_if.rdata = IF_DATA_W'(mgr_rdata[DL+:DW]);
    assign u_if.rresp = mgr_rresp[k*2+:2];
    assign u_if.rlast = mgr_rlast[k];
    initial begin
      hk_dv_cfg::mgr_vif[k] = u_if;
      vif_count = vif_count + 1;
    end
  end

  for (genvar k = 0; k < NS; k++) begin : g_sub
    localparam integer DW = 32'(HK_SUB_PORT_DATA_W[PORT_W_BITS*k+:PORT_W_BITS]);
    localparam integer DL = f_sub_data_lsb(k);
    hk_axi_if u_if (
        .aclk   (sub_aclk[k]),
        .aresetn(sub_aresetn[k])
    );
    assign u_if.awvalid = sub_awvalid[k];
    assign sub_awready[k] = u_if.awready;
    assign u_if.awid = IF_ID_W'(sub_awid[k*SIW+:SIW]);
    assign u_if.awaddr = IF_ADDR_W'(sub_awaddr[k*AW+:AW]);
    assign u_if.awlen = sub_awlen[k*8+:8];
    assign u_if.awsize = sub_awsize[k*3+:3];
    assign u_if.awburst = sub_awburst[k*2+:2];
    assign u_if.awlock = sub_awlock[k];
    assign u_if.awcache = sub_awcache[k*4+:4];
    assign u_if.awprot = sub_awprot[k*3+:3];
    assign u_if.awqos = sub_awqos[k*4+:4];
    assign u_if.awregion = sub_awregion[k*4+:4];
    assign u_if.awuser = IF_USER_W'(sub_awuser[k*UW+:UW]);
    assign u_if.awatop = sub_awatop[k*6+:6];
    assign u_if.wvalid = sub_wvalid[k];
    assign sub_wready[k] = u_if.wready;
    assign u_if.wdata = IF_DATA_W'(sub_wdata[DL+:DW]);
    assign u_if.wstrb = IF_STRB_W'(sub_wstrb[DL/8+:DW/8]);
    assign u_if.wlast = sub_wlast[k];
    assign sub_bvalid[k] = u_if.bvalid;
    assign u_if.bready = sub_bready[k];
    assign sub_bid[k*SIW+:SIW] = u_if.bid[SIW-1:0];
    assign sub_bresp[k*2+:2] = u_if.bresp;
    assign u_if.arvalid = sub_arvalid[k];
    assign sub_arready[k] = u_if.arready;
    assign u_if.arid = IF_ID_W'(sub_arid[k*SIW+:SIW]);
    assign u_if.araddr = IF_ADDR_W'(sub_araddr[k*AW+:AW]);
    assign u_if.arlen = sub_arlen[k*8+:8];
    assign u_if.arsize = sub_arsize[k*3+:3];
    assign u_if.arburst = sub_arburst[k*2+:2];
    assign u_if.arlock = sub_arlock[k];
    assign u_if.arcache = sub_arcache[k*4+:4];
    assign u_if.arprot = sub_arprot[k*3+:3];
    assign u_if.arqos = sub_arqos[k*4+:4];
    assign u_if.arregion = sub_arregion[k*4+:4];
    assign u_if.aruser = IF_USER_W'(sub_aruser[k*UW+:UW]);
    assign sub_rvalid[k] = u_if.rvalid;
    assign u_if.rready = sub_rready[k];
    assign sub_rid[k*SIW+:SIW] = u_if.rid[SIW-1:0];
    assign sub_rdata[DL+:DW] = u_if.rdata[DW-1:0];
    assign sub_rresp[k*2+:2] = u_if.rresp;
    assign sub_rlast[k] = u_if.rlast;
    initial begin
      hk_dv_cfg::sub_vif[k] = u_if;
      vif_count = vif_count + 1;
    end
  end

  // The debug manager's AXI wires towards its manager node (the dbm_* wires of hk_xbar; the
  // architecture specification, "Fabric managers"), on the fabric clock: an interface that only
  // observes them (every field is driven from the design, no agent drives it), for the
  // environment's passive monitor of fabric manager NUM_MGR.
`ifndef HK_DBM_SCOPE
  `define HK_DBM_SCOPE u_dut
`endif
  hk_axi_if u_dbm_if (
      .aclk   (aclk),
      .aresetn(aresetn)
  );
  assign u_dbm_if.awvalid = `HK_DBM_SCOPE.dbm_awvalid;
  assign u_dbm_if.awready = `HK_DBM_SCOPE.dbm_awready;
  assign u_dbm_if.awid = IF_ID_W'(`HK_DBM_SCOPE.dbm_awid);
  assign u_dbm_if.awaddr = IF_ADDR_W'(`HK_DBM_SCOPE.dbm_awaddr);
  assign u_dbm_if.awlen = `HK_DBM_SCOPE.dbm_awlen;
  assign u_dbm_if.awsize = `HK_DBM_SCOPE.dbm_awsize;
  assign u_dbm_if.awburst = `HK_DBM_SCOPE.dbm_awburst;
  assign u_dbm_if.awlock = `HK_DBM_SCOPE.dbm_awlock;
  assign u_dbm_if.awcache = `HK_DBM_SCOPE.dbm_awcache;
  assign u_dbm_if.awprot = `HK_DBM_SCOPE.dbm_awprot;
  assign u_dbm_if.awqos = `HK_DBM_SCOPE.dbm_awqos;
  assign u_dbm_if.awregion = 4'd0;
  assign u_dbm_if.awuser = IF_USER_W'(`HK_DBM_SCOPE.dbm_awuser);
  assign u_dbm_if.awatop = `HK_DBM_SCOPE.dbm_awatop;
  assign u_dbm_if.wvalid = `HK_DBM_SCOPE.dbm_wvalid;
  assign u_dbm_if.wready = `HK_DBM_SCOPE.dbm_wready;
  assign u_dbm_if.wdata = IF_DATA_W'(`HK_DBM_SCOPE.dbm_wdata);
  assign u_dbm_if.wstrb = IF_STRB_W'(`HK_DBM_SCOPE.dbm_wstrb);
  assign u_dbm_if.wlast = `HK_DBM_SCOPE.dbm_wlast;
  assign u_dbm_if.bvalid = `HK_DBM_SCOPE.dbm_bvalid;
  assign u_dbm_if.bready = `HK_DBM_SCOPE.dbm_bready;
  assign u_dbm_if.bid = IF_ID_W'(`HK_DBM_SCOPE.dbm_bid);
  assign u_dbm_if.bresp = `HK_DBM_SCOPE.dbm_bresp;
  assign u_dbm_if.arvalid = `HK_DBM_SCOPE.dbm_arvalid;
  assign u_dbm_if.arready = `HK_DBM_SCOPE.dbm_arready;
  assign u_dbm_if.arid = IF_ID_W'(`HK_DBM_SCOPE.dbm_arid);
  assign u_dbm_if.araddr = IF_ADDR_W'(`HK_DBM_SCOPE.dbm_araddr);
  assign u_dbm_if.arlen = `HK_DBM_SCOPE.dbm_arlen;
  assign u_dbm_if.arsize = `HK_DBM_SCOPE.dbm_arsize;
  assign u_dbm_if.arburst = `HK_DBM_SCOPE.dbm_arburst;
  assign u_dbm_if.arlock = `HK_DBM_SCOPE.dbm_arlock;
  assign u_dbm_if.arcache = `HK_DBM_SCOPE.dbm_arcache;
  assign u_dbm_if.arprot = `HK_DBM_SCOPE.dbm_arprot;
  assign u_dbm_if.arqos = `HK_DBM_SCOPE.dbm_arqos;
  assign u_dbm_if.arregion = 4'd0;
  assign u_dbm_if.aruser = IF_USER_W'(`HK_DBM_SCOPE.dbm_aruser);
  assign u_dbm_if.rvalid = `HK_DBM_SCOPE.dbm_rvalid;
  assign u_dbm_if.rready = `HK_DBM_SCOPE.dbm_rready;
  assign u_dbm_if.rid = IF_ID_W'(`HK_DBM_SCOPE.dbm_rid);
  assign u_dbm_if.rdata = IF_DATA_W'(`HK_DBM_SCOPE.dbm_rdata);
  assign u_dbm_if.rresp = `HK_DBM_SCOPE.dbm_rresp;
  assign u_dbm_if.rlast = `HK_DBM_SCOPE.dbm_rlast;
  initial begin
    hk_dv_cfg::dbm_vif = u_dbm_if;
    vif_count = vif_count + 1;
  end

  hk_apb_if u_apb_if (
      .pclk   (pclk),
      .presetn(presetn)
  );
  // The requester's PSEL and PENABLE are low while PRESETn is asserted, at once, like the
  // outputs of a requester whose flops PRESETn resets (the agent itself sees the reset at its
  // next clock edge).
  assign psel = u_apb_if.psel && presetn;
  assign penable = u_apb_if.penable && presetn;
  assign pwrite = u_apb_if.pwrite;
  assign paddr = u_apb_if.paddr;
  assign pwdata = u_apb_if.pwdata;
  assign pstrb = u_apb_if.pstrb;
  assign pprot = u_apb_if.pprot;
  assign u_apb_if.pready = pready;
  assign u_apb_if.prdata = prdata;
  assign u_apb_if.pslverr = pslverr;
  initial begin
    hk_dv_cfg::apb_vif = u_apb_if;
    vif_count = vif_count + 1;
  end

  // ------------------------------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------------------------------
  hk_xbar u_dut (
      // clocks and resets
      .aclk        (aclk),
      .aresetn     (aresetn),
      .mgr_aclk    (mgr_aclk),
      .mgr_aresetn (mgr_aresetn),
      .sub_aclk    (sub_aclk),
      .sub_aresetn (sub_aresetn),
      .pclk        (pclk),
      .presetn     (presetn),
      // manager ports: AW
      .mgr_awvalid (mgr_awvalid),
      .mgr_awready (mgr_awready),
      .mgr_awid    (mgr_awid),
      .mgr_awaddr  (mgr_awaddr),
      .mgr_awlen   (mgr_awlen),
      .mgr_awsize  (mgr_awsize),
      .mgr_awburst (mgr_awburst),
      .mgr_awlock  (mgr_awlock),
      .mgr_awcache (mgr_awcache),
      .mgr_awprot  (mgr_awprot),
      .mgr_awqos   (mgr_awqos),
      .mgr_awuser  (mgr_awuser),
      .mgr_awatop  (mgr_awatop),
      // manager ports: W
      .mgr_wvalid  (mgr_wvalid),
      .mgr_wready  (mgr_wready),
      .mgr_wdata   (mgr_wdata),
      .mgr_wstrb   (mgr_wstrb),
      .mgr_wlast   (mgr_wlast),
      // manager ports: B
      .mgr_bvalid  (mgr_bvalid),
      .mgr_bready  (mgr_bready),
      .mgr_bid     (mgr_bid),
      .mgr_bresp   (mgr_bresp),
      // manager ports: AR
      .mgr_arvalid (mgr_arvalid),
      .mgr_arready (mgr_arready),
      .mgr_arid    (mgr_arid),
      .mgr_araddr  (mgr_araddr),
      .mgr_arlen   (mgr_arlen),
      .mgr_arsize  (mgr_arsize),
      .mgr_arburst (mgr_arburst),
      .mgr_arlock  (mgr_arlock),
      .mgr_arcache (mgr_arcache),
      .mgr_arprot  (mgr_arprot),
      .mgr_arqos   (mgr_arqos),
      .mgr_aruser  (mgr_aruser),
      // manager ports: R
      .mgr_rvalid  (mgr_rvalid),
      .mgr_rready  (mgr_rready),
      .mgr_rid     (mgr_rid),
      .mgr_rdata   (mgr_rdata),
      .mgr_rresp   (mgr_rresp),
      .mgr_rlast   (mgr_rlast),
      // subordinate ports: AW
      .sub_awvalid (sub_awvalid),
      .sub_awready (sub_awready),
      .sub_awid    (sub_awid),
      .sub_awaddr  (sub_awaddr),
      .sub_awlen   (sub_awlen),
      .sub_awsize  (sub_awsize),
      .sub_awburst (sub_awburst),
      .sub_awlock  (sub_awlock),
      .sub_awcache (sub_awcache),
      .sub_awprot  (sub_awprot),
      .sub_awqos   (sub_awqos),
      .sub_awregion(sub_awregion),
      .sub_awuser  (sub_awuser),
      .sub_awatop  (sub_awatop),
      // subordinate ports: W
      .sub_wvalid  (sub_wvalid),
      .sub_wready  (sub_wready),
      .sub_wdata   (sub_wdata),
      .sub_wstrb   (sub_wstrb),
      .sub_wlast   (sub_wlast),
      // subordinate ports: B
      .sub_bvalid  (sub_bvalid),
      .sub_bready  (sub_bready),
      .sub_bid     (sub_bid),
      .sub_bresp   (sub_bresp),
      // subordinate ports: AR
      .sub_arvalid (sub_arvalid),
      .sub_arready (sub_arready),
      .sub_arid    (sub_arid),
      .sub_araddr  (sub_araddr),
      .sub_arlen   (sub_arlen),
      .sub_arsize  (sub_arsize),
      .sub_arburst (sub_arburst),
      .sub_arlock  (sub_arlock),
      .sub_arcache (sub_arcache),
      .sub_arprot  (sub_arprot),
      .sub_arqos   (sub_arqos),
      .sub_arregion(sub_arregion),
      .sub_aruser  (sub_aruser),
      // subordinate ports: R
      .sub_rvalid  (sub_rvalid),
      .sub_rready  (sub_rready),
      .sub_rid     (sub_rid),
      .sub_rdata   (sub_rdata),
      .sub_rresp   (sub_rresp),
      .sub_rlast   (sub_rlast),
      // APB4 register interface
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .pready      (pready),
      .prdata      (prdata),
      .pslverr     (pslverr),
      // interrupt
      .irq         (irq),

      // exclusive monitor events
      .top_excl_evt_o(top_excl_evt)
  );

  // ------------------------------------------------------------------------------------------
  // Observation of the fabric-internal points of the performance monitor and the trace (their
  // unit pages, "Observation points", "Events and observation points"): hierarchical
  // references to the named wires of hk_xbar, never to the units' own state. The AX payload
  // fields are unpacked with the testbench's own copy of the packing of the architecture
  // specification, "Fabric channels" (least significant field first).
  // ------------------------------------------------------------------------------------------
  localparam integer SXW = HK_SUB_IDX_W;
  localparam integer AX_LEN_LSB = AW;
  localparam integer AX_SIZE_LSB = AX_LEN_LSB + 8;
  localparam integer AX_BURST_LSB = AX_SIZE_LSB + 3;
  localparam integer AX_QOS_LSB = AX_BURST_LSB + 2 + 1 + 4 + 3;  // after lock, cache, prot
  localparam integer AX_MID_LSB = AX_QOS_LSB + 4 + 4 + 6 + UW;  // after qos, region, atop, user
  localparam integer AX_W = AX_MID_LSB + MIW;

  hk_obs_if u_obs_if (
      .aclk   (aclk),
      .aresetn(aresetn)
  );

  for (genvar k = 0; k < 8; k++) begin : g_obs_mgr
    if (k < NM) begin : g_on
      assign u_obs_if.m_awvalid[k] = u_dut.g_mgr[k].mgc_awvalid;
      assign u_obs_if.m_awready[k] = u_dut.g_mgr[k].mgc_awready;
      assign u_obs_if.m_awid[k] = 16'(u_dut.g_mgr[k].mgc_awid);
      assign u_obs_if.m_awaddr[k] = 64'(u_dut.g_mgr[k].mgc_awaddr);
      assign u_obs_if.m_awlen[k] = u_dut.g_mgr[k].mgc_awlen;
      assign u_obs_if.m_awqos[k] = u_dut.g_mgr[k].mgc_awqos;
      assign u_obs_if.m_awatop[k] = u_dut.g_mgr[k].mgc_awatop;
      assign u_obs_if.m_wvalid[k] = u_dut.g_mgr[k].mgc_wvalid;
      assign u_obs_if.m_wready[k] = u_dut.g_mgr[k].mgc_wready;
      assign u_obs_if.m_bvalid[k] = u_dut.g_mgr[k].mgc_bvalid;
      assign u_obs_if.m_bready[k] = u_dut.g_mgr[k].mgc_bready;
      assign u_obs_if.m_bid[k] = 16'(u_dut.g_mgr[k].mgc_bid);
      assign u_obs_if.m_bresp[k] = u_dut.g_mgr[k].mgc_bresp;
      assign u_obs_if.m_arvalid[k] = u_dut.g_mgr[k].mgc_arvalid;
      assign u_obs_if.m_arready[k] = u_dut.g_mgr[k].mgc_arready;
      assign u_obs_if.m_arid[k] = 16'(u_dut.g_mgr[k].mgc_arid);
      assign u_obs_if.m_araddr[k] = 64'(u_dut.g_mgr[k].mgc_araddr);
      assign u_obs_if.m_arlen[k] = u_dut.g_mgr[k].mgc_arlen;
      assign u_obs_if.m_arqos[k] = u_dut.g_mgr[k].mgc_arqos;
      assign u_obs_if.m_rvalid[k] = u_dut.g_mgr[k].mgc_rvalid;
      assign u_obs_if.m_rready[k] = u_dut.g_mgr[k].mgc_rready;
      assign u_obs_if.m_rid[k] = 16'(u_dut.g_mgr[k].mgc_rid);
      assign u_obs_if.m_rresp[k] = u_dut.g_mgr[k].mgc_rresp;
      assign u_obs_if.m_rlast[k] = u_dut.g_mgr[k].mgc_rlast;
      assign u_obs_if.x_awvalid[k] = u_dut.top_aw_valid[k];
      assign u_obs_if.x_awready[k] = u_dut.top_aw_ready[k];
      assign u_obs_if.x_awsub[k] = 4'(u_dut.top_aw_sub[k*SXW+:SXW]);
      assign u_obs_if.x_awaddr[k] = 64'(u_dut.top_aw_payload[k*AX_W+:AW]);
      assign u_obs_if.x_awlen[k] = u_dut.top_aw_payload[k*AX_W+AX_LEN_LSB+:8];
      assign u_obs_if.x_awsize[k] = u_dut.top_aw_payload[k*AX_W+AX_SIZE_LSB+:3];
      assign u_obs_if.x_awburst[k] = u_dut.top_aw_payload[k*AX_W+AX_BURST_LSB+:2];
      assign u_obs_if.x_awmid[k] = 16'(u_dut.top_aw_payload[k*AX_W+AX_MID_LSB+:MIW]);
      assign u_obs_if.x_arvalid[k] = u_dut.top_ar_valid[k];
      assign u_obs_if.x_arready[k] = u_dut.top_ar_ready[k];
      assign u_obs_if.x_arsub[k] = 4'(u_dut.top_ar_sub[k*SXW+:SXW]);
      assign u_obs_if.x_araddr[k] = 64'(u_dut.top_ar_payload[k*AX_W+:AW]);
      assign u_obs_if.x_arlen[k] = u_dut.top_ar_payload[k*AX_W+AX_LEN_LSB+:8];
      assign u_obs_if.x_arsize[k] = u_dut.top_ar_payload[k*AX_W+AX_SIZE_LSB+:3];
      assign u_obs_if.x_arburst[k] = u_dut.top_ar_payload[k*AX_W+AX_BURST_LSB+:2];
      assign u_obs_if.x_armid[k] = 16'(u_dut.top_ar_payload[k*AX_W+AX_MID_LSB+:MIW]);
      assign u_obs_if.d_awvalid[k] = u_dut.top_derr_valid[2*k+1];
      assign u_obs_if.d_awaddr[k] = 64'(u_dut.top_derr_addr[(2*k+1)*AW+:AW]);
      assign u_obs_if.d_awid[k] = 16'(u_dut.top_derr_id[(2*k+1)*MIW+:MIW]);
      assign u_obs_if.d_arvalid[k] = u_dut.top_derr_valid[2*k];
      assign u_obs_if.d_araddr[k] = 64'(u_dut.top_derr_addr[(2*k)*AW+:AW]);
      assign u_obs_if.d_arid[k] = 16'(u_dut.top_derr_id[(2*k)*MIW+:MIW]);
      assign u_obs_if.q_awvalid[k] = u_dut.g_mgr[k].qsg_awvalid;
      assign u_obs_if.q_awready[k] = u_dut.g_mgr[k].qsg_awready;
      assign u_obs_if.q_arvalid[k] = u_dut.g_mgr[k].qsg_arvalid;
      assign u_obs_if.q_arready[k] = u_dut.g_mgr[k].qsg_arready;
      assign u_obs_if.rd_stall_full[k] = u_dut.g_mgr[k].u_mgr_node.rd_stall_full_o;
      assign u_obs_if.rd_stall_dest[k] = u_dut.g_mgr[k].u_mgr_node.rd_stall_dest_o;
      assign u_obs_if.rd_stall_space[k] = u_dut.g_mgr[k].u_mgr_node.rd_stall_space_o;
      assign u_obs_if.wr_stall_full[k] = u_dut.g_mgr[k].u_mgr_node.wr_stall_full_o;
    end else begin : g_off
      assign u_obs_if.m_awvalid[k] = 1'b0;
      assign u_obs_if.m_awready[k] = 1'b0;
      assign u_obs_if.m_awid[k] = '0;
      assign u_obs_if.m_awaddr[k] = '0;
      assign u_obs_if.m_awlen[k] = '0;
      assign u_obs_if.m_awqos[k] = '0;
      assign u_obs_if.m_awatop[k] = '0;
      assign u_obs_if.m_wvalid[k] = 1'b0;
      assign u_obs_if.m_wready[k] = 1'b0;
      assign u_obs_if.m_bvalid[k] = 1'b0;
      assign u_obs_if.m_bready[k] = 1'b0;
      assign u_obs_if.m_bid[k] = '0;
      assign u_obs_if.m_bresp[k] = '0;
      assign u_obs_if.m_arvalid[k] = 1'b0;
      assign u_obs_if.m_arready[k] = 1'b0;
      assign u_obs_if.m_arid[k] = '0;
      assign u_obs_if.m_araddr[k] = '0;
      assign u_obs_if.m_arlen[k] = '0;
      assign u_obs_if.m_arqos[k] = '0;
      assign u_obs_if.m_rvalid[k] = 1'b0;
      assign u_obs_if.m_rready[k] = 1'b0;
      assign u_obs_if.m_rid[k] = '0;
      assign u_obs_if.m_rresp[k] = '0;
      assign u_obs_if.m_rlast[k] = 1'b0;
      assign u_obs_if.x_awvalid[k] = 1'b0;
      assign u_obs_if.x_awready[k] = 1'b0;
      assign u_obs_if.x_awsub[k] = '0;
      assign u_obs_if.x_awaddr[k] = '0;
      assign u_obs_if.x_awlen[k] = '0;
      assign u_obs_if.x_awsize[k] = '0;
      assign u_obs_if.x_awburst[k] = '0;
      assign u_obs_if.x_awmid[k] = '0;
      assign u_obs_if.x_arvalid[k] = 1'b0;
      assign u_obs_if.x_arready[k] = 1'b0;
      assign u_obs_if.x_arsub[k] = '0;
      assign u_obs_if.x_araddr[k] = '0;
      assign u_obs_if.x_arlen[k] = '0;
      assign u_obs_if.x_arsize[k] = '0;
      assign u_obs_if.x_arburst[k] = '0;
      assign u_obs_if.x_armid[k] = '0;
      assign u_obs_if.d_awvalid[k] = 1'b0;
      assign u_obs_if.d_awaddr[k] = '0;
      assign u_obs_if.d_awid[k] = '0;
      assign u_obs_if.d_arvalid[k] = 1'b0;
      assign u_obs_if.d_araddr[k] = '0;
      assign u_obs_if.d_arid[k] = '0;
      assign u_obs_if.q_awvalid[k] = 1'b0;
      assign u_obs_if.q_awready[k] = 1'b0;
      assign u_obs_if.q_arvalid[k] = 1'b0;
      assign u_obs_if.q_arready[k] = 1'b0;
      assign u_obs_if.rd_stall_full[k] = 1'b0;
      assign u_obs_if.rd_stall_dest[k] = 1'b0;
      assign u_obs_if.rd_stall_space[k] = 1'b0;
      assign u_obs_if.wr_stall_full[k] = 1'b0;
    end
  end

  for (genvar k = 0; k < 8; k++) begin : g_obs_sub
    if (k < NS) begin : g_on
      assign u_obs_if.s_awvalid[k] = u_dut.top_sub_aw_valid[k];
      assign u_obs_if.s_awready[k] = u_dut.top_sub_aw_ready[k];
      assign u_obs_if.s_awid[k] = 16'(u_dut.top_sub_aw_id[k*SIW+:SIW]);
      assign u_obs_if.s_awaddr[k] = 64'(u_dut.top_sub_aw_payload[k*AX_W+:AW]);
      assign u_obs_if.s_awlen[k] = u_dut.top_sub_aw_payload[k*AX_W+AX_LEN_LSB+:8];
      assign u_obs_if.s_awqos[k] = u_dut.top_sub_aw_payload[k*AX_W+AX_QOS_LSB+:4];
      assign u_obs_if.s_wvalid[k] = u_dut.top_sub_w_valid[k];
      assign u_obs_if.s_wready[k] = u_dut.top_sub_w_ready[k];
      assign u_obs_if.s_arvalid[k] = u_dut.top_sub_ar_valid[k];
      assign u_obs_if.s_arready[k] = u_dut.top_sub_ar_ready[k];
      assign u_obs_if.s_arid[k] = 16'(u_dut.top_sub_ar_id[k*SIW+:SIW]);
      assign u_obs_if.s_araddr[k] = 64'(u_dut.top_sub_ar_payload[k*AX_W+:AW]);
      assign u_obs_if.s_arlen[k] = u_dut.top_sub_ar_payload[k*AX_W+AX_LEN_LSB+:8];
      assign u_obs_if.s_arqos[k] = u_dut.top_sub_ar_payload[k*AX_W+AX_QOS_LSB+:4];
      assign u_obs_if.s_rvalid[k] = u_dut.top_sub_r_valid[k];
      assign u_obs_if.s_rready[k] = u_dut.top_sub_r_ready[k];
    end else begin : g_off
      assign u_obs_if.s_awvalid[k] = 1'b0;
      assign u_obs_if.s_awready[k] = 1'b0;
      assign u_obs_if.s_awid[k] = '0;
      assign u_obs_if.s_awaddr[k] = '0;
      assign u_obs_if.s_awlen[k] = '0;
      assign u_obs_if.s_awqos[k] = '0;
      assign u_obs_if.s_wvalid[k] = 1'b0;
      assign u_obs_if.s_wready[k] = 1'b0;
      assign u_obs_if.s_arvalid[k] = 1'b0;
      assign u_obs_if.s_arready[k] = 1'b0;
      assign u_obs_if.s_arid[k] = '0;
      assign u_obs_if.s_araddr[k] = '0;
      assign u_obs_if.s_arlen[k] = '0;
      assign u_obs_if.s_arqos[k] = '0;
      assign u_obs_if.s_rvalid[k] = 1'b0;
      assign u_obs_if.s_rready[k] = 1'b0;
    end
  end

  // Arbiter exports of the request crossbar (performance monitor page, "Exports added to other
  // units"), index 2s (AW of s) or 2s + 1 (AR of s), bit m per fabric manager (the request
  // crossbar serves NFM = NUM_MGR + 1 of them, the debug manager last).
  for (genvar a = 0; a < 16; a++) begin : g_obs_arb
    if (a < 2 * NS) begin : g_on
      assign u_obs_if.arb_req[a] = 9'(u_dut.u_xbar_req.arb_evt_req_o[a*NFM+:NFM]);
      assign u_obs_if.arb_take[a] = 9'(u_dut.u_xbar_req.arb_evt_take_o[a*NFM+:NFM]);
      assign u_obs_if.arb_lvl1[a] = u_dut.u_xbar_req.arb_evt_lvl1_o[a];
      assign u_obs_if.arb_owner[a] = 9'(u_dut.u_xbar_req.arb_evt_owner_o[a*NFM+:NFM]);
      assign u_obs_if.arb_reserved[a] = u_dut.u_xbar_req.arb_evt_reserved_o[a];
    end else begin : g_off
      assign u_obs_if.arb_req[a] = '0;
      assign u_obs_if.arb_take[a] = '0;
      assign u_obs_if.arb_lvl1[a] = 1'b0;
      assign u_obs_if.arb_owner[a] = '0;
      assign u_obs_if.arb_reserved[a] = 1'b0;
    end
  end
  // The request crossbar's input handshakes of every fabric manager (the debug manager last).
  for (genvar k = 0; k < 9; k++) begin : g_obs_fab_req
    if (k < NFM) begin : g_on
      assign u_obs_if.f_awvalid[k] = u_dut.top_aw_valid[k];
      assign u_obs_if.f_awready[k] = u_dut.top_aw_ready[k];
      assign u_obs_if.f_awsub[k]   = 4'(u_dut.top_aw_sub[k*SXW+:SXW]);
      assign u_obs_if.f_arvalid[k] = u_dut.top_ar_valid[k];
      assign u_obs_if.f_arready[k] = u_dut.top_ar_ready[k];
      assign u_obs_if.f_arsub[k]   = 4'(u_dut.top_ar_sub[k*SXW+:SXW]);
    end else begin : g_off
      assign u_obs_if.f_awvalid[k] = 1'b0;
      assign u_obs_if.f_awready[k] = 1'b0;
      assign u_obs_if.f_awsub[k]   = '0;
      assign u_obs_if.f_arvalid[k] = 1'b0;
      assign u_obs_if.f_arready[k] = 1'b0;
      assign u_obs_if.f_arsub[k]   = '0;
    end
  end
  for (genvar s = 0; s < 8; s++) begin : g_obs_wow
    if (s < NS) begin : g_on
      assign u_obs_if.wow[s] = 9'(u_dut.u_xbar_req.w_order_wait_o[s*NFM+:NFM]);
    end else begin : g_off
      assign u_obs_if.wow[s] = '0;
    end
  end

  assign u_obs_if.time_base = u_dut.top_time;
  assign u_obs_if.rb_req = u_dut.top_rb_req;
  assign u_obs_if.rb_write = u_dut.top_rb_write;
  assign u_obs_if.rb_addr = u_dut.top_rb_addr;
  assign u_obs_if.rb_wdata = u_dut.top_rb_wdata;
  assign u_obs_if.rb_strb = u_dut.top_rb_strb;
  assign u_obs_if.rb_ack_perf = u_dut.top_rb_ack_perf;
  assign u_obs_if.rb_err_perf = u_dut.top_rb_err_perf;
  assign u_obs_if.rb_ack_trace = u_dut.top_rb_ack_trace;
  assign u_obs_if.rb_err_trace = u_dut.top_rb_err_trace;
  assign u_obs_if.irq_perf = u_dut.top_irq_evt[5];
  assign u_obs_if.irq_trace = u_dut.top_irq_evt[6];
  // The trace's trigger inputs (from the fault log and the performance monitor's counter
  // threshold trigger): a test's request
  // (hk_dv_cfg::trig_pulse_req) drives a one-cycle pulse on the top-level wire in their place,
  // from a falling edge of aclk to the next one.
  assign u_obs_if.trig_fault = u_dut.u_trace.trig_fault_i;
  assign u_obs_if.trig_perf = u_dut.u_trace.trig_perf_i;
  initial hk_dv_cfg::trig_drive_ok = 1'b1;
  always @(negedge aclk) begin : p_trig_pulse
    if (hk_dv_cfg::trig_pulse_req[0]) begin
      force u_dut.top_trig_fault = 1'b1;
      @(negedge aclk);
      release u_dut.top_trig_fault;
      hk_dv_cfg::trig_pulse_req[0] = 1'b0;
    end else if (hk_dv_cfg::trig_pulse_req[1]) begin
      force u_dut.top_trig_perf = 1'b1;
      @(negedge aclk);
      release u_dut.top_trig_perf;
      hk_dv_cfg::trig_pulse_req[1] = 1'b0;
    end
  end

  initial begin
    hk_dv_cfg::obs_vif = u_obs_if;
    vif_count = vif_count + 1;
  end

  // ------------------------------------------------------------------------------------------
  // Configuration hand-over
  // ------------------------------------------------------------------------------------------
  function automatic void fill_cfg();
`ifdef HK_CFG_SMARTNIC_MAIN
    hk_dv_cfg::cfg_name = "smartnic_main";
`else
    hk_dv_cfg::cfg_name = "bringup_min";
`endif
    hk_dv_cfg::num_mgr = HK_NUM_MGR;
    hk_dv_cfg::num_sub = HK_NUM_SUB;
    hk_dv_cfg::addr_w = HK_ADDR_W;
    hk_dv_cfg::data_w = HK_DATA_W;
    hk_dv_cfg::user_w = HK_USER_W;
    hk_dv_cfg::mgr_id_w = HK_MGR_ID_W;
    hk_dv_cfg::rid_w = HK_RID_W;
    // Fabric managers, manager index and fabric ID widths as the architecture specification
    // derives them ("Fabric managers", "IDs"); the top level's derivation must agree.
    hk_dv_cfg::num_fmgr = HK_NUM_MGR + 1;
    hk_dv_cfg::dbg_idx = HK_NUM_MGR;
    hk_dv_cfg::mgr_idx_w = $clog2(hk_dv_cfg::num_fmgr);
    hk_dv_cfg::sub_idx_w = HK_SUB_IDX_W;
    hk_dv_cfg::fid_w = hk_dv_cfg::mgr_idx_w + 1 + HK_RID_W;
    if (hk_dv_cfg::mgr_idx_w != HK_MGR_IDX_W || hk_dv_cfg::fid_w != HK_FID_W) begin
      $fatal(1, "hk_tb_top: MGR_IDX_W %0d / FID_W %0d of hk_cfg.vh, the specification's %0d / %0d",
             HK_MGR_IDX_W, HK_FID_W, hk_dv_cfg::mgr_idx_w, hk_dv_cfg::fid_w);
    end
    hk_dv_cfg::max_out_rd = HK_MAX_OUT_RD;
    hk_dv_cfg::max_out_wr = HK_MAX_OUT_WR;
    hk_dv_cfg::w_order_depth = HK_W_ORDER_DEPTH;
    hk_dv_cfg::wgate_depth = HK_WGATE_DEPTH;
    hk_dv_cfg::derr_log_depth = HK_FAULT_LOG_DEPTH;
    hk_dv_cfg::arb_slots = HK_ARB_SLOTS;
    hk_dv_cfg::fw_regions = HK_FW_REGIONS;
    hk_dv_cfg::fw_reset_allow = HK_FW_RESET_ALLOW != 0;
    hk_dv_cfg::fault_log_depth = HK_FAULT_LOG_DEPTH;
    hk_dv_cfg::mgr_slice = HK_MGR_SLICE;
    hk_dv_cfg::sub_slice = HK_SUB_SLICE;
    for (int k = 0; k < NM; k++) begin
      hk_dv_cfg::mgr_port_data_w[k] = 32'(HK_MGR_PORT_DATA_W[PORT_W_BITS*k+:PORT_W_BITS]);
      hk_dv_cfg::mgr_port_async[k]  = HK_MGR_PORT_ASYNC[k];
    end
    // The debug manager, fabric manager NUM_MGR, is at the fabric width on the fabric clock.
    hk_dv_cfg::mgr_port_data_w[NM] = HK_DATA_W;
    hk_dv_cfg::mgr_port_async[NM]  = 1'b0;
    for (int k = 0; k < NS; k++) begin
      hk_dv_cfg::sub_port_data_w[k] = 32'(HK_SUB_PORT_DATA_W[PORT_W_BITS*k+:PORT_W_BITS]);
      hk_dv_cfg::sub_port_async[k]  = HK_SUB_PORT_ASYNC[k];
    end
    hk_dv_clk::pclk_gen = PCLK_GEN;
    fill_exatom_cfg();
    hk_dv_clk::plan();
    hk_dv_cfg::num_rules = HK_NUM_RULES;
    for (int k = 0; k < HK_NUM_RULES; k++) begin
      hk_dv_cfg::rule_base[k] = 64'(HK_RULE_BASE[AW*k+:AW]);
      hk_dv_cfg::rule_mask[k] = 64'(HK_RULE_MASK[AW*k+:AW]);
      hk_dv_cfg::rule_sub[k] = 32'(HK_RULE_SUB[4*k+:4]);
      hk_dv_cfg::rule_region[k] = HK_RULE_REGION[4*k+:4];
    end
  endfunction

  // Exclusive and atomic configuration values (the configuration files): the top level places
  // the exclusive monitor and the atomic engine in front of every subordinate that lacks them.
  function automatic void fill_exatom_cfg();
    hk_dv_cfg::excl_monitors = HK_EXCL_MONITORS;
    hk_dv_cfg::fabric_exatom = 1'b1;
    for (int k = 0; k < NS; k++) begin
      hk_dv_cfg::sub_native_excl[k]   = HK_SUB_NATIVE_EXCL[k];
      hk_dv_cfg::sub_native_atomic[k] = HK_SUB_NATIVE_ATOMIC[k];
      hk_dv_cfg::sub_excl_none[k]     = HK_SUB_EXCL_NONE[k];
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Cycle counter, irq sample, watchdog
  // ------------------------------------------------------------------------------------------
  hk_test_base test;
  string test_name = "";

  function automatic void finish_run(input int unsigned n_errors);
    $display("HK_RESULT cycles %0d", hk_tb_cycle);
    if (n_errors == 0) begin
      $display("HK_TEST %s PASSED", test_name);
    end else begin
      $display("HK_TEST %s FAILED (%0d errors)", test_name, n_errors);
    end
    $finish;
  endfunction

  initial begin : p_cycle
    hk_tb_cycle = 0;
    hk_dv_cfg::cycle_q = 0;
    forever begin
      @(negedge aclk);
      hk_tb_cycle = hk_tb_cycle + 1;
      hk_dv_cfg::cycle_q = hk_tb_cycle;
      hk_dv_cfg::irq_q = (irq === 1'b1);
      if (hk_dv_cfg::max_cycles != 0 && hk_tb_cycle >= hk_dv_cfg::max_cycles) begin
        $error("watchdog: test %s did not finish within %0d cycles (+HK_MAX_CYCLES)", test_name,
               hk_dv_cfg::max_cycles);
        if (test != null) test.report_hang();
        finish_run((test != null) ? test.errors() + 1 : 1);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Test selection and run
  // ------------------------------------------------------------------------------------------
  initial begin : p_main
    int unsigned seed;
    longint unsigned max_cycles;
    fill_cfg();
    if (!$value$plusargs("HK_TEST=%s", test_name)) begin
      test_name = "none";
      $error("no test selected: give +HK_TEST=<name>; tests: %s", hk_test_registry::names());
      finish_run(1);
    end
    if (!$value$plusargs("HK_SEED=%d", seed)) seed = 1;
    // The taps of the firewalls and the fault log announce themselves at time 0: the design has
    // the firewall when every subordinate node has one and the register block has the log.
    #0.001;
    hk_dv_cfg::has_fw = hk_fw_probe::n_fw_taps != 0 || hk_fw_probe::n_flog_taps != 0;
    if (hk_dv_cfg::has_fw && (hk_fw_probe::n_fw_taps != NS || hk_fw_probe::n_flog_taps != 1)) begin
      $error("%0d firewall taps for %0d subordinates, %0d fault-log taps", hk_fw_probe::n_fw_taps,
             NS, hk_fw_probe::n_flog_taps);
      finish_run(1);
    end
    hk_dv_cfg::test_name = test_name;
    hk_dv_cfg::seed = seed;
    void'($urandom(seed));
    wait (vif_count == NM + NS + 3);
    test = hk_test_registry::create(test_name);
    if (test == null) begin
      $error("unknown test %s; tests: %s", test_name, hk_test_registry::names());
      finish_run(1);
    end
    max_cycles = test.max_cycles;
    if ($value$plusargs("HK_MAX_CYCLES=%d", max_cycles)) begin
      $display("HK_INFO watchdog limit %0d cycles from +HK_MAX_CYCLES", max_cycles);
    end
    hk_dv_cfg::max_cycles = max_cycles;
    $display("HK_INFO test %s seed %0d watchdog %0d cycles", test_name, seed, max_cycles);
    $display("HK_INFO %s", hk_dv_cfg::sprint());
    $display("HK_INFO %s", hk_dv_clk::sprint());
    test.run();
    finish_run(test.errors());
  end
endmodule
