// Hickory-AXI checker: hk_fw (address firewall of one subordinate), bound to every instance;
// ports only. Written from the firewall and fault log page ("Verdict", "Shadow table, commit
// and configuration check", "Denial, drain and ordering", "Points in time", "Events"):
//   - the handshake rules on all ten streams (hk_stream_chk; the unit's outputs are quiet in
//     reset);
//   - the checker keeps its own copy of the table in force (the reset table, then cfg_i as
//     loaded at each commit_ack_o) and its own verdict of the request at each input: m_aw /
//     m_ar is valid only for an allowed request at s_, with the same ID and payload, and an
//     allowed request's handshake at s_ is its handshake at m_ (no added cycle); a denied
//     request never appears at m_;
//   - W: the beats of an allowed write pass unchanged in the same cycle; the beats of a denied
//     write never reach m_w, and there are exactly AxLEN + 1 of them (WLAST on the last);
//   - a denial's responses: a B that does not come from m_b is DECERR with the fabric ID of a
//     denied write whose W beats are all drained, one per denied write; R beats that do not come
//     from m_r are DECERR with zero data and the ID of the denied read (or atomic with data) in
//     service, AxLEN + 1 beats (an atomic: AWLEN + 1, AtomicCompare (AWLEN + 1) / 2, at least 1)
//     with RLAST on the last;
//   - events: evt_x_deny_o and flt_x_valid_o pulse exactly two cycles after a denied handshake;
//     commit_ack_o only while commit_req_i is high, in the cycle after one with commit_req_i high
//     and no request waiting at either input, and with neither input taking a request.
// Model state is reset at a rising edge that samples rst_ni low.

`ifndef HK_FW_CHK_SV
`define HK_FW_CHK_SV

