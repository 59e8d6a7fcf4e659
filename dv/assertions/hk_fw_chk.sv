// Hickory-AXI checker: hk_fw (address firewall of one subordinate), bound to every instance;
// ports only. Written from the firewall and fault log page ("Regions", "Verdict", "Shadow
// table, commit and configuration check", "Denial, hold and ordering", "Points in time",
// "Events"), not from the RTL. The checker keeps its own model: the table in force, the two
// input registers, the W order, the per-manager in-flight counts and the denials in service.
//   - handshake rules on all ten streams (hk_stream_chk; the unit's outputs quiet in reset);
//   - input registers: s_aw / s_ar ready is the register's own (low with two entries, and in
//     the first cycle after the reset's release: the register slice's ready is a registered
//     flag, common cells page and the slice's header);
//     a request is judged at the register's output in the first cycle in which the channel may
//     take it (not the commit point; on AW, with room in the W-order FIFO), by the table in
//     force; m_ valid exactly for a request presented before or judged allowed now, with the
//     register's ID and payload; a denied request leaves the register in its judgment cycle;
//   - the verdict includes the 4 KB-crossing denial (CAUSE 3, PROTO 3), whatever the table;
//   - commit point: the cycle after the first cycle with commit_req_i high (commit_ack_o);
//     the table is loaded at its end; cfg_i is stable while commit_req_i is high;
//   - hold: hold_aw_o / hold_ar_o bit m is high exactly while, at the end of the cycle before,
//     a denial of m on that channel is in service; a request of m at the register's output
//     waits unjudged meanwhile; in one interval of a manager's hold bit at most one request of
//     that manager is taken at s_ (the grant the arbiter presented before the hold rose);
//   - W: the beats go in the order of the AWs leaving the register; a pass entry's beats are
//     wired to m_w, a drain entry's are taken and dropped; no beat before its AW has left; every
//     burst has AWLEN + 1 beats with WLAST on the last;
//   - denied responses, per manager, with the other managers' responses flowing: a firewall B
//     is DECERR with the denied write's fabric ID, after its WLAST was drained and with no
//     forwarded write of the manager outstanding; firewall R beats are DECERR with zero data,
//     AxLEN + 1 beats for a read (at the earliest two cycles after its judgment, with no
//     forwarded read of the manager outstanding) or the atomic's beat count, RLAST on the last,
//     contiguous, the downstream R not taken meanwhile; downstream B and R pass unchanged;
//   - events: evt_x_deny_o and flt_x_valid_o two cycles after the judgment cycle, with the
//     record's fields (address, AxLEN, AxSIZE, AxPROT, manager ID and index, CAUSE, REGION,
//     AxLOCK, AWATOP, PERM, PROTO); evt_x_drain_o while a denial of the channel is in service.

`ifndef HK_FW_CHK_SV
`define HK_FW_CHK_SV

