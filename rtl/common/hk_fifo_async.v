// hk_fifo_async: asynchronous first-word-fall-through FIFO with gray-coded pointers.
// Function: DEPTH entries of W bits in flops of the write clock. Each side holds its pointer as
// one gray-coded register (log2(DEPTH)+1 bits) that crosses to the other side through hk_sync
// (STAGES flops); full and empty are registers computed from the next own pointer and the
// synchronized other one. rd_data_o is the entry at the read pointer (AND-OR multiplexer).
// WR_COMMIT = 1: the entry is written at the push edge and the write pointer advances one write
// edge later; wr_commit_rst_ni clears that pending commit, so a write side that is reset alone
// in the middle of a push never publishes an entry that may have captured a changing input.
// Latency: WR_COMMIT write cycles, then rd_valid_o rises at the (STAGES+1)-th read edge after
// the published pointer is stable (3 to 4 read cycles with STAGES = 2), with WR_COMMIT = 1 at
// the STAGES-th (2 to 3): there rd_valid_o is the pointer comparison, which takes back the
// commit cycle, so the slot round trip is the same in both modes.
// Handshakes: valid/ready on both sides; wr_ready_o (not full) is a register, rd_valid_o (not
// empty) a register with WR_COMMIT = 0; wr_ready_o is low during wr_rst_ni. One push per write
// cycle and one pop per read cycle. A pop takes effect only while the pointers differ (guard for
// a reader whose control logic was reset asynchronously). Assert wr_rst_ni and rd_rst_ni
// together.
// Parameters: W >= 1, DEPTH a power of two >= 2, STAGES >= 2, WR_COMMIT 0 or 1.
`default_nettype none

module hk_fifo_async #(
    parameter integer W         = 1,
    parameter integer DEPTH     = 8,
    parameter integer STAGES    = 2,
    parameter integer WR_COMMIT = 0
) (
    // Write side
    input  wire         wr_clk_i,          // write clock
    input  wire         wr_rst_ni,         // write pointer reset, active low
    // Unused with WR_COMMIT = 0.
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-port
    input  wire         wr_commit_rst_ni,  // pending-commit reset (WR_COMMIT = 1), active low
    // slang lint_on unused-port
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         wr_valid_i,        // push request
    output wire         wr_ready_o,        // FIFO not full
    input  wire [W-1:0] wr_data_i,         // pushed entry
    // Read side
    input  wire         rd_clk_i,          // read clock
    input  wire         rd_rst_ni,         // read pointer reset, active low
    output wire         rd_valid_o,        // FIFO not empty
    input  wire         rd_ready_i,        // pop request
    output wire [W-1:0] rd_data_o          // head entry
);

  localparam integer AW = (DEPTH > 2) ? $clog2(DEPTH) : 1;  // entry index bits
  localparam integer PW = AW + 1;  // pointer bits (one wrap bit)
  localparam integer DEPTH_C = 1 << AW;
  localparam [PW-1:0] PTR_ZERO = {PW{1'b0}};

  // Parameter checks.
  generate
    if (W < 1) begin : g_err_w
      initial begin
        $display("ERROR: hk_fifo_async: W = %0d must be at least 1", W);
        $finish;
      end
    end
    if ((DEPTH < 2) || (DEPTH != DEPTH_C)) begin : g_err_depth
      initial begin
        $display("ERROR: hk_fifo_async: DEPTH = %0d must be a power of two >= 2", DEPTH);
        $finish;
      end
    end
    if (STAGES < 2) begin : g_err_stages
      initial begin
        $display("ERROR: hk_fifo_async: STAGES = %0d must be at least 2", STAGES);
        $finish;
      end
    end
    if ((WR_COMMIT != 0) && (WR_COMMIT != 1)) begin : g_err_commit
      initial begin
        $display("ERROR: hk_fifo_async: WR_COMMIT = %0d must be 0 or 1", WR_COMMIT);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Read side state (declared first: the write side samples rd_gray_q)
  reg  [       PW-1:0] rd_gray_d;
  reg  [       PW-1:0] rd_gray_q;
  wire                 rd_valid;
  wire                 rd_differ;
  reg  [        W-1:0] rd_head;
  wire [       PW-1:0] rd_wgray;
  wire [       PW-1:0] rd_bin;
  wire [       PW-1:0] rd_bin_next;
  wire                 rd_pop;

  // ---------------------------------------------------------------------------------------
  // Write side
  reg  [       PW-1:0] wr_gray_d;
  reg  [       PW-1:0] wr_gray_q;
  reg                  wr_full_d;
  reg                  wr_full_q;
  wire                 wr_pend;
  wire [       PW-1:0] wr_rgray;
  wire [       PW-1:0] wr_rbin;
  wire [       PW-1:0] wr_bin;
  wire [       PW-1:0] wr_slot;
  wire [       PW-1:0] wr_slot_next;
  wire                 wr_push;
  reg  [DEPTH_C*W-1:0] fifo_mem_q;

  assign wr_push = wr_valid_i && !wr_full_q;

  // The slot to write is the published pointer plus a pending commit.
  assign wr_slot = wr_bin + {{(PW - 1) {1'b0}}, wr_pend};
  assign wr_slot_next = wr_slot + {{(PW - 1) {1'b0}}, wr_push};

  generate
    if (WR_COMMIT == 1) begin : g_commit
      reg wr_pend_q;

      // The pending commit is cleared by the write side's own (port) reset, so a reset that
      // arrives during a push never lets that entry be published.
      always @(posedge wr_clk_i or negedge wr_commit_rst_ni) begin
        if (!wr_commit_rst_ni) begin
          wr_pend_q <= 1'b0;
        end else begin
          wr_pend_q <= wr_push;
        end
      end

      assign wr_pend = wr_pend_q;

      always @(*) begin
        wr_gray_d = wr_slot ^ (wr_slot >> 1);
      end
    end else begin : g_direct
      assign wr_pend = 1'b0;

      always @(*) begin
        wr_gray_d = wr_slot_next ^ (wr_slot_next >> 1);
      end
    end
  endgenerate

  hk_sync #(
      .W     (PW),
      .STAGES(STAGES)
  ) u_rptr_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (wr_rgray)
  );


  // Full: the slots in use (written or pending) reach DEPTH ahead of the synchronized reader.
  always @(*) begin
    wr_full_d = (wr_slot_next[PW-1] != wr_rbin[PW-1]) && (wr_slot_next[AW-1:0] == wr_rbin[AW-1:0]);
  end

  // wr_full_q resets to 1, so wr_ready_o stays low until the first edge after the reset.
  always @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_gray_q <= PTR_ZERO;
      wr_full_q <= 1'b1;
    end else begin
      wr_gray_q <= wr_gray_d;
      wr_full_q <= wr_full_d;
    end
  end

  // Gray to binary: bit i is the XOR of the gray bits i and above (one XOR per bit from the
  // top, PW - 1 levels at most; PW is 4 for DEPTH = 8).
  genvar g;
  generate
    for (g = 0; g < PW; g = g + 1) begin : g_gray2bin
      if (g == PW - 1) begin : g_top
        assign wr_bin[g]  = wr_gray_q[g];
        assign wr_rbin[g] = wr_rgray[g];
        assign rd_bin[g]  = rd_gray_q[g];
      end else begin : g_low
        assign wr_bin[g]  = wr_bin[g+1] ^ wr_gray_q[g];
        assign wr_rbin[g] = wr_rbin[g+1] ^ wr_rgray[g];
        assign rd_bin[g]  = rd_bin[g+1] ^ rd_gray_q[g];
      end
    end
  endgenerate

  // Storage: one enabled register per entry, no reset.
  genvar e;
  generate
    for (e = 0; e < DEPTH_C; e = e + 1) begin : g_entry
      localparam [AW-1:0] ENTRY_IDX = e;
      always @(posedge wr_clk_i) begin
        if (wr_push && (wr_slot[AW-1:0] == ENTRY_IDX)) begin
          fifo_mem_q[e*W+:W] <= wr_data_i;
        end
      end
    end
  endgenerate

  assign wr_ready_o = !wr_full_q;

  // ---------------------------------------------------------------------------------------
  // Read side
  hk_sync #(
      .W     (PW),
      .STAGES(STAGES)
  ) u_wptr_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (rd_wgray)
  );

  // Not empty: the own pointer differs from the synchronized write pointer.
  assign rd_differ = (rd_gray_q != rd_wgray);
  assign rd_pop = rd_valid && rd_ready_i && rd_differ;
  assign rd_bin_next = rd_bin + {{(PW - 1) {1'b0}}, rd_pop};

  always @(*) begin
    rd_gray_d = rd_bin_next ^ (rd_bin_next >> 1);
  end

  always @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_gray_q <= PTR_ZERO;
    end else begin
      rd_gray_q <= rd_gray_d;
    end
  end

  // The slot round trip (push, publish, synchronize, flag, pop, synchronize back, full flag)
  // sets the rate: DEPTH entries per round trip. The delayed commit adds a write cycle to it,
  // so with WR_COMMIT = 1 the read side drops its flag register and rd_valid_o is the
  // comparison of two registers (the own pointer and the last synchronizer stage): the round
  // trip is then 8 cycles with equal clocks and STAGES = 2 in both modes, and DEPTH = 8 carries
  // one entry per cycle. The FIFOs with a commit are those that a port writes, so this valid
  // stays inside the block (the reader is the fabric side).
  generate
    if (WR_COMMIT == 1) begin : g_rd_flag_cmp
      assign rd_valid = rd_differ;
    end else begin : g_rd_flag_reg
      reg rd_valid_d;
      reg rd_valid_q;

      always @(*) begin
        rd_valid_d = (rd_gray_d != rd_wgray);
      end

      always @(posedge rd_clk_i or negedge rd_rst_ni) begin
        if (!rd_rst_ni) begin
          rd_valid_q <= 1'b0;
        end else begin
          rd_valid_q <= rd_valid_d;
        end
      end

      assign rd_valid = rd_valid_q;
    end
  endgenerate

  // Head read: the entry was written at least STAGES read cycles before its pointer arrived
  // (multicycle path, bounded by the set_max_delay of the clock-conversion constraints).
  always @(*) begin : p_head
    integer i;
    rd_head = {W{1'b0}};
    for (i = 0; i < DEPTH_C; i = i + 1) begin
      if (rd_bin[AW-1:0] == i[AW-1:0]) begin
        rd_head = rd_head | fifo_mem_q[i*W+:W];
      end
    end
  end

  assign rd_valid_o = rd_valid;
  assign rd_data_o  = rd_head;

endmodule

`default_nettype wire
