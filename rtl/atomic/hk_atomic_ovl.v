// hk_atomic_ovl: overlap of one request's range with the locks of the atomic engine's slots.
// Function: hit_o[k] when lock k is on and the request (its page, its first and last byte
// offsets from hk_atomic_rng) overlaps the lock's bytes: the same 4 KiB page and overlapping
// offsets, or, whatever the page, a request range that leaves its own page (wild_i). The wild
// rule holds a burst that starts on the page before a lock and crosses into it.
// Latency: combinational (a page compare and two 12-bit compares per lock, in parallel).
// Handshakes: none.
// Parameters: ADDR_W 16..64, N >= 1 locks (checked by hk_atomic_eng).
`default_nettype none

module hk_atomic_ovl #(
    parameter integer ADDR_W = 32,
    parameter integer N      = 1
) (
    // The request
    input  wire [      ADDR_W-13:0] page_i,       // AxADDR[ADDR_W-1:12]
    input  wire [             11:0] start_i,      // first byte offset in the page
    input  wire [             11:0] end_i,        // last byte offset in the page
    input  wire                     wild_i,       // the range leaves its page
    // The locks
    input  wire [            N-1:0] lock_on_i,    // lock k is held
    input  wire [N*(ADDR_W-12)-1:0] lock_page_i,  // its 4 KiB page
    input  wire [         N*12-1:0] lock_lo_i,    // its first byte offset
    input  wire [         N*12-1:0] lock_hi_i,    // its last byte offset
    // Result
    output reg  [            N-1:0] hit_o         // the request must wait for lock k
);

  localparam integer PG_W = ADDR_W - 12;

  integer k;
  always @(*) begin
    for (k = 0; k < N; k = k + 1) begin
      hit_o[k] = lock_on_i[k] && (wild_i || ((page_i == lock_page_i[k*PG_W+:PG_W]) &&
                 (start_i <= lock_hi_i[k*12+:12]) && (lock_lo_i[k*12+:12] <= end_i)));
    end
  end

endmodule

`default_nettype wire