module hk_fw_chk #(
    parameter  integer FID_W       = 4,
    parameter  integer MGR_IDX_W   = 1,
    parameter  integer RID_W       = 2,
    parameter  integer NUM_MGR     = 2,
    parameter  integer MGR_ID_W    = 4,
    parameter  integer ADDR_W      = 32,
    parameter  integer DATA_W      = 64,
    parameter  integer USER_W      = 2,
    parameter  integer FW_REGIONS  = 4,
    parameter  integer W_DEPTH     = 4,
    parameter  integer RESET_ALLOW = 1,
    localparam integer AX_W        = ADDR_W + 35 + USER_W + MGR_ID_W,
    localparam integer W_W         = DATA_W + DATA_W / 8 + 1,
    localparam integer R_W         = DATA_W + 3,
    localparam integer PAGE_W      = ADDR_W - 12,
    localparam integer ENT_W       = 1 + 6 + 2 * NUM_MGR + 2 * PAGE_W,
    localparam integer CFG_W       = 1 + FW_REGIONS * ENT_W,
    localparam integer FLT_W       = ADDR_W + MGR_ID_W + 37
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [  CFG_W-1:0] cfg_i,
    input logic               commit_req_i,
    input logic               commit_ack_o,
    input logic               s_aw_valid_i,
    input logic               s_aw_ready_o,
    input logic [  FID_W-1:0] s_aw_id_i,
    input logic [   AX_W-1:0] s_aw_payload_i,
    input logic               s_w_valid_i,
    input logic               s_w_ready_o,
    input logic [    W_W-1:0] s_w_payload_i,
    input logic               s_b_valid_o,
    input logic               s_b_ready_i,
    input logic [  FID_W-1:0] s_b_id_o,
    input logic [        1:0] s_b_resp_o,
    input logic               s_ar_valid_i,
    input logic               s_ar_ready_o,
    input logic [  FID_W-1:0] s_ar_id_i,
    input logic [   AX_W-1:0] s_ar_payload_i,
    input logic               s_r_valid_o,
    input logic               s_r_ready_i,
    input logic [  FID_W-1:0] s_r_id_o,
    input logic [    R_W-1:0] s_r_payload_o,
    input logic               m_aw_valid_o,
    input logic               m_aw_ready_i,
    input logic [  FID_W-1:0] m_aw_id_o,
    input logic [   AX_W-1:0] m_aw_payload_o,
    input logic               m_w_valid_o,
    input logic               m_w_ready_i,
    input logic [    W_W-1:0] m_w_payload_o,
    input logic               m_b_valid_i,
    input logic               m_b_ready_o,
    input logic [  FID_W-1:0] m_b_id_i,
    input logic [        1:0] m_b_resp_i,
    input logic               m_ar_valid_o,
    input logic               m_ar_ready_i,
    input logic [  FID_W-1:0] m_ar_id_o,
    input logic [   AX_W-1:0] m_ar_payload_o,
    input logic               m_r_valid_i,
    input logic               m_r_ready_o,
    input logic [  FID_W-1:0] m_r_id_i,
    input logic [    R_W-1:0] m_r_payload_i,
    input logic               flt_aw_valid_o,
    input logic [  FLT_W-1:0] flt_aw_rec_o,
    input logic               flt_ar_valid_o,
    input logic [  FLT_W-1:0] flt_ar_rec_o,
    input logic               evt_aw_deny_o,
    input logic               evt_ar_deny_o,
    input logic               evt_aw_drain_o,
    input logic               evt_ar_drain_o,
    input logic [NUM_MGR-1:0] hold_aw_o,
    input logic [NUM_MGR-1:0] hold_ar_o
);
  `include "hk_axi_defs.vh"
  `include "hk_fabric.vh"
  `include "hk_fw.vh"

  if (AX_W != HK_AX_W || W_W != HK_W_W || R_W != HK_R_W || CFG_W != HK_FW_CFG_W ||
      FLT_W != HK_FLT_SRC_W || ENT_W != HK_FW_ENT_W) begin : g_bad_widths
    initial $fatal(1, "ERROR: hk_fw_chk: port widths differ from hk_fabric.vh / hk_fw.vh");
  end

  localparam integer FID_TBIT = RID_W;  // write-table bit of the fabric ID
  localparam integer FID_MGR_LSB = RID_W + 1;  // manager-index field of the fabric ID
  localparam integer CNT_W = 8;  // model counts
  localparam integer WQ_N = W_DEPTH + 1;  // model W order (one spare entry: a fault shows)
  // Verdict word: allow, CAUSE, REGION, PERM, PROTO.
  localparam integer VD_W = 1 + HK_FLT_CAUSE_W + HK_FLT_IDX_W + HK_FLT_PERM_W + HK_FLT_PROTO_W;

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

  // One cycle out of reset at least: the input registers' ready flags are set.
  logic up_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_up
    if (!rst_ni) up_q <= 1'b0;
    else up_q <= 1'b1;
  end

  // ------------------------------------------------------------------------------------------
  // Handshake rules.
  // ------------------------------------------------------------------------------------------
  hk_stream_chk #(
      .W(FID_W + AX_W)
  ) u_s_aw (
      .clk_i,
      .rst_ni,
      .valid_i  (s_aw_valid_i),
      .ready_i  (s_aw_ready_o),
      .payload_i({s_aw_id_i, s_aw_payload_i})
  );
  hk_stream_chk #(
      .W(W_W)
  ) u_s_w (
      .clk_i,
      .rst_ni,
      .valid_i  (s_w_valid_i),
      .ready_i  (s_w_ready_o),
      .payload_i(s_w_payload_i)
  );
  hk_stream_chk #(
      .W(FID_W + 2),
      .QUIET_IN_RESET(1)
  ) u_s_b (
      .clk_i,
      .rst_ni,
      .valid_i  (s_b_valid_o),
      .ready_i  (s_b_ready_i),
      .payload_i({s_b_id_o, s_b_resp_o})
  );
  hk_stream_chk #(
      .W(FID_W + AX_W)
  ) u_s_ar (
      .clk_i,
      .rst_ni,
      .valid_i  (s_ar_valid_i),
      .ready_i  (s_ar_ready_o),
      .payload_i({s_ar_id_i, s_ar_payload_i})
  );
  hk_stream_chk #(
      .W(FID_W + R_W),
      .QUIET_IN_RESET(1)
  ) u_s_r (
      .clk_i,
      .rst_ni,
      .valid_i  (s_r_valid_o),
      .ready_i  (s_r_ready_i),
      .payload_i({s_r_id_o, s_r_payload_o})
  );
  hk_stream_chk #(
      .W(FID_W + AX_W),
      .QUIET_IN_RESET(1)
  ) u_m_aw (
      .clk_i,
      .rst_ni,
      .valid_i  (m_aw_valid_o),
      .ready_i  (m_aw_ready_i),
      .payload_i({m_aw_id_o, m_aw_payload_o})
  );
  hk_stream_chk #(
      .W(W_W),
      .QUIET_IN_RESET(1)
  ) u_m_w (
      .clk_i,
      .rst_ni,
      .valid_i  (m_w_valid_o),
      .ready_i  (m_w_ready_i),
      .payload_i(m_w_payload_o)
  );
  hk_stream_chk #(
      .W(FID_W + 2)
  ) u_m_b (
      .clk_i,
      .rst_ni,
      .valid_i  (m_b_valid_i),
      .ready_i  (m_b_ready_o),
      .payload_i({m_b_id_i, m_b_resp_i})
  );
  hk_stream_chk #(
      .W(FID_W + AX_W),
      .QUIET_IN_RESET(1)
  ) u_m_ar (
      .clk_i,
      .rst_ni,
      .valid_i  (m_ar_valid_o),
      .ready_i  (m_ar_ready_i),
      .payload_i({m_ar_id_o, m_ar_payload_o})
  );
  hk_stream_chk #(
      .W(FID_W + R_W)
  ) u_m_r (
      .clk_i,
      .rst_ni,
      .valid_i  (m_r_valid_i),
      .ready_i  (m_r_ready_o),
      .payload_i({m_r_id_i, m_r_payload_i})
  );

  // ------------------------------------------------------------------------------------------
  // The checker's verdict (page, "Regions" and "Verdict").
  // ------------------------------------------------------------------------------------------
  function automatic logic [MGR_IDX_W-1:0] mgr_of(logic [FID_W-1:0] id);
    return id[FID_MGR_LSB+:MGR_IDX_W];
  endfunction

  // 4 KB crossing of an INCR burst; WRAP and FIXED bursts never cross.
  function automatic logic crosses(logic [AX_W-1:0] p);
    int unsigned off;
    int unsigned size;
    size = int'(p[HK_AX_SIZE_LSB+:HK_SIZE_W]);
    off  = int'(p[HK_AX_ADDR_LSB+:12]) & ~((32'd1 << size) - 1);
    return p[HK_AX_BURST_LSB+:HK_BURST_W] == HK_BURST_INCR &&
        off + ((int'(p[HK_AX_LEN_LSB+:HK_LEN_W]) + 1) << size) > 4096;
  endfunction

  function automatic logic [VD_W-1:0] verdict(logic [CFG_W-1:0] t, logic [FID_W-1:0] id,
                                              logic [AX_W-1:0] p, logic is_write);
    logic [PAGE_W-1:0] pg;
    logic [2:0] prot;
    logic need_rd;
    logic need_wr;
    logic any_hit;
    logic any_deny;
    logic [HK_FLT_IDX_W-1:0] region;
    logic [HK_FLT_PERM_W-1:0] perm;
    int m;
    pg = p[HK_AX_ADDR_LSB+12+:PAGE_W];
    prot = p[HK_AX_PROT_LSB+:HK_PROT_W];
    need_rd = !is_write || p[HK_AX_ATOP_LSB+5];
    need_wr = is_write;
    m = int'(mgr_of(id));
    any_hit = 1'b0;
    any_deny = 1'b0;
    region = '0;
    perm = HK_FLT_PERM_NONE;
    for (int r = FW_REGIONS - 1; r >= 0; r--) begin
      logic [ENT_W-1:0] e;
      logic hit;
      logic mask_ok;
      logic sec_ok;
      logic priv_ok;
      logic instr_ok;
      e = t[HK_FW_CFG_REGION_LSB+r*ENT_W+:ENT_W];
      hit = e[HK_FW_ENT_EN_BIT] && e[HK_FW_ENT_BASE_LSB+:PAGE_W] <= pg &&
          pg <= e[HK_FW_ENT_LIMIT_LSB+:PAGE_W];
      mask_ok = m < NUM_MGR && (!need_rd || e[HK_FW_ENT_RMASK_LSB+m]) &&
          (!need_wr || e[HK_FW_ENT_WMASK_LSB+m]);
      sec_ok = prot[HK_PROT_NONSECURE_BIT] ? e[HK_FW_ENT_ADM_LSB+HK_FW_ADM_NONSECURE] :
          e[HK_FW_ENT_ADM_LSB+HK_FW_ADM_SECURE];
      priv_ok = prot[HK_PROT_PRIVILEGED_BIT] ? e[HK_FW_ENT_ADM_LSB+HK_FW_ADM_PRIV] :
          e[HK_FW_ENT_ADM_LSB+HK_FW_ADM_UNPRIV];
      instr_ok = prot[HK_PROT_INSTRUCTION_BIT] ? e[HK_FW_ENT_ADM_LSB+HK_FW_ADM_INSTR] :
          e[HK_FW_ENT_ADM_LSB+HK_FW_ADM_DATA];
      any_hit = any_hit || hit;
      // Walked from the top, so the lowest denying region is the last one written.
      if (hit && !(mask_ok && sec_ok && priv_ok && instr_ok)) begin
        any_deny = 1'b1;
        region = HK_FLT_IDX_W'(r);
        perm = !mask_ok ? HK_FLT_PERM_MASK : !sec_ok ? HK_FLT_PERM_SECURE :
            !priv_ok ? HK_FLT_PERM_PRIV : HK_FLT_PERM_INSTR;
      end
    end
    if (crosses(p))
      return {1'b0, HK_FLT_CAUSE_PROTO, HK_FLT_IDX_W'(0), HK_FLT_PERM_NONE, HK_FLT_PROTO_FW_4K};
    if (any_deny) return {1'b0, HK_FLT_CAUSE_FW_REGION, region, perm, HK_FLT_PROTO_NONE};
    if (!any_hit && !t[HK_FW_CFG_DEFAULT_BIT])
      return {1'b0, HK_FLT_CAUSE_FW_NONE, HK_FLT_IDX_W'(0), HK_FLT_PERM_NONE, HK_FLT_PROTO_NONE};
    return {1'b1, {(VD_W - 1) {1'b0}}};
  endfunction

  // The source record the page gives a denial ("Record" of the fault log).
  function automatic logic [FLT_W-1:0] record_of(logic [FID_W-1:0] id, logic [AX_W-1:0] p,
                                                 logic is_write, logic [VD_W-1:0] v);
    logic [FLT_W-1:0] rec;
    rec = '0;
    rec[HK_FLT_ADDR_LSB+:ADDR_W] = p[HK_AX_ADDR_LSB+:ADDR_W];
    rec[HK_FLT_LEN_LSB+:HK_LEN_W] = p[HK_AX_LEN_LSB+:HK_LEN_W];
    rec[HK_FLT_SIZE_LSB+:HK_SIZE_W] = p[HK_AX_SIZE_LSB+:HK_SIZE_W];
    rec[HK_FLT_PROT_LSB+:HK_PROT_W] = p[HK_AX_PROT_LSB+:HK_PROT_W];
    rec[HK_FLT_MID_LSB+:MGR_ID_W] = p[HK_AX_MID_LSB+:MGR_ID_W];
    rec[HK_FLT_MGR_LSB+:HK_FLT_IDX_W] = HK_FLT_IDX_W'(mgr_of(id));
    rec[HK_FLT_CAUSE_LSB+:HK_FLT_CAUSE_W] = v[VD_W-2-:HK_FLT_CAUSE_W];
    rec[HK_FLT_REGION_LSB+:HK_FLT_IDX_W] = v[HK_FLT_PERM_W+HK_FLT_PROTO_W+:HK_FLT_IDX_W];
    rec[HK_FLT_LOCK_LSB+:HK_LOCK_W] = p[HK_AX_LOCK_LSB+:HK_LOCK_W];
    rec[HK_FLT_ATOP_LSB+:HK_ATOP_W] = is_write ? p[HK_AX_ATOP_LSB+:HK_ATOP_W] : '0;
    rec[HK_FLT_PERM_LSB+:HK_FLT_PERM_W] = v[HK_FLT_PROTO_W+:HK_FLT_PERM_W];
    rec[HK_FLT_PROTO_LSB+:HK_FLT_PROTO_W] = v[0+:HK_FLT_PROTO_W];
    return rec;
  endfunction

  // R beats of a denied atomic with read data (page, "Denial, hold and ordering"): AtomicLoad
  // and AtomicSwap AWLEN + 1, AtomicCompare max(1, (AWLEN + 1) / 2); 0 without read data.
  function automatic logic [8:0] atomic_r_beats(logic [AX_W-1:0] p);
    logic [5:0] atop;
    logic [8:0] n;
    atop = p[HK_AX_ATOP_LSB+:HK_ATOP_W];
    n = 9'(p[HK_AX_LEN_LSB+:HK_LEN_W]) + 9'd1;
    if (!atop[5]) return 9'd0;
    if (atop == HK_ATOP_COMPARE) return (n > 9'd1) ? (n >> 1) : 9'd1;
    return n;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Model state (registers; the next values are formed below).
  // ------------------------------------------------------------------------------------------
  logic [CFG_W-1:0] tbl_q;  // table in force
  logic creq_q;  // commit_req_i one and two cycles ago
  logic creq2_q;
  // Input registers: entry 0 is the older (the register's output).
  logic [1:0] awr_v_q;
  logic [FID_W-1:0] awr_id_q[2];
  logic [AX_W-1:0] awr_pl_q[2];
  logic awr_pres_q;  // entry 0 was presented at m_aw and not taken
  logic [1:0] arr_v_q;
  logic [FID_W-1:0] arr_id_q[2];
  logic [AX_W-1:0] arr_pl_q[2];
  logic arr_pres_q;
  // W order: one entry per AW that left the register, until its WLAST.
  logic wq_drain_q[WQ_N];
  logic [MGR_IDX_W-1:0] wq_mgr_q[WQ_N];
  logic [HK_LEN_W-1:0] wq_len_q[WQ_N];
  logic [$clog2(WQ_N+1)-1:0] wq_cnt_q;
  logic [8:0] w_beat_q;  // beats of the head burst taken
  // Per fabric manager: in-flight counts and the denials in service.
  logic [CNT_W-1:0] wr_out_q[NUM_MGR];
  logic [CNT_W-1:0] rd_out_q[NUM_MGR];
  logic dw_v_q[NUM_MGR];  // denied write in service
  logic [FID_W-1:0] dw_id_q[NUM_MGR];
  logic dw_wdone_q[NUM_MGR];  // its WLAST was drained
  logic dw_bdone_q[NUM_MGR];  // its B was taken
  logic [8:0] dw_rn_q[NUM_MGR];  // R beats it owes (0: none)
  logic dw_rdone_q[NUM_MGR];  // its RLAST was taken (or it owes none)
  logic dr_v_q[NUM_MGR];  // denied read in service
  logic [FID_W-1:0] dr_id_q[NUM_MGR];
  logic [8:0] dr_n_q[NUM_MGR];
  logic dr_young_q[NUM_MGR];  // judged in the cycle before
  // DECERR R burst in progress (a beat taken, its last not yet).
  logic rb_act_q;
  logic rb_wr_q;
  logic [MGR_IDX_W-1:0] rb_mgr_q;
  logic [8:0] rb_beat_q;
  // Denial events, one and two cycles after the judgment.
  logic [1:0] awd_v_q;
  logic [FLT_W-1:0] awd_rec_q[2];
  logic [1:0] ard_v_q;
  logic [FLT_W-1:0] ard_rec_q[2];

  // ------------------------------------------------------------------------------------------
  // This cycle (from the state above and the inputs).
  // ------------------------------------------------------------------------------------------
  logic cp;  // commit point: the cycle after the first cycle with commit_req_i high
  assign cp = creq_q && !creq2_q;

  logic aw_go;
  logic ar_go;
  assign aw_go = !cp && 32'(wq_cnt_q) < W_DEPTH;
  assign ar_go = !cp;

  logic [VD_W-1:0] aw_vd;
  logic [VD_W-1:0] ar_vd;
  assign aw_vd = verdict(tbl_q, awr_id_q[0], awr_pl_q[0], 1'b1);
  assign ar_vd = verdict(tbl_q, arr_id_q[0], arr_pl_q[0], 1'b0);

  logic exp_m_aw_valid;
  logic exp_m_ar_valid;
  logic aw_deny;  // the request at the AW register's output is judged and denied now
  logic ar_deny;
  // A request whose manager has a denial of that channel in service waits, unjudged, at the
  // register's output until the denial's response is taken (page, "Denial, hold and
  // ordering").
  logic aw_deny_free;
  logic ar_deny_free;
  assign exp_m_aw_valid = awr_v_q[0] && (awr_pres_q || (aw_vd[VD_W-1] && aw_go && aw_deny_free));
  assign exp_m_ar_valid = arr_v_q[0] && (arr_pres_q || (ar_vd[VD_W-1] && ar_go && ar_deny_free));
  assign aw_deny = awr_v_q[0] && !awr_pres_q && aw_go && aw_deny_free && !aw_vd[VD_W-1];
  assign ar_deny = arr_v_q[0] && !arr_pres_q && ar_go && ar_deny_free && !ar_vd[VD_W-1];

  logic aw_in;
  logic ar_in;
  logic aw_fwd;
  logic ar_fwd;
  assign aw_in  = s_aw_valid_i && s_aw_ready_o;
  assign ar_in  = s_ar_valid_i && s_ar_ready_o;
  assign aw_fwd = exp_m_aw_valid && m_aw_ready_i;
  assign ar_fwd = exp_m_ar_valid && m_ar_ready_i;

  logic [MGR_IDX_W-1:0] aw_mgr;
  logic [MGR_IDX_W-1:0] ar_mgr;
  assign aw_mgr = mgr_of(awr_id_q[0]);
  assign ar_mgr = mgr_of(arr_id_q[0]);

  // W at s_w: the head entry of the W order owns it.
  logic w_hs;
  logic w_last;
  logic w_head;
  logic w_head_drain;
  logic [MGR_IDX_W-1:0] w_head_mgr;
  logic [HK_LEN_W-1:0] w_head_len;
  assign w_hs = s_w_valid_i && s_w_ready_o;
  assign w_last = s_w_payload_i[HK_W_LAST_LSB];
  assign w_head = wq_cnt_q != '0;
  assign w_head_drain = wq_drain_q[0];
  assign w_head_mgr = wq_mgr_q[0];
  assign w_head_len = wq_len_q[0];

  // B: from m_b (passed in its cycle) or the firewall's DECERR B.
  logic b_hs;
  logic mb_hs;
  logic b_fw;
  logic [MGR_IDX_W-1:0] b_mgr;
  logic b_fw_ok;
  assign b_hs  = s_b_valid_o && s_b_ready_i;
  assign mb_hs = m_b_valid_i && m_b_ready_o;
  assign b_fw  = b_hs && !mb_hs;
  assign b_mgr = mgr_of(s_b_id_o);
  always_comb begin
    b_fw_ok = 1'b0;
    for (int m = 0; m < NUM_MGR; m++) begin
      if (32'(b_mgr) == m) begin
        b_fw_ok = dw_v_q[m] && dw_id_q[m] == s_b_id_o && dw_wdone_q[m] && !dw_bdone_q[m] &&
            wr_out_q[m] == '0 && s_b_resp_o == HK_RESP_DECERR;
      end
    end
  end

  // R: from m_r (passed in its cycle) or a DECERR burst of a denied read or atomic.
  logic r_hs;
  logic mr_hs;
  logic r_fw;
  logic r_src_wr;  // the burst's source: a denied write (atomic) or read
  logic [MGR_IDX_W-1:0] r_src_mgr;
  logic [8:0] r_beat;
  logic [8:0] r_n;
  logic r_due;  // the source is in service, due (counts zero, WLAST drained / two cycles)
  logic r_id_ok;
  logic r_last_exp;
  assign r_hs = s_r_valid_o && s_r_ready_i;
  assign mr_hs = m_r_valid_i && m_r_ready_o;
  assign r_fw = r_hs && !mr_hs;
  assign r_src_wr = rb_act_q ? rb_wr_q : s_r_id_o[FID_TBIT];
  assign r_src_mgr = rb_act_q ? rb_mgr_q : mgr_of(s_r_id_o);
  assign r_beat = rb_act_q ? rb_beat_q : 9'd0;
  always_comb begin
    r_due   = 1'b0;
    r_id_ok = 1'b0;
    r_n     = 9'd1;
    for (int m = 0; m < NUM_MGR; m++) begin
      if (32'(r_src_mgr) == m) begin
        if (r_src_wr) begin
          r_n = dw_rn_q[m];
          r_id_ok = dw_id_q[m] == s_r_id_o;
          r_due = dw_v_q[m] && dw_rn_q[m] != '0 && !dw_rdone_q[m] && dw_wdone_q[m] &&
              (rb_act_q || wr_out_q[m] == '0);
        end else begin
          r_n = dr_n_q[m];
          r_id_ok = dr_id_q[m] == s_r_id_o;
          r_due = dr_v_q[m] && !dr_young_q[m] && (rb_act_q || rd_out_q[m] == '0);
        end
      end
    end
  end
  assign r_last_exp = r_beat + 9'd1 == r_n;

  // Expected hold bits: a denial of m in service.
  logic [NUM_MGR-1:0] exp_hold_aw;
  logic [NUM_MGR-1:0] exp_hold_ar;
  logic any_dw;
  logic any_dr;
  always_comb begin
    any_dw = 1'b0;
    any_dr = 1'b0;
    for (int m = 0; m < NUM_MGR; m++) begin
      exp_hold_aw[m] = dw_v_q[m];
      exp_hold_ar[m] = dr_v_q[m];
      any_dw = any_dw || dw_v_q[m];
      any_dr = any_dr || dr_v_q[m];
    end
  end

  // The register's request's manager has no denial of that channel in service.
  always_comb begin
    aw_deny_free = 1'b1;
    ar_deny_free = 1'b1;
    for (int m = 0; m < NUM_MGR; m++) begin
      if (32'(aw_mgr) == m && dw_v_q[m]) aw_deny_free = 1'b0;
      if (32'(ar_mgr) == m && dr_v_q[m]) ar_deny_free = 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Model update.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_model
    if (!rst_ni) begin
      tbl_q <= '0;
      tbl_q[HK_FW_CFG_DEFAULT_BIT] <= RESET_ALLOW != 0;
      creq_q <= 1'b0;
      creq2_q <= 1'b0;
      awr_v_q <= '0;
      awr_pres_q <= 1'b0;
      arr_v_q <= '0;
      arr_pres_q <= 1'b0;
      wq_cnt_q <= '0;
      w_beat_q <= '0;
      rb_act_q <= 1'b0;
      rb_wr_q <= 1'b0;
      rb_mgr_q <= '0;
      rb_beat_q <= '0;
      awd_v_q <= '0;
      ard_v_q <= '0;
      for (int i = 0; i < 2; i++) begin
        awr_id_q[i]  <= '0;
        awr_pl_q[i]  <= '0;
        arr_id_q[i]  <= '0;
        arr_pl_q[i]  <= '0;
        awd_rec_q[i] <= '0;
        ard_rec_q[i] <= '0;
      end
      for (int i = 0; i < WQ_N; i++) begin
        wq_drain_q[i] <= 1'b0;
        wq_mgr_q[i]   <= '0;
        wq_len_q[i]   <= '0;
      end
      for (int m = 0; m < NUM_MGR; m++) begin
        wr_out_q[m] <= '0;
        rd_out_q[m] <= '0;
        dw_v_q[m] <= 1'b0;
        dw_id_q[m] <= '0;
        dw_wdone_q[m] <= 1'b0;
        dw_bdone_q[m] <= 1'b0;
        dw_rn_q[m] <= '0;
        dw_rdone_q[m] <= 1'b0;
        dr_v_q[m] <= 1'b0;
        dr_id_q[m] <= '0;
        dr_n_q[m] <= '0;
        dr_young_q[m] <= 1'b0;
      end
    end else begin
      // Table in force and commit point.
      creq_q  <= commit_req_i;
      creq2_q <= creq_q;
      if (cp) tbl_q <= cfg_i;

      // AW input register.
      begin
        logic [1:0] v;
        logic [FID_W-1:0] id[2];
        logic [AX_W-1:0] pl[2];
        logic pres;
        v = awr_v_q;
        id = awr_id_q;
        pl = awr_pl_q;
        pres = awr_pres_q && !aw_fwd;
        if (aw_fwd || aw_deny) begin
          v = {1'b0, v[1]};
          id[0] = id[1];
          pl[0] = pl[1];
          pres = 1'b0;
        end else if (exp_m_aw_valid) begin
          pres = 1'b1;
        end
        if (aw_in) begin
          if (!v[0]) begin
            v[0]  = 1'b1;
            id[0] = s_aw_id_i;
            pl[0] = s_aw_payload_i;
          end else begin
            v[1]  = 1'b1;
            id[1] = s_aw_id_i;
            pl[1] = s_aw_payload_i;
          end
        end
        awr_v_q <= v;
        awr_id_q <= id;
        awr_pl_q <= pl;
        awr_pres_q <= pres;
      end

      // AR input register.
      begin
        logic [1:0] v;
        logic [FID_W-1:0] id[2];
        logic [AX_W-1:0] pl[2];
        logic pres;
        v = arr_v_q;
        id = arr_id_q;
        pl = arr_pl_q;
        pres = arr_pres_q && !ar_fwd;
        if (ar_fwd || ar_deny) begin
          v = {1'b0, v[1]};
          id[0] = id[1];
          pl[0] = pl[1];
          pres = 1'b0;
        end else if (exp_m_ar_valid) begin
          pres = 1'b1;
        end
        if (ar_in) begin
          if (!v[0]) begin
            v[0]  = 1'b1;
            id[0] = s_ar_id_i;
            pl[0] = s_ar_payload_i;
          end else begin
            v[1]  = 1'b1;
            id[1] = s_ar_id_i;
            pl[1] = s_ar_payload_i;
          end
        end
        arr_v_q <= v;
        arr_id_q <= id;
        arr_pl_q <= pl;
        arr_pres_q <= pres;
      end

      // W order: pop at the WLAST handshake, push for the AW that leaves the register.
      begin
        logic drain[WQ_N];
        logic [MGR_IDX_W-1:0] mg[WQ_N];
        logic [HK_LEN_W-1:0] ln[WQ_N];
        int n;
        drain = wq_drain_q;
        mg = wq_mgr_q;
        ln = wq_len_q;
        n = int'(wq_cnt_q);
        if (w_hs && w_head) begin
          if (w_last) begin
            for (int i = 0; i < WQ_N - 1; i++) begin
              drain[i] = drain[i+1];
              mg[i] = mg[i+1];
              ln[i] = ln[i+1];
            end
            n = n - 1;
            w_beat_q <= '0;
          end else begin
            w_beat_q <= w_beat_q + 9'd1;
          end
        end
        if ((aw_fwd || aw_deny) && n < WQ_N) begin
          drain[n] = aw_deny;
          mg[n] = aw_mgr;
          ln[n] = awr_pl_q[0][HK_AX_LEN_LSB+:HK_LEN_W];
          n = n + 1;
        end
        wq_drain_q <= drain;
        wq_mgr_q   <= mg;
        wq_len_q   <= ln;
        wq_cnt_q   <= ($clog2(WQ_N + 1))'(n);
      end

      // Per manager: counts and denials.
      for (int m = 0; m < NUM_MGR; m++) begin
        logic [CNT_W-1:0] wr;
        logic [CNT_W-1:0] rd;
        logic bdone;
        logic rdone;
        wr = wr_out_q[m];
        rd = rd_out_q[m];
        if (aw_fwd && 32'(aw_mgr) == m)
          wr = wr + (awr_pl_q[0][HK_AX_ATOP_LSB+5] ? CNT_W'(2) : CNT_W'(1));
        if (mb_hs && 32'(mgr_of(m_b_id_i)) == m && wr != '0) wr = wr - CNT_W'(1);
        if (mr_hs && m_r_payload_i[HK_R_LAST_LSB] && 32'(mgr_of(m_r_id_i)) == m) begin
          if (m_r_id_i[FID_TBIT]) begin
            if (wr != '0) wr = wr - CNT_W'(1);
          end else if (rd != '0) begin
            rd = rd - CNT_W'(1);
          end
        end
        if (ar_fwd && 32'(ar_mgr) == m) rd = rd + CNT_W'(1);
        wr_out_q[m] <= wr;
        rd_out_q[m] <= rd;

        // Denied write.
        bdone = dw_bdone_q[m] || (b_fw && 32'(b_mgr) == m);
        rdone = dw_rdone_q[m] || (r_fw && r_src_wr && 32'(r_src_mgr) == m && r_last_exp);
        if (aw_deny && 32'(aw_mgr) == m) begin
          dw_v_q[m] <= 1'b1;
          dw_id_q[m] <= awr_id_q[0];
          dw_wdone_q[m] <= 1'b0;
          dw_bdone_q[m] <= 1'b0;
          dw_rn_q[m] <= atomic_r_beats(awr_pl_q[0]);
          dw_rdone_q[m] <= atomic_r_beats(awr_pl_q[0]) == '0;
        end else if (dw_v_q[m]) begin
          if (w_hs && w_head && w_head_drain && w_last && 32'(w_head_mgr) == m)
            dw_wdone_q[m] <= 1'b1;
          dw_bdone_q[m] <= bdone;
          dw_rdone_q[m] <= rdone;
          if (bdone && rdone) dw_v_q[m] <= 1'b0;
        end

        // Denied read.
        dr_young_q[m] <= ar_deny && 32'(ar_mgr) == m;
        if (ar_deny && 32'(ar_mgr) == m) begin
          dr_v_q[m]  <= 1'b1;
          dr_id_q[m] <= arr_id_q[0];
          dr_n_q[m]  <= 9'(arr_pl_q[0][HK_AX_LEN_LSB+:HK_LEN_W]) + 9'd1;
        end else if (r_fw && !r_src_wr && 32'(r_src_mgr) == m && r_last_exp) begin
          dr_v_q[m] <= 1'b0;
        end
      end

      // DECERR R burst.
      if (r_fw) begin
        rb_act_q  <= !r_last_exp;
        rb_wr_q   <= r_src_wr;
        rb_mgr_q  <= r_src_mgr;
        rb_beat_q <= r_last_exp ? 9'd0 : r_beat + 9'd1;
      end

      // Denial events.
      awd_v_q <= {awd_v_q[0], aw_deny};
      ard_v_q <= {ard_v_q[0], ar_deny};
      awd_rec_q[1] <= awd_rec_q[0];
      ard_rec_q[1] <= ard_rec_q[0];
      awd_rec_q[0] <= record_of(awr_id_q[0], awr_pl_q[0], 1'b1, aw_vd);
      ard_rec_q[0] <= record_of(arr_id_q[0], arr_pl_q[0], 1'b0, ar_vd);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Rules.
  // ------------------------------------------------------------------------------------------
  // Input registers and judgment.
  a_aw_ready_is_register :
  assert property (@(posedge clk_i) disable iff (off) s_aw_ready_o == (up_q && !awr_v_q[1]))
  else $error("%m: s_aw_ready %b with %0d requests in the AW register", s_aw_ready_o, awr_v_q);

  a_ar_ready_is_register :
  assert property (@(posedge clk_i) disable iff (off) s_ar_ready_o == (up_q && !arr_v_q[1]))
  else $error("%m: s_ar_ready %b with %0d requests in the AR register", s_ar_ready_o, arr_v_q);

  a_m_aw_valid :
  assert property (@(posedge clk_i) disable iff (off) m_aw_valid_o == exp_m_aw_valid)
  else
    $error(
        "%m: m_aw_valid %b, expected %b (register %b, presented %b, allow %b, commit point %b)",
        m_aw_valid_o,
        exp_m_aw_valid,
        awr_v_q[0],
        awr_pres_q,
        aw_vd[VD_W-1],
        cp
    );

  a_m_ar_valid :
  assert property (@(posedge clk_i) disable iff (off) m_ar_valid_o == exp_m_ar_valid)
  else
    $error(
        "%m: m_ar_valid %b, expected %b (register %b, presented %b, allow %b, commit point %b)",
        m_ar_valid_o,
        exp_m_ar_valid,
        arr_v_q[0],
        arr_pres_q,
        ar_vd[VD_W-1],
        cp
    );

  a_m_aw_fields :
  assert property (@(posedge clk_i) disable iff (off)
      !m_aw_valid_o || (m_aw_id_o == awr_id_q[0] && m_aw_payload_o == awr_pl_q[0]))
  else $error("%m: m_aw carries other fields than the request at the register's output");

  a_m_ar_fields :
  assert property (@(posedge clk_i) disable iff (off)
      !m_ar_valid_o || (m_ar_id_o == arr_id_q[0] && m_ar_payload_o == arr_pl_q[0]))
  else $error("%m: m_ar carries other fields than the request at the register's output");

  a_aw_one_denial_per_manager :
  assert property (@(posedge clk_i) disable iff (off) !aw_deny || aw_deny_free)
  else $error("%m: AW of manager %0d denied while its earlier denial is in service", aw_mgr);

  a_ar_one_denial_per_manager :
  assert property (@(posedge clk_i) disable iff (off) !ar_deny || ar_deny_free)
  else $error("%m: AR of manager %0d denied while its earlier denial is in service", ar_mgr);

  // Commit point.
  a_commit_point :
  assert property (@(posedge clk_i) disable iff (off) commit_ack_o == cp)
  else $error("%m: commit_ack %b, the page's commit point %b", commit_ack_o, cp);

  a_commit_req_until_ack :
  assert property (@(posedge clk_i) disable iff (off) !cp || commit_req_i)
  else $error("%m: commit_req fell before the commit point");

  a_cfg_stable_while_requested :
  assert property (@(posedge clk_i) disable iff (off) !(commit_req_i && creq_q) || cfg_i == $past(
      cfg_i
  ))
  else $error("%m: cfg_i changed while commit_req is high");

  // Hold.
  a_hold_aw :
  assert property (@(posedge clk_i) disable iff (off) hold_aw_o == exp_hold_aw)
  else $error("%m: hold_aw 0x%0h, expected 0x%0h", hold_aw_o, exp_hold_aw);

  a_hold_ar :
  assert property (@(posedge clk_i) disable iff (off) hold_ar_o == exp_hold_ar)
  else $error("%m: hold_ar 0x%0h, expected 0x%0h", hold_ar_o, exp_hold_ar);

  // The arbiter starts no grant to a held manager; a grant it presented before the hold rose
  // stays until taken (arbiter page, "Hold mask"). That grant may reach s_ only after the hold
  // rose (the request crossbar offers an AW at s_ only with room in its W-order FIFO, so a
  // presented grant can be invisible here), so the rule at s_ is: in one continuous interval of
  // a manager's hold bit, at most one request of that manager is taken at s_ (the firewall
  // page: "This is the only request of m that can be there").
  logic [NUM_MGR-1:0] aw_held_hs_q;
  logic [NUM_MGR-1:0] ar_held_hs_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_held_hs
    if (!rst_ni) begin
      aw_held_hs_q <= '0;
      ar_held_hs_q <= '0;
    end else begin
      for (int m = 0; m < NUM_MGR; m++) begin
        if (!hold_aw_o[m]) aw_held_hs_q[m] <= 1'b0;
        else if (s_aw_valid_i && s_aw_ready_o && 32'(mgr_of(s_aw_id_i)) == m)
          aw_held_hs_q[m] <= 1'b1;
        if (!hold_ar_o[m]) ar_held_hs_q[m] <= 1'b0;
        else if (s_ar_valid_i && s_ar_ready_o && 32'(mgr_of(s_ar_id_i)) == m)
          ar_held_hs_q[m] <= 1'b1;
      end
    end
  end

  a_aw_one_request_while_held :
  assert property (@(posedge clk_i) disable iff (off) !(s_aw_valid_i && s_aw_ready_o && 32'(mgr_of(
      s_aw_id_i
  )) < NUM_MGR && hold_aw_o[mgr_of(
      s_aw_id_i
  )] && aw_held_hs_q[mgr_of(
      s_aw_id_i
  )]))
  else $error("%m: a second AW of held manager %0d taken during one hold", mgr_of(s_aw_id_i));

  a_ar_one_request_while_held :
  assert property (@(posedge clk_i) disable iff (off) !(s_ar_valid_i && s_ar_ready_o && 32'(mgr_of(
      s_ar_id_i
  )) < NUM_MGR && hold_ar_o[mgr_of(
      s_ar_id_i
  )] && ar_held_hs_q[mgr_of(
      s_ar_id_i
  )]))
  else $error("%m: a second AR of held manager %0d taken during one hold", mgr_of(s_ar_id_i));

  // W.
  a_w_waits_for_aw :
  assert property (@(posedge clk_i) disable iff (off) w_head || (!s_w_ready_o && !m_w_valid_o))
  else $error("%m: W moves with no AW left the register");

  a_w_pass_wired :
  assert property (@(posedge clk_i) disable iff (off)
      !(w_head && !w_head_drain) || (m_w_valid_o == s_w_valid_i && s_w_ready_o == m_w_ready_i &&
                                     (!s_w_valid_i || m_w_payload_o == s_w_payload_i)))
  else $error("%m: W of an allowed write is not wired through to m_w");

  a_w_drain :
  assert property (@(posedge clk_i) disable iff (off)
      !(w_head && w_head_drain) || (!m_w_valid_o && (!s_w_valid_i || s_w_ready_o)))
  else $error("%m: W of a denied write reaches m_w or is not taken");

  a_w_burst_length :
  assert property (@(posedge clk_i) disable iff (off)
      !(w_hs && w_head) || w_last == (w_beat_q == 9'(w_head_len)))
  else $error("%m: WLAST %b on beat %0d of AWLEN + 1 = %0d", w_last, w_beat_q, w_head_len + 1);

  // B and R: downstream responses pass in their cycle; the firewall's are due denials.
  a_b_pass :
  assert property (@(posedge clk_i) disable iff (off)
      !mb_hs || (b_hs && s_b_id_o == m_b_id_i && s_b_resp_o == m_b_resp_i))
  else $error("%m: a downstream B taken was not passed to s_b unchanged");

  a_b_firewall_due :
  assert property (@(posedge clk_i) disable iff (off) !b_fw || b_fw_ok)
  else
    $error(
        "%m: firewall B (ID 0x%0h, resp %0d) without a due denied write of manager %0d",
        s_b_id_o,
        s_b_resp_o,
        b_mgr
    );

  a_r_pass :
  assert property (@(posedge clk_i) disable iff (off)
      !mr_hs || (r_hs && s_r_id_o == m_r_id_i && s_r_payload_o == m_r_payload_i))
  else $error("%m: a downstream R beat taken was not passed to s_r unchanged");

  a_r_firewall_due :
  assert property (@(posedge clk_i) disable iff (off) !r_fw || (r_due && r_id_ok))
  else
    $error(
        "%m: firewall R beat (ID 0x%0h) without a due denial of manager %0d (write %b)",
        s_r_id_o,
        r_src_mgr,
        r_src_wr
    );

  a_r_firewall_beat :
  assert property (@(posedge clk_i) disable iff (off)
      !r_fw || (s_r_payload_o[HK_R_RESP_LSB+:HK_RESP_W] == HK_RESP_DECERR &&
                s_r_payload_o[HK_R_DATA_LSB+:DATA_W] == '0 &&
                s_r_payload_o[HK_R_LAST_LSB] == r_last_exp))
  else
    $error(
        "%m: firewall R beat %0d of %0d: not DECERR with zero data, or RLAST %b",
        r_beat,
        r_n,
        s_r_payload_o[HK_R_LAST_LSB]
    );

  a_r_burst_contiguous :
  assert property (@(posedge clk_i) disable iff (off) !rb_act_q || (!mr_hs && (!r_hs || r_fw)))
  else $error("%m: another R beat taken inside the DECERR burst of manager %0d", rb_mgr_q);

  // Events.
  a_aw_deny_event :
  assert property (@(posedge clk_i) disable iff (off)
      evt_aw_deny_o == awd_v_q[1] && flt_aw_valid_o == awd_v_q[1])
  else
    $error(
        "%m: evt_aw_deny %b / flt_aw_valid %b, an AW denied two cycles ago %b",
        evt_aw_deny_o,
        flt_aw_valid_o,
        awd_v_q[1]
    );

  a_ar_deny_event :
  assert property (@(posedge clk_i) disable iff (off)
      evt_ar_deny_o == ard_v_q[1] && flt_ar_valid_o == ard_v_q[1])
  else
    $error(
        "%m: evt_ar_deny %b / flt_ar_valid %b, an AR denied two cycles ago %b",
        evt_ar_deny_o,
        flt_ar_valid_o,
        ard_v_q[1]
    );

  a_aw_record :
  assert property (@(posedge clk_i) disable iff (off) !awd_v_q[1] || flt_aw_rec_o == awd_rec_q[1])
  else $error("%m: AW fault record 0x%0h, expected 0x%0h", flt_aw_rec_o, awd_rec_q[1]);

  a_ar_record :
  assert property (@(posedge clk_i) disable iff (off) !ard_v_q[1] || flt_ar_rec_o == ard_rec_q[1])
  else $error("%m: AR fault record 0x%0h, expected 0x%0h", flt_ar_rec_o, ard_rec_q[1]);

  a_aw_drain_event :
  assert property (@(posedge clk_i) disable iff (off) evt_aw_drain_o == any_dw)
  else $error("%m: evt_aw_drain %b, a write denial in service %b", evt_aw_drain_o, any_dw);

  a_ar_drain_event :
  assert property (@(posedge clk_i) disable iff (off) evt_ar_drain_o == any_dr)
  else $error("%m: evt_ar_drain %b, a read denial in service %b", evt_ar_drain_o, any_dr);
endmodule

`endif  // HK_FW_CHK_SV
