// Hickory-AXI checker: hk_fault_log (fault-record FIFO, lost counter and bitmap, first fault),
// bound to every instance; ports only. Written from the firewall and fault log page, sections
// "Event sources", "Record", "Logging rules", "Pipeline and timing", "Buffers", not from the
// RTL. The checker keeps its own model of the log:
//   - NUM_EVT = 3 NUM_MGR + 2 NUM_SUB sources: 2m / 2m + 1 decode error of a read / write of
//     fabric manager m (subordinate index 0), 2 NUM_MGR + 2s / + 1 firewall denial of a read /
//     write at subordinate s, 2 NUM_MGR + 2 NUM_SUB + m WLAST fault of manager m (a write,
//     subordinate index 0);
//   - selection, two levels: L1 per group of 8 sources the first valid event at or after the
//     group's pointer, else the lowest; L2 the first valid group at or after the group pointer,
//     else the lowest; L2 moves the group pointer past the selected group and that group's
//     pointer past its selected source, used by L1 from the next cycle;
//   - L3 (two cycles after the event): the selected record is written into the FIFO if it
//     holds fewer than DEPTH records or is popped in that cycle; every other event is lost;
//     the first-fault register takes the selected record of the first cycle with an event
//     after reset or a first-fault clear (a record selected in the clear's cycle is the new
//     first fault);
//   - the FIFO count, head record (source record, direction, subordinate index, time of the
//     event's arrival) and first fault three cycles after the event; logged_o and lost_evt_o
//     pulse three cycles after; FLOG_LOST (saturating) and the lost-event bitmap four cycles
//     after; a clear zeroes them at the end of its cycle, and losses of the clear's cycle
//     count after it; the counter and bitmap ports are not compared in the one cycle after a
//     clear, which no register read can see (a register-bus request takes three cycles, so
//     the next access cycle is at least two cycles later);
//   - OVF is sticky until a clear and set whenever FLOG_LOST is not zero.
// Model state is reset with the unit (reset empties the FIFO and discards the pipeline).

`ifndef HK_FAULT_LOG_CHK_SV
`define HK_FAULT_LOG_CHK_SV

