// hk_excl_mons: the monitors of the exclusive monitor (hk_excl_mon).
// Function: NUM_MON monitors {valid, rec, pair, start, span, age, failed, tried}, the join order
// of the failed pairs and the replacement pointer. Gives, per park entry (its pair on pk_*_i),
// whether a monitor can be armed for it; for the exclusive write at the unit's s_aw (aw_*_i),
// the monitors holding its pair, the claims ahead of it that overlap it (xw_ahead_o: failed
// pairs that joined before its own, young and armed, or with a read parked after a try),
// whether it passes (armed with its start and span, nothing ahead) and whether its pair leaves
// the failed pairs (xw_leave_o: its armed monitor does not match it). mon_claim_o: the monitors
// that claim. Next state: the clears of hk_excl_clr and of an exclusive read's error beat, the
// failed and tried flags and join order of an exclusive write that acts (its registered
// decision), the arm of a forwarded exclusive read (its pair's record, else a free monitor, else
// the unprotected one at or after the replacement pointer; arm_idx_o; a re-arm without a try
// since the last arm leaves the failed pairs), ages on a 32-cycle prescaler, the hold epoch
// (epoch_o, a pulse every HOLD_T ticks). mon_evt_o: an armed monitor lost to another manager.
// Latency: outputs combinational from the registers and inputs. Handshakes: none.
// Parameters: as hk_excl_mon (checked there).
`default_nettype none

module hk_excl_mons #(
    parameter integer MGR_IDX_W = 1,
    parameter integer MGR_ID_W  = 4,
    parameter integer ADDR_W    = 32,
    parameter integer NUM_MGR   = 2,
    parameter integer NUM_MON   = 2,
    parameter integer PARK      = 4,
    parameter integer PROT      = 512,
    parameter integer HOLD      = 512
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Park entries' pairs
    pk_mgr_i,
    pk_mid_i,
    pk_wait_i,
    pk_mon_ok_o,
    // The exclusive write at s_aw
    aw_legal_i,
    aw_mgr_i,
    aw_mid_i,
    aw_addr_i,
    aw_span_i,
    xw_pair_o,
    xw_ahead_o,
    xw_pass_o,
    xw_leave_o,
    // An exclusive write acts on its registered decision
    xw_act_i,
    xd_pass_i,
    xd_leave_i,
    xd_pair_i,
    // Arm at the forward of a parked exclusive read
    arm_i,
    arm_sel_i,
    arm_lost_i,
    arm_mgr_i,
    arm_mid_i,
    arm_start_i,
    arm_span_i,
    arm_idx_o,
    // Clears
    clr_mon_i,
    clr_mgr_i,
    err_clr_i,
    err_mon_i,
    // Monitor ranges for the clear pipeline, events
    mon_start_o,
    mon_span_o,
    mon_claim_o,
    mon_evt_o,
    epoch_o
);

  // Derived widths (as hk_excl_mon).
  localparam integer NUM_MON_C = (NUM_MON > 1) ? NUM_MON : 1;
  localparam integer PARK_C = (PARK > 1) ? PARK : 1;
  localparam integer NUM_MGR_C = (NUM_MGR > 1) ? NUM_MGR : 1;
  localparam integer MON_IDX_W = (NUM_MON_C > 1) ? $clog2(NUM_MON_C) : 1;
  // Ages count ticks of 2^TICK_W cycles; PROT_T and HOLD_T ticks after an arm are at least PROT
  // and HOLD cycles, and less than 64 cycles more.
  localparam integer TICK_W = 5;
  localparam integer PROT_T = (PROT + (1 << TICK_W) - 1) / (1 << TICK_W) + 1;
  localparam integer HOLD_T = (HOLD + (1 << TICK_W) - 1) / (1 << TICK_W) + 1;
  localparam integer AGE_MAX = (PROT_T > HOLD_T) ? PROT_T : HOLD_T;
  localparam integer AGE_W = $clog2(AGE_MAX + 1);
  // Hold epoch: HOLD_T ticks (HOLD_T >= 2 since HOLD >= 1).
  localparam integer EP_W = $clog2(HOLD_T);
  localparam integer EP_LAST_I = HOLD_T - 1;
  localparam [EP_W-1:0] EP_LAST = EP_LAST_I[EP_W-1:0];
  localparam integer EP_ONE_I = 1;
  localparam [EP_W-1:0] EP_ONE = EP_ONE_I[EP_W-1:0];
  // Join order of the failed pairs: one bit per monitor pair i < j, set when i joined first.
  localparam integer ORD_W = (NUM_MON_C > 1) ? NUM_MON_C * (NUM_MON_C - 1) / 2 : 1;
  localparam integer MSPAN_W = 7;  // bytes - 1 of an exclusive: up to 128 bytes
  localparam [AGE_W-1:0] AGE_TOP = AGE_MAX[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_PROT = PROT_T[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_HOLD = HOLD_T[AGE_W-1:0];
  localparam [TICK_W-1:0] TICK_ONE = {{(TICK_W - 1) {1'b0}}, 1'b1};
  localparam [AGE_W-1:0] AGE_ONE = {{(AGE_W - 1) {1'b0}}, 1'b1};

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Park entries' pairs
  input wire [PARK_C*MGR_IDX_W-1:0] pk_mgr_i;  // entry e: manager index
  input wire [PARK_C*MGR_ID_W-1:0] pk_mid_i;  // entry e: manager ID
  input wire [PARK_C-1:0] pk_wait_i;  // entry e: exclusive read parked, not forwarded, not lost
  output reg [PARK_C-1:0] pk_mon_ok_o;  // a monitor can be armed for entry e
  // The exclusive write at s_aw
  input wire aw_legal_i;  // it is a legal exclusive
  input wire [MGR_IDX_W-1:0] aw_mgr_i;  // its manager index
  input wire [MGR_ID_W-1:0] aw_mid_i;  // its manager ID
  input wire [ADDR_W-1:0] aw_addr_i;  // its AWADDR
  input wire [MSPAN_W-1:0] aw_span_i;  // its bytes - 1
  output wire [NUM_MON_C-1:0] xw_pair_o;  // monitors holding its pair
  output wire [NUM_MON_C-1:0] xw_ahead_o;  // claims ahead of its pair that overlap it
  output wire xw_pass_o;  // it passes (decision input)
  output wire xw_leave_o;  // its pair's armed monitor does not match it (the pair leaves)
  // Act
  input wire xw_act_i;  // the decided exclusive write passes or fails now
  input wire xd_pass_i;  // its decision: pass
  input wire xd_leave_i;  // its decision: its pair leaves the failed pairs
  input wire [NUM_MON_C-1:0] xd_pair_i;  // its decision: the monitor of its pair
  // Arm
  input wire arm_i;  // a parked exclusive read is forwarded: arm a monitor
  input wire [PARK_C-1:0] arm_sel_i;  // its park entry (one-hot)
  input wire arm_lost_i;  // it was overlapped by a younger write: arm as not armed
  input wire [MGR_IDX_W-1:0] arm_mgr_i;  // its manager index
  input wire [MGR_ID_W-1:0] arm_mid_i;  // its manager ID
  input wire [ADDR_W-1:0] arm_start_i;  // its ARADDR
  input wire [MSPAN_W-1:0] arm_span_i;  // its bytes - 1
  output reg [MON_IDX_W-1:0] arm_idx_o;  // the monitor it arms
  // Clears
  input wire [NUM_MON_C-1:0] clr_mon_i;  // monitors overlapped by a forwarded write (c2)
  input wire [MGR_IDX_W-1:0] clr_mgr_i;  // that write's manager index
  input wire err_clr_i;  // an exclusive read's error beat clears its monitor
  input wire [MON_IDX_W-1:0] err_mon_i;  // that monitor
  // Ranges, events
  output wire [NUM_MON_C*ADDR_W-1:0] mon_start_o;  // monitor i: first byte
  output wire [NUM_MON_C*MSPAN_W-1:0] mon_span_o;  // monitor i: bytes - 1
  output wire [NUM_MON_C-1:0] mon_claim_o;  // monitor i claims (young, armed or read parked)
  output reg [NUM_MGR_C-1:0] mon_evt_o;  // manager k's armed monitor lost to another manager
  output wire epoch_o;  // hold epoch boundary (one cycle every HOLD_T ticks)

  genvar g;

  reg [NUM_MON_C-1:0] xm_mon_valid_q;
  reg [NUM_MON_C-1:0] xm_mon_valid_d;
  reg [NUM_MON_C-1:0] xm_mon_rec_q;
  reg [NUM_MON_C-1:0] xm_mon_rec_d;
  reg [NUM_MON_C*MGR_IDX_W-1:0] xm_mon_mgr_q;
  reg [NUM_MON_C*MGR_ID_W-1:0] xm_mon_mid_q;
  reg [NUM_MON_C*ADDR_W-1:0] xm_mon_start_q;
  reg [NUM_MON_C*MSPAN_W-1:0] xm_mon_span_q;
  reg [NUM_MON_C*AGE_W-1:0] xm_mon_age_q;
  reg [NUM_MON_C*AGE_W-1:0] xm_mon_age_d;
  reg [NUM_MON_C-1:0] xm_mon_fail_q;  // its pair failed since its last success
  reg [NUM_MON_C-1:0] xm_mon_fail_d;
  reg [NUM_MON_C-1:0] xm_mon_try_q;  // an exclusive write of its pair acted since its arm
  reg [NUM_MON_C-1:0] xm_mon_try_d;
  reg [ORD_W-1:0] xm_ord_q;  // join order of failed pairs (bit of i < j: i joined first)
  reg [ORD_W-1:0] xm_ord_d;
  reg [NUM_MON_C-1:0] xm_mon_rr_q;  // replacement pointer: monitors at or above it
  reg [NUM_MON_C-1:0] xm_mon_rr_d;


  // ---------------------------------------------------------------------------------------
  // Monitor availability: pair records per park entry, free monitors, replaceable monitors.
  // ---------------------------------------------------------------------------------------
  reg [PARK_C*NUM_MON_C-1:0] xm_pk_rec_hit;  // entry e's pair recorded in monitor m
  reg [NUM_MON_C-1:0] xm_mon_unprot;  // armed at least PROT cycles ago
  reg [NUM_MON_C-1:0] xm_free0_1h;  // lowest monitor not armed and without a record
  reg [NUM_MON_C-1:0] xm_free_1h;  // lowest monitor not armed

  always @(*) begin : p_rec_hit
    integer e;
    integer m;
    reg [MGR_IDX_W-1:0] pmgr;
    reg [MGR_ID_W-1:0] pmid;
    for (e = 0; e < PARK_C; e = e + 1) begin
      pmgr = pk_mgr_i[e*MGR_IDX_W+:MGR_IDX_W];
      pmid = pk_mid_i[e*MGR_ID_W+:MGR_ID_W];
      for (m = 0; m < NUM_MON_C; m = m + 1) begin
        xm_pk_rec_hit[e*NUM_MON_C+m] = xm_mon_rec_q[m] &&
            (xm_mon_mgr_q[m*MGR_IDX_W+:MGR_IDX_W] == pmgr) &&
            (xm_mon_mid_q[m*MGR_ID_W+:MGR_ID_W] == pmid);
      end
    end
  end

  always @(*) begin : p_free
    integer m;
    integer j;
    reg lower0;
    reg lower;
    for (m = 0; m < NUM_MON_C; m = m + 1) begin
      lower0 = 1'b0;
      lower  = 1'b0;
      for (j = 0; j < m; j = j + 1) begin
        lower0 = lower0 || (!xm_mon_valid_q[j] && !xm_mon_rec_q[j]);
        lower  = lower || !xm_mon_valid_q[j];
      end
      xm_free0_1h[m] = !xm_mon_valid_q[m] && !xm_mon_rec_q[m] && !lower0;
      xm_free_1h[m] = !xm_mon_valid_q[m] && !lower;
      xm_mon_unprot[m] = xm_mon_valid_q[m] && (xm_mon_age_q[m*AGE_W+:AGE_W] >= AGE_PROT);
    end
  end

  always @(*) begin : p_mon_ok
    integer e;
    for (e = 0; e < PARK_C; e = e + 1) begin
      pk_mon_ok_o[e] = (|xm_pk_rec_hit[e*NUM_MON_C+:NUM_MON_C]) || !(&xm_mon_valid_q) ||
          (|xm_mon_unprot);
    end
  end

  wire [NUM_MON_C-1:0] xm_victim_1h;
  wire [NUM_MON_C-1:0] xm_victim_above;

  hk_rr_pick #(
      .N(NUM_MON_C)
  ) u_victim_pick (
      .req_i  (xm_mon_unprot),
      .mask_i (xm_mon_rr_q),
      .gnt_o  (xm_victim_1h),
      .above_o(xm_victim_above)
  );

  // ---------------------------------------------------------------------------------------
  // Join order and claims. Failed pairs are ordered by the act of their first failure since
  // their last success; one write acts per cycle, so no two join together and the order is
  // total. A failed pair claims while its monitor is young and armed, or its pair's exclusive
  // read is parked (taken, not forwarded, not lost) and the pair has tried an exclusive write
  // since the monitor's arm: reads alone never renew a claim.
  // ---------------------------------------------------------------------------------------
  // Bit of the monitor pair i < j in xm_ord_q: i * NUM_MON - i * (i + 1) / 2 + (j - i - 1).
  reg [NUM_MON_C*NUM_MON_C-1:0] xm_before;  // bit m*N+w: m's pair joined before w's (m != w)
  reg [NUM_MON_C-1:0] xm_mon_claim;

  always @(*) begin : p_before
    integer m;
    integer w;
    xm_before = {(NUM_MON_C * NUM_MON_C) {1'b0}};
    for (m = 0; m < NUM_MON_C; m = m + 1) begin
      for (w = 0; w < NUM_MON_C; w = w + 1) begin
        if (m < w) begin
          xm_before[m*NUM_MON_C+w] = xm_ord_q[m*NUM_MON_C-(m*(m+1))/2+(w-m-1)];
        end else if (m > w) begin
          xm_before[m*NUM_MON_C+w] = !xm_ord_q[w*NUM_MON_C-(w*(w+1))/2+(m-w-1)];
        end
      end
    end
  end

  always @(*) begin : p_claim
    integer e;
    integer m;
    reg parked;
    for (m = 0; m < NUM_MON_C; m = m + 1) begin
      parked = 1'b0;
      for (e = 0; e < PARK_C; e = e + 1) begin
        parked = parked || (pk_wait_i[e] && xm_pk_rec_hit[e*NUM_MON_C+m]);
      end
      xm_mon_claim[m] = xm_mon_rec_q[m] && xm_mon_fail_q[m] &&
          (xm_mon_age_q[m*AGE_W+:AGE_W] < AGE_HOLD) &&
          (xm_mon_valid_q[m] || (parked && xm_mon_try_q[m]));
    end
  end

  assign mon_claim_o = xm_mon_claim;

  // ---------------------------------------------------------------------------------------
  // Exclusive write decision (from the s_aw inputs and the monitor registers).
  // ---------------------------------------------------------------------------------------
  reg [NUM_MON_C-1:0] xm_xw_pair;  // monitor holding the write's pair
  reg [NUM_MON_C-1:0] xm_xw_match;  // ... armed with its start and span
  reg [NUM_MON_C-1:0] xm_xw_ahead;  // a claim ahead of the write's pair that overlaps it
  reg xm_xw_fail;  // the write's pair has failed since its last success

  always @(*) begin : p_xw_pair
    integer m;
    xm_xw_fail = 1'b0;
    for (m = 0; m < NUM_MON_C; m = m + 1) begin
      xm_xw_pair[m] = xm_mon_rec_q[m] && (xm_mon_mgr_q[m*MGR_IDX_W+:MGR_IDX_W] == aw_mgr_i) &&
          (xm_mon_mid_q[m*MGR_ID_W+:MGR_ID_W] == aw_mid_i);
      xm_xw_match[m] = xm_xw_pair[m] && xm_mon_valid_q[m] &&
          (xm_mon_start_q[m*ADDR_W+:ADDR_W] == aw_addr_i) &&
          (xm_mon_span_q[m*MSPAN_W+:MSPAN_W] == aw_span_i);
      xm_xw_fail = xm_xw_fail || (xm_xw_pair[m] && xm_mon_fail_q[m]);
    end
  end

  // Both ranges are aligned blocks of at most 128 bytes (the write is legal when this counts):
  // they overlap when they agree above the larger block's offset bits. A claim of monitor m is
  // ahead when the write's pair has not failed or joined after m's.
  always @(*) begin : p_xw_ahead
    integer m;
    reg [ADDR_W-1:0] keep;
    for (m = 0; m < NUM_MON_C; m = m + 1) begin
      keep = ~{{(ADDR_W - MSPAN_W) {1'b0}}, (aw_span_i | xm_mon_span_q[m*MSPAN_W+:MSPAN_W])};
      xm_xw_ahead[m] = xm_mon_claim[m] && !xm_xw_pair[m] &&
          (!xm_xw_fail || (|(xm_xw_pair & xm_before[m*NUM_MON_C+:NUM_MON_C]))) &&
          (((aw_addr_i ^ xm_mon_start_q[m*ADDR_W+:ADDR_W]) & keep) == {ADDR_W{1'b0}});
    end
  end

  assign xw_pass_o  = aw_legal_i && (|xm_xw_match) && !(|xm_xw_ahead);
  // The pair's monitor is armed with another range, or the write is not legal: the pair has
  // left its sequence and gives up its place among the failed pairs.
  assign xw_leave_o = (|(xm_xw_pair & xm_mon_valid_q)) && !(aw_legal_i && (|xm_xw_match));
  assign xw_pair_o  = xm_xw_pair;
  assign xw_ahead_o = xm_xw_ahead;

  // ---------------------------------------------------------------------------------------
  // Arming at the forward of an exclusive park entry (arm_sel_i): its pair's record, else a free
  // monitor (one without a record first), else the replacement pick.
  // ---------------------------------------------------------------------------------------
  reg [NUM_MON_C-1:0] xm_arm_hit;
  reg [NUM_MON_C-1:0] xm_arm_1h;
  wire xm_arm_replace = !(|xm_arm_hit) && (&xm_mon_valid_q);

  always @(*) begin : p_arm
    integer e;
    integer m;
    xm_arm_hit = {NUM_MON_C{1'b0}};
    for (e = 0; e < PARK_C; e = e + 1) begin
      if (arm_sel_i[e]) begin
        xm_arm_hit = xm_arm_hit | xm_pk_rec_hit[e*NUM_MON_C+:NUM_MON_C];
      end
    end
    if (|xm_arm_hit) begin
      xm_arm_1h = xm_arm_hit;
    end else if (|xm_free0_1h) begin
      xm_arm_1h = xm_free0_1h;
    end else if (!(&xm_mon_valid_q)) begin
      xm_arm_1h = xm_free_1h;
    end else begin
      xm_arm_1h = xm_victim_1h;
    end
    arm_idx_o = {MON_IDX_W{1'b0}};
    for (m = 0; m < NUM_MON_C; m = m + 1) begin
      if (xm_arm_1h[m]) begin
        arm_idx_o = arm_idx_o | m[MON_IDX_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Monitor next state: clears (c2 write, error beat), arm, age, failed and tried flags, join
  // order, replacement pointer, hold epoch.
  // ---------------------------------------------------------------------------------------
  // Age tick: a free-running prescaler.
  reg [TICK_W-1:0] xm_tick_cnt_q;
  wire xm_tick = (xm_tick_cnt_q == {TICK_W{1'b1}});
  // Hold epoch: counts ticks 0..HOLD_T-1; its boundary paces the cap of a held failing B.
  reg [EP_W-1:0] xm_ep_cnt_q;
  wire xm_ep_end = xm_tick && (xm_ep_cnt_q == EP_LAST);
  assign epoch_o = xm_ep_end;

  always @(*) begin : p_mon_next
    integer m;
    reg [AGE_W-1:0] age;
    integer j;
    j              = 0;
    xm_mon_valid_d = xm_mon_valid_q & ~clr_mon_i;
    xm_mon_rec_d   = xm_mon_rec_q;
    xm_mon_age_d   = xm_mon_age_q;
    xm_mon_fail_d  = xm_mon_fail_q;
    xm_mon_try_d   = xm_mon_try_q;
    xm_ord_d       = xm_ord_q;
    for (m = 0; m < NUM_MON_C; m = m + 1) begin
      if (err_clr_i && (err_mon_i == m[MON_IDX_W-1:0])) begin
        xm_mon_valid_d[m] = 1'b0;
      end
      age = xm_mon_age_q[m*AGE_W+:AGE_W];
      if (xm_tick && (age != AGE_TOP)) begin
        xm_mon_age_d[m*AGE_W+:AGE_W] = age + AGE_ONE;
      end
      // A success or a write that its armed monitor does not match leaves the failed pairs; a
      // first failure joins them behind every other.
      if (xw_act_i && xd_pair_i[m]) begin
        xm_mon_try_d[m] = 1'b1;
        if (xd_pass_i || xd_leave_i) begin
          xm_mon_fail_d[m] = 1'b0;
        end else if (!xm_mon_fail_q[m]) begin
          xm_mon_fail_d[m] = 1'b1;
          for (j = 0; j < NUM_MON_C; j = j + 1) begin
            if (j < m) begin
              xm_ord_d[j*NUM_MON_C-(j*(j+1))/2+(m-j-1)] = 1'b1;
            end else if (j > m) begin
              xm_ord_d[m*NUM_MON_C-(m*(m+1))/2+(j-m-1)] = 1'b0;
            end
          end
        end
      end
      // The arm overrides the clears of this cycle: a clear of an older write must not touch
      // the new monitor, and a younger one is in arm_lost_i through the park compare. No write
      // acts in an arm's cycle (the unit blocks arms from a decision to its act). A re-arm
      // keeps the pair failed only after a try: a pair that reads again without writing (a
      // poll) leaves the failed pairs.
      if (arm_i && xm_arm_1h[m]) begin
        xm_mon_valid_d[m] = !arm_lost_i;
        xm_mon_rec_d[m] = 1'b1;
        xm_mon_age_d[m*AGE_W+:AGE_W] = {AGE_W{1'b0}};
        xm_mon_try_d[m] = 1'b0;
        if (!xm_arm_hit[m] || !xm_mon_try_q[m]) begin
          xm_mon_fail_d[m] = 1'b0;
        end
      end
    end
  end

  always @(*) begin
    xm_mon_rr_d = xm_mon_rr_q;
    if (arm_i && xm_arm_replace) begin
      xm_mon_rr_d = xm_victim_above;
    end
  end

  generate
    for (g = 0; g < NUM_MON_C; g = g + 1) begin : g_mon
      always @(posedge clk_i) begin
        if (arm_i && xm_arm_1h[g]) begin
          xm_mon_mgr_q[g*MGR_IDX_W+:MGR_IDX_W] <= arm_mgr_i;
          xm_mon_mid_q[g*MGR_ID_W+:MGR_ID_W]   <= arm_mid_i;
          xm_mon_start_q[g*ADDR_W+:ADDR_W]     <= arm_start_i;
          xm_mon_span_q[g*MSPAN_W+:MSPAN_W]    <= arm_span_i;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Events: an armed monitor of manager k cleared by a write of another manager, or replaced
  // by an exclusive read of another manager (combinational; the unit registers them).
  // ---------------------------------------------------------------------------------------
  always @(*) begin : p_evt
    integer k;
    integer m;
    reg [MGR_IDX_W-1:0] own;
    mon_evt_o = {NUM_MGR_C{1'b0}};
    for (k = 0; k < NUM_MGR_C; k = k + 1) begin
      for (m = 0; m < NUM_MON_C; m = m + 1) begin
        own = xm_mon_mgr_q[m*MGR_IDX_W+:MGR_IDX_W];
        if ((own == k[MGR_IDX_W-1:0]) && xm_mon_valid_q[m] &&
            ((clr_mon_i[m] && (clr_mgr_i != own)) ||
             (arm_i && xm_arm_replace && xm_arm_1h[m] && (arm_mgr_i != own)))) begin
          mon_evt_o[k] = 1'b1;
        end
      end
    end
  end

  assign mon_start_o = xm_mon_start_q;
  assign mon_span_o  = xm_mon_span_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xm_mon_valid_q <= {NUM_MON_C{1'b0}};
      xm_mon_rec_q   <= {NUM_MON_C{1'b0}};
      xm_mon_age_q   <= {(NUM_MON_C * AGE_W) {1'b0}};
      xm_mon_fail_q  <= {NUM_MON_C{1'b0}};
      xm_mon_try_q   <= {NUM_MON_C{1'b0}};
      xm_ord_q       <= {ORD_W{1'b0}};
      xm_mon_rr_q    <= {NUM_MON_C{1'b1}};
      xm_tick_cnt_q  <= {TICK_W{1'b0}};
      xm_ep_cnt_q    <= {EP_W{1'b0}};
    end else begin
      xm_mon_valid_q <= xm_mon_valid_d;
      xm_mon_rec_q   <= xm_mon_rec_d;
      xm_mon_age_q   <= xm_mon_age_d;
      xm_mon_fail_q  <= xm_mon_fail_d;
      xm_mon_try_q   <= xm_mon_try_d;
      xm_ord_q       <= xm_ord_d;
      xm_mon_rr_q    <= xm_mon_rr_d;
      xm_tick_cnt_q  <= xm_tick_cnt_q + TICK_ONE;
      if (xm_ep_end) begin
        xm_ep_cnt_q <= {EP_W{1'b0}};
      end else if (xm_tick) begin
        xm_ep_cnt_q <= xm_ep_cnt_q + EP_ONE;
      end
    end
  end

endmodule

`default_nettype wire