module hk_fw_chk #(
    parameter  integer FID_W      = 4,
    parameter  integer MGR_IDX_W  = 1,
    parameter  integer RID_W      = 2,
    parameter  integer NUM_MGR    = 2,
    parameter  integer MGR_ID_W   = 4,
    parameter  integer ADDR_W     = 32,
    parameter  integer DATA_W     = 64,
    parameter  integer USER_W     = 2,
    parameter  integer FW_REGIONS = 4,
    localparam integer AX_W       = ADDR_W + 35 + USER_W + MGR_ID_W,
    localparam integer W_W        = DATA_W + DATA_W / 8 + 1,
    localparam integer R_W        = DATA_W + 3,
    localparam integer PAGE_W     = ADDR_W - 12,
    // Loaded table (hk_fw.vh): the default action, then per region the enable, six admission
    // bits, the read and write masks, the first and last page.
    localparam integer ENT_W      = 1 + 6 + 2 * NUM_MGR + 2 * PAGE_W,
    localparam integer CFG_W      = 1 + FW_REGIONS * ENT_W
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [CFG_W-1:0] cfg_i,
    input logic             commit_req_i,
    input logic             commit_ack_o,
    input logic             s_aw_valid_i,
    input logic             s_aw_ready_o,
    input logic [FID_W-1:0] s_aw_id_i,
    input logic [ AX_W-1:0] s_aw_payload_i,
    input logic             s_w_valid_i,
    input logic             s_w_ready_o,
    input logic [  W_W-1:0] s_w_payload_i,
    input logic             s_b_valid_o,
    input logic             s_b_ready_i,
    input logic [FID_W-1:0] s_b_id_o,
    input logic [      1:0] s_b_resp_o,
    input logic             s_ar_valid_i,
    input logic             s_ar_ready_o,
    input logic [FID_W-1:0] s_ar_id_i,
    input logic [ AX_W-1:0] s_ar_payload_i,
    input logic             s_r_valid_o,
    input logic             s_r_ready_i,
    input logic [FID_W-1:0] s_r_id_o,
    input logic [  R_W-1:0] s_r_payload_o,
    input logic             m_aw_valid_o,
    input logic             m_aw_ready_i,
    input logic [FID_W-1:0] m_aw_id_o,
    input logic [ AX_W-1:0] m_aw_payload_o,
    input logic             m_w_valid_o,
    input logic             m_w_ready_i,
    input logic [  W_W-1:0] m_w_payload_o,
    input logic             m_b_valid_i,
    input logic             m_b_ready_o,
    input logic [FID_W-1:0] m_b_id_i,
    input logic [      1:0] m_b_resp_i,
    input logic             m_ar_valid_o,
    input logic             m_ar_ready_i,
    input logic [FID_W-1:0] m_ar_id_o,
    input logic [ AX_W-1:0] m_ar_payload_o,
    input logic             m_r_valid_i,
    input logic             m_r_ready_o,
    input logic [FID_W-1:0] m_r_id_i,
    input logic [  R_W-1:0] m_r_payload_i,
    input logic             flt_aw_valid_o,
    input logic             flt_ar_valid_o,
    input logic             evt_aw_deny_o,
    input logic             evt_ar_deny_o
);
  localparam integer LEN_LSB = ADDR_W;
  localparam integer PROT_LSB = ADDR_W + 18;
  localparam integer ATOP_LSB = ADDR_W + 29;
  localparam integer WLAST_BIT = DATA_W + DATA_W / 8;
  localparam integer RRESP_LSB = DATA_W;
  localparam integer RLAST_BIT = DATA_W + 2;
  localparam integer FID_MGR_LSB = RID_W + 1;
  localparam logic [1:0] DECERR = 2'b11;
  localparam logic [5:0] ATOP_COMPARE = 6'b110001;
  localparam integer QD = 64;  // writes tracked between their AW and WLAST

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
  // The table in force and the checker's own verdict.
  // ------------------------------------------------------------------------------------------
  logic [CFG_W-1:0] tbl_q;
  always @(posedge clk_i) begin : p_table
    if (!rst_ni) begin
      tbl_q <= '0;
      tbl_q[0] <= 1'b1;  // reset table: every region disabled, default allow
      for (int r = 0; r < FW_REGIONS; r++) tbl_q[1+r*ENT_W] <= 1'b0;
    end else if (commit_ack_o) begin
      tbl_q <= cfg_i;
    end
  end

  function automatic logic allow_of(logic [CFG_W-1:0] t, logic [FID_W-1:0] id, logic [AX_W-1:0] p,
                                    logic is_write);
    logic [PAGE_W-1:0] pg;
    logic [2:0] prot;
    logic need_rd;
    logic need_wr;
    logic any_hit;
    logic any_deny;
    int m;
    pg = p[ADDR_W-1:12];
    prot = p[PROT_LSB+:3];
    need_rd = !is_write || p[ATOP_LSB+5];
    need_wr = is_write;
    m = int'(id[FID_W-1:FID_MGR_LSB]);
    any_hit = 1'b0;
    any_deny = 1'b0;
    for (int r = 0; r < FW_REGIONS; r++) begin
      logic [ENT_W-1:0] e;
      logic [5:0] adm;
      logic [NUM_MGR-1:0] rm;
      logic [NUM_MGR-1:0] wm;
      logic [PAGE_W-1:0] base;
      logic [PAGE_W-1:0] limit;
      logic hit;
      logic ok;
      e = t[1+r*ENT_W+:ENT_W];
      adm = e[6:1];
      rm = e[7+:NUM_MGR];
      wm = e[7+NUM_MGR+:NUM_MGR];
      base = e[7+2*NUM_MGR+:PAGE_W];
      limit = e[7+2*NUM_MGR+PAGE_W+:PAGE_W];
      hit = e[0] && base <= pg && pg <= limit;
      // Admission bits: secure, non-secure, privileged, unprivileged, data, instruction.
      ok = (prot[1] ? adm[1] : adm[0]) && (prot[0] ? adm[2] : adm[3]) &&
           (prot[2] ? adm[5] : adm[4]);
      if (m >= NUM_MGR) ok = 1'b0;
      else ok = ok && (!need_rd || rm[m]) && (!need_wr || wm[m]);
      any_hit  = any_hit | hit;
      any_deny = any_deny | (hit && !ok);
    end
    return !any_deny && (any_hit || t[0]);
  endfunction

  logic aw_allow;
  logic ar_allow;
  assign aw_allow = allow_of(tbl_q, s_aw_id_i, s_aw_payload_i, 1'b1);
  assign ar_allow = allow_of(tbl_q, s_ar_id_i, s_ar_payload_i, 1'b0);

  logic aw_hs;
  logic ar_hs;
  assign aw_hs = s_aw_valid_i && s_aw_ready_o;
  assign ar_hs = s_ar_valid_i && s_ar_ready_o;

  a_m_aw_only_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !m_aw_valid_o || (s_aw_valid_i && aw_allow && m_aw_id_o == s_aw_id_i &&
                        m_aw_payload_o == s_aw_payload_i))
  else $error("%m: m_aw valid without an allowed request at s_aw (or with other fields)");

  a_m_ar_only_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !m_ar_valid_o || (s_ar_valid_i && ar_allow && m_ar_id_o == s_ar_id_i &&
                        m_ar_payload_o == s_ar_payload_i))
  else $error("%m: m_ar valid without an allowed request at s_ar (or with other fields)");

  a_aw_allowed_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(aw_hs && aw_allow) || (m_aw_valid_o && m_aw_ready_i))
  else $error("%m: an allowed AW taken at s_aw was not taken at m_aw in the same cycle");

  a_ar_allowed_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ar_hs && ar_allow) || (m_ar_valid_o && m_ar_ready_i))
  else $error("%m: an allowed AR taken at s_ar was not taken at m_ar in the same cycle");

  // Two cycles from a denied handshake to its events.
  logic [1:0] aw_deny_d;
  logic [1:0] ar_deny_d;
  always @(posedge clk_i) begin : p_deny_delay
    if (!rst_ni) begin
      aw_deny_d <= '0;
      ar_deny_d <= '0;
    end else begin
      aw_deny_d <= {aw_deny_d[0], aw_hs && !aw_allow};
      ar_deny_d <= {ar_deny_d[0], ar_hs && !ar_allow};
    end
  end

  a_aw_deny_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_aw_deny_o == aw_deny_d[1] && flt_aw_valid_o == aw_deny_d[1])
  else
    $error(
        "%m: evt_aw_deny %b / flt_aw_valid %b, a denied AW two cycles ago %b",
        evt_aw_deny_o,
        flt_aw_valid_o,
        aw_deny_d[1]
    );

  a_ar_deny_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_ar_deny_o == ar_deny_d[1] && flt_ar_valid_o == ar_deny_d[1])
  else
    $error(
        "%m: evt_ar_deny %b / flt_ar_valid %b, a denied AR two cycles ago %b",
        evt_ar_deny_o,
        flt_ar_valid_o,
        ar_deny_d[1]
    );

  // The previous cycle could decide a commit: requested, no request waiting at either input.
  logic cmt_free_q;
  always @(posedge clk_i) begin : p_cmt_free
    cmt_free_q <= commit_req_i && !(s_aw_valid_i && !s_aw_ready_o) &&
        !(s_ar_valid_i && !s_ar_ready_o);
  end

  a_commit_point :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !commit_ack_o || (commit_req_i && cmt_free_q && !s_aw_ready_o && !s_ar_ready_o))
  else
    $error(
        "%m: commit_ack without a request, after a cycle with a request waiting, or with a ready"
    );

  // ------------------------------------------------------------------------------------------
  // W: per write in AW order, allowed (beats pass) or denied (drained, AxLEN + 1 of them).
  // ------------------------------------------------------------------------------------------
  logic wq_deny[$];
  logic [7:0] wq_len[$];
  logic [FID_W-1:0] wq_id[$];
  int unsigned w_beat_q;  // beats of the head write taken so far
  // Denied writes whose W beats are all drained and whose B has not been seen; their IDs.
  logic [FID_W-1:0] bq_id[$];
  // Denied reads and atomics with data: ID and the number of R beats owed, in service order.
  logic [FID_W-1:0] rq_id[$];
  int unsigned rq_n[$];
  int unsigned r_beat_q;
  bit err_w_q;

  function automatic int unsigned atomic_r_beats(logic [AX_W-1:0] p);
    logic [5:0] atop;
    int unsigned n;
    atop = p[ATOP_LSB+:6];
    n = int'(p[LEN_LSB+:8]) + 1;
    if (!atop[5]) return 0;
    if (atop == ATOP_COMPARE) return (n > 1) ? n / 2 : 1;
    return n;
  endfunction

  always @(posedge clk_i) begin : p_w_model
    bit w_hs;
    bit m_w_hs;
    bit b_own;
    bit r_own;
    if (!rst_ni) begin
      wq_deny.delete();
      wq_len.delete();
      wq_id.delete();
      bq_id.delete();
      rq_id.delete();
      rq_n.delete();
      w_beat_q = 0;
      r_beat_q = 0;
    end else begin
      w_hs   = s_w_valid_i && s_w_ready_o;
      m_w_hs = m_w_valid_o && m_w_ready_i;
      // W beats belong to the oldest write whose WLAST has not passed.
      if (w_hs) begin
        if (wq_deny.size() == 0) begin
          $error("%m: W beat taken at s_w with no write outstanding");
        end else if (wq_deny[0]) begin
          if (m_w_valid_o) $error("%m: a beat of a denied write appears at m_w");
          if (s_w_payload_i[WLAST_BIT] != (w_beat_q == int'(wq_len[0])))
            $error(
                "%m: denied write: WLAST %b on beat %0d of AWLEN + 1 = %0d",
                s_w_payload_i[WLAST_BIT],
                w_beat_q,
                int'(wq_len[0]) + 1
            );
        end else begin
          if (!m_w_hs || m_w_payload_o != s_w_payload_i)
            $error("%m: a beat of an allowed write was not passed to m_w unchanged in its cycle");
        end
        if (wq_deny.size() > 0) begin
          if (s_w_payload_i[WLAST_BIT] || w_beat_q == int'(wq_len[0])) begin
            if (wq_deny[0]) bq_id.push_back(wq_id[0]);
            void'(wq_deny.pop_front());
            void'(wq_len.pop_front());
            void'(wq_id.pop_front());
            w_beat_q = 0;
          end else w_beat_q++;
        end
      end else if (m_w_valid_o && !(s_w_valid_i && wq_deny.size() > 0 && !wq_deny[0])) begin
        $error("%m: m_w valid without a beat of an allowed write at s_w");
      end
      if (aw_hs) begin
        wq_deny.push_back(!aw_allow);
        wq_len.push_back(s_aw_payload_i[LEN_LSB+:8]);
        wq_id.push_back(s_aw_id_i);
        if (!aw_allow && atomic_r_beats(s_aw_payload_i) > 0) begin
          rq_id.push_back(s_aw_id_i);
          rq_n.push_back(atomic_r_beats(s_aw_payload_i));
        end
      end
      if (ar_hs && !ar_allow) begin
        rq_id.push_back(s_ar_id_i);
        rq_n.push_back(int'(s_ar_payload_i[LEN_LSB+:8]) + 1);
      end
      // B: from m_b (passed in the same cycle) or the firewall's DECERR for a drained write.
      b_own = s_b_valid_o && s_b_ready_i && !(m_b_valid_i && m_b_ready_o);
      if (s_b_valid_o && s_b_ready_i && m_b_valid_i && m_b_ready_o &&
          (s_b_id_o != m_b_id_i || s_b_resp_o != m_b_resp_i))
        $error("%m: B passed from m_b with another ID or response");
      if (b_own) begin
        int found;
        found = -1;
        foreach (bq_id[i]) begin
          if (bq_id[i] == s_b_id_o) begin
            found = i;
            break;
          end
        end
        if (found < 0)
          $error(
              "%m: a B of ID 0x%0h from the firewall with no drained denied write of that ID",
              s_b_id_o
          );
        else bq_id.delete(found);
        if (s_b_resp_o != DECERR) $error("%m: the firewall's B is %0d, not DECERR", s_b_resp_o);
      end
      // R: from m_r or the firewall's DECERR burst.
      r_own = s_r_valid_o && s_r_ready_i && !(m_r_valid_i && m_r_ready_o);
      if (s_r_valid_o && s_r_ready_i && m_r_valid_i && m_r_ready_o &&
          (s_r_id_o != m_r_id_i || s_r_payload_o != m_r_payload_i))
        $error("%m: R beat passed from m_r with another ID or payload");
      if (r_own) begin
        int found;
        found = -1;
        foreach (rq_id[i]) begin
          if (rq_id[i] == s_r_id_o) begin
            found = i;
            break;
          end
        end
        if (found < 0) begin
          $error("%m: an R beat of ID 0x%0h from the firewall with no denied read of that ID",
                 s_r_id_o);
        end else begin
          if (found != 0 && r_beat_q != 0)
            $error("%m: the firewall's DECERR burst of ID 0x%0h was interrupted", rq_id[0]);
          if (s_r_payload_o[RRESP_LSB+:2] != DECERR || s_r_payload_o[DATA_W-1:0] != '0)
            $error("%m: the firewall's R beat is not DECERR with zero data");
          if (s_r_payload_o[RLAST_BIT] != (r_beat_q + 1 == rq_n[found]))
            $error(
                "%m: the firewall's R beat %0d of %0d has RLAST %b",
                r_beat_q,
                rq_n[found],
                s_r_payload_o[RLAST_BIT]
            );
          if (r_beat_q + 1 >= rq_n[found] || s_r_payload_o[RLAST_BIT]) begin
            rq_id.delete(found);
            rq_n.delete(found);
            r_beat_q = 0;
          end else r_beat_q++;
        end
      end
    end
  end
endmodule

`endif  // HK_FW_CHK_SV
