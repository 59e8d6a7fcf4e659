// Hickory-AXI checker: hk_axi_downsizer, the downsizing width converter; bound to every instance,
// ports only.
//
// - Both sides keep the AMBA AXI protocol rules of one interface (hk_axi_protocol_chk at the
//   upstream width S_DATA_W and at the downstream width M_DATA_W): handshake stability of
//   VALID and payload, WLAST and RLAST on the beat that AxLEN gives, BVALID only after the AW
//   and the last W beat of its write, RVALID only for an accepted read or atomic, request
//   rules (size, 4 KB, WRAP and FIXED lengths), atomics.
// - Outstanding transactions: the read slot table has MAX_OUT slots, one per read or atomic
//   with read data (unit page, "Buffers"); upstream, reads and such atomics accepted and not
//   yet answered stay within MAX_OUT plus SLICE_SLACK, the transactions that the pipeline
//   stages of the unit page's latency table ("Pipeline and latency") can hold outside the
//   table: two requests in the input slice ahead of a free slot and one in the
//   decode register (a slot is taken when the request leaves it), and after a
//   slot is freed, up to four responses in the lookup register, the unpack or assembly stage
//   and the two-entry output slice. The ports do not show when a slot is taken or freed, so
//   this is the tightest bound the ports give; it catches a table that does not limit.
//   The write slot table has MAX_OUT slots, one per write: upstream writes accepted and not
//   yet answered stay within MAX_OUT plus the same slack.
// - A response needs its pieces: cumulative upstream B count at most the downstream B count,
//   cumulative upstream RLAST count at most the downstream RLAST count; on each side no more
//   B than WLAST handshakes.
// - IDs are kept: a downstream AW (AR) carries an ID that has an upstream write (read)
//   accepted and not yet answered.
// - Downsizer (an upstream beat split into narrow beats, a burst into pieces): cumulative
//   upstream R count at most the downstream R count, upstream B count at most the downstream
//   AW count (every upstream write has at least one piece).
// Counts are compared after the handshakes of the current cycle (a converter may pass a beat
// through in the cycle it arrives). Counters and queues are plain procedural code; the rules
// on them are concurrent assertions of one expression, or immediate assertions where they
// need the per-ID tables.

`ifndef HK_AXI_DOWNSIZER_CHK_SV
`define HK_AXI_DOWNSIZER_CHK_SV

