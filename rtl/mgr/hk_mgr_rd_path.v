// hk_mgr_rd_path: read path of one manager node. AR: hk_addr_dec (rule region into the
// payload, 4 KB crossing), the read hk_id_remap with the reorder buffer's space query, steering
// of the remapper output to the request crossbar or (decode error, 4 KB crossing) to the error
// responder. R: the
// read reorder buffer hk_rob_rd (per-ID order), then the ID restore into the R slice: a beat
// with write-table bit 0 through the read remapper, an atomic's beat (bit 1) through the write
// remapper's second lookup port (atom_rid_o / atom_id_i). Read completion on the RLAST
// handshake into the slice; atom_done_o on an atomic's RLAST handshake.
// Latency: AR one cycle from ar_valid_i to ar_valid_o (remapper output register, whose skid
// entry hk_remap_skid adds no cycle and makes the remapper's ready a register); R one cycle
// from r_valid_i to mr_valid_o for a direct beat (the reorder buffer's input slice).
// Handshakes: valid/ready streams; every output valid is held with its payload until taken.
// A read's buffer space and tag are allocated in the cycle the remapper accepts it, before it
// can reach a subordinate. obs_*: register outputs of the remapper and the buffer (snapshot).
// Parameters: as hk_mgr_node (architecture specification, "Manager node"); ROB_RD_BEATS a
// power of two (hk_rob_rd checks it).
`default_nettype none

module hk_mgr_rd_path #(
    parameter integer                        NUM_SUB      = 1,
    parameter integer                        SUB_IDX_W    = 1,
    parameter integer                        ADDR_W       = 32,
    parameter integer                        DATA_W       = 64,
    parameter integer                        USER_W       = 1,
    parameter integer                        MGR_ID_W     = 4,
    parameter integer                        RID_W        = 2,
    parameter integer                        MAX_OUT_RD   = 4,
    parameter integer                        ROB_RD_BEATS = 32,
    parameter integer                        NUM_RULES    = 1,
    parameter         [NUM_RULES*ADDR_W-1:0] RULE_BASE    = {(NUM_RULES * ADDR_W) {1'b0}},
    parameter         [NUM_RULES*ADDR_W-1:0] RULE_MASK    = {(NUM_RULES * ADDR_W) {1'b0}},
    parameter         [     NUM_RULES*4-1:0] RULE_SUB     = {(NUM_RULES * 4) {1'b0}},
    parameter         [     NUM_RULES*4-1:0] RULE_REGION  = {(NUM_RULES * 4) {1'b0}}
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // AR from the manager-port slice
    ar_valid_i,
    ar_ready_o,
    ar_id_i,
    ar_payload_i,
    // R into the manager-port slice
    mr_valid_o,
    mr_ready_i,
    mr_id_o,
    mr_payload_o,
    // AR to the request crossbar
    ar_valid_o,
    ar_ready_i,
    ar_rid_o,
    ar_sub_o,
    ar_payload_o,
    // R from the response crossbar
    r_valid_i,
    r_ready_o,
    r_rid_i,
    r_payload_i,
    // Error responder: decode-error AR
    esb_ar_valid_o,
    esb_ar_ready_i,
    esb_ar_rid_o,
    esb_ar_payload_o,
    esb_ar_cross_o,
    // Atomic read data: ID lookup in the write remapper and read done
    atom_rid_o,
    atom_id_i,
    atom_done_o,
    // Status
    idle_o,
    stall_full_o,
    stall_dest_o,
    stall_space_o,
    // Latency unit: tags (observation only)
    lat_alloc_o,
    lat_alloc_tag_o,
    lat_r_last_o,
    lat_r_read_o,
    lat_r_tag_o,
    // Snapshot observation (register outputs)
    obs_valid_o,
    obs_id_o,
    obs_dest_o,
    obs_cnt_o,
    obs_total_o,
    obs_beats_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"

  localparam integer TAG_W = (MAX_OUT_RD > 1) ? $clog2(MAX_OUT_RD) : 1;
  localparam integer NUM_RID = 1 << RID_W;
  localparam integer CNT_W = $clog2(MAX_OUT_RD + 1);  // remapper count width
  localparam integer BEATS_W = $clog2(ROB_RD_BEATS + 1);  // reorder buffer beat count width
  // Remapper payload: the AX payload and the 4 KB crossing flag above it.
  localparam integer RMP_CROSS_BIT = HK_AX_W;
  localparam integer RMP_W = HK_AX_W + 1;

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // AR from the manager-port slice
  input wire ar_valid_i;  // AR valid
  output wire ar_ready_o;  // AR taken by the remapper
  input wire [MGR_ID_W-1:0] ar_id_i;  // ARID
  input wire [HK_AX_W-1:0] ar_payload_i;  // AX payload, region 0
  // R into the manager-port slice
  output wire mr_valid_o;  // R beat valid
  input wire mr_ready_i;  // R beat taken by the slice
  output wire [MGR_ID_W-1:0] mr_id_o;  // RID (restored)
  output wire [HK_R_W-1:0] mr_payload_o;  // R payload
  // AR to the request crossbar
  output wire ar_valid_o;  // AR valid (decoded to a subordinate)
  input wire ar_ready_i;  // AR granted and taken
  output wire [RID_W-1:0] ar_rid_o;  // remapped ID
  output wire [SUB_IDX_W-1:0] ar_sub_o;  // destination subordinate
  output wire [HK_AX_W-1:0] ar_payload_o;  // AX payload with region
  // R from the response crossbar
  input wire r_valid_i;  // R beat valid
  output wire r_ready_o;  // R beat taken
  input wire [RID_W:0] r_rid_i;  // {write-table bit, remapped ID}
  input wire [HK_R_W-1:0] r_payload_i;  // R payload
  // Error responder
  output wire esb_ar_valid_o;  // decode-error AR valid
  input wire esb_ar_ready_i;  // taken by the responder
  output wire [RID_W-1:0] esb_ar_rid_o;  // remapped ID
  output wire [HK_AX_W-1:0] esb_ar_payload_o;  // AX payload (address, len, manager ID)
  output wire esb_ar_cross_o;  // the AR's burst crosses 4 KB (else: no rule matched)
  // Atomic read data
  output wire [RID_W-1:0] atom_rid_o;  // write rid of the R beat into the slice
  input wire [MGR_ID_W-1:0] atom_id_i;  // its manager ID (write remapper)
  output wire atom_done_o;  // an atomic's last R beat is delivered
  // Status
  output wire idle_o;  // no read outstanding
  output wire stall_full_o;  // AR held: read remapper full
  output wire stall_dest_o;  // AR held: ID at another destination, no reorder space
  output wire stall_space_o;  // AR held: behind a buffered read, no reorder space
  // Latency unit
  output wire lat_alloc_o;  // the remapper accepts an AR (its tag is allocated)
  output wire [TAG_W-1:0] lat_alloc_tag_o;  // the tag it takes
  output wire lat_r_last_o;  // an R beat with RLAST enters the manager-port slice
  output wire lat_r_read_o;  // ... of a read (0: of an atomic, write-table bit 1)
  output wire [TAG_W-1:0] lat_r_tag_o;  // the read's tag (with lat_r_read_o)
  // Snapshot observation: the read remapper's table and total, the reorder buffer's beats
  output wire [NUM_RID-1:0] obs_valid_o;  // entry e in use
  output wire [NUM_RID*MGR_ID_W-1:0] obs_id_o;  // entry e's manager ID
  output wire [NUM_RID*(SUB_IDX_W+1)-1:0] obs_dest_o;  // entry e's {decode error, subordinate}
  output wire [NUM_RID*CNT_W-1:0] obs_cnt_o;  // entry e's reads in flight
  output wire [CNT_W-1:0] obs_total_o;  // reads in flight
  output wire [BEATS_W-1:0] obs_beats_o;  // reorder buffer beats allocated

  // ---------------------------------------------------------------------------------------
  // Stage 1: address decode, 4 KB crossing, region insert, reorder space query. A crossing
  // AR goes to the error responder like a decode error, with subordinate 0.
  // ---------------------------------------------------------------------------------------
  wire [  SUB_IDX_W-1:0] mrp_ar_dsub_s1;
  wire [  SUB_IDX_W-1:0] mrp_ar_sub_s1;
  wire [HK_REGION_W-1:0] mrp_ar_region_s1;
  wire                   mrp_ar_derr_s1;  // no rule matched
  wire                   mrp_ar_cross_s1;  // the burst crosses 4 KB
  wire                   mrp_ar_err_s1;  // to the error responder
  reg  [      RMP_W-1:0] mrp_ar_payload_s1;
  wire                   mrp_space_ok;

  hk_addr_dec #(
      .ADDR_W     (ADDR_W),
      .NUM_SUB    (NUM_SUB),
      .SUB_IDX_W  (SUB_IDX_W),
      .NUM_RULES  (NUM_RULES),
      .RULE_BASE  (RULE_BASE),
      .RULE_MASK  (RULE_MASK),
      .RULE_SUB   (RULE_SUB),
      .RULE_REGION(RULE_REGION)
  ) u_ar_dec (
      .addr_i  (ar_payload_i[HK_AX_ADDR_LSB+:ADDR_W]),
      .len_i   (ar_payload_i[HK_AX_LEN_LSB+:HK_LEN_W]),
      .size_i  (ar_payload_i[HK_AX_SIZE_LSB+:HK_SIZE_W]),
      .burst_i (ar_payload_i[HK_AX_BURST_LSB+:HK_BURST_W]),
      .sub_o   (mrp_ar_dsub_s1),
      .region_o(mrp_ar_region_s1),
      .err_o   (mrp_ar_derr_s1),
      .cross_o (mrp_ar_cross_s1)
  );

  assign mrp_ar_err_s1 = mrp_ar_derr_s1 || mrp_ar_cross_s1;
  assign mrp_ar_sub_s1 = mrp_ar_dsub_s1 & {SUB_IDX_W{!mrp_ar_cross_s1}};

  always @(*) begin : p_ar_payload
    mrp_ar_payload_s1 = {1'b0, ar_payload_i};
    mrp_ar_payload_s1[HK_AX_REGION_LSB+:HK_REGION_W] = mrp_ar_region_s1;
    // A crossing AR whose address matches no rule is a decode error (the record's cause).
    mrp_ar_payload_s1[RMP_CROSS_BIT] = mrp_ar_cross_s1 && !mrp_ar_derr_s1;
  end

  // ---------------------------------------------------------------------------------------
  // Read remapper. Stage 2 is its output register with the skid entry behind it (a two-entry
  // skid buffer): the remapper's ready comes from the skid flag, a register, so the grant
  // does not reach the table, the reorder allocation or the slice enables.
  // ---------------------------------------------------------------------------------------
  wire                 mrp_ar_valid_rmp;  // remapper output register
  wire                 mrp_ar_ready_rmp;  // ... taken by the skid entry (a register)
  wire [    RID_W-1:0] mrp_ar_rid_rmp;
  wire [SUB_IDX_W-1:0] mrp_ar_sub_rmp;
  wire                 mrp_ar_err_rmp;
  wire [    RMP_W-1:0] mrp_ar_rmp_rmp;
  wire                 mrp_ar_valid_s2;
  wire                 mrp_ar_ready_s2;
  wire [    RID_W-1:0] mrp_ar_rid_s2;
  wire [SUB_IDX_W-1:0] mrp_ar_sub_s2;
  wire                 mrp_ar_err_s2;
  wire [    RMP_W-1:0] mrp_ar_rmp_s2;  // remapper payload {crossing, AX payload}
  wire [  HK_AX_W-1:0] mrp_ar_payload_s2;
  wire                 mrp_alloc;  // the remapper accepts an AR
  wire                 mrp_alloc_buf;
  wire [    RID_W-1:0] mrp_alloc_rid;
  wire                 mrp_alloc_pvld;
  wire [    RID_W-1:0] mrp_alloc_prid;
  wire [    RID_W-1:0] mrp_r_rid;  // rid of the R beat into the slice
  wire                 mrp_r_tbl;  // its write-table bit
  wire [ MGR_ID_W-1:0] mrp_r_rd_id;  // manager ID from the read remapper
  wire                 mrp_r_cpl;  // RLAST handshake of a read into the R slice
  reg                  mrp_r_cpl_q;  // ... registered: the remapper's completion
  reg  [    RID_W-1:0] mrp_r_cpl_rid_q;
  wire [    RID_W-1:0] mrp_rsp2_rid;  // second lookup: tied, not used on the read side
  (* unused *)
  wire [ MGR_ID_W-1:0] mrp_rsp2_id_unused;  // second lookup: used on the write side only

  assign mrp_alloc = ar_valid_i && ar_ready_o;
  assign mrp_rsp2_rid = {RID_W{1'b0}};

  hk_id_remap #(
      .MGR_ID_W (MGR_ID_W),
      .RID_W    (RID_W),
      .MAX_OUT  (MAX_OUT_RD),
      .SUB_IDX_W(SUB_IDX_W),
      .PAYLOAD_W(RMP_W)
  ) u_rd_remap (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (ar_valid_i),
      .req_ready_o       (ar_ready_o),
      .req_id_i          (ar_id_i),
      .req_sub_i         (mrp_ar_sub_s1),
      .req_err_i         (mrp_ar_err_s1),
      .req_payload_i     (mrp_ar_payload_s1),
      .out_valid_o       (mrp_ar_valid_rmp),
      .out_ready_i       (mrp_ar_ready_rmp),
      .out_rid_o         (mrp_ar_rid_rmp),
      .out_sub_o         (mrp_ar_sub_rmp),
      .out_err_o         (mrp_ar_err_rmp),
      .out_payload_o     (mrp_ar_rmp_rmp),
      .rsp_rid_i         (mrp_r_rid),
      .rsp_id_o          (mrp_r_rd_id),
      .cpl_valid_i       (mrp_r_cpl_q),
      .cpl_rid_i         (mrp_r_cpl_rid_q),
      .rsp2_rid_i        (mrp_rsp2_rid),
      .rsp2_id_o         (mrp_rsp2_id_unused),
      .req_space_i       (mrp_space_ok),
      .alloc_buf_o       (mrp_alloc_buf),
      .alloc_rid_o       (mrp_alloc_rid),
      .alloc_pred_valid_o(mrp_alloc_pvld),
      .alloc_pred_rid_o  (mrp_alloc_prid),
      .idle_o            (idle_o),
      .stall_full_o      (stall_full_o),
      .stall_dest_o      (stall_dest_o),
      .stall_space_o     (stall_space_o),
      .obs_valid_o       (obs_valid_o),
      .obs_id_o          (obs_id_o),
      .obs_dest_o        (obs_dest_o),
      .obs_cnt_o         (obs_cnt_o),
      .obs_total_o       (obs_total_o)
  );

  hk_remap_skid #(
      .W(RID_W + SUB_IDX_W + 1 + RMP_W)
  ) u_ar_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mrp_ar_valid_rmp),
      .in_ready_o (mrp_ar_ready_rmp),
      .in_data_i  ({mrp_ar_rid_rmp, mrp_ar_sub_rmp, mrp_ar_err_rmp, mrp_ar_rmp_rmp}),
      .out_valid_o(mrp_ar_valid_s2),
      .out_ready_i(mrp_ar_ready_s2),
      .out_data_o ({mrp_ar_rid_s2, mrp_ar_sub_s2, mrp_ar_err_s2, mrp_ar_rmp_s2})
  );

  // ---------------------------------------------------------------------------------------
  // AR steering (from the skid buffer's output).
  // ---------------------------------------------------------------------------------------
  assign mrp_ar_payload_s2 = mrp_ar_rmp_s2[HK_AX_W-1:0];
  assign esb_ar_cross_o    = mrp_ar_rmp_s2[RMP_CROSS_BIT];
  assign ar_valid_o        = mrp_ar_valid_s2 && !mrp_ar_err_s2;
  assign ar_rid_o          = mrp_ar_rid_s2;
  assign ar_sub_o          = mrp_ar_sub_s2;
  assign ar_payload_o      = mrp_ar_payload_s2;
  assign esb_ar_valid_o    = mrp_ar_valid_s2 && mrp_ar_err_s2;
  assign esb_ar_rid_o      = mrp_ar_rid_s2;
  assign esb_ar_payload_o  = mrp_ar_payload_s2;
  assign mrp_ar_ready_s2   = mrp_ar_err_s2 ? esb_ar_ready_i : ar_ready_i;

  // ---------------------------------------------------------------------------------------
  // R: reorder buffer, then ID restore into the manager-port slice.
  // ---------------------------------------------------------------------------------------
  wire [RID_W:0] mrp_r_out_rid;
  (* unused *)
  wire           mrp_rob_idle_unused;  // equals the remapper's idle once every R is delivered
  // A read's delivery is the RLAST handshake into the slice with write-table bit 0, which the
  // latency outputs below already give.
  (* unused *)
  wire           mrp_rob_dlv_unused;

  hk_rob_rd #(
      .RID_W  (RID_W),
      .MAX_OUT(MAX_OUT_RD),
      .DEPTH  (ROB_RD_BEATS),
      .DATA_W (DATA_W),
      .TAG_W  (TAG_W)
  ) u_rob_rd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_len_i         (ar_payload_i[HK_AX_LEN_LSB+:HK_LEN_W]),
      .space_ok_o        (mrp_space_ok),
      .alloc_valid_i     (mrp_alloc),
      .alloc_rid_i       (mrp_alloc_rid),
      .alloc_buf_i       (mrp_alloc_buf),
      .alloc_pred_valid_i(mrp_alloc_pvld),
      .alloc_pred_rid_i  (mrp_alloc_prid),
      .in_valid_i        (r_valid_i),
      .in_ready_o        (r_ready_o),
      .in_rid_i          (r_rid_i),
      .in_payload_i      (r_payload_i),
      .out_valid_o       (mr_valid_o),
      .out_ready_i       (mr_ready_i),
      .out_rid_o         (mrp_r_out_rid),
      .out_payload_o     (mr_payload_o),
      .idle_o            (mrp_rob_idle_unused),
      .alloc_tag_o       (lat_alloc_tag_o),
      .dlv_valid_o       (mrp_rob_dlv_unused),
      .dlv_tag_o         (lat_r_tag_o),
      .obs_beats_o       (obs_beats_o)
  );

  assign mrp_r_rid    = mrp_r_out_rid[RID_W-1:0];
  assign mrp_r_tbl    = mrp_r_out_rid[RID_W];
  assign atom_rid_o   = mrp_r_rid;
  assign mr_id_o      = mrp_r_tbl ? atom_id_i : mrp_r_rd_id;
  assign mrp_r_cpl    = mr_valid_o && mr_ready_i && mr_payload_o[HK_R_LAST_LSB] && !mrp_r_tbl;
  assign atom_done_o  = mr_valid_o && mr_ready_i && mr_payload_o[HK_R_LAST_LSB] && mrp_r_tbl;
  assign lat_alloc_o  = mrp_alloc;
  assign lat_r_last_o = mr_valid_o && mr_ready_i && mr_payload_o[HK_R_LAST_LSB];
  assign lat_r_read_o = !mrp_r_tbl;

  // The completion reaches the remapper one cycle after the handshake, which keeps the
  // reorder buffer's output arbitration out of the remapper's counter update. The ID restore
  // reads the entry in the handshake cycle; the entry frees at the earliest at the end of the
  // next one. Freeing late only makes the remapper more conservative for one cycle.
  always @(posedge clk_i or negedge rst_ni) begin : p_cpl_valid_reg
    if (!rst_ni) begin
      mrp_r_cpl_q <= 1'b0;
    end else begin
      mrp_r_cpl_q <= mrp_r_cpl;
    end
  end

  always @(posedge clk_i) begin : p_cpl_rid_reg
    if (mrp_r_cpl) begin
      mrp_r_cpl_rid_q <= mrp_r_rid;
    end
  end

endmodule

`default_nettype wire
