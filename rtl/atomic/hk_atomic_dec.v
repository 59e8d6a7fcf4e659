// hk_atomic_dec: classification of an atomic AW for the atomic engine.
// Function: from AWATOP, AWLEN, AWSIZE, AWBURST and the low AWADDR bits: the outbound and
// inbound sizes (log2 bytes), whether the AW meets the rules of the AMBA AXI protocol
// specification, "Atomic transactions" (as listed in the unit page), whether the engine's read
// and write take two beats, the number of R beats for the fabric minus one, and the lock range
// (the outbound container) as 4 KiB-page offsets.
// Latency: combinational.
// Handshakes: none.
// Parameters: DATA_W a power of two, 64..1024 (checked by hk_atomic_eng).
`default_nettype none

module hk_atomic_dec #(
    parameter integer DATA_W = 64
) (
    // The atomic AW
    input  wire [11:0] addr_lo_i,  // AWADDR[11:0]
    input  wire [ 7:0] len_i,      // AWLEN
    input  wire [ 2:0] size_i,     // AWSIZE
    input  wire [ 1:0] burst_i,    // AWBURST
    input  wire [ 5:0] atop_i,     // AWATOP (not zero)
    // Classification
    output reg  [ 2:0] osz_o,      // log2 of the outbound bytes
    output reg  [ 2:0] isz_o,      // log2 of the inbound bytes
    output reg         legal_o,    // the engine executes it
    output reg         nb2_o,      // the engine's read and write take two beats
    output reg  [ 7:0] rn_m1_o,    // R beats to the fabric - 1 (used when atop_i[5] is set)
    output wire        cmp_o,      // AtomicCompare
    output wire [11:0] lk_lo_o,    // lock range: first byte offset in the 4 KiB page
    output wire [11:0] lk_hi_o     // lock range: last byte offset
);

  `include "hk_axi_defs.vh"

  localparam integer BB_SZ = $clog2(DATA_W / 8);
  localparam [2:0] BB_SZ3 = BB_SZ[2:0];

  // Outbound bytes - 1 = (len << size) | (2^size - 1), as far as a legal atomic needs it.
  wire [14:0] dec_span = ({7'd0, len_i} << size_i) | ~({15{1'b1}} << size_i);
  wire dec_swap = (atop_i == HK_ATOP_SWAP);
  wire dec_arith = (atop_i[5:4] == HK_ATOP_TYPE_STORE) || (atop_i[5:4] == HK_ATOP_TYPE_LOAD);
  reg dec_opow;  // outbound bytes are 1, 2, 4, 8, 16 or 32

  assign cmp_o = (atop_i == HK_ATOP_COMPARE);

  always @(*) begin
    dec_opow = 1'b1;
    case (dec_span)
      15'd0:  osz_o = 3'd0;
      15'd1:  osz_o = 3'd1;
      15'd3:  osz_o = 3'd2;
      15'd7:  osz_o = 3'd3;
      15'd15: osz_o = 3'd4;
      15'd31: osz_o = 3'd5;
      default: begin
        osz_o    = 3'd0;
        dec_opow = 1'b0;
      end
    endcase
  end

  // AtomicStore, AtomicLoad, AtomicSwap: 1..8 bytes in one beat, aligned. AtomicCompare: 2..32
  // outbound bytes, aligned to the inbound size, one beat up to the bus width, else beats of
  // exactly the bus width (AWSIZE = log2 of the bytes per beat; a narrower AWSIZE is illegal)
  // with WRAP when AWADDR is the upper half of the container.
  always @(*) begin : p_legal
    reg std_ok;
    reg cmp_ok;
    reg single;
    single = (osz_o <= BB_SZ3);
    std_ok = (dec_arith || dec_swap) && (len_i == 8'd0) && (size_i <= 3'd3) &&
        ((addr_lo_i[2:0] & dec_span[2:0]) == 3'd0);
    cmp_ok = cmp_o && dec_opow && (osz_o != 3'd0) &&
        ((addr_lo_i[4:0] & dec_span[5:1]) == 5'd0) &&
        (single ? (len_i == 8'd0) :
         ((size_i == BB_SZ3) && ((burst_i == HK_BURST_WRAP) ||
          ((burst_i == HK_BURST_INCR) && ((addr_lo_i[4:0] & dec_span[4:0]) == 5'd0)))));
    legal_o = std_ok || cmp_ok;
    isz_o = cmp_o ? (osz_o - 3'd1) : size_i;
    nb2_o = (isz_o > BB_SZ3);
    // R beats of an illegal atomic (the R-beat rule of the unit page): AWLEN + 1, for
    // AtomicCompare max(1, (AWLEN + 1) / 2); a legal atomic's are its read's beats, the same
    // count.
    if (legal_o) begin
      rn_m1_o = {7'd0, nb2_o};
    end else if (cmp_o) begin
      rn_m1_o = (len_i == 8'd0) ? 8'd0 : ((len_i - 8'd1) >> 1);
    end else begin
      rn_m1_o = len_i;
    end
  end

  // The container: AWADDR aligned down to the outbound bytes (at most 32).
  assign lk_lo_o = addr_lo_i & ~{7'd0, dec_span[4:0]};
  assign lk_hi_o = lk_lo_o | {7'd0, dec_span[4:0]};

endmodule

`default_nettype wire
