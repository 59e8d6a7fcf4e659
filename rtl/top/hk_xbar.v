// hk_xbar: Hickory-AXI top level. AXI4 crossbar with AXI5 atomics (AWATOP) for HK_NUM_MGR
// manager ports and HK_NUM_SUB subordinate ports, configured by hk_cfg.vh.
// Structure: per manager port hk_mgr_conv (clock, then width conversion) and hk_mgr_node
// (slices, decoders, ID remappers, reorder buffers, W routing, decode-error responder), then
// the debug manager hk_dbg_mgr and its hk_mgr_node (fabric manager HK_DBG_IDX); the request
// crossbar hk_xbar_req (per-subordinate AW/AR arbitration over the fabric managers, W-order
// FIFOs) and the response crossbar hk_xbar_resp (per-manager B/R arbitration); per subordinate port
// hk_sub_node (atomic engine, exclusive monitor, slices) and hk_sub_conv (width, then clock);
// the register block hk_regs on aclk behind the APB clock converter hk_apb_cdc.
// Latency with full slices, no contention, synchronous ports at the fabric width (fabric
// cycles from the port handshake): AW/AR manager port to subordinate port 3; R and B
// subordinate port to manager port 3 (the reorder units' input slice); W 3. A converter on the
// path adds its own cycles (doc/units/wconv.rst, doc/units/cdc.rst).
// Handshakes: AXI4 valid/ready on every port; APB4 with wait states (hk_apb_cdc holds PREADY
// low while a transfer crosses to the register block).
// Clocks: aclk runs the fabric and every synchronous port; mgr_aclk/sub_aclk (and their
// resets) serve asynchronous ports only; pclk is asynchronous to aclk. Data vectors
// concatenate the ports' own widths (HK_MGR_PORT_DATA_W / HK_SUB_PORT_DATA_W), port 0 least
// significant. Non-ANSI port declarations: the port widths come from the configuration.

