// hk_atomic_dp: shared data path of the atomic engine's slots.
// Function: W capture: an atomic's W beat's container bytes at byte 0 (a multi-beat
// AtomicCompare: the beat placed at its chunk, wrapping from AWADDR's chunk), for the slot's
// container buffer. R capture: V, the inbound bytes of an R beat of a slot's read, at byte 0,
// for the slot's value buffer. Both extract by halving on the aligned lane offset. ALU, one slot
// entering per cycle: E1 (the issue cycle) selects the compare and swap halves of the
// container, the 128-bit equality of V and the compare value, and the result of AtomicSwap and
// AtomicCompare (imm_data_o); for the arithmetic operations it registers V and D cut to the
// inbound bytes, byte-reversed for big-endian; E2 registers the result of the 64-bit sum, the
// unsigned and signed compares and the bitwise operations, selected by AWATOP; E3 (from the E2
// register) cuts it and reverses it back (wb_data_o, written into the slot). W out: a slot's
// result repeated over its write beat, with the strobes of its lanes.
// Latency: W and R capture, E1 and W out combinational; the arithmetic result wb_valid_o two
// cycles after issue_i (written at the third edge).
// Handshakes: none; issue_i one slot per cycle, its fields stable in the issue cycle.
// Parameters: DATA_W a power of two, 64..1024; NCH = max(1, 256 / DATA_W); VCH = max(1,
// 128 / DATA_W); LO_W = max(5, log2(DATA_W / 8)); SLOT_W >= 1 (checked by hk_atomic_eng).
`default_nettype none

module hk_atomic_dp #(
    parameter integer DATA_W = 64,
    parameter integer NCH    = 4,
    parameter integer VCH    = 2,
    parameter integer LO_W   = 5,
    parameter integer SLOT_W = 1
) (
    // Clock and reset
    input  wire                clk_i,         // fabric clock
    input  wire                rst_ni,        // asynchronous reset, active low
    // W capture (fields of the slot the beat belongs to)
    input  wire [  DATA_W-1:0] w_data_i,      // the W beat's data
    input  wire [    LO_W-1:0] w_addr_lo_i,   // AWADDR low bits
    input  wire [         2:0] w_osz_i,       // log2 of the outbound bytes
    input  wire [         1:0] w_idx_i,       // beat index in the burst
    output wire [       255:0] wcap_data_o,   // container bytes
    output wire [     NCH-1:0] wcap_chunk_o,  // container chunks written
    // R capture (fields of the slot the beat belongs to)
    input  wire [  DATA_W-1:0] r_data_i,      // the R beat's data
    input  wire [    LO_W-1:0] r_addr_lo_i,   // AWADDR low bits
    input  wire [         2:0] r_isz_i,       // log2 of the inbound bytes
    input  wire                r_idx_i,       // beat index in the read
    output wire [       127:0] rcap_data_o,   // V bytes
    output wire [     VCH-1:0] rcap_chunk_o,  // V chunks written
    // ALU issue (fields and buffers of the issued slot)
    input  wire                issue_i,       // a slot enters
    input  wire [  SLOT_W-1:0] issue_slot_i,  // its index
    input  wire [         5:0] op_i,          // AWATOP
    input  wire [         2:0] isz_i,         // log2 of the inbound bytes
    input  wire [         2:0] osz_i,         // log2 of the outbound bytes
    input  wire [    LO_W-1:0] addr_lo_i,     // AWADDR low bits
    input  wire [       255:0] cbuf_i,        // container buffer
    input  wire [       127:0] vbuf_i,        // V
    output wire                match_o,       // AtomicCompare: V equals the compare value
    output wire [       127:0] imm_data_o,    // AtomicSwap, AtomicCompare: the result
    output wire                wb_valid_o,    // an arithmetic result for slot wb_slot_o
    output wire [  SLOT_W-1:0] wb_slot_o,     // its slot
    output wire [       127:0] wb_data_o,     // the result
    // W out (fields and result of the slot whose write beats leave)
    input  wire [       127:0] o_res_i,       // the result
    input  wire [    LO_W-1:0] o_addr_lo_i,   // AWADDR low bits
    input  wire [         2:0] o_isz_i,       // log2 of the inbound bytes
    input  wire                o_nb2_i,       // two-beat write
    input  wire                o_idx_i,       // beat index
    output wire [  DATA_W-1:0] o_data_o,      // write beat data
    output wire [DATA_W/8-1:0] o_strb_o       // its strobes
);

  `include "hk_axi_defs.vh"

  localparam integer BB = DATA_W / 8;  // bytes per beat
  localparam integer BB_SZ = $clog2(BB);
  localparam integer CB_W = 256;  // container buffer: the largest outbound data, 32 bytes
  localparam integer WIDE_W = (DATA_W > CB_W) ? DATA_W : CB_W;
  localparam integer RW_W = (DATA_W > 128) ? DATA_W : 128;
  localparam integer BB_M1 = BB - 1;
  localparam [LO_W-1:0] BB_MASK = BB_M1[LO_W-1:0];
  localparam [3:0] BB_SZ4 = BB_SZ[3:0];

  // 2^sz - 1 on LO_W bits (sz up to 5).
  function [LO_W-1:0] dp_mask;
    input [2:0] sz;
    begin
      dp_mask = ~({LO_W{1'b1}} << sz);
    end
  endfunction

  // Byte mask of the low 2^sz bytes of 16 (sz up to 4).
  function [15:0] dp_bytes;
    input [2:0] sz;
    begin
      case (sz)
        3'd0: dp_bytes = 16'h0001;
        3'd1: dp_bytes = 16'h0003;
        3'd2: dp_bytes = 16'h000F;
        3'd3: dp_bytes = 16'h00FF;
        default: dp_bytes = 16'hFFFF;
      endcase
    end
  endfunction

  // Expand a byte mask to a bit mask.
  function [127:0] dp_bits;
    input [15:0] bytes;
    integer k;
    begin
      dp_bits = 128'd0;
      for (k = 0; k < 16; k = k + 1) begin
        dp_bits[8*k+:8] = {8{bytes[k]}};
      end
    end
  endfunction

  // Reverse the low 2^sz bytes (sz up to 3); the others are zero on input and output.
  function [63:0] dp_rev;
    input [63:0] x;
    input [2:0] sz;
    begin
      case (sz)
        3'd0: dp_rev = {56'd0, x[7:0]};
        3'd1: dp_rev = {48'd0, x[7:0], x[15:8]};
        3'd2: dp_rev = {32'd0, x[7:0], x[15:8], x[23:16], x[31:24]};
        default:
        dp_rev = {x[7:0], x[15:8], x[23:16], x[31:24], x[39:32], x[47:40], x[55:48], x[63:56]};
      endcase
    end
  endfunction

  // The sign bit of a number of 2^sz bytes (sz up to 3).
  function [63:0] dp_sign;
    input [2:0] sz;
    begin
      case (sz)
        3'd0: dp_sign = 64'h0000_0000_0000_0080;
        3'd1: dp_sign = 64'h0000_0000_0000_8000;
        3'd2: dp_sign = 64'h0000_0000_8000_0000;
        default: dp_sign = 64'h8000_0000_0000_0000;
      endcase
    end
  endfunction

  // The bytes of a 32-byte block from byte offset off on, for an offset aligned to the size of
  // the part that is used (1, 2, 4, 8, 16 or 32 bytes): a cascade of halvings, one 2:1 select
  // per offset bit, instead of a byte shifter. Byte j < size of the result is byte off + j.
  function [255:0] dp_ext;
    input [255:0] x;
    input [4:0] off;
    reg [127:0] h16;
    reg [ 63:0] h8;
    reg [ 31:0] h4;
    reg [ 15:0] h2;
    reg [  7:0] h1;
    begin
      h16    = off[4] ? x[255:128] : x[127:0];
      h8     = off[3] ? h16[127:64] : h16[63:0];
      h4     = off[2] ? h8[63:32] : h8[31:0];
      h2     = off[1] ? h4[31:16] : h4[15:0];
      h1     = off[0] ? h2[15:8] : h2[7:0];
      dp_ext = {x[255:128], h16[127:64], h8[63:32], h4[31:16], h2[15:8], h1};
    end
  endfunction

  // The low 2^sz bytes (sz up to 4) repeated over 16 bytes: the result in every lane position
  // that its aligned address can take; the strobes select the lanes.
  function [127:0] dp_rep;
    input [127:0] x;
    input [2:0] sz;
    begin
      case (sz)
        3'd0: dp_rep = {16{x[7:0]}};
        3'd1: dp_rep = {8{x[15:0]}};
        3'd2: dp_rep = {4{x[31:0]}};
        3'd3: dp_rep = {2{x[63:0]}};
        default: dp_rep = x;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // W capture.
  // ---------------------------------------------------------------------------------------
  wire [WIDE_W-1:0] dp_w_in = {{(WIDE_W - DATA_W) {1'b0}}, w_data_i};
  wire [LO_W-1:0] dp_w_obmask = dp_mask(w_osz_i);
  // Lane offset of the container in a beat (single-beat outbound data).
  wire [LO_W-1:0] dp_coff = w_addr_lo_i & ~dp_w_obmask & BB_MASK;
  wire [LO_W:0] dp_coff_blk = {1'b0, dp_coff} >> 5;  // index of that block in the beat
  reg [CB_W-1:0] dp_w_blk;  // the 32-byte block of the beat that holds the container
  integer wk;
  always @(*) begin
    dp_w_blk = {CB_W{1'b0}};
    for (wk = 0; wk < WIDE_W / CB_W; wk = wk + 1) begin
      if (dp_coff_blk == wk[LO_W:0]) begin
        dp_w_blk = dp_w_in[wk*CB_W+:CB_W];
      end
    end
  end
  wire [CB_W-1:0] dp_w_cont = dp_ext(dp_w_blk, dp_coff[4:0]);
  generate
    if (NCH > 1) begin : g_wmulti
      // A multi-beat AtomicCompare: beat i goes to chunk (start chunk + i) mod (chunks).
      localparam integer CH_W = $clog2(NCH);
      wire [CH_W-1:0] dp_ch_start = w_addr_lo_i[BB_SZ+:CH_W] & dp_w_obmask[BB_SZ+:CH_W];
      wire [CH_W-1:0] dp_ch = (dp_ch_start + w_idx_i[CH_W-1:0]) & dp_w_obmask[BB_SZ+:CH_W];
      wire            dp_single = ({1'b0, w_osz_i} <= BB_SZ4);
      reg  [ NCH-1:0] dp_chunk;
      if (CH_W < 2) begin : g_idx_hi
        // Two chunks: one index bit is enough.
        (* unused *)
        wire dp_w_idx_hi_unused = w_idx_i[1];
      end
      integer c;
      always @(*) begin
        for (c = 0; c < NCH; c = c + 1) begin
          dp_chunk[c] = dp_single || (dp_ch == c[CH_W-1:0]);
        end
      end
      assign wcap_data_o  = dp_single ? dp_w_cont : {NCH{w_data_i}};
      assign wcap_chunk_o = dp_chunk;
    end else begin : g_wsingle
      // Every outbound burst is one beat: the beat index is not needed.
      (* unused *)
      wire [1:0] dp_w_idx_unused = w_idx_i;
      assign wcap_data_o  = dp_w_cont;
      assign wcap_chunk_o = 1'b1;
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // R capture.
  // ---------------------------------------------------------------------------------------
  // Lane offset of the inbound bytes in a beat (0 when they span beats).
  wire    [LO_W-1:0] dp_voff = ({1'b0, r_isz_i} <= BB_SZ4) ? (r_addr_lo_i & BB_MASK) : {LO_W{1'b0}};
  wire    [RW_W-1:0] dp_r_in = {{(RW_W - DATA_W) {1'b0}}, r_data_i};
  reg     [   127:0] dp_r_blk;  // the 16-byte block of the beat that holds V
  integer            rk;
  always @(*) begin
    dp_r_blk = 128'd0;
    for (rk = 0; rk < RW_W / 128; rk = rk + 1) begin
      if ((dp_voff >> 4) == rk[LO_W-1:0]) begin
        dp_r_blk = dp_r_in[rk*128+:128];
      end
    end
  end
  wire [255:0] dp_r_ext = dp_ext({128'd0, dp_r_blk}, {1'b0, dp_voff[3:0]});
  wire [127:0] dp_r_v = dp_r_ext[127:0];
  (* unused *)
  wire [127:0] dp_r_ext_hi_unused = dp_r_ext[255:128];
  generate
    if (VCH > 1) begin : g_rmulti
      // A 16-byte V on a narrower bus: beat i is chunk i.
      wire dp_rsingle = ({1'b0, r_isz_i} <= BB_SZ4);
      assign rcap_data_o  = dp_rsingle ? dp_r_v : {VCH{r_data_i}};
      assign rcap_chunk_o = dp_rsingle ? {VCH{1'b1}} : {{(VCH - 1) {1'b0}}, 1'b1} << r_idx_i;
    end else begin : g_rsingle
      (* unused *)
      wire dp_r_idx_unused = r_idx_i;
      assign rcap_data_o  = dp_r_v;
      assign rcap_chunk_o = 1'b1;
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // E1: the issued slot's operands.
  // ---------------------------------------------------------------------------------------
  wire            dp_arith = (op_i[5:4] == HK_ATOP_TYPE_STORE) || (op_i[5:4] == HK_ATOP_TYPE_LOAD);
  wire            dp_cmp = (op_i == HK_ATOP_COMPARE);
  wire            dp_be = dp_arith && op_i[HK_ATOP_ENDIAN_BIT];
  wire [   127:0] dp_ib_bits = dp_bits(dp_bytes(isz_i));
  wire [LO_W-1:0] dp_obmask = dp_mask(osz_i);
  wire            dp_hi = ((addr_lo_i & dp_obmask) != {LO_W{1'b0}});  // AWADDR: upper half
  // The compare value is the half of the container at AWADDR, the swap value the other half.
  wire [     4:0] dp_half = 5'd1 << isz_i;
  wire [   255:0] dp_cmp_ext = dp_ext(cbuf_i, dp_hi ? dp_half : 5'd0);
  wire [   255:0] dp_swp_ext = dp_ext(cbuf_i, dp_hi ? 5'd0 : dp_half);
  wire [   127:0] dp_cmpv = dp_cmp_ext[127:0] & dp_ib_bits;
  wire [   127:0] dp_swpv = dp_swp_ext[127:0] & dp_ib_bits;
  (* unused *)
  wire [   255:0] dp_ext_hi_unused = {dp_cmp_ext[255:128], dp_swp_ext[255:128]};
  // Every function is called unconditionally into a wire (read_slang makes latches of the
  // variables of a function called under a condition).
  wire [    63:0] dp_v_cut = vbuf_i[63:0] & dp_ib_bits[63:0];
  wire [    63:0] dp_d_cut = cbuf_i[63:0] & dp_ib_bits[63:0];
  wire [    63:0] dp_v_rev = dp_rev(dp_v_cut, isz_i);
  wire [    63:0] dp_d_rev = dp_rev(dp_d_cut, isz_i);

  assign match_o    = (((vbuf_i ^ dp_cmpv) & dp_ib_bits) == 128'd0);
  assign imm_data_o = dp_cmp ? dp_swpv : {64'd0, dp_d_cut};

  reg               dp_vld1_q;
  reg               dp_vld2_q;
  reg  [      63:0] dp_va1_q;
  reg  [      63:0] dp_vb1_q;
  reg  [       3:0] dp_op1_q;  // {big-endian, operation}
  reg  [       2:0] dp_isz1_q;
  reg  [SLOT_W-1:0] dp_slot1_q;
  wire              dp_go1 = issue_i && dp_arith;

  always @(posedge clk_i) begin
    if (dp_go1) begin
      dp_va1_q   <= dp_be ? dp_v_rev : dp_v_cut;
      dp_vb1_q   <= dp_be ? dp_d_rev : dp_d_cut;
      dp_op1_q   <= {dp_be, op_i[2:0]};
      dp_isz1_q  <= isz_i;
      dp_slot1_q <= issue_slot_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // E2: the adder and the compares (one 64-bit carry structure each) in parallel, and the
  // result selected by AWATOP (bitwise operations, max/min by the compare flags, sum). A signed
  // compare of two zero-extended numbers of one size is the unsigned compare with their sign
  // bits inverted.
  // ---------------------------------------------------------------------------------------
  wire [      63:0] dp_sbit = dp_sign(dp_isz1_q);
  wire [      63:0] dp_sum = dp_va1_q + dp_vb1_q;
  wire              dp_gtu = (dp_va1_q > dp_vb1_q);
  wire              dp_gts = ((dp_va1_q ^ dp_sbit) > (dp_vb1_q ^ dp_sbit));
  reg  [      63:0] dp_alu;
  reg  [      63:0] dp_res2_q;
  reg               dp_be2_q;
  reg  [       2:0] dp_isz2_q;
  reg  [SLOT_W-1:0] dp_slot2_q;

  always @(*) begin
    case (dp_op1_q[2:0])
      HK_ATOP_OP_ADD:  dp_alu = dp_sum;
      HK_ATOP_OP_CLR:  dp_alu = dp_va1_q & ~dp_vb1_q;
      HK_ATOP_OP_EOR:  dp_alu = dp_va1_q ^ dp_vb1_q;
      HK_ATOP_OP_SET:  dp_alu = dp_va1_q | dp_vb1_q;
      HK_ATOP_OP_SMAX: dp_alu = dp_gts ? dp_va1_q : dp_vb1_q;
      HK_ATOP_OP_SMIN: dp_alu = dp_gts ? dp_vb1_q : dp_va1_q;
      HK_ATOP_OP_UMAX: dp_alu = dp_gtu ? dp_va1_q : dp_vb1_q;
      default:         dp_alu = dp_gtu ? dp_vb1_q : dp_va1_q;
    endcase
  end

  always @(posedge clk_i) begin
    if (dp_vld1_q) begin
      dp_res2_q  <= dp_alu;
      dp_be2_q   <= dp_op1_q[3];
      dp_isz2_q  <= dp_isz1_q;
      dp_slot2_q <= dp_slot1_q;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dp_vld1_q <= 1'b0;
      dp_vld2_q <= 1'b0;
    end else begin
      dp_vld1_q <= dp_go1;
      dp_vld2_q <= dp_vld1_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // E3: the result cut to the inbound bytes and put back in memory byte order.
  // ---------------------------------------------------------------------------------------
  wire [127:0] dp_ib2_bits = dp_bits(dp_bytes(dp_isz2_q));
  wire [ 63:0] dp_res_cut = dp_res2_q & dp_ib2_bits[63:0];
  wire [ 63:0] dp_res_rev = dp_rev(dp_res_cut, dp_isz2_q);
  (* unused *)
  wire [ 63:0] dp_ib2_bits_hi_unused = dp_ib2_bits[127:64];

  assign wb_valid_o = dp_vld2_q;
  assign wb_slot_o  = dp_slot2_q;
  assign wb_data_o  = {64'd0, dp_be2_q ? dp_res_rev : dp_res_cut};

  // ---------------------------------------------------------------------------------------
  // W out: the result into the byte lanes of the write beats. The lanes outside the strobes
  // are not looked at, so the result is repeated over the beat instead of shifted.
  // ---------------------------------------------------------------------------------------
  localparam integer OS_W = BB + 16;
  wire [LO_W-1:0] dp_ooff = ({1'b0, o_isz_i} <= BB_SZ4) ? (o_addr_lo_i & BB_MASK) : {LO_W{1'b0}};
  wire [   127:0] dp_o_rep = dp_rep(o_res_i, o_isz_i);
  wire [OS_W-1:0] dp_o_strb = {{BB{1'b0}}, dp_bytes(o_isz_i)} << dp_ooff;
  (* unused *)
  wire [    15:0] dp_o_strb_hi_unused = dp_o_strb[OS_W-1:BB];

  generate
    if (DATA_W >= 128) begin : g_o_wide
      // Every write is one beat.
      (* unused *)
      wire dp_o_idx_unused = o_idx_i;
      assign o_data_o = {(DATA_W / 128) {dp_o_rep}};
    end else begin : g_o_narrow
      // A 16-byte result on a narrower bus takes two beats.
      wire [  DATA_W-1:0] dp_o_beat = o_idx_i ? o_res_i[DATA_W+:DATA_W] : o_res_i[DATA_W-1:0];
      (* unused *)
      wire [127-DATA_W:0] dp_o_rep_hi_unused = dp_o_rep[127:DATA_W];
      assign o_data_o = o_nb2_i ? dp_o_beat : dp_o_rep[DATA_W-1:0];
    end
  endgenerate

  assign o_strb_o = o_nb2_i ? {BB{1'b1}} : dp_o_strb[BB-1:0];

endmodule

`default_nettype wire
