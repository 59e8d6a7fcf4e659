// hk_qos_regs: register-bus block of the QoS regulators, address range 0x0800 - 0x0BFF, one
// 0x80-byte block per manager m at 0x0800 + 0x80 x m (register map, "QoS regulator
// registers"). One hk_qos_regs_mgr per manager holds the registers and drives its regulator's
// configuration bus.
// Function: a request in the range is captured (cycle 0), performed in cycle 1 (a write takes
// effect at its end; the read data is registered) and acknowledged in cycle 2 with rb_rdata_o
// and rb_err_o. rb_err_o = 1 for a manager index >= NUM_MGR or an unmapped offset (reads 0,
// writes nothing). rb_prot_i is not checked. A request outside the range is ignored.
// Latency: rb_ack_o two cycles after rb_req_i, from a register; rb_rdata_o is 0 outside the
// acknowledge cycle (blocks combine by OR).
// Handshakes: register bus (rb_req_i one-cycle pulse with its fields; one access at a time, as
// the APB bridge issues them). irq_o: OR of the regulators' one-cycle elevation-start pulses
// that are armed (their QOS_STATUS start bit was clear: software re-arms by clearing it).
// Parameters: NUM_MGR 1..8; QOS_CFG_W, QOS_ST_W as hk_qos.
`default_nettype none

module hk_qos_regs #(
    parameter integer NUM_MGR   = 2,
    parameter integer QOS_CFG_W = 269,
    parameter integer QOS_ST_W  = 160
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Register bus
    rb_req_i,
    rb_write_i,
    rb_addr_i,
    rb_wdata_i,
    rb_strb_i,
    rb_prot_i,
    rb_ack_o,
    rb_rdata_o,
    rb_err_o,
    // Regulators
    cfg_o,
    status_i,
    irq_i,
    irq_o
);

  `include "hk_qos.vh"

  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  input wire rb_req_i;  // one-cycle access request
  input wire rb_write_i;  // 1 = write
  input wire [15:0] rb_addr_i;  // byte address
  input wire [31:0] rb_wdata_i;  // write data
  input wire [3:0] rb_strb_i;  // write byte strobes
  input wire [2:0] rb_prot_i;  // PPROT of the access (not checked)
  output wire rb_ack_o;  // one-cycle acknowledge
  output wire [31:0] rb_rdata_o;  // read data with rb_ack_o, else 0
  output wire rb_err_o;  // PSLVERR with rb_ack_o
  output wire [NUM_MGR*QOS_CFG_W-1:0] cfg_o;  // configuration bus per manager
  input wire [NUM_MGR*QOS_ST_W-1:0] status_i;  // status bus per manager
  input wire [NUM_MGR-1:0] irq_i;  // elevation-start pulse per manager
  output wire irq_o;  // HK_IRQ_QOS event: one-cycle pulse

  localparam [3:0] MGR_COUNT = NUM_MGR[3:0];

  // Parameter checks.
  generate
    if ((NUM_MGR < 1) || (NUM_MGR > 8)) begin : g_err_num_mgr
      initial begin
        $display("ERROR: hk_qos_regs: NUM_MGR = %0d must be 1..8", NUM_MGR);
        $finish;
      end
    end
  endgenerate

  // Cycle 0: capture an access in the range. Cycle 1: perform it. Cycle 2: acknowledge.
  reg                   rqs_acc_q;  // an access is performed in this cycle
  reg                   rqs_ack_q;
  reg                   rqs_err_d;
  reg                   rqs_err_q;
  reg                   rqs_write_s1;
  reg  [           2:0] rqs_mgr_s1;
  reg  [           4:0] rqs_word_s1;
  reg  [          31:0] rqs_wdata_s1;
  reg  [           3:0] rqs_strb_s1;
  reg  [          31:0] rqs_rdata_s2;

  wire                  rqs_hit = rb_req_i && (rb_addr_i[15:10] == HK_QOS_RB_PAGE);
  wire [NUM_MGR*32-1:0] rqs_mgr_rdata;
  wire [   NUM_MGR-1:0] rqs_mgr_mapped;
  wire [   NUM_MGR-1:0] rqs_mgr_sel;
  reg  [          31:0] rqs_rdata;
  (* maybe_unused *)
  wire [           4:0] rqs_unused_addr = {rb_prot_i, rb_addr_i[1:0]};  // PPROT and the byte offset

  always @(posedge clk_i) begin
    if (rqs_hit) begin
      rqs_write_s1 <= rb_write_i;
      rqs_mgr_s1   <= rb_addr_i[HK_QOS_RB_MGR_LSB+:3];
      rqs_word_s1  <= rb_addr_i[HK_QOS_RB_WORD_LSB+:5];
      rqs_wdata_s1 <= rb_wdata_i;
      rqs_strb_s1  <= rb_strb_i;
    end
  end

  wire [NUM_MGR-1:0] rqs_mgr_irq;  // armed elevation start of manager m

  genvar m;
  generate
    for (m = 0; m < NUM_MGR; m = m + 1) begin : g_mgr
      localparam [2:0] MGR_IDX = m;
      assign rqs_mgr_sel[m] = rqs_acc_q && (rqs_mgr_s1 == MGR_IDX);

      hk_qos_regs_mgr #(
          .QOS_CFG_W(QOS_CFG_W),
          .QOS_ST_W (QOS_ST_W)
      ) u_mgr (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .sel_i   (rqs_mgr_sel[m]),
          .write_i (rqs_write_s1),
          .word_i  (rqs_word_s1),
          .wdata_i (rqs_wdata_s1),
          .strb_i  (rqs_strb_s1),
          .rdata_o (rqs_mgr_rdata[m*32+:32]),
          .mapped_o(rqs_mgr_mapped[m]),
          .cfg_o   (cfg_o[m*QOS_CFG_W+:QOS_CFG_W]),
          .status_i(status_i[m*QOS_ST_W+:QOS_ST_W]),
          .irq_o   (rqs_mgr_irq[m])
      );
    end
  endgenerate

  // Read data: only the selected manager's block drives a non-zero value.
  always @(*) begin : p_rdata
    integer k;
    rqs_rdata = 32'd0;
    for (k = 0; k < NUM_MGR; k = k + 1) begin
      rqs_rdata = rqs_rdata | rqs_mgr_rdata[k*32+:32];
    end
  end

  // Error: a manager that does not exist, or an unmapped offset of an existing one.
  always @(*) begin : p_err
    integer k;
    rqs_err_d = ({1'b0, rqs_mgr_s1} >= MGR_COUNT);
    for (k = 0; k < NUM_MGR; k = k + 1) begin
      if (rqs_mgr_sel[k] && !rqs_mgr_mapped[k]) begin
        rqs_err_d = 1'b1;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rqs_acc_q <= 1'b0;
      rqs_ack_q <= 1'b0;
      rqs_err_q <= 1'b0;
    end else begin
      rqs_acc_q <= rqs_hit;
      rqs_ack_q <= rqs_acc_q;
      rqs_err_q <= rqs_acc_q && rqs_err_d;
    end
  end

  always @(posedge clk_i) begin
    if (rqs_acc_q) begin
      rqs_rdata_s2 <= rqs_rdata;
    end
  end

  assign rb_ack_o   = rqs_ack_q;
  assign rb_rdata_o = rqs_ack_q ? rqs_rdata_s2 : 32'd0;
  assign rb_err_o   = rqs_err_q;
  // irq_i is the regulators' start pulse; the manager blocks keep the ones that are armed.
  assign irq_o      = |(irq_i & rqs_mgr_irq);

endmodule

`default_nettype wire
