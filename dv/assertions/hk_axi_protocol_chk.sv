// Hickory-AXI checker: protocol rules of one AXI4 interface (with the AXI5 AWATOP signal).
//
// Observes all five channels of one port (inputs only) and checks the rules of the AMBA AXI
// protocol specification that a single interface must keep, on both sides:
//   - handshake: VALID held until READY, payload stable while VALID is high and READY low, no X
//     or Z on VALID/READY out of reset nor on a payload while its VALID is high;
//   - reset: every VALID low while the reset pin of the port (pin_rstn) is low and in the
//     first cycle after its release;
//   - bursts: AxBURST not reserved, AxSIZE not wider than the data bus, INCR not crossing a 4 KB
//     boundary, WRAP of 2, 4, 8 or 16 beats from an address aligned to the size (or the single
//     WRAP transfer of an AtomicCompare at the upper half of its data), FIXED of at most 16
//     beats;
//   - write data: WLAST on the last beat of each burst (W may run ahead of its AW), WSTRB only
//     on the byte lanes of the beat (checked where the AW is known when the beat arrives);
//   - responses: BVALID only for an ID with a write whose AW and last W beat were both accepted
//     in an earlier cycle, RVALID only for an ID with an accepted AR (or an atomic AW that
//     returns data), RLAST on the last beat of each read, per ID in issue order;
//   - atomics (HAS_ATOP = 1): AWATOP encoding, no exclusive atomics, total data size, and the
//     rule that atomic and non-atomic transactions do not share an ID while outstanding.
// Outstanding transactions are tracked in queues by plain procedural code; rules that need that
// state are immediate assertions, the others are concurrent assertions of one expression each.
// Every assertion has a label: a failure names the rule that broke and the port's instance.
// aresetn is the reset of the unit whose ports are observed (it clears the checker's state and
// turns the rules off); pin_rstn is the reset pin of the interface that the valids come from,
// the same signal at a port of the block, the block's reset pin where a unit inside it runs on a
// synchronized copy (a manager may raise a VALID from the first edge after the pin's release).

`ifndef HK_AXI_PROTOCOL_CHK_SV
`define HK_AXI_PROTOCOL_CHK_SV
`include "dv/assertions/hk_chk_waive_pkg.sv"

module hk_axi_protocol_chk #(
    parameter integer ID_W       = 4,   // AxID, BID, RID width
    parameter integer ADDR_W     = 32,  // AxADDR width
    parameter integer DATA_W     = 64,  // WDATA / RDATA width (8 to 1024, a power of two)
    parameter integer USER_W     = 1,   // AxUSER width
    parameter integer HAS_ATOP   = 1,   // 1: AWATOP is a signal of the port; 0: tied to 0
    parameter integer HAS_REGION = 1,   // 1: AxREGION is a signal of the port; 0: tied to 0
    // Manager port index of the interface (-1: not a manager port): its bit of
    // hk_chk_waive_pkg::mgr_proto_waive waives the manager's WLAST and 4 KB faults.
    parameter integer WAIVE_MGR  = -1
) (
    input logic                aclk,
    input logic                aresetn,
    input logic                pin_rstn,
    // Write address channel
    input logic                awvalid,
    input logic                awready,
    input logic [    ID_W-1:0] awid,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                awlock,
    input logic [         3:0] awcache,
    input logic [         2:0] awprot,
    input logic [         3:0] awqos,
    input logic [         3:0] awregion,
    input logic [  USER_W-1:0] awuser,
    input logic [         5:0] awatop,
    // Write data channel
    input logic                wvalid,
    input logic                wready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    // Write response channel
    input logic                bvalid,
    input logic                bready,
    input logic [    ID_W-1:0] bid,
    input logic [         1:0] bresp,
    // Read address channel
    input logic                arvalid,
    input logic                arready,
    input logic [    ID_W-1:0] arid,
    input logic [  ADDR_W-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic                arlock,
    input logic [         3:0] arcache,
    input logic [         2:0] arprot,
    input logic [         3:0] arqos,
    input logic [         3:0] arregion,
    input logic [  USER_W-1:0] aruser,
    // Read data channel
    input logic                rvalid,
    input logic                rready,
    input logic [    ID_W-1:0] rid,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast
);

  `include "hk_axi_defs.vh"

  localparam integer STRB_W = DATA_W / 8;
  localparam integer SIZE_MAX = $clog2(STRB_W);  // largest legal AxSIZE: the bus width
  localparam integer MAX_BEATS = 256;  // AxLEN + 1 at most

  // ------------------------------------------------------------------------------------------
  // Parameters the checker supports. Anything else stops elaboration (and, should a tool only
  // warn at elaboration, the simulation at time zero).
  // ------------------------------------------------------------------------------------------
  if (ID_W < 1 || ID_W > 32) begin : g_bad_id_w
    $fatal(1, "hk_axi_protocol_chk: ID_W = %0d is not supported (1 to 32)", ID_W);
    initial $fatal(1, "ERROR: hk_axi_protocol_chk: ID_W = %0d is not supported", ID_W);
  end
  if (ADDR_W < 1 || ADDR_W > 64) begin : g_bad_addr_w
    $fatal(1, "hk_axi_protocol_chk: ADDR_W = %0d is not supported (1 to 64)", ADDR_W);
    initial $fatal(1, "ERROR: hk_axi_protocol_chk: ADDR_W = %0d is not supported", ADDR_W);
  end
  if (DATA_W < 8 || DATA_W > 1024 || (DATA_W & (DATA_W - 1)) != 0) begin : g_bad_data_w
    $fatal(1, "hk_axi_protocol_chk: DATA_W = %0d is not supported (8 to 1024, power of 2)", DATA_W);
    initial $fatal(1, "ERROR: hk_axi_protocol_chk: DATA_W = %0d is not supported", DATA_W);
  end
  if (USER_W < 1) begin : g_bad_user_w
    $fatal(1, "hk_axi_protocol_chk: USER_W = %0d is not supported (at least 1)", USER_W);
    initial $fatal(1, "ERROR: hk_axi_protocol_chk: USER_W = %0d is not supported", USER_W);
  end
  if (HAS_ATOP != 0 && HAS_ATOP != 1) begin : g_bad_has_atop
    $fatal(1, "hk_axi_protocol_chk: HAS_ATOP = %0d is not supported (0 or 1)", HAS_ATOP);
    initial $fatal(1, "ERROR: hk_axi_protocol_chk: HAS_ATOP = %0d is not supported", HAS_ATOP);
  end
  if (HAS_REGION != 0 && HAS_REGION != 1) begin : g_bad_has_region
    $fatal(1, "hk_axi_protocol_chk: HAS_REGION = %0d is not supported (0 or 1)", HAS_REGION);
    initial $fatal(1, "ERROR: hk_axi_protocol_chk: HAS_REGION = %0d is not supported", HAS_REGION);
  end

  // The rules apply from the second rising edge that samples the reset asserted: until the
  // first such edge, flops (the unit's and this checker's) hold their power-up values.
  logic reset_seen;
