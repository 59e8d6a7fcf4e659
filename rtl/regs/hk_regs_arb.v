// hk_regs_arb: arbiter register block of one subordinate port (register map, "Arbiter
// registers"): ARB_CTRL, the shadow ARB_FRAME_LEN, ARB_SLOT_LEN and ARB_SLOT_k, ARB_COMMIT,
// ARB_STATUS, ARB_IRQ_EN and ARB_SEND_LIMIT_k, and the swap handshake with the AW and AR
// arbiters of the subordinate.
// Function: a write to ARB_COMMIT with bit 0 set marks the swap pending and raises swap_req_o
// of both channels; each channel's request stays high until its swap_ack_i. When both have
// acknowledged, PENDING clears and SWAP_DONE is set. While pending, writes to the shadow
// registers and to ARB_COMMIT are ignored and answered with err_o (PSLVERR). BAD_FRAME and
// BAD_SLOT are evaluated on the shadow values at the commit.
// Latency: a register write takes effect at the end of its access cycle; cfg_o is a register
// output. A swap acknowledge updates ARB_STATUS at the end of its cycle.
// Handshakes: the access inputs are the APB4 access phase decoded by hk_regs (zero wait
// states); swap_req_o/swap_ack_i per channel: request level until the acknowledge pulse.
// Ordering: a status bit that is set and written 1 in the same cycle stays set.
// Parameters: NUM_MGR 1..9 fabric managers, ARB_SLOTS 8..64 (multiple of 8).
`default_nettype none

module hk_regs_arb #(
    parameter integer NUM_MGR   = 2,
    parameter integer ARB_SLOTS = 16,
    // Configuration bus width: HK_ARB_CFG_W of hk_arb.vh (checked)
    parameter integer ARB_CFG_W = 1 + 7 + 8 + NUM_MGR * 12 + ARB_SLOTS * 4
) (
    // Clock and reset
    input  wire                 clk_i,       // fabric clock (the register block's clock)
    input  wire                 rst_ni,      // asynchronous reset, active low
    // Register access, decoded by hk_regs
    input  wire                 sel_i,       // access phase to this block
    input  wire                 write_i,     // 1 = write
    input  wire [          4:0] word_i,      // word offset within the block
    input  wire [         31:0] wdata_i,     // write data
    input  wire [          3:0] strb_i,      // write byte strobes
    output wire [         31:0] rdata_o,     // read data (0 unless a mapped read)
    output wire                 mapped_o,    // the offset is a register of this block
    output wire                 err_o,       // locked write: answered with PSLVERR
    // Arbiter programming and swap handshake
    output wire [ARB_CFG_W-1:0] cfg_o,       // configuration bus of the subordinate
    output wire [          1:0] swap_req_o,  // [0] AW channel, [1] AR channel
    input  wire [          1:0] swap_ack_i,  // the channel has swapped
    // Interrupt
    output wire                 irq_next_o   // next ARB_STATUS & ARB_IRQ_EN is not zero
);

  `include "hk_arb.vh"

  // Word offsets within the block.
  localparam [4:0] OFS_CTRL = 5'h00;
  localparam [4:0] OFS_FRAME_LEN = 5'h01;
  localparam [4:0] OFS_SLOT_LEN = 5'h02;
  localparam [4:0] OFS_COMMIT = 5'h03;
  localparam [4:0] OFS_STATUS = 5'h04;
  localparam [4:0] OFS_IRQ_EN = 5'h05;
  localparam [1:0] OFS_LIMIT_HI = 2'b01;  // ARB_SEND_LIMIT_k at 0x08 + k: word_i[4:3]
  localparam [1:0] OFS_SLOT_HI = 2'b10;  // ARB_SLOT_k at 0x10 + k: word_i[4:3]
  localparam integer LIMIT_WORDS = (NUM_MGR + 1) / 2;
  // Send-limit fields: two per word. With NUM_MGR odd the last word's upper field names no
  // manager; it is stored and read back as the register map describes it, and not used.
  localparam integer LIMIT_N = 2 * LIMIT_WORDS;
  localparam integer SLOT_WORDS = ARB_SLOTS / 8;
  localparam [3:0] LIMIT_WORDS_W = LIMIT_WORDS[3:0];
  localparam [3:0] SLOT_WORDS_W = SLOT_WORDS[3:0];
  // ARB_STATUS bits (the interrupt-capable ones are also the ARB_IRQ_EN bits).
  localparam integer ST_SWAP_DONE = 0;
  localparam integer ST_PENDING = 1;
  localparam integer ST_BAD_FRAME = 2;
  localparam integer ST_BAD_SLOT = 3;
  localparam [3:0] ST_IRQ_MASK = 4'b1101;
  localparam [HK_ARB_FRAME_W-1:0] FRAME_MAX = ARB_SLOTS[HK_ARB_FRAME_W-1:0];
  localparam [HK_ARB_ENTRY_W-1:0] ENTRY_MAX = NUM_MGR[HK_ARB_ENTRY_W-1:0];  // last valid value

  // Parameter checks.
  generate
    if ((NUM_MGR < 1) || (NUM_MGR > 9)) begin : g_err_num_mgr
      initial begin
        $display("ERROR: hk_regs_arb: NUM_MGR = %0d must be 1..9", NUM_MGR);
        $finish;
      end
    end
    if ((ARB_SLOTS < 8) || (ARB_SLOTS > 64) || ((ARB_SLOTS % 8) != 0)) begin : g_err_slots
      initial begin
        $display("ERROR: hk_regs_arb: ARB_SLOTS = %0d must be 8..64, a multiple of 8", ARB_SLOTS);
        $finish;
      end
    end
    if (ARB_CFG_W != HK_ARB_CFG_W) begin : g_err_cfg_w
      initial begin
        $display("ERROR: hk_regs_arb: ARB_CFG_W = %0d must be %0d", ARB_CFG_W, HK_ARB_CFG_W);
        $finish;
      end
    end
  endgenerate

  // Registers.
  reg                                 rarb_qos_en_d;
  reg                                 rarb_qos_en_q;
  reg  [          HK_ARB_FRAME_W-1:0] rarb_frame_d;
  reg  [          HK_ARB_FRAME_W-1:0] rarb_frame_q;
  reg  [       HK_ARB_SLOT_LEN_W-1:0] rarb_slot_len_d;
  reg  [       HK_ARB_SLOT_LEN_W-1:0] rarb_slot_len_q;
  reg  [ARB_SLOTS*HK_ARB_ENTRY_W-1:0] rarb_table_d;
  reg  [ARB_SLOTS*HK_ARB_ENTRY_W-1:0] rarb_table_q;
  reg  [  LIMIT_N*HK_ARB_LIMIT_W-1:0] rarb_limit_d;
  reg  [  LIMIT_N*HK_ARB_LIMIT_W-1:0] rarb_limit_q;
  reg                                 rarb_pending_d;
  reg                                 rarb_pending_q;
  reg  [                         1:0] rarb_done_d;  // channel has swapped
  reg  [                         1:0] rarb_done_q;
  reg  [                         3:0] rarb_status_d;  // ST_* bits; PENDING reads the flag
  reg  [                         3:0] rarb_status_q;
  reg  [                         3:0] rarb_irq_en_d;
  reg  [                         3:0] rarb_irq_en_q;

  // Access decode.
  wire                                rarb_wr;
  wire                                rarb_slot_word;  // ARB_SLOT_k of the configuration
  wire                                rarb_limit_word;  // ARB_SEND_LIMIT_k of it
  wire                                rarb_shadow_word;  // a shadow register or ARB_COMMIT
  wire                                rarb_locked;  // write refused while pending
  wire                                rarb_wr_ok;
  wire [                        31:0] rarb_mask;  // byte-lane mask of the write
  reg                                 rarb_mapped;
  reg  [                        31:0] rarb_rdata;

  assign rarb_wr = sel_i && write_i;
  assign rarb_slot_word = (word_i[4:3] == OFS_SLOT_HI) && ({1'b0, word_i[2:0]} < SLOT_WORDS_W);
  assign rarb_limit_word = (word_i[4:3] == OFS_LIMIT_HI) && ({1'b0, word_i[2:0]} < LIMIT_WORDS_W);
  assign rarb_shadow_word = (word_i == OFS_FRAME_LEN) || (word_i == OFS_SLOT_LEN) ||
      (word_i == OFS_COMMIT) || rarb_slot_word;
  assign rarb_locked = rarb_wr && rarb_pending_q && rarb_shadow_word;
  assign rarb_wr_ok = rarb_wr && !rarb_locked;
  assign rarb_mask = {{8{strb_i[3]}}, {8{strb_i[2]}}, {8{strb_i[1]}}, {8{strb_i[0]}}};

  // Shadow checks at the commit: frame length above the table, or a slot within the frame whose
  // value is above NUM_MGR (it names no fabric manager).
  reg        rarb_bad_frame;
  reg        rarb_bad_slot;
  wire       rarb_commit;
  wire [1:0] rarb_done_next;
  wire       rarb_complete;

  always @(*) begin : p_check
    integer                      k;
    reg     [HK_ARB_ENTRY_W-1:0] ent;
    rarb_bad_frame = (rarb_frame_q > FRAME_MAX);
    rarb_bad_slot  = 1'b0;
    for (k = 0; k < ARB_SLOTS; k = k + 1) begin
      ent = rarb_table_q[k*HK_ARB_ENTRY_W+:HK_ARB_ENTRY_W];
      if ((k[HK_ARB_FRAME_W-1:0] < rarb_frame_q) && (ent > ENTRY_MAX)) begin
        rarb_bad_slot = !rarb_bad_frame;
      end
    end
  end

  assign rarb_commit = rarb_wr_ok && (word_i == OFS_COMMIT) && strb_i[0] && wdata_i[0];
  assign rarb_done_next = rarb_done_q | swap_ack_i;
  assign rarb_complete = rarb_pending_q && (&rarb_done_next);

  // Swap handshake: pending from the commit until both channels have acknowledged.
  always @(*) begin : p_swap_next
    rarb_pending_d = rarb_pending_q;
    rarb_done_d    = rarb_done_q;
    if (rarb_commit) begin
      rarb_pending_d = 1'b1;
      rarb_done_d    = 2'b00;
    end else if (rarb_complete) begin
      rarb_pending_d = 1'b0;
      rarb_done_d    = 2'b00;
    end else if (rarb_pending_q) begin
      rarb_done_d = rarb_done_next;
    end
  end

  // ARB_STATUS: W1C bits, a set in the same cycle wins.
  always @(*) begin : p_status_next
    reg [3:0] set;
    reg [3:0] clear;
    set = 4'd0;
    clear = 4'd0;
    set[ST_SWAP_DONE] = rarb_complete;
    set[ST_BAD_FRAME] = rarb_commit && rarb_bad_frame;
    set[ST_BAD_SLOT] = rarb_commit && rarb_bad_slot;
    if (rarb_wr_ok && (word_i == OFS_STATUS) && strb_i[0]) begin
      clear = wdata_i[3:0] & ST_IRQ_MASK;
    end
    rarb_status_d = ((rarb_status_q & ~clear) | set) & ST_IRQ_MASK;
  end

  // Read-write registers, byte lanes by strobe.
  always @(*) begin : p_ctrl_next
    rarb_qos_en_d   = rarb_qos_en_q;
    rarb_frame_d    = rarb_frame_q;
    rarb_slot_len_d = rarb_slot_len_q;
    rarb_irq_en_d   = rarb_irq_en_q;
    if (rarb_wr_ok && strb_i[0]) begin
      case (word_i)
        OFS_CTRL:      rarb_qos_en_d = wdata_i[0];
        OFS_FRAME_LEN: rarb_frame_d = wdata_i[HK_ARB_FRAME_W-1:0];
        OFS_SLOT_LEN:  rarb_slot_len_d = wdata_i[HK_ARB_SLOT_LEN_W-1:0];
        OFS_IRQ_EN:    rarb_irq_en_d = wdata_i[3:0] & ST_IRQ_MASK;
        default:       ;
      endcase
    end
  end

  always @(*) begin : p_table_next
    integer k;
    rarb_table_d = rarb_table_q;
    for (k = 0; k < SLOT_WORDS; k = k + 1) begin
      if (rarb_wr_ok && rarb_slot_word && (word_i[2:0] == k[2:0])) begin
        rarb_table_d[k*32+:32] = (rarb_table_q[k*32+:32] & ~rarb_mask) | (wdata_i & rarb_mask);
      end
    end
  end

  // Send limits: fabric manager 2k in bits [11:0], 2k+1 in bits [27:16] of word k; bytes by
  // strobe.
  always @(*) begin : p_limit_next
    integer m;
    reg [HK_ARB_LIMIT_W-1:0] old;
    rarb_limit_d = rarb_limit_q;
    for (m = 0; m < LIMIT_N; m = m + 1) begin
      old = rarb_limit_q[m*HK_ARB_LIMIT_W+:HK_ARB_LIMIT_W];
      if (rarb_wr_ok && rarb_limit_word && (word_i[2:0] == m[3:1])) begin
        if (m[0] == 1'b0) begin
          rarb_limit_d[m*HK_ARB_LIMIT_W+:HK_ARB_LIMIT_W] = {
            strb_i[1] ? wdata_i[11:8] : old[11:8], strb_i[0] ? wdata_i[7:0] : old[7:0]
          };
        end else begin
          rarb_limit_d[m*HK_ARB_LIMIT_W+:HK_ARB_LIMIT_W] = {
            strb_i[3] ? wdata_i[27:24] : old[11:8], strb_i[2] ? wdata_i[23:16] : old[7:0]
          };
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rarb_qos_en_q   <= 1'b0;
      rarb_frame_q    <= HK_ARB_FRAME_RESET;
      rarb_slot_len_q <= HK_ARB_SLOT_LEN_RESET;
      rarb_table_q    <= {(ARB_SLOTS * HK_ARB_ENTRY_W) {1'b0}};
      rarb_limit_q    <= {(LIMIT_N * HK_ARB_LIMIT_W) {1'b0}};
      rarb_pending_q  <= 1'b0;
      rarb_done_q     <= 2'b00;
      rarb_status_q   <= 4'd0;
      rarb_irq_en_q   <= 4'd0;
    end else begin
      rarb_qos_en_q   <= rarb_qos_en_d;
      rarb_frame_q    <= rarb_frame_d;
      rarb_slot_len_q <= rarb_slot_len_d;
      rarb_table_q    <= rarb_table_d;
      rarb_limit_q    <= rarb_limit_d;
      rarb_pending_q  <= rarb_pending_d;
      rarb_done_q     <= rarb_done_d;
      rarb_status_q   <= rarb_status_d;
      rarb_irq_en_q   <= rarb_irq_en_d;
    end
  end

  // Read multiplexer and the block's map: slot and send-limit words, then the others.
  reg [31:0] rarb_rdata_tbl;

  always @(*) begin : p_read_tables
    integer k;
    integer m;
    reg [31:0] slot_word;
    reg [31:0] limit_word;
    slot_word  = 32'd0;
    limit_word = 32'd0;
    for (k = 0; k < SLOT_WORDS; k = k + 1) begin
      if (word_i[2:0] == k[2:0]) begin
        slot_word = slot_word | rarb_table_q[k*32+:32];
      end
    end
    for (m = 0; m < LIMIT_N; m = m + 1) begin
      if ((word_i[2:0] == m[3:1]) && (m[0] == 1'b0)) begin
        limit_word[11:0] = rarb_limit_q[m*HK_ARB_LIMIT_W+:HK_ARB_LIMIT_W];
      end
      if ((word_i[2:0] == m[3:1]) && (m[0] == 1'b1)) begin
        limit_word[27:16] = rarb_limit_q[m*HK_ARB_LIMIT_W+:HK_ARB_LIMIT_W];
      end
    end
    rarb_rdata_tbl = rarb_limit_word ? limit_word : slot_word;
  end

  always @(*) begin : p_read
    rarb_rdata  = 32'd0;
    rarb_mapped = 1'b1;
    case (word_i)
      OFS_CTRL:      rarb_rdata[0] = rarb_qos_en_q;
      OFS_FRAME_LEN: rarb_rdata[HK_ARB_FRAME_W-1:0] = rarb_frame_q;
      OFS_SLOT_LEN:  rarb_rdata[HK_ARB_SLOT_LEN_W-1:0] = rarb_slot_len_q;
      OFS_COMMIT:    rarb_rdata = 32'd0;
      OFS_STATUS: begin
        rarb_rdata[3:0]        = rarb_status_q;
        rarb_rdata[ST_PENDING] = rarb_pending_q;
      end
      OFS_IRQ_EN:    rarb_rdata[3:0] = rarb_irq_en_q;
      default: begin
        rarb_mapped = rarb_slot_word || rarb_limit_word;
        rarb_rdata  = rarb_mapped ? rarb_rdata_tbl : 32'd0;
      end
    endcase
  end

  assign rdata_o = (sel_i && !write_i && rarb_mapped) ? rarb_rdata : 32'd0;
  assign mapped_o = rarb_mapped;
  assign err_o = rarb_locked;
  assign cfg_o = {
    rarb_table_q,
    rarb_limit_q[NUM_MGR*HK_ARB_LIMIT_W-1:0],
    rarb_slot_len_q,
    rarb_frame_q,
    rarb_qos_en_q
  };
  assign swap_req_o = {2{rarb_pending_q}} & ~rarb_done_q;
  assign irq_next_o = |(rarb_status_d & rarb_irq_en_d);

endmodule

`default_nettype wire
