// hk_regs: APB4 register block: identification, configuration, interrupts, one arbiter block
// hk_regs_arb per subordinate, and the register bus to the
// units' register blocks (register map: Hickory-AXI registers, "Register map", "Register bus",
// "Arbiter registers").
// Function: an APB4 subordinate with 16-bit addresses and 32-bit data. Offsets 0x0000-0x07FF
// are decoded here and answered in the first access cycle. An offset in a unit block's range
// (rtl/include/hk_regs.vh) starts one register-bus request (rb_req_o, one cycle, with the
// access registered on rb_*_o) and holds PREADY low until the block's rb_ack_i, whose
// rb_rdata_i and rb_err_i become PRDATA and PSLVERR; a block that does not acknowledge within
// HK_RB_TIMEOUT cycles (a range whose unit is not built) is answered with PSLVERR. Any other
// offset reads 0 with PSLVERR; writes to read-only registers are ignored.
// Latency: own registers: zero wait states; unit blocks: 2 + A cycles more, A >= 1 the cycles
// from the request to the block's registered acknowledge (register map, "Register bus"). An interrupt event sets IRQ_STATUS at the end of its cycle.
// irq_o is a register loaded from the next values of IRQ_STATUS, IRQ_ENABLE and the arbiter
// blocks' interrupt requests. The fault log (decode errors and firewall denials) is a unit
// block on the register bus (hk_fault_log_regs); its events arrive on irq_evt_i.
// Ordering: a status bit that is set and written 1 in the same cycle stays set.
// Security: once secure_cfg_i (FW_GLOBAL.SECURE_CFG) is set, IRQ_STATUS and IRQ_ENABLE writes
// need a secure privileged PPROT; others get PSLVERR and change nothing.
// Clock: everything runs on clk_i (the fabric clock; hk_apb_cdc carries the APB transfers).
`default_nettype none

module hk_regs #(
    parameter integer NUM_MGR = 2,  // manager ports
    parameter integer NUM_FMGR = NUM_MGR + 1,  // fabric managers: ports and debug manager
    parameter integer NUM_SUB = 3,
    parameter integer ADDR_W = 32,
    parameter integer DATA_W = 64,
    parameter integer MGR_ID_W = 4,
    parameter integer RID_W = 2,
    parameter integer FID_W = 3,
    parameter integer MAX_OUT_RD = 4,
    parameter integer MAX_OUT_WR = 4,
    parameter integer W_ORDER_DEPTH = 4,
    parameter integer USER_W = 2,
    parameter integer ARB_SLOTS = 16,
    // Arbiter configuration bus width: HK_ARB_CFG_W of hk_arb.vh (checked by hk_regs_arb)
    parameter integer ARB_CFG_W = 1 + 7 + 8 + NUM_FMGR * 12 + ARB_SLOTS * 4
) (
    // Clock and reset: the fabric clock and reset
    input  wire                         clk_i,           // fabric clock
    input  wire                         rst_ni,          // asynchronous reset, active low
    // APB4 subordinate
    input  wire                         psel_i,          // select
    input  wire                         penable_i,       // access phase
    input  wire                         pwrite_i,        // 1 = write
    // paddr[1:0] is ignored (Hickory-AXI registers): unused by design.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                 15:0] paddr_i,         // byte address, [1:0] ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                 31:0] pwdata_i,        // write data
    input  wire [                  3:0] pstrb_i,         // write byte strobes
    input  wire [                  2:0] pprot_i,         // protection type, to the blocks
    output wire                         pready_o,        // access complete
    output wire [                 31:0] prdata_o,        // read data
    output wire                         pslverr_o,       // unmapped, denied or timed out
    // Register bus to the units' register blocks (Hickory-AXI registers, "Register bus")
    output wire                         rb_req_o,        // one-cycle request
    output wire                         rb_write_o,      // 1 = write
    output wire [                 15:0] rb_addr_o,       // byte address, [1:0] = 0
    output wire [                 31:0] rb_wdata_o,      // write data
    output wire [                  3:0] rb_strb_o,       // write byte strobes
    output wire [                  2:0] rb_prot_o,       // PPROT of the access
    input  wire                         rb_ack_i,        // OR of the blocks' acknowledges
    input  wire [                 31:0] rb_rdata_i,      // OR of the blocks' read data
    input  wire                         rb_err_i,        // OR of the blocks' errors
    // Interrupt events of the units: one-cycle pulses, bit positions of hk_regs.vh
    input  wire [                 15:0] irq_evt_i,       // set IRQ_STATUS bits
    // Firewall secure-configuration rule (FW_GLOBAL.SECURE_CFG, from the fault log's block)
    input  wire                         secure_cfg_i,    // IRQ writes need secure privileged
    // Arbiter programming, per subordinate; swap handshakes bit 2s: AW of s, 2s+1: AR of s
    output wire [NUM_SUB*ARB_CFG_W-1:0] arb_cfg_o,       // configuration bus of s
    output wire [        2*NUM_SUB-1:0] arb_swap_req_o,  // swap requested
    input  wire [        2*NUM_SUB-1:0] arb_swap_ack_i,  // swap done
    // Interrupt
    output wire                         irq_o            // level, active high
);

  `include "hk_regs.vh"

  // Word offsets (byte offset / 4) of hk_regs' own registers.
  localparam [9:0] OFS_ID = 10'h000;
  localparam [9:0] OFS_VERSION = 10'h001;
  localparam [9:0] OFS_CFG0 = 10'h002;
  localparam [9:0] OFS_CFG1 = 10'h003;
  localparam [9:0] OFS_CFG2 = 10'h004;
  localparam [9:0] OFS_CFG3 = 10'h005;
  localparam [9:0] OFS_IRQ_STATUS = 10'h008;
  localparam [9:0] OFS_IRQ_ENABLE = 10'h009;
  localparam [9:0] OFS_IRQ_PENDING = 10'h00A;

  // Constant register values.
  localparam [31:0] ID_VALUE = 32'h484B_4158;  // ASCII "HKAX"
  localparam [7:0] VERSION_MAJOR = 8'd0;
  localparam [7:0] VERSION_MINOR = 8'd1;
  localparam [15:0] VERSION_PATCH = 16'd0;
  localparam integer RID_ENTRIES = 1 << RID_W;
  localparam [7:0] CFG_NUM_MGR = NUM_MGR[7:0];
  localparam [7:0] CFG_NUM_SUB = NUM_SUB[7:0];
  localparam [15:0] CFG_DATA_W = DATA_W[15:0];
  localparam [7:0] CFG_ADDR_W = ADDR_W[7:0];
  localparam [7:0] CFG_MGR_ID_W = MGR_ID_W[7:0];
  localparam [7:0] CFG_RID_ENTRIES = RID_ENTRIES[7:0];
  localparam [7:0] CFG_FID_W = FID_W[7:0];
  localparam [7:0] CFG_MAX_OUT_RD = MAX_OUT_RD[7:0];
  localparam [7:0] CFG_MAX_OUT_WR = MAX_OUT_WR[7:0];
  localparam [7:0] CFG_W_ORDER_DEPTH = W_ORDER_DEPTH[7:0];
  localparam [7:0] CFG_USER_W = USER_W[7:0];
  // CFG3: fabric managers and the debug manager's fabric manager index (the last one).
  localparam [7:0] CFG_NUM_FMGR = NUM_FMGR[7:0];
  localparam [7:0] CFG_DBG_IDX = NUM_MGR[7:0];
  // Arbiter blocks: word offsets 0x100-0x1FF (bytes 0x400-0x7FF), 32 words per subordinate.
  localparam [1:0] ARB_REGION = 2'b01;  // regs_word[9:8]

  // IRQ_STATUS / IRQ_ENABLE bits (hk_regs.vh); the reserved bits (HK_IRQ_ARB, 9 to 15) stay 0.
  localparam integer IRQ_W = HK_IRQ_W;
  localparam [IRQ_W-1:0] IRQ_IMPL_MASK = (16'd1 << HK_IRQ_FAULT) | (16'd1 << HK_IRQ_FAULT_OVF) |
      (16'd1 << HK_IRQ_FW) | (16'd1 << HK_IRQ_QOS) | (16'd1 << HK_IRQ_PERF) |
      (16'd1 << HK_IRQ_TRACE) | (16'd1 << HK_IRQ_DBG_DONE) | (16'd1 << HK_IRQ_DBG_ERR);
  // Own range: byte addresses 0x0000-0x07FF.
  localparam [4:0] OWN_PAGE_HI = 5'd0;  // paddr[15:11]

  // Parameter checks: every value must fit its register field.
  generate
    if ((NUM_MGR < 1) || (NUM_MGR > 16)) begin : g_err_num_mgr
      initial begin
        $display("ERROR: hk_regs: NUM_MGR = %0d is outside 1..16", NUM_MGR);
        $finish;
      end
    end
    if (NUM_FMGR != NUM_MGR + 1) begin : g_err_num_fmgr
      initial begin
        $display("ERROR: hk_regs: NUM_FMGR = %0d must be NUM_MGR + 1 = %0d", NUM_FMGR, NUM_MGR + 1);
        $finish;
      end
    end
    if ((NUM_SUB < 1) || (NUM_SUB > 255)) begin : g_err_num_sub
      initial begin
        $display("ERROR: hk_regs: NUM_SUB = %0d is outside 1..255", NUM_SUB);
        $finish;
      end
    end
    if ((ADDR_W < 1) || (ADDR_W > 64)) begin : g_err_addr_w
      initial begin
        $display("ERROR: hk_regs: ADDR_W = %0d is outside 1..64", ADDR_W);
        $finish;
      end
    end
    if ((DATA_W < 8) || (DATA_W > 65535)) begin : g_err_data_w
      initial begin
        $display("ERROR: hk_regs: DATA_W = %0d is outside 8..65535", DATA_W);
        $finish;
      end
    end
    if ((MGR_ID_W < 1) || (MGR_ID_W > 16)) begin : g_err_mgr_id_w
      initial begin
        $display("ERROR: hk_regs: MGR_ID_W = %0d is outside 1..16", MGR_ID_W);
        $finish;
      end
    end
    if ((RID_W < 0) || (RID_W > 7)) begin : g_err_rid_w
      initial begin
        $display("ERROR: hk_regs: RID_W = %0d is outside 0..7", RID_W);
        $finish;
      end
    end
    if ((FID_W < 1) || (FID_W > 255)) begin : g_err_fid_w
      initial begin
        $display("ERROR: hk_regs: FID_W = %0d is outside 1..255", FID_W);
        $finish;
      end
    end
    if ((MAX_OUT_RD < 1) || (MAX_OUT_RD > 255) || (MAX_OUT_WR < 1) || (MAX_OUT_WR > 255))
    begin : g_err_max_out
      initial begin
        $display("ERROR: hk_regs: MAX_OUT_RD = %0d or MAX_OUT_WR = %0d is outside 1..255",
                 MAX_OUT_RD, MAX_OUT_WR);
        $finish;
      end
    end
    if ((W_ORDER_DEPTH < 1) || (W_ORDER_DEPTH > 255)) begin : g_err_w_order_depth
      initial begin
        $display("ERROR: hk_regs: W_ORDER_DEPTH = %0d is outside 1..255", W_ORDER_DEPTH);
        $finish;
      end
    end
    if ((USER_W < 1) || (USER_W > 255)) begin : g_err_user_w
      initial begin
        $display("ERROR: hk_regs: USER_W = %0d is outside 1..255", USER_W);
        $finish;
      end
    end
    if ((NUM_SUB > 8)) begin : g_err_arb_blocks
      initial begin
        $display("ERROR: hk_regs: NUM_SUB = %0d exceeds the 8 arbiter blocks of the map", NUM_SUB);
        $finish;
      end
    end
  endgenerate

  // APB access decode.
  wire [ 9:0] regs_word;
  wire        regs_access;
  wire        regs_wr;
  wire        regs_wr_lane0;
  reg         regs_mapped;
  reg  [31:0] regs_rdata;

  wire        regs_own;
  wire        regs_wr_lane1;

  assign regs_own      = (paddr_i[15:11] == OWN_PAGE_HI);
  assign regs_word     = paddr_i[11:2];
  assign regs_access   = psel_i && penable_i && regs_own;
  assign regs_wr       = regs_access && pwrite_i;
  assign regs_wr_lane0 = regs_wr && pstrb_i[0];
  assign regs_wr_lane1 = regs_wr && pstrb_i[1];

  // Register bus: an access outside the own range whose page is a unit block's starts one
  // request; PREADY follows the block's acknowledge or the timeout.
  wire [ 7:0] rb_page;
  wire        rb_in_block;
  wire        rb_start;
  reg         rb_req_q;
  reg         rb_busy_q;
  reg         rb_done_q;
  reg  [ 3:0] rb_wait_q;
  reg         rb_write_q;
  reg  [15:0] rb_addr_q;
  reg  [31:0] rb_wdata_q;
  reg  [ 3:0] rb_strb_q;
  reg  [ 2:0] rb_prot_q;
  reg  [31:0] rb_rdata_q;
  reg         rb_err_q;
  wire        rb_timeout;
  wire        rb_finish;

  assign rb_page = paddr_i[15:8];
  assign rb_in_block = ((rb_page >= HK_RB_QOS_FIRST) && (rb_page <= HK_RB_QOS_LAST)) ||
      ((rb_page >= HK_RB_FLOG_FIRST) && (rb_page <= HK_RB_FLOG_LAST)) ||
      ((rb_page >= HK_RB_FW_FIRST) && (rb_page <= HK_RB_FW_LAST)) ||
      ((rb_page >= HK_RB_PERF_FIRST) && (rb_page <= HK_RB_PERF_LAST)) ||
      ((rb_page >= HK_RB_TRACE_FIRST) && (rb_page <= HK_RB_TRACE_LAST)) ||
      ((rb_page >= HK_RB_DBG_FIRST) && (rb_page <= HK_RB_DBG_LAST)) ||
      ((rb_page >= HK_RB_SNAP_FIRST) && (rb_page <= HK_RB_SNAP_LAST));
  // The access phase of a block access lasts from the request to the cycle after rb_done_q;
  // the done cycle is the access phase's last, so it must not start a second request.
  assign rb_start = psel_i && penable_i && !regs_own && rb_in_block && !rb_busy_q && !rb_done_q;
  assign rb_timeout = rb_busy_q && (rb_wait_q == HK_RB_TIMEOUT[3:0]);
  assign rb_finish = rb_busy_q && (rb_ack_i || rb_timeout);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_req_q  <= 1'b0;
      rb_busy_q <= 1'b0;
      rb_done_q <= 1'b0;
      rb_wait_q <= 4'd0;
    end else begin
      rb_req_q  <= rb_start;
      rb_busy_q <= rb_start || (rb_busy_q && !rb_finish);
      rb_done_q <= rb_finish;
      rb_wait_q <= rb_busy_q ? (rb_wait_q + 4'd1) : 4'd0;
    end
  end

  // Request fields: captured at the start, stable while the request is out.
  always @(posedge clk_i) begin
    if (rb_start) begin
      rb_write_q <= pwrite_i;
      rb_addr_q  <= {paddr_i[15:2], 2'b00};
      rb_wdata_q <= pwdata_i;
      rb_strb_q  <= pwrite_i ? pstrb_i : 4'd0;
      rb_prot_q  <= pprot_i;
    end
  end

  // Response: captured at the acknowledge (or the timeout, as PSLVERR with data 0).
  always @(posedge clk_i) begin
    if (rb_finish) begin
      rb_rdata_q <= rb_ack_i ? rb_rdata_i : 32'd0;
      rb_err_q   <= rb_ack_i ? rb_err_i : 1'b1;
    end
  end

  assign rb_req_o   = rb_req_q;
  assign rb_write_o = rb_write_q;
  assign rb_addr_o  = rb_addr_q;
  assign rb_wdata_o = rb_wdata_q;
  assign rb_strb_o  = rb_strb_q;
  assign rb_prot_o  = rb_prot_q;

  // Arbiter blocks' combined outputs (the blocks are below).
  wire [NUM_SUB*32-1:0] regs_arb_rdata_s;
  wire [   NUM_SUB-1:0] regs_arb_mapped_s;
  wire [   NUM_SUB-1:0] regs_arb_err_s;
  wire [   NUM_SUB-1:0] regs_arb_irq_next_s;
  wire [   NUM_SUB-1:0] regs_arb_sel;
  reg  [          31:0] regs_arb_rdata;
  wire                  regs_arb_mapped;
  wire                  regs_arb_err;
  wire                  regs_arb_irq_next;

  // IRQ_STATUS (W1C, a set in the same cycle wins), IRQ_ENABLE (RW) and the interrupt.
  reg  [     IRQ_W-1:0] regs_irq_status_d;
  reg  [     IRQ_W-1:0] regs_irq_status_q;
  reg  [     IRQ_W-1:0] regs_irq_enable_d;
  reg  [     IRQ_W-1:0] regs_irq_enable_q;
  reg  [     IRQ_W-1:0] regs_irq_set;
  reg  [     IRQ_W-1:0] regs_irq_clear;
  reg                   regs_irq_d;
  reg                   regs_irq_q;

  // IRQ_STATUS and IRQ_ENABLE follow the firewall's secure-configuration rule, so that a
  // non-secure agent can neither acknowledge nor mask the fault and firewall interrupts.
  localparam [1:0] PPROT_SECURE_PRIV = 2'b01;  // PPROT[1] = 0 secure, PPROT[0] = 1 privileged
  wire regs_irq_word = (regs_word == OFS_IRQ_STATUS) || (regs_word == OFS_IRQ_ENABLE);
  wire regs_irq_refused = regs_wr && regs_irq_word && secure_cfg_i &&
      (pprot_i[1:0] != PPROT_SECURE_PRIV);
  wire regs_irq_lane0 = regs_wr_lane0 && !regs_irq_refused;
  wire regs_irq_lane1 = regs_wr_lane1 && !regs_irq_refused;

  always @(*) begin
    regs_irq_set   = irq_evt_i & IRQ_IMPL_MASK;
    regs_irq_clear = {IRQ_W{1'b0}};
    if (regs_irq_lane0 && (regs_word == OFS_IRQ_STATUS)) begin
      regs_irq_clear[7:0] = pwdata_i[7:0];
    end
    if (regs_irq_lane1 && (regs_word == OFS_IRQ_STATUS)) begin
      regs_irq_clear[15:8] = pwdata_i[15:8];
    end
    regs_irq_status_d = (regs_irq_status_q & ~regs_irq_clear) | regs_irq_set;
  end

  always @(*) begin
    regs_irq_enable_d = regs_irq_enable_q;
    if (regs_irq_lane0 && (regs_word == OFS_IRQ_ENABLE)) begin
      regs_irq_enable_d[7:0] = pwdata_i[7:0] & IRQ_IMPL_MASK[7:0];
    end
    if (regs_irq_lane1 && (regs_word == OFS_IRQ_ENABLE)) begin
      regs_irq_enable_d[15:8] = pwdata_i[15:8] & IRQ_IMPL_MASK[15:8];
    end
  end

  always @(*) begin
    // The arbiter blocks' interrupts (each block's ARB_STATUS & ARB_IRQ_EN) join directly.
    regs_irq_d = (|(regs_irq_status_d & regs_irq_enable_d)) || regs_arb_irq_next;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_irq_status_q <= {IRQ_W{1'b0}};
      regs_irq_enable_q <= {IRQ_W{1'b0}};
      regs_irq_q        <= 1'b0;
    end else begin
      regs_irq_status_q <= regs_irq_status_d;
      regs_irq_enable_q <= regs_irq_enable_d;
      regs_irq_q        <= regs_irq_d;
    end
  end

  // Arbiter blocks, one per subordinate: each decodes its own offsets and returns 0 unless
  // selected, so their read data and flags combine by OR.
  genvar s;
  generate
    for (s = 0; s < NUM_SUB; s = s + 1) begin : g_arb
      assign regs_arb_sel[s] = regs_access && (regs_word[9:8] == ARB_REGION) &&
          (regs_word[7:5] == s[2:0]);

      hk_regs_arb #(
          .NUM_MGR  (NUM_FMGR),
          .ARB_SLOTS(ARB_SLOTS),
          .ARB_CFG_W(ARB_CFG_W)
      ) u_arb (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .sel_i     (regs_arb_sel[s]),
          .write_i   (pwrite_i),
          .word_i    (regs_word[4:0]),
          .wdata_i   (pwdata_i),
          .strb_i    (pstrb_i),
          .rdata_o   (regs_arb_rdata_s[s*32+:32]),
          .mapped_o  (regs_arb_mapped_s[s]),
          .err_o     (regs_arb_err_s[s]),
          .cfg_o     (arb_cfg_o[s*ARB_CFG_W+:ARB_CFG_W]),
          .swap_req_o(arb_swap_req_o[2*s+:2]),
          .swap_ack_i(arb_swap_ack_i[2*s+:2]),
          .irq_next_o(regs_arb_irq_next_s[s])
      );
    end
  endgenerate

  always @(*) begin : p_arb_rdata
    integer k;
    regs_arb_rdata = 32'd0;
    for (k = 0; k < NUM_SUB; k = k + 1) begin
      regs_arb_rdata = regs_arb_rdata | regs_arb_rdata_s[k*32+:32];
    end
  end

  assign regs_arb_mapped   = |(regs_arb_mapped_s & regs_arb_sel);
  assign regs_arb_err      = |regs_arb_err_s;
  assign regs_arb_irq_next = |regs_arb_irq_next_s;

  // Read multiplexer and the map decode.
  always @(*) begin
    regs_rdata  = 32'd0;
    regs_mapped = 1'b1;
    case (regs_word)
      OFS_ID: regs_rdata = ID_VALUE;
      OFS_VERSION: regs_rdata = {VERSION_MAJOR, VERSION_MINOR, VERSION_PATCH};
      OFS_CFG0: regs_rdata = {CFG_DATA_W, CFG_NUM_SUB, CFG_NUM_MGR};
      OFS_CFG1: regs_rdata = {CFG_FID_W, CFG_RID_ENTRIES, CFG_MGR_ID_W, CFG_ADDR_W};
      OFS_CFG2: regs_rdata = {CFG_USER_W, CFG_W_ORDER_DEPTH, CFG_MAX_OUT_WR, CFG_MAX_OUT_RD};
      OFS_CFG3: regs_rdata = {16'd0, CFG_DBG_IDX, CFG_NUM_FMGR};
      OFS_IRQ_STATUS: regs_rdata = {{(32 - IRQ_W) {1'b0}}, regs_irq_status_q};
      OFS_IRQ_ENABLE: regs_rdata = {{(32 - IRQ_W) {1'b0}}, regs_irq_enable_q};
      OFS_IRQ_PENDING: regs_rdata = {{(32 - IRQ_W) {1'b0}}, regs_irq_status_q & regs_irq_enable_q};
      default: regs_mapped = 1'b0;
    endcase
  end

  // Own range and unmapped offsets: zero wait states; unit blocks: the done cycle.
  wire regs_other;
  assign regs_other = psel_i && penable_i && !regs_own && !rb_in_block;

  assign pready_o = !(psel_i && penable_i && !regs_own && rb_in_block) || rb_done_q;
  assign prdata_o  = ((regs_access && !pwrite_i) ? regs_rdata : 32'd0) | regs_arb_rdata |
      ((rb_done_q && !rb_write_q) ? rb_rdata_q : 32'd0);
  assign pslverr_o = (regs_access && ((!regs_mapped && !regs_arb_mapped) || regs_arb_err)) ||
      regs_irq_refused || regs_other || (rb_done_q && rb_err_q);
  assign irq_o = regs_irq_q;

endmodule

`default_nettype wire
