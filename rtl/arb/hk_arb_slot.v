// hk_arb_slot: TDMA frame of one subordinate port, shared by its AW and AR arbiters.
// Function: holds the active frame length, slot length and slot table, counts fabric clock
// cycles through the frame (every cycle belongs to one slot; SLOT_LEN + 1 cycles per slot, the
// frame wraps after its last slot) and presents the owner of the current slot as a one-hot
// register (zero: unreserved slot or TDMA off). No grant, request or handshake enters the
// frame: it advances in every cycle while TDMA is on.
// Swap: while swap_req_i is high, the active copy is loaded from the shadow inputs in the
// frame's last cycle (any cycle with TDMA off), so the next cycle is slot 0 of the new table;
// a frame is never restarted in its middle. Loaded values are sanitized: a frame length above
// ARB_SLOTS loads as 0 (TDMA off), a slot value above NUM_MGR (value m + 1 reserves the slot for
// fabric manager m) loads as unreserved. swap_ack_o pulses in the cycle after the swap; no
// second swap happens until swap_req_i has fallen.
// Latency: owner_oh_o is a register holding the owner of the current cycle's slot; the events
// evt_owner_o / evt_reserved_o are the previous cycle's owner and "reserved" (registers).
// Timing: the next owner is an AND-OR mux of the table at a registered position, loaded in a
// slot's last cycle; all inputs are registers or configuration.
// Parameters: NUM_MGR 1..9 fabric managers, MGR_IDX_W = max(1, clog2(NUM_MGR)), ARB_SLOTS
// 8..64 (multiple of 8).
`default_nettype none

module hk_arb_slot #(
    parameter integer NUM_MGR   = 2,
    parameter integer MGR_IDX_W = 1,
    parameter integer ARB_SLOTS = 16
) (
    // Clock and reset
    input  wire                   clk_i,          // fabric clock
    input  wire                   rst_ni,         // asynchronous reset, active low
    // Shadow programming, read only in the cycle of a swap
    input  wire [            6:0] frame_i,        // shadow frame length in slots
    input  wire [            7:0] slot_len_i,     // shadow slot length in cycles minus 1
    input  wire [ARB_SLOTS*4-1:0] table_i,        // shadow slot table, 0 or owner + 1
    input  wire                   swap_req_i,     // load the shadow at the next boundary
    output wire                   swap_ack_o,     // the shadow was loaded last cycle
    // Current slot, to the AW and AR arbiters
    output wire [    NUM_MGR-1:0] owner_oh_o,     // owner of the current slot, one-hot
    // Events for the performance monitor: the previous cycle's values
    output wire [    NUM_MGR-1:0] evt_owner_o,    // owner of the slot, one-hot
    output wire                   evt_reserved_o  // the slot was reserved
);

  `include "hk_arb.vh"

  localparam integer MGR_IDX_W_EXP = (NUM_MGR > 1) ? $clog2(NUM_MGR) : 1;
  localparam integer EW = 1 + MGR_IDX_W;  // active entry: {valid, owner index}
  localparam [HK_ARB_FRAME_W-1:0] FRAME_MAX = ARB_SLOTS[HK_ARB_FRAME_W-1:0];
  localparam [HK_ARB_ENTRY_W-1:0] ENTRY_MAX = NUM_MGR[HK_ARB_ENTRY_W-1:0];  // last valid value
  localparam [MGR_IDX_W-1:0] IDX_ONE = 1;

  // Parameter checks.
  generate
    if ((NUM_MGR < 1) || (NUM_MGR > 9)) begin : g_err_num_mgr
      initial begin
        $display("ERROR: hk_arb_slot: NUM_MGR = %0d must be 1..9", NUM_MGR);
        $finish;
      end
    end
    if (MGR_IDX_W != MGR_IDX_W_EXP) begin : g_err_mgr_idx_w
      initial begin
        $display("ERROR: hk_arb_slot: MGR_IDX_W = %0d must be max(1, clog2(NUM_MGR)) = %0d",
                 MGR_IDX_W, MGR_IDX_W_EXP);
        $finish;
      end
    end
    if ((ARB_SLOTS < 8) || (ARB_SLOTS > 64) || ((ARB_SLOTS % 8) != 0)) begin : g_err_slots
      initial begin
        $display("ERROR: hk_arb_slot: ARB_SLOTS = %0d must be 8..64, a multiple of 8", ARB_SLOTS);
        $finish;
      end
    end
  endgenerate

  // Active copy: the table is datapath (loaded only at a swap, read only while the reset frame
  // length is non-zero); everything else is reset.
  reg  [     ARB_SLOTS*EW-1:0] slot_tbl_q;
  reg  [     ARB_SLOTS*EW-1:0] slot_tbl_shadow;  // sanitized shadow table
  reg  [   HK_ARB_FRAME_W-1:0] slot_frame_d;
  reg  [   HK_ARB_FRAME_W-1:0] slot_frame_q;
  reg  [     HK_ARB_POS_W-1:0] slot_frame_m1_d;  // frame length minus 1: the last position
  reg  [     HK_ARB_POS_W-1:0] slot_frame_m1_q;
  reg  [HK_ARB_SLOT_LEN_W-1:0] slot_len_d;
  reg  [HK_ARB_SLOT_LEN_W-1:0] slot_len_q;
  // Frame position: the current slot's position is not kept, only the following one's.
  reg  [     HK_ARB_POS_W-1:0] slot_pos_next_d;  // position of the following slot
  reg  [     HK_ARB_POS_W-1:0] slot_pos_next_q;
  reg                          slot_last_d;  // the current slot is the frame's last
  reg                          slot_last_q;
  reg  [HK_ARB_SLOT_LEN_W-1:0] slot_cyc_d;  // cycles remaining in the slot, minus 1
  reg  [HK_ARB_SLOT_LEN_W-1:0] slot_cyc_q;
  reg  [          NUM_MGR-1:0] slot_owner_d;
  reg  [          NUM_MGR-1:0] slot_owner_q;
  // Event copies: the previous cycle's owner.
  reg  [          NUM_MGR-1:0] slot_evt_owner_q;
  reg                          slot_evt_reserved_q;
  // Swap handshake.
  reg                          slot_swap_lock_d;  // swapped; wait for swap_req_i to fall
  reg                          slot_swap_lock_q;
  reg                          slot_swap_ack_q;

  reg  [   HK_ARB_FRAME_W-1:0] slot_frame_shadow;  // sanitized shadow frame length
  reg  [          NUM_MGR-1:0] slot_owner_next;  // owner of the slot at slot_pos_next_q
  reg  [          NUM_MGR-1:0] slot_owner_first;  // owner of shadow slot 0
  wire                         slot_tdma_on;
  wire                         slot_end;  // last cycle of the current slot
  wire                         slot_bound;  // last cycle of the frame, or TDMA off
  wire                         slot_swap;

  assign slot_tdma_on = (slot_frame_q != {HK_ARB_FRAME_W{1'b0}});

  // Sanitized shadow: frame length above the table size loads as TDMA off; a slot value above
  // NUM_MGR names no manager and loads as unreserved. The active entry holds {valid, value - 1}
  // (a 4-bit decrement per slot, read only in the swap cycle).
  always @(*) begin : p_shadow
    integer                      k;
    reg     [HK_ARB_ENTRY_W-1:0] ent;
    slot_frame_shadow = (frame_i > FRAME_MAX) ? {HK_ARB_FRAME_W{1'b0}} : frame_i;
    for (k = 0; k < ARB_SLOTS; k = k + 1) begin
      ent = table_i[k*HK_ARB_ENTRY_W+:HK_ARB_ENTRY_W];
      slot_tbl_shadow[k*EW+MGR_IDX_W] = (ent != HK_ARB_ENTRY_FREE) && (ent <= ENTRY_MAX);
      // A valid value is at most NUM_MGR <= 2**MGR_IDX_W: its low bits minus one are the index.
      slot_tbl_shadow[k*EW+:MGR_IDX_W] = ent[MGR_IDX_W-1:0] - IDX_ONE;
    end
  end

  // Owner of the following slot: AND-OR mux of the active table at the registered position,
  // decoded one-hot; owner of shadow slot 0 for a swap.
  always @(*) begin : p_owner_next
    integer k;
    integer m;
    reg [EW-1:0] ent;
    ent = {EW{1'b0}};
    for (k = 0; k < ARB_SLOTS; k = k + 1) begin
      if (slot_pos_next_q == k[HK_ARB_POS_W-1:0]) begin
        ent = ent | slot_tbl_q[k*EW+:EW];
      end
    end
    for (m = 0; m < NUM_MGR; m = m + 1) begin
      slot_owner_next[m] = ent[MGR_IDX_W] && (ent[MGR_IDX_W-1:0] == m[MGR_IDX_W-1:0]);
      slot_owner_first[m] = slot_tbl_shadow[MGR_IDX_W] &&
          (slot_tbl_shadow[MGR_IDX_W-1:0] == m[MGR_IDX_W-1:0]) &&
          (slot_frame_shadow != {HK_ARB_FRAME_W{1'b0}});
    end
  end

  // Slot and frame ends: the cycle counter alone decides them.
  assign slot_end   = slot_tdma_on && (slot_cyc_q == {HK_ARB_SLOT_LEN_W{1'b0}});
  assign slot_bound = !slot_tdma_on || (slot_end && slot_last_q);
  assign slot_swap  = swap_req_i && !slot_swap_lock_q && slot_bound;

  // Active copy: loaded from the sanitized shadow at a swap.
  always @(*) begin : p_active_next
    slot_frame_d    = slot_frame_q;
    slot_frame_m1_d = slot_frame_m1_q;
    slot_len_d      = slot_len_q;
    if (slot_swap) begin
      slot_frame_d    = slot_frame_shadow;
      slot_frame_m1_d = slot_frame_shadow[HK_ARB_POS_W-1:0] - 6'd1;
      slot_len_d      = slot_len_i;
    end
  end

  // Frame position, cycle counter and owner: restart at slot 0 after a swap, step at a slot's
  // last cycle, count down in every other cycle with TDMA on.
  always @(*) begin : p_position_next
    slot_pos_next_d = slot_pos_next_q;
    slot_last_d     = slot_last_q;
    slot_cyc_d      = slot_cyc_q;
    slot_owner_d    = slot_owner_q;
    if (slot_swap) begin
      slot_pos_next_d = (slot_frame_shadow > 7'd1) ? 6'd1 : 6'd0;
      slot_last_d     = (slot_frame_shadow == 7'd1);
      slot_cyc_d      = slot_len_i;
      slot_owner_d    = slot_owner_first;
    end else if (slot_end) begin
      slot_pos_next_d = (slot_pos_next_q == slot_frame_m1_q) ? 6'd0 : slot_pos_next_q + 6'd1;
      slot_last_d     = (slot_pos_next_q == slot_frame_m1_q);
      slot_cyc_d      = slot_len_q;
      slot_owner_d    = slot_owner_next;
    end else if (slot_tdma_on) begin
      slot_cyc_d = slot_cyc_q - 8'd1;
    end
  end

  always @(*) begin : p_swap_lock_next
    slot_swap_lock_d = slot_swap_lock_q;
    if (slot_swap) begin
      slot_swap_lock_d = 1'b1;
    end else if (!swap_req_i) begin
      slot_swap_lock_d = 1'b0;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_frame_q        <= HK_ARB_FRAME_RESET;
      slot_frame_m1_q     <= {HK_ARB_POS_W{1'b0}};
      slot_len_q          <= HK_ARB_SLOT_LEN_RESET;
      slot_pos_next_q     <= {HK_ARB_POS_W{1'b0}};
      slot_last_q         <= 1'b1;
      slot_cyc_q          <= HK_ARB_SLOT_LEN_RESET;
      slot_owner_q        <= {NUM_MGR{1'b0}};
      slot_evt_owner_q    <= {NUM_MGR{1'b0}};
      slot_evt_reserved_q <= 1'b0;
      slot_swap_lock_q    <= 1'b0;
      slot_swap_ack_q     <= 1'b0;
    end else begin
      slot_frame_q        <= slot_frame_d;
      slot_frame_m1_q     <= slot_frame_m1_d;
      slot_len_q          <= slot_len_d;
      slot_pos_next_q     <= slot_pos_next_d;
      slot_last_q         <= slot_last_d;
      slot_cyc_q          <= slot_cyc_d;
      slot_owner_q        <= slot_owner_d;
      slot_evt_owner_q    <= slot_owner_q;
      slot_evt_reserved_q <= |slot_owner_q;
      slot_swap_lock_q    <= slot_swap_lock_d;
      slot_swap_ack_q     <= slot_swap;
    end
  end

  // Active table: datapath register, enabled by the swap.
  always @(posedge clk_i) begin
    if (slot_swap) begin
      slot_tbl_q <= slot_tbl_shadow;
    end
  end

  assign owner_oh_o     = slot_owner_q;
  assign evt_owner_o    = slot_evt_owner_q;
  assign evt_reserved_o = slot_evt_reserved_q;
  assign swap_ack_o     = slot_swap_ack_q;

endmodule

`default_nettype wire
