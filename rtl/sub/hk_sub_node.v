// hk_sub_node: fabric side of one subordinate port (subordinate node page).
// Function: on the fabric streams, the firewall hk_fw (denials answered with DECERR, never
// forwarded), the atomic engine hk_atomic_eng (NATIVE_ATOMIC = 0), the exclusive monitor
// hk_excl_mon (NATIVE_EXCL = 0 and EXCL_NONE = 0; with EXCL_NONE = 1 the subordinate has no
// exclusive support: an exclusive passes with AxLOCK 0 and gets its OKAY), then the tracker
// point and hk_sub_port (slices, unpacking to AXI). The in-flight tracker hk_sub_track records
// the requests accepted at the tracker point until their last response, holds AR / AW there
// while all entries of that direction are in use, and tells the engine and the monitor which
// older transactions overlap a request. A unit not needed is wired through.
// Latency: hk_sub_port's, plus on AW and AR one cycle, the firewall's input register (the
// engine, the monitor and the tracker are wires on AW and AR); W, B and R as the units' pages
// state (subordinate node page, "Latency budget").
// Handshakes: valid/ready streams on the fabric side; AXI valid/ready on the subordinate side.
// Parameters: FID_W = MGR_IDX_W + 1 + RID_W; NATIVE_EXCL, NATIVE_ATOMIC, EXCL_NONE 0 or 1 (not
// NATIVE_EXCL and EXCL_NONE both); EXCL_MONITORS 1..64; OUT_MAX: transactions of a direction in
// flight at the subordinate; TRK_RD, TRK_WR 2..32, TRK_TAG_W 1..ADDR_W-12 (tracker); NUM_MGR,
// FW_REGIONS, FW_RESET_ALLOW (1: the reset table allows all, 0: denies all until the first
// commit) as hk_fw; ATOMIC_SLOTS as hk_atomic_eng; the others as hk_sub_port.
`default_nettype none

module hk_sub_node #(
    parameter integer       FID_W          = 4,
    parameter integer       MGR_IDX_W      = 1,
    parameter integer       NUM_MGR        = 2,
    parameter integer       RID_W          = 2,
    parameter integer       MGR_ID_W       = 4,
    parameter integer       ADDR_W         = 32,
    parameter integer       DATA_W         = 64,
    parameter integer       USER_W         = 1,
    parameter         [4:0] SLICE          = 5'b11111,
    parameter integer       NATIVE_EXCL    = 1,
    parameter integer       NATIVE_ATOMIC  = 1,
    parameter integer       EXCL_MONITORS  = 2,
    parameter integer       FW_REGIONS     = 4,
    parameter integer       OUT_MAX        = 8,
    parameter integer       TRK_RD         = 8,
    parameter integer       TRK_WR         = 8,
    parameter integer       TRK_TAG_W      = 20,
    parameter integer       ATOMIC_SLOTS   = 2,
    parameter integer       EXCL_NONE      = 0,
    // Firewall: transactions of one direction one fabric manager can have in flight, W-order
    // entries (the request crossbar's W_ORDER_DEPTH), the reset table (1 = allow everything,
    // 0 = deny everything until the first commit)
    parameter integer       FW_MGR_OUT_MAX = 4,
    parameter integer       FW_W_DEPTH     = 4,
    parameter integer       FW_RESET_ALLOW = 1
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Firewall configuration (register block) and events
    fw_cfg_i,
    fw_commit_req_i,
    fw_commit_ack_o,
    flt_aw_valid_o,
    flt_aw_rec_o,
    flt_ar_valid_o,
    flt_ar_rec_o,
    evt_aw_deny_o,
    evt_ar_deny_o,
    evt_aw_drain_o,
    evt_ar_drain_o,
    // Exclusive monitor event
    excl_clr_o,
    fw_hold_aw_o,
    fw_hold_ar_o,
    // Fabric side (from the request crossbar, to the response crossbar)
    aw_valid_i,
    aw_ready_o,
    aw_id_i,
    aw_payload_i,
    w_valid_i,
    w_ready_o,
    w_payload_i,
    b_valid_o,
    b_ready_i,
    b_id_o,
    b_resp_o,
    ar_valid_i,
    ar_ready_o,
    ar_id_i,
    ar_payload_i,
    r_valid_o,
    r_ready_i,
    r_id_o,
    r_payload_o,
    // AXI manager interface towards the subordinate (port width = fabric width)
    axi_awvalid_o,
    axi_awready_i,
    axi_awid_o,
    axi_awaddr_o,
    axi_awlen_o,
    axi_awsize_o,
    axi_awburst_o,
    axi_awlock_o,
    axi_awcache_o,
    axi_awprot_o,
    axi_awqos_o,
    axi_awregion_o,
    axi_awuser_o,
    axi_awatop_o,
    axi_wvalid_o,
    axi_wready_i,
    axi_wdata_o,
    axi_wstrb_o,
    axi_wlast_o,
    axi_bvalid_i,
    axi_bready_o,
    axi_bid_i,
    axi_bresp_i,
    axi_arvalid_o,
    axi_arready_i,
    axi_arid_o,
    axi_araddr_o,
    axi_arlen_o,
    axi_arsize_o,
    axi_arburst_o,
    axi_arlock_o,
    axi_arcache_o,
    axi_arprot_o,
    axi_arqos_o,
    axi_arregion_o,
    axi_aruser_o,
    axi_rvalid_i,
    axi_rready_o,
    axi_rid_i,
    axi_rdata_i,
    axi_rresp_i,
    axi_rlast_i
);

  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"
  `include "hk_fw.vh"
  `include "hk_sub.vh"

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Firewall configuration and events
  input wire [HK_FW_CFG_W-1:0] fw_cfg_i;  // shadow table, loaded form
  input wire fw_commit_req_i;  // load fw_cfg_i (level)
  output wire fw_commit_ack_o;  // one cycle: the commit point
  output wire flt_aw_valid_o;  // one cycle: a write was denied
  output wire [HK_FLT_SRC_W-1:0] flt_aw_rec_o;  // its fault record
  output wire flt_ar_valid_o;  // one cycle: a read was denied
  output wire [HK_FLT_SRC_W-1:0] flt_ar_rec_o;  // its fault record
  output wire evt_aw_deny_o;  // one cycle: a write was denied
  output wire evt_ar_deny_o;  // one cycle: a read was denied
  output wire evt_aw_drain_o;  // the AW channel is held for a denial
  output wire evt_ar_drain_o;  // the AR channel is held for a denial
  // Exclusive monitor event
  output wire [NUM_MGR-1:0] excl_clr_o;  // one cycle: that manager's reservation was lost
  output wire [NUM_MGR-1:0] fw_hold_aw_o;  // to this subordinate's AW arbiter: grant m nothing
  output wire [NUM_MGR-1:0] fw_hold_ar_o;  // to this subordinate's AR arbiter: grant m nothing
  // Fabric side
  input wire aw_valid_i;  // AW valid
  output wire aw_ready_o;  // AW taken
  input wire [FID_W-1:0] aw_id_i;  // fabric ID
  input wire [HK_AX_W-1:0] aw_payload_i;  // AX payload
  input wire w_valid_i;  // W beat valid
  output wire w_ready_o;  // W beat taken
  input wire [HK_W_W-1:0] w_payload_i;  // W payload
  output wire b_valid_o;  // B valid
  input wire b_ready_i;  // B taken
  output wire [FID_W-1:0] b_id_o;  // fabric ID
  output wire [HK_RESP_W-1:0] b_resp_o;  // BRESP
  input wire ar_valid_i;  // AR valid
  output wire ar_ready_o;  // AR taken
  input wire [FID_W-1:0] ar_id_i;  // fabric ID
  input wire [HK_AX_W-1:0] ar_payload_i;  // AX payload (atop 0)
  output wire r_valid_o;  // R beat valid
  input wire r_ready_i;  // R beat taken
  output wire [FID_W-1:0] r_id_o;  // fabric ID
  output wire [HK_R_W-1:0] r_payload_o;  // R payload
  // AXI manager interface towards the subordinate
  output wire axi_awvalid_o;  // AWVALID
  input wire axi_awready_i;  // AWREADY
  output wire [FID_W-1:0] axi_awid_o;  // AWID: fabric ID
  output wire [ADDR_W-1:0] axi_awaddr_o;  // AWADDR
  output wire [HK_LEN_W-1:0] axi_awlen_o;  // AWLEN
  output wire [HK_SIZE_W-1:0] axi_awsize_o;  // AWSIZE
  output wire [HK_BURST_W-1:0] axi_awburst_o;  // AWBURST
  output wire [HK_LOCK_W-1:0] axi_awlock_o;  // AWLOCK
  output wire [HK_CACHE_W-1:0] axi_awcache_o;  // AWCACHE
  output wire [HK_PROT_W-1:0] axi_awprot_o;  // AWPROT
  output wire [HK_QOS_W-1:0] axi_awqos_o;  // AWQOS
  output wire [HK_REGION_W-1:0] axi_awregion_o;  // AWREGION
  output wire [USER_W-1:0] axi_awuser_o;  // AWUSER
  output wire [HK_ATOP_W-1:0] axi_awatop_o;  // AWATOP
  output wire axi_wvalid_o;  // WVALID
  input wire axi_wready_i;  // WREADY
  output wire [DATA_W-1:0] axi_wdata_o;  // WDATA
  output wire [HK_STRB_W-1:0] axi_wstrb_o;  // WSTRB
  output wire axi_wlast_o;  // WLAST
  input wire axi_bvalid_i;  // BVALID
  output wire axi_bready_o;  // BREADY
  input wire [FID_W-1:0] axi_bid_i;  // BID: fabric ID
  input wire [HK_RESP_W-1:0] axi_bresp_i;  // BRESP
  output wire axi_arvalid_o;  // ARVALID
  input wire axi_arready_i;  // ARREADY
  output wire [FID_W-1:0] axi_arid_o;  // ARID: fabric ID
  output wire [ADDR_W-1:0] axi_araddr_o;  // ARADDR
  output wire [HK_LEN_W-1:0] axi_arlen_o;  // ARLEN
  output wire [HK_SIZE_W-1:0] axi_arsize_o;  // ARSIZE
  output wire [HK_BURST_W-1:0] axi_arburst_o;  // ARBURST
  output wire [HK_LOCK_W-1:0] axi_arlock_o;  // ARLOCK
  output wire [HK_CACHE_W-1:0] axi_arcache_o;  // ARCACHE
  output wire [HK_PROT_W-1:0] axi_arprot_o;  // ARPROT
  output wire [HK_QOS_W-1:0] axi_arqos_o;  // ARQOS
  output wire [HK_REGION_W-1:0] axi_arregion_o;  // ARREGION
  output wire [USER_W-1:0] axi_aruser_o;  // ARUSER
  input wire axi_rvalid_i;  // RVALID
  output wire axi_rready_o;  // RREADY
  input wire [FID_W-1:0] axi_rid_i;  // RID: fabric ID
  input wire [DATA_W-1:0] axi_rdata_i;  // RDATA
  input wire [HK_RESP_W-1:0] axi_rresp_i;  // RRESP
  input wire axi_rlast_i;  // RLAST

  // ---------------------------------------------------------------------------------------
  // Parameter checks (the units check their own parameters).
  // ---------------------------------------------------------------------------------------
  generate
    if ((NATIVE_EXCL != 0) && (NATIVE_EXCL != 1)) begin : g_err_native_excl
      initial begin
        $display("ERROR: hk_sub_node: NATIVE_EXCL = %0d must be 0 or 1", NATIVE_EXCL);
        $finish;
      end
    end
    if ((NATIVE_ATOMIC != 0) && (NATIVE_ATOMIC != 1)) begin : g_err_native_atomic
      initial begin
        $display("ERROR: hk_sub_node: NATIVE_ATOMIC = %0d must be 0 or 1", NATIVE_ATOMIC);
        $finish;
      end
    end
    if ((EXCL_NONE != 0) && (EXCL_NONE != 1)) begin : g_err_excl_none
      initial begin
        $display("ERROR: hk_sub_node: EXCL_NONE = %0d must be 0 or 1", EXCL_NONE);
        $finish;
      end
    end
    if ((EXCL_NONE == 1) && (NATIVE_EXCL == 1)) begin : g_err_excl_native_none
      initial begin
        $display("ERROR: hk_sub_node: NATIVE_EXCL and EXCL_NONE must not both be 1");
        $finish;
      end
    end
    if (FID_W != MGR_IDX_W + 1 + RID_W) begin : g_err_fid_w
      initial begin
        $display("ERROR: hk_sub_node: FID_W = %0d must be MGR_IDX_W + 1 + RID_W", FID_W);
        $finish;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Between the firewall and the atomic engine.
  // ---------------------------------------------------------------------------------------
  wire sbn_f_aw_valid;
  wire sbn_f_aw_ready;
  wire [FID_W-1:0] sbn_f_aw_id;
  wire [HK_AX_W-1:0] sbn_f_aw_payload;
  wire sbn_f_w_valid;
  wire sbn_f_w_ready;
  wire [HK_W_W-1:0] sbn_f_w_payload;
  wire sbn_f_b_valid;
  wire sbn_f_b_ready;
  wire [FID_W-1:0] sbn_f_b_id;
  wire [HK_RESP_W-1:0] sbn_f_b_resp;
  wire sbn_f_ar_valid;
  wire sbn_f_ar_ready;
  wire [FID_W-1:0] sbn_f_ar_id;
  wire [HK_AX_W-1:0] sbn_f_ar_payload;
  wire sbn_f_r_valid;
  wire sbn_f_r_ready;
  wire [FID_W-1:0] sbn_f_r_id;
  wire [HK_R_W-1:0] sbn_f_r_payload;

  // ---------------------------------------------------------------------------------------
  // Firewall, first in line: its AW and AR input registers are the node's only AW/AR
  // registers above hk_sub_port; the verdict is judged on them. A denial holds only its
  // manager (fw_hold_*_o to the request crossbar's arbiters of this subordinate).
  // ---------------------------------------------------------------------------------------
  hk_fw #(
      .FID_W      (FID_W),
      .MGR_IDX_W  (MGR_IDX_W),
      .RID_W      (RID_W),
      .NUM_MGR    (NUM_MGR),
      .MGR_ID_W   (MGR_ID_W),
      .ADDR_W     (ADDR_W),
      .DATA_W     (DATA_W),
      .USER_W     (USER_W),
      .FW_REGIONS (FW_REGIONS),
      .MGR_OUT_MAX(FW_MGR_OUT_MAX),
      .W_DEPTH    (FW_W_DEPTH),
      .RESET_ALLOW(FW_RESET_ALLOW)
  ) u_fw (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (fw_cfg_i),
      .commit_req_i  (fw_commit_req_i),
      .commit_ack_o  (fw_commit_ack_o),
      .s_aw_valid_i  (aw_valid_i),
      .s_aw_ready_o  (aw_ready_o),
      .s_aw_id_i     (aw_id_i),
      .s_aw_payload_i(aw_payload_i),
      .s_w_valid_i   (w_valid_i),
      .s_w_ready_o   (w_ready_o),
      .s_w_payload_i (w_payload_i),
      .s_b_valid_o   (b_valid_o),
      .s_b_ready_i   (b_ready_i),
      .s_b_id_o      (b_id_o),
      .s_b_resp_o    (b_resp_o),
      .s_ar_valid_i  (ar_valid_i),
      .s_ar_ready_o  (ar_ready_o),
      .s_ar_id_i     (ar_id_i),
      .s_ar_payload_i(ar_payload_i),
      .s_r_valid_o   (r_valid_o),
      .s_r_ready_i   (r_ready_i),
      .s_r_id_o      (r_id_o),
      .s_r_payload_o (r_payload_o),
      .m_aw_valid_o  (sbn_f_aw_valid),
      .m_aw_ready_i  (sbn_f_aw_ready),
      .m_aw_id_o     (sbn_f_aw_id),
      .m_aw_payload_o(sbn_f_aw_payload),
      .m_w_valid_o   (sbn_f_w_valid),
      .m_w_ready_i   (sbn_f_w_ready),
      .m_w_payload_o (sbn_f_w_payload),
      .m_b_valid_i   (sbn_f_b_valid),
      .m_b_ready_o   (sbn_f_b_ready),
      .m_b_id_i      (sbn_f_b_id),
      .m_b_resp_i    (sbn_f_b_resp),
      .m_ar_valid_o  (sbn_f_ar_valid),
      .m_ar_ready_i  (sbn_f_ar_ready),
      .m_ar_id_o     (sbn_f_ar_id),
      .m_ar_payload_o(sbn_f_ar_payload),
      .m_r_valid_i   (sbn_f_r_valid),
      .m_r_ready_o   (sbn_f_r_ready),
      .m_r_id_i      (sbn_f_r_id),
      .m_r_payload_i (sbn_f_r_payload),
      .flt_aw_valid_o(flt_aw_valid_o),
      .flt_aw_rec_o  (flt_aw_rec_o),
      .flt_ar_valid_o(flt_ar_valid_o),
      .flt_ar_rec_o  (flt_ar_rec_o),
      .evt_aw_deny_o (evt_aw_deny_o),
      .evt_ar_deny_o (evt_ar_deny_o),
      .evt_aw_drain_o(evt_aw_drain_o),
      .evt_ar_drain_o(evt_ar_drain_o),
      .hold_aw_o     (fw_hold_aw_o),
      .hold_ar_o     (fw_hold_ar_o)
  );

  // ---------------------------------------------------------------------------------------
  // Between the atomic engine and the exclusive monitor.
  // ---------------------------------------------------------------------------------------
  wire sbn_a_aw_valid;
  wire sbn_a_aw_ready;
  wire [FID_W-1:0] sbn_a_aw_id;
  wire [HK_AX_W-1:0] sbn_a_aw_payload;
  wire sbn_a_w_valid;
  wire sbn_a_w_ready;
  wire [HK_W_W-1:0] sbn_a_w_payload;
  wire sbn_a_b_valid;
  wire sbn_a_b_ready;
  wire [FID_W-1:0] sbn_a_b_id;
  wire [HK_RESP_W-1:0] sbn_a_b_resp;
  wire sbn_a_ar_valid;
  wire sbn_a_ar_ready;
  wire [FID_W-1:0] sbn_a_ar_id;
  wire [HK_AX_W-1:0] sbn_a_ar_payload;
  wire sbn_a_r_valid;
  wire sbn_a_r_ready;
  wire [FID_W-1:0] sbn_a_r_id;
  wire [HK_R_W-1:0] sbn_a_r_payload;

  // ---------------------------------------------------------------------------------------
  // Between the exclusive monitor and the subordinate-port slices.
  // ---------------------------------------------------------------------------------------
  wire sbn_e_aw_valid;
  wire sbn_e_aw_ready;
  wire [FID_W-1:0] sbn_e_aw_id;
  wire [HK_AX_W-1:0] sbn_e_aw_payload;
  wire sbn_e_w_valid;
  wire sbn_e_w_ready;
  wire [HK_W_W-1:0] sbn_e_w_payload;
  wire sbn_e_b_valid;
  wire sbn_e_b_ready;
  wire [FID_W-1:0] sbn_e_b_id;
  wire [HK_RESP_W-1:0] sbn_e_b_resp;
  wire sbn_e_ar_valid;
  wire sbn_e_ar_ready;
  wire [FID_W-1:0] sbn_e_ar_id;
  wire [HK_AX_W-1:0] sbn_e_ar_payload;
  wire sbn_e_r_valid;
  wire sbn_e_r_ready;
  wire [FID_W-1:0] sbn_e_r_id;
  wire [HK_R_W-1:0] sbn_e_r_payload;

  // Tracker outputs for the atomic engine and the exclusive monitor: the entries retiring in
  // this cycle, and per query port (HK_TRK_Q_*, port q at [q*TRK +: TRK]) the valid entries
  // that overlap the port's request and those with its fabric ID.
  /* verilator lint_off UNUSEDSIGNAL */
  // Not every query port's every vector has a reader (the atomic engine reads only the overlap
  // vectors of its port), so some bits are unused.
  (* maybe_unused *)
  wire [TRK_RD-1:0] sbn_trk_rd_free;
  (* maybe_unused *)
  wire [TRK_WR-1:0] sbn_trk_wr_free;
  (* maybe_unused *)
  wire [HK_TRK_NUM_Q*TRK_RD-1:0] sbn_trk_q_rd_ovl;
  (* maybe_unused *)
  wire [HK_TRK_NUM_Q*TRK_WR-1:0] sbn_trk_q_wr_ovl;
  (* maybe_unused *)
  wire [HK_TRK_NUM_Q*TRK_RD-1:0] sbn_trk_q_rd_fid;
  (* maybe_unused *)
  wire [HK_TRK_NUM_Q*TRK_WR-1:0] sbn_trk_q_wr_fid;
  (* maybe_unused *)
  wire [TRK_RD-1:0] sbn_trk_rd_prev;
  /* verilator lint_on UNUSEDSIGNAL */

  // The exclusive monitor's parked reads, for the atomic engine (zero without a monitor;
  // unread where the subordinate has native atomics).
  /* verilator lint_off UNUSEDSIGNAL */
  (* maybe_unused *)
  wire [HK_EXCL_PARK-1:0] sbn_mpk_wait;
  (* maybe_unused *)
  wire [HK_EXCL_PARK-1:0] sbn_mpk_fwd;
  (* maybe_unused *)
  wire [HK_EXCL_PARK*(ADDR_W-12)-1:0] sbn_mpk_page;
  (* maybe_unused *)
  wire [HK_EXCL_PARK*12-1:0] sbn_mpk_lo;
  (* maybe_unused *)
  wire [HK_EXCL_PARK*12-1:0] sbn_mpk_hi;
  (* maybe_unused *)
  wire [HK_EXCL_PARK-1:0] sbn_mpk_wild;
  /* verilator lint_on UNUSEDSIGNAL */
  // ---------------------------------------------------------------------------------------
  // Atomic engine. Its R and B outputs are a grant-held select without an output register
  // where the pass-through responses below it already leave a register: R from hk_sub_port's R
  // slice (the monitor's R is wired behind the engine), B from the monitor's B register or
  // hk_sub_port's B slice. The select adds no cycle and only its own depth to those paths.
  localparam integer ATOM_R_REG = SLICE[4] ? 0 : 1;
  // The monitor is built where the subordinate lacks native exclusives and supports them.
  localparam integer EXCL_MON = ((NATIVE_EXCL == 0) && (EXCL_NONE == 0)) ? 1 : 0;
  localparam integer ATOM_B_REG = ((EXCL_MON == 1) || SLICE[2]) ? 0 : 1;
  // ---------------------------------------------------------------------------------------
  generate
    if (NATIVE_ATOMIC == 0) begin : g_atomic
      hk_atomic_eng #(
          .FID_W    (FID_W),
          .MGR_IDX_W(MGR_IDX_W),
          .RID_W    (RID_W),
          .MGR_ID_W (MGR_ID_W),
          .ADDR_W   (ADDR_W),
          .DATA_W   (DATA_W),
          .USER_W   (USER_W),
          .NUM_SLOTS(ATOMIC_SLOTS),
          .TRK_RD   (TRK_RD),
          .TRK_WR   (TRK_WR),
          .MPARK    (HK_EXCL_PARK),
          .R_REG    (ATOM_R_REG),
          .B_REG    (ATOM_B_REG)
      ) u_atomic (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .s_aw_valid_i  (sbn_f_aw_valid),
          .s_aw_ready_o  (sbn_f_aw_ready),
          .s_aw_id_i     (sbn_f_aw_id),
          .s_aw_payload_i(sbn_f_aw_payload),
          .s_w_valid_i   (sbn_f_w_valid),
          .s_w_ready_o   (sbn_f_w_ready),
          .s_w_payload_i (sbn_f_w_payload),
          .s_b_valid_o   (sbn_f_b_valid),
          .s_b_ready_i   (sbn_f_b_ready),
          .s_b_id_o      (sbn_f_b_id),
          .s_b_resp_o    (sbn_f_b_resp),
          .s_ar_valid_i  (sbn_f_ar_valid),
          .s_ar_ready_o  (sbn_f_ar_ready),
          .s_ar_id_i     (sbn_f_ar_id),
          .s_ar_payload_i(sbn_f_ar_payload),
          .s_r_valid_o   (sbn_f_r_valid),
          .s_r_ready_i   (sbn_f_r_ready),
          .s_r_id_o      (sbn_f_r_id),
          .s_r_payload_o (sbn_f_r_payload),
          .m_aw_valid_o  (sbn_a_aw_valid),
          .m_aw_ready_i  (sbn_a_aw_ready),
          .m_aw_id_o     (sbn_a_aw_id),
          .m_aw_payload_o(sbn_a_aw_payload),
          .m_w_valid_o   (sbn_a_w_valid),
          .m_w_ready_i   (sbn_a_w_ready),
          .m_w_payload_o (sbn_a_w_payload),
          .m_b_valid_i   (sbn_a_b_valid),
          .m_b_ready_o   (sbn_a_b_ready),
          .m_b_id_i      (sbn_a_b_id),
          .m_b_resp_i    (sbn_a_b_resp),
          .m_ar_valid_o  (sbn_a_ar_valid),
          .m_ar_ready_i  (sbn_a_ar_ready),
          .m_ar_id_o     (sbn_a_ar_id),
          .m_ar_payload_o(sbn_a_ar_payload),
          .m_r_valid_i   (sbn_a_r_valid),
          .m_r_ready_o   (sbn_a_r_ready),
          .m_r_id_i      (sbn_a_r_id),
          .m_r_payload_i (sbn_a_r_payload),
          .trk_rd_ovl_i  (sbn_trk_q_rd_ovl[HK_TRK_Q_ATOMIC*TRK_RD+:TRK_RD]),
          .trk_wr_ovl_i  (sbn_trk_q_wr_ovl[HK_TRK_Q_ATOMIC*TRK_WR+:TRK_WR]),
          .trk_rd_free_i (sbn_trk_rd_free),
          .trk_wr_free_i (sbn_trk_wr_free),
          .trk_rd_prev_i (sbn_trk_rd_prev),
          .mon_pk_wait_i (sbn_mpk_wait),
          .mon_pk_fwd_i  (sbn_mpk_fwd),
          .mon_pk_page_i (sbn_mpk_page),
          .mon_pk_lo_i   (sbn_mpk_lo),
          .mon_pk_hi_i   (sbn_mpk_hi),
          .mon_pk_wild_i (sbn_mpk_wild)
      );
    end else begin : g_no_atomic
      assign sbn_a_aw_valid = sbn_f_aw_valid;
      assign sbn_f_aw_ready = sbn_a_aw_ready;
      assign sbn_a_aw_id = sbn_f_aw_id;
      assign sbn_a_aw_payload = sbn_f_aw_payload;
      assign sbn_a_w_valid = sbn_f_w_valid;
      assign sbn_f_w_ready = sbn_a_w_ready;
      assign sbn_a_w_payload = sbn_f_w_payload;
      assign sbn_f_b_valid = sbn_a_b_valid;
      assign sbn_a_b_ready = sbn_f_b_ready;
      assign sbn_f_b_id = sbn_a_b_id;
      assign sbn_f_b_resp = sbn_a_b_resp;
      assign sbn_a_ar_valid = sbn_f_ar_valid;
      assign sbn_f_ar_ready = sbn_a_ar_ready;
      assign sbn_a_ar_id = sbn_f_ar_id;
      assign sbn_a_ar_payload = sbn_f_ar_payload;
      assign sbn_f_r_valid = sbn_a_r_valid;
      assign sbn_a_r_ready = sbn_f_r_ready;
      assign sbn_f_r_id = sbn_a_r_id;
      assign sbn_f_r_payload = sbn_a_r_payload;
    end
  endgenerate


  // ---------------------------------------------------------------------------------------
  // Exclusive monitor: no AW, AR or W register (combinational pass-through); B from its own
  // register after the merge of its B responses; R as wires where another register is on the R
  // path (hk_sub_port's R slice below, or the atomic engine's R output register above, which the
  // engine has only where that slice is bypassed). The tracker's queries HK_TRK_Q_EXCL_AR and
  // HK_TRK_Q_EXCL_AW are on the monitor's s_ar and s_aw requests.
  localparam integer EXCL_R_REG = (SLICE[4] || (NATIVE_ATOMIC == 0)) ? 0 : 1;
  // Exclusive-write records: one per monitor (at least 4, at most 16), so that every pair that
  // competes for the monitors can have its failing write's B held (exclusive monitor page,
  // "Liveness rule").
  localparam integer EXCL_XW_MAX = (EXCL_MONITORS < 4) ? 4 :
      ((EXCL_MONITORS > 16) ? 16 : EXCL_MONITORS);
  // AX payload mask that clears AxLOCK (no exclusive support below, EXCL_NONE = 1).
  localparam [HK_AX_W-1:0] SBN_AX_LOCK_ONE = {{(HK_AX_W - 1) {1'b0}}, 1'b1};
  localparam [HK_AX_W-1:0] SBN_AX_NO_LOCK = ~(SBN_AX_LOCK_ONE << HK_AX_LOCK_LSB);
  // ---------------------------------------------------------------------------------------
  generate
    if (EXCL_MON == 1) begin : g_excl
      hk_excl_mon #(
          .FID_W    (FID_W),
          .MGR_IDX_W(MGR_IDX_W),
          .RID_W    (RID_W),
          .MGR_ID_W (MGR_ID_W),
          .ADDR_W   (ADDR_W),
          .DATA_W   (DATA_W),
          .USER_W   (USER_W),
          .NUM_MGR  (NUM_MGR),
          .NUM_MON  (EXCL_MONITORS),
          .TRK_RD   (TRK_RD),
          .TRK_WR   (TRK_WR),
          .PARK     (HK_EXCL_PARK),
          .XW_MAX   (EXCL_XW_MAX),
          .R_REG    (EXCL_R_REG)
      ) u_excl (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .s_aw_valid_i   (sbn_a_aw_valid),
          .s_aw_ready_o   (sbn_a_aw_ready),
          .s_aw_id_i      (sbn_a_aw_id),
          .s_aw_payload_i (sbn_a_aw_payload),
          .s_w_valid_i    (sbn_a_w_valid),
          .s_w_ready_o    (sbn_a_w_ready),
          .s_w_payload_i  (sbn_a_w_payload),
          .s_b_valid_o    (sbn_a_b_valid),
          .s_b_ready_i    (sbn_a_b_ready),
          .s_b_id_o       (sbn_a_b_id),
          .s_b_resp_o     (sbn_a_b_resp),
          .s_ar_valid_i   (sbn_a_ar_valid),
          .s_ar_ready_o   (sbn_a_ar_ready),
          .s_ar_id_i      (sbn_a_ar_id),
          .s_ar_payload_i (sbn_a_ar_payload),
          .s_r_valid_o    (sbn_a_r_valid),
          .s_r_ready_i    (sbn_a_r_ready),
          .s_r_id_o       (sbn_a_r_id),
          .s_r_payload_o  (sbn_a_r_payload),
          .m_aw_valid_o   (sbn_e_aw_valid),
          .m_aw_ready_i   (sbn_e_aw_ready),
          .m_aw_id_o      (sbn_e_aw_id),
          .m_aw_payload_o (sbn_e_aw_payload),
          .m_w_valid_o    (sbn_e_w_valid),
          .m_w_ready_i    (sbn_e_w_ready),
          .m_w_payload_o  (sbn_e_w_payload),
          .m_b_valid_i    (sbn_e_b_valid),
          .m_b_ready_o    (sbn_e_b_ready),
          .m_b_id_i       (sbn_e_b_id),
          .m_b_resp_i     (sbn_e_b_resp),
          .m_ar_valid_o   (sbn_e_ar_valid),
          .m_ar_ready_i   (sbn_e_ar_ready),
          .m_ar_id_o      (sbn_e_ar_id),
          .m_ar_payload_o (sbn_e_ar_payload),
          .m_r_valid_i    (sbn_e_r_valid),
          .m_r_ready_o    (sbn_e_r_ready),
          .m_r_id_i       (sbn_e_r_id),
          .m_r_payload_i  (sbn_e_r_payload),
          .trk_ar_wr_ovl_i(sbn_trk_q_wr_ovl[HK_TRK_Q_EXCL_AR*TRK_WR+:TRK_WR]),
          .trk_ar_rd_fid_i(sbn_trk_q_rd_fid[HK_TRK_Q_EXCL_AR*TRK_RD+:TRK_RD]),
          .trk_aw_wr_fid_i(sbn_trk_q_wr_fid[HK_TRK_Q_EXCL_AW*TRK_WR+:TRK_WR]),
          .trk_wr_free_i  (sbn_trk_wr_free),
          .pk_wait_o      (sbn_mpk_wait),
          .pk_fwd_o       (sbn_mpk_fwd),
          .pk_page_o      (sbn_mpk_page),
          .pk_lo_o        (sbn_mpk_lo),
          .pk_hi_o        (sbn_mpk_hi),
          .pk_wild_o      (sbn_mpk_wild),
          .clr_evt_o      (excl_clr_o)
      );
    end else if (EXCL_NONE == 1) begin : g_excl_none
      // No exclusive support below and no monitor: an exclusive is passed on as a normal
      // access (AxLOCK 0 at the port), so the subordinate answers it with OKAY, never EXOKAY
      // (AMBA AXI protocol specification, "Exclusive accesses").
      assign sbn_e_aw_valid = sbn_a_aw_valid;
      assign sbn_a_aw_ready = sbn_e_aw_ready;
      assign sbn_e_aw_id = sbn_a_aw_id;
      assign sbn_e_aw_payload = sbn_a_aw_payload & SBN_AX_NO_LOCK;
      assign sbn_e_w_valid = sbn_a_w_valid;
      assign sbn_a_w_ready = sbn_e_w_ready;
      assign sbn_e_w_payload = sbn_a_w_payload;
      assign sbn_a_b_valid = sbn_e_b_valid;
      assign sbn_e_b_ready = sbn_a_b_ready;
      assign sbn_a_b_id = sbn_e_b_id;
      assign sbn_a_b_resp = sbn_e_b_resp;
      assign sbn_e_ar_valid = sbn_a_ar_valid;
      assign sbn_a_ar_ready = sbn_e_ar_ready;
      assign sbn_e_ar_id = sbn_a_ar_id;
      assign sbn_e_ar_payload = sbn_a_ar_payload & SBN_AX_NO_LOCK;
      assign sbn_a_r_valid = sbn_e_r_valid;
      assign sbn_e_r_ready = sbn_a_r_ready;
      assign sbn_a_r_id = sbn_e_r_id;
      assign sbn_a_r_payload = sbn_e_r_payload;
      assign excl_clr_o = {NUM_MGR{1'b0}};
      assign sbn_mpk_wait = {HK_EXCL_PARK{1'b0}};
      assign sbn_mpk_fwd = {HK_EXCL_PARK{1'b0}};
      assign sbn_mpk_page = {(HK_EXCL_PARK * (ADDR_W - 12)) {1'b0}};
      assign sbn_mpk_lo = {(HK_EXCL_PARK * 12) {1'b0}};
      assign sbn_mpk_hi = {(HK_EXCL_PARK * 12) {1'b0}};
      assign sbn_mpk_wild = {HK_EXCL_PARK{1'b0}};
    end else begin : g_no_excl
      assign sbn_e_aw_valid = sbn_a_aw_valid;
      assign sbn_a_aw_ready = sbn_e_aw_ready;
      assign sbn_e_aw_id = sbn_a_aw_id;
      assign sbn_e_aw_payload = sbn_a_aw_payload;
      assign sbn_e_w_valid = sbn_a_w_valid;
      assign sbn_a_w_ready = sbn_e_w_ready;
      assign sbn_e_w_payload = sbn_a_w_payload;
      assign sbn_a_b_valid = sbn_e_b_valid;
      assign sbn_e_b_ready = sbn_a_b_ready;
      assign sbn_a_b_id = sbn_e_b_id;
      assign sbn_a_b_resp = sbn_e_b_resp;
      assign sbn_e_ar_valid = sbn_a_ar_valid;
      assign sbn_a_ar_ready = sbn_e_ar_ready;
      assign sbn_e_ar_id = sbn_a_ar_id;
      assign sbn_e_ar_payload = sbn_a_ar_payload;
      assign sbn_a_r_valid = sbn_e_r_valid;
      assign sbn_e_r_ready = sbn_a_r_ready;
      assign sbn_a_r_id = sbn_e_r_id;
      assign sbn_a_r_payload = sbn_e_r_payload;
      assign excl_clr_o = {NUM_MGR{1'b0}};
      assign sbn_mpk_wait = {HK_EXCL_PARK{1'b0}};
      assign sbn_mpk_fwd = {HK_EXCL_PARK{1'b0}};
      assign sbn_mpk_page = {(HK_EXCL_PARK * (ADDR_W - 12)) {1'b0}};
      assign sbn_mpk_lo = {(HK_EXCL_PARK * 12) {1'b0}};
      assign sbn_mpk_hi = {(HK_EXCL_PARK * 12) {1'b0}};
      assign sbn_mpk_wild = {HK_EXCL_PARK{1'b0}};
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Tracker point: the request handshake between the sbn_e_ streams and hk_sub_port. The
  // tracker's registered full flags hold AR / AW here (valid down and ready up), so a request
  // is accepted only with a free entry of its direction; W is not gated (its AW was accepted).
  // Responses are observed on hk_sub_port's B and R outputs, registers in full slice mode.
  // ---------------------------------------------------------------------------------------
  wire sbn_p_aw_valid;
  wire sbn_p_aw_ready;
  wire sbn_p_ar_valid;
  wire sbn_p_ar_ready;
  wire sbn_trk_rd_full;
  wire sbn_trk_wr_full;

  assign sbn_p_aw_valid = sbn_e_aw_valid && !sbn_trk_wr_full;
  assign sbn_e_aw_ready = sbn_p_aw_ready && !sbn_trk_wr_full;
  assign sbn_p_ar_valid = sbn_e_ar_valid && !sbn_trk_rd_full;
  assign sbn_e_ar_ready = sbn_p_ar_ready && !sbn_trk_rd_full;

  // Query inputs: the atomic engine's s_aw request (the firewall's m_aw), the monitor's s_ar
  // and s_aw requests (the engine's m_ar and m_aw).
  wire [HK_TRK_NUM_Q*ADDR_W-1:0] sbn_trk_q_addr;
  wire [HK_TRK_NUM_Q*HK_LEN_W-1:0] sbn_trk_q_len;
  wire [HK_TRK_NUM_Q*HK_SIZE_W-1:0] sbn_trk_q_size;
  wire [HK_TRK_NUM_Q*HK_BURST_W-1:0] sbn_trk_q_burst;
  wire [HK_TRK_NUM_Q*FID_W-1:0] sbn_trk_q_fid;

  assign sbn_trk_q_addr[HK_TRK_Q_ATOMIC*ADDR_W+:ADDR_W] = sbn_f_aw_payload[HK_AX_ADDR_LSB+:ADDR_W];
  assign sbn_trk_q_len[HK_TRK_Q_ATOMIC*HK_LEN_W+:HK_LEN_W] =
      sbn_f_aw_payload[HK_AX_LEN_LSB+:HK_LEN_W];
  assign sbn_trk_q_size[HK_TRK_Q_ATOMIC*HK_SIZE_W+:HK_SIZE_W] =
      sbn_f_aw_payload[HK_AX_SIZE_LSB+:HK_SIZE_W];
  assign sbn_trk_q_burst[HK_TRK_Q_ATOMIC*HK_BURST_W+:HK_BURST_W] =
      sbn_f_aw_payload[HK_AX_BURST_LSB+:HK_BURST_W];
  assign sbn_trk_q_fid[HK_TRK_Q_ATOMIC*FID_W+:FID_W] = sbn_f_aw_id;

  assign sbn_trk_q_addr[HK_TRK_Q_EXCL_AR*ADDR_W+:ADDR_W] = sbn_a_ar_payload[HK_AX_ADDR_LSB+:ADDR_W];
  assign sbn_trk_q_len[HK_TRK_Q_EXCL_AR*HK_LEN_W+:HK_LEN_W] =
      sbn_a_ar_payload[HK_AX_LEN_LSB+:HK_LEN_W];
  assign sbn_trk_q_size[HK_TRK_Q_EXCL_AR*HK_SIZE_W+:HK_SIZE_W] =
      sbn_a_ar_payload[HK_AX_SIZE_LSB+:HK_SIZE_W];
  assign sbn_trk_q_burst[HK_TRK_Q_EXCL_AR*HK_BURST_W+:HK_BURST_W] =
      sbn_a_ar_payload[HK_AX_BURST_LSB+:HK_BURST_W];
  assign sbn_trk_q_fid[HK_TRK_Q_EXCL_AR*FID_W+:FID_W] = sbn_a_ar_id;

  assign sbn_trk_q_addr[HK_TRK_Q_EXCL_AW*ADDR_W+:ADDR_W] = sbn_a_aw_payload[HK_AX_ADDR_LSB+:ADDR_W];
  assign sbn_trk_q_len[HK_TRK_Q_EXCL_AW*HK_LEN_W+:HK_LEN_W] =
      sbn_a_aw_payload[HK_AX_LEN_LSB+:HK_LEN_W];
  assign sbn_trk_q_size[HK_TRK_Q_EXCL_AW*HK_SIZE_W+:HK_SIZE_W] =
      sbn_a_aw_payload[HK_AX_SIZE_LSB+:HK_SIZE_W];
  assign sbn_trk_q_burst[HK_TRK_Q_EXCL_AW*HK_BURST_W+:HK_BURST_W] =
      sbn_a_aw_payload[HK_AX_BURST_LSB+:HK_BURST_W];
  assign sbn_trk_q_fid[HK_TRK_Q_EXCL_AW*FID_W+:FID_W] = sbn_a_aw_id;

  hk_sub_track #(
      .FID_W (FID_W),
      .ADDR_W(ADDR_W),
      .TRK_RD(TRK_RD),
      .TRK_WR(TRK_WR),
      .TAG_W (TRK_TAG_W),
      .NUM_Q (HK_TRK_NUM_Q)
  ) u_track (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ar_hs_i   (sbn_e_ar_valid && sbn_e_ar_ready),
      .ar_fid_i  (sbn_e_ar_id),
      .ar_addr_i (sbn_e_ar_payload[HK_AX_ADDR_LSB+:ADDR_W]),
      .ar_len_i  (sbn_e_ar_payload[HK_AX_LEN_LSB+:HK_LEN_W]),
      .ar_size_i (sbn_e_ar_payload[HK_AX_SIZE_LSB+:HK_SIZE_W]),
      .ar_burst_i(sbn_e_ar_payload[HK_AX_BURST_LSB+:HK_BURST_W]),
      .aw_hs_i   (sbn_e_aw_valid && sbn_e_aw_ready),
      .aw_fid_i  (sbn_e_aw_id),
      .aw_addr_i (sbn_e_aw_payload[HK_AX_ADDR_LSB+:ADDR_W]),
      .aw_len_i  (sbn_e_aw_payload[HK_AX_LEN_LSB+:HK_LEN_W]),
      .aw_size_i (sbn_e_aw_payload[HK_AX_SIZE_LSB+:HK_SIZE_W]),
      .aw_burst_i(sbn_e_aw_payload[HK_AX_BURST_LSB+:HK_BURST_W]),
      .r_hs_i    (sbn_e_r_valid && sbn_e_r_ready),
      .r_last_i  (sbn_e_r_payload[HK_R_LAST_LSB]),
      .r_id_i    (sbn_e_r_id),
      .b_hs_i    (sbn_e_b_valid && sbn_e_b_ready),
      .b_id_i    (sbn_e_b_id),
      .rd_full_o (sbn_trk_rd_full),
      .wr_full_o (sbn_trk_wr_full),
      .rd_free_o (sbn_trk_rd_free),
      .wr_free_o (sbn_trk_wr_free),
      .rd_prev_o (sbn_trk_rd_prev),
      .q_addr_i  (sbn_trk_q_addr),
      .q_len_i   (sbn_trk_q_len),
      .q_size_i  (sbn_trk_q_size),
      .q_burst_i (sbn_trk_q_burst),
      .q_fid_i   (sbn_trk_q_fid),
      .q_rd_ovl_o(sbn_trk_q_rd_ovl),
      .q_wr_ovl_o(sbn_trk_q_wr_ovl),
      .q_rd_fid_o(sbn_trk_q_rd_fid),
      .q_wr_fid_o(sbn_trk_q_wr_fid)
  );

  // ---------------------------------------------------------------------------------------
  // Subordinate-port slices.
  // ---------------------------------------------------------------------------------------
  hk_sub_port #(
      .FID_W   (FID_W),
      .ADDR_W  (ADDR_W),
      .DATA_W  (DATA_W),
      .USER_W  (USER_W),
      .MGR_ID_W(MGR_ID_W),
      .SLICE   (SLICE)
  ) u_sub_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .aw_valid_i    (sbn_p_aw_valid),
      .aw_ready_o    (sbn_p_aw_ready),
      .aw_id_i       (sbn_e_aw_id),
      .aw_payload_i  (sbn_e_aw_payload),
      .w_valid_i     (sbn_e_w_valid),
      .w_ready_o     (sbn_e_w_ready),
      .w_payload_i   (sbn_e_w_payload),
      .b_valid_o     (sbn_e_b_valid),
      .b_ready_i     (sbn_e_b_ready),
      .b_id_o        (sbn_e_b_id),
      .b_resp_o      (sbn_e_b_resp),
      .ar_valid_i    (sbn_p_ar_valid),
      .ar_ready_o    (sbn_p_ar_ready),
      .ar_id_i       (sbn_e_ar_id),
      .ar_payload_i  (sbn_e_ar_payload),
      .r_valid_o     (sbn_e_r_valid),
      .r_ready_i     (sbn_e_r_ready),
      .r_id_o        (sbn_e_r_id),
      .r_payload_o   (sbn_e_r_payload),
      .axi_awvalid_o (axi_awvalid_o),
      .axi_awready_i (axi_awready_i),
      .axi_awid_o    (axi_awid_o),
      .axi_awaddr_o  (axi_awaddr_o),
      .axi_awlen_o   (axi_awlen_o),
      .axi_awsize_o  (axi_awsize_o),
      .axi_awburst_o (axi_awburst_o),
      .axi_awlock_o  (axi_awlock_o),
      .axi_awcache_o (axi_awcache_o),
      .axi_awprot_o  (axi_awprot_o),
      .axi_awqos_o   (axi_awqos_o),
      .axi_awregion_o(axi_awregion_o),
      .axi_awuser_o  (axi_awuser_o),
      .axi_awatop_o  (axi_awatop_o),
      .axi_wvalid_o  (axi_wvalid_o),
      .axi_wready_i  (axi_wready_i),
      .axi_wdata_o   (axi_wdata_o),
      .axi_wstrb_o   (axi_wstrb_o),
      .axi_wlast_o   (axi_wlast_o),
      .axi_bvalid_i  (axi_bvalid_i),
      .axi_bready_o  (axi_bready_o),
      .axi_bid_i     (axi_bid_i),
      .axi_bresp_i   (axi_bresp_i),
      .axi_arvalid_o (axi_arvalid_o),
      .axi_arready_i (axi_arready_i),
      .axi_arid_o    (axi_arid_o),
      .axi_araddr_o  (axi_araddr_o),
      .axi_arlen_o   (axi_arlen_o),
      .axi_arsize_o  (axi_arsize_o),
      .axi_arburst_o (axi_arburst_o),
      .axi_arlock_o  (axi_arlock_o),
      .axi_arcache_o (axi_arcache_o),
      .axi_arprot_o  (axi_arprot_o),
      .axi_arqos_o   (axi_arqos_o),
      .axi_arregion_o(axi_arregion_o),
      .axi_aruser_o  (axi_aruser_o),
      .axi_rvalid_i  (axi_rvalid_i),
      .axi_rready_o  (axi_rready_o),
      .axi_rid_i     (axi_rid_i),
      .axi_rdata_i   (axi_rdata_i),
      .axi_rresp_i   (axi_rresp_i),
      .axi_rlast_i   (axi_rlast_i)
  );

endmodule

`default_nettype wire