`ifdef FORMAL
  assign reset_seen = 1'b1;  // a formal harness starts in reset
`else
  initial begin : p_reset_seen
    reset_seen = 1'b0;
    @(posedge aclk iff !aresetn);
    @(posedge aclk);
    reset_seen = 1'b1;
  end
`endif
  logic in_reset;  // the reset is asserted, or has not been yet
  assign in_reset = !aresetn || !reset_seen;

  // ------------------------------------------------------------------------------------------
  // Handshakes and payloads
  // ------------------------------------------------------------------------------------------
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;
  assign aw_hs = awvalid && awready;
  assign w_hs  = wvalid && wready;
  assign b_hs  = bvalid && bready;
  assign ar_hs = arvalid && arready;
  assign r_hs  = rvalid && rready;

  localparam integer AW_PAYLOAD_W = ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4 + 4 + USER_W + 6;
  localparam integer AR_PAYLOAD_W = ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4 + 4 + USER_W;
  localparam integer W_PAYLOAD_W = DATA_W + STRB_W + 1;
  localparam integer B_PAYLOAD_W = ID_W + 2;
  localparam integer R_PAYLOAD_W = ID_W + DATA_W + 2 + 1;

  logic [AW_PAYLOAD_W-1:0] aw_payload;
  logic [AR_PAYLOAD_W-1:0] ar_payload;
  logic [ W_PAYLOAD_W-1:0] w_payload;
  logic [ B_PAYLOAD_W-1:0] b_payload;
  logic [ R_PAYLOAD_W-1:0] r_payload;
  assign aw_payload = {
    awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awregion, awuser, awatop
  };
  assign ar_payload = {
    arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arregion, aruser
  };
  assign w_payload = {wdata, wstrb, wlast};
  assign b_payload = {bid, bresp};
  assign r_payload = {rid, rdata, rresp, rlast};

  // ------------------------------------------------------------------------------------------
  // Handshake process (AMBA AXI protocol specification, "Handshake process"): once a source
  // asserts VALID it keeps VALID and the payload unchanged until the handshake. The flops below
  // hold the previous cycle: "waiting" is VALID high and READY low, out of reset.
  // ------------------------------------------------------------------------------------------
  logic                    aw_waiting_q;
  logic                    w_waiting_q;
  logic                    b_waiting_q;
  logic                    ar_waiting_q;
  logic                    r_waiting_q;
  logic [AW_PAYLOAD_W-1:0] aw_payload_q;
  logic [ W_PAYLOAD_W-1:0] w_payload_q;
  logic [ B_PAYLOAD_W-1:0] b_payload_q;
  logic [AR_PAYLOAD_W-1:0] ar_payload_q;
  logic [ R_PAYLOAD_W-1:0] r_payload_q;
  always @(posedge aclk) begin : p_previous
    aw_waiting_q <= aresetn && awvalid && !awready;
    w_waiting_q  <= aresetn && wvalid && !wready;
    b_waiting_q  <= aresetn && bvalid && !bready;
    ar_waiting_q <= aresetn && arvalid && !arready;
    r_waiting_q  <= aresetn && rvalid && !rready;
    aw_payload_q <= aw_payload;
    w_payload_q  <= w_payload;
    b_payload_q  <= b_payload;
    ar_payload_q <= ar_payload;
    r_payload_q  <= r_payload;
  end

  a_aw_valid_held :
  assert property (@(posedge aclk) disable iff (in_reset) !aw_waiting_q || awvalid)
  else $error("%m: AWVALID dropped before AWREADY");
  a_aw_payload_stable :
  assert property (@(posedge aclk) disable iff (in_reset)
      !aw_waiting_q || aw_payload == aw_payload_q)
  else $error("%m: AW payload changed while AWVALID was high and AWREADY low");

  a_w_valid_held :
  assert property (@(posedge aclk) disable iff (in_reset) !w_waiting_q || wvalid)
  else $error("%m: WVALID dropped before WREADY");
  a_w_payload_stable :
  assert property (@(posedge aclk) disable iff (in_reset) !w_waiting_q || w_payload == w_payload_q)
  else $error("%m: W payload changed while WVALID was high and WREADY low");

  a_b_valid_held :
  assert property (@(posedge aclk) disable iff (in_reset) !b_waiting_q || bvalid)
  else $error("%m: BVALID dropped before BREADY");
  a_b_payload_stable :
  assert property (@(posedge aclk) disable iff (in_reset) !b_waiting_q || b_payload == b_payload_q)
  else $error("%m: B payload changed while BVALID was high and BREADY low");

  a_ar_valid_held :
  assert property (@(posedge aclk) disable iff (in_reset) !ar_waiting_q || arvalid)
  else $error("%m: ARVALID dropped before ARREADY");
  a_ar_payload_stable :
  assert property (@(posedge aclk) disable iff (in_reset)
      !ar_waiting_q || ar_payload == ar_payload_q)
  else $error("%m: AR payload changed while ARVALID was high and ARREADY low");

  a_r_valid_held :
  assert property (@(posedge aclk) disable iff (in_reset) !r_waiting_q || rvalid)
  else $error("%m: RVALID dropped before RREADY");
  a_r_payload_stable :
  assert property (@(posedge aclk) disable iff (in_reset) !r_waiting_q || r_payload == r_payload_q)
  else $error("%m: R payload changed while RVALID was high and RREADY low");

  // No X or Z on the handshake signals out of reset, nor on a payload while it is valid.
  // X checks need a four-valued simulator; a formal model has no X.
`ifndef FORMAL
  a_aw_known :
  assert property (@(posedge aclk) disable iff (in_reset) !$isunknown(
      {awvalid, awready}
  ) && (!awvalid || !$isunknown(
      aw_payload
  )))
  else $error("%m: X or Z on AWVALID, AWREADY or a valid AW payload");
  a_w_known :
  assert property (@(posedge aclk) disable iff (in_reset) !$isunknown(
      {wvalid, wready}
  ) && (!wvalid || !$isunknown(
      {wstrb, wlast}
  )))
  else $error("%m: X or Z on WVALID, WREADY, or WSTRB/WLAST of a valid beat");
  a_b_known :
  assert property (@(posedge aclk) disable iff (in_reset) !$isunknown(
      {bvalid, bready}
  ) && (!bvalid || !$isunknown(
      b_payload
  )))
  else $error("%m: X or Z on BVALID, BREADY or a valid B payload");
  a_ar_known :
  assert property (@(posedge aclk) disable iff (in_reset) !$isunknown(
      {arvalid, arready}
  ) && (!arvalid || !$isunknown(
      ar_payload
  )))
  else $error("%m: X or Z on ARVALID, ARREADY or a valid AR payload");
  a_r_known :
  assert property (@(posedge aclk) disable iff (in_reset) !$isunknown(
      {rvalid, rready}
  ) && (!rvalid || !$isunknown(
      {rid, rresp, rlast}
  )))
  else $error("%m: X or Z on RVALID, RREADY, or RID/RRESP/RLAST of a valid beat");