`default_nettype none

module hk_xbar (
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
    irq,
    top_excl_evt_o
);

  `include "hk_cfg.vh"
  `include "hk_axi_defs.vh"

  // Names that hk_fabric.vh expects.
  localparam integer ADDR_W = HK_ADDR_W;
  localparam integer DATA_W = HK_DATA_W;
  localparam integer USER_W = HK_USER_W;
  localparam integer MGR_ID_W = HK_MGR_ID_W;
  `include "hk_fabric.vh"
  // Names that hk_arb.vh and hk_fw.vh expect: the arbiters and firewalls serve the fabric
  // managers (the manager ports and the debug manager).
  localparam integer NUM_MGR = HK_NUM_FMGR;
  localparam integer ARB_SLOTS = HK_ARB_SLOTS;
  `include "hk_arb.vh"
  `include "hk_qos.vh"
  // Interrupt bit positions and register-bus block ranges.
  // Names that hk_fw.vh expects (NUM_MGR, ADDR_W, MGR_ID_W above).
  localparam integer FW_REGIONS = HK_FW_REGIONS;
  `include "hk_fw.vh"
  `include "hk_regs.vh"

  localparam [31:0] DATA_W_U = HK_DATA_W;
  localparam integer NM = HK_NUM_MGR;  // manager ports
  localparam integer NFM = HK_NUM_FMGR;  // fabric managers: the manager ports, then the debug one
  localparam integer DBG = HK_DBG_IDX;  // fabric manager index of the debug manager
  localparam integer NS = HK_NUM_SUB;
  localparam integer MIW = HK_MGR_ID_W;
  localparam integer FIW = HK_FID_W;
  localparam integer RIW = HK_RID_W;
  localparam integer SIW = HK_SUB_IDX_W;

  // Bit offset of port n in the concatenated data vectors: the sum of the widths of ports
  // 0..n-1 (16-bit width fields, port 0 least significant).
  function [31:0] mgr_data_lsb;
    input [31:0] n;
    reg [31:0] k;
    begin
      mgr_data_lsb = 32'd0;
      for (k = 32'd0; k < n; k = k + 32'd1) begin
        mgr_data_lsb = mgr_data_lsb + {16'd0, HK_MGR_PORT_DATA_W[16*k+:16]};
      end
    end
  endfunction

  function [31:0] sub_data_lsb;
    input [31:0] n;
    reg [31:0] k;
    begin
      sub_data_lsb = 32'd0;
      for (k = 32'd0; k < n; k = k + 32'd1) begin
        sub_data_lsb = sub_data_lsb + {16'd0, HK_SUB_PORT_DATA_W[16*k+:16]};
      end
    end
  endfunction

  localparam [31:0] MGR_DATA_SUM = mgr_data_lsb(NM);

  // Manager node of the debug manager (fabric manager DBG): the debug manager issues one
  // transaction at a time of at most 16 beats at the fabric width (debug manager page,
  // "Transfer"). Two reads and two writes in flight, and a read reorder buffer of 32 beats
  // (two 16-beat bursts), are the node's smallest sizes that cover such a burst with a second
  // one issued behind it.
  localparam integer DBG_MAX_OUT_RD = 2;
  localparam integer DBG_MAX_OUT_WR = 2;
  localparam integer DBG_ROB_RD_BEATS = 32;
  // No W buffer: the debug manager has no W throughput target, and its W beats come from its
  // registers one burst at a time.
  localparam integer DBG_W_BUF_DEPTH = 0;
  // Transactions of one direction in flight at a subordinate: every manager port's, plus the
  // debug manager's.
  localparam integer SUB_OUT_MAX = NM * HK_MAX_OUT_WR + DBG_MAX_OUT_WR;
  localparam [31:0] SUB_DATA_SUM = sub_data_lsb(NS);

  // ---------------------------------------------------------------------------------------
  // Clocks and resets
  input wire aclk;  // fabric clock
  input wire aresetn;  // fabric reset, active low, asynchronous assertion
  (* maybe_unused *)
  input wire [NM-1:0] mgr_aclk;  // manager port clocks (asynchronous ports only)
  (* maybe_unused *)
  input wire [NM-1:0] mgr_aresetn;  // manager port resets (asynchronous ports only)
  (* maybe_unused *)
  input wire [NS-1:0] sub_aclk;  // subordinate port clocks (asynchronous ports only)
  (* maybe_unused *)
  input wire [NS-1:0] sub_aresetn;  // subordinate port resets (asynchronous ports only)
  input wire pclk;  // APB clock
  input wire presetn;  // APB reset, active low

  // ---------------------------------------------------------------------------------------
  // Manager ports (AXI subordinate interfaces)
  // AW
  input wire [NM-1:0] mgr_awvalid;
  output wire [NM-1:0] mgr_awready;
  input wire [NM*MIW-1:0] mgr_awid;
  input wire [NM*ADDR_W-1:0] mgr_awaddr;
  input wire [NM*HK_LEN_W-1:0] mgr_awlen;
  input wire [NM*HK_SIZE_W-1:0] mgr_awsize;
  input wire [NM*HK_BURST_W-1:0] mgr_awburst;
  input wire [NM*HK_LOCK_W-1:0] mgr_awlock;
  input wire [NM*HK_CACHE_W-1:0] mgr_awcache;
  input wire [NM*HK_PROT_W-1:0] mgr_awprot;
  input wire [NM*HK_QOS_W-1:0] mgr_awqos;
  input wire [NM*USER_W-1:0] mgr_awuser;
  input wire [NM*HK_ATOP_W-1:0] mgr_awatop;
  // W
  input wire [NM-1:0] mgr_wvalid;
  output wire [NM-1:0] mgr_wready;
  input wire [MGR_DATA_SUM-1:0] mgr_wdata;
  input wire [MGR_DATA_SUM/8-1:0] mgr_wstrb;
  input wire [NM-1:0] mgr_wlast;
  // B
  output wire [NM-1:0] mgr_bvalid;
  input wire [NM-1:0] mgr_bready;
  output wire [NM*MIW-1:0] mgr_bid;
  output wire [NM*HK_RESP_W-1:0] mgr_bresp;
  // AR
  input wire [NM-1:0] mgr_arvalid;
  output wire [NM-1:0] mgr_arready;
  input wire [NM*MIW-1:0] mgr_arid;
  input wire [NM*ADDR_W-1:0] mgr_araddr;
  input wire [NM*HK_LEN_W-1:0] mgr_arlen;
  input wire [NM*HK_SIZE_W-1:0] mgr_arsize;
  input wire [NM*HK_BURST_W-1:0] mgr_arburst;
  input wire [NM*HK_LOCK_W-1:0] mgr_arlock;
  input wire [NM*HK_CACHE_W-1:0] mgr_arcache;
  input wire [NM*HK_PROT_W-1:0] mgr_arprot;
  input wire [NM*HK_QOS_W-1:0] mgr_arqos;
  input wire [NM*USER_W-1:0] mgr_aruser;
  // R
  output wire [NM-1:0] mgr_rvalid;
  input wire [NM-1:0] mgr_rready;
  output wire [NM*MIW-1:0] mgr_rid;
  output wire [MGR_DATA_SUM-1:0] mgr_rdata;
  output wire [NM*HK_RESP_W-1:0] mgr_rresp;
  output wire [NM-1:0] mgr_rlast;

  // ---------------------------------------------------------------------------------------
  // Subordinate ports (AXI manager interfaces); IDs are fabric IDs {manager index, write-table
  // bit, rid}
  // AW
  output wire [NS-1:0] sub_awvalid;
  input wire [NS-1:0] sub_awready;
  output wire [NS*FIW-1:0] sub_awid;
  output wire [NS*ADDR_W-1:0] sub_awaddr;
  output wire [NS*HK_LEN_W-1:0] sub_awlen;
  output wire [NS*HK_SIZE_W-1:0] sub_awsize;
  output wire [NS*HK_BURST_W-1:0] sub_awburst;
  output wire [NS*HK_LOCK_W-1:0] sub_awlock;
  output wire [NS*HK_CACHE_W-1:0] sub_awcache;
  output wire [NS*HK_PROT_W-1:0] sub_awprot;
  output wire [NS*HK_QOS_W-1:0] sub_awqos;
  output wire [NS*HK_REGION_W-1:0] sub_awregion;
  output wire [NS*USER_W-1:0] sub_awuser;
  output wire [NS*HK_ATOP_W-1:0] sub_awatop;
  // W
  output wire [NS-1:0] sub_wvalid;
  input wire [NS-1:0] sub_wready;
  output wire [SUB_DATA_SUM-1:0] sub_wdata;
  output wire [SUB_DATA_SUM/8-1:0] sub_wstrb;
  output wire [NS-1:0] sub_wlast;
  // B
  input wire [NS-1:0] sub_bvalid;
  output wire [NS-1:0] sub_bready;
  input wire [NS*FIW-1:0] sub_bid;
  input wire [NS*HK_RESP_W-1:0] sub_bresp;
  // AR
  output wire [NS-1:0] sub_arvalid;
  input wire [NS-1:0] sub_arready;
  output wire [NS*FIW-1:0] sub_arid;
  output wire [NS*ADDR_W-1:0] sub_araddr;
  output wire [NS*HK_LEN_W-1:0] sub_arlen;
  output wire [NS*HK_SIZE_W-1:0] sub_arsize;
  output wire [NS*HK_BURST_W-1:0] sub_arburst;
  output wire [NS*HK_LOCK_W-1:0] sub_arlock;
  output wire [NS*HK_CACHE_W-1:0] sub_arcache;
  output wire [NS*HK_PROT_W-1:0] sub_arprot;
  output wire [NS*HK_QOS_W-1:0] sub_arqos;
  output wire [NS*HK_REGION_W-1:0] sub_arregion;
  output wire [NS*USER_W-1:0] sub_aruser;
  // R
  input wire [NS-1:0] sub_rvalid;
  output wire [NS-1:0] sub_rready;
  input wire [NS*FIW-1:0] sub_rid;
  input wire [SUB_DATA_SUM-1:0] sub_rdata;
  input wire [NS*HK_RESP_W-1:0] sub_rresp;
  input wire [NS-1:0] sub_rlast;

  // ---------------------------------------------------------------------------------------
  // APB4 register port and interrupt
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [HK_APB_ADDR_W-1:0] paddr;
  input wire [HK_APB_DATA_W-1:0] pwdata;
  input wire [HK_APB_DATA_W/8-1:0] pstrb;
  input wire [HK_PROT_W-1:0] pprot;
  output wire pready;
  output wire [HK_APB_DATA_W-1:0] prdata;
  output wire pslverr;
  output wire irq;  // level, high while an enabled interrupt status bit is set
  // Exclusive monitors: one cycle per fabric manager, a reservation of that manager was lost to
  // another manager (OR over the subordinates), for wait-for-event loops
  output wire [HK_NUM_FMGR-1:0] top_excl_evt_o;

  // ---------------------------------------------------------------------------------------
  // Configuration checks (port widths and clocking are checked by the conversion units).
  generate
    if (NM < 1 || NM > 8) begin : g_bad_num_mgr
      initial begin
        $display("ERROR: hk_xbar: HK_NUM_MGR=%0d outside 1..8", NM);
        $finish;
      end
    end
    if (NS < 1 || NS > 8) begin : g_bad_num_sub
      initial begin
        $display("ERROR: hk_xbar: HK_NUM_SUB=%0d outside 1..8", NS);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Reset synchronizers: asynchronous assertion, release synchronous to each domain (the APB
  // reset serves the pclk side of hk_apb_cdc only).
  wire top_fabric_rst_n;
  wire top_apb_rst_n;

  hk_reset_sync #(
      .STAGES(2)
  ) u_fabric_rst_sync (
      .clk_i (aclk),
      .rst_ni(aresetn),
      .rst_no(top_fabric_rst_n)
  );

  hk_reset_sync #(
      .STAGES(2)
  ) u_apb_rst_sync (
      .clk_i (pclk),
      .rst_ni(presetn),
      .rst_no(top_apb_rst_n)
  );

  // ---------------------------------------------------------------------------------------
  // Time base: fabric cycles since reset, the timestamp of the fault log, the performance
  // monitor and the trace.
  wire [31:0] top_time;

  hk_timestamp #(
      .WIDTH(32)
  ) u_timestamp (
      .clk_i (aclk),
      .rst_ni(top_fabric_rst_n),
      .time_o(top_time)
  );

  // ---------------------------------------------------------------------------------------
  // Fabric streams between the manager nodes and the crossbars (index m: fabric manager m)
  wire [NFM-1:0] top_aw_valid;
  wire [NFM-1:0] top_aw_ready;
  wire [NFM*RIW-1:0] top_aw_rid;
  wire [NFM*SIW-1:0] top_aw_sub;
  wire [NFM*HK_AX_W-1:0] top_aw_payload;
  wire [NFM-1:0] top_w_valid;
  wire [NFM-1:0] top_w_ready;
  wire [NFM*SIW-1:0] top_w_sub;
  wire [NFM*HK_W_W-1:0] top_w_payload;
  wire [NFM-1:0] top_ar_valid;
  wire [NFM-1:0] top_ar_ready;
  wire [NFM*RIW-1:0] top_ar_rid;
  wire [NFM*SIW-1:0] top_ar_sub;
  wire [NFM*HK_AX_W-1:0] top_ar_payload;
  wire [NFM-1:0] top_b_valid;
  wire [NFM-1:0] top_b_ready;
  wire [NFM*RIW-1:0] top_b_rid;
  wire [NFM*HK_RESP_W-1:0] top_b_resp;
  wire [NFM-1:0] top_r_valid;
  wire [NFM-1:0] top_r_ready;
  wire [NFM*(RIW+1)-1:0] top_r_rid;  // {write-table bit, rid}
  wire [NFM*HK_R_W-1:0] top_r_payload;
  wire [NFM-1:0] top_err_b_valid;
  wire [NFM-1:0] top_err_b_ready;
  wire [NFM*RIW-1:0] top_err_b_rid;
  wire [NFM*HK_RESP_W-1:0] top_err_b_resp;
  wire [NFM-1:0] top_err_r_valid;
  wire [NFM-1:0] top_err_r_ready;
  wire [NFM*(RIW+1)-1:0] top_err_r_rid;  // {write-table bit, rid}
  wire [NFM*HK_R_W-1:0] top_err_r_payload;
  wire [2*NFM-1:0] top_derr_valid;
  wire [2*NFM*ADDR_W-1:0] top_derr_addr;
  wire [2*NFM*MIW-1:0] top_derr_id;
  // Responses at each manager node's fabric-side AXI (the mgc_ streams), for the trace: B and
  // R valid, ready (and RLAST), with the manager ID and the response; the trace forms the
  // handshakes.
  wire [NM-1:0] top_trc_b_valid;
  wire [NM-1:0] top_trc_b_ready;
  wire [NM*MIW-1:0] top_trc_b_id;
  wire [NM*HK_RESP_W-1:0] top_trc_b_resp;
  wire [NM-1:0] top_trc_r_valid;
  wire [NM-1:0] top_trc_r_ready;
  wire [NM-1:0] top_trc_r_last;
  wire [NM*MIW-1:0] top_trc_r_id;
  wire [NM*HK_RESP_W-1:0] top_trc_r_resp;
  wire [2*NFM*HK_PROT_W-1:0] top_derr_prot;
  wire [2*NFM*HK_LEN_W-1:0] top_derr_len;
  wire [2*NFM*HK_SIZE_W-1:0] top_derr_size;
  // Record fields of the decode-error events (decode error or 4 KB crossing); a read's AWATOP
  // is 0.
  wire [2*NFM*HK_FLT_CAUSE_W-1:0] top_derr_cause;
  wire [2*NFM*HK_FLT_PROTO_W-1:0] top_derr_proto;
  wire [2*NFM-1:0] top_derr_lock;
  wire [2*NFM*HK_ATOP_W-1:0] top_derr_atop;
  // WLAST-fault events of the fabric managers (one per faulty W burst) and the burst's AWLEN.
  wire [NFM-1:0] top_wflt_valid;
  wire [NFM*HK_LEN_W-1:0] top_wflt_len;
  // Firewalls, per subordinate s: configuration from hk_fw_regs, commit handshake, status.
  wire [NS*HK_FW_CFG_W-1:0] top_fw_cfg;
  wire [NS-1:0] top_fw_commit_req;
  wire [NS-1:0] top_fw_commit_ack;
  wire [NS-1:0] top_fw_pending;
  wire [NS-1:0] top_fw_overlap;
  wire [NS-1:0] top_fw_bad;
  wire top_fw_cfg_evt;
  wire top_fw_lock;
  wire top_fw_secure;
  // Fault events: 2m read / 2m+1 write decode error of fabric manager m (the debug manager's
  // pair is 2 DBG, 2 DBG + 1); 2NFM+2s read / 2NFM+2s+1 write firewall denial at subordinate s;
  // 2NFM+2NS+m WLAST fault of fabric manager m (hk_fault_log's order).
  wire [3*NFM+2*NS-1:0] top_flt_valid;
  wire [(3*NFM+2*NS)*HK_FLT_SRC_W-1:0] top_flt_rec;
  // Performance events of the firewalls: the drains feed the performance monitor; the denial
  // pulses have no consumer (the fault log takes the denials' records).
  (* maybe_unused *)
  wire [NS-1:0] top_unused_fw_aw_deny;
  (* maybe_unused *)
  wire [NS-1:0] top_unused_fw_ar_deny;
  wire [NS-1:0] top_fw_evt_aw_drain;
  // Firewall hold masks, bit s*NFM+m: subordinate s's arbiter grants fabric manager m nothing.
  wire [NS*NFM-1:0] top_fw_hold_aw;
  wire [NS*NFM-1:0] top_fw_hold_ar;
  wire [NS-1:0] top_fw_evt_ar_drain;
  // Exclusive monitor events per subordinate s at [s*NFM +: NFM], ORed into top_excl_evt_o.
  wire [NS*NFM-1:0] top_excl_clr;
  reg [NFM-1:0] top_excl_evt;
  // Idle status per manager node (fabric manager m): no reader (the outstanding-transaction
  // snapshot reads the remappers' totals instead).
  (* maybe_unused *)
  wire [NFM-1:0] top_wr_idle;
  (* maybe_unused *)
  wire [NFM-1:0] top_rd_idle;
  // Stall causes per manager node: inputs of the performance monitor.
  wire [NM-1:0] top_rd_stall_full;
  wire [NM-1:0] top_rd_stall_dest;
  wire [NM-1:0] top_rd_stall_space;
  wire [NM-1:0] top_wr_stall_full;

  // Clock converter status per port (fabric clock): no reader (the outstanding-transaction
  // snapshot does not include the clock converters).
  localparam integer PCW = $clog2(HK_PORT_MAX_OUT + 1);
  (* maybe_unused *)
  wire [NM-1:0] top_unused_mgr_port_down;
  (* maybe_unused *)
  wire [NM*PCW-1:0] top_unused_mgr_port_wr_out;
  (* maybe_unused *)
  wire [NM*PCW-1:0] top_unused_mgr_port_rd_out;
  (* maybe_unused *)
  wire [NS-1:0] top_unused_sub_port_down;
  (* maybe_unused *)
  wire [NS*PCW-1:0] top_unused_sub_port_wr_out;
  (* maybe_unused *)
  wire [NS*PCW-1:0] top_unused_sub_port_rd_out;

  // Arbiter programming (register block to request crossbar) and arbiter events (bit 2s: AW
  // of subordinate s, 2s+1: AR). The performance monitor forms its slot and wait conditions
  // from the request, take, first-level and owner vectors; they are registers inside the
  // arbiters and frames, one cycle after the arbitration they describe.
  wire [NS*HK_ARB_CFG_W-1:0] top_arb_cfg;
  wire [2*NS-1:0] top_arb_swap_req;
  wire [2*NS-1:0] top_arb_swap_ack;
  // Arbitration state and W-order wait for the performance monitor, per fabric manager.
  wire [2*NS*NFM-1:0] top_arb_evt_req;
  wire [2*NS*NFM-1:0] top_arb_evt_take;
  wire [2*NS-1:0] top_arb_evt_lvl1;
  wire [2*NS*NFM-1:0] top_arb_evt_owner;
  wire [2*NS-1:0] top_arb_evt_reserved;
  wire [NS*NFM-1:0] top_w_order_wait;

  // Per-transaction latency per manager at the fabric-side AXI (doc/units/perf.rst,
  // "Transaction latency"); consumed by the trace unit and the performance monitor.
  localparam integer TAG_RD_W = (HK_MAX_OUT_RD > 1) ? $clog2(HK_MAX_OUT_RD) : 1;
  localparam integer TAG_WR_W = (HK_MAX_OUT_WR > 1) ? $clog2(HK_MAX_OUT_WR) : 1;
  wire [NM-1:0] top_lat_rd_valid;
  wire [16*NM-1:0] top_lat_rd_cycles;
  wire [NM-1:0] top_lat_wr_valid;
  wire [16*NM-1:0] top_lat_wr_cycles;

  // Outstanding-transaction snapshot (doc/units/snapshot.rst): every manager node's remapper
  // tables and totals, reorder occupancy and transaction events (index m; entry e of m at
  // m*SNE+e), wires from the nodes' registers into hk_snap.
  localparam integer SNE = 1 << RIW;  // remapper entries per manager and direction
  localparam integer SDW = SIW + 1;  // destination {decode error, subordinate index}
  localparam integer SCW = HK_SNAP_CNT_W;
  localparam integer SBW = HK_SNAP_BEATS_W;
  wire [NFM*SNE-1:0] top_snp_rd_valid;
  wire [NFM*SNE*MIW-1:0] top_snp_rd_id;
  wire [NFM*SNE*SDW-1:0] top_snp_rd_dest;
  wire [NFM*SNE*SCW-1:0] top_snp_rd_cnt;
  wire [NFM*SCW-1:0] top_snp_rd_total;
  wire [NFM*SBW-1:0] top_snp_rd_beats;
  wire [NFM*SNE-1:0] top_snp_wr_valid;
  wire [NFM*SNE*MIW-1:0] top_snp_wr_id;
  wire [NFM*SNE*SDW-1:0] top_snp_wr_dest;
  wire [NFM*SNE*SCW-1:0] top_snp_wr_cnt;
  wire [NFM*SCW-1:0] top_snp_wr_total;
  wire [NFM*SCW-1:0] top_snp_wr_held;
  wire [NFM-1:0] top_snp_rd_acc;
  wire [NFM*TAG_RD_W-1:0] top_snp_rd_acc_tag;
  wire [NFM-1:0] top_snp_rd_cpl;
  wire [NFM*TAG_RD_W-1:0] top_snp_rd_cpl_tag;
  wire [NFM-1:0] top_snp_wr_acc;
  wire [NFM*TAG_WR_W-1:0] top_snp_wr_acc_tag;
  wire [NFM-1:0] top_snp_wr_cpl;
  wire [NFM*TAG_WR_W-1:0] top_snp_wr_cpl_tag;

  // Performance monitor observation vectors (doc/units/perf.rst, "Observation points"):
  // manager m's fabric-side AXI (mgc) and the subordinate nodes' fabric-side request fields.
  wire [NM-1:0] top_pm_ar_valid;
  wire [NM-1:0] top_pm_ar_ready;
  wire [NM*MIW-1:0] top_pm_ar_id;
  wire [NM*HK_QOS_W-1:0] top_pm_ar_qos;
  wire [NM*ADDR_W-1:0] top_pm_ar_addr;
  wire [NM*HK_LEN_W-1:0] top_pm_ar_len;
  wire [NM-1:0] top_pm_r_valid;
  wire [NM-1:0] top_pm_r_ready;
  wire [NM*MIW-1:0] top_pm_r_id;
  wire [NM-1:0] top_pm_aw_valid;
  wire [NM-1:0] top_pm_aw_ready;
  wire [NM*MIW-1:0] top_pm_aw_id;
  wire [NM*HK_QOS_W-1:0] top_pm_aw_qos;
  wire [NM*ADDR_W-1:0] top_pm_aw_addr;
  wire [NM*HK_LEN_W-1:0] top_pm_aw_len;
  wire [NM-1:0] top_pm_w_valid;
  wire [NM-1:0] top_pm_w_ready;
  wire [NM*MIW-1:0] top_pm_b_id;
  wire [NS*HK_QOS_W-1:0] top_ps_ar_qos;
  wire [NS*ADDR_W-1:0] top_ps_ar_addr;
  wire [NS*HK_LEN_W-1:0] top_ps_ar_len;
  wire [NS*HK_QOS_W-1:0] top_ps_aw_qos;
  wire [NS*ADDR_W-1:0] top_ps_aw_addr;
  wire [NS*HK_LEN_W-1:0] top_ps_aw_len;
  // Stall events for the performance monitor: the QoS regulators' stall per manager (the
  // regulator's OR of bytes, transactions, outstanding); the firewalls' drain per subordinate.
  wire [NM-1:0] top_qos_rd_stall;
  wire [NM-1:0] top_qos_wr_stall;
  wire [NS-1:0] top_fw_ar_drain;
  wire [NS-1:0] top_fw_aw_drain;
  assign top_fw_ar_drain = top_fw_evt_ar_drain;
  assign top_fw_aw_drain = top_fw_evt_aw_drain;

  always @(*) begin : p_excl_evt
    integer s;
    top_excl_evt = {NFM{1'b0}};
    for (s = 0; s < NS; s = s + 1) begin
      top_excl_evt = top_excl_evt | top_excl_clr[s*NFM+:NFM];
    end
  end

  assign top_excl_evt_o = top_excl_evt;

  // QoS regulators: configuration and status per manager (register block to regulator), the
  // elevation-start pulses, and the stall and elevation events. The stall per direction feeds
  // the performance monitor (top_qos_rd_stall / top_qos_wr_stall); the three stall causes
  // (read by the regulator's bound checker at the regulator) and the elevation levels have no
  // consumer at this level (the attribute marks them unused).
  wire [NM*HK_QOS_CFG_W-1:0] top_qos_cfg;
  wire [NM*HK_QOS_ST_W-1:0] top_qos_status;
  wire [NM-1:0] top_qos_irq;
  (* maybe_unused *)
  wire [NM-1:0] top_unused_qos_evt_rd_stall_bytes;
  (* maybe_unused *)
  wire [NM-1:0] top_unused_qos_evt_rd_stall_txns;
  (* maybe_unused *)
  wire [NM-1:0] top_unused_qos_evt_rd_stall_out;
  (* maybe_unused *)
  wire [NM-1:0] top_unused_qos_evt_wr_stall_bytes;
  (* maybe_unused *)
  wire [NM-1:0] top_unused_qos_evt_wr_stall_txns;
  (* maybe_unused *)
  wire [NM-1:0] top_unused_qos_evt_wr_stall_out;
  (* maybe_unused *)
  wire [NM-1:0] top_unused_qos_evt_rd_elevated;
  (* maybe_unused *)
  wire [NM-1:0] top_unused_qos_evt_wr_elevated;

  // Fabric streams between the crossbars and the subordinate ports (index s)
  wire [NS-1:0] top_sub_aw_valid;
  wire [NS-1:0] top_sub_aw_ready;
  wire [NS*FIW-1:0] top_sub_aw_id;
  wire [NS*HK_AX_W-1:0] top_sub_aw_payload;
  wire [NS-1:0] top_sub_w_valid;
  wire [NS-1:0] top_sub_w_ready;
  wire [NS*HK_W_W-1:0] top_sub_w_payload;
  wire [NS-1:0] top_sub_ar_valid;
  wire [NS-1:0] top_sub_ar_ready;
  wire [NS*FIW-1:0] top_sub_ar_id;
  wire [NS*HK_AX_W-1:0] top_sub_ar_payload;
  wire [NS-1:0] top_sub_b_valid;
  wire [NS-1:0] top_sub_b_ready;
  wire [NS*FIW-1:0] top_sub_b_id;
  wire [NS*HK_RESP_W-1:0] top_sub_b_resp;
  wire [NS-1:0] top_sub_r_valid;
  wire [NS-1:0] top_sub_r_ready;
  wire [NS*FIW-1:0] top_sub_r_id;
  wire [NS*HK_R_W-1:0] top_sub_r_payload;

  // ---------------------------------------------------------------------------------------
  // Manager ports: port-side conversion (clock, then width) and the manager nodes
  genvar gm;
  generate
    for (gm = 0; gm < NM; gm = gm + 1) begin : g_mgr
      localparam [31:0] DLSB = mgr_data_lsb(gm);
      localparam integer PW = {16'd0, HK_MGR_PORT_DATA_W[16*gm+:16]};  // port data width
      localparam integer WGD = {16'd0, HK_MGR_WGATE_DEPTH[16*gm+:16]};  // write-burst gate depth
      localparam integer ASYNC = HK_MGR_PORT_ASYNC[gm] ? 1 : 0;
      // AXI at the fabric width between the port conversion and the node. The manager port
      // has no AxREGION: the conversion passes a zero region that the node does not read.
      wire mgc_awvalid;
      wire mgc_awready;
      wire [MIW-1:0] mgc_awid;
      wire [ADDR_W-1:0] mgc_awaddr;
      wire [HK_LEN_W-1:0] mgc_awlen;
      wire [HK_SIZE_W-1:0] mgc_awsize;
      wire [HK_BURST_W-1:0] mgc_awburst;
      wire [HK_LOCK_W-1:0] mgc_awlock;
      wire [HK_CACHE_W-1:0] mgc_awcache;
      wire [HK_PROT_W-1:0] mgc_awprot;
      wire [HK_QOS_W-1:0] mgc_awqos;
      (* maybe_unused *)
      wire [HK_REGION_W-1:0] mgc_unused_awregion;  // zero: a manager port has no AxREGION
      wire [USER_W-1:0] mgc_awuser;
      wire [HK_ATOP_W-1:0] mgc_awatop;
      wire mgc_wvalid;
      wire mgc_wready;
      wire [DATA_W-1:0] mgc_wdata;
      wire [DATA_W/8-1:0] mgc_wstrb;
      wire mgc_wlast;
      wire mgc_bvalid;
      wire mgc_bready;
      wire [MIW-1:0] mgc_bid;
      wire [HK_RESP_W-1:0] mgc_bresp;
      wire mgc_arvalid;
      wire mgc_arready;
      wire [MIW-1:0] mgc_arid;
      wire [ADDR_W-1:0] mgc_araddr;
      wire [HK_LEN_W-1:0] mgc_arlen;
      wire [HK_SIZE_W-1:0] mgc_arsize;
      wire [HK_BURST_W-1:0] mgc_arburst;
      wire [HK_LOCK_W-1:0] mgc_arlock;
      wire [HK_CACHE_W-1:0] mgc_arcache;
      wire [HK_PROT_W-1:0] mgc_arprot;
      wire [HK_QOS_W-1:0] mgc_arqos;
      (* maybe_unused *)
      wire [HK_REGION_W-1:0] mgc_unused_arregion;  // zero: a manager port has no AxREGION
      wire [USER_W-1:0] mgc_aruser;
      wire mgc_rvalid;
      wire mgc_rready;
      wire [MIW-1:0] mgc_rid;
      wire [DATA_W-1:0] mgc_rdata;
      wire [HK_RESP_W-1:0] mgc_rresp;
      wire mgc_rlast;
      // AW and AR valid, ready and AxQOS between the QoS regulator and the node; the other
      // request fields go from the port conversion to the node by wire.
      wire qsg_awvalid;
      wire qsg_awready;
      wire [HK_QOS_W-1:0] qsg_awqos;
      wire qsg_arvalid;
      wire qsg_arready;
      wire [HK_QOS_W-1:0] qsg_arqos;
      wire mgc_port_clk;  // the port's clock: mgr_aclk[gm] if asynchronous, else aclk
      wire mgc_port_rst_n;  // the port side's reset
      // Reorder tags of the node, for the latency unit.
      wire mgc_lat_rd_alloc;
      wire [TAG_RD_W-1:0] mgc_lat_rd_alloc_tag;
      wire mgc_lat_r_last;
      wire mgc_lat_r_read;
      wire [TAG_RD_W-1:0] mgc_lat_r_tag;
      wire mgc_lat_wr_alloc;
      wire [TAG_WR_W-1:0] mgc_lat_wr_alloc_tag;
      wire mgc_lat_b_dlv;
      wire [TAG_WR_W-1:0] mgc_lat_b_tag;

      if (ASYNC != 0) begin : g_async
        // The port side is reset by the port's own reset and by the fabric reset.
        assign mgc_port_clk = mgr_aclk[gm];
        hk_reset_sync_dual #(
            .STAGES(2)
        ) u_port_rst_sync (
            .clk_i   (mgr_aclk[gm]),
            .rst_a_ni(mgr_aresetn[gm]),
            .rst_b_ni(aresetn),
            .rst_no  (mgc_port_rst_n)
        );
      end else begin : g_sync
        assign mgc_port_clk   = aclk;
        assign mgc_port_rst_n = top_fabric_rst_n;
      end

      hk_mgr_conv #(
          .ID_W       (MIW),
          .ADDR_W     (ADDR_W),
          .USER_W     (USER_W),
          .PORT_DATA_W(PW),
          .FAB_DATA_W (DATA_W),
          .ASYNC      (ASYNC),
          .MAX_OUT    (HK_PORT_MAX_OUT),
          .CDC_DEPTH  (HK_CDC_DEPTH),
          .WGATE_DEPTH(WGD),
          .CONV_SLICE (HK_MGR_CONV_SLICE[gm*10+:10])
      ) u_mgr_conv (
          .port_clk_i   (mgc_port_clk),
          .port_rst_ni  (mgc_port_rst_n),
          .fab_clk_i    (aclk),
          .fab_rst_ni   (top_fabric_rst_n),
          // Manager gm's pins
          .s_awvalid_i  (mgr_awvalid[gm]),
          .s_awready_o  (mgr_awready[gm]),
          .s_awid_i     (mgr_awid[gm*MIW+:MIW]),
          .s_awaddr_i   (mgr_awaddr[gm*ADDR_W+:ADDR_W]),
          .s_awlen_i    (mgr_awlen[gm*HK_LEN_W+:HK_LEN_W]),
          .s_awsize_i   (mgr_awsize[gm*HK_SIZE_W+:HK_SIZE_W]),
          .s_awburst_i  (mgr_awburst[gm*HK_BURST_W+:HK_BURST_W]),
          .s_awlock_i   (mgr_awlock[gm*HK_LOCK_W+:HK_LOCK_W]),
          .s_awcache_i  (mgr_awcache[gm*HK_CACHE_W+:HK_CACHE_W]),
          .s_awprot_i   (mgr_awprot[gm*HK_PROT_W+:HK_PROT_W]),
          .s_awqos_i    (mgr_awqos[gm*HK_QOS_W+:HK_QOS_W]),
          .s_awregion_i ({HK_REGION_W{1'b0}}),
          .s_awuser_i   (mgr_awuser[gm*USER_W+:USER_W]),
          .s_awatop_i   (mgr_awatop[gm*HK_ATOP_W+:HK_ATOP_W]),
          .s_wvalid_i   (mgr_wvalid[gm]),
          .s_wready_o   (mgr_wready[gm]),
          .s_wdata_i    (mgr_wdata[DLSB+:PW]),
          .s_wstrb_i    (mgr_wstrb[DLSB/8+:PW/8]),
          .s_wlast_i    (mgr_wlast[gm]),
          .s_bvalid_o   (mgr_bvalid[gm]),
          .s_bready_i   (mgr_bready[gm]),
          .s_bid_o      (mgr_bid[gm*MIW+:MIW]),
          .s_bresp_o    (mgr_bresp[gm*HK_RESP_W+:HK_RESP_W]),
          .s_arvalid_i  (mgr_arvalid[gm]),
          .s_arready_o  (mgr_arready[gm]),
          .s_arid_i     (mgr_arid[gm*MIW+:MIW]),
          .s_araddr_i   (mgr_araddr[gm*ADDR_W+:ADDR_W]),
          .s_arlen_i    (mgr_arlen[gm*HK_LEN_W+:HK_LEN_W]),
          .s_arsize_i   (mgr_arsize[gm*HK_SIZE_W+:HK_SIZE_W]),
          .s_arburst_i  (mgr_arburst[gm*HK_BURST_W+:HK_BURST_W]),
          .s_arlock_i   (mgr_arlock[gm*HK_LOCK_W+:HK_LOCK_W]),
          .s_arcache_i  (mgr_arcache[gm*HK_CACHE_W+:HK_CACHE_W]),
          .s_arprot_i   (mgr_arprot[gm*HK_PROT_W+:HK_PROT_W]),
          .s_arqos_i    (mgr_arqos[gm*HK_QOS_W+:HK_QOS_W]),
          .s_arregion_i ({HK_REGION_W{1'b0}}),
          .s_aruser_i   (mgr_aruser[gm*USER_W+:USER_W]),
          .s_rvalid_o   (mgr_rvalid[gm]),
          .s_rready_i   (mgr_rready[gm]),
          .s_rid_o      (mgr_rid[gm*MIW+:MIW]),
          .s_rdata_o    (mgr_rdata[DLSB+:PW]),
          .s_rresp_o    (mgr_rresp[gm*HK_RESP_W+:HK_RESP_W]),
          .s_rlast_o    (mgr_rlast[gm]),
          // Fabric width, towards the node
          .m_awvalid_o  (mgc_awvalid),
          .m_awready_i  (mgc_awready),
          .m_awid_o     (mgc_awid),
          .m_awaddr_o   (mgc_awaddr),
          .m_awlen_o    (mgc_awlen),
          .m_awsize_o   (mgc_awsize),
          .m_awburst_o  (mgc_awburst),
          .m_awlock_o   (mgc_awlock),
          .m_awcache_o  (mgc_awcache),
          .m_awprot_o   (mgc_awprot),
          .m_awqos_o    (mgc_awqos),
          .m_awregion_o (mgc_unused_awregion),
          .m_awuser_o   (mgc_awuser),
          .m_awatop_o   (mgc_awatop),
          .m_wvalid_o   (mgc_wvalid),
          .m_wready_i   (mgc_wready),
          .m_wdata_o    (mgc_wdata),
          .m_wstrb_o    (mgc_wstrb),
          .m_wlast_o    (mgc_wlast),
          .m_bvalid_i   (mgc_bvalid),
          .m_bready_o   (mgc_bready),
          .m_bid_i      (mgc_bid),
          .m_bresp_i    (mgc_bresp),
          .m_arvalid_o  (mgc_arvalid),
          .m_arready_i  (mgc_arready),
          .m_arid_o     (mgc_arid),
          .m_araddr_o   (mgc_araddr),
          .m_arlen_o    (mgc_arlen),
          .m_arsize_o   (mgc_arsize),
          .m_arburst_o  (mgc_arburst),
          .m_arlock_o   (mgc_arlock),
          .m_arcache_o  (mgc_arcache),
          .m_arprot_o   (mgc_arprot),
          .m_arqos_o    (mgc_arqos),
          .m_arregion_o (mgc_unused_arregion),
          .m_aruser_o   (mgc_aruser),
          .m_rvalid_i   (mgc_rvalid),
          .m_rready_o   (mgc_rready),
          .m_rid_i      (mgc_rid),
          .m_rdata_i    (mgc_rdata),
          .m_rresp_i    (mgc_rresp),
          .m_rlast_i    (mgc_rlast),
          // Clock converter status
          .port_down_o  (top_unused_mgr_port_down[gm]),
          .port_wr_out_o(top_unused_mgr_port_wr_out[gm*PCW+:PCW]),
          .port_rd_out_o(top_unused_mgr_port_rd_out[gm*PCW+:PCW])
      );

      // QoS regulator: gates AW and AR, may raise AxQOS, observes B and R; no added cycle.
      hk_qos #(
          .DATA_W   (DATA_W),
          .QOS_CFG_W(HK_QOS_CFG_W),
          .QOS_ST_W (HK_QOS_ST_W)
      ) u_qos (
          .clk_i               (aclk),
          .rst_ni              (top_fabric_rst_n),
          // AW from the port conversion, to the node
          .s_awvalid_i         (mgc_awvalid),
          .s_awready_o         (mgc_awready),
          .s_awlen_i           (mgc_awlen),
          .s_awsize_i          (mgc_awsize),
          .s_awqos_i           (mgc_awqos),
          .s_awatop_i          (mgc_awatop),
          .m_awvalid_o         (qsg_awvalid),
          .m_awready_i         (qsg_awready),
          .m_awqos_o           (qsg_awqos),
          // AR from the port conversion, to the node
          .s_arvalid_i         (mgc_arvalid),
          .s_arready_o         (mgc_arready),
          .s_arlen_i           (mgc_arlen),
          .s_arsize_i          (mgc_arsize),
          .s_arqos_i           (mgc_arqos),
          .m_arvalid_o         (qsg_arvalid),
          .m_arready_i         (qsg_arready),
          .m_arqos_o           (qsg_arqos),
          // B and R handshakes between the node and the port conversion
          .b_valid_i           (mgc_bvalid),
          .b_ready_i           (mgc_bready),
          .r_valid_i           (mgc_rvalid),
          .r_ready_i           (mgc_rready),
          .r_last_i            (mgc_rlast),
          // Register block
          .cfg_i               (top_qos_cfg[gm*HK_QOS_CFG_W+:HK_QOS_CFG_W]),
          .status_o            (top_qos_status[gm*HK_QOS_ST_W+:HK_QOS_ST_W]),
          .irq_o               (top_qos_irq[gm]),
          // Events for the performance monitor
          .evt_rd_stall_bytes_o(top_unused_qos_evt_rd_stall_bytes[gm]),
          .evt_rd_stall_txns_o (top_unused_qos_evt_rd_stall_txns[gm]),
          .evt_rd_stall_out_o  (top_unused_qos_evt_rd_stall_out[gm]),
          .evt_wr_stall_bytes_o(top_unused_qos_evt_wr_stall_bytes[gm]),
          .evt_wr_stall_txns_o (top_unused_qos_evt_wr_stall_txns[gm]),
          .evt_wr_stall_out_o  (top_unused_qos_evt_wr_stall_out[gm]),
          .evt_rd_stall_o      (top_qos_rd_stall[gm]),
          .evt_wr_stall_o      (top_qos_wr_stall[gm]),
          .evt_rd_elevated_o   (top_unused_qos_evt_rd_elevated[gm]),
          .evt_wr_elevated_o   (top_unused_qos_evt_wr_elevated[gm])
      );

      hk_mgr_node #(
          .MGR_IDX     (gm),
          .NUM_SUB     (NS),
          .SUB_IDX_W   (SIW),
          .ADDR_W      (ADDR_W),
          .DATA_W      (DATA_W),
          .USER_W      (USER_W),
          .MGR_ID_W    (MIW),
          .RID_W       (RIW),
          .MAX_OUT_RD  (HK_MAX_OUT_RD),
          .MAX_OUT_WR  (HK_MAX_OUT_WR),
          .ROB_RD_BEATS(HK_ROB_RD_BEATS),
          .W_BUF_DEPTH (HK_MGR_W_BUF_DEPTH),
          .NUM_RULES   (HK_NUM_RULES),
          .RULE_BASE   (HK_RULE_BASE),
          .RULE_MASK   (HK_RULE_MASK),
          .RULE_SUB    (HK_RULE_SUB),
          .RULE_REGION (HK_RULE_REGION),
          .SLICE       (HK_MGR_SLICE)
      ) u_mgr_node (
          .clk_i             (aclk),
          .rst_ni            (top_fabric_rst_n),
          // AXI at the fabric width, from the port conversion (AW and AR valid, ready and AxQOS
          // through the QoS regulator)
          .axi_awvalid_i     (qsg_awvalid),
          .axi_awready_o     (qsg_awready),
          .axi_awid_i        (mgc_awid),
          .axi_awaddr_i      (mgc_awaddr),
          .axi_awlen_i       (mgc_awlen),
          .axi_awsize_i      (mgc_awsize),
          .axi_awburst_i     (mgc_awburst),
          .axi_awlock_i      (mgc_awlock),
          .axi_awcache_i     (mgc_awcache),
          .axi_awprot_i      (mgc_awprot),
          .axi_awqos_i       (qsg_awqos),
          .axi_awuser_i      (mgc_awuser),
          .axi_awatop_i      (mgc_awatop),
          .axi_wvalid_i      (mgc_wvalid),
          .axi_wready_o      (mgc_wready),
          .axi_wdata_i       (mgc_wdata),
          .axi_wstrb_i       (mgc_wstrb),
          .axi_wlast_i       (mgc_wlast),
          .axi_bvalid_o      (mgc_bvalid),
          .axi_bready_i      (mgc_bready),
          .axi_bid_o         (mgc_bid),
          .axi_bresp_o       (mgc_bresp),
          .axi_arvalid_i     (qsg_arvalid),
          .axi_arready_o     (qsg_arready),
          .axi_arid_i        (mgc_arid),
          .axi_araddr_i      (mgc_araddr),
          .axi_arlen_i       (mgc_arlen),
          .axi_arsize_i      (mgc_arsize),
          .axi_arburst_i     (mgc_arburst),
          .axi_arlock_i      (mgc_arlock),
          .axi_arcache_i     (mgc_arcache),
          .axi_arprot_i      (mgc_arprot),
          .axi_arqos_i       (qsg_arqos),
          .axi_aruser_i      (mgc_aruser),
          .axi_rvalid_o      (mgc_rvalid),
          .axi_rready_i      (mgc_rready),
          .axi_rid_o         (mgc_rid),
          .axi_rdata_o       (mgc_rdata),
          .axi_rresp_o       (mgc_rresp),
          .axi_rlast_o       (mgc_rlast),
          // AW, W, AR towards the request crossbar
          .aw_valid_o        (top_aw_valid[gm]),
          .aw_ready_i        (top_aw_ready[gm]),
          .aw_rid_o          (top_aw_rid[gm*RIW+:RIW]),
          .aw_sub_o          (top_aw_sub[gm*SIW+:SIW]),
          .aw_payload_o      (top_aw_payload[gm*HK_AX_W+:HK_AX_W]),
          .w_valid_o         (top_w_valid[gm]),
          .w_ready_i         (top_w_ready[gm]),
          .w_sub_o           (top_w_sub[gm*SIW+:SIW]),
          .w_payload_o       (top_w_payload[gm*HK_W_W+:HK_W_W]),
          .ar_valid_o        (top_ar_valid[gm]),
          .ar_ready_i        (top_ar_ready[gm]),
          .ar_rid_o          (top_ar_rid[gm*RIW+:RIW]),
          .ar_sub_o          (top_ar_sub[gm*SIW+:SIW]),
          .ar_payload_o      (top_ar_payload[gm*HK_AX_W+:HK_AX_W]),
          // B, R from the response crossbar
          .b_valid_i         (top_b_valid[gm]),
          .b_ready_o         (top_b_ready[gm]),
          .b_rid_i           (top_b_rid[gm*RIW+:RIW]),
          .b_resp_i          (top_b_resp[gm*HK_RESP_W+:HK_RESP_W]),
          .r_valid_i         (top_r_valid[gm]),
          .r_ready_o         (top_r_ready[gm]),
          .r_rid_i           (top_r_rid[gm*(RIW+1)+:RIW+1]),
          .r_payload_i       (top_r_payload[gm*HK_R_W+:HK_R_W]),
          // Decode-error responses towards the response crossbar
          .err_b_valid_o     (top_err_b_valid[gm]),
          .err_b_ready_i     (top_err_b_ready[gm]),
          .err_b_rid_o       (top_err_b_rid[gm*RIW+:RIW]),
          .err_b_resp_o      (top_err_b_resp[gm*HK_RESP_W+:HK_RESP_W]),
          .err_r_valid_o     (top_err_r_valid[gm]),
          .err_r_ready_i     (top_err_r_ready[gm]),
          .err_r_rid_o       (top_err_r_rid[gm*(RIW+1)+:RIW+1]),
          .err_r_payload_o   (top_err_r_payload[gm*HK_R_W+:HK_R_W]),
          // Decode-error events towards the register block
          .derr_aw_valid_o   (top_derr_valid[2*gm+1]),
          .derr_aw_addr_o    (top_derr_addr[(2*gm+1)*ADDR_W+:ADDR_W]),
          .derr_aw_id_o      (top_derr_id[(2*gm+1)*MIW+:MIW]),
          .derr_aw_prot_o    (top_derr_prot[(2*gm+1)*HK_PROT_W+:HK_PROT_W]),
          .derr_aw_len_o     (top_derr_len[(2*gm+1)*HK_LEN_W+:HK_LEN_W]),
          .derr_aw_size_o    (top_derr_size[(2*gm+1)*HK_SIZE_W+:HK_SIZE_W]),
          .derr_aw_cause_o   (top_derr_cause[(2*gm+1)*HK_FLT_CAUSE_W+:HK_FLT_CAUSE_W]),
          .derr_aw_proto_o   (top_derr_proto[(2*gm+1)*HK_FLT_PROTO_W+:HK_FLT_PROTO_W]),
          .derr_aw_lock_o    (top_derr_lock[2*gm+1]),
          .derr_aw_atop_o    (top_derr_atop[(2*gm+1)*HK_ATOP_W+:HK_ATOP_W]),
          .derr_ar_valid_o   (top_derr_valid[2*gm]),
          .derr_ar_addr_o    (top_derr_addr[(2*gm)*ADDR_W+:ADDR_W]),
          .derr_ar_id_o      (top_derr_id[(2*gm)*MIW+:MIW]),
          .derr_ar_prot_o    (top_derr_prot[(2*gm)*HK_PROT_W+:HK_PROT_W]),
          .derr_ar_len_o     (top_derr_len[(2*gm)*HK_LEN_W+:HK_LEN_W]),
          .derr_ar_size_o    (top_derr_size[(2*gm)*HK_SIZE_W+:HK_SIZE_W]),
          .derr_ar_cause_o   (top_derr_cause[(2*gm)*HK_FLT_CAUSE_W+:HK_FLT_CAUSE_W]),
          .derr_ar_proto_o   (top_derr_proto[(2*gm)*HK_FLT_PROTO_W+:HK_FLT_PROTO_W]),
          .derr_ar_lock_o    (top_derr_lock[2*gm]),
          // WLAST-fault event towards the fault log
          .wflt_valid_o      (top_wflt_valid[gm]),
          .wflt_len_o        (top_wflt_len[gm*HK_LEN_W+:HK_LEN_W]),
          // Status
          .wr_idle_o         (top_wr_idle[gm]),
          .rd_idle_o         (top_rd_idle[gm]),
          // Stall causes, read by the performance monitor
          .rd_stall_full_o   (top_rd_stall_full[gm]),
          .rd_stall_dest_o   (top_rd_stall_dest[gm]),
          .rd_stall_space_o  (top_rd_stall_space[gm]),
          .wr_stall_full_o   (top_wr_stall_full[gm]),
          // Reorder tags for the latency unit
          .lat_rd_alloc_o    (mgc_lat_rd_alloc),
          .lat_rd_alloc_tag_o(mgc_lat_rd_alloc_tag),
          .lat_r_last_o      (mgc_lat_r_last),
          .lat_r_read_o      (mgc_lat_r_read),
          .lat_r_tag_o       (mgc_lat_r_tag),
          .lat_wr_alloc_o    (mgc_lat_wr_alloc),
          .lat_wr_alloc_tag_o(mgc_lat_wr_alloc_tag),
          .lat_b_dlv_o       (mgc_lat_b_dlv),
          .lat_b_tag_o       (mgc_lat_b_tag),
          // Snapshot observation
          .obs_rd_valid_o    (top_snp_rd_valid[gm*SNE+:SNE]),
          .obs_rd_id_o       (top_snp_rd_id[gm*SNE*MIW+:SNE*MIW]),
          .obs_rd_dest_o     (top_snp_rd_dest[gm*SNE*SDW+:SNE*SDW]),
          .obs_rd_cnt_o      (top_snp_rd_cnt[gm*SNE*SCW+:SNE*SCW]),
          .obs_rd_total_o    (top_snp_rd_total[gm*SCW+:SCW]),
          .obs_rd_beats_o    (top_snp_rd_beats[gm*SBW+:SBW]),
          .obs_wr_valid_o    (top_snp_wr_valid[gm*SNE+:SNE]),
          .obs_wr_id_o       (top_snp_wr_id[gm*SNE*MIW+:SNE*MIW]),
          .obs_wr_dest_o     (top_snp_wr_dest[gm*SNE*SDW+:SNE*SDW]),
          .obs_wr_cnt_o      (top_snp_wr_cnt[gm*SNE*SCW+:SNE*SCW]),
          .obs_wr_total_o    (top_snp_wr_total[gm*SCW+:SCW]),
          .obs_wr_held_o     (top_snp_wr_held[gm*SCW+:SCW])
      );

      // Snapshot events: acceptance and completion by reorder tag (a read completes on its
      // RLAST into the manager-port slice; an atomic's R beats complete nothing).
      assign top_snp_rd_acc[gm] = mgc_lat_rd_alloc;
      assign top_snp_rd_acc_tag[gm*TAG_RD_W+:TAG_RD_W] = mgc_lat_rd_alloc_tag;
      assign top_snp_rd_cpl[gm] = mgc_lat_r_last && mgc_lat_r_read;
      assign top_snp_rd_cpl_tag[gm*TAG_RD_W+:TAG_RD_W] = mgc_lat_r_tag;
      assign top_snp_wr_acc[gm] = mgc_lat_wr_alloc;
      assign top_snp_wr_acc_tag[gm*TAG_WR_W+:TAG_WR_W] = mgc_lat_wr_alloc_tag;
      assign top_snp_wr_cpl[gm] = mgc_lat_b_dlv;
      assign top_snp_wr_cpl_tag[gm*TAG_WR_W+:TAG_WR_W] = mgc_lat_b_tag;

      // Observation by the performance monitor: this manager's fabric-side AXI.
      assign top_pm_ar_valid[gm] = mgc_arvalid;
      assign top_pm_ar_ready[gm] = mgc_arready;
      assign top_pm_ar_id[gm*MIW+:MIW] = mgc_arid;
      assign top_pm_ar_qos[gm*HK_QOS_W+:HK_QOS_W] = mgc_arqos;
      assign top_pm_ar_addr[gm*ADDR_W+:ADDR_W] = mgc_araddr;
      assign top_pm_ar_len[gm*HK_LEN_W+:HK_LEN_W] = mgc_arlen;
      assign top_pm_r_valid[gm] = mgc_rvalid;
      assign top_pm_r_ready[gm] = mgc_rready;
      assign top_pm_r_id[gm*MIW+:MIW] = mgc_rid;
      assign top_pm_aw_valid[gm] = mgc_awvalid;
      assign top_pm_aw_ready[gm] = mgc_awready;
      assign top_pm_aw_id[gm*MIW+:MIW] = mgc_awid;
      assign top_pm_aw_qos[gm*HK_QOS_W+:HK_QOS_W] = mgc_awqos;
      assign top_pm_aw_addr[gm*ADDR_W+:ADDR_W] = mgc_awaddr;
      assign top_pm_aw_len[gm*HK_LEN_W+:HK_LEN_W] = mgc_awlen;
      assign top_pm_w_valid[gm] = mgc_wvalid;
      assign top_pm_w_ready[gm] = mgc_wready;
      assign top_pm_b_id[gm*MIW+:MIW] = mgc_bid;

      // Per-transaction latency at this manager's fabric-side AXI (observation only).
      hk_perf_lat #(
          .MAX_OUT_RD(HK_MAX_OUT_RD),
          .MAX_OUT_WR(HK_MAX_OUT_WR),
          .TAG_RD_W  (TAG_RD_W),
          .TAG_WR_W  (TAG_WR_W),
          .TIME_W    (32),
          .SLICE     (HK_MGR_SLICE)
      ) u_lat (
          .clk_i          (aclk),
          .rst_ni         (top_fabric_rst_n),
          .time_i         (top_time),
          .ar_valid_i     (mgc_arvalid),
          .ar_ready_i     (mgc_arready),
          .r_valid_i      (mgc_rvalid),
          .r_ready_i      (mgc_rready),
          .r_last_i       (mgc_rlast),
          .aw_valid_i     (mgc_awvalid),
          .aw_ready_i     (mgc_awready),
          .b_valid_i      (mgc_bvalid),
          .b_ready_i      (mgc_bready),
          .rd_alloc_i     (mgc_lat_rd_alloc),
          .rd_alloc_tag_i (mgc_lat_rd_alloc_tag),
          .r_last_in_i    (mgc_lat_r_last),
          .r_read_in_i    (mgc_lat_r_read),
          .r_tag_in_i     (mgc_lat_r_tag),
          .wr_alloc_i     (mgc_lat_wr_alloc),
          .wr_alloc_tag_i (mgc_lat_wr_alloc_tag),
          .b_in_i         (mgc_lat_b_dlv),
          .b_tag_in_i     (mgc_lat_b_tag),
          .lat_rd_valid_o (top_lat_rd_valid[gm]),
          .lat_rd_cycles_o(top_lat_rd_cycles[16*gm+:16]),
          .lat_wr_valid_o (top_lat_wr_valid[gm]),
          .lat_wr_cycles_o(top_lat_wr_cycles[16*gm+:16])
      );

      // Trace taps: wires only (the trace forms the handshakes), so the trace adds no logic to
      // the streams or to this level.
      assign top_trc_b_valid[gm] = mgc_bvalid;
      assign top_trc_b_ready[gm] = mgc_bready;
      assign top_trc_b_id[gm*MIW+:MIW] = mgc_bid;
      assign top_trc_b_resp[gm*HK_RESP_W+:HK_RESP_W] = mgc_bresp;
      assign top_trc_r_valid[gm] = mgc_rvalid;
      assign top_trc_r_ready[gm] = mgc_rready;
      assign top_trc_r_last[gm] = mgc_rlast;
      assign top_trc_r_id[gm*MIW+:MIW] = mgc_rid;
      assign top_trc_r_resp[gm*HK_RESP_W+:HK_RESP_W] = mgc_rresp;
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Debug manager's AXI towards its manager node (fabric clock, fabric width). The debug
  // manager has no clock or width converter and no QoS regulator; the performance monitor's
  // manager-port groups, the latency units and the trace's manager-side sources observe the
  // manager ports only.
  wire dbm_awvalid;
  wire dbm_awready;
  wire [MIW-1:0] dbm_awid;
  wire [ADDR_W-1:0] dbm_awaddr;
  wire [HK_LEN_W-1:0] dbm_awlen;
  wire [HK_SIZE_W-1:0] dbm_awsize;
  wire [HK_BURST_W-1:0] dbm_awburst;
  wire [HK_LOCK_W-1:0] dbm_awlock;
  wire [HK_CACHE_W-1:0] dbm_awcache;
  wire [HK_PROT_W-1:0] dbm_awprot;
  wire [HK_QOS_W-1:0] dbm_awqos;
  wire [USER_W-1:0] dbm_awuser;
  wire [HK_ATOP_W-1:0] dbm_awatop;
  wire dbm_wvalid;
  wire dbm_wready;
  wire [DATA_W-1:0] dbm_wdata;
  wire [DATA_W/8-1:0] dbm_wstrb;
  wire dbm_wlast;
  wire dbm_bvalid;
  wire dbm_bready;
  wire [MIW-1:0] dbm_bid;
  wire [HK_RESP_W-1:0] dbm_bresp;
  wire dbm_arvalid;
  wire dbm_arready;
  wire [MIW-1:0] dbm_arid;
  wire [ADDR_W-1:0] dbm_araddr;
  wire [HK_LEN_W-1:0] dbm_arlen;
  wire [HK_SIZE_W-1:0] dbm_arsize;
  wire [HK_BURST_W-1:0] dbm_arburst;
  wire [HK_LOCK_W-1:0] dbm_arlock;
  wire [HK_CACHE_W-1:0] dbm_arcache;
  wire [HK_PROT_W-1:0] dbm_arprot;
  wire [HK_QOS_W-1:0] dbm_arqos;
  wire [USER_W-1:0] dbm_aruser;
  wire dbm_rvalid;
  wire dbm_rready;
  wire [MIW-1:0] dbm_rid;
  wire [DATA_W-1:0] dbm_rdata;
  wire [HK_RESP_W-1:0] dbm_rresp;
  wire dbm_rlast;

  // The debug manager itself (u_dbg_mgr) sits with the register-bus blocks below.

  // Manager node of fabric manager DBG: the same node as a manager port's, connected to the
  // crossbars like the others; its decode-error events go to the fault log (event pair
  // 2 DBG, 2 DBG + 1).
  generate
    if (1) begin : g_dbg
      localparam integer DBG_TAG_RD_W = (DBG_MAX_OUT_RD > 1) ? $clog2(DBG_MAX_OUT_RD) : 1;
      localparam integer DBG_TAG_WR_W = (DBG_MAX_OUT_WR > 1) ? $clog2(DBG_MAX_OUT_WR) : 1;
      // Outputs with no consumer for the debug manager: the stall causes (the performance
      // monitor's manager-port groups observe the manager ports only). Its reorder tags feed
      // the snapshot only (no latency unit).
      (* maybe_unused *)
      wire dbg_unused_rd_stall_full;
      (* maybe_unused *)
      wire dbg_unused_rd_stall_dest;
      (* maybe_unused *)
      wire dbg_unused_rd_stall_space;
      (* maybe_unused *)
      wire dbg_unused_wr_stall_full;
      wire dbg_lat_rd_alloc;
      wire [DBG_TAG_RD_W-1:0] dbg_lat_rd_alloc_tag;
      wire dbg_lat_r_last;
      wire dbg_lat_r_read;
      wire [DBG_TAG_RD_W-1:0] dbg_lat_r_tag;
      wire dbg_lat_wr_alloc;
      wire [DBG_TAG_WR_W-1:0] dbg_lat_wr_alloc_tag;
      wire dbg_lat_b_dlv;
      wire [DBG_TAG_WR_W-1:0] dbg_lat_b_tag;

      hk_mgr_node #(
          .MGR_IDX     (DBG),
          .NUM_SUB     (NS),
          .SUB_IDX_W   (SIW),
          .ADDR_W      (ADDR_W),
          .DATA_W      (DATA_W),
          .USER_W      (USER_W),
          .MGR_ID_W    (MIW),
          .RID_W       (RIW),
          .MAX_OUT_RD  (DBG_MAX_OUT_RD),
          .MAX_OUT_WR  (DBG_MAX_OUT_WR),
          .ROB_RD_BEATS(DBG_ROB_RD_BEATS),
          .W_BUF_DEPTH (DBG_W_BUF_DEPTH),
          .NUM_RULES   (HK_NUM_RULES),
          .RULE_BASE   (HK_RULE_BASE),
          .RULE_MASK   (HK_RULE_MASK),
          .RULE_SUB    (HK_RULE_SUB),
          .RULE_REGION (HK_RULE_REGION),
          .SLICE       (HK_MGR_SLICE)
      ) u_mgr_node (
          .clk_i             (aclk),
          .rst_ni            (top_fabric_rst_n),
          // AXI at the fabric width, from the debug manager
          .axi_awvalid_i     (dbm_awvalid),
          .axi_awready_o     (dbm_awready),
          .axi_awid_i        (dbm_awid),
          .axi_awaddr_i      (dbm_awaddr),
          .axi_awlen_i       (dbm_awlen),
          .axi_awsize_i      (dbm_awsize),
          .axi_awburst_i     (dbm_awburst),
          .axi_awlock_i      (dbm_awlock),
          .axi_awcache_i     (dbm_awcache),
          .axi_awprot_i      (dbm_awprot),
          .axi_awqos_i       (dbm_awqos),
          .axi_awuser_i      (dbm_awuser),
          .axi_awatop_i      (dbm_awatop),
          .axi_wvalid_i      (dbm_wvalid),
          .axi_wready_o      (dbm_wready),
          .axi_wdata_i       (dbm_wdata),
          .axi_wstrb_i       (dbm_wstrb),
          .axi_wlast_i       (dbm_wlast),
          .axi_bvalid_o      (dbm_bvalid),
          .axi_bready_i      (dbm_bready),
          .axi_bid_o         (dbm_bid),
          .axi_bresp_o       (dbm_bresp),
          .axi_arvalid_i     (dbm_arvalid),
          .axi_arready_o     (dbm_arready),
          .axi_arid_i        (dbm_arid),
          .axi_araddr_i      (dbm_araddr),
          .axi_arlen_i       (dbm_arlen),
          .axi_arsize_i      (dbm_arsize),
          .axi_arburst_i     (dbm_arburst),
          .axi_arlock_i      (dbm_arlock),
          .axi_arcache_i     (dbm_arcache),
          .axi_arprot_i      (dbm_arprot),
          .axi_arqos_i       (dbm_arqos),
          .axi_aruser_i      (dbm_aruser),
          .axi_rvalid_o      (dbm_rvalid),
          .axi_rready_i      (dbm_rready),
          .axi_rid_o         (dbm_rid),
          .axi_rdata_o       (dbm_rdata),
          .axi_rresp_o       (dbm_rresp),
          .axi_rlast_o       (dbm_rlast),
          // AW, W, AR towards the request crossbar
          .aw_valid_o        (top_aw_valid[DBG]),
          .aw_ready_i        (top_aw_ready[DBG]),
          .aw_rid_o          (top_aw_rid[DBG*RIW+:RIW]),
          .aw_sub_o          (top_aw_sub[DBG*SIW+:SIW]),
          .aw_payload_o      (top_aw_payload[DBG*HK_AX_W+:HK_AX_W]),
          .w_valid_o         (top_w_valid[DBG]),
          .w_ready_i         (top_w_ready[DBG]),
          .w_sub_o           (top_w_sub[DBG*SIW+:SIW]),
          .w_payload_o       (top_w_payload[DBG*HK_W_W+:HK_W_W]),
          .ar_valid_o        (top_ar_valid[DBG]),
          .ar_ready_i        (top_ar_ready[DBG]),
          .ar_rid_o          (top_ar_rid[DBG*RIW+:RIW]),
          .ar_sub_o          (top_ar_sub[DBG*SIW+:SIW]),
          .ar_payload_o      (top_ar_payload[DBG*HK_AX_W+:HK_AX_W]),
          // B, R from the response crossbar
          .b_valid_i         (top_b_valid[DBG]),
          .b_ready_o         (top_b_ready[DBG]),
          .b_rid_i           (top_b_rid[DBG*RIW+:RIW]),
          .b_resp_i          (top_b_resp[DBG*HK_RESP_W+:HK_RESP_W]),
          .r_valid_i         (top_r_valid[DBG]),
          .r_ready_o         (top_r_ready[DBG]),
          .r_rid_i           (top_r_rid[DBG*(RIW+1)+:RIW+1]),
          .r_payload_i       (top_r_payload[DBG*HK_R_W+:HK_R_W]),
          // Decode-error responses towards the response crossbar
          .err_b_valid_o     (top_err_b_valid[DBG]),
          .err_b_ready_i     (top_err_b_ready[DBG]),
          .err_b_rid_o       (top_err_b_rid[DBG*RIW+:RIW]),
          .err_b_resp_o      (top_err_b_resp[DBG*HK_RESP_W+:HK_RESP_W]),
          .err_r_valid_o     (top_err_r_valid[DBG]),
          .err_r_ready_i     (top_err_r_ready[DBG]),
          .err_r_rid_o       (top_err_r_rid[DBG*(RIW+1)+:RIW+1]),
          .err_r_payload_o   (top_err_r_payload[DBG*HK_R_W+:HK_R_W]),
          // Decode-error events towards the fault log
          .derr_aw_valid_o   (top_derr_valid[2*DBG+1]),
          .derr_aw_addr_o    (top_derr_addr[(2*DBG+1)*ADDR_W+:ADDR_W]),
          .derr_aw_id_o      (top_derr_id[(2*DBG+1)*MIW+:MIW]),
          .derr_aw_prot_o    (top_derr_prot[(2*DBG+1)*HK_PROT_W+:HK_PROT_W]),
          .derr_aw_len_o     (top_derr_len[(2*DBG+1)*HK_LEN_W+:HK_LEN_W]),
          .derr_aw_size_o    (top_derr_size[(2*DBG+1)*HK_SIZE_W+:HK_SIZE_W]),
          .derr_aw_cause_o   (top_derr_cause[(2*DBG+1)*HK_FLT_CAUSE_W+:HK_FLT_CAUSE_W]),
          .derr_aw_proto_o   (top_derr_proto[(2*DBG+1)*HK_FLT_PROTO_W+:HK_FLT_PROTO_W]),
          .derr_aw_lock_o    (top_derr_lock[2*DBG+1]),
          .derr_aw_atop_o    (top_derr_atop[(2*DBG+1)*HK_ATOP_W+:HK_ATOP_W]),
          .derr_ar_valid_o   (top_derr_valid[2*DBG]),
          .derr_ar_addr_o    (top_derr_addr[(2*DBG)*ADDR_W+:ADDR_W]),
          .derr_ar_id_o      (top_derr_id[(2*DBG)*MIW+:MIW]),
          .derr_ar_prot_o    (top_derr_prot[(2*DBG)*HK_PROT_W+:HK_PROT_W]),
          .derr_ar_len_o     (top_derr_len[(2*DBG)*HK_LEN_W+:HK_LEN_W]),
          .derr_ar_size_o    (top_derr_size[(2*DBG)*HK_SIZE_W+:HK_SIZE_W]),
          .derr_ar_cause_o   (top_derr_cause[(2*DBG)*HK_FLT_CAUSE_W+:HK_FLT_CAUSE_W]),
          .derr_ar_proto_o   (top_derr_proto[(2*DBG)*HK_FLT_PROTO_W+:HK_FLT_PROTO_W]),
          .derr_ar_lock_o    (top_derr_lock[2*DBG]),
          // WLAST-fault event towards the fault log
          .wflt_valid_o      (top_wflt_valid[DBG]),
          .wflt_len_o        (top_wflt_len[DBG*HK_LEN_W+:HK_LEN_W]),
          // Status
          .wr_idle_o         (top_wr_idle[DBG]),
          .rd_idle_o         (top_rd_idle[DBG]),
          // Stall causes (no consumer)
          .rd_stall_full_o   (dbg_unused_rd_stall_full),
          .rd_stall_dest_o   (dbg_unused_rd_stall_dest),
          .rd_stall_space_o  (dbg_unused_rd_stall_space),
          .wr_stall_full_o   (dbg_unused_wr_stall_full),
          // Reorder tags (the snapshot's events)
          .lat_rd_alloc_o    (dbg_lat_rd_alloc),
          .lat_rd_alloc_tag_o(dbg_lat_rd_alloc_tag),
          .lat_r_last_o      (dbg_lat_r_last),
          .lat_r_read_o      (dbg_lat_r_read),
          .lat_r_tag_o       (dbg_lat_r_tag),
          .lat_wr_alloc_o    (dbg_lat_wr_alloc),
          .lat_wr_alloc_tag_o(dbg_lat_wr_alloc_tag),
          .lat_b_dlv_o       (dbg_lat_b_dlv),
          .lat_b_tag_o       (dbg_lat_b_tag),
          // Snapshot observation
          .obs_rd_valid_o    (top_snp_rd_valid[DBG*SNE+:SNE]),
          .obs_rd_id_o       (top_snp_rd_id[DBG*SNE*MIW+:SNE*MIW]),
          .obs_rd_dest_o     (top_snp_rd_dest[DBG*SNE*SDW+:SNE*SDW]),
          .obs_rd_cnt_o      (top_snp_rd_cnt[DBG*SNE*SCW+:SNE*SCW]),
          .obs_rd_total_o    (top_snp_rd_total[DBG*SCW+:SCW]),
          .obs_rd_beats_o    (top_snp_rd_beats[DBG*SBW+:SBW]),
          .obs_wr_valid_o    (top_snp_wr_valid[DBG*SNE+:SNE]),
          .obs_wr_id_o       (top_snp_wr_id[DBG*SNE*MIW+:SNE*MIW]),
          .obs_wr_dest_o     (top_snp_wr_dest[DBG*SNE*SDW+:SNE*SDW]),
          .obs_wr_cnt_o      (top_snp_wr_cnt[DBG*SNE*SCW+:SNE*SCW]),
          .obs_wr_total_o    (top_snp_wr_total[DBG*SCW+:SCW]),
          .obs_wr_held_o     (top_snp_wr_held[DBG*SCW+:SCW])
      );

      // Snapshot events of the debug manager (tags zero-extended to the manager ports' width).
      assign top_snp_rd_acc[DBG] = dbg_lat_rd_alloc;
      assign top_snp_rd_acc_tag[DBG*TAG_RD_W+:DBG_TAG_RD_W] = dbg_lat_rd_alloc_tag;
      assign top_snp_rd_cpl[DBG] = dbg_lat_r_last && dbg_lat_r_read;
      assign top_snp_rd_cpl_tag[DBG*TAG_RD_W+:DBG_TAG_RD_W] = dbg_lat_r_tag;
      assign top_snp_wr_acc[DBG] = dbg_lat_wr_alloc;
      assign top_snp_wr_acc_tag[DBG*TAG_WR_W+:DBG_TAG_WR_W] = dbg_lat_wr_alloc_tag;
      assign top_snp_wr_cpl[DBG] = dbg_lat_b_dlv;
      assign top_snp_wr_cpl_tag[DBG*TAG_WR_W+:DBG_TAG_WR_W] = dbg_lat_b_tag;
      if (TAG_RD_W > DBG_TAG_RD_W) begin : g_rd_tag_ext
        assign top_snp_rd_acc_tag[DBG*TAG_RD_W+DBG_TAG_RD_W+:TAG_RD_W-DBG_TAG_RD_W] = {
          (TAG_RD_W - DBG_TAG_RD_W) {1'b0}
        };
        assign top_snp_rd_cpl_tag[DBG*TAG_RD_W+DBG_TAG_RD_W+:TAG_RD_W-DBG_TAG_RD_W] = {
          (TAG_RD_W - DBG_TAG_RD_W) {1'b0}
        };
      end
      if (TAG_WR_W > DBG_TAG_WR_W) begin : g_wr_tag_ext
        assign top_snp_wr_acc_tag[DBG*TAG_WR_W+DBG_TAG_WR_W+:TAG_WR_W-DBG_TAG_WR_W] = {
          (TAG_WR_W - DBG_TAG_WR_W) {1'b0}
        };
        assign top_snp_wr_cpl_tag[DBG*TAG_WR_W+DBG_TAG_WR_W+:TAG_WR_W-DBG_TAG_WR_W] = {
          (TAG_WR_W - DBG_TAG_WR_W) {1'b0}
        };
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Request crossbar: AW/AR arbitration per subordinate, W ordering
  hk_xbar_req #(
      .NUM_MGR      (NFM),
      .NUM_SUB      (NS),
      .MGR_IDX_W    (HK_MGR_IDX_W),
      .SUB_IDX_W    (SIW),
      .RID_W        (RIW),
      .FID_W        (FIW),
      .AX_W         (HK_AX_W),
      .W_W          (HK_W_W),
      .W_ORDER_DEPTH(HK_W_ORDER_DEPTH),
      .AX_LEN_LSB   (HK_AX_LEN_LSB),
      .AX_QOS_LSB   (HK_AX_QOS_LSB),
      .ARB_SLOTS    (HK_ARB_SLOTS),
      .ARB_CFG_W    (HK_ARB_CFG_W)
  ) u_xbar_req (
      .clk_i             (aclk),
      .rst_ni            (top_fabric_rst_n),
      // From the manager nodes
      .mgr_aw_valid_i    (top_aw_valid),
      .mgr_aw_ready_o    (top_aw_ready),
      .mgr_aw_rid_i      (top_aw_rid),
      .mgr_aw_sub_i      (top_aw_sub),
      .mgr_aw_payload_i  (top_aw_payload),
      .mgr_w_valid_i     (top_w_valid),
      .mgr_w_ready_o     (top_w_ready),
      .mgr_w_sub_i       (top_w_sub),
      .mgr_w_payload_i   (top_w_payload),
      .mgr_ar_valid_i    (top_ar_valid),
      .mgr_ar_ready_o    (top_ar_ready),
      .mgr_ar_rid_i      (top_ar_rid),
      .mgr_ar_sub_i      (top_ar_sub),
      .mgr_ar_payload_i  (top_ar_payload),
      // To the subordinate ports
      .sub_aw_valid_o    (top_sub_aw_valid),
      .sub_aw_ready_i    (top_sub_aw_ready),
      .sub_aw_id_o       (top_sub_aw_id),
      .sub_aw_payload_o  (top_sub_aw_payload),
      .sub_w_valid_o     (top_sub_w_valid),
      .sub_w_ready_i     (top_sub_w_ready),
      .sub_w_payload_o   (top_sub_w_payload),
      .sub_ar_valid_o    (top_sub_ar_valid),
      .sub_ar_ready_i    (top_sub_ar_ready),
      .sub_ar_id_o       (top_sub_ar_id),
      .sub_ar_payload_o  (top_sub_ar_payload),
      // Hold masks from the firewalls
      .aw_hold_i         (top_fw_hold_aw),
      .ar_hold_i         (top_fw_hold_ar),
      // Arbiter programming from the register block
      .arb_cfg_i         (top_arb_cfg),
      .arb_swap_req_i    (top_arb_swap_req),
      .arb_swap_ack_o    (top_arb_swap_ack),
      // Arbiter events for the performance monitor (registers)
      .arb_evt_req_o     (top_arb_evt_req),
      .arb_evt_take_o    (top_arb_evt_take),
      .arb_evt_lvl1_o    (top_arb_evt_lvl1),
      .arb_evt_owner_o   (top_arb_evt_owner),
      .arb_evt_reserved_o(top_arb_evt_reserved),
      .w_order_wait_o    (top_w_order_wait)
  );

  // ---------------------------------------------------------------------------------------
  // Response crossbar: B/R arbitration per manager, with each manager's error responder
  hk_xbar_resp #(
      .NUM_MGR     (NFM),
      .NUM_SUB     (NS),
      .MGR_IDX_W   (HK_MGR_IDX_W),
      .RID_W       (RIW),
      .FID_W       (FIW),
      .R_W         (HK_R_W),
      .R_LAST_BIT  (HK_R_LAST_LSB),
      .R_HOLD_BEATS(HK_XBAR_R_HOLD_BEATS)
  ) u_xbar_resp (
      .clk_i          (aclk),
      .rst_ni         (top_fabric_rst_n),
      // From the subordinate ports
      .sub_b_valid_i  (top_sub_b_valid),
      .sub_b_ready_o  (top_sub_b_ready),
      .sub_b_id_i     (top_sub_b_id),
      .sub_b_resp_i   (top_sub_b_resp),
      .sub_r_valid_i  (top_sub_r_valid),
      .sub_r_ready_o  (top_sub_r_ready),
      .sub_r_id_i     (top_sub_r_id),
      .sub_r_payload_i(top_sub_r_payload),
      // From the managers' error responders
      .err_b_valid_i  (top_err_b_valid),
      .err_b_ready_o  (top_err_b_ready),
      .err_b_rid_i    (top_err_b_rid),
      .err_b_resp_i   (top_err_b_resp),
      .err_r_valid_i  (top_err_r_valid),
      .err_r_ready_o  (top_err_r_ready),
      .err_r_rid_i    (top_err_r_rid),
      .err_r_payload_i(top_err_r_payload),
      // To the manager nodes
      .mgr_b_valid_o  (top_b_valid),
      .mgr_b_ready_i  (top_b_ready),
      .mgr_b_rid_o    (top_b_rid),
      .mgr_b_resp_o   (top_b_resp),
      .mgr_r_valid_o  (top_r_valid),
      .mgr_r_ready_i  (top_r_ready),
      .mgr_r_rid_o    (top_r_rid),
      .mgr_r_payload_o(top_r_payload)
  );

  // ---------------------------------------------------------------------------------------
  // Subordinate ports: subordinate nodes (atomic engine, exclusive monitor, slices) and the
  // port-side conversion (width, then clock)
  genvar gs;
  generate
    for (gs = 0; gs < NS; gs = gs + 1) begin : g_sub
      localparam [31:0] DLSB = sub_data_lsb(gs);
      localparam integer PW = {16'd0, HK_SUB_PORT_DATA_W[16*gs+:16]};  // port data width
      localparam integer ASYNC = HK_SUB_PORT_ASYNC[gs] ? 1 : 0;
      localparam integer NATIVE_EXCL = HK_SUB_NATIVE_EXCL[gs] ? 1 : 0;
      localparam integer NATIVE_ATOMIC = HK_SUB_NATIVE_ATOMIC[gs] ? 1 : 0;
      // AXI at the fabric width between the node and the port conversion.
      wire sbc_awvalid;
      wire sbc_awready;
      wire [FIW-1:0] sbc_awid;
      wire [ADDR_W-1:0] sbc_awaddr;
      wire [HK_LEN_W-1:0] sbc_awlen;
      wire [HK_SIZE_W-1:0] sbc_awsize;
      wire [HK_BURST_W-1:0] sbc_awburst;
      wire [HK_LOCK_W-1:0] sbc_awlock;
      wire [HK_CACHE_W-1:0] sbc_awcache;
      wire [HK_PROT_W-1:0] sbc_awprot;
      wire [HK_QOS_W-1:0] sbc_awqos;
      wire [HK_REGION_W-1:0] sbc_awregion;
      wire [USER_W-1:0] sbc_awuser;
      wire [HK_ATOP_W-1:0] sbc_awatop;
      wire sbc_wvalid;
      wire sbc_wready;
      wire [DATA_W-1:0] sbc_wdata;
      wire [DATA_W/8-1:0] sbc_wstrb;
      wire sbc_wlast;
      wire sbc_bvalid;
      wire sbc_bready;
      wire [FIW-1:0] sbc_bid;
      wire [HK_RESP_W-1:0] sbc_bresp;
      wire sbc_arvalid;
      wire sbc_arready;
      wire [FIW-1:0] sbc_arid;
      wire [ADDR_W-1:0] sbc_araddr;
      wire [HK_LEN_W-1:0] sbc_arlen;
      wire [HK_SIZE_W-1:0] sbc_arsize;
      wire [HK_BURST_W-1:0] sbc_arburst;
      wire [HK_LOCK_W-1:0] sbc_arlock;
      wire [HK_CACHE_W-1:0] sbc_arcache;
      wire [HK_PROT_W-1:0] sbc_arprot;
      wire [HK_QOS_W-1:0] sbc_arqos;
      wire [HK_REGION_W-1:0] sbc_arregion;
      wire [USER_W-1:0] sbc_aruser;
      wire sbc_rvalid;
      wire sbc_rready;
      wire [FIW-1:0] sbc_rid;
      wire [DATA_W-1:0] sbc_rdata;
      wire [HK_RESP_W-1:0] sbc_rresp;
      wire sbc_rlast;
      wire sbc_port_clk;  // the port's clock: sub_aclk[gs] if asynchronous, else aclk
      wire sbc_port_rst_n;  // the port side's reset

      if (ASYNC != 0) begin : g_async
        // The port side is reset by the port's own reset and by the fabric reset.
        assign sbc_port_clk = sub_aclk[gs];
        hk_reset_sync_dual #(
            .STAGES(2)
        ) u_port_rst_sync (
            .clk_i   (sub_aclk[gs]),
            .rst_a_ni(sub_aresetn[gs]),
            .rst_b_ni(aresetn),
            .rst_no  (sbc_port_rst_n)
        );
      end else begin : g_sync
        assign sbc_port_clk   = aclk;
        assign sbc_port_rst_n = top_fabric_rst_n;
      end

      hk_sub_node #(
          .FID_W(FIW),
          .MGR_IDX_W(HK_MGR_IDX_W),
          .NUM_MGR(NFM),
          .RID_W(RIW),
          .ADDR_W(ADDR_W),
          .DATA_W(DATA_W),
          .USER_W(USER_W),
          .MGR_ID_W(MIW),
          .SLICE(HK_SUB_SLICE),
          .NATIVE_EXCL(NATIVE_EXCL),
          .NATIVE_ATOMIC(NATIVE_ATOMIC),
          .EXCL_MONITORS(HK_EXCL_MONITORS),
          .FW_REGIONS(HK_FW_REGIONS),
          .OUT_MAX(SUB_OUT_MAX),
          .TRK_RD(HK_SUB_TRK_RD),
          .TRK_WR(HK_SUB_TRK_WR),
          .TRK_TAG_W(HK_SUB_TRK_TAG_W),
          .ATOMIC_SLOTS(HK_ATOMIC_SLOTS),
          .EXCL_NONE(HK_SUB_EXCL_NONE[gs] ? 1 : 0),
          .FW_MGR_OUT_MAX((HK_MAX_OUT_RD > HK_MAX_OUT_WR) ? HK_MAX_OUT_RD : HK_MAX_OUT_WR),
          .FW_W_DEPTH(HK_W_ORDER_DEPTH),
          .FW_RESET_ALLOW(HK_FW_RESET_ALLOW)
      ) u_sub_node (
          .clk_i          (aclk),
          .rst_ni         (top_fabric_rst_n),
          // Firewall configuration and events
          .fw_cfg_i       (top_fw_cfg[gs*HK_FW_CFG_W+:HK_FW_CFG_W]),
          .fw_commit_req_i(top_fw_commit_req[gs]),
          .fw_commit_ack_o(top_fw_commit_ack[gs]),
          .flt_aw_valid_o (top_flt_valid[2*NFM+2*gs+1]),
          .flt_aw_rec_o   (top_flt_rec[(2*NFM+2*gs+1)*HK_FLT_SRC_W+:HK_FLT_SRC_W]),
          .flt_ar_valid_o (top_flt_valid[2*NFM+2*gs]),
          .flt_ar_rec_o   (top_flt_rec[(2*NFM+2*gs)*HK_FLT_SRC_W+:HK_FLT_SRC_W]),
          .evt_aw_deny_o  (top_unused_fw_aw_deny[gs]),
          .evt_ar_deny_o  (top_unused_fw_ar_deny[gs]),
          .evt_aw_drain_o (top_fw_evt_aw_drain[gs]),
          .evt_ar_drain_o (top_fw_evt_ar_drain[gs]),
          // Exclusive monitor event
          .excl_clr_o     (top_excl_clr[gs*NFM+:NFM]),
          .fw_hold_aw_o   (top_fw_hold_aw[gs*NFM+:NFM]),
          .fw_hold_ar_o   (top_fw_hold_ar[gs*NFM+:NFM]),
          // Fabric side
          .aw_valid_i     (top_sub_aw_valid[gs]),
          .aw_ready_o     (top_sub_aw_ready[gs]),
          .aw_id_i        (top_sub_aw_id[gs*FIW+:FIW]),
          .aw_payload_i   (top_sub_aw_payload[gs*HK_AX_W+:HK_AX_W]),
          .w_valid_i      (top_sub_w_valid[gs]),
          .w_ready_o      (top_sub_w_ready[gs]),
          .w_payload_i    (top_sub_w_payload[gs*HK_W_W+:HK_W_W]),
          .b_valid_o      (top_sub_b_valid[gs]),
          .b_ready_i      (top_sub_b_ready[gs]),
          .b_id_o         (top_sub_b_id[gs*FIW+:FIW]),
          .b_resp_o       (top_sub_b_resp[gs*HK_RESP_W+:HK_RESP_W]),
          .ar_valid_i     (top_sub_ar_valid[gs]),
          .ar_ready_o     (top_sub_ar_ready[gs]),
          .ar_id_i        (top_sub_ar_id[gs*FIW+:FIW]),
          .ar_payload_i   (top_sub_ar_payload[gs*HK_AX_W+:HK_AX_W]),
          .r_valid_o      (top_sub_r_valid[gs]),
          .r_ready_i      (top_sub_r_ready[gs]),
          .r_id_o         (top_sub_r_id[gs*FIW+:FIW]),
          .r_payload_o    (top_sub_r_payload[gs*HK_R_W+:HK_R_W]),
          // AXI at the fabric width, towards the port conversion
          .axi_awvalid_o  (sbc_awvalid),
          .axi_awready_i  (sbc_awready),
          .axi_awid_o     (sbc_awid),
          .axi_awaddr_o   (sbc_awaddr),
          .axi_awlen_o    (sbc_awlen),
          .axi_awsize_o   (sbc_awsize),
          .axi_awburst_o  (sbc_awburst),
          .axi_awlock_o   (sbc_awlock),
          .axi_awcache_o  (sbc_awcache),
          .axi_awprot_o   (sbc_awprot),
          .axi_awqos_o    (sbc_awqos),
          .axi_awregion_o (sbc_awregion),
          .axi_awuser_o   (sbc_awuser),
          .axi_awatop_o   (sbc_awatop),
          .axi_wvalid_o   (sbc_wvalid),
          .axi_wready_i   (sbc_wready),
          .axi_wdata_o    (sbc_wdata),
          .axi_wstrb_o    (sbc_wstrb),
          .axi_wlast_o    (sbc_wlast),
          .axi_bvalid_i   (sbc_bvalid),
          .axi_bready_o   (sbc_bready),
          .axi_bid_i      (sbc_bid),
          .axi_bresp_i    (sbc_bresp),
          .axi_arvalid_o  (sbc_arvalid),
          .axi_arready_i  (sbc_arready),
          .axi_arid_o     (sbc_arid),
          .axi_araddr_o   (sbc_araddr),
          .axi_arlen_o    (sbc_arlen),
          .axi_arsize_o   (sbc_arsize),
          .axi_arburst_o  (sbc_arburst),
          .axi_arlock_o   (sbc_arlock),
          .axi_arcache_o  (sbc_arcache),
          .axi_arprot_o   (sbc_arprot),
          .axi_arqos_o    (sbc_arqos),
          .axi_arregion_o (sbc_arregion),
          .axi_aruser_o   (sbc_aruser),
          .axi_rvalid_i   (sbc_rvalid),
          .axi_rready_o   (sbc_rready),
          .axi_rid_i      (sbc_rid),
          .axi_rdata_i    (sbc_rdata),
          .axi_rresp_i    (sbc_rresp),
          .axi_rlast_i    (sbc_rlast)
      );

      hk_sub_conv #(
          .ID_W       (FIW),
          .ADDR_W     (ADDR_W),
          .USER_W     (USER_W),
          .PORT_DATA_W(PW),
          .FAB_DATA_W (DATA_W),
          .ASYNC      (ASYNC),
          .MAX_OUT    (HK_PORT_MAX_OUT),
          .CDC_DEPTH  (HK_CDC_DEPTH),
          .CONV_SLICE (HK_SUB_CONV_SLICE[gs*10+:10])
      ) u_sub_conv (
          .port_clk_i   (sbc_port_clk),
          .port_rst_ni  (sbc_port_rst_n),
          .fab_clk_i    (aclk),
          .fab_rst_ni   (top_fabric_rst_n),
          // Fabric width, from the node
          .s_awvalid_i  (sbc_awvalid),
          .s_awready_o  (sbc_awready),
          .s_awid_i     (sbc_awid),
          .s_awaddr_i   (sbc_awaddr),
          .s_awlen_i    (sbc_awlen),
          .s_awsize_i   (sbc_awsize),
          .s_awburst_i  (sbc_awburst),
          .s_awlock_i   (sbc_awlock),
          .s_awcache_i  (sbc_awcache),
          .s_awprot_i   (sbc_awprot),
          .s_awqos_i    (sbc_awqos),
          .s_awregion_i (sbc_awregion),
          .s_awuser_i   (sbc_awuser),
          .s_awatop_i   (sbc_awatop),
          .s_wvalid_i   (sbc_wvalid),
          .s_wready_o   (sbc_wready),
          .s_wdata_i    (sbc_wdata),
          .s_wstrb_i    (sbc_wstrb),
          .s_wlast_i    (sbc_wlast),
          .s_bvalid_o   (sbc_bvalid),
          .s_bready_i   (sbc_bready),
          .s_bid_o      (sbc_bid),
          .s_bresp_o    (sbc_bresp),
          .s_arvalid_i  (sbc_arvalid),
          .s_arready_o  (sbc_arready),
          .s_arid_i     (sbc_arid),
          .s_araddr_i   (sbc_araddr),
          .s_arlen_i    (sbc_arlen),
          .s_arsize_i   (sbc_arsize),
          .s_arburst_i  (sbc_arburst),
          .s_arlock_i   (sbc_arlock),
          .s_arcache_i  (sbc_arcache),
          .s_arprot_i   (sbc_arprot),
          .s_arqos_i    (sbc_arqos),
          .s_arregion_i (sbc_arregion),
          .s_aruser_i   (sbc_aruser),
          .s_rvalid_o   (sbc_rvalid),
          .s_rready_i   (sbc_rready),
          .s_rid_o      (sbc_rid),
          .s_rdata_o    (sbc_rdata),
          .s_rresp_o    (sbc_rresp),
          .s_rlast_o    (sbc_rlast),
          // Subordinate gs's pins
          .m_awvalid_o  (sub_awvalid[gs]),
          .m_awready_i  (sub_awready[gs]),
          .m_awid_o     (sub_awid[gs*FIW+:FIW]),
          .m_awaddr_o   (sub_awaddr[gs*ADDR_W+:ADDR_W]),
          .m_awlen_o    (sub_awlen[gs*HK_LEN_W+:HK_LEN_W]),
          .m_awsize_o   (sub_awsize[gs*HK_SIZE_W+:HK_SIZE_W]),
          .m_awburst_o  (sub_awburst[gs*HK_BURST_W+:HK_BURST_W]),
          .m_awlock_o   (sub_awlock[gs*HK_LOCK_W+:HK_LOCK_W]),
          .m_awcache_o  (sub_awcache[gs*HK_CACHE_W+:HK_CACHE_W]),
          .m_awprot_o   (sub_awprot[gs*HK_PROT_W+:HK_PROT_W]),
          .m_awqos_o    (sub_awqos[gs*HK_QOS_W+:HK_QOS_W]),
          .m_awregion_o (sub_awregion[gs*HK_REGION_W+:HK_REGION_W]),
          .m_awuser_o   (sub_awuser[gs*USER_W+:USER_W]),
          .m_awatop_o   (sub_awatop[gs*HK_ATOP_W+:HK_ATOP_W]),
          .m_wvalid_o   (sub_wvalid[gs]),
          .m_wready_i   (sub_wready[gs]),
          .m_wdata_o    (sub_wdata[DLSB+:PW]),
          .m_wstrb_o    (sub_wstrb[DLSB/8+:PW/8]),
          .m_wlast_o    (sub_wlast[gs]),
          .m_bvalid_i   (sub_bvalid[gs]),
          .m_bready_o   (sub_bready[gs]),
          .m_bid_i      (sub_bid[gs*FIW+:FIW]),
          .m_bresp_i    (sub_bresp[gs*HK_RESP_W+:HK_RESP_W]),
          .m_arvalid_o  (sub_arvalid[gs]),
          .m_arready_i  (sub_arready[gs]),
          .m_arid_o     (sub_arid[gs*FIW+:FIW]),
          .m_araddr_o   (sub_araddr[gs*ADDR_W+:ADDR_W]),
          .m_arlen_o    (sub_arlen[gs*HK_LEN_W+:HK_LEN_W]),
          .m_arsize_o   (sub_arsize[gs*HK_SIZE_W+:HK_SIZE_W]),
          .m_arburst_o  (sub_arburst[gs*HK_BURST_W+:HK_BURST_W]),
          .m_arlock_o   (sub_arlock[gs*HK_LOCK_W+:HK_LOCK_W]),
          .m_arcache_o  (sub_arcache[gs*HK_CACHE_W+:HK_CACHE_W]),
          .m_arprot_o   (sub_arprot[gs*HK_PROT_W+:HK_PROT_W]),
          .m_arqos_o    (sub_arqos[gs*HK_QOS_W+:HK_QOS_W]),
          .m_arregion_o (sub_arregion[gs*HK_REGION_W+:HK_REGION_W]),
          .m_aruser_o   (sub_aruser[gs*USER_W+:USER_W]),
          .m_rvalid_i   (sub_rvalid[gs]),
          .m_rready_o   (sub_rready[gs]),
          .m_rid_i      (sub_rid[gs*FIW+:FIW]),
          .m_rdata_i    (sub_rdata[DLSB+:PW]),
          .m_rresp_i    (sub_rresp[gs*HK_RESP_W+:HK_RESP_W]),
          .m_rlast_i    (sub_rlast[gs]),
          // Clock converter status
          .port_down_o  (top_unused_sub_port_down[gs]),
          .port_wr_out_o(top_unused_sub_port_wr_out[gs*PCW+:PCW]),
          .port_rd_out_o(top_unused_sub_port_rd_out[gs*PCW+:PCW])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Register block: hk_regs runs on aclk with the fabric reset; hk_apb_cdc carries the APB4
  // transfers from pclk (the decode-error events therefore enter hk_regs without a crossing,
  // and irq is a register on aclk).
  wire        top_regs_psel;
  wire        top_regs_penable;
  wire        top_regs_pwrite;
  wire [15:0] top_regs_paddr;
  wire [31:0] top_regs_pwdata;
  wire [ 3:0] top_regs_pstrb;
  wire [ 2:0] top_regs_pprot;
  wire        top_regs_pready;
  wire [31:0] top_regs_prdata;
  wire        top_regs_pslverr;

  hk_apb_cdc u_apb_cdc (
      .pclk_i     (pclk),
      .presetn_i  (top_apb_rst_n),
      .s_psel_i   (psel),
      .s_penable_i(penable),
      .s_pwrite_i (pwrite),
      .s_paddr_i  (paddr),
      .s_pwdata_i (pwdata),
      .s_pstrb_i  (pstrb),
      .s_pprot_i  (pprot),
      .s_pready_o (pready),
      .s_prdata_o (prdata),
      .s_pslverr_o(pslverr),
      .aclk_i     (aclk),
      .aresetn_i  (top_fabric_rst_n),
      .m_psel_o   (top_regs_psel),
      .m_penable_o(top_regs_penable),
      .m_pwrite_o (top_regs_pwrite),
      .m_paddr_o  (top_regs_paddr),
      .m_pwdata_o (top_regs_pwdata),
      .m_pstrb_o  (top_regs_pstrb),
      .m_pprot_o  (top_regs_pprot),
      .m_pready_i (top_regs_pready),
      .m_prdata_i (top_regs_prdata),
      .m_pslverr_i(top_regs_pslverr)
  );

  // Register bus from hk_regs to the units' register blocks (Hickory-AXI registers, "Register
  // bus"): one request bus, and per block an acknowledge, read data and error, combined by OR
  // (a block drives zeros except in its acknowledge cycle). A block not built in this release
  // has its three wires tied to 0; hk_regs answers its range with PSLVERR after a timeout.
  wire        top_rb_req;
  wire        top_rb_write;
  wire [15:0] top_rb_addr;
  wire [31:0] top_rb_wdata;
  wire [ 3:0] top_rb_strb;
  wire [ 2:0] top_rb_prot;
  wire        top_rb_ack;
  wire [31:0] top_rb_rdata;
  wire        top_rb_err;
  wire        top_rb_ack_qos;
  wire [31:0] top_rb_rdata_qos;
  wire        top_rb_err_qos;
  wire        top_rb_ack_fw;
  wire [31:0] top_rb_rdata_fw;
  wire        top_rb_err_fw;
  wire        top_rb_ack_flog;
  wire [31:0] top_rb_rdata_flog;
  wire        top_rb_err_flog;
  wire        top_rb_ack_perf;
  wire [31:0] top_rb_rdata_perf;
  wire        top_rb_err_perf;
  wire        top_rb_ack_trace;
  wire [31:0] top_rb_rdata_trace;
  wire        top_rb_err_trace;
  wire        top_rb_ack_dbg;
  wire [31:0] top_rb_rdata_dbg;
  wire        top_rb_err_dbg;

  wire        top_rb_ack_snap;
  wire [31:0] top_rb_rdata_snap;
  wire        top_rb_err_snap;

  // Every unit block drives its own top_rb_* wires (u_qos_regs, u_fw_regs, u_fault_log,
  // u_perf, u_trace, u_dbg_mgr, u_snap).

  assign top_rb_ack = top_rb_ack_qos | top_rb_ack_fw | top_rb_ack_flog | top_rb_ack_perf |
      top_rb_ack_trace | top_rb_ack_dbg | top_rb_ack_snap;
  assign top_rb_rdata = top_rb_rdata_qos | top_rb_rdata_fw | top_rb_rdata_flog |
      top_rb_rdata_perf | top_rb_rdata_trace | top_rb_rdata_dbg | top_rb_rdata_snap;
  assign top_rb_err = top_rb_err_qos | top_rb_err_fw | top_rb_err_flog | top_rb_err_perf |
      top_rb_err_trace | top_rb_err_dbg | top_rb_err_snap;

  // Debug manager (doc/units/dbg.rst): fabric manager HK_DBG_IDX, driven from its registers
  // at 0x3400-0x3FFF; its AXI (dbm_*) goes to the manager node g_dbg, its events to
  // IRQ_STATUS bits HK_IRQ_DBG_DONE and HK_IRQ_DBG_ERR.
  wire top_irq_dbg_done;  // a debug-manager transfer completed
  wire top_irq_dbg_err;  // a START was refused, or a transfer ended with SLVERR or DECERR

  hk_dbg_mgr #(
      .ADDR_W  (ADDR_W),
      .DATA_W  (DATA_W),
      .USER_W  (USER_W),
      .MGR_ID_W(MIW)
  ) u_dbg_mgr (
      .clk_i      (aclk),
      .rst_ni     (top_fabric_rst_n),
      .rb_req_i   (top_rb_req),
      .rb_write_i (top_rb_write),
      .rb_addr_i  (top_rb_addr),
      .rb_wdata_i (top_rb_wdata),
      .rb_strb_i  (top_rb_strb),
      .rb_prot_i  (top_rb_prot),
      .rb_ack_o   (top_rb_ack_dbg),
      .rb_rdata_o (top_rb_rdata_dbg),
      .rb_err_o   (top_rb_err_dbg),
      .m_awvalid_o(dbm_awvalid),
      .m_awready_i(dbm_awready),
      .m_awid_o   (dbm_awid),
      .m_awaddr_o (dbm_awaddr),
      .m_awlen_o  (dbm_awlen),
      .m_awsize_o (dbm_awsize),
      .m_awburst_o(dbm_awburst),
      .m_awlock_o (dbm_awlock),
      .m_awcache_o(dbm_awcache),
      .m_awprot_o (dbm_awprot),
      .m_awqos_o  (dbm_awqos),
      .m_awuser_o (dbm_awuser),
      .m_awatop_o (dbm_awatop),
      .m_wvalid_o (dbm_wvalid),
      .m_wready_i (dbm_wready),
      .m_wdata_o  (dbm_wdata),
      .m_wstrb_o  (dbm_wstrb),
      .m_wlast_o  (dbm_wlast),
      .m_bvalid_i (dbm_bvalid),
      .m_bready_o (dbm_bready),
      .m_bid_i    (dbm_bid),
      .m_bresp_i  (dbm_bresp),
      .m_arvalid_o(dbm_arvalid),
      .m_arready_i(dbm_arready),
      .m_arid_o   (dbm_arid),
      .m_araddr_o (dbm_araddr),
      .m_arlen_o  (dbm_arlen),
      .m_arsize_o (dbm_arsize),
      .m_arburst_o(dbm_arburst),
      .m_arlock_o (dbm_arlock),
      .m_arcache_o(dbm_arcache),
      .m_arprot_o (dbm_arprot),
      .m_arqos_o  (dbm_arqos),
      .m_aruser_o (dbm_aruser),
      .m_rvalid_i (dbm_rvalid),
      .m_rready_o (dbm_rready),
      .m_rid_i    (dbm_rid),
      .m_rdata_i  (dbm_rdata),
      .m_rresp_i  (dbm_rresp),
      .m_rlast_i  (dbm_rlast),
      .evt_done_o (top_irq_dbg_done),
      .evt_err_o  (top_irq_dbg_err)
  );

  // Outstanding-transaction snapshot (0x4000-0x7FFF): a frozen copy of every fabric manager
  // node's remapper tables, reorder occupancy and oldest-transaction ages (the debug manager's
  // last); never stalls traffic.
  hk_snap #(
      .NUM_FMGR    (NFM),
      .MGR_ID_W    (MIW),
      .SUB_IDX_W   (SIW),
      .RID_W       (RIW),
      .TAG_RD_W    (TAG_RD_W),
      .TAG_WR_W    (TAG_WR_W),
      .MAX_OUT_RD_M({DBG_MAX_OUT_RD[7:0], {NM{HK_MAX_OUT_RD[7:0]}}}),
      .MAX_OUT_WR_M({DBG_MAX_OUT_WR[7:0], {NM{HK_MAX_OUT_WR[7:0]}}})
  ) u_snap (
      .clk_i       (aclk),
      .rst_ni      (top_fabric_rst_n),
      // Register bus
      .rb_req_i    (top_rb_req),
      .rb_write_i  (top_rb_write),
      .rb_addr_i   (top_rb_addr),
      .rb_wdata_i  (top_rb_wdata),
      .rb_strb_i   (top_rb_strb),
      .rb_prot_i   (top_rb_prot),
      .rb_ack_o    (top_rb_ack_snap),
      .rb_rdata_o  (top_rb_rdata_snap),
      .rb_err_o    (top_rb_err_snap),
      // Time base
      .time_i      (top_time),
      // Manager nodes
      .rd_valid_i  (top_snp_rd_valid),
      .rd_id_i     (top_snp_rd_id),
      .rd_dest_i   (top_snp_rd_dest),
      .rd_cnt_i    (top_snp_rd_cnt),
      .rd_total_i  (top_snp_rd_total),
      .rd_beats_i  (top_snp_rd_beats),
      .wr_valid_i  (top_snp_wr_valid),
      .wr_id_i     (top_snp_wr_id),
      .wr_dest_i   (top_snp_wr_dest),
      .wr_cnt_i    (top_snp_wr_cnt),
      .wr_total_i  (top_snp_wr_total),
      .wr_held_i   (top_snp_wr_held),
      .rd_acc_i    (top_snp_rd_acc),
      .rd_acc_tag_i(top_snp_rd_acc_tag),
      .rd_cpl_i    (top_snp_rd_cpl),
      .rd_cpl_tag_i(top_snp_rd_cpl_tag),
      .wr_acc_i    (top_snp_wr_acc),
      .wr_acc_tag_i(top_snp_wr_acc_tag),
      .wr_cpl_i    (top_snp_wr_cpl),
      .wr_cpl_tag_i(top_snp_wr_cpl_tag)
  );

  // Performance monitor (doc/units/perf.rst): observes the manager ports, the arbiters and the
  // subordinate nodes' fabric-side streams; never stalls traffic.
  wire top_irq_perf;
  wire top_perf_trig;  // counter threshold trigger (to the trace)

  genvar gps;
  generate
    for (gps = 0; gps < NS; gps = gps + 1) begin : g_perf_sub
      assign top_ps_ar_qos[gps*HK_QOS_W+:HK_QOS_W] =
          top_sub_ar_payload[gps*HK_AX_W+HK_AX_QOS_LSB+:HK_QOS_W];
      assign top_ps_ar_addr[gps*ADDR_W+:ADDR_W] =
          top_sub_ar_payload[gps*HK_AX_W+HK_AX_ADDR_LSB+:ADDR_W];
      assign top_ps_ar_len[gps*HK_LEN_W+:HK_LEN_W] =
          top_sub_ar_payload[gps*HK_AX_W+HK_AX_LEN_LSB+:HK_LEN_W];
      assign top_ps_aw_qos[gps*HK_QOS_W+:HK_QOS_W] =
          top_sub_aw_payload[gps*HK_AX_W+HK_AX_QOS_LSB+:HK_QOS_W];
      assign top_ps_aw_addr[gps*ADDR_W+:ADDR_W] =
          top_sub_aw_payload[gps*HK_AX_W+HK_AX_ADDR_LSB+:ADDR_W];
      assign top_ps_aw_len[gps*HK_LEN_W+:HK_LEN_W] =
          top_sub_aw_payload[gps*HK_AX_W+HK_AX_LEN_LSB+:HK_LEN_W];
    end
  endgenerate

  // Monitor source binding (performance monitor page, "Source binding"): with more than 16
  // sources (smartnic-main) group g reaches the ports of index g mod 8, else every port.
  localparam integer PERF_BIND = (2 * (NM + NS) > 16) ? 8 : 1;

  hk_perf #(
      .NUM_MGR (NM),
      .NUM_FMGR(NFM),
      .NUM_SUB (NS),
      .GROUPS  (HK_PERF_GROUPS),
      .BIND    (PERF_BIND),
      .ADDR_W  (ADDR_W),
      .MGR_ID_W(MIW),
      .FID_W   (FIW)
  ) u_perf (
      .clk_i             (aclk),
      .rst_ni            (top_fabric_rst_n),
      // Register bus
      .rb_req_i          (top_rb_req),
      .rb_write_i        (top_rb_write),
      .rb_addr_i         (top_rb_addr),
      .rb_wdata_i        (top_rb_wdata),
      .rb_strb_i         (top_rb_strb),
      .rb_ack_o          (top_rb_ack_perf),
      .rb_rdata_o        (top_rb_rdata_perf),
      .rb_err_o          (top_rb_err_perf),
      .irq_o             (top_irq_perf),
      .trig_o            (top_perf_trig),
      // Manager ports
      .m_ar_valid_i      (top_pm_ar_valid),
      .m_ar_ready_i      (top_pm_ar_ready),
      .m_ar_id_i         (top_pm_ar_id),
      .m_ar_qos_i        (top_pm_ar_qos),
      .m_ar_addr_i       (top_pm_ar_addr),
      .m_ar_len_i        (top_pm_ar_len),
      .m_r_valid_i       (top_pm_r_valid),
      .m_r_ready_i       (top_pm_r_ready),
      .m_r_id_i          (top_pm_r_id),
      .m_aw_valid_i      (top_pm_aw_valid),
      .m_aw_ready_i      (top_pm_aw_ready),
      .m_aw_id_i         (top_pm_aw_id),
      .m_aw_qos_i        (top_pm_aw_qos),
      .m_aw_addr_i       (top_pm_aw_addr),
      .m_aw_len_i        (top_pm_aw_len),
      .m_w_valid_i       (top_pm_w_valid),
      .m_w_ready_i       (top_pm_w_ready),
      .m_b_id_i          (top_pm_b_id),
      .m_ar_req_i        (top_ar_valid[NM-1:0]),
      .m_aw_req_i        (top_aw_valid[NM-1:0]),
      .m_rd_stall_full_i (top_rd_stall_full),
      .m_rd_stall_dest_i (top_rd_stall_dest),
      .m_rd_stall_space_i(top_rd_stall_space),
      .m_wr_stall_full_i (top_wr_stall_full),
      .m_rd_qos_stall_i  (top_qos_rd_stall),
      .m_wr_qos_stall_i  (top_qos_wr_stall),
      .m_lat_rd_valid_i  (top_lat_rd_valid),
      .m_lat_rd_cycles_i (top_lat_rd_cycles),
      .m_lat_wr_valid_i  (top_lat_wr_valid),
      .m_lat_wr_cycles_i (top_lat_wr_cycles),
      // Subordinate nodes' fabric-side streams
      .s_ar_valid_i      (top_sub_ar_valid),
      .s_ar_ready_i      (top_sub_ar_ready),
      .s_ar_id_i         (top_sub_ar_id),
      .s_ar_qos_i        (top_ps_ar_qos),
      .s_ar_addr_i       (top_ps_ar_addr),
      .s_ar_len_i        (top_ps_ar_len),
      .s_r_valid_i       (top_sub_r_valid),
      .s_r_ready_i       (top_sub_r_ready),
      .s_aw_valid_i      (top_sub_aw_valid),
      .s_aw_ready_i      (top_sub_aw_ready),
      .s_aw_id_i         (top_sub_aw_id),
      .s_aw_qos_i        (top_ps_aw_qos),
      .s_aw_addr_i       (top_ps_aw_addr),
      .s_aw_len_i        (top_ps_aw_len),
      .s_w_valid_i       (top_sub_w_valid),
      .s_w_ready_i       (top_sub_w_ready),
      .s_ar_drain_i      (top_fw_ar_drain),
      .s_aw_drain_i      (top_fw_aw_drain),
      // Arbiters and W order
      .arb_req_i         (top_arb_evt_req),
      .arb_take_i        (top_arb_evt_take),
      .arb_lvl1_i        (top_arb_evt_lvl1),
      .arb_owner_i       (top_arb_evt_owner),
      .arb_reserved_i    (top_arb_evt_reserved),
      .w_order_wait_i    (top_w_order_wait)
  );


  // ---------------------------------------------------------------------------------------
  // Transaction trace (doc/units/trace.rst): requests at the request crossbar's inputs
  // (valid, ready, decoded subordinate, AX payload fields), decode-error requests, B and R
  // (valid, ready, RLAST) at the manager nodes' fabric-side AXI; it forms the handshakes
  // itself and observes only.
  wire [NM-1:0] top_trc_aw_valid;
  wire [NM-1:0] top_trc_aw_ready;
  wire [NM*ADDR_W-1:0] top_trc_aw_addr;
  wire [NM*HK_LEN_W-1:0] top_trc_aw_len;
  wire [NM*HK_SIZE_W-1:0] top_trc_aw_size;
  wire [NM*HK_BURST_W-1:0] top_trc_aw_burst;
  wire [NM*MIW-1:0] top_trc_aw_id;
  wire [NM-1:0] top_trc_ar_valid;
  wire [NM-1:0] top_trc_ar_ready;
  wire [NM*ADDR_W-1:0] top_trc_ar_addr;
  wire [NM*HK_LEN_W-1:0] top_trc_ar_len;
  wire [NM*HK_SIZE_W-1:0] top_trc_ar_size;
  wire [NM*HK_BURST_W-1:0] top_trc_ar_burst;
  wire [NM*MIW-1:0] top_trc_ar_id;
  wire [NM-1:0] top_trc_derr_aw_valid;
  wire [NM*ADDR_W-1:0] top_trc_derr_aw_addr;
  wire [NM*MIW-1:0] top_trc_derr_aw_id;
  wire [NM-1:0] top_trc_derr_ar_valid;
  wire [NM*ADDR_W-1:0] top_trc_derr_ar_addr;
  wire [NM*MIW-1:0] top_trc_derr_ar_id;

  genvar gt;
  generate
    for (gt = 0; gt < NM; gt = gt + 1) begin : g_trc_tap
      localparam integer AXL = gt * HK_AX_W;  // manager gt's AX payload
      assign top_trc_aw_valid[gt] = top_aw_valid[gt];
      assign top_trc_aw_ready[gt] = top_aw_ready[gt];
      assign top_trc_aw_addr[gt*ADDR_W+:ADDR_W] = top_aw_payload[AXL+HK_AX_ADDR_LSB+:ADDR_W];
      assign top_trc_aw_len[gt*HK_LEN_W+:HK_LEN_W] = top_aw_payload[AXL+HK_AX_LEN_LSB+:HK_LEN_W];
      assign top_trc_aw_size[gt*HK_SIZE_W+:HK_SIZE_W] =
          top_aw_payload[AXL+HK_AX_SIZE_LSB+:HK_SIZE_W];
      assign top_trc_aw_burst[gt*HK_BURST_W+:HK_BURST_W] =
          top_aw_payload[AXL+HK_AX_BURST_LSB+:HK_BURST_W];
      assign top_trc_aw_id[gt*MIW+:MIW] = top_aw_payload[AXL+HK_AX_MID_LSB+:MIW];
      assign top_trc_ar_valid[gt] = top_ar_valid[gt];
      assign top_trc_ar_ready[gt] = top_ar_ready[gt];
      assign top_trc_ar_addr[gt*ADDR_W+:ADDR_W] = top_ar_payload[AXL+HK_AX_ADDR_LSB+:ADDR_W];
      assign top_trc_ar_len[gt*HK_LEN_W+:HK_LEN_W] = top_ar_payload[AXL+HK_AX_LEN_LSB+:HK_LEN_W];
      assign top_trc_ar_size[gt*HK_SIZE_W+:HK_SIZE_W] =
          top_ar_payload[AXL+HK_AX_SIZE_LSB+:HK_SIZE_W];
      assign top_trc_ar_burst[gt*HK_BURST_W+:HK_BURST_W] =
          top_ar_payload[AXL+HK_AX_BURST_LSB+:HK_BURST_W];
      assign top_trc_ar_id[gt*MIW+:MIW] = top_ar_payload[AXL+HK_AX_MID_LSB+:MIW];
      // Decode-error events: bit 2m is the read of manager m, bit 2m+1 the write.
      assign top_trc_derr_aw_valid[gt] = top_derr_valid[2*gt+1];
      assign top_trc_derr_aw_addr[gt*ADDR_W+:ADDR_W] = top_derr_addr[(2*gt+1)*ADDR_W+:ADDR_W];
      assign top_trc_derr_aw_id[gt*MIW+:MIW] = top_derr_id[(2*gt+1)*MIW+:MIW];
      assign top_trc_derr_ar_valid[gt] = top_derr_valid[2*gt];
      assign top_trc_derr_ar_addr[gt*ADDR_W+:ADDR_W] = top_derr_addr[(2*gt)*ADDR_W+:ADDR_W];
      assign top_trc_derr_ar_id[gt*MIW+:MIW] = top_derr_id[(2*gt)*MIW+:MIW];
    end
  endgenerate

  wire top_irq_trace;  // the trace stopped (full in stop mode, or a trigger)

  // Trace triggers: the fault log's "fault logged" pulse, and the performance monitor's counter
  // threshold pulse (PERF_THR_SEL, PERF_THR_VAL; from u_perf).
  wire top_irq_fault;  // a fault was logged (from u_fault_log)
  wire top_irq_fault_ovf;  // a fault was not logged (from u_fault_log)
  wire top_trig_fault;
  wire top_trig_perf;
  assign top_trig_fault = top_irq_fault;
  assign top_trig_perf  = top_perf_trig;

  hk_trace #(
      .NUM_MGR  (NM),
      .NUM_SUB  (NS),
      .SUB_IDX_W(SIW),
      .ADDR_W   (ADDR_W),
      .MGR_ID_W (MIW),
      .ENTRIES  (HK_TRACE_ENTRIES),
      .ENTRY_W  (HK_TRACE_ENTRY_W),
      .SRC_DEPTH(2),
      .LAT_DELAY(0)
  ) u_trace (
      .clk_i          (aclk),
      .rst_ni         (top_fabric_rst_n),
      .time_i         (top_time),
      // Requests at the request crossbar's inputs
      .req_aw_valid_i (top_trc_aw_valid),
      .req_aw_ready_i (top_trc_aw_ready),
      .req_aw_sub_i   (top_aw_sub[NM*SIW-1:0]),
      .req_aw_addr_i  (top_trc_aw_addr),
      .req_aw_len_i   (top_trc_aw_len),
      .req_aw_size_i  (top_trc_aw_size),
      .req_aw_burst_i (top_trc_aw_burst),
      .req_aw_id_i    (top_trc_aw_id),
      .req_ar_valid_i (top_trc_ar_valid),
      .req_ar_ready_i (top_trc_ar_ready),
      .req_ar_sub_i   (top_ar_sub[NM*SIW-1:0]),
      .req_ar_addr_i  (top_trc_ar_addr),
      .req_ar_len_i   (top_trc_ar_len),
      .req_ar_size_i  (top_trc_ar_size),
      .req_ar_burst_i (top_trc_ar_burst),
      .req_ar_id_i    (top_trc_ar_id),
      // Decode-error requests
      .derr_aw_valid_i(top_trc_derr_aw_valid),
      .derr_aw_addr_i (top_trc_derr_aw_addr),
      .derr_aw_id_i   (top_trc_derr_aw_id),
      .derr_ar_valid_i(top_trc_derr_ar_valid),
      .derr_ar_addr_i (top_trc_derr_ar_addr),
      .derr_ar_id_i   (top_trc_derr_ar_id),
      // Responses at the manager nodes' fabric-side AXI
      .rsp_b_valid_i  (top_trc_b_valid),
      .rsp_b_ready_i  (top_trc_b_ready),
      .rsp_b_id_i     (top_trc_b_id),
      .rsp_b_resp_i   (top_trc_b_resp),
      .rsp_r_valid_i  (top_trc_r_valid),
      .rsp_r_ready_i  (top_trc_r_ready),
      .rsp_r_last_i   (top_trc_r_last),
      .rsp_r_id_i     (top_trc_r_id),
      .rsp_r_resp_i   (top_trc_r_resp),
      // Latency unit
      .lat_wr_valid_i (top_lat_wr_valid),
      .lat_wr_cycles_i(top_lat_wr_cycles),
      .lat_rd_valid_i (top_lat_rd_valid),
      .lat_rd_cycles_i(top_lat_rd_cycles),
      // Triggers
      .trig_fault_i   (top_trig_fault),
      .trig_perf_i    (top_trig_perf),
      // Register bus
      .rb_req_i       (top_rb_req),
      .rb_write_i     (top_rb_write),
      .rb_addr_i      (top_rb_addr),
      .rb_wdata_i     (top_rb_wdata),
      .rb_strb_i      (top_rb_strb),
      .rb_prot_i      (top_rb_prot),
      .rb_ack_o       (top_rb_ack_trace),
      .rb_rdata_o     (top_rb_rdata_trace),
      .rb_err_o       (top_rb_err_trace),
      // Interrupt event
      .irq_o          (top_irq_trace)
  );

  // Firewall register blocks (0x1000-0x1FFF): shadow tables and commits of every subordinate.
  hk_fw_regs #(
      .NUM_MGR    (NFM),
      .NUM_SUB    (NS),
      .ADDR_W     (ADDR_W),
      .MGR_ID_W   (MIW),
      .FW_REGIONS (HK_FW_REGIONS),
      .RESET_ALLOW(HK_FW_RESET_ALLOW)
  ) u_fw_regs (
      .clk_i       (aclk),
      .rst_ni      (top_fabric_rst_n),
      .rb_req_i    (top_rb_req),
      .rb_write_i  (top_rb_write),
      .rb_addr_i   (top_rb_addr),
      .rb_wdata_i  (top_rb_wdata),
      .rb_strb_i   (top_rb_strb),
      .rb_prot_i   (top_rb_prot),
      .rb_ack_o    (top_rb_ack_fw),
      .rb_rdata_o  (top_rb_rdata_fw),
      .rb_err_o    (top_rb_err_fw),
      .lock_i      (top_fw_lock),
      .secure_i    (top_fw_secure),
      .cfg_o       (top_fw_cfg),
      .commit_req_o(top_fw_commit_req),
      .commit_ack_i(top_fw_commit_ack),
      .pending_o   (top_fw_pending),
      .overlap_o   (top_fw_overlap),
      .bad_o       (top_fw_bad),
      .cfg_evt_o   (top_fw_cfg_evt)
  );

  // Fault records of the decode errors and 4 KB crossings (manager nodes, the debug manager's
  // included): cause and protocol code from the node, region 0, the fabric manager index in
  // the manager field, AxLOCK and AWATOP (0 for a read).
  genvar ge;
  generate
    for (ge = 0; ge < 2 * NFM; ge = ge + 1) begin : g_derr_rec
      localparam integer MGR = ge / 2;
      assign top_flt_valid[ge] = top_derr_valid[ge];
      assign top_flt_rec[ge*HK_FLT_SRC_W+:HK_FLT_SRC_W] = {
        top_derr_proto[ge*HK_FLT_PROTO_W+:HK_FLT_PROTO_W],
        HK_FLT_PERM_NONE,
        top_derr_atop[ge*HK_ATOP_W+:HK_ATOP_W],
        top_derr_lock[ge],
        {HK_FLT_IDX_W{1'b0}},
        top_derr_cause[ge*HK_FLT_CAUSE_W+:HK_FLT_CAUSE_W],
        MGR[HK_FLT_IDX_W-1:0],
        top_derr_id[ge*MIW+:MIW],
        top_derr_prot[ge*HK_PROT_W+:HK_PROT_W],
        top_derr_size[ge*HK_SIZE_W+:HK_SIZE_W],
        top_derr_len[ge*HK_LEN_W+:HK_LEN_W],
        top_derr_addr[ge*ADDR_W+:ADDR_W]
      };
    end
    // A read carries no AWATOP.
    for (ge = 0; ge < NFM; ge = ge + 1) begin : g_derr_ar_atop
      assign top_derr_atop[(2*ge)*HK_ATOP_W+:HK_ATOP_W] = {HK_ATOP_W{1'b0}};
    end
    // WLAST faults: cause PROTO, code WLAST, the burst's AWLEN; no address, ID or attributes
    // (the W channel carries none and the node keeps only AWLEN per burst).
    for (ge = 0; ge < NFM; ge = ge + 1) begin : g_wflt_rec
      localparam integer EVT = 2 * NFM + 2 * NS + ge;
      localparam integer MGR = ge;
      assign top_flt_valid[EVT] = top_wflt_valid[ge];
      assign top_flt_rec[EVT*HK_FLT_SRC_W+:HK_FLT_SRC_W] = {
        HK_FLT_PROTO_WLAST,
        HK_FLT_PERM_NONE,
        {HK_ATOP_W{1'b0}},
        {HK_LOCK_W{1'b0}},
        {HK_FLT_IDX_W{1'b0}},
        HK_FLT_CAUSE_PROTO,
        MGR[HK_FLT_IDX_W-1:0],
        {MIW{1'b0}},
        {HK_PROT_W{1'b0}},
        {HK_SIZE_W{1'b0}},
        top_wflt_len[ge*HK_LEN_W+:HK_LEN_W],
        {ADDR_W{1'b0}}
      };
    end
  endgenerate

  // Fault log and the global firewall words (0x0C00-0x0FFF).

  hk_fault_log_regs #(
      .NUM_MGR   (NFM),
      .NUM_SUB   (NS),
      .ADDR_W    (ADDR_W),
      .MGR_ID_W  (MIW),
      .FW_REGIONS(HK_FW_REGIONS),
      .DEPTH     (HK_FAULT_LOG_DEPTH)
  ) u_fault_log (
      .clk_i       (aclk),
      .rst_ni      (top_fabric_rst_n),
      .rb_req_i    (top_rb_req),
      .rb_write_i  (top_rb_write),
      .rb_addr_i   (top_rb_addr),
      .rb_wdata_i  (top_rb_wdata),
      .rb_strb_i   (top_rb_strb),
      .rb_prot_i   (top_rb_prot),
      .rb_ack_o    (top_rb_ack_flog),
      .rb_rdata_o  (top_rb_rdata_flog),
      .rb_err_o    (top_rb_err_flog),
      .evt_valid_i (top_flt_valid),
      .evt_rec_i   (top_flt_rec),
      .time_i      (top_time),
      .lock_o      (top_fw_lock),
      .secure_o    (top_fw_secure),
      .fw_pending_i(top_fw_pending),
      .fw_overlap_i(top_fw_overlap),
      .fw_bad_i    (top_fw_bad),
      .irq_fault_o (top_irq_fault),
      .irq_ovf_o   (top_irq_fault_ovf)
  );

  // Interrupt events of the units (bit positions: hk_regs.vh); sources not built are 0.
  wire        top_qos_irq_evt;  // a regulator started an elevation (from u_qos_regs)
  reg  [15:0] top_irq_evt;

  always @(*) begin
    top_irq_evt                   = 16'd0;
    top_irq_evt[HK_IRQ_FAULT]     = top_irq_fault;
    top_irq_evt[HK_IRQ_FAULT_OVF] = top_irq_fault_ovf;
    top_irq_evt[HK_IRQ_FW]        = top_fw_cfg_evt;
    top_irq_evt[HK_IRQ_QOS]       = top_qos_irq_evt;
    top_irq_evt[HK_IRQ_PERF]      = top_irq_perf;
    top_irq_evt[HK_IRQ_TRACE]     = top_irq_trace;
    top_irq_evt[HK_IRQ_DBG_DONE]  = top_irq_dbg_done;
    top_irq_evt[HK_IRQ_DBG_ERR]   = top_irq_dbg_err;
  end

  hk_regs #(
      .NUM_MGR      (NM),
      .NUM_FMGR     (NFM),
      .NUM_SUB      (NS),
      .ADDR_W       (ADDR_W),
      .DATA_W       (DATA_W),
      .MGR_ID_W     (MIW),
      .RID_W        (RIW),
      .FID_W        (FIW),
      .MAX_OUT_RD   (HK_MAX_OUT_RD),
      .MAX_OUT_WR   (HK_MAX_OUT_WR),
      .W_ORDER_DEPTH(HK_W_ORDER_DEPTH),
      .USER_W       (USER_W),
      .ARB_SLOTS    (HK_ARB_SLOTS),
      .ARB_CFG_W    (HK_ARB_CFG_W)
  ) u_regs (
      .clk_i         (aclk),
      .rst_ni        (top_fabric_rst_n),
      // APB4 from the clock converter
      .psel_i        (top_regs_psel),
      .penable_i     (top_regs_penable),
      .pwrite_i      (top_regs_pwrite),
      .paddr_i       (top_regs_paddr),
      .pwdata_i      (top_regs_pwdata),
      .pstrb_i       (top_regs_pstrb),
      .pprot_i       (top_regs_pprot),
      .pready_o      (top_regs_pready),
      .prdata_o      (top_regs_prdata),
      .pslverr_o     (top_regs_pslverr),
      // Register bus to the units' blocks
      .rb_req_o      (top_rb_req),
      .rb_write_o    (top_rb_write),
      .rb_addr_o     (top_rb_addr),
      .rb_wdata_o    (top_rb_wdata),
      .rb_strb_o     (top_rb_strb),
      .rb_prot_o     (top_rb_prot),
      .rb_ack_i      (top_rb_ack),
      .rb_rdata_i    (top_rb_rdata),
      .rb_err_i      (top_rb_err),
      .irq_evt_i     (top_irq_evt),
      .secure_cfg_i  (top_fw_secure),
      // Arbiter programming and swap handshakes (fabric clock)
      .arb_cfg_o     (top_arb_cfg),
      .arb_swap_req_o(top_arb_swap_req),
      .arb_swap_ack_i(top_arb_swap_ack),
      // Interrupt (register on aclk)
      .irq_o         (irq)
  );

  // QoS regulator registers (0x0800 - 0x0BFF of the register bus) and the HK_IRQ_QOS event.
  hk_qos_regs #(
      .NUM_MGR  (NM),
      .QOS_CFG_W(HK_QOS_CFG_W),
      .QOS_ST_W (HK_QOS_ST_W)
  ) u_qos_regs (
      .clk_i     (aclk),
      .rst_ni    (top_fabric_rst_n),
      // Register bus
      .rb_req_i  (top_rb_req),
      .rb_write_i(top_rb_write),
      .rb_addr_i (top_rb_addr),
      .rb_wdata_i(top_rb_wdata),
      .rb_strb_i (top_rb_strb),
      .rb_prot_i (top_rb_prot),
      .rb_ack_o  (top_rb_ack_qos),
      .rb_rdata_o(top_rb_rdata_qos),
      .rb_err_o  (top_rb_err_qos),
      // Regulators
      .cfg_o     (top_qos_cfg),
      .status_i  (top_qos_status),
      .irq_i     (top_qos_irq),
      .irq_o     (top_qos_irq_evt)
  );

endmodule

`default_nettype wire
