// Hickory-AXI checker: hk_axi_wgate (write-burst gate behind an upsizer), bound to every
// instance; ports only.
//
// Rules (width conversion unit page, "Write-burst gate"):
//   - an AW is first presented at m_ only when the W data of its burst is collected: more WLAST
//     beats have entered than AWs have left, or the W FIFO is full (DEPTH beats entered and not
//     left); once presented it stays presented, with the same payload, until its handshake;
//   - s_awready_o is high only with m_awready_i and an AW handshake at s_ is one at m_ (the gate
//     stores no AW);
//   - W beats are neither lost nor added: beats that entered less beats that left stay within
//     0..DEPTH.
// Each rule is one clocked boolean expression over current values and checker flops.

`ifndef HK_AXI_WGATE_CHK_SV
`define HK_AXI_WGATE_CHK_SV

module hk_axi_wgate_chk #(
    parameter integer AW_W    = 1,
    parameter integer DEPTH   = 8,
    parameter integer MAX_OUT = 8
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            s_awvalid_i,
    input logic            s_awready_o,
    input logic            s_wvalid_i,
    input logic            s_wready_o,
    input logic            s_wlast_i,
    input logic            m_awvalid_o,
    input logic            m_awready_i,
    input logic [AW_W-1:0] m_aw_o,
    input logic            m_wvalid_o,
    input logic            m_wready_i
);

  // Bursts collected less AWs passed (signed), W beats held.
  int              bursts_q;
  int              beats_q;
  logic            aw_wait_q;  // an AW was presented and not taken in the previous cycle
  logic [AW_W-1:0] aw_prev_q;
  logic            w_in;
  logic            w_out;
  logic            wlast_in;
  logic            aw_hs;
  logic            first_pres;

  assign w_in       = s_wvalid_i && s_wready_o;
  assign w_out      = m_wvalid_o && m_wready_i;
  assign wlast_in   = w_in && s_wlast_i;
  assign aw_hs      = m_awvalid_o && m_awready_i;
  assign first_pres = m_awvalid_o && !aw_wait_q;

  always @(posedge clk_i or negedge rst_ni) begin : p_model
    if (!rst_ni) begin
      bursts_q  <= 0;
      beats_q   <= 0;
      aw_wait_q <= 1'b0;
    end else begin
      bursts_q  <= bursts_q + int'(wlast_in) - int'(aw_hs);
      beats_q   <= beats_q + int'(w_in) - int'(w_out);
      aw_wait_q <= m_awvalid_o && !m_awready_i;
    end
  end

  always @(posedge clk_i) aw_prev_q <= m_aw_o;

  a_aw_after_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !first_pres || bursts_q > 0 || beats_q == DEPTH)
  else $error("%m: AW presented with %0d bursts collected and %0d W beats held", bursts_q, beats_q);

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !aw_wait_q || (m_awvalid_o && m_aw_o == aw_prev_q))
  else $error("%m: AW at m_ withdrawn or changed before its handshake");

  a_aw_ready_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (s_awvalid_i && s_awready_o) == aw_hs)
  else $error("%m: AW handshakes at s_ and m_ differ");

  a_w_beats_within_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beats_q >= 0 && beats_q <= DEPTH)
  else $error("%m: %0d W beats held, outside 0..%0d", beats_q, DEPTH);

  a_bursts_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bursts_q >= -MAX_OUT && bursts_q <= MAX_OUT)
  else
    $error(
        "%m: %0d bursts collected less AWs passed, outside -%0d..%0d", bursts_q, MAX_OUT, MAX_OUT
    );

endmodule

`endif  // HK_AXI_WGATE_CHK_SV
