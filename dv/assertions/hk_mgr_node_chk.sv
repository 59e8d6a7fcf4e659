// Hickory-AXI checker: hk_mgr_node (fabric entry of one manager port), bound to every
// instance; ports only.
//
// Rules (architecture specification, "Manager node", "Ordering rules" 1 and 3, "Error
// behaviour", "Address map"; manager port page):
//   - fabric-side outputs (AW, W, AR to the request crossbar, B and R of the error responder)
//     keep the handshake rules and are low in reset;
//   - AW and AR to the crossbar: the address maps to the subordinate named by aw_sub_o /
//     ar_sub_o with the region of its rule (an independent decode of the rule table), and the
//     request is the oldest mapped request accepted at the AXI port that does not cross a 4 KB
//     boundary, all AXI fields unchanged;
//   - decode-error events: a request accepted at the AXI port whose address maps nowhere, or
//     an INCR burst that crosses a 4 KB boundary (manager port page, "Manager protocol
//     faults": the error responder answers it, at a mapped address too), is a decode-error
//     request; the events follow these in order, with their address and manager ID;
//   - W to the crossbar: a beat is offered only after the AW of its burst left for a
//     subordinate in an earlier cycle, and goes to the destination of the oldest such AW whose
//     data is unfinished (the W-route order; decode-error bursts never appear here);
//   - the error responder's responses are DECERR, its read data is zero, and there are never
//     more of them than decode-error requests: a B per write, and R beats as the decode-error
//     requests give them ("Error behaviour"; the atomic engine page's R-beat rule): ARLEN + 1 per
//     read, and per atomic that returns data (AWATOP[5] = 1) AWLEN + 1, for AtomicCompare
//     max(1, (AWLEN + 1) / 2);
//   - transactions issued downstream (to the crossbar or the error responder) and not yet
//     completed stay within MAX_OUT_WR / MAX_OUT_RD, the W-route order within MAX_OUT_WR
//     entries, and wr_idle_o / rd_idle_o are never high while such a transaction or a request
//     to the crossbar is pending. A write (an atomic too) completes on its B; a read (an AR)
//     on its last R beat with write-table bit 0. An atomic's R beats carry write-table bit 1
//     and complete no read: the atomic holds a write remapper entry only (manager port page,
//     "Atomics"), so the read limit counts ARs alone, and a last R beat with write-table bit 0
//     always ends an AR in flight.

`ifndef HK_MGR_NODE_CHK_SV
`define HK_MGR_NODE_CHK_SV

