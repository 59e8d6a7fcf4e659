// Hickory-AXI checker: hk_arb_slot (the TDMA frame of one subordinate port, shared by its AW
// and AR arbiters), ports only, written from the arbiter page ("Frame and slots", "The swap
// (shadow tables)", "Bad programming", "Reset values", "Events"), not from the RTL. The checker
// keeps its own frame: a counter of fabric cycles that advances in every cycle while TDMA is on,
// whatever the traffic (it sees no request, grant or handshake: the frame has none), and swaps
// its table at a frame boundary.
// Rules:
//   - frame boundary: the last cycle of the frame (cycle L - 1 of slot S - 1), or every cycle
//     while the active frame length is 0 (TDMA off);
//   - swap: in a boundary cycle with swap_req_i high and the swap lock clear, the active frame
//     length, slot length and table are loaded from the shadow ports at the end of that cycle
//     (FRAME_LEN > ARB_SLOTS loads 0; a slot value 0 or above NUM_MGR is unreserved, value
//     m + 1 reserves the slot for manager m; slots at or beyond FRAME_LEN are not used), the next
//     cycle is cycle 0 of slot 0 of the new table, swap_ack_o is high in that next cycle and
//     only then, and the lock keeps the frame from swapping again until swap_req_i has fallen;
//   - owner_oh_o in every cycle is the owner of that cycle's slot, one-hot, zero for an
//     unreserved slot and with TDMA off;
//   - events: evt_owner_o and evt_reserved_o are the previous cycle's owner and "slot
//     reserved";
//   - reset: TDMA off (no owner), no swap acknowledged.
`ifndef HK_ARB_SLOT_CHK_SV
`define HK_ARB_SLOT_CHK_SV

module hk_arb_slot_chk #(
    parameter integer NUM_MGR   = 2,
    parameter integer ARB_SLOTS = 16
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [            6:0] frame_i,
    input logic [            7:0] slot_len_i,
    input logic [ARB_SLOTS*4-1:0] table_i,
    input logic                   swap_req_i,
    input logic                   swap_ack_o,
    input logic [    NUM_MGR-1:0] owner_oh_o,
    input logic [    NUM_MGR-1:0] evt_owner_o,
    input logic                   evt_reserved_o
);
  // The checker's frame.
  int unsigned frm_q;  // active frame length in slots (0: TDMA off)
  int unsigned len_q;  // cycles per slot
  int tab_q[ARB_SLOTS];  // owner of each slot, -1 unreserved
  int unsigned pos_q;
  int unsigned cyc_q;
  bit lock_q;
  bit ack_exp_q;  // swap_ack_o expected in this cycle
  logic [NUM_MGR-1:0] own_exp_q;  // owner_oh_o expected in this cycle
  logic [NUM_MGR-1:0] own_prev_q;  // owner_oh_o of the previous cycle
  bit run_q;  // a cycle out of reset has passed (the event copies are defined)
  int unsigned n_swaps;
  int unsigned n_frames;

  function automatic logic [NUM_MGR-1:0] owner_of(int unsigned frm, int t[ARB_SLOTS],
                                                  int unsigned pos);
    logic [NUM_MGR-1:0] v;
    v = '0;
    if (frm != 0 && pos < frm && t[pos] >= 0) v[t[pos]] = 1'b1;
    return v;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin : p_model
    bit boundary;
    bit do_swap;
    int unsigned frm_n;
    int unsigned len_n;
    int tab_n[ARB_SLOTS];
    int unsigned pos_n;
    int unsigned cyc_n;
    if (!rst_ni) begin
      frm_q <= 0;
      len_q <= 8;
      for (int k = 0; k < ARB_SLOTS; k++) tab_q[k] <= -1;
      pos_q <= 0;
      cyc_q <= 0;
      lock_q <= 1'b0;
      ack_exp_q <= 1'b0;
      own_exp_q <= '0;
      own_prev_q <= '0;
      run_q <= 1'b0;
    end else begin
      // Checks of this cycle.
      a_swap_ack :
      assert (swap_ack_o === ack_exp_q)
      else
        $error(
            "hk_arb_slot_chk %m: swap_ack_o %0b, expected %0b (a swap only at a frame boundary with %s",
            swap_ack_o,
            ack_exp_q,
            "the request high, acknowledged in the next cycle)"
        );
      a_owner :
      assert (owner_oh_o === own_exp_q)
      else
        $error(
            "hk_arb_slot_chk %m: owner_oh_o 0x%0h, expected 0x%0h (frame %0d slots of %0d cycles, %s",
            owner_oh_o,
            own_exp_q,
            frm_q,
            len_q,
            $sformatf(
                "slot %0d cycle %0d)", pos_q, cyc_q
            )
        );
      if (run_q) begin
        a_evt_owner :
        assert (evt_owner_o === own_prev_q)
        else
          $error(
              "hk_arb_slot_chk %m: evt_owner_o 0x%0h, the previous cycle's owner is 0x%0h",
              evt_owner_o,
              own_prev_q
          );
        a_evt_reserved :
        assert (evt_reserved_o === (own_prev_q != '0))
        else
          $error(
              "hk_arb_slot_chk %m: evt_reserved_o %0b, the previous cycle's slot %s",
              evt_reserved_o,
              (own_prev_q != '0) ? "was reserved" : "was not reserved"
          );
      end
      // The frame's next state.
      boundary = (frm_q == 0) || (pos_q == frm_q - 1 && cyc_q == len_q - 1);
      do_swap = boundary && swap_req_i && !lock_q;
      frm_n = frm_q;
      len_n = len_q;
      tab_n = tab_q;
      pos_n = pos_q;
      cyc_n = cyc_q;
      if (do_swap) begin
        frm_n = (int'(frame_i) > ARB_SLOTS) ? 0 : int'(frame_i);
        len_n = int'(slot_len_i) + 1;
        for (int k = 0; k < ARB_SLOTS; k++) begin
          int v;
          v = int'(table_i[4*k+:4]);
          tab_n[k] = (v >= 1 && v <= NUM_MGR) ? v - 1 : -1;
        end
        pos_n = 0;
        cyc_n = 0;
        n_swaps++;
      end else if (frm_q != 0) begin
        if (cyc_q + 1 >= len_q) begin
          cyc_n = 0;
          if (pos_q + 1 >= frm_q) begin
            pos_n = 0;
            n_frames++;
          end else begin
            pos_n = pos_q + 1;
          end
        end else begin
          cyc_n = cyc_q + 1;
        end
      end
      frm_q <= frm_n;
      len_q <= len_n;
      tab_q <= tab_n;
      pos_q <= pos_n;
      cyc_q <= cyc_n;
      lock_q <= swap_req_i && (lock_q || do_swap);
      ack_exp_q <= do_swap;
      own_exp_q <= owner_of(frm_n, tab_n, pos_n);
      own_prev_q <= owner_oh_o;
      run_q <= 1'b1;
    end
  end
endmodule

`endif  // HK_ARB_SLOT_CHK_SV
