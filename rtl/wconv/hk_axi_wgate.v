// hk_axi_wgate: write-burst gate behind the upsizer of a manager port narrower than the fabric.
// Function: the W beats of the upsizer enter a FIFO of DEPTH fabric beats (hk_fifo_sync) and
// leave it in order towards the manager node, also ahead of their AW (AXI allows W before AW).
// An AW is passed on only when the last W beat of its burst has entered the FIFO, or, for a
// burst that alone is longer than the FIFO (AWLEN + 1 > DEPTH), once the FIFO is full, so that
// a subordinate that grants the AW finds the burst's W data ready instead of waiting for the
// narrow manager. A FIFO full of other bursts' beats (W held downstream) releases nothing.
// The upsizer's W follows its AW order, so the k-th WLAST that enters belongs to the k-th AW.
// Latency: AW 0 cycles when its burst is already collected, else the cycle after its WLAST
// entered (the narrow beats' collection time); W 1 cycle (the FIFO).
// Handshakes: AXI valid/ready on both sides. m_awvalid_o is s_awvalid_i ANDed with a flag from
// registers (burst collected, FIFO full, or AW presented and not yet taken), so an AW presented
// stays presented until its handshake; s_awready_o is m_awready_i ANDed with the same flag.
// Parameters: AW_W >= 1 (the AW payload bits, passed through), W_W >= 2 (the W payload, WLAST
// in bit 0), DEPTH >= 2, MAX_OUT >= 1 (writes in flight, sizes the burst counter).
`default_nettype none

module hk_axi_wgate #(
    parameter integer AW_W    = 64,
    parameter integer W_W     = 2,
    parameter integer DEPTH   = 8,
    parameter integer MAX_OUT = 8
) (
    // Clock and reset
    input  wire            clk_i,        // fabric clock
    input  wire            rst_ni,       // fabric reset, active low
    // AW from the upsizer
    input  wire            s_awvalid_i,  // AWVALID
    output wire            s_awready_o,  // AWREADY
    input  wire [AW_W-1:0] s_aw_i,       // AW payload
    input  wire [     7:0] s_awlen_i,    // AWLEN of the same AW (also in the payload)
    // W from the upsizer
    input  wire            s_wvalid_i,   // WVALID
    output wire            s_wready_o,   // WREADY
    input  wire [ W_W-1:0] s_w_i,        // W payload, WLAST in bit 0
    // AW towards the manager node
    output wire            m_awvalid_o,  // AWVALID
    input  wire            m_awready_i,  // AWREADY
    output wire [AW_W-1:0] m_aw_o,       // AW payload
    // W towards the manager node
    output wire            m_wvalid_o,   // WVALID
    input  wire            m_wready_i,   // WREADY
    output wire [ W_W-1:0] m_w_o         // W payload, WLAST in bit 0
);

  // Bursts collected and not yet passed on, signed: at most MAX_OUT ahead (the upsizer's writes
  // in flight) and at most MAX_OUT behind (AWs passed while the FIFO was full).
  localparam integer BW = $clog2(MAX_OUT + 1) + 2;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam [BW-1:0] BW_ZERO = {BW{1'b0}};
  localparam [BW-1:0] BW_ONE = {{(BW - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_FULL = DEPTH[CNT_W-1:0];
  // Bursts of more beats than the FIFO holds: AWLEN at least DEPTH.
  localparam integer LEN_CMP_W = (CNT_W > 8) ? CNT_W : 8;
  localparam [LEN_CMP_W-1:0] LEN_LONG = DEPTH[LEN_CMP_W-1:0];

  // Parameter checks.
  generate
    if (AW_W < 1) begin : g_err_aw_w
      initial begin
        $display("ERROR: hk_axi_wgate: AW_W = %0d must be at least 1", AW_W);
        $finish;
      end
    end
    if (W_W < 2) begin : g_err_w_w
      initial begin
        $display("ERROR: hk_axi_wgate: W_W = %0d must be at least 2", W_W);
        $finish;
      end
    end
    if (DEPTH < 2) begin : g_err_depth
      initial begin
        $display("ERROR: hk_axi_wgate: DEPTH = %0d must be at least 2", DEPTH);
        $finish;
      end
    end
    if (MAX_OUT < 1) begin : g_err_max_out
      initial begin
        $display("ERROR: hk_axi_wgate: MAX_OUT = %0d must be at least 1", MAX_OUT);
        $finish;
      end
    end
  endgenerate

  reg  [   BW-1:0] wg_bursts_d;
  reg  [   BW-1:0] wg_bursts_q;
  reg              wg_hold_d;
  reg              wg_hold_q;
  wire [CNT_W-1:0] wg_count;
  wire             wg_full;
  wire             wg_long;
  wire             wg_collected;
  wire             wg_open;
  wire             wg_aw_hs;
  wire             wg_wlast_in;
  wire             wg_w_in_ready;

  // ---------------------------------------------------------------------------------------
  // W FIFO.
  hk_fifo_sync #(
      .W    (W_W),
      .DEPTH(DEPTH)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_wvalid_i),
      .in_ready_o (wg_w_in_ready),
      .in_data_i  (s_w_i),
      .out_valid_o(m_wvalid_o),
      .out_ready_i(m_wready_i),
      .out_data_o (m_w_o),
      .count_o    (wg_count)
  );

  assign s_wready_o = wg_w_in_ready;
  assign wg_wlast_in = s_wvalid_i && wg_w_in_ready && s_w_i[0];

  // ---------------------------------------------------------------------------------------
  // AW gate. Every term of wg_open is a register or the presented AW's length (the FIFO count
  // is a register), so the AW valid does not depend on a ready; wg_hold_q keeps an AW
  // presented while the FIFO leaves full. An uncollected AW passes only when its own burst is
  // longer than the FIFO and the FIFO is full: with a burst that fits, a FIFO full of earlier
  // bursts' beats (W held at a busy subordinate) drains through the AWs already passed, and
  // the burst is then collected, so waiting cannot deadlock; releasing it would only let its
  // grant hold the subordinate's W channel while the narrow manager supplies the rest.
  assign wg_full = (wg_count == CNT_FULL);
  assign wg_long = ({{(LEN_CMP_W - 8) {1'b0}}, s_awlen_i} >= LEN_LONG);
  assign wg_collected = !wg_bursts_q[BW-1] && (wg_bursts_q != BW_ZERO);
  assign wg_open = wg_collected || (wg_full && wg_long) || wg_hold_q;
  assign m_awvalid_o = s_awvalid_i && wg_open;
  assign s_awready_o = m_awready_i && wg_open;
  assign m_aw_o = s_aw_i;
  assign wg_aw_hs = s_awvalid_i && wg_open && m_awready_i;

  always @(*) begin
    wg_bursts_d = wg_bursts_q;
    if (wg_wlast_in && !wg_aw_hs) begin
      wg_bursts_d = wg_bursts_q + BW_ONE;
    end else if (!wg_wlast_in && wg_aw_hs) begin
      wg_bursts_d = wg_bursts_q - BW_ONE;
    end
  end

  always @(*) begin
    wg_hold_d = s_awvalid_i && wg_open && !m_awready_i;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wg_bursts_q <= BW_ZERO;
      wg_hold_q   <= 1'b0;
    end else begin
      wg_bursts_q <= wg_bursts_d;
      wg_hold_q   <= wg_hold_d;
    end
  end

endmodule

`default_nettype wire
