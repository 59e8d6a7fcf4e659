// hk_arb_limit: send limit of one arbiter channel (second level).
// Function: the manager of the last second-level grant owns a grant sequence; the sequence
// counts the beats (AxLEN + 1) of its consecutive second-level grants. The grant that brings
// the count to the manager's send limit or beyond ends the sequence (a burst is never split;
// it is charged whole). seq_oh_o names the owner of a sequence that may continue, one-hot, or
// is zero. A second-level grant to another manager starts a new sequence for that manager.
// Send limit 0 or 1 ends every sequence with its first grant.
// Latency: seq_oh_o is a register output; it changes in the cycle after a second-level grant.
// Handshakes: take_i is the handshake of a second-level grant, gnt_oh_i its one-hot manager.
// Timing: the continuing sequence's sum and limit compare come from registers and the
// sequence owner's request (selected by the registered one-hot), the fresh-sequence compares
// run per manager in parallel; the grant selects the results through AND-OR muxes.
// Parameters: NUM_MGR 1..9.
`default_nettype none

module hk_arb_limit #(
    parameter integer NUM_MGR = 2
) (
    // Clock and reset
    input  wire                  clk_i,      // fabric clock
    input  wire                  rst_ni,     // asynchronous reset, active low
    // Configuration and requests
    input  wire [NUM_MGR*12-1:0] limit_i,    // send limit of each manager, beats
    input  wire [ NUM_MGR*8-1:0] req_len_i,  // AxLEN of each request
    // Second-level grant
    input  wire                  take_i,     // a second-level grant is taken this cycle
    input  wire [   NUM_MGR-1:0] gnt_oh_i,   // its manager, one-hot
    // Sequence that may continue
    output wire [   NUM_MGR-1:0] seq_oh_o    // its owner, one-hot, or zero
);

  `include "hk_axi_defs.vh"

  localparam integer LIMIT_W = 12;
  localparam integer SEQ_W = 13;  // beats of one sequence: < 4096 + 256
  localparam integer BEAT_W = 9;  // beats of one burst: 1 .. 256

  // Parameter checks.
  generate
    if ((NUM_MGR < 1) || (NUM_MGR > 9)) begin : g_err_num_mgr
      initial begin
        $display("ERROR: hk_arb_limit: NUM_MGR = %0d must be 1..9", NUM_MGR);
        $finish;
      end
    end
  endgenerate

  reg                 lim_valid_d;  // the sequence may continue
  reg                 lim_valid_q;
  reg  [ NUM_MGR-1:0] lim_owner_d;  // sequence owner, one-hot
  reg  [ NUM_MGR-1:0] lim_owner_q;
  reg  [   SEQ_W-1:0] lim_count_d;  // beats of the sequence so far
  reg  [   SEQ_W-1:0] lim_count_q;

  reg  [HK_LEN_W-1:0] lim_own_len;  // AxLEN of the sequence owner's request
  reg  [ LIMIT_W-1:0] lim_own_limit;  // the sequence owner's send limit
  reg  [  BEAT_W-1:0] lim_gnt_beats;  // AxLEN + 1 of the granted request
  reg  [ NUM_MGR-1:0] lim_fresh_end;  // a new sequence of m would end with its first grant
  wire [   SEQ_W-1:0] lim_own_sum;
  wire                lim_own_end;
  wire                lim_same;

  // Sequence owner's request and limit: selected by the registered one-hot owner.
  always @(*) begin : p_owner_sel
    integer m;
    lim_own_len   = {HK_LEN_W{1'b0}};
    lim_own_limit = {LIMIT_W{1'b0}};
    for (m = 0; m < NUM_MGR; m = m + 1) begin
      lim_own_len   = lim_own_len | (req_len_i[m*8+:8] & {HK_LEN_W{lim_owner_q[m]}});
      lim_own_limit = lim_own_limit | (limit_i[m*LIMIT_W+:LIMIT_W] & {LIMIT_W{lim_owner_q[m]}});
    end
  end

  assign lim_own_sum = lim_count_q + {{(SEQ_W - HK_LEN_W) {1'b0}}, lim_own_len} + 13'd1;
  assign lim_own_end = (lim_own_sum >= {1'b0, lim_own_limit});

  // First grant of a new sequence, per manager in parallel: AxLEN + 1 >= limit.
  always @(*) begin : p_fresh_end
    integer m;
    for (m = 0; m < NUM_MGR; m = m + 1) begin
      lim_fresh_end[m] = ({4'd0, req_len_i[m*8+:8]} + 12'd1) >= limit_i[m*LIMIT_W+:LIMIT_W];
    end
  end

  // Beats of each request formed in parallel; the grant only selects one.
  always @(*) begin : p_gnt_beats
    integer m;
    reg [BEAT_W-1:0] beats;
    lim_gnt_beats = {BEAT_W{1'b0}};
    for (m = 0; m < NUM_MGR; m = m + 1) begin
      beats = {1'b0, req_len_i[m*8+:8]} + 9'd1;
      lim_gnt_beats = lim_gnt_beats | (beats & {BEAT_W{gnt_oh_i[m]}});
    end
  end

  assign lim_same = lim_valid_q && (|(gnt_oh_i & lim_owner_q));

  always @(*) begin : p_sequence_next
    lim_valid_d = lim_valid_q;
    lim_owner_d = lim_owner_q;
    lim_count_d = lim_count_q;
    if (take_i) begin
      if (lim_same) begin
        lim_valid_d = !lim_own_end;
        lim_count_d = lim_own_sum;
      end else begin
        lim_valid_d = !(|(gnt_oh_i & lim_fresh_end));
        lim_owner_d = gnt_oh_i;
        lim_count_d = {{(SEQ_W - BEAT_W) {1'b0}}, lim_gnt_beats};
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lim_valid_q <= 1'b0;
      lim_owner_q <= {NUM_MGR{1'b0}};
      lim_count_q <= {SEQ_W{1'b0}};
    end else begin
      lim_valid_q <= lim_valid_d;
      lim_owner_q <= lim_owner_d;
      lim_count_q <= lim_count_d;
    end
  end

  assign seq_oh_o = lim_owner_q & {NUM_MGR{lim_valid_q}};

endmodule

`default_nettype wire
