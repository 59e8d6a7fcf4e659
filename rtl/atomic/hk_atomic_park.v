// hk_atomic_park: AR park buffer of the atomic engine.
// Function: PARK entries of an AR (fabric ID, AX payload, byte range in its page from
// hk_atomic_rng) that the engine's hazard lock holds, so that later ARs pass it. An entry may
// leave when no slot's lock overlaps it (compared every cycle, so a lock that starts while it
// waits holds it too) and no older entry has its fabric ID (ARs of one ID leave in order); the
// lowest such entry is presented. id_hit_o tells the engine that the AR at its input has the
// ID of a parked AR and must be parked behind it.
// Latency: an AR parked in one cycle may be presented from the next.
// Handshakes: in_valid_i/in_ready_o (in_ready_o: a free entry, from registers);
// out_valid_o/out_ready_i: an entry presented (out_pres_i) and not taken stays presented (out_*
// stable) even if a lock starts meanwhile, as AXI requires of a request that waits for READY.
// Parameters: FID_W, ADDR_W, AX_W, N_LOCK (slots), PARK 1..4 (checked by hk_atomic_eng).
`default_nettype none

module hk_atomic_park #(
    parameter integer FID_W  = 4,
    parameter integer ADDR_W = 32,
    parameter integer AX_W   = 64,
    parameter integer N_LOCK = 2,
    parameter integer PARK   = 2
) (
    // Clock and reset
    input  wire                          clk_i,        // fabric clock
    input  wire                          rst_ni,       // asynchronous reset, active low
    // The AR at the engine's input
    input  wire [             FID_W-1:0] in_id_i,      // its fabric ID
    output wire                          id_hit_o,     // a parked AR has that ID
    input  wire                          in_valid_i,   // park it
    output wire                          in_ready_o,   // a free entry
    input  wire [              AX_W-1:0] in_ax_i,      // its AX payload
    input  wire [                  11:0] in_start_i,   // its first byte offset in the page
    input  wire [                  11:0] in_end_i,     // its last byte offset
    input  wire                          in_wild_i,    // its range leaves the page
    // The slots' locks
    input  wire [            N_LOCK-1:0] lock_on_i,    // lock k is held
    input  wire [N_LOCK*(ADDR_W-12)-1:0] lock_page_i,  // its page
    input  wire [         N_LOCK*12-1:0] lock_lo_i,    // its first byte offset
    input  wire [         N_LOCK*12-1:0] lock_hi_i,    // its last byte offset
    // Towards m_ar
    output wire                          out_valid_o,  // a parked AR may leave
    input  wire                          out_pres_i,   // the engine presents it on m_ar
    input  wire                          out_ready_i,  // it is taken (with out_pres_i)
    output reg  [             FID_W-1:0] out_id_o,     // its fabric ID
    output reg  [              AX_W-1:0] out_ax_o      // its AX payload
);

  localparam integer PG_W = ADDR_W - 12;

  // Entries: valid and older-same-ID masks are control (reset); the rest is datapath.
  reg [PARK-1:0] pk_vld_q;
  reg [PARK-1:0] pk_vld_d;
  reg [PARK-1:0] pk_old_q[0:PARK-1];  // older entries with the same fabric ID
  reg [PARK-1:0] pk_old_d[0:PARK-1];
  reg [FID_W-1:0] pk_id_q[0:PARK-1];
  reg [AX_W-1:0] pk_ax_q[0:PARK-1];
  reg [11:0] pk_start_q[0:PARK-1];
  reg [11:0] pk_end_q[0:PARK-1];
  reg pk_wild_q[0:PARK-1];
  reg pk_hold_q;  // the presented entry waits for READY
  reg pk_hold_d;
  reg [PARK-1:0] pk_sel_q;  // the presented entry (one-hot)
  reg [PARK-1:0] pk_sel_d;
  wire [PARK-1:0] pk_free_ok;  // entry may leave: no lock, no older same ID
  reg [PARK-1:0] pk_idm;  // entry holds the input's ID
  reg [PARK-1:0] pk_alloc;  // lowest free entry
  reg [PARK-1:0] pk_pick;  // lowest entry that may leave
  reg [PARK-1:0] pk_sel;

  // Lock overlap of every entry, from registers (the address is at bit 0 of the AX payload,
  // hk_fabric.vh).
  genvar e;
  generate
    for (e = 0; e < PARK; e = e + 1) begin : g_ent
      wire [N_LOCK-1:0] pk_hit;

      hk_atomic_ovl #(
          .ADDR_W(ADDR_W),
          .N     (N_LOCK)
      ) u_ovl (
          .page_i     (pk_ax_q[e][12+:PG_W]),
          .start_i    (pk_start_q[e]),
          .end_i      (pk_end_q[e]),
          .wild_i     (pk_wild_q[e]),
          .lock_on_i  (lock_on_i),
          .lock_page_i(lock_page_i),
          .lock_lo_i  (lock_lo_i),
          .lock_hi_i  (lock_hi_i),
          .hit_o      (pk_hit)
      );

      assign pk_free_ok[e] = pk_vld_q[e] && (pk_old_q[e] == {PARK{1'b0}}) &&
          (pk_hit == {N_LOCK{1'b0}});
    end
  endgenerate

  integer i;
  integer j;
  always @(*) begin
    pk_idm   = {PARK{1'b0}};
    pk_alloc = {PARK{1'b0}};
    pk_pick  = {PARK{1'b0}};
    for (i = PARK - 1; i >= 0; i = i - 1) begin
      pk_idm[i] = pk_vld_q[i] && (pk_id_q[i] == in_id_i);
      if (!pk_vld_q[i]) begin
        pk_alloc = {PARK{1'b0}};
        pk_alloc[i] = 1'b1;
      end
      if (pk_free_ok[i]) begin
        pk_pick = {PARK{1'b0}};
        pk_pick[i] = 1'b1;
      end
    end
  end

  assign id_hit_o   = (pk_idm != {PARK{1'b0}});
  assign in_ready_o = (pk_vld_q != {PARK{1'b1}});
  always @(*) begin
    pk_sel = pk_hold_q ? pk_sel_q : pk_pick;
  end
  assign out_valid_o = pk_hold_q || (pk_pick != {PARK{1'b0}});

  always @(*) begin
    out_id_o = {FID_W{1'b0}};
    out_ax_o = {AX_W{1'b0}};
    for (j = 0; j < PARK; j = j + 1) begin
      if (pk_sel[j]) begin
        out_id_o = out_id_o | pk_id_q[j];
        out_ax_o = out_ax_o | pk_ax_q[j];
      end
    end
  end

  // Next state: allocation, departure, order masks, presentation hold.
  wire pk_in_hs = in_valid_i && in_ready_o;
  wire pk_out_hs = out_valid_o && out_pres_i && out_ready_i;

  always @(*) begin
    pk_vld_d = pk_vld_q;
    if (pk_out_hs) begin
      pk_vld_d = pk_vld_d & ~pk_sel;
    end
    if (pk_in_hs) begin
      pk_vld_d = pk_vld_d | pk_alloc;
    end
  end

  integer m;
  always @(*) begin
    for (m = 0; m < PARK; m = m + 1) begin
      pk_old_d[m] = pk_old_q[m];
      if (pk_out_hs) begin
        pk_old_d[m] = pk_old_d[m] & ~pk_sel;
      end
      if (pk_in_hs && pk_alloc[m]) begin
        // Older entries of the same ID, without the one that leaves in this cycle.
        pk_old_d[m] = pk_idm & ~(pk_out_hs ? pk_sel : {PARK{1'b0}});
      end
    end
  end

  always @(*) begin
    pk_hold_d = out_valid_o && out_pres_i && !out_ready_i;
    pk_sel_d  = pk_sel;
  end

  integer r;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pk_vld_q  <= {PARK{1'b0}};
      pk_hold_q <= 1'b0;
      pk_sel_q  <= {PARK{1'b0}};
      for (r = 0; r < PARK; r = r + 1) begin
        pk_old_q[r] <= {PARK{1'b0}};
      end
    end else begin
      pk_vld_q  <= pk_vld_d;
      pk_hold_q <= pk_hold_d;
      pk_sel_q  <= pk_sel_d;
      for (r = 0; r < PARK; r = r + 1) begin
        pk_old_q[r] <= pk_old_d[r];
      end
    end
  end

  integer w;
  always @(posedge clk_i) begin
    for (w = 0; w < PARK; w = w + 1) begin
      if (pk_in_hs && pk_alloc[w]) begin
        pk_id_q[w]    <= in_id_i;
        pk_ax_q[w]    <= in_ax_i;
        pk_start_q[w] <= in_start_i;
        pk_end_q[w]   <= in_end_i;
        pk_wild_q[w]  <= in_wild_i;
      end
    end
  end

endmodule

`default_nettype wire