module hk_mgr_node_chk #(
    parameter  integer                        MGR_IDX     = 0,
    parameter  integer                        NUM_SUB     = 1,
    parameter  integer                        SUB_IDX_W   = 1,
    parameter  integer                        ADDR_W      = 32,
    parameter  integer                        DATA_W      = 64,
    parameter  integer                        USER_W      = 1,
    parameter  integer                        MGR_ID_W    = 4,
    parameter  integer                        RID_W       = 2,
    parameter  integer                        MAX_OUT_RD  = 4,
    parameter  integer                        MAX_OUT_WR  = 4,
    parameter  integer                        NUM_RULES   = 1,
    parameter          [NUM_RULES*ADDR_W-1:0] RULE_BASE   = '0,
    parameter          [NUM_RULES*ADDR_W-1:0] RULE_MASK   = '0,
    parameter          [     NUM_RULES*4-1:0] RULE_SUB    = '0,
    parameter          [     NUM_RULES*4-1:0] RULE_REGION = '0,
    // The slice modes change latencies only, not any rule checked here.
    /* verilator lint_off UNUSEDPARAM */
    parameter          [                 4:0] SLICE       = 5'b11111,
    /* verilator lint_on UNUSEDPARAM */
    // Fabric payload widths (the packing of the fabric-channel include, checked below).
    localparam integer                        AX_W_PORT   = ADDR_W + 35 + USER_W + MGR_ID_W,
    localparam integer                        W_W_PORT    = DATA_W + DATA_W / 8 + 1,
    localparam integer                        R_W_PORT    = DATA_W + 3
) (
    // The checker takes the whole port list; not every port takes part in a rule.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                 clk_i,
    input logic                 rst_ni,
    // AXI subordinate interface towards the manager
    input logic                 axi_awvalid_i,
    input logic                 axi_awready_o,
    input logic [ MGR_ID_W-1:0] axi_awid_i,
    input logic [   ADDR_W-1:0] axi_awaddr_i,
    input logic [          7:0] axi_awlen_i,
    input logic [          2:0] axi_awsize_i,
    input logic [          1:0] axi_awburst_i,
    input logic                 axi_awlock_i,
    input logic [          3:0] axi_awcache_i,
    input logic [          2:0] axi_awprot_i,
    input logic [          3:0] axi_awqos_i,
    input logic [   USER_W-1:0] axi_awuser_i,
    input logic [          5:0] axi_awatop_i,
    input logic                 axi_wvalid_i,
    input logic                 axi_wready_o,
    input logic [   DATA_W-1:0] axi_wdata_i,
    input logic [ DATA_W/8-1:0] axi_wstrb_i,
    input logic                 axi_wlast_i,
    input logic                 axi_bvalid_o,
    input logic                 axi_bready_i,
    input logic [ MGR_ID_W-1:0] axi_bid_o,
    input logic [          1:0] axi_bresp_o,
    input logic                 axi_arvalid_i,
    input logic                 axi_arready_o,
    input logic [ MGR_ID_W-1:0] axi_arid_i,
    input logic [   ADDR_W-1:0] axi_araddr_i,
    input logic [          7:0] axi_arlen_i,
    input logic [          2:0] axi_arsize_i,
    input logic [          1:0] axi_arburst_i,
    input logic                 axi_arlock_i,
    input logic [          3:0] axi_arcache_i,
    input logic [          2:0] axi_arprot_i,
    input logic [          3:0] axi_arqos_i,
    input logic [   USER_W-1:0] axi_aruser_i,
    input logic                 axi_rvalid_o,
    input logic                 axi_rready_i,
    input logic [ MGR_ID_W-1:0] axi_rid_o,
    input logic [   DATA_W-1:0] axi_rdata_o,
    input logic [          1:0] axi_rresp_o,
    input logic                 axi_rlast_o,
    // AW, W, AR to the request crossbar
    input logic                 aw_valid_o,
    input logic                 aw_ready_i,
    input logic [    RID_W-1:0] aw_rid_o,
    input logic [SUB_IDX_W-1:0] aw_sub_o,
    input logic [AX_W_PORT-1:0] aw_payload_o,
    input logic                 w_valid_o,
    input logic                 w_ready_i,
    input logic [SUB_IDX_W-1:0] w_sub_o,
    input logic [ W_W_PORT-1:0] w_payload_o,
    input logic                 ar_valid_o,
    input logic                 ar_ready_i,
    input logic [    RID_W-1:0] ar_rid_o,
    input logic [SUB_IDX_W-1:0] ar_sub_o,
    input logic [AX_W_PORT-1:0] ar_payload_o,
    // B and R from the response crossbar
    input logic                 b_valid_i,
    input logic                 b_ready_o,
    input logic [    RID_W-1:0] b_rid_i,
    input logic [          1:0] b_resp_i,
    input logic                 r_valid_i,
    input logic                 r_ready_o,
    input logic [      RID_W:0] r_rid_i,
    input logic [ R_W_PORT-1:0] r_payload_i,
    // Error responder output to the response crossbar
    input logic                 err_b_valid_o,
    input logic                 err_b_ready_i,
    input logic [    RID_W-1:0] err_b_rid_o,
    input logic [          1:0] err_b_resp_o,
    input logic                 err_r_valid_o,
    input logic                 err_r_ready_i,
    input logic [      RID_W:0] err_r_rid_o,
    input logic [ R_W_PORT-1:0] err_r_payload_o,
    // Decode-error events
    input logic                 derr_aw_valid_o,
    input logic [   ADDR_W-1:0] derr_aw_addr_o,
    input logic [ MGR_ID_W-1:0] derr_aw_id_o,
    input logic                 derr_ar_valid_o,
    input logic [   ADDR_W-1:0] derr_ar_addr_o,
    input logic [ MGR_ID_W-1:0] derr_ar_id_o,
    // Status
    input logic                 wr_idle_o,
    input logic                 rd_idle_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"

  if (AX_W_PORT != HK_AX_W || W_W_PORT != HK_W_W || R_W_PORT != HK_R_W) begin : g_bad_packing
    $fatal(1, "hk_mgr_node_chk: fabric payload widths differ from the fabric packing");
    initial $fatal(1, "ERROR: hk_mgr_node_chk: fabric payload widths differ from the packing");
  end
  if (NUM_SUB < 1 || NUM_SUB > 16 || (1 << SUB_IDX_W) < NUM_SUB) begin : g_bad_num_sub
    $fatal(
        1,
        "hk_mgr_node_chk: NUM_SUB = %0d with SUB_IDX_W = %0d is not supported",
        NUM_SUB,
        SUB_IDX_W
    );
    initial $fatal(1, "ERROR: hk_mgr_node_chk: NUM_SUB or SUB_IDX_W is not supported");
  end
  if (ADDR_W < 1 || ADDR_W > 64 || NUM_RULES < 1) begin : g_bad_map
    $fatal(1, "hk_mgr_node_chk: ADDR_W = %0d, NUM_RULES = %0d not supported", ADDR_W, NUM_RULES);
    initial $fatal(1, "ERROR: hk_mgr_node_chk: ADDR_W or NUM_RULES is not supported");
  end
  if (MGR_ID_W < 1 || RID_W < 1 || USER_W < 1 || DATA_W < 8) begin : g_bad_widths
    $fatal(
        1,
        "hk_mgr_node_chk: MGR_ID_W %0d, RID_W %0d, USER_W %0d, DATA_W %0d not supported",
        MGR_ID_W,
        RID_W,
        USER_W,
        DATA_W
    );
    initial $fatal(1, "ERROR: hk_mgr_node_chk: a width parameter is not supported");
  end

  // The rules apply from the second rising edge that samples the reset asserted: until the
  // first such edge, flops (the unit's and this checker's) hold their power-up values.
  logic reset_seen;
`ifdef FORMAL
  assign reset_seen = 1'b1;  // a formal harness starts in reset
`else
  initial begin : p_reset_seen
    reset_seen = 1'b0;
    @(posedge clk_i iff !rst_ni);
    @(posedge clk_i);
    reset_seen = 1'b1;
  end
`endif
  logic in_reset;  // the reset is asserted, or has not been yet
  assign in_reset = !rst_ni || !reset_seen;

  // ------------------------------------------------------------------------------------------
  // Address map: rule k matches when (addr & MASK_k) == BASE_k; the lowest matching rule wins.
  // ------------------------------------------------------------------------------------------
  function automatic logic f_mapped(input logic [ADDR_W-1:0] addr);
    for (int k = 0; k < NUM_RULES; k++) begin
      if ((addr & RULE_MASK[k*ADDR_W+:ADDR_W]) == RULE_BASE[k*ADDR_W+:ADDR_W]) return 1'b1;
    end
    return 1'b0;
  endfunction
  function automatic logic [3:0] f_map_sub(input logic [ADDR_W-1:0] addr);
    for (int k = 0; k < NUM_RULES; k++) begin
      if ((addr & RULE_MASK[k*ADDR_W+:ADDR_W]) == RULE_BASE[k*ADDR_W+:ADDR_W]) begin
        return RULE_SUB[k*4+:4];
      end
    end
    return 4'd0;
  endfunction
  function automatic logic [3:0] f_map_region(input logic [ADDR_W-1:0] addr);
    for (int k = 0; k < NUM_RULES; k++) begin
      if ((addr & RULE_MASK[k*ADDR_W+:ADDR_W]) == RULE_BASE[k*ADDR_W+:ADDR_W]) begin
        return RULE_REGION[k*4+:4];
      end
    end
    return 4'd0;
  endfunction

  // The AX payload that a mapped request must carry (fabric AX packing, region from the map).
  function automatic logic [HK_AX_W-1:0] f_pack_ax(
      input logic [ADDR_W-1:0] addr, input logic [7:0] len, input logic [2:0] size,
      input logic [1:0] burst, input logic lock, input logic [3:0] cache, input logic [2:0] prot,
      input logic [3:0] qos, input logic [5:0] atop, input logic [USER_W-1:0] user,
      input logic [MGR_ID_W-1:0] mid);
    logic [HK_AX_W-1:0] ax;
    ax                                = '0;
    ax[HK_AX_ADDR_LSB+:ADDR_W]        = addr;
    ax[HK_AX_LEN_LSB+:HK_LEN_W]       = len;
    ax[HK_AX_SIZE_LSB+:HK_SIZE_W]     = size;
    ax[HK_AX_BURST_LSB+:HK_BURST_W]   = burst;
    ax[HK_AX_LOCK_LSB+:HK_LOCK_W]     = lock;
    ax[HK_AX_CACHE_LSB+:HK_CACHE_W]   = cache;
    ax[HK_AX_PROT_LSB+:HK_PROT_W]     = prot;
    ax[HK_AX_QOS_LSB+:HK_QOS_W]       = qos;
    ax[HK_AX_REGION_LSB+:HK_REGION_W] = f_map_region(addr);
    ax[HK_AX_ATOP_LSB+:HK_ATOP_W]     = atop;
    ax[HK_AX_USER_LSB+:USER_W]        = user;
    ax[HK_AX_MID_LSB+:MGR_ID_W]       = mid;
    return ax;
  endfunction

  logic [ADDR_W-1:0] aw_addr;
  logic [ADDR_W-1:0] ar_addr;
  assign aw_addr = aw_payload_o[HK_AX_ADDR_LSB+:ADDR_W];
  assign ar_addr = ar_payload_o[HK_AX_ADDR_LSB+:ADDR_W];

  // ------------------------------------------------------------------------------------------
  // Fabric-side output streams.
  // ------------------------------------------------------------------------------------------
  hk_stream_chk #(
      .W(RID_W + SUB_IDX_W + HK_AX_W),
      .QUIET_IN_RESET(1'b1)
  ) u_aw_stream (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (aw_valid_o),
      .ready_i  (aw_ready_i),
      .payload_i({aw_rid_o, aw_sub_o, aw_payload_o})
  );
  hk_stream_chk #(
      .W(SUB_IDX_W + HK_W_W),
      .QUIET_IN_RESET(1'b1)
  ) u_w_stream (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (w_valid_o),
      .ready_i  (w_ready_i),
      .payload_i({w_sub_o, w_payload_o})
  );
  hk_stream_chk #(
      .W(RID_W + SUB_IDX_W + HK_AX_W),
      .QUIET_IN_RESET(1'b1)
  ) u_ar_stream (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (ar_valid_o),
      .ready_i  (ar_ready_i),
      .payload_i({ar_rid_o, ar_sub_o, ar_payload_o})
  );
  hk_stream_chk #(
      .W(RID_W + 2),
      .QUIET_IN_RESET(1'b1)
  ) u_err_b_stream (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (err_b_valid_o),
      .ready_i  (err_b_ready_i),
      .payload_i({err_b_rid_o, err_b_resp_o})
  );
  hk_stream_chk #(
      .W(RID_W + 1 + HK_R_W),
      .QUIET_IN_RESET(1'b1)
  ) u_err_r_stream (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (err_r_valid_o),
      .ready_i  (err_r_ready_i),
      .payload_i({err_r_rid_o, err_r_payload_o})
  );

  // ------------------------------------------------------------------------------------------
  // Decode of the requests to the crossbar, and of the decode-error events.
  // ------------------------------------------------------------------------------------------
  a_aw_decoded :
  assert property (@(posedge clk_i) disable iff (in_reset) !aw_valid_o || (f_mapped(
      aw_addr
  ) && 32'(aw_sub_o) == 32'(f_map_sub(
      aw_addr
  )) && aw_payload_o[HK_AX_REGION_LSB+:HK_REGION_W] == f_map_region(
      aw_addr
  )))
  else
    $error(
        "%m: AW to subordinate %0d, region %0d, address 0x%0h maps elsewhere or nowhere",
        aw_sub_o,
        aw_payload_o[HK_AX_REGION_LSB+:HK_REGION_W],
        aw_addr
    );
  a_ar_decoded :
  assert property (@(posedge clk_i) disable iff (in_reset) !ar_valid_o || (f_mapped(
      ar_addr
  ) && 32'(ar_sub_o) == 32'(f_map_sub(
      ar_addr
  )) && ar_payload_o[HK_AX_REGION_LSB+:HK_REGION_W] == f_map_region(
      ar_addr
  )))
  else
    $error(
        "%m: AR to subordinate %0d, region %0d, address 0x%0h maps elsewhere or nowhere",
        ar_sub_o,
        ar_payload_o[HK_AX_REGION_LSB+:HK_REGION_W],
        ar_addr
    );

  // 4 KB crossing (manager port page, "Manager protocol faults"), INCR only: with a the
  // page offset and m = 2**AxSIZE - 1, the burst crosses when (a | m) + (AxLEN << AxSIZE)
  // exceeds 4095.
  function automatic logic f_cross4k(input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                     input logic [2:0] size, input logic [1:0] burst);
    logic [15:0] a;
    logic [15:0] m;
    if (burst != HK_BURST_INCR) return 1'b0;
    m = (16'd1 << size) - 16'd1;
    a = {4'd0, addr[11:0]} | m;
    return (a + ({8'd0, len} << size)) > 16'd4095;
  endfunction

  // A decode-error event's address is that of a decode-error request, unmapped or a 4 KB-
  // crossing INCR burst: checked on the order model below, which knows the burst.

  // The error responder answers with DECERR and zero read data.
  a_err_b_decerr :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !err_b_valid_o || err_b_resp_o == HK_RESP_DECERR)
  else $error("%m: error responder B with BRESP %0d, not DECERR", err_b_resp_o);
  a_err_r_decerr_zero_data :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !err_r_valid_o || (err_r_payload_o[HK_R_RESP_LSB+:HK_RESP_W] == HK_RESP_DECERR &&
                         err_r_payload_o[HK_R_DATA_LSB+:DATA_W] == '0))
  else $error("%m: error responder R beat not DECERR with zero data");

  // ------------------------------------------------------------------------------------------
  // Order models: requests accepted at the AXI port, split by the map; W-route order.
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [ADDR_W-1:0]   addr;
    logic [MGR_ID_W-1:0] id;
    logic [8:0]          r_beats;  // R beats the error responder owes it (0: none)
  } derr_t;

  // R beats of a decode-error write: those of an atomic that returns data, none otherwise.
  function automatic logic [8:0] f_derr_w_r_beats(input logic [5:0] atop, input logic [7:0] len);
    if (!atop[5]) return 9'd0;
    if (atop == HK_ATOP_COMPARE) return (len == 8'd0) ? 9'd1 : 9'(({1'b0, len} + 9'd1) >> 1);
    return {1'b0, len} + 9'd1;
  endfunction

  logic [HK_AX_W-1:0] aw_mapped_q[$];
  logic [HK_AX_W-1:0] ar_mapped_q[$];
  derr_t aw_derr_q[$];
  derr_t ar_derr_q[$];
  logic [SUB_IDX_W-1:0] w_route_q[$];
  int unsigned err_w_open;  // decode-error writes not answered yet
  int unsigned err_r_open;  // decode-error reads and such atomics not finished yet
  int unsigned err_r_beats;  // R beats the error responder owes them
  int unsigned wr_in_flight;  // writes issued downstream, B not yet taken
  int unsigned rd_in_flight;  // ARs issued downstream, last R beat (write-table bit 0) not taken

  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin : p_track
    if (!rst_ni) begin
      aw_mapped_q.delete();
      ar_mapped_q.delete();
      aw_derr_q.delete();
      ar_derr_q.delete();
      w_route_q.delete();
      err_w_open   = 0;
      err_r_open   = 0;
      err_r_beats  = 0;
      wr_in_flight = 0;
      rd_in_flight = 0;
    end else if (reset_seen) begin
      a_writes_within_max_out :
      assert (wr_in_flight <= MAX_OUT_WR && w_route_q.size() <= MAX_OUT_WR)
      else
        $error(
            "%m: manager %0d has %0d writes in flight, %0d W routes (MAX_OUT_WR %0d)",
            MGR_IDX,
            wr_in_flight,
            w_route_q.size(),
            MAX_OUT_WR
        );
      a_reads_within_max_out :
      assert (rd_in_flight <= MAX_OUT_RD)
      else
        $error(
            "%m: manager %0d has %0d reads in flight (MAX_OUT_RD %0d)",
            MGR_IDX,
            rd_in_flight,
            MAX_OUT_RD
        );
      a_wr_idle_only_without_writes :
      assert (!wr_idle_o || (wr_in_flight == 0 && !aw_valid_o))
      else $error("%m: wr_idle_o with %0d writes in flight or an AW waiting", wr_in_flight);
      a_rd_idle_only_without_reads :
      assert (!rd_idle_o || (rd_in_flight == 0 && !ar_valid_o))
      else $error("%m: rd_idle_o with %0d reads in flight or an AR waiting", rd_in_flight);

      // Checks against the state left by earlier cycles.
      if (aw_valid_o) begin
        a_aw_in_issue_order :
        assert (aw_mapped_q.size() > 0 && aw_payload_o == aw_mapped_q[0])
        else
          $error("%m: manager %0d AW is not the oldest mapped AW of the port, unchanged", MGR_IDX);
      end
      if (ar_valid_o) begin
        a_ar_in_issue_order :
        assert (ar_mapped_q.size() > 0 && ar_payload_o == ar_mapped_q[0])
        else
          $error("%m: manager %0d AR is not the oldest mapped AR of the port, unchanged", MGR_IDX);
      end
      if (derr_aw_valid_o) begin
        a_derr_aw_in_order :
        assert (aw_derr_q.size() > 0 && aw_derr_q[0].addr == derr_aw_addr_o &&
                aw_derr_q[0].id == derr_aw_id_o)
        else
          $error(
              {
                "%m: AW decode-error event (0x%0h, ID 0x%0h) is not the oldest unmapped or ",
                "4 KB-crossing AW"
              },
              derr_aw_addr_o,
              derr_aw_id_o
          );
      end
      if (derr_ar_valid_o) begin
        a_derr_ar_in_order :
        assert (ar_derr_q.size() > 0 && ar_derr_q[0].addr == derr_ar_addr_o &&
                ar_derr_q[0].id == derr_ar_id_o)
        else
          $error(
              {
                "%m: AR decode-error event (0x%0h, ID 0x%0h) is not the oldest unmapped or ",
                "4 KB-crossing AR"
              },
              derr_ar_addr_o,
              derr_ar_id_o
          );
      end
      if (w_valid_o) begin
        a_w_after_aw_issue :
        assert (w_route_q.size() > 0)
        else $error("%m: W beat to the crossbar before its AW left for a subordinate");
        if (w_route_q.size() > 0) begin
          a_w_to_route_head :
          assert (w_sub_o == w_route_q[0])
          else
            $error(
                "%m: W beat to subordinate %0d, the oldest unfinished AW went to %0d",
                w_sub_o,
                w_route_q[0]
            );
        end
      end
      if (err_b_valid_o) begin
        a_err_b_for_decode_error :
        assert (err_w_open > 0)
        else $error("%m: error responder B without a decode-error AW to answer");
      end
      if (r_valid_i && r_ready_o && r_payload_i[HK_R_LAST_LSB] && !r_rid_i[RID_W]) begin
        a_read_done_for_issued_ar :
        assert (rd_in_flight > 0)
        else $error("%m: manager %0d: last R beat of a read with no AR in flight", MGR_IDX);
      end
      if (err_r_valid_o) begin
        a_err_r_for_decode_error :
        assert (err_r_open > 0 && err_r_beats > 0)
        else
          $error("%m: error responder R beat with no decode-error AR or R-data atomic to answer");
      end

      // Updates, in the order the handshakes happen along the path.
      if (aw_valid_o && aw_ready_i) begin
        if (aw_mapped_q.size() > 0) void'(aw_mapped_q.pop_front());
        w_route_q.push_back(aw_sub_o);
      end
      if (ar_valid_o && ar_ready_i && ar_mapped_q.size() > 0) void'(ar_mapped_q.pop_front());
      if (derr_aw_valid_o) begin
        if (aw_derr_q.size() > 0) begin
          if (aw_derr_q[0].r_beats != 9'd0) begin
            err_r_open++;
            err_r_beats += int'(aw_derr_q[0].r_beats);
          end
          void'(aw_derr_q.pop_front());
        end
        err_w_open++;
      end
      if (derr_ar_valid_o) begin
        if (ar_derr_q.size() > 0) begin
          err_r_beats += int'(ar_derr_q[0].r_beats);
          void'(ar_derr_q.pop_front());
        end
        err_r_open++;
      end
      if (w_valid_o && w_ready_i && w_payload_o[HK_W_LAST_LSB] && w_route_q.size() > 0) begin
        void'(w_route_q.pop_front());
      end
      if (aw_valid_o && aw_ready_i) wr_in_flight++;
      if (derr_aw_valid_o) wr_in_flight++;
      if (b_valid_i && b_ready_o && wr_in_flight > 0) wr_in_flight--;
      if (ar_valid_o && ar_ready_i) rd_in_flight++;
      if (derr_ar_valid_o) rd_in_flight++;
      if (r_valid_i && r_ready_o && r_payload_i[HK_R_LAST_LSB] && !r_rid_i[RID_W] &&
          rd_in_flight > 0) begin
        rd_in_flight--;
      end
      if (err_b_valid_o && err_b_ready_i && err_w_open > 0) err_w_open--;
      if (err_r_valid_o && err_r_ready_i && err_r_beats > 0) err_r_beats--;
      if (err_r_valid_o && err_r_ready_i && err_r_payload_o[HK_R_LAST_LSB] && err_r_open > 0) begin
        err_r_open--;
      end
      if (axi_awvalid_i && axi_awready_o) begin
        if (f_mapped(
                axi_awaddr_i
            ) && !f_cross4k(
                axi_awaddr_i, axi_awlen_i, axi_awsize_i, axi_awburst_i
            )) begin
          aw_mapped_q.push_back(f_pack_ax(
                                axi_awaddr_i,
                                axi_awlen_i,
                                axi_awsize_i,
                                axi_awburst_i,
                                axi_awlock_i,
                                axi_awcache_i,
                                axi_awprot_i,
                                axi_awqos_i,
                                axi_awatop_i,
                                axi_awuser_i,
                                axi_awid_i
                                ));
        end else begin
          aw_derr_q.push_back('{addr: axi_awaddr_i, id: axi_awid_i,
                              r_beats: f_derr_w_r_beats(axi_awatop_i, axi_awlen_i)});
        end
      end
      if (axi_arvalid_i && axi_arready_o) begin
        if (f_mapped(
                axi_araddr_i
            ) && !f_cross4k(
                axi_araddr_i, axi_arlen_i, axi_arsize_i, axi_arburst_i
            )) begin
          ar_mapped_q.push_back(f_pack_ax(
                                axi_araddr_i,
                                axi_arlen_i,
                                axi_arsize_i,
                                axi_arburst_i,
                                axi_arlock_i,
                                axi_arcache_i,
                                axi_arprot_i,
                                axi_arqos_i,
                                6'd0,
                                axi_aruser_i,
                                axi_arid_i
                                ));
        end else begin
          ar_derr_q.push_back('{addr: axi_araddr_i, id: axi_arid_i,
                              r_beats: {1'b0, axi_arlen_i} + 9'd1});
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

`endif  // HK_MGR_NODE_CHK_SV
