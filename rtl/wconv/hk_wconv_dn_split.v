// hk_wconv_dn_split: request decode and burst splitter of the downsizer (one AW or AR path).
// Function: a request whose AxSIZE fits the narrow bus passes as one piece. A wider INCR is
// issued as INCR pieces of size log2(NB), split at 256 * NB byte boundaries; a wider WRAP of
// 2..16 narrow beats as one WRAP piece, else as INCR pieces from the start to the container's
// end and from the container's base to the start; a wider FIXED as AxLEN + 1 INCR pieces over
// the bytes of one beat. AxLOCK is kept only on a transaction of one piece of at most 16
// beats; txn_xlost_o marks an exclusive that loses it.
// Stages: decode register (end offset, mode), then the piece generator register, which
// presents one piece per cycle on out_*. txn_fire_o marks the cycle a transaction moves from
// decode to the generator: the caller allocates its response slot and W command then, from
// the txn_* outputs, and must hold txn_ready_i low while it has no room.
// Latency: two cycles from the in_* handshake to out_valid_o; one piece per cycle, and the
// first piece of the next transaction follows the last one without an idle cycle.
// Handshakes: valid/ready on in_* and out_*; out_* is held until taken. in_ready_o is low
// during reset and in the first cycle after its release (it may be a port's ARREADY when the
// caller bypasses its input slice).
// Parameters: ADDR_W 12..64, NB_LOG / WB_LOG log2 of the narrow / wide bus bytes, NA_W walker
// address bits, PASS_W >= 1 bits passed unchanged with every piece (checked by the caller).
`default_nettype none

module hk_wconv_dn_split #(
    parameter integer ADDR_W = 32,
    parameter integer NB_LOG = 2,
    parameter integer WB_LOG = 3,
    parameter integer NA_W   = 7,
    parameter integer PASS_W = 1
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Upstream request
    in_valid_i,
    in_ready_o,
    in_addr_i,
    in_len_i,
    in_size_i,
    in_burst_i,
    in_lock_i,
    in_pass_i,
    // Transaction hand-over to the generator (allocation)
    txn_ready_i,
    txn_valid_o,
    txn_fire_o,
    txn_pieces_m1_o,
    txn_addr_o,
    txn_mask_o,
    txn_size_o,
    txn_burst_o,
    txn_pass_o,
    txn_xlost_o,
    // Downstream pieces
    out_valid_o,
    out_ready_i,
    out_addr_o,
    out_len_o,
    out_size_o,
    out_burst_o,
    out_lock_o,
    out_pass_o,
    out_last_o
);

  `include "hk_axi_defs.vh"

  // Offsets inside the 4 KB page: no burst and no piece crosses a 4 KB boundary.
  localparam integer PG_W = 12;
  localparam integer BC_W = 16;
  localparam [BC_W-1:0] BC_ONES = {BC_W{1'b1}};
  localparam [PG_W-1:0] PG_ONE = {{(PG_W - 1) {1'b0}}, 1'b1};
  // Split window: 256 narrow beats; at 4 KB or more no split is needed.
  localparam integer WIN_LOG = NB_LOG + 8;
  localparam [PG_W-1:0] WIN_MASK = (WIN_LOG >= PG_W) ? {PG_W{1'b1}} : ~({PG_W{1'b1}} << WIN_LOG);
  // Shift of the window count; with a 4 KB window (or more) the count is zero for any shift.
  localparam integer WIN_SH = (WIN_LOG >= PG_W) ? (PG_W - 1) : WIN_LOG;
  localparam [HK_SIZE_W-1:0] NB_SIZE = NB_LOG[HK_SIZE_W-1:0];
  // Decode modes.
  localparam [2:0] MODE_PASS = 3'd0;  // fits the narrow bus: unchanged
  localparam [2:0] MODE_INCR = 3'd1;  // INCR pieces over [start, end]
  localparam [2:0] MODE_WRAP = 3'd2;  // one WRAP piece of a legal narrow length
  localparam [2:0] MODE_WSPLIT = 3'd3;  // WRAP as INCR pieces (start..end, base..start-1)
  localparam [2:0] MODE_FIXED = 3'd4;  // AxLEN + 1 INCR pieces over one beat's bytes

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Upstream request
  input wire in_valid_i;  // request valid
  output wire in_ready_o;  // request taken
  input wire [ADDR_W-1:0] in_addr_i;  // AxADDR
  input wire [HK_LEN_W-1:0] in_len_i;  // AxLEN
  input wire [HK_SIZE_W-1:0] in_size_i;  // AxSIZE
  input wire [HK_BURST_W-1:0] in_burst_i;  // AxBURST
  input wire [HK_LOCK_W-1:0] in_lock_i;  // AxLOCK
  input wire [PASS_W-1:0] in_pass_i;  // fields passed unchanged
  // Transaction hand-over to the generator (allocation)
  input wire txn_ready_i;  // the caller has room for the transaction
  output wire txn_valid_o;  // a transaction waits in the decode register (txn_* valid)
  output wire txn_fire_o;  // transaction enters the generator: allocate
  output reg [HK_LEN_W-1:0] txn_pieces_m1_o;  // pieces minus one
  output wire [NA_W-1:0] txn_addr_o;  // low start address bits (walkers)
  output wire [NA_W-1:0] txn_mask_o;  // burst bytes minus one (WRAP container mask)
  output wire [HK_SIZE_W-1:0] txn_size_o;  // upstream AxSIZE
  output wire [HK_BURST_W-1:0] txn_burst_o;  // upstream AxBURST
  output wire [PASS_W-1:0] txn_pass_o;  // fields passed unchanged
  output wire txn_xlost_o;  // an exclusive issued without AxLOCK (several or long pieces)
  // Downstream pieces
  output wire out_valid_o;  // piece valid
  input wire out_ready_i;  // piece taken
  output reg [ADDR_W-1:0] out_addr_o;  // AxADDR
  output reg [HK_LEN_W-1:0] out_len_o;  // AxLEN
  output reg [HK_SIZE_W-1:0] out_size_o;  // AxSIZE
  output reg [HK_BURST_W-1:0] out_burst_o;  // AxBURST
  output wire [HK_LOCK_W-1:0] out_lock_o;  // AxLOCK
  output wire [PASS_W-1:0] out_pass_o;  // fields passed unchanged
  output reg out_last_o;  // last piece of the transaction

  // ---------------------------------------------------------------------------------------
  // Decode (into the decode register).
  // ---------------------------------------------------------------------------------------
  wire [      BC_W-1:0] dsp_size_mask;
  wire [      BC_W-1:0] dsp_bytes_m1;
  wire [      PG_W-1:0] dsp_in_off;
  wire [      PG_W-1:0] dsp_in_align;
  wire [      PG_W-1:0] dsp_in_end;
  wire                  dsp_in_big;
  wire                  dsp_in_wrap_ok;
  reg  [           2:0] dsp_in_mode;
  // Only the low bits of the byte count are kept: a burst spans at most 4 KB.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      BC_W-1:0] dsp_len_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                   dsp_run_q;
  reg                   dsp_d_valid_q;
  reg  [    ADDR_W-1:0] dsp_d_addr_q;
  reg  [  HK_LEN_W-1:0] dsp_d_len_q;
  reg  [ HK_SIZE_W-1:0] dsp_d_size_q;
  reg  [HK_BURST_W-1:0] dsp_d_burst_q;
  reg  [ HK_LOCK_W-1:0] dsp_d_lock_q;
  reg  [    PASS_W-1:0] dsp_d_pass_q;
  reg  [           2:0] dsp_d_mode_q;
  reg  [      PG_W-1:0] dsp_d_end_q;
  reg  [      PG_W-1:0] dsp_d_mask_q;
  reg  [      PG_W-1:0] dsp_d_smask_q;
  wire                  dsp_d_ready;
  wire [      PG_W-1:0] dsp_d_off;
  wire [      PG_W-1:0] dsp_d_base;
  wire                  dsp_d_long;
  // Only the bits above a 16-beat length are tested.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      PG_W-1:0] dsp_d_incr_m1;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the low bits of the window count and of the piece length are used (both < 256).
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      PG_W-1:0] dsp_d_win_diff;
  wire [      PG_W-1:0] dsp_g_plen;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dsp_size_mask = ~(BC_ONES << in_size_i);
  assign dsp_len_shift = {{(BC_W - HK_LEN_W) {1'b0}}, in_len_i} << in_size_i;
  assign dsp_bytes_m1 = dsp_len_shift | dsp_size_mask;
  assign dsp_in_off = in_addr_i[PG_W-1:0];
  assign dsp_in_align = dsp_in_off & ~dsp_size_mask[PG_W-1:0];
  assign dsp_in_end = dsp_in_align + dsp_bytes_m1[PG_W-1:0];
  assign dsp_in_big = (in_size_i > NB_SIZE);
  // A WRAP of at most 16 narrow beats: bytes <= 16 * NB.
  assign dsp_in_wrap_ok = ((dsp_bytes_m1 >> (NB_LOG + 4)) == {BC_W{1'b0}});

  always @(*) begin
    if (!dsp_in_big) begin
      dsp_in_mode = MODE_PASS;
    end else if (in_burst_i == HK_BURST_FIXED) begin
      dsp_in_mode = MODE_FIXED;
    end else if (in_burst_i == HK_BURST_WRAP) begin
      dsp_in_mode = dsp_in_wrap_ok ? MODE_WRAP : MODE_WSPLIT;
    end else begin
      dsp_in_mode = MODE_INCR;
    end
  end

  // Out of reset: reset clears the flag and the first clock edge after the release sets it.
  // A sender whose reset is released earlier (a manager's aresetn against the synchronized
  // fabric reset) may present a request at that edge; in_ready_o is low until then, so the
  // request waits instead of being taken by a register still held in reset. The reset net
  // reaches the flag's reset pin only.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dsp_run_q <= 1'b0;
    end else begin
      dsp_run_q <= 1'b1;
    end
  end

  assign in_ready_o = dsp_run_q && (!dsp_d_valid_q || dsp_d_ready);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dsp_d_valid_q <= 1'b0;
    end else if (in_ready_o) begin
      dsp_d_valid_q <= in_valid_i;
    end
  end

  always @(posedge clk_i) begin
    if (in_ready_o && in_valid_i) begin
      dsp_d_addr_q  <= in_addr_i;
      dsp_d_len_q   <= in_len_i;
      dsp_d_size_q  <= in_size_i;
      dsp_d_burst_q <= in_burst_i;
      dsp_d_lock_q  <= in_lock_i;
      dsp_d_pass_q  <= in_pass_i;
      dsp_d_mode_q  <= dsp_in_mode;
      dsp_d_end_q   <= dsp_in_end;
      dsp_d_mask_q  <= dsp_bytes_m1[PG_W-1:0];
      dsp_d_smask_q <= dsp_size_mask[PG_W-1:0];
    end
  end

  assign dsp_d_off = dsp_d_addr_q[PG_W-1:0];
  // Windows touched by an INCR, minus one (at most 3).
  assign dsp_d_win_diff = ((dsp_d_end_q | WIN_MASK) - (dsp_d_off | WIN_MASK)) >> WIN_SH;
  assign dsp_d_base = dsp_d_off & ~dsp_d_mask_q;

  // Pieces of the transaction, minus one.
  always @(*) begin
    case (dsp_d_mode_q)
      MODE_INCR: begin
        txn_pieces_m1_o = dsp_d_win_diff[HK_LEN_W-1:0];
      end
      MODE_WSPLIT: begin
        txn_pieces_m1_o = {{(HK_LEN_W - 1) {1'b0}}, (dsp_d_off != dsp_d_base)};
      end
      MODE_FIXED: begin
        txn_pieces_m1_o = dsp_d_len_q;
      end
      default: begin
        txn_pieces_m1_o = {HK_LEN_W{1'b0}};
      end
    endcase
  end

  assign txn_addr_o = dsp_d_addr_q[NA_W-1:0];
  assign txn_mask_o = dsp_d_mask_q[NA_W-1:0];
  assign txn_size_o = dsp_d_size_q;
  assign txn_burst_o = dsp_d_burst_q;
  assign txn_pass_o = dsp_d_pass_q;
  assign txn_valid_o = dsp_d_valid_q;

  // An exclusive loses AxLOCK when it needs several pieces or one piece of more than 16 narrow
  // beats (the specification's exclusive access restrictions allow at most 16 transfers): an
  // INCR of more than 16 narrow beats, or a WRAP split into INCR pieces.
  assign dsp_d_incr_m1 = (dsp_d_end_q >> NB_LOG) - (dsp_d_off >> NB_LOG);
  assign dsp_d_long = ((dsp_d_mode_q == MODE_INCR) &&
                        (dsp_d_incr_m1[PG_W-1:4] != {(PG_W - 4) {1'b0}})) ||
      (dsp_d_mode_q == MODE_WSPLIT);
  assign txn_xlost_o = dsp_d_lock_q[0] && (dsp_d_mode_q != MODE_PASS) &&
      ((txn_pieces_m1_o != {HK_LEN_W{1'b0}}) || dsp_d_long);

  // ---------------------------------------------------------------------------------------
  // Piece generator.
  // ---------------------------------------------------------------------------------------
  reg                   dsp_g_valid_q;
  reg  [           2:0] dsp_g_mode_q;
  reg  [    ADDR_W-1:0] dsp_g_addr_q;
  reg  [  HK_LEN_W-1:0] dsp_g_len_q;
  reg  [ HK_SIZE_W-1:0] dsp_g_size_q;
  reg  [HK_BURST_W-1:0] dsp_g_burst_q;
  reg                   dsp_g_lock_q;
  reg  [    PASS_W-1:0] dsp_g_pass_q;
  reg  [      PG_W-1:0] dsp_g_cur_d;
  reg  [      PG_W-1:0] dsp_g_cur_q;
  reg  [      PG_W-1:0] dsp_g_rend_d;
  reg  [      PG_W-1:0] dsp_g_rend_q;
  reg  [      PG_W-1:0] dsp_g_base_q;
  reg  [      PG_W-1:0] dsp_g_start_q;
  reg                   dsp_g_second_d;
  reg                   dsp_g_second_q;
  reg  [  HK_LEN_W-1:0] dsp_g_rep_d;
  reg  [  HK_LEN_W-1:0] dsp_g_rep_q;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [      PG_W-1:0] dsp_g_wlen;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  dsp_g_load;
  wire                  dsp_g_fire;
  wire                  dsp_g_cross;
  wire [      PG_W-1:0] dsp_g_pend;
  wire                  dsp_g_split;

  assign dsp_g_split = (dsp_g_mode_q == MODE_INCR) || (dsp_g_mode_q == MODE_WSPLIT) ||
      (dsp_g_mode_q == MODE_FIXED);
  // The current region continues past the end of the current window.
  assign dsp_g_cross = (((dsp_g_cur_q ^ dsp_g_rend_q) & ~WIN_MASK) != {PG_W{1'b0}});
  assign dsp_g_pend = dsp_g_cross ? (dsp_g_cur_q | WIN_MASK) : dsp_g_rend_q;

  always @(*) begin
    out_last_o = 1'b1;
    if (dsp_g_split) begin
      out_last_o = !dsp_g_cross && !dsp_g_second_q && (dsp_g_rep_q == {HK_LEN_W{1'b0}});
    end
  end

  // Narrow beats of the piece minus one.
  assign dsp_g_plen = (dsp_g_pend >> NB_LOG) - (dsp_g_cur_q >> NB_LOG);

  assign out_valid_o = dsp_g_valid_q;
  assign dsp_g_fire = dsp_g_valid_q && out_ready_i;
  assign dsp_g_load = dsp_d_valid_q && txn_ready_i && (!dsp_g_valid_q || (dsp_g_fire &&
                                                                          out_last_o));
  assign dsp_d_ready = dsp_g_load;
  assign txn_fire_o = dsp_g_load;

  // Narrow beats of a WRAP kept as WRAP: bytes / NB.
  always @(*) begin
    dsp_g_wlen = dsp_g_rend_q >> NB_LOG;
  end

  // Piece fields.
  always @(*) begin
    out_addr_o  = dsp_g_addr_q;
    out_len_o   = dsp_g_len_q;
    out_size_o  = dsp_g_size_q;
    out_burst_o = dsp_g_burst_q;
    if (dsp_g_mode_q == MODE_WRAP) begin
      out_len_o  = dsp_g_wlen[HK_LEN_W-1:0];
      out_size_o = NB_SIZE;
    end else if (dsp_g_split) begin
      out_addr_o[PG_W-1:0] = dsp_g_cur_q;
      out_len_o = dsp_g_plen[HK_LEN_W-1:0];
      out_size_o = NB_SIZE;
      out_burst_o = HK_BURST_INCR;
    end
  end
  assign out_lock_o = dsp_g_lock_q;
  assign out_pass_o = dsp_g_pass_q;

  // Region walk: next window of the region, then the second WRAP region, then the next FIXED
  // repetition.
  always @(*) begin
    dsp_g_cur_d    = dsp_g_cur_q;
    dsp_g_rend_d   = dsp_g_rend_q;
    dsp_g_second_d = dsp_g_second_q;
    dsp_g_rep_d    = dsp_g_rep_q;
    if (dsp_g_load) begin
      dsp_g_cur_d    = dsp_d_off;
      dsp_g_second_d = 1'b0;
      dsp_g_rep_d    = {HK_LEN_W{1'b0}};
      case (dsp_d_mode_q)
        MODE_INCR: begin
          dsp_g_rend_d = dsp_d_end_q;
        end
        MODE_WSPLIT: begin
          dsp_g_rend_d   = dsp_d_base | dsp_d_mask_q;
          dsp_g_second_d = (dsp_d_off != dsp_d_base);
        end
        MODE_FIXED: begin
          dsp_g_rend_d = dsp_d_off | dsp_d_smask_q;
          dsp_g_rep_d  = dsp_d_len_q;
        end
        default: begin
          // PASS and WRAP: rend carries the burst's bytes minus one (WRAP length).
          dsp_g_rend_d = dsp_d_mask_q;
        end
      endcase
    end else if (dsp_g_fire) begin
      if (dsp_g_cross) begin
        dsp_g_cur_d = (dsp_g_cur_q | WIN_MASK) + PG_ONE;
      end else if (dsp_g_second_q) begin
        dsp_g_cur_d    = dsp_g_base_q;
        dsp_g_rend_d   = dsp_g_start_q - PG_ONE;
        dsp_g_second_d = 1'b0;
      end else if (dsp_g_rep_q != {HK_LEN_W{1'b0}}) begin
        dsp_g_cur_d = dsp_g_start_q;
        dsp_g_rep_d = dsp_g_rep_q - {{(HK_LEN_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dsp_g_valid_q  <= 1'b0;
      dsp_g_mode_q   <= MODE_PASS;
      dsp_g_second_q <= 1'b0;
      dsp_g_rep_q    <= {HK_LEN_W{1'b0}};
    end else begin
      if (dsp_g_load) begin
        dsp_g_valid_q <= 1'b1;
        dsp_g_mode_q  <= dsp_d_mode_q;
      end else if (dsp_g_fire && out_last_o) begin
        dsp_g_valid_q <= 1'b0;
      end
      dsp_g_second_q <= dsp_g_second_d;
      dsp_g_rep_q    <= dsp_g_rep_d;
    end
  end

  always @(posedge clk_i) begin
    if (dsp_g_load || dsp_g_fire) begin
      dsp_g_cur_q  <= dsp_g_cur_d;
      dsp_g_rend_q <= dsp_g_rend_d;
    end
  end

  always @(posedge clk_i) begin
    if (dsp_g_load) begin
      dsp_g_addr_q  <= dsp_d_addr_q;
      dsp_g_len_q   <= dsp_d_len_q;
      dsp_g_size_q  <= dsp_d_size_q;
      dsp_g_burst_q <= dsp_d_burst_q;
      // An exclusive split into several or long pieces loses AxLOCK.
      dsp_g_lock_q  <= dsp_d_lock_q[0] && !txn_xlost_o;
      dsp_g_pass_q  <= dsp_d_pass_q;
      dsp_g_base_q  <= dsp_d_base;
      dsp_g_start_q <= dsp_d_off;
    end
  end

endmodule

`default_nettype wire
