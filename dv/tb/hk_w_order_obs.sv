// Hickory-AXI testbench observer of the request crossbar's W-order FIFOs, bound to hk_xbar_req:
// per subordinate, counts the cycles in which the FIFO is full (no room) while the AW arbiter
// presents another granted AW, and keeps the highest occupancy, in hk_dv_cfg
// (w_order_full_wait, w_order_max) for the tests that must reach that state. It observes the
// internal nets of hk_xbar_req (named here) and drives nothing.
module hk_w_order_obs #(
    parameter integer NUM_SUB = 1,
    parameter integer CNT_W   = 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [      NUM_SUB-1:0] room_i,       // W-order FIFO of s can take an entry
    input logic [      NUM_SUB-1:0] gnt_valid_i,  // an AW granted at s waits for the FIFO
    input logic [NUM_SUB*CNT_W-1:0] count_i       // entries of the FIFO of s
);
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        if (!room_i[s] && gnt_valid_i[s]) hk_dv_pkg::hk_dv_cfg::w_order_full_wait[s]++;
        if (32'(count_i[s*CNT_W+:CNT_W]) > hk_dv_pkg::hk_dv_cfg::w_order_max[s])
          hk_dv_pkg::hk_dv_cfg::w_order_max[s] = 32'(count_i[s*CNT_W+:CNT_W]);
      end
    end
  end
endmodule

bind hk_xbar_req hk_w_order_obs #(
    .NUM_SUB(NUM_SUB),
    .CNT_W  (W_ORDER_CNT_W)
) u_hk_w_order_obs (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .room_i     (xrq_w_order_room),
    .gnt_valid_i(xrq_aw_gnt_valid),
    .count_i    (xrq_unused_w_order_count)
);