`endif

  // ------------------------------------------------------------------------------------------
  // Reset (AMBA AXI protocol specification, "Reset"): during reset a manager drives ARVALID,
  // AWVALID and WVALID low and a subordinate drives RVALID and BVALID low; the earliest a VALID
  // may be driven high is at a rising edge after ARESETn is high, so every VALID is also low at
  // the first rising edge that samples ARESETn high. ARESETn is the reset pin (pin_rstn): a
  // unit on a synchronized copy of it is still in reset when a VALID may rise.
  // ------------------------------------------------------------------------------------------
  logic any_valid;
  logic pin_rstn_q;
  assign any_valid = awvalid || wvalid || bvalid || arvalid || rvalid;
  always @(posedge aclk) pin_rstn_q <= pin_rstn;

  a_valids_quiet_in_reset :
  assert property (@(posedge aclk) !reset_seen || !((!pin_rstn || !pin_rstn_q) && any_valid))
  else
    $error(
        "%m: a VALID is high in reset or in the first cycle after it (AW %b W %b B %b AR %b R %b)",
        awvalid,
        wvalid,
        bvalid,
        arvalid,
        rvalid
    );

  // ------------------------------------------------------------------------------------------
  // Address channel rules (AMBA AXI protocol specification, "Transaction structure": sections
  // "Burst length", "Burst size", "Burst type" and "Address structure").
  // ------------------------------------------------------------------------------------------

  // Highest byte address of an INCR burst: beats after the first are aligned to the size, so
  // the last byte is the aligned start plus (AxLEN + 1) * 2^AxSIZE - 1.
  function automatic logic f_incr_crosses_4k(input logic [63:0] addr, input logic [7:0] len,
                                             input logic [2:0] size);
    logic [63:0] aligned;
    logic [63:0] last_byte;
    aligned   = addr & ~((64'd1 << size) - 64'd1);
    last_byte = aligned + (({56'd0, len} + 64'd1) << size) - 64'd1;
    return (addr >> 12) != (last_byte >> 12);
  endfunction

  function automatic logic f_wrap_len_legal(input logic [7:0] len);
    return len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15;
  endfunction

  function automatic logic f_size_aligned(input logic [63:0] addr, input logic [2:0] size);
    return (addr & ((64'd1 << size) - 64'd1)) == 64'd0;
  endfunction

  logic [63:0] awaddr_64;
  logic [63:0] araddr_64;
  assign awaddr_64 = 64'(awaddr);
  assign araddr_64 = 64'(araddr);

  // AtomicCompare (AMBA AXI protocol specification, "AtomicCompare"): 2 to 32 outbound bytes,
  // AWADDR aligned to half of them (the compare value); with AWADDR at the upper half the burst
  // is WRAP, and a single transfer (AWLEN 0) is permitted with AWADDR not aligned to AWSIZE.
  // Such a compare is exempt from the WRAP length and alignment rules below, from no other.
  logic [15:0] aw_wrap_bytes;
  logic        aw_compare_half;
  assign aw_wrap_bytes = 16'(({8'd0, awlen} + 16'd1) << awsize);
  assign aw_compare_half = HAS_ATOP != 0 && awatop == HK_ATOP_COMPARE &&
      (aw_wrap_bytes == 16'd2 || aw_wrap_bytes == 16'd4 || aw_wrap_bytes == 16'd8 ||
       aw_wrap_bytes == 16'd16 || aw_wrap_bytes == 16'd32) &&
      (awaddr_64 & ((64'(aw_wrap_bytes) >> 1) - 64'd1)) == 64'd0;

  // AxBURST = 0b11 is reserved.
  a_aw_burst_not_reserved :
  assert property (@(posedge aclk) disable iff (in_reset) !awvalid || awburst != 2'b11)
  else $error("%m: AWBURST is the reserved value 0b11");
  a_ar_burst_not_reserved :
  assert property (@(posedge aclk) disable iff (in_reset) !arvalid || arburst != 2'b11)
  else $error("%m: ARBURST is the reserved value 0b11");

  // A transfer is never wider than the data bus.
  a_aw_size_within_bus :
  assert property (@(posedge aclk) disable iff (in_reset) !awvalid || 32'(awsize) <= SIZE_MAX)
  else $error("%m: AWSIZE %0d is wider than the %0d-bit data bus", awsize, DATA_W);
  a_ar_size_within_bus :
  assert property (@(posedge aclk) disable iff (in_reset) !arvalid || 32'(arsize) <= SIZE_MAX)
  else $error("%m: ARSIZE %0d is wider than the %0d-bit data bus", arsize, DATA_W);

  // A manager that breaks WLAST or the 4 KB rule on purpose (a protection test).
  logic waive;
  assign waive = (WAIVE_MGR >= 0) && hk_chk_waive_pkg::mgr_proto_waive[(WAIVE_MGR>=0)?WAIVE_MGR:0];

  // An INCR burst must not cross a 4 KB address boundary.
  a_aw_incr_within_4kb :
  assert property (@(posedge aclk) disable iff (in_reset)
      waive || !awvalid || awburst != HK_BURST_INCR || !f_incr_crosses_4k(
      awaddr_64, awlen, awsize
  ))
  else
    $error(
        "%m: INCR write burst crosses 4 KB (AWADDR 0x%0h AWLEN %0d AWSIZE %0d)",
        awaddr,
        awlen,
        awsize
    );
  a_ar_incr_within_4kb :
  assert property (@(posedge aclk) disable iff (in_reset)
      waive || !arvalid || arburst != HK_BURST_INCR || !f_incr_crosses_4k(
      araddr_64, arlen, arsize
  ))
  else
    $error(
        "%m: INCR read burst crosses 4 KB (ARADDR 0x%0h ARLEN %0d ARSIZE %0d)",
        araddr,
        arlen,
        arsize
    );

  // A WRAP burst has 2, 4, 8 or 16 beats and starts at an address aligned to the size; a write
  // may also be an AtomicCompare aligned to half its data (aw_compare_half).
  a_aw_wrap_length :
  assert property (@(posedge aclk) disable iff (in_reset)
      !awvalid || awburst != HK_BURST_WRAP || f_wrap_len_legal(
      awlen
  ) || aw_compare_half)
  else
    $error(
        "%m: WRAP write burst with AWLEN %0d (must be 1, 3, 7 or 15; AWATOP 0x%0h)", awlen, awatop
    );
  a_ar_wrap_length :
  assert property (@(posedge aclk) disable iff (in_reset)
      !arvalid || arburst != HK_BURST_WRAP || f_wrap_len_legal(
      arlen
  ))
  else $error("%m: WRAP read burst with ARLEN %0d (must be 1, 3, 7 or 15)", arlen);
  a_aw_wrap_aligned :
  assert property (@(posedge aclk) disable iff (in_reset)
      !awvalid || awburst != HK_BURST_WRAP || f_size_aligned(
      awaddr_64, awsize
  ) || aw_compare_half)
  else
    $error(
        "%m: WRAP write burst AWADDR 0x%0h not aligned to AWSIZE %0d (AWATOP 0x%0h)",
        awaddr,
        awsize,
        awatop
    );
  a_ar_wrap_aligned :
  assert property (@(posedge aclk) disable iff (in_reset)
      !arvalid || arburst != HK_BURST_WRAP || f_size_aligned(
      araddr_64, arsize
  ))
  else $error("%m: WRAP read burst ARADDR 0x%0h not aligned to ARSIZE %0d", araddr, arsize);

  // A FIXED burst has at most 16 beats.
  a_aw_fixed_length :
  assert property (@(posedge aclk) disable iff (in_reset)
      !awvalid || awburst != HK_BURST_FIXED || awlen <= 8'd15)
  else $error("%m: FIXED write burst with AWLEN %0d (at most 15)", awlen);
  a_ar_fixed_length :
  assert property (@(posedge aclk) disable iff (in_reset)
      !arvalid || arburst != HK_BURST_FIXED || arlen <= 8'd15)
  else $error("%m: FIXED read burst with ARLEN %0d (at most 15)", arlen);

  // A port without AxREGION or AWATOP presents 0 on the tied-off input.
  a_region_absent_is_zero :
  assert property (@(posedge aclk) disable iff (in_reset)
      HAS_REGION != 0 || ((!awvalid || awregion == 4'd0) && (!arvalid || arregion == 4'd0)))
  else $error("%m: AxREGION is not 0 on a port without AxREGION");

  // ------------------------------------------------------------------------------------------
  // Atomic transactions (AMBA AXI protocol specification, "Atomic transactions").
  // ------------------------------------------------------------------------------------------
  logic aw_atomic;
  assign aw_atomic = (awatop != 6'd0);

  // Write data bytes of the AW burst: (AWLEN + 1) * 2^AWSIZE.
  logic [15:0] aw_total_bytes;
  assign aw_total_bytes = 16'(({8'd0, awlen} + 16'd1) << awsize);

  a_aw_atop_absent_is_zero :
  assert property (@(posedge aclk) disable iff (in_reset) HAS_ATOP != 0 || !awvalid || !aw_atomic)
  else $error("%m: AWATOP 0x%0h on a port without atomics", awatop);

  // Of the "other" type only AtomicSwap (0b110000) and AtomicCompare (0b110001) exist.
  a_aw_atop_encoding :
  assert property (@(posedge aclk) disable iff (in_reset)
      !awvalid || awatop[5:4] != HK_ATOP_TYPE_OTHER || awatop[3:1] == 3'd0)
  else $error("%m: AWATOP 0x%0h is a reserved encoding", awatop);

  // An atomic transaction is not an exclusive access.
  a_aw_atop_not_exclusive :
  assert property (@(posedge aclk) disable iff (in_reset) !awvalid || !aw_atomic || !awlock)
  else $error("%m: atomic transaction (AWATOP 0x%0h) with AWLOCK set", awatop);

  // Data size: 1, 2, 4 or 8 bytes for AtomicStore, AtomicLoad and AtomicSwap; 2 to 32 bytes
  // (a power of two) for AtomicCompare.
  a_aw_atop_data_size :
  assert property (@(posedge aclk) disable iff (in_reset)
      !awvalid || !aw_atomic ||
      ((awatop == HK_ATOP_COMPARE) ?
         (aw_total_bytes == 16'd2 || aw_total_bytes == 16'd4 || aw_total_bytes == 16'd8 ||
          aw_total_bytes == 16'd16 || aw_total_bytes == 16'd32) :
         (aw_total_bytes == 16'd1 || aw_total_bytes == 16'd2 || aw_total_bytes == 16'd4 ||
          aw_total_bytes == 16'd8)))
  else $error("%m: atomic AWATOP 0x%0h with %0d bytes of write data", awatop, aw_total_bytes);

  // AtomicLoad, AtomicSwap and AtomicCompare also return read data on R, with RID = AWID.
  function automatic logic f_atop_returns_data(input logic [5:0] atop);
    return atop[5:4] == HK_ATOP_TYPE_LOAD || atop == HK_ATOP_SWAP || atop == HK_ATOP_COMPARE;
  endfunction

  // R beats of an atomic: as many as W beats, except AtomicCompare, whose read data is half the
  // size of its write data (the compare and the swap value).
  function automatic logic [8:0] f_atomic_read_beats(input logic [5:0] atop, input logic [7:0] len);
    if (atop == HK_ATOP_COMPARE) begin
      return (len == 8'd0) ? 9'd1 : 9'(({1'b0, len} + 9'd1) >> 1);
    end
    return {1'b0, len} + 9'd1;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Write strobes (AMBA AXI protocol specification, "Data read and write structure": "Write
  // strobes", "Narrow transfers", "Unaligned transfers"): the byte lanes of beat N follow the
  // specification's burst address equations (start address, aligned address, wrap boundary,
  // lower and upper byte lane).
  // ------------------------------------------------------------------------------------------
  function automatic logic [STRB_W-1:0] f_beat_lanes(
      input logic [63:0] start, input logic [2:0] size, input logic [1:0] burst,
      input logic [7:0] len, input logic [8:0] beat);
    logic [63:0] nbytes;
    logic [63:0] aligned;
    logic [63:0] total;
    logic [63:0] wrap_low;
    logic [63:0] addr_n;
    logic [63:0] lower;
    logic [63:0] upper;
    logic [STRB_W-1:0] lanes;
    nbytes  = 64'd1 << size;
    aligned = start & ~(nbytes - 64'd1);
    total   = nbytes * ({56'd0, len} + 64'd1);
    if (burst == HK_BURST_FIXED || beat == 9'd0) begin
      addr_n = start;
    end else begin
      addr_n = aligned + {55'd0, beat} * nbytes;
      if (burst == HK_BURST_WRAP) begin
        wrap_low = start & ~(total - 64'd1);
        if (addr_n >= wrap_low + total) begin
          addr_n = addr_n - total;
        end
      end
    end
    lower = addr_n & (64'(STRB_W) - 64'd1);
    upper = ((addr_n & ~(nbytes - 64'd1)) & (64'(STRB_W) - 64'd1)) + nbytes - 64'd1;
    for (int k = 0; k < STRB_W; k++) begin
      lanes[k] = (64'(k) >= lower) && (64'(k) <= upper);
    end
    return lanes;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Outstanding transactions. Writes are kept in the order of their data: entry k is the k-th
  // write burst, whichever of its AW and its first W beat came first (AXI4 W data follows AW
  // order and carries no ID). Reads (and atomics that return data) are kept in AR order; a
  // response of one ID belongs to the oldest entry of that ID (AMBA AXI protocol
  // specification, transaction identifiers and ordering: responses of one ID return in issue
  // order, and the beats of one ID's read bursts are not interleaved).
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic        aw_seen;  // its AW has been accepted
    logic        w_done;   // its WLAST has been accepted
    logic        atomic;   // AWATOP not zero
    logic [31:0] id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [8:0]  w_beats;  // W beats accepted so far
  } write_t;

  typedef struct packed {
    logic        atomic;   // read data of an atomic write
    logic [31:0] id;
    logic [8:0]  beats;    // R beats the response has
    logic [8:0]  r_beats;  // R beats accepted so far
  } read_t;

  write_t wr_q[$];
  read_t  rd_q[$];

  // Oldest write of this ID whose AW has been accepted; -1 if none.
  function automatic int f_oldest_write(input logic [31:0] id);
    for (int i = 0; i < wr_q.size(); i++) begin
      if (wr_q[i].aw_seen && wr_q[i].id == id) return i;
    end
    return -1;
  endfunction

  // Oldest write whose AW has not been accepted yet (its W data came first); -1 if none.
  function automatic int f_first_without_aw();
    for (int i = 0; i < wr_q.size(); i++) begin
      if (!wr_q[i].aw_seen) return i;
    end
    return -1;
  endfunction

  // Oldest write whose last W beat has not been accepted yet; -1 if none.
  function automatic int f_first_open_w();
    for (int i = 0; i < wr_q.size(); i++) begin
      if (!wr_q[i].w_done) return i;
    end
    return -1;
  endfunction

  // Oldest read (or data-returning atomic) of this ID; -1 if none.
  function automatic int f_oldest_read(input logic [31:0] id);
    for (int i = 0; i < rd_q.size(); i++) begin
      if (rd_q[i].id == id) return i;
    end
    return -1;
  endfunction

  // An outstanding transaction of this ID of the other kind (atomic against non-atomic).
  function automatic logic f_id_used_by_other_kind(input logic [31:0] id, input logic atomic);
    for (int i = 0; i < wr_q.size(); i++) begin
      if (wr_q[i].aw_seen && wr_q[i].id == id && wr_q[i].atomic != atomic) return 1'b1;
    end
    for (int i = 0; i < rd_q.size(); i++) begin
      if (rd_q[i].id == id && rd_q[i].atomic != atomic) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Per-cycle tracking and the rules that need it. All reads below see the values sampled at
  // this rising edge and the state left by earlier cycles. The queues belong to this process
  // alone and are updated in place (blocking), step by step in channel order.
  // ------------------------------------------------------------------------------------------
  /* verilator lint_off BLKSEQ */
  always @(posedge aclk) begin : p_track
    int     idx;
    write_t wr;
    read_t  rd;
    if (!aresetn) begin
      wr_q.delete();
      rd_q.delete();
    end else if (reset_seen) begin
      // "Dependencies between channel handshake signals": BVALID only after the AW handshake
      // and the last W handshake of the write; RVALID only after the AR handshake.
      if (bvalid) begin
        idx = f_oldest_write(32'(bid));
        a_b_has_write :
        assert (idx >= 0)
        else $error("%m: BVALID with BID 0x%0h and no outstanding write of that ID", bid);
        if (idx >= 0) begin
          a_b_after_last_w :
          assert (wr_q[idx].w_done)
          else $error("%m: BVALID for BID 0x%0h before the WLAST of that write", bid);
        end
      end
      if (rvalid) begin
        idx = f_oldest_read(32'(rid));
        a_r_has_read :
        assert (idx >= 0)
        else $error("%m: RVALID with RID 0x%0h and no outstanding read of that ID", rid);
      end

      // AW accepted: ID use by atomics, then join the W data that came before it, if any.
      if (aw_hs) begin
        a_aw_atomic_id_unshared :
        assert (!f_id_used_by_other_kind(32'(awid), aw_atomic))
        else
          $error(
              "%m: AWID 0x%0h (AWATOP 0x%0h) shared by atomic and non-atomic transactions",
              awid,
              awatop
          );
        idx = f_first_without_aw();
        if (idx >= 0) begin
          wr = wr_q[idx];
          if (wr.w_done) begin
            a_wlast_on_last_beat_early_w :
            assert (wr.w_beats == {1'b0, awlen} + 9'd1)
            else
              $error(
                  "%m: W burst of %0d beats came before its AW with AWLEN %0d", wr.w_beats, awlen
              );
          end else begin
            a_w_beats_within_len_early_w :
            assert (wr.w_beats <= {1'b0, awlen})
            else
              $error(
                  "%m: %0d W beats without WLAST came before their AW with AWLEN %0d",
                  wr.w_beats,
                  awlen
              );
          end
        end else begin
          wr = '0;
          wr_q.push_back(wr);
          idx = wr_q.size() - 1;
        end
        wr.aw_seen = 1'b1;
        wr.atomic  = aw_atomic;
        wr.id      = 32'(awid);
        wr.addr    = awaddr_64;
        wr.len     = awlen;
        wr.size    = awsize;
        wr.burst   = awburst;
        wr_q[idx]  = wr;
        if (aw_atomic && f_atop_returns_data(awatop)) begin
          rd.atomic  = 1'b1;
          rd.id      = 32'(awid);
          rd.beats   = f_atomic_read_beats(awatop, awlen);
          rd.r_beats = 9'd0;
          rd_q.push_back(rd);
        end
      end

      // AR accepted.
      if (ar_hs) begin
        a_ar_atomic_id_unshared :
        assert (!f_id_used_by_other_kind(32'(arid), 1'b0))
        else $error("%m: ARID 0x%0h is in use by an outstanding atomic transaction", arid);
        rd.atomic  = 1'b0;
        rd.id      = 32'(arid);
        rd.beats   = {1'b0, arlen} + 9'd1;
        rd.r_beats = 9'd0;
        rd_q.push_back(rd);
      end

      // W beat accepted: it belongs to the oldest write whose data is unfinished, or starts a
      // new one ahead of its AW. Processed after the AW so that an AW accepted in the same
      // cycle gives the beat its length.
      if (w_hs) begin
        idx = f_first_open_w();
        if (idx < 0) begin
          wr = '0;
          wr_q.push_back(wr);
          idx = wr_q.size() - 1;
        end
        wr = wr_q[idx];
        if (wr.aw_seen) begin
          a_wlast_on_last_beat :
          assert (waive || wlast == (wr.w_beats == {1'b0, wr.len}))
          else
            $error(
                "%m: WLAST %b on beat %0d of a write burst with AWLEN %0d",
                wlast,
                wr.w_beats,
                wr.len
            );
          if (!wr.atomic && 32'(wr.size) <= SIZE_MAX && wr.burst != 2'b11 &&
              (wr.burst != HK_BURST_WRAP || f_wrap_len_legal(
                  wr.len
              ))) begin
            a_wstrb_within_lanes :
            assert ((wstrb & ~f_beat_lanes(wr.addr, wr.size, wr.burst, wr.len, wr.w_beats)) == '0)
            else
              $error(
                  "%m: WSTRB 0x%0h outside the byte lanes 0x%0h of beat %0d (AWADDR 0x%0h)",
                  wstrb,
                  f_beat_lanes(
                      wr.addr, wr.size, wr.burst, wr.len, wr.w_beats
                  ),
                  wr.w_beats,
                  wr.addr
              );
          end
        end else begin
          a_w_burst_at_most_256_beats :
          assert (waive || wlast || 32'(wr.w_beats) < MAX_BEATS - 1)
          else $error("%m: W burst ahead of its AW runs past 256 beats without WLAST");
        end
        wr.w_beats = wr.w_beats + 9'd1;
        // A waived manager's burst ends after AWLEN + 1 beats, as the manager node counts it.
        if ((waive && wr.aw_seen) ? (wr.w_beats == {1'b0, wr.len} + 9'd1) : wlast) wr.w_done = 1'b1;
        wr_q[idx] = wr;
      end

      // B accepted: the write it answers is complete (checked above while BVALID was high).
      if (b_hs) begin
        idx = f_oldest_write(32'(bid));
        if (idx >= 0) wr_q.delete(idx);
      end

      // R beat accepted: RLAST exactly on the last beat of the oldest read of its ID.
      if (r_hs) begin
        idx = f_oldest_read(32'(rid));
        if (idx >= 0) begin
          rd = rd_q[idx];
          a_rlast_on_last_beat :
          assert (rlast == (rd.r_beats + 9'd1 == rd.beats))
          else
            $error(
                "%m: RLAST %b on beat %0d of a read of %0d beats (RID 0x%0h)",
                rlast,
                rd.r_beats,
                rd.beats,
                rid
            );
          rd.r_beats = rd.r_beats + 9'd1;
          if (rlast) rd_q.delete(idx);
          else rd_q[idx] = rd;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

`endif  // HK_AXI_PROTOCOL_CHK_SV
