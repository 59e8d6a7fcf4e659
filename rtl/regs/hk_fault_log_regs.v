// hk_fault_log_regs: register-bus block of the fault log and the global firewall words, range
// 0x0C00-0x0FFF (register map, "Fault log and firewall global registers"), around hk_fault_log.
// Function: registers each rb_ request of its range (cycle 1), performs it (cycle 2: the pop,
// the clears and FW_GLOBAL writes take effect at its end; reads are taken from the log's
// registers) and acknowledges from registers (cycle 3). FW_GLOBAL holds the set-only LOCK and
// SECURE_CFG bits that hk_fw_regs obeys; FW_SUMMARY collects the firewalls' status.
// Latency: rb_ack_o two cycles after rb_req_i; the log's own latencies are hk_fault_log's.
// Handshakes: rb_ (one request pulse, one acknowledge pulse; rb_rdata_o and rb_err_o are 0
// outside the acknowledge). irq_fault_o and irq_ovf_o are one-cycle pulses.
// Refusals (rb_err_o, no effect): unmapped offsets; FW_GLOBAL writes once LOCK is set, or once
// SECURE_CFG is set without a secure privileged PPROT; FLOG_POP and FLOG_CLEAR writes once
// SECURE_CFG is set without a secure privileged PPROT. Writes to read-only words are ignored.
// Parameters: as hk_fault_log; FW_REGIONS is reported in FLOG_CFG only.
`default_nettype none

module hk_fault_log_regs #(
    parameter integer NUM_MGR    = 2,
    parameter integer NUM_SUB    = 3,
    parameter integer ADDR_W     = 32,
    parameter integer MGR_ID_W   = 4,
    parameter integer FW_REGIONS = 4,
    parameter integer DEPTH      = 4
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
    // Fault events
    evt_valid_i,
    evt_rec_i,
    time_i,
    // Firewall global bits and status
    lock_o,
    secure_o,
    fw_pending_i,
    fw_overlap_i,
    fw_bad_i,
    // Interrupt events
    irq_fault_o,
    irq_ovf_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fw.vh"

  localparam integer NUM_EVT = 3 * NUM_MGR + 2 * NUM_SUB;
  localparam integer SRC_W = HK_FLT_SRC_W;
  localparam integer ENT_W = HK_FLT_ENTRY_W;
  localparam [5:0] RANGE_HI = 6'b000011;  // rb_addr[15:10] of 0x0C00-0x0FFF
  // Word offsets in the range (byte offset - 0x0C00, / 4).
  localparam [7:0] WORD_STATUS = 8'h00;
  localparam [7:0] WORD_LOST = 8'h01;
  localparam [7:0] WORD_CLEAR = 8'h02;
  localparam [7:0] WORD_POP = 8'h03;
  localparam [7:0] WORD_HEAD = 8'h04;  // five words: INFO, ADDR_LO, ADDR_HI, ATTR, TIME
  localparam [7:0] WORD_FIRST = 8'h0C;  // five words, as the head
  localparam [7:0] WORD_CFG = 8'h11;
  localparam [7:0] WORD_LOST_MAP0 = 8'h12;  // lost-event bitmap, sources 0-31
  localparam [7:0] WORD_LOST_MAP1 = 8'h13;  // sources 32 and up
  localparam [7:0] WORD_FW_GLOBAL = 8'h20;
  localparam [7:0] WORD_FW_SUMMARY = 8'h21;
  localparam [7:0] REC_WORDS = 8'd5;
  // FLOG_STATUS and FLOG_CLEAR bits.
  localparam integer ST_FULL_BIT = 8;
  localparam integer ST_OVF_BIT = 16;
  localparam integer ST_FIRST_BIT = 17;
  localparam integer CLR_LOST_BIT = 0;
  localparam integer CLR_FIRST_BIT = 1;
  localparam [7:0] CFG_DEPTH = DEPTH[7:0];
  localparam [7:0] CFG_REGIONS = FW_REGIONS[7:0];
  localparam [7:0] CFG_NUM_EVT = NUM_EVT[7:0];
  localparam [7:0] CFG_FULL = DEPTH[7:0];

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
  // Every writable bit is in byte lane 0.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [3:0] rb_strb_i;  // byte strobes
  /* verilator lint_on UNUSEDSIGNAL */
  // PPROT[2] (instruction / data) is not part of the rule.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] rb_prot_i;  // PPROT of the access
  /* verilator lint_on UNUSEDSIGNAL */
  output wire rb_ack_o;  // one-cycle acknowledge
  output wire [31:0] rb_rdata_o;  // read data with rb_ack_o, else 0
  output wire rb_err_o;  // PSLVERR with rb_ack_o, else 0
  // Fault events
  input wire [NUM_EVT-1:0] evt_valid_i;  // one-cycle events (hk_fault_log order)
  input wire [NUM_EVT*SRC_W-1:0] evt_rec_i;  // source records
  input wire [HK_FLT_TIME_W-1:0] time_i;  // top_time
  // Firewall global bits and status
  output wire lock_o;  // FW_GLOBAL.LOCK
  output wire secure_o;  // FW_GLOBAL.SECURE_CFG
  input wire [NUM_SUB-1:0] fw_pending_i;  // FW_STATUS.PENDING per subordinate
  input wire [NUM_SUB-1:0] fw_overlap_i;  // FW_STATUS.OVERLAP per subordinate
  input wire [NUM_SUB-1:0] fw_bad_i;  // FW_STATUS.BAD per subordinate
  // Interrupt events
  output wire irq_fault_o;  // one cycle: a record entered the log
  output wire irq_ovf_o;  // one cycle: events were lost

  // Cycle 1: the request of this range.
  reg         flr_acc_q;
  reg         flr_write_q;
  reg  [ 7:0] flr_word_q;
  reg  [31:0] flr_wdata_q;
  reg         flr_lane0_q;
  reg  [ 1:0] flr_prot_q;
  wire        flr_hit = rb_req_i && (rb_addr_i[15:10] == RANGE_HI);

  always @(posedge clk_i) begin
    if (flr_hit) begin
      flr_write_q <= rb_write_i;
      flr_word_q  <= rb_addr_i[9:2];
      flr_wdata_q <= rb_wdata_i;
      flr_lane0_q <= rb_strb_i[0];
      flr_prot_q  <= rb_prot_i[1:0];
    end
  end

  // Cycle 2: actions.
  reg flr_lock_q;
  reg flr_secure_q;
  wire flr_wr = flr_acc_q && flr_write_q;
  wire flr_wr0 = flr_wr && flr_lane0_q;
  wire flr_glb = (flr_word_q == WORD_FW_GLOBAL);
  wire       flr_glb_refused = flr_wr && flr_glb &&
      (flr_lock_q || (flr_secure_q && (flr_prot_q != HK_FW_PPROT_SECURE_PRIV)));
  wire flr_glb_wr = flr_wr0 && flr_glb && !flr_glb_refused;
  // Pop and clear follow the secure-configuration rule (not LOCK): once SECURE_CFG is set only
  // a secure privileged access may discard or clear the records.
  wire flr_log_ctl = (flr_word_q == WORD_POP) || (flr_word_q == WORD_CLEAR);
  wire flr_log_refused = flr_wr && flr_log_ctl && flr_secure_q &&
      (flr_prot_q != HK_FW_PPROT_SECURE_PRIV);
  wire flr_log_wr0 = flr_wr0 && !flr_log_refused;
  wire flr_pop = flr_log_wr0 && (flr_word_q == WORD_POP);
  wire flr_clr_lost = flr_log_wr0 && (flr_word_q == WORD_CLEAR) && flr_wdata_q[CLR_LOST_BIT];
  wire flr_clr_first = flr_log_wr0 && (flr_word_q == WORD_CLEAR) && flr_wdata_q[CLR_FIRST_BIT];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flr_lock_q   <= 1'b0;
      flr_secure_q <= 1'b0;
    end else if (flr_glb_wr) begin
      flr_lock_q   <= flr_lock_q || flr_wdata_q[HK_FW_GLB_LOCK_BIT];
      flr_secure_q <= flr_secure_q || flr_wdata_q[HK_FW_GLB_SECURE_BIT];
    end
  end

  assign lock_o   = flr_lock_q;
  assign secure_o = flr_secure_q;

  wire               flr_head_valid;
  wire [  ENT_W-1:0] flr_head;
  wire               flr_first_valid;
  wire [  ENT_W-1:0] flr_first;
  wire [        7:0] flr_count;
  wire [       31:0] flr_lost;
  wire [NUM_EVT-1:0] flr_lost_map;
  wire               flr_ovf;

  hk_fault_log #(
      .NUM_MGR   (NUM_MGR),
      .NUM_SUB   (NUM_SUB),
      .ADDR_W    (ADDR_W),
      .MGR_ID_W  (MGR_ID_W),
      .FW_REGIONS(FW_REGIONS),
      .DEPTH     (DEPTH)
  ) u_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .evt_valid_i  (evt_valid_i),
      .evt_rec_i    (evt_rec_i),
      .time_i       (time_i),
      .head_valid_o (flr_head_valid),
      .head_o       (flr_head),
      .pop_i        (flr_pop),
      .first_valid_o(flr_first_valid),
      .first_o      (flr_first),
      .clr_first_i  (flr_clr_first),
      .count_o      (flr_count),
      .lost_o       (flr_lost),
      .lost_map_o   (flr_lost_map),
      .ovf_o        (flr_ovf),
      .clr_lost_i   (flr_clr_lost),
      .logged_o     (irq_fault_o),
      .lost_evt_o   (irq_ovf_o)
  );

  // A record as software sees it: word k of INFO, ADDR_LO, ADDR_HI, ATTR, TIME; 0 if absent.
  function [31:0] flr_rec_word;
    input valid;
    input [ENT_W-1:0] ent;
    input [2:0] k;
    reg [63:0] addr;
    begin
      addr = 64'd0;
      addr[ADDR_W-1:0] = ent[HK_FLT_ADDR_LSB+:ADDR_W];
      flr_rec_word = 32'd0;
      case (k)
        3'd0: begin
          flr_rec_word[0] = 1'b1;
          flr_rec_word[1] = ent[HK_FLT_WRITE_BIT];
          flr_rec_word[3:2] = ent[HK_FLT_CAUSE_LSB+:HK_FLT_CAUSE_W];
          flr_rec_word[7:4] = ent[HK_FLT_REGION_LSB+:HK_FLT_IDX_W];
          flr_rec_word[11:8] = ent[HK_FLT_MGR_LSB+:HK_FLT_IDX_W];
          flr_rec_word[15:12] = ent[HK_FLT_SUB_LSB+:HK_FLT_IDX_W];
          flr_rec_word[16+:MGR_ID_W] = ent[HK_FLT_MID_LSB+:MGR_ID_W];
        end
        3'd1: flr_rec_word = addr[31:0];
        3'd2: flr_rec_word = addr[63:32];
        3'd3: begin
          flr_rec_word[7:0]   = ent[HK_FLT_LEN_LSB+:HK_LEN_W];
          flr_rec_word[10:8]  = ent[HK_FLT_SIZE_LSB+:HK_SIZE_W];
          flr_rec_word[11]    = ent[HK_FLT_LOCK_LSB];
          flr_rec_word[14:12] = ent[HK_FLT_PROT_LSB+:HK_PROT_W];
          flr_rec_word[21:16] = ent[HK_FLT_ATOP_LSB+:HK_ATOP_W];
          flr_rec_word[26:24] = ent[HK_FLT_PERM_LSB+:HK_FLT_PERM_W];
          flr_rec_word[30:28] = ent[HK_FLT_PROTO_LSB+:HK_FLT_PROTO_W];
        end
        default: flr_rec_word = ent[HK_FLT_TIME_LSB+:HK_FLT_TIME_W];
      endcase
      if (!valid) begin
        flr_rec_word = 32'd0;
      end
    end
  endfunction

  // Read multiplexer and map decode (cycle 2).
  // Word of a record: the low bits of the offset from its first word (the range is decoded
  // below).
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 7:0] flr_head_k = flr_word_q - WORD_HEAD;
  wire [ 7:0] flr_first_k = flr_word_q - WORD_FIRST;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] flr_head_word = flr_rec_word(flr_head_valid, flr_head, flr_head_k[2:0]);
  wire [31:0] flr_first_word = flr_rec_word(flr_first_valid, flr_first, flr_first_k[2:0]);
  reg  [31:0] flr_rdata;
  reg         flr_mapped;
  wire [63:0] flr_map64 = {{(64 - NUM_EVT) {1'b0}}, flr_lost_map};

  always @(*) begin
    flr_rdata  = 32'd0;
    flr_mapped = 1'b1;
    if ((flr_word_q >= WORD_HEAD) && (flr_word_q < WORD_HEAD + REC_WORDS)) begin
      flr_rdata = flr_head_word;
    end else if ((flr_word_q >= WORD_FIRST) && (flr_word_q < WORD_FIRST + REC_WORDS)) begin
      flr_rdata = flr_first_word;
    end else begin
      case (flr_word_q)
        WORD_STATUS: begin
          flr_rdata[7:0] = flr_count;
          flr_rdata[ST_FULL_BIT] = (flr_count == CFG_FULL);
          flr_rdata[ST_OVF_BIT] = flr_ovf;
          flr_rdata[ST_FIRST_BIT] = flr_first_valid;
        end
        WORD_LOST: flr_rdata = flr_lost;
        WORD_CLEAR: flr_rdata = 32'd0;
        WORD_POP: flr_rdata = 32'd0;
        WORD_CFG: flr_rdata = {8'd0, CFG_NUM_EVT, CFG_REGIONS, CFG_DEPTH};
        WORD_LOST_MAP0: flr_rdata = flr_map64[31:0];
        WORD_LOST_MAP1: flr_rdata = flr_map64[63:32];
        WORD_FW_GLOBAL: begin
          flr_rdata[HK_FW_GLB_LOCK_BIT]   = flr_lock_q;
          flr_rdata[HK_FW_GLB_SECURE_BIT] = flr_secure_q;
        end
        WORD_FW_SUMMARY: begin
          flr_rdata[0+:NUM_SUB]  = fw_pending_i;
          flr_rdata[8+:NUM_SUB]  = fw_overlap_i;
          flr_rdata[16+:NUM_SUB] = fw_bad_i;
        end
        default: flr_mapped = 1'b0;
      endcase
    end
  end

  // Cycle 3: the acknowledge, from registers.
  reg        flr_ack_q;
  reg [31:0] flr_rdata_q;
  reg        flr_err_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flr_acc_q   <= 1'b0;
      flr_ack_q   <= 1'b0;
      flr_rdata_q <= 32'd0;
      flr_err_q   <= 1'b0;
    end else begin
      flr_acc_q   <= flr_hit;
      flr_ack_q   <= flr_acc_q;
      flr_rdata_q <= (flr_acc_q && !flr_write_q) ? flr_rdata : 32'd0;
      flr_err_q   <= flr_acc_q && (!flr_mapped || flr_glb_refused || flr_log_refused);
    end
  end

  assign rb_ack_o   = flr_ack_q;
  assign rb_rdata_o = flr_rdata_q;
  assign rb_err_o   = flr_err_q;

endmodule

`default_nettype wire
