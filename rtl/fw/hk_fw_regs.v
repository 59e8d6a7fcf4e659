// hk_fw_regs: register-bus block of the firewall, range 0x1000-0x1FFF (register map,
// "Firewall registers"): one hk_fw_shadow per subordinate s at 0x1000 + 0x200 x s.
// Function: registers each rb_ request of its range (cycle 1), lets the addressed subordinate's
// block perform it (cycle 2: writes take effect at its end) and acknowledges from registers
// (cycle 3: rb_ack_o with rb_rdata_o and rb_err_o). A block of a subordinate that does not
// exist answers rb_err_o. Writes need a secure privileged access once secure_i
// (FW_GLOBAL.SECURE_CFG) is set; lock_i (FW_GLOBAL.LOCK) makes the configuration read-only.
// Latency: rb_ack_o two cycles after rb_req_i.
// Handshakes: rb_ (one request pulse, one acknowledge pulse; rb_rdata_o and rb_err_o are 0
// outside the acknowledge); commit_req_o / commit_ack_i per subordinate (level / pulse).
// Parameters: NUM_SUB 1..8; the others as hk_fw_shadow.
`default_nettype none

module hk_fw_regs #(
    parameter integer NUM_MGR     = 2,
    parameter integer NUM_SUB     = 3,
    parameter integer ADDR_W      = 32,
    parameter integer MGR_ID_W    = 4,
    parameter integer FW_REGIONS  = 4,
    parameter integer RESET_ALLOW = 1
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
    // Global firewall bits (fault log block)
    lock_i,
    secure_i,
    // Per subordinate: firewall configuration and status
    cfg_o,
    commit_req_o,
    commit_ack_i,
    pending_o,
    overlap_o,
    bad_o,
    cfg_evt_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fw.vh"

  localparam [3:0] RANGE_HI = 4'h1;  // rb_addr[15:12] of 0x1000-0x1FFF
  localparam integer SUB_SEL_W = 3;  // rb_addr[11:9]: subordinate block

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Register bus
  input wire rb_req_i;  // one-cycle request
  input wire rb_write_i;  // 1 = write
  // rb_addr[1:0] are 0 by the bus rule and not looked at.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [15:0] rb_addr_i;  // byte address
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] rb_wdata_i;  // write data
  input wire [3:0] rb_strb_i;  // byte strobes
  // PPROT[2] (instruction / data) is not part of the rule.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] rb_prot_i;  // PPROT of the access
  /* verilator lint_on UNUSEDSIGNAL */
  output wire rb_ack_o;  // one-cycle acknowledge
  output wire [31:0] rb_rdata_o;  // read data with rb_ack_o, else 0
  output wire rb_err_o;  // PSLVERR with rb_ack_o, else 0
  // Global firewall bits
  input wire lock_i;  // FW_GLOBAL.LOCK
  input wire secure_i;  // FW_GLOBAL.SECURE_CFG
  // Per subordinate
  output wire [NUM_SUB*HK_FW_CFG_W-1:0] cfg_o;  // shadow table of s, loaded form
  output wire [NUM_SUB-1:0] commit_req_o;  // load requested
  input wire [NUM_SUB-1:0] commit_ack_i;  // commit point of s
  output wire [NUM_SUB-1:0] pending_o;  // FW_STATUS.PENDING of s
  output wire [NUM_SUB-1:0] overlap_o;  // FW_STATUS.OVERLAP of s
  output wire [NUM_SUB-1:0] bad_o;  // FW_STATUS.BAD of s
  output wire cfg_evt_o;  // one cycle: a commit point with OVERLAP or BAD (any s)

  generate
    if ((NUM_SUB < 1) || (NUM_SUB > 8)) begin : g_err_num_sub
      initial begin
        $display("ERROR: hk_fw_regs: NUM_SUB = %0d must be 1..8", NUM_SUB);
        $finish;
      end
    end
  endgenerate

  // Cycle 1: the request of this range.
  reg                  frg_acc_q;
  reg                  frg_write_q;
  reg  [SUB_SEL_W-1:0] frg_sub_q;
  reg  [          6:0] frg_word_q;
  reg  [         31:0] frg_wdata_q;
  reg  [          3:0] frg_strb_q;
  reg  [          1:0] frg_prot_q;
  wire                 frg_hit = rb_req_i && (rb_addr_i[15:12] == RANGE_HI);

  always @(posedge clk_i) begin
    if (frg_hit) begin
      frg_write_q <= rb_write_i;
      frg_sub_q   <= rb_addr_i[11:9];
      frg_word_q  <= rb_addr_i[8:2];
      frg_wdata_q <= rb_wdata_i;
      frg_strb_q  <= rb_strb_i;
      frg_prot_q  <= rb_prot_i[1:0];
    end
  end

  // Cycle 2: the subordinate blocks.
  wire                  frg_prot_ok = !secure_i || (frg_prot_q == HK_FW_PPROT_SECURE_PRIV);
  wire [NUM_SUB*32-1:0] frg_rdata_s;
  wire [   NUM_SUB-1:0] frg_err_s;
  wire [   NUM_SUB-1:0] frg_evt_s;
  reg  [          31:0] frg_rdata;
  wire                  frg_sub_ok = ({1'b0, frg_sub_q} < NUM_SUB[SUB_SEL_W:0]);

  genvar s;
  generate
    for (s = 0; s < NUM_SUB; s = s + 1) begin : g_sub
      hk_fw_shadow #(
          .NUM_MGR    (NUM_MGR),
          .ADDR_W     (ADDR_W),
          .MGR_ID_W   (MGR_ID_W),
          .FW_REGIONS (FW_REGIONS),
          .RESET_ALLOW(RESET_ALLOW)
      ) u_shadow (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .acc_i       (frg_acc_q && (frg_sub_q == s[SUB_SEL_W-1:0])),
          .write_i     (frg_write_q),
          .word_i      (frg_word_q),
          .wdata_i     (frg_wdata_q),
          .strb_i      (frg_strb_q),
          .prot_ok_i   (frg_prot_ok),
          .lock_i      (lock_i),
          .rdata_o     (frg_rdata_s[s*32+:32]),
          .err_o       (frg_err_s[s]),
          .cfg_o       (cfg_o[s*HK_FW_CFG_W+:HK_FW_CFG_W]),
          .commit_req_o(commit_req_o[s]),
          .commit_ack_i(commit_ack_i[s]),
          .pending_o   (pending_o[s]),
          .overlap_o   (overlap_o[s]),
          .bad_o       (bad_o[s]),
          .cfg_evt_o   (frg_evt_s[s])
      );
    end
  endgenerate

  always @(*) begin : p_rdata
    integer k;
    frg_rdata = 32'd0;
    for (k = 0; k < NUM_SUB; k = k + 1) begin
      frg_rdata = frg_rdata | frg_rdata_s[k*32+:32];
    end
  end

  assign cfg_evt_o = |frg_evt_s;

  // Cycle 3: the acknowledge, from registers.
  reg        frg_ack_q;
  reg [31:0] frg_rdata_q;
  reg        frg_err_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frg_acc_q   <= 1'b0;
      frg_ack_q   <= 1'b0;
      frg_rdata_q <= 32'd0;
      frg_err_q   <= 1'b0;
    end else begin
      frg_acc_q   <= frg_hit;
      frg_ack_q   <= frg_acc_q;
      frg_rdata_q <= frg_acc_q ? frg_rdata : 32'd0;
      frg_err_q   <= frg_acc_q && (!frg_sub_ok || (|frg_err_s));
    end
  end

  assign rb_ack_o   = frg_ack_q;
  assign rb_rdata_o = frg_rdata_q;
  assign rb_err_o   = frg_err_q;

endmodule

`default_nettype wire