module hk_fault_log_chk #(
    parameter  integer NUM_MGR    = 2,
    parameter  integer NUM_SUB    = 3,
    parameter  integer ADDR_W     = 32,
    parameter  integer MGR_ID_W   = 4,
    parameter  integer FW_REGIONS = 4,
    parameter  integer DEPTH      = 4,
    parameter  integer LOST_W     = 32,
    localparam integer NUM_EVT    = 3 * NUM_MGR + 2 * NUM_SUB,
    localparam integer SRC_W      = ADDR_W + MGR_ID_W + 37,
    localparam integer ENT_W      = SRC_W + 1 + 4 + 32
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [      NUM_EVT-1:0] evt_valid_i,
    input logic [NUM_EVT*SRC_W-1:0] evt_rec_i,
    input logic [             31:0] time_i,
    input logic                     head_valid_o,
    input logic [        ENT_W-1:0] head_o,
    input logic                     pop_i,
    input logic                     first_valid_o,
    input logic [        ENT_W-1:0] first_o,
    input logic                     clr_first_i,
    input logic [              7:0] count_o,
    input logic [       LOST_W-1:0] lost_o,
    input logic [      NUM_EVT-1:0] lost_map_o,
    input logic                     ovf_o,
    input logic                     clr_lost_i,
    input logic                     logged_o,
    input logic                     lost_evt_o
);
  `include "hk_axi_defs.vh"
  `include "hk_fw.vh"

  if (SRC_W != HK_FLT_SRC_W || ENT_W != HK_FLT_ENTRY_W || LOST_W != 32) begin : g_bad_widths
    initial $fatal(1, "ERROR: hk_fault_log_chk: widths differ from hk_fw.vh");
  end

  localparam integer GRP = 8;  // sources per L1 group
  localparam integer NUM_GRP = (NUM_EVT + GRP - 1) / GRP;
  localparam integer FW_EVT = 2 * NUM_MGR;  // first firewall source
  localparam integer WL_EVT = 2 * NUM_MGR + 2 * NUM_SUB;  // first WLAST-fault source

  // The rules apply from the second rising edge that samples the reset asserted.
  logic reset_seen;
  initial begin : p_reset_seen
    reset_seen = 1'b0;
    @(posedge clk_i iff !rst_ni);
    @(posedge clk_i);
    reset_seen = 1'b1;
  end
  logic off;
  assign off = !rst_ni || !reset_seen;

  // Log entry of source s (page, "Event sources" and "Record").
  function automatic logic [ENT_W-1:0] entry_of(int s, logic [SRC_W-1:0] rec, logic [31:0] t);
    logic [ENT_W-1:0] e;
    logic wr;
    int sub;
    if (s < FW_EVT) begin
      wr  = s[0];
      sub = 0;
    end else if (s < WL_EVT) begin
      wr  = (s - FW_EVT) % 2 == 1;
      sub = (s - FW_EVT) / 2;
    end else begin
      wr  = 1'b1;
      sub = 0;
    end
    e = '0;
    e[SRC_W-1:0] = rec;
    e[HK_FLT_WRITE_BIT] = wr;
    e[HK_FLT_SUB_LSB+:HK_FLT_IDX_W] = HK_FLT_IDX_W'(sub);
    e[HK_FLT_TIME_LSB+:HK_FLT_TIME_W] = t;
    return e;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Model state.
  // ------------------------------------------------------------------------------------------
  int src_ptr_q[NUM_GRP];  // per group: the pick starts at this source of the group (0..7)
  int grp_ptr_q;  // the group pick starts at this group
  // L1 registers: the events of the cycle before, their records and time, the group picks.
  logic [NUM_EVT-1:0] ev1_q;
  logic [NUM_EVT*SRC_W-1:0] rec1_q;
  logic [31:0] time1_q;
  int pick1_q[NUM_GRP];  // selected source of each group, -1 when none
  // L2 registers: the events, the selected source and its entry.
  logic [NUM_EVT-1:0] ev2_q;
  int sel2_q;  // -1 when none
  logic [ENT_W-1:0] ent2_q;
  // L3 registers: lost events, their sources, the pulses.
  int lost3_q;
  logic [NUM_EVT-1:0] lsrc3_q;
  logic logged3_q;
  logic lostevt3_q;
  // FIFO, first fault, counter, bitmap, flag.
  logic [ENT_W-1:0] fifo_q[DEPTH];
  int cnt_q;
  logic first_v_q;
  logic [ENT_W-1:0] first_q;
  logic [LOST_W-1:0] lost_q;
  logic [NUM_EVT-1:0] map_q;

  // L1 picks of this cycle's events.
  int pick1[NUM_GRP];
  always_comb begin
    for (int g = 0; g < NUM_GRP; g++) begin
      pick1[g] = -1;
      for (int k = GRP - 1; k >= 0; k--) begin
        if (g * GRP + k < NUM_EVT && evt_valid_i[g*GRP+k]) pick1[g] = g * GRP + k;
      end
      for (int k = GRP - 1; k >= 0; k--) begin
        if (k >= src_ptr_q[g] && g * GRP + k < NUM_EVT && evt_valid_i[g*GRP+k])
          pick1[g] = g * GRP + k;
      end
    end
  end

  // L2 pick of the L1 results.
  int sel2_grp;
  always_comb begin
    sel2_grp = -1;
    for (int g = NUM_GRP - 1; g >= 0; g--) if (pick1_q[g] >= 0) sel2_grp = g;
    for (int g = NUM_GRP - 1; g >= 0; g--) if (g >= grp_ptr_q && pick1_q[g] >= 0) sel2_grp = g;
  end

  // L3: push and losses.
  logic l3_push;
  logic l3_pop;
  int   l3_events;
  always_comb begin
    l3_events = 0;
    for (int e = 0; e < NUM_EVT; e++) if (ev2_q[e]) l3_events++;
  end
  assign l3_pop  = pop_i && cnt_q > 0;
  assign l3_push = sel2_q >= 0 && (cnt_q < DEPTH || l3_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_model
    if (!rst_ni) begin
      for (int g = 0; g < NUM_GRP; g++) begin
        src_ptr_q[g] <= 0;
        pick1_q[g]   <= -1;
      end
      grp_ptr_q <= 0;
      ev1_q <= '0;
      rec1_q <= '0;
      time1_q <= '0;
      ev2_q <= '0;
      sel2_q <= -1;
      ent2_q <= '0;
      lost3_q <= 0;
      lsrc3_q <= '0;
      logged3_q <= 1'b0;
      lostevt3_q <= 1'b0;
      for (int i = 0; i < DEPTH; i++) fifo_q[i] <= '0;
      cnt_q <= 0;
      first_v_q <= 1'b0;
      first_q <= '0;
      lost_q <= '0;
      map_q <= '0;
    end else begin
      // L1
      ev1_q   <= evt_valid_i;
      rec1_q  <= evt_rec_i;
      time1_q <= time_i;
      pick1_q <= pick1;
      // L2: selection and pointers.
      ev2_q   <= ev1_q;
      if (sel2_grp >= 0) begin
        sel2_q <= pick1_q[sel2_grp];
        ent2_q <= entry_of(pick1_q[sel2_grp], rec1_q[pick1_q[sel2_grp]*SRC_W+:SRC_W], time1_q);
        grp_ptr_q <= (sel2_grp + 1) % NUM_GRP;
        src_ptr_q[sel2_grp] <= (pick1_q[sel2_grp] - sel2_grp * GRP + 1) % GRP;
      end else begin
        sel2_q <= -1;
      end
      // L3: FIFO, losses, first fault.
      begin
        logic [ENT_W-1:0] f[DEPTH];
        int n;
        logic [NUM_EVT-1:0] ls;
        f = fifo_q;
        n = cnt_q;
        if (l3_pop) begin
          for (int i = 0; i < DEPTH - 1; i++) f[i] = f[i+1];
          n = n - 1;
        end
        if (l3_push) begin
          f[n] = ent2_q;
          n = n + 1;
        end
        fifo_q <= f;
        cnt_q  <= n;
        ls = ev2_q;
        if (l3_push) ls[sel2_q] = 1'b0;
        lsrc3_q <= ls;
        lost3_q <= l3_events - (l3_push ? 1 : 0);
        logged3_q <= l3_push;
        lostevt3_q <= l3_events > (l3_push ? 1 : 0);
      end
      if (clr_first_i) begin
        first_v_q <= sel2_q >= 0;
        first_q   <= ent2_q;
      end else if (!first_v_q && sel2_q >= 0) begin
        first_v_q <= 1'b1;
        first_q   <= ent2_q;
      end
      // L4: counter and bitmap.
      if (clr_lost_i) begin
        lost_q <= '0;
        map_q  <= '0;
      end else begin
        lost_q <= (33'(lost_q) + 33'(lost3_q) > 33'(32'hFFFF_FFFF)) ? '1 :
            lost_q + LOST_W'(lost3_q);
        map_q <= map_q | lsrc3_q;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Rules.
  // ------------------------------------------------------------------------------------------
  a_count :
  assert property (@(posedge clk_i) disable iff (off) int'(count_o) == cnt_q)
  else $error("%m: FIFO count %0d, expected %0d", count_o, cnt_q);

  a_head_valid :
  assert property (@(posedge clk_i) disable iff (off) head_valid_o == (cnt_q != 0))
  else $error("%m: head_valid %b with %0d records expected", head_valid_o, cnt_q);

  a_head_record :
  assert property (@(posedge clk_i) disable iff (off) !head_valid_o || head_o == fifo_q[0])
  else $error("%m: head record 0x%0h, expected 0x%0h", head_o, fifo_q[0]);

  a_first_valid :
  assert property (@(posedge clk_i) disable iff (off) first_valid_o == first_v_q)
  else $error("%m: first_valid %b, expected %b", first_valid_o, first_v_q);

  a_first_record :
  assert property (@(posedge clk_i) disable iff (off) !first_valid_o || first_o == first_q)
  else $error("%m: first-fault record 0x%0h, expected 0x%0h", first_o, first_q);

  a_logged :
  assert property (@(posedge clk_i) disable iff (off) logged_o == logged3_q)
  else $error("%m: logged %b, a record entered the FIFO %b", logged_o, logged3_q);

  a_lost_evt :
  assert property (@(posedge clk_i) disable iff (off) lost_evt_o == lostevt3_q)
  else $error("%m: lost_evt %b, events lost %b", lost_evt_o, lostevt3_q);

  a_lost_count :
  assert property (@(posedge clk_i) disable iff (off) $past(clr_lost_i) || lost_o == lost_q)
  else $error("%m: FLOG_LOST %0d, expected %0d", lost_o, lost_q);

  a_lost_map :
  assert property (@(posedge clk_i) disable iff (off) $past(clr_lost_i) || lost_map_o == map_q)
  else $error("%m: lost-event bitmap 0x%0h, expected 0x%0h", lost_map_o, map_q);

  a_ovf_with_lost :
  assert property (@(posedge clk_i) disable iff (off) lost_o == '0 || ovf_o)
  else $error("%m: FLOG_LOST is %0d with OVF 0", lost_o);

  a_ovf_sticky :
  assert property (@(posedge clk_i) disable iff (off) !$past(
      ovf_o
  ) || ovf_o || $past(
      clr_lost_i
  ) || $past(
      clr_lost_i, 2
  ))
  else $error("%m: OVF fell without a clear");
endmodule

`endif  // HK_FAULT_LOG_CHK_SV