module hk_axi_downsizer_chk #(
    parameter integer ID_W     = 4,
    parameter integer ADDR_W   = 32,
    parameter integer USER_W   = 1,
    parameter integer S_DATA_W = 64,
    parameter integer M_DATA_W = 256,
    parameter integer MAX_OUT  = 8
) (
    input logic clk_i,
    input logic rst_ni,
    // The block's reset pin, of which rst_ni is the synchronized copy: the valids of both sides
    // are judged against it (AMBA AXI, "Reset"); the rules are off while rst_ni is low.
    input logic pin_rst_ni,
    input logic s_awvalid_i,
    input logic s_awready_o,
    input logic [ID_W-1:0] s_awid_i,
    input logic [ADDR_W-1:0] s_awaddr_i,
    input logic [8-1:0] s_awlen_i,
    input logic [3-1:0] s_awsize_i,
    input logic [2-1:0] s_awburst_i,
    input logic s_awlock_i,
    input logic [4-1:0] s_awcache_i,
    input logic [3-1:0] s_awprot_i,
    input logic [4-1:0] s_awqos_i,
    input logic [4-1:0] s_awregion_i,
    input logic [USER_W-1:0] s_awuser_i,
    input logic [6-1:0] s_awatop_i,
    input logic s_wvalid_i,
    input logic s_wready_o,
    input logic [S_DATA_W-1:0] s_wdata_i,
    input logic [S_DATA_W/8-1:0] s_wstrb_i,
    input logic s_wlast_i,
    input logic s_bvalid_o,
    input logic s_bready_i,
    input logic [ID_W-1:0] s_bid_o,
    input logic [2-1:0] s_bresp_o,
    input logic s_arvalid_i,
    input logic s_arready_o,
    input logic [ID_W-1:0] s_arid_i,
    input logic [ADDR_W-1:0] s_araddr_i,
    input logic [8-1:0] s_arlen_i,
    input logic [3-1:0] s_arsize_i,
    input logic [2-1:0] s_arburst_i,
    input logic s_arlock_i,
    input logic [4-1:0] s_arcache_i,
    input logic [3-1:0] s_arprot_i,
    input logic [4-1:0] s_arqos_i,
    input logic [4-1:0] s_arregion_i,
    input logic [USER_W-1:0] s_aruser_i,
    input logic s_rvalid_o,
    input logic s_rready_i,
    input logic [ID_W-1:0] s_rid_o,
    input logic [S_DATA_W-1:0] s_rdata_o,
    input logic [2-1:0] s_rresp_o,
    input logic s_rlast_o,
    input logic m_awvalid_o,
    input logic m_awready_i,
    input logic [ID_W-1:0] m_awid_o,
    input logic [ADDR_W-1:0] m_awaddr_o,
    input logic [8-1:0] m_awlen_o,
    input logic [3-1:0] m_awsize_o,
    input logic [2-1:0] m_awburst_o,
    input logic m_awlock_o,
    input logic [4-1:0] m_awcache_o,
    input logic [3-1:0] m_awprot_o,
    input logic [4-1:0] m_awqos_o,
    input logic [4-1:0] m_awregion_o,
    input logic [USER_W-1:0] m_awuser_o,
    input logic [6-1:0] m_awatop_o,
    input logic m_wvalid_o,
    input logic m_wready_i,
    input logic [M_DATA_W-1:0] m_wdata_o,
    input logic [M_DATA_W/8-1:0] m_wstrb_o,
    input logic m_wlast_o,
    input logic m_bvalid_i,
    input logic m_bready_o,
    input logic [ID_W-1:0] m_bid_i,
    input logic [2-1:0] m_bresp_i,
    input logic m_arvalid_o,
    input logic m_arready_i,
    input logic [ID_W-1:0] m_arid_o,
    input logic [ADDR_W-1:0] m_araddr_o,
    input logic [8-1:0] m_arlen_o,
    input logic [3-1:0] m_arsize_o,
    input logic [2-1:0] m_arburst_o,
    input logic m_arlock_o,
    input logic [4-1:0] m_arcache_o,
    input logic [3-1:0] m_arprot_o,
    input logic [4-1:0] m_arqos_o,
    input logic [4-1:0] m_arregion_o,
    input logic [USER_W-1:0] m_aruser_o,
    input logic m_rvalid_i,
    input logic m_rready_o,
    input logic [ID_W-1:0] m_rid_i,
    input logic [M_DATA_W-1:0] m_rdata_i,
    input logic [2-1:0] m_rresp_i,
    input logic m_rlast_i
);

  // The rules apply from the second rising edge that samples the reset asserted: until the
  // first such edge, flops (the unit's and this checker's) hold their power-up values.
  logic reset_seen;
  initial begin : p_reset_seen
    reset_seen = 1'b0;
    @(posedge clk_i iff !rst_ni);
    @(posedge clk_i);
    reset_seen = 1'b1;
  end
  logic in_reset;
  assign in_reset = !rst_ni || !reset_seen;

  // ------------------------------------------------------------------------------------------
  // Protocol rules of each side.
  // ------------------------------------------------------------------------------------------
  hk_axi_protocol_chk #(
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(S_DATA_W),
      .USER_W(USER_W)
  ) u_s_protocol_chk (
      .aclk    (clk_i),
      .aresetn (rst_ni),
      .pin_rstn(pin_rst_ni),
      .awvalid (s_awvalid_i),
      .awready (s_awready_o),
      .awid    (s_awid_i),
      .awaddr  (s_awaddr_i),
      .awlen   (s_awlen_i),
      .awsize  (s_awsize_i),
      .awburst (s_awburst_i),
      .awlock  (s_awlock_i),
      .awcache (s_awcache_i),
      .awprot  (s_awprot_i),
      .awqos   (s_awqos_i),
      .awregion(s_awregion_i),
      .awuser  (s_awuser_i),
      .awatop  (s_awatop_i),
      .wvalid  (s_wvalid_i),
      .wready  (s_wready_o),
      .wdata   (s_wdata_i),
      .wstrb   (s_wstrb_i),
      .wlast   (s_wlast_i),
      .bvalid  (s_bvalid_o),
      .bready  (s_bready_i),
      .bid     (s_bid_o),
      .bresp   (s_bresp_o),
      .arvalid (s_arvalid_i),
      .arready (s_arready_o),
      .arid    (s_arid_i),
      .araddr  (s_araddr_i),
      .arlen   (s_arlen_i),
      .arsize  (s_arsize_i),
      .arburst (s_arburst_i),
      .arlock  (s_arlock_i),
      .arcache (s_arcache_i),
      .arprot  (s_arprot_i),
      .arqos   (s_arqos_i),
      .arregion(s_arregion_i),
      .aruser  (s_aruser_i),
      .rvalid  (s_rvalid_o),
      .rready  (s_rready_i),
      .rid     (s_rid_o),
      .rdata   (s_rdata_o),
      .rresp   (s_rresp_o),
      .rlast   (s_rlast_o)
  );

  hk_axi_protocol_chk #(
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(M_DATA_W),
      .USER_W(USER_W)
  ) u_m_protocol_chk (
      .aclk    (clk_i),
      .aresetn (rst_ni),
      .pin_rstn(pin_rst_ni),
      .awvalid (m_awvalid_o),
      .awready (m_awready_i),
      .awid    (m_awid_o),
      .awaddr  (m_awaddr_o),
      .awlen   (m_awlen_o),
      .awsize  (m_awsize_o),
      .awburst (m_awburst_o),
      .awlock  (m_awlock_o),
      .awcache (m_awcache_o),
      .awprot  (m_awprot_o),
      .awqos   (m_awqos_o),
      .awregion(m_awregion_o),
      .awuser  (m_awuser_o),
      .awatop  (m_awatop_o),
      .wvalid  (m_wvalid_o),
      .wready  (m_wready_i),
      .wdata   (m_wdata_o),
      .wstrb   (m_wstrb_o),
      .wlast   (m_wlast_o),
      .bvalid  (m_bvalid_i),
      .bready  (m_bready_o),
      .bid     (m_bid_i),
      .bresp   (m_bresp_i),
      .arvalid (m_arvalid_o),
      .arready (m_arready_i),
      .arid    (m_arid_o),
      .araddr  (m_araddr_o),
      .arlen   (m_arlen_o),
      .arsize  (m_arsize_o),
      .arburst (m_arburst_o),
      .arlock  (m_arlock_o),
      .arcache (m_arcache_o),
      .arprot  (m_arprot_o),
      .arqos   (m_arqos_o),
      .arregion(m_arregion_o),
      .aruser  (m_aruser_o),
      .rvalid  (m_rvalid_i),
      .rready  (m_rready_o),
      .rid     (m_rid_i),
      .rdata   (m_rdata_i),
      .rresp   (m_rresp_i),
      .rlast   (m_rlast_i)
  );

  // ------------------------------------------------------------------------------------------
  // Handshakes and cumulative counts (*_n: after this cycle's handshakes).
  // ------------------------------------------------------------------------------------------
  logic s_aw_hs;
  logic s_w_hs;
  logic s_b_hs;
  logic s_ar_hs;
  logic s_r_hs;
  logic m_aw_hs;
  logic m_w_hs;
  logic m_b_hs;
  logic m_ar_hs;
  logic m_r_hs;
  assign s_aw_hs = s_awvalid_i && s_awready_o;
  assign s_w_hs  = s_wvalid_i && s_wready_o;
  assign s_b_hs  = s_bvalid_o && s_bready_i;
  assign s_ar_hs = s_arvalid_i && s_arready_o;
  assign s_r_hs  = s_rvalid_o && s_rready_i;
  assign m_aw_hs = m_awvalid_o && m_awready_i;
  assign m_w_hs  = m_wvalid_o && m_wready_i;
  assign m_b_hs  = m_bvalid_i && m_bready_o;
  assign m_ar_hs = m_arvalid_o && m_arready_i;
  assign m_r_hs  = m_rvalid_i && m_rready_o;

  // Index: 0 AW, 1 W, 2 WLAST, 3 B, 4 AR, 5 R, 6 RLAST; s_ side and m_ side.
  localparam integer N_CNT = 7;
  logic [N_CNT-1:0] s_hs;
  logic [N_CNT-1:0] m_hs;
  assign s_hs = {
    s_r_hs && s_rlast_o, s_r_hs, s_ar_hs, s_b_hs, s_w_hs && s_wlast_i, s_w_hs, s_aw_hs
  };
  assign m_hs = {
    m_r_hs && m_rlast_i, m_r_hs, m_ar_hs, m_b_hs, m_w_hs && m_wlast_o, m_w_hs, m_aw_hs
  };

  logic [31:0] s_cnt_q[N_CNT];
  logic [31:0] m_cnt_q[N_CNT];
  logic [31:0] s_cnt_n[N_CNT];
  logic [31:0] m_cnt_n[N_CNT];
  for (genvar k = 0; k < N_CNT; k++) begin : g_cnt
    assign s_cnt_n[k] = s_cnt_q[k] + 32'(s_hs[k]);
    assign m_cnt_n[k] = m_cnt_q[k] + 32'(m_hs[k]);
    always @(posedge clk_i) begin : p_cnt
      if (!rst_ni) begin
        s_cnt_q[k] <= '0;
        m_cnt_q[k] <= '0;
      end else begin
        s_cnt_q[k] <= s_cnt_n[k];
        m_cnt_q[k] <= m_cnt_n[k];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Responses need their pieces; B needs its W beats on each side.
  // ------------------------------------------------------------------------------------------
  a_s_b_after_m_b :
  assert property (@(posedge clk_i) disable iff (in_reset) s_cnt_n[3] <= m_cnt_n[3])
  else $error("%m: more upstream B (%0d) than downstream B (%0d)", s_cnt_n[3], m_cnt_n[3]);
  a_s_rlast_after_m_rlast :
  assert property (@(posedge clk_i) disable iff (in_reset) s_cnt_n[6] <= m_cnt_n[6])
  else $error("%m: more upstream RLAST (%0d) than downstream RLAST (%0d)", s_cnt_n[6], m_cnt_n[6]);
  a_s_b_after_wlast :
  assert property (@(posedge clk_i) disable iff (in_reset) s_cnt_n[3] <= s_cnt_q[2])
  else $error("%m: upstream B (%0d) without the WLAST of its write (%0d)", s_cnt_n[3], s_cnt_q[2]);
  a_m_b_after_wlast :
  assert property (@(posedge clk_i) disable iff (in_reset) m_cnt_n[3] <= m_cnt_q[2])
  else
    $error("%m: downstream B (%0d) without the WLAST of its write (%0d)", m_cnt_n[3], m_cnt_q[2]);
  a_s_r_after_m_r :
  assert property (@(posedge clk_i) disable iff (in_reset) s_cnt_n[5] <= m_cnt_n[5])
  else $error("%m: more upstream R beats (%0d) than downstream (%0d)", s_cnt_n[5], m_cnt_n[5]);
  a_s_b_after_m_aw :
  assert property (@(posedge clk_i) disable iff (in_reset) s_cnt_n[3] <= m_cnt_q[0])
  else $error("%m: upstream B (%0d) before as many downstream AW (%0d)", s_cnt_n[3], m_cnt_q[0]);

  // ------------------------------------------------------------------------------------------
  // Outstanding transactions per direction and ID, upstream. An atomic that returns data is a
  // write until its B and its RLAST; its R beats carry an ID no read may share.
  // ------------------------------------------------------------------------------------------
  function automatic logic f_atop_returns_data(input logic [5:0] atop);
    return atop[5:4] == 2'b10 || atop == 6'b110000 || atop == 6'b110001;
  endfunction

  int unsigned wr_out_q;
  int unsigned rd_out_q;
  int unsigned wr_id_q  [logic [ID_W-1:0]];  // writes per ID, AW accepted, B not yet
  int unsigned rd_id_q  [logic [ID_W-1:0]];  // reads per ID, AR accepted, RLAST not yet
  int unsigned at_id_q  [logic [ID_W-1:0]];  // atomics with data per ID, RLAST not yet

  localparam integer SLICE_SLACK = 7;
  int unsigned at_out_q;
  int unsigned m_rd_out_q;
  a_s_rd_out_max :
  assert property (@(posedge clk_i) disable iff (in_reset)
      rd_out_q + at_out_q <= MAX_OUT + SLICE_SLACK)
  else
    $error(
        "%m: %0d reads and %0d atomics with read data outstanding upstream, MAX_OUT %0d",
        rd_out_q,
        at_out_q,
        MAX_OUT
    );
  a_s_wr_out_max :
  assert property (@(posedge clk_i) disable iff (in_reset) wr_out_q <= MAX_OUT + SLICE_SLACK)
  else $error("%m: %0d writes outstanding upstream, MAX_OUT %0d", wr_out_q, MAX_OUT);

  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin : p_track
    if (!rst_ni) begin
      wr_out_q   = 0;
      rd_out_q   = 0;
      at_out_q   = 0;
      m_rd_out_q = 0;
      wr_id_q.delete();
      rd_id_q.delete();
      at_id_q.delete();
    end else if (reset_seen) begin
      if (s_aw_hs) begin
        wr_out_q++;
        wr_id_q[s_awid_i] = wr_id_q.exists(s_awid_i) ? wr_id_q[s_awid_i] + 1 : 1;
        if (s_awatop_i != 6'd0 && f_atop_returns_data(s_awatop_i)) begin
          at_out_q++;
          at_id_q[s_awid_i] = at_id_q.exists(s_awid_i) ? at_id_q[s_awid_i] + 1 : 1;
        end
      end
      if (s_ar_hs) begin
        rd_out_q++;
        rd_id_q[s_arid_i] = rd_id_q.exists(s_arid_i) ? rd_id_q[s_arid_i] + 1 : 1;
      end
      // Downstream requests carry an ID with an upstream transaction outstanding (after this
      // cycle's upstream handshakes).
      if (m_aw_hs) begin
        a_m_aw_id_kept :
        assert (wr_id_q.exists(m_awid_o))
        else $error("%m: downstream AW with AWID 0x%0h, no upstream write of that ID", m_awid_o);
      end
      if (m_ar_hs) begin
        a_m_ar_id_kept :
        assert (rd_id_q.exists(m_arid_o))
        else $error("%m: downstream AR with ARID 0x%0h, no upstream read of that ID", m_arid_o);
      end
      // Downstream reads (and atomics with read data) in flight.
      if (m_ar_hs) m_rd_out_q++;
      if (m_aw_hs && m_awatop_o != 6'd0 && f_atop_returns_data(m_awatop_o)) m_rd_out_q++;
      if (m_r_hs && m_rlast_i && m_rd_out_q > 0) m_rd_out_q--;
      if (s_b_hs && wr_id_q.exists(s_bid_o)) begin
        wr_out_q--;
        if (--wr_id_q[s_bid_o] == 0) wr_id_q.delete(s_bid_o);
      end
      if (s_r_hs && s_rlast_o) begin
        if (at_id_q.exists(s_rid_o)) begin
          at_out_q--;
          if (--at_id_q[s_rid_o] == 0) at_id_q.delete(s_rid_o);
        end else if (rd_id_q.exists(s_rid_o)) begin
          rd_out_q--;
          if (--rd_id_q[s_rid_o] == 0) rd_id_q.delete(s_rid_o);
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

`endif  // HK_AXI_DOWNSIZER_CHK_SV
