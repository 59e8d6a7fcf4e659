// hk_mgr_wr_path: write path of one manager node. AW: hk_addr_dec (rule region into the
// payload, 4 KB crossing), the write hk_id_remap, steering of the remapper output to the
// request crossbar or (decode error, 4 KB crossing) to the error responder. W: the W buffer
// (W_BUF_DEPTH beats, 0: none), then the W-route FIFO {AWLEN = 0, AWLEN, decode error,
// subordinate} that sends each burst to its AW's destination; the counted last beat (beat
// AWLEN) ends the burst whatever WLAST says (WLAST out = counted last); a mismatch pulses
// wflt_valid_o once per burst, one cycle after the first mismatching beat leaves the buffer.
// B: the write-response reorder table hk_rob_wr (per-ID order, atomics' B held until their
// read is done), the ID restore through the write remapper, the write completion on the
// handshake into the B slice. Second lookup port: the manager ID of an atomic's R beat.
// Latency: AW one cycle from aw_valid_i to aw_valid_o (remapper output register; its skid
// entry adds none); W one cycle from w_valid_i to w_valid_o (the W buffer; zero without it)
// once the burst's AW has left; B one cycle from b_valid_i to mb_valid_o for a direct B.
// Handshakes: valid/ready streams; every output valid is held with its payload until taken.
// The W-route FIFO is written in the cycle an AW leaves the skid buffer and popped on the
// handshake of the counted last beat; W beats move only while its head names their destination.
// Ordering: one AW at a time leaves the skid buffer, in manager order, in the cycle of its
// grant, so the W-route FIFO holds this manager's AWs in grant order (W-ordering rule).
// obs_*: register outputs of the remapper and the reorder table (snapshot observation).
// Parameters: as hk_mgr_node (architecture specification, "Manager node"); W_BUF_DEPTH >= 0.
`default_nettype none

module hk_mgr_wr_path #(
    parameter integer                        NUM_SUB     = 1,
    parameter integer                        SUB_IDX_W   = 1,
    parameter integer                        ADDR_W      = 32,
    parameter integer                        DATA_W      = 64,
    parameter integer                        USER_W      = 1,
    parameter integer                        MGR_ID_W    = 4,
    parameter integer                        RID_W       = 2,
    parameter integer                        MAX_OUT_WR  = 4,
    parameter integer                        W_BUF_DEPTH = 4,
    parameter integer                        NUM_RULES   = 1,
    parameter         [NUM_RULES*ADDR_W-1:0] RULE_BASE   = {(NUM_RULES * ADDR_W) {1'b0}},
    parameter         [NUM_RULES*ADDR_W-1:0] RULE_MASK   = {(NUM_RULES * ADDR_W) {1'b0}},
    parameter         [     NUM_RULES*4-1:0] RULE_SUB    = {(NUM_RULES * 4) {1'b0}},
    parameter         [     NUM_RULES*4-1:0] RULE_REGION = {(NUM_RULES * 4) {1'b0}}
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // AW and W from the manager-port slices
    aw_valid_i,
    aw_ready_o,
    aw_id_i,
    aw_payload_i,
    w_valid_i,
    w_ready_o,
    w_payload_i,
    // B into the manager-port slice
    mb_valid_o,
    mb_ready_i,
    mb_id_o,
    mb_resp_o,
    // AW and W to the request crossbar
    aw_valid_o,
    aw_ready_i,
    aw_rid_o,
    aw_sub_o,
    aw_payload_o,
    w_valid_o,
    w_ready_i,
    w_sub_o,
    w_payload_o,
    // B from the response crossbar
    b_valid_i,
    b_ready_o,
    b_rid_i,
    b_resp_i,
    // Error responder: decode-error AW and its W beats
    esb_aw_valid_o,
    esb_aw_ready_i,
    esb_aw_rid_o,
    esb_aw_payload_o,
    esb_aw_cross_o,
    esb_w_valid_o,
    esb_w_ready_i,
    esb_w_last_o,
    // Atomic read data: ID lookup and read done
    atom_rid_i,
    atom_id_o,
    atom_done_i,
    // WLAST fault event
    wflt_valid_o,
    wflt_len_o,
    // Status
    idle_o,
    stall_full_o,
    // Latency unit: tags (observation only)
    lat_alloc_o,
    lat_alloc_tag_o,
    lat_b_dlv_o,
    lat_b_tag_o,
    // Snapshot observation (register outputs)
    obs_valid_o,
    obs_id_o,
    obs_dest_o,
    obs_cnt_o,
    obs_total_o,
    obs_held_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"

  // W-route FIFO entry {AWLEN = 0, AWLEN, decode error, subordinate index}.
  localparam integer WRT_SUB_LSB = 0;
  localparam integer WRT_ERR_BIT = WRT_SUB_LSB + SUB_IDX_W;
  localparam integer WRT_LEN_LSB = WRT_ERR_BIT + 1;
  localparam integer WRT_LEN0_BIT = WRT_LEN_LSB + HK_LEN_W;
  localparam integer WRT_W = WRT_LEN0_BIT + 1;
  // Remapper payload: the AX payload and the 4 KB crossing flag above it.
  localparam integer RMP_CROSS_BIT = HK_AX_W;
  localparam integer RMP_W = HK_AX_W + 1;
  localparam [HK_LEN_W-1:0] LEN_ZERO = {HK_LEN_W{1'b0}};
  localparam [HK_LEN_W-1:0] LEN_ONE = {{(HK_LEN_W - 1) {1'b0}}, 1'b1};
  localparam integer WRT_CNT_W = $clog2(MAX_OUT_WR + 1);
  localparam integer TAG_W = (MAX_OUT_WR > 1) ? $clog2(MAX_OUT_WR) : 1;
  localparam integer NUM_RID = 1 << RID_W;
  localparam integer CNT_W = $clog2(MAX_OUT_WR + 1);  // remapper and held count width

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // AW and W from the manager-port slices
  input wire aw_valid_i;  // AW valid
  output wire aw_ready_o;  // AW taken by the remapper
  input wire [MGR_ID_W-1:0] aw_id_i;  // AWID
  input wire [HK_AX_W-1:0] aw_payload_i;  // AX payload, region 0
  input wire w_valid_i;  // W beat valid
  output wire w_ready_o;  // W beat taken
  input wire [HK_W_W-1:0] w_payload_i;  // W payload
  // B into the manager-port slice
  output wire mb_valid_o;  // B valid
  input wire mb_ready_i;  // B taken by the slice
  output wire [MGR_ID_W-1:0] mb_id_o;  // BID (restored)
  output wire [HK_RESP_W-1:0] mb_resp_o;  // BRESP
  // AW and W to the request crossbar
  output wire aw_valid_o;  // AW valid (decoded to a subordinate)
  input wire aw_ready_i;  // AW granted and taken
  output wire [RID_W-1:0] aw_rid_o;  // remapped ID
  output wire [SUB_IDX_W-1:0] aw_sub_o;  // destination subordinate
  output wire [HK_AX_W-1:0] aw_payload_o;  // AX payload with region
  output wire w_valid_o;  // W beat valid (head of the W-route FIFO is a subordinate)
  input wire w_ready_i;  // W beat taken
  output wire [SUB_IDX_W-1:0] w_sub_o;  // destination subordinate of the beat
  output wire [HK_W_W-1:0] w_payload_o;  // W payload
  // B from the response crossbar
  input wire b_valid_i;  // B valid
  output wire b_ready_o;  // B taken
  input wire [RID_W-1:0] b_rid_i;  // remapped ID
  input wire [HK_RESP_W-1:0] b_resp_i;  // BRESP
  // Error responder
  output wire esb_aw_valid_o;  // decode-error AW valid
  input wire esb_aw_ready_i;  // taken by the responder
  output wire [RID_W-1:0] esb_aw_rid_o;  // remapped ID
  output wire [HK_AX_W-1:0] esb_aw_payload_o;  // AX payload (address, len, atop, manager ID)
  output wire esb_aw_cross_o;  // the AW's burst crosses 4 KB (else: no rule matched)
  output wire esb_w_valid_o;  // W beat of a decode-error write
  input wire esb_w_ready_i;  // taken and dropped by the responder
  output wire esb_w_last_o;  // the beat is the burst's counted last
  // Atomic read data
  input wire [RID_W-1:0] atom_rid_i;  // write rid of an atomic's R beat
  output wire [MGR_ID_W-1:0] atom_id_o;  // its manager ID
  input wire atom_done_i;  // the atomic's last R beat is delivered
  // WLAST fault event
  output wire wflt_valid_o;  // one cycle: a burst's WLAST differed from its count
  output wire [HK_LEN_W-1:0] wflt_len_o;  // that burst's AWLEN
  // Status
  output wire idle_o;  // no write outstanding
  output wire stall_full_o;  // AW held: write remapper full
  // Latency unit
  output wire lat_alloc_o;  // the remapper accepts an AW (its tag is allocated)
  output wire [TAG_W-1:0] lat_alloc_tag_o;  // the tag it takes
  output wire lat_b_dlv_o;  // a B is delivered into the manager-port slice
  output wire [TAG_W-1:0] lat_b_tag_o;  // that write's tag
  // Snapshot observation: the write remapper's table and total, the reorder table's held Bs
  output wire [NUM_RID-1:0] obs_valid_o;  // entry e in use
  output wire [NUM_RID*MGR_ID_W-1:0] obs_id_o;  // entry e's manager ID
  output wire [NUM_RID*(SUB_IDX_W+1)-1:0] obs_dest_o;  // entry e's {decode error, subordinate}
  output wire [NUM_RID*CNT_W-1:0] obs_cnt_o;  // entry e's writes in flight
  output wire [CNT_W-1:0] obs_total_o;  // writes in flight
  output wire [CNT_W-1:0] obs_held_o;  // B responses held in the reorder table

  generate
    if (W_BUF_DEPTH < 0) begin : g_err_w_buf_depth
      initial begin
        $display("ERROR: hk_mgr_wr_path: W_BUF_DEPTH = %0d must be at least 0", W_BUF_DEPTH);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Stage 1: address decode, 4 KB crossing, region insert. A crossing AW goes to the error
  // responder like a decode error, with subordinate 0 (one error destination per ID).
  // ---------------------------------------------------------------------------------------
  wire [  SUB_IDX_W-1:0] mwp_aw_dsub_s1;
  wire [  SUB_IDX_W-1:0] mwp_aw_sub_s1;
  wire [HK_REGION_W-1:0] mwp_aw_region_s1;
  wire                   mwp_aw_derr_s1;  // no rule matched
  wire                   mwp_aw_cross_s1;  // the burst crosses 4 KB
  wire                   mwp_aw_err_s1;  // to the error responder
  reg  [      RMP_W-1:0] mwp_aw_payload_s1;

  hk_addr_dec #(
      .ADDR_W     (ADDR_W),
      .NUM_SUB    (NUM_SUB),
      .SUB_IDX_W  (SUB_IDX_W),
      .NUM_RULES  (NUM_RULES),
      .RULE_BASE  (RULE_BASE),
      .RULE_MASK  (RULE_MASK),
      .RULE_SUB   (RULE_SUB),
      .RULE_REGION(RULE_REGION)
  ) u_aw_dec (
      .addr_i  (aw_payload_i[HK_AX_ADDR_LSB+:ADDR_W]),
      .len_i   (aw_payload_i[HK_AX_LEN_LSB+:HK_LEN_W]),
      .size_i  (aw_payload_i[HK_AX_SIZE_LSB+:HK_SIZE_W]),
      .burst_i (aw_payload_i[HK_AX_BURST_LSB+:HK_BURST_W]),
      .sub_o   (mwp_aw_dsub_s1),
      .region_o(mwp_aw_region_s1),
      .err_o   (mwp_aw_derr_s1),
      .cross_o (mwp_aw_cross_s1)
  );

  assign mwp_aw_err_s1 = mwp_aw_derr_s1 || mwp_aw_cross_s1;
  assign mwp_aw_sub_s1 = mwp_aw_dsub_s1 & {SUB_IDX_W{!mwp_aw_cross_s1}};

  always @(*) begin : p_aw_payload
    mwp_aw_payload_s1 = {1'b0, aw_payload_i};
    mwp_aw_payload_s1[HK_AX_REGION_LSB+:HK_REGION_W] = mwp_aw_region_s1;
    // A crossing AW whose address matches no rule is a decode error (the record's cause).
    mwp_aw_payload_s1[RMP_CROSS_BIT] = mwp_aw_cross_s1 && !mwp_aw_derr_s1;
  end

  // ---------------------------------------------------------------------------------------
  // Write remapper. Stage 2 is its output register with the skid entry behind it (a two-entry
  // skid buffer): the remapper's ready comes from the skid flag, a register, so the grant
  // does not reach the table, the reorder allocation or the slice enables. A write never
  // waits for reorder space: the reorder table has a tag per write in flight.
  // ---------------------------------------------------------------------------------------
  wire                 mwp_aw_valid_rmp;  // remapper output register
  wire                 mwp_aw_ready_rmp;  // ... taken by the skid entry (a register)
  wire [    RID_W-1:0] mwp_aw_rid_rmp;
  wire [SUB_IDX_W-1:0] mwp_aw_sub_rmp;
  wire                 mwp_aw_err_rmp;
  wire [    RMP_W-1:0] mwp_aw_rmp_rmp;
  wire                 mwp_aw_valid_s2;
  wire                 mwp_aw_ready_s2;
  wire [    RID_W-1:0] mwp_aw_rid_s2;
  wire [SUB_IDX_W-1:0] mwp_aw_sub_s2;
  wire                 mwp_aw_err_s2;
  wire [    RMP_W-1:0] mwp_aw_rmp_s2;  // remapper payload {crossing, AX payload}
  wire [  HK_AX_W-1:0] mwp_aw_payload_s2;
  wire                 mwp_alloc;  // the remapper accepts an AW
  wire                 mwp_alloc_buf;
  wire [    RID_W-1:0] mwp_alloc_rid;
  wire                 mwp_alloc_pvld;
  wire [    RID_W-1:0] mwp_alloc_prid;
  wire                 mwp_alloc_atom;  // AWATOP[5]: the atomic returns read data
  wire [    RID_W-1:0] mwp_b_rid;  // rid of the B into the slice
  wire                 mwp_b_cpl;  // B handshake into the manager-port B slice
  reg                  mwp_b_cpl_q;  // ... registered: the remapper's completion
  reg  [    RID_W-1:0] mwp_b_cpl_rid_q;
  (* unused *)
  wire                 mwp_stall_dest_unused;  // constant low: req_space_i is high
  (* unused *)
  wire                 mwp_stall_space_unused;  // constant low: req_space_i is high

  assign mwp_alloc = aw_valid_i && aw_ready_o;
  assign mwp_alloc_atom = aw_payload_i[HK_AX_ATOP_LSB+HK_ATOP_W-1];

  hk_id_remap #(
      .MGR_ID_W (MGR_ID_W),
      .RID_W    (RID_W),
      .MAX_OUT  (MAX_OUT_WR),
      .SUB_IDX_W(SUB_IDX_W),
      .PAYLOAD_W(RMP_W)
  ) u_wr_remap (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (aw_valid_i),
      .req_ready_o       (aw_ready_o),
      .req_id_i          (aw_id_i),
      .req_sub_i         (mwp_aw_sub_s1),
      .req_err_i         (mwp_aw_err_s1),
      .req_payload_i     (mwp_aw_payload_s1),
      .out_valid_o       (mwp_aw_valid_rmp),
      .out_ready_i       (mwp_aw_ready_rmp),
      .out_rid_o         (mwp_aw_rid_rmp),
      .out_sub_o         (mwp_aw_sub_rmp),
      .out_err_o         (mwp_aw_err_rmp),
      .out_payload_o     (mwp_aw_rmp_rmp),
      .rsp_rid_i         (mwp_b_rid),
      .rsp_id_o          (mb_id_o),
      .cpl_valid_i       (mwp_b_cpl_q),
      .cpl_rid_i         (mwp_b_cpl_rid_q),
      .rsp2_rid_i        (atom_rid_i),
      .rsp2_id_o         (atom_id_o),
      .req_space_i       (1'b1),
      .alloc_buf_o       (mwp_alloc_buf),
      .alloc_rid_o       (mwp_alloc_rid),
      .alloc_pred_valid_o(mwp_alloc_pvld),
      .alloc_pred_rid_o  (mwp_alloc_prid),
      .idle_o            (idle_o),
      .stall_full_o      (stall_full_o),
      .stall_dest_o      (mwp_stall_dest_unused),
      .stall_space_o     (mwp_stall_space_unused),
      .obs_valid_o       (obs_valid_o),
      .obs_id_o          (obs_id_o),
      .obs_dest_o        (obs_dest_o),
      .obs_cnt_o         (obs_cnt_o),
      .obs_total_o       (obs_total_o)
  );

  hk_remap_skid #(
      .W(RID_W + SUB_IDX_W + 1 + RMP_W)
  ) u_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mwp_aw_valid_rmp),
      .in_ready_o (mwp_aw_ready_rmp),
      .in_data_i  ({mwp_aw_rid_rmp, mwp_aw_sub_rmp, mwp_aw_err_rmp, mwp_aw_rmp_rmp}),
      .out_valid_o(mwp_aw_valid_s2),
      .out_ready_i(mwp_aw_ready_s2),
      .out_data_o ({mwp_aw_rid_s2, mwp_aw_sub_s2, mwp_aw_err_s2, mwp_aw_rmp_s2})
  );

  // ---------------------------------------------------------------------------------------
  // AW steering and the W-route FIFO push, from the skid buffer's output (its head is the
  // oldest AW the remapper has accepted and not yet sent). An AW leaves only while the W-route
  // FIFO has room, and its entry is written in that same cycle, whether the AW goes to the
  // crossbar or to the error responder. The room flag changes only by a push, so aw_valid_o
  // cannot drop while it waits for a grant.
  // ---------------------------------------------------------------------------------------
  assign mwp_aw_payload_s2 = mwp_aw_rmp_s2[HK_AX_W-1:0];

  wire             mwp_wrt_room;  // W-route FIFO not full
  wire             mwp_wrt_push;  // an AW leaves the remapper
  wire [WRT_W-1:0] mwp_wrt_in;

  assign aw_valid_o = mwp_aw_valid_s2 && !mwp_aw_err_s2 && mwp_wrt_room;
  assign aw_rid_o = mwp_aw_rid_s2;
  assign aw_sub_o = mwp_aw_sub_s2;
  assign aw_payload_o = mwp_aw_payload_s2;
  assign esb_aw_valid_o = mwp_aw_valid_s2 && mwp_aw_err_s2 && mwp_wrt_room;
  assign esb_aw_rid_o = mwp_aw_rid_s2;
  assign esb_aw_payload_o = mwp_aw_payload_s2;
  assign esb_aw_cross_o = mwp_aw_rmp_s2[RMP_CROSS_BIT];
  assign mwp_aw_ready_s2 = mwp_wrt_room && (mwp_aw_err_s2 ? esb_aw_ready_i : aw_ready_i);
  assign mwp_wrt_push = mwp_aw_valid_s2 && mwp_aw_ready_s2;

  assign mwp_wrt_in[WRT_SUB_LSB+:SUB_IDX_W] = mwp_aw_sub_s2;
  assign mwp_wrt_in[WRT_ERR_BIT] = mwp_aw_err_s2;
  assign mwp_wrt_in[WRT_LEN_LSB+:HK_LEN_W] = mwp_aw_payload_s2[HK_AX_LEN_LSB+:HK_LEN_W];
  assign mwp_wrt_in[WRT_LEN0_BIT] = (mwp_aw_payload_s2[HK_AX_LEN_LSB+:HK_LEN_W] == LEN_ZERO);

  // ---------------------------------------------------------------------------------------
  // W buffer between the manager-port W slice and the W steering (manager port page, "W
  // buffer"). A beat may pass the subordinate's firewall only from the third cycle after its
  // AW left the manager-port slice (remapper output register, grant into the firewall's input
  // register, verdict and the firewall's W-order entry), while it reaches the steering one
  // cycle after it left the slice: W_BUF_DEPTH beats hold the W stream of a manager whose AW
  // leads its first W beat by zero or more cycles without a low WREADY at the port. The
  // buffer's ready and valid are registers, so the W grant ends in its pointers and flags.
  // ---------------------------------------------------------------------------------------
  wire              mwp_wb_valid;  // a beat at the head of the W buffer
  wire              mwp_wb_ready;  // ... taken by the steering
  wire [HK_W_W-1:0] mwp_wb_payload;

  generate
    if (W_BUF_DEPTH > 0) begin : g_w_buf
      // Fill level: not needed (room and head come from the flags).
      (* unused *)
      wire [$clog2(W_BUF_DEPTH+1)-1:0] mwp_wb_count_unused;

      hk_fifo_sync #(
          .W    (HK_W_W),
          .DEPTH(W_BUF_DEPTH)
      ) u_w_buf (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (w_valid_i),
          .in_ready_o (w_ready_o),
          .in_data_i  (w_payload_i),
          .out_valid_o(mwp_wb_valid),
          .out_ready_i(mwp_wb_ready),
          .out_data_o (mwp_wb_payload),
          .count_o    (mwp_wb_count_unused)
      );
    end else begin : g_w_wires
      assign mwp_wb_valid   = w_valid_i;
      assign w_ready_o      = mwp_wb_ready;
      assign mwp_wb_payload = w_payload_i;
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // W-route FIFO and W steering. Depth MAX_OUT_WR: the write remapper keeps at most MAX_OUT_WR
  // writes in flight and an entry lives from AW issue to WLAST, inside that window, so the
  // FIFO never holds back an AW that the remapper has issued.
  // ---------------------------------------------------------------------------------------
  wire                 mwp_wrt_head_valid;
  wire [    WRT_W-1:0] mwp_wrt_head;
  wire                 mwp_wrt_head_err;
  wire [ HK_LEN_W-1:0] mwp_wrt_head_len;
  wire                 mwp_wrt_head_len0;
  wire                 mwp_w_fire;  // W beat handshake at the W buffer's head
  wire                 mwp_wlast_fire;  // handshake of the burst's counted last beat
  (* unused *)
  wire [WRT_CNT_W-1:0] mwp_wrt_count_unused;  // fill level, not needed

  hk_fifo_sync #(
      .W    (WRT_W),
      .DEPTH(MAX_OUT_WR)
  ) u_w_route_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mwp_wrt_push),
      .in_ready_o (mwp_wrt_room),
      .in_data_i  (mwp_wrt_in),
      .out_valid_o(mwp_wrt_head_valid),
      .out_ready_i(mwp_wlast_fire),
      .out_data_o (mwp_wrt_head),
      .count_o    (mwp_wrt_count_unused)
  );

  assign mwp_wrt_head_err  = mwp_wrt_head[WRT_ERR_BIT];
  assign mwp_wrt_head_len  = mwp_wrt_head[WRT_LEN_LSB+:HK_LEN_W];
  assign mwp_wrt_head_len0 = mwp_wrt_head[WRT_LEN0_BIT];

  // ---------------------------------------------------------------------------------------
  // W beat count. mwp_wfirst_q: the next beat is the head burst's first; mwp_wcnt_q: beats of
  // the head burst taken; mwp_clast_q: the next beat (not the first) is the counted last,
  // computed in the cycle before from the registered count and the head's AWLEN. The counted
  // last flag on the W path is a select of registered bits (the head entry's AWLEN = 0 bit for
  // a first beat), so the count adds no logic depth beyond one multiplexer.
  // ---------------------------------------------------------------------------------------
  reg                 mwp_wfirst_q;
  reg  [HK_LEN_W-1:0] mwp_wcnt_q;
  reg                 mwp_clast_q;
  reg                 mwp_wbad_q;  // this burst has already raised its WLAST fault
  reg                 mwp_wfirst_d;
  reg  [HK_LEN_W-1:0] mwp_wcnt_d;
  reg                 mwp_clast_d;
  reg                 mwp_wbad_d;
  reg                 mwp_wflt_q;
  reg  [HK_LEN_W-1:0] mwp_wflt_len_q;
  wire                mwp_clast;  // the beat at the head is the counted last
  wire                mwp_wmis;  // the beat's WLAST differs from the count
  wire                mwp_wflt;  // the burst's first mismatch

  assign mwp_clast = mwp_wfirst_q ? mwp_wrt_head_len0 : mwp_clast_q;
  assign mwp_w_fire = mwp_wb_valid && mwp_wb_ready;
  assign mwp_wlast_fire = mwp_w_fire && mwp_clast;
  assign mwp_wmis = (mwp_wb_payload[HK_W_LAST_LSB] != mwp_clast);
  assign mwp_wflt = mwp_w_fire && mwp_wmis && !mwp_wbad_q;

  always @(*) begin : p_wcount_next
    mwp_wfirst_d = mwp_wfirst_q;
    mwp_wcnt_d   = mwp_wcnt_q;
    mwp_clast_d  = mwp_clast_q;
    if (mwp_wlast_fire) begin
      mwp_wfirst_d = 1'b1;
      mwp_wcnt_d   = LEN_ZERO;
      mwp_clast_d  = 1'b0;
    end else if (mwp_w_fire) begin
      mwp_wfirst_d = 1'b0;
      mwp_wcnt_d   = mwp_wcnt_q + LEN_ONE;
      mwp_clast_d  = ((mwp_wcnt_q + LEN_ONE) == mwp_wrt_head_len);
    end
  end

  always @(*) begin : p_wbad_next
    mwp_wbad_d = mwp_wbad_q;
    if (mwp_wlast_fire) begin
      mwp_wbad_d = 1'b0;
    end else if (mwp_wflt) begin
      mwp_wbad_d = 1'b1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : p_wcount_reg
    if (!rst_ni) begin
      mwp_wfirst_q <= 1'b1;
      mwp_wcnt_q   <= LEN_ZERO;
      mwp_clast_q  <= 1'b0;
      mwp_wbad_q   <= 1'b0;
      mwp_wflt_q   <= 1'b0;
    end else begin
      mwp_wfirst_q <= mwp_wfirst_d;
      mwp_wcnt_q   <= mwp_wcnt_d;
      mwp_clast_q  <= mwp_clast_d;
      mwp_wbad_q   <= mwp_wbad_d;
      mwp_wflt_q   <= mwp_wflt;
    end
  end

  always @(posedge clk_i) begin : p_wflt_len_reg
    if (mwp_wflt) begin
      mwp_wflt_len_q <= mwp_wrt_head_len;
    end
  end

  assign wflt_valid_o = mwp_wflt_q;
  assign wflt_len_o = mwp_wflt_len_q;

  // W steering: the payload's WLAST is replaced by the counted last.
  assign w_valid_o = mwp_wb_valid && mwp_wrt_head_valid && !mwp_wrt_head_err;
  assign w_sub_o = mwp_wrt_head[WRT_SUB_LSB+:SUB_IDX_W];
  assign w_payload_o = {mwp_clast, mwp_wb_payload[HK_W_LAST_LSB-1:0]};
  assign esb_w_valid_o = mwp_wb_valid && mwp_wrt_head_valid && mwp_wrt_head_err;
  assign esb_w_last_o = mwp_clast;
  assign mwp_wb_ready = mwp_wrt_head_valid && (mwp_wrt_head_err ? esb_w_ready_i : w_ready_i);

  // ---------------------------------------------------------------------------------------
  // B: reorder table, then ID restore (combinational table lookup by rid) into the
  // manager-port slice. A write completes in its remapper on the handshake into the slice;
  // an atomic's B leaves the table only after its last R beat.
  // ---------------------------------------------------------------------------------------
  (* unused *)
  wire mwp_rob_idle_unused;  // equals the remapper's idle once every B is delivered

  hk_rob_wr #(
      .RID_W  (RID_W),
      .MAX_OUT(MAX_OUT_WR),
      .TAG_W  (TAG_W)
  ) u_rob_wr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (mwp_alloc),
      .alloc_rid_i       (mwp_alloc_rid),
      .alloc_buf_i       (mwp_alloc_buf),
      .alloc_atom_i      (mwp_alloc_atom),
      .alloc_pred_valid_i(mwp_alloc_pvld),
      .alloc_pred_rid_i  (mwp_alloc_prid),
      .in_valid_i        (b_valid_i),
      .in_ready_o        (b_ready_o),
      .in_rid_i          (b_rid_i),
      .in_resp_i         (b_resp_i),
      .out_valid_o       (mb_valid_o),
      .out_ready_i       (mb_ready_i),
      .out_rid_o         (mwp_b_rid),
      .out_resp_o        (mb_resp_o),
      .atom_done_i       (atom_done_i),
      .atom_rid_i        (atom_rid_i),
      .idle_o            (mwp_rob_idle_unused),
      .alloc_tag_o       (lat_alloc_tag_o),
      .dlv_valid_o       (lat_b_dlv_o),
      .dlv_tag_o         (lat_b_tag_o),
      .obs_held_o        (obs_held_o)
  );

  assign lat_alloc_o = mwp_alloc;

  assign mwp_b_cpl   = mb_valid_o && mb_ready_i;

  // The completion reaches the remapper one cycle after the handshake, which keeps the
  // reorder table's output arbitration out of the remapper's counter update. The ID restore
  // reads the entry in the handshake cycle; the entry frees at the earliest at the end of the
  // next one. Freeing late only makes the remapper more conservative for one cycle.
  always @(posedge clk_i or negedge rst_ni) begin : p_cpl_valid_reg
    if (!rst_ni) begin
      mwp_b_cpl_q <= 1'b0;
    end else begin
      mwp_b_cpl_q <= mwp_b_cpl;
    end
  end

  always @(posedge clk_i) begin : p_cpl_rid_reg
    if (mwp_b_cpl) begin
      mwp_b_cpl_rid_q <= mwp_b_rid;
    end
  end

endmodule

`default_nettype wire
