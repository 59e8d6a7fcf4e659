// Hickory-AXI checker: hk_excl_mon (exclusive monitor), bound to every instance; ports only.
// Written from the exclusive monitor's unit page ("Function", "Exclusive read", "Exclusive
// write", "Observable properties") and the AMBA AXI protocol specification, "Exclusive
// accesses":
//   - the handshake rules on all ten streams (hk_stream_chk; the unit's outputs are quiet in
//     reset);
//   - no request leaves towards the subordinate with AxLOCK = 1 (the exclusive is resolved here);
//   - every m_aw equals an s_aw (lock aside), in s_aw order, except that an exclusive write may
//     be left out (a failing one is not forwarded); a normal write is never left out;
//   - every m_ar equals the oldest s_ar of its fabric ID not yet forwarded (lock aside): parked
//     exclusive reads let later reads of other IDs pass;
//   - every m_w beat equals its s_w beat, in order, with the bursts of the writes left out
//     dropped whole;
//   - one B per AW on each side, in per-ID order of the s_aw: a forwarded write's B is the one
//     from below (an exclusive write's OKAY becomes EXOKAY, every other code unchanged; a normal
//     write's unchanged); a write that was not forwarded is exclusive and gets OKAY, after its
//     WLAST was taken on s_w;
//   - R passes unchanged and in order except that OKAY may become EXOKAY on an exclusive read's
//     beats; R beat counts with RLAST on each side; an R beat's ID has an outstanding AR or,
//     where the subordinate has native atomics, an AtomicLoad, AtomicSwap or AtomicCompare AW
//     (AMBA AXI protocol specification, "Atomic transactions");
//   - the B of a failing exclusive write (an s_aw handshake with AWLOCK = 1 and no m_aw
//     handshake in its cycle) is not held past its cap ("Exclusive write", "Hazards and
//     deadlock": the hold ends fewer than 3 * HOLD + 192 cycles after the acceptance): from
//     that cycle on, once its WLAST has been taken and every older write of its ID has had
//     its B, the B is given on s_b within three counted cycles (CAP_SLACK);
//   - a B from below that waits for a failing write's B (m_b valid and not ready while the
//     oldest write of its ID without a B on s_b is a failing one) waits at most two counted
//     cycles per failing write of its ID ahead of it ("Exclusive write", "Hazards and
//     deadlock": the record's release, the made B's entry into the B register).
//   A counted cycle is one in which the B register can take a B: s_b was not stalled (valid
//   and not ready) in it or in the cycle before (the register is a two-entry skid buffer whose
//   input is ready while its skid entry is empty: common cells page, "Register slice"), and
//   the register did not take a made B of another failing write in it (a made B enters the B
//   register before a B from below; seen one cycle later on s_b). The failing writes and the
//   Bs are known from the ports alone (the checker's bookkeeping), not from the unit's state.
//   HOLD is the unit's parameter (the bind passes it).
// Model state is reset at a rising edge that samples rst_ni low.

`ifndef HK_EXCL_MON_CHK_SV
`define HK_EXCL_MON_CHK_SV

module hk_excl_mon_chk #(
    parameter  integer FID_W     = 4,
    parameter  integer MGR_IDX_W = 1,
    parameter  integer RID_W     = 2,
    parameter  integer MGR_ID_W  = 4,
    parameter  integer ADDR_W    = 32,
    parameter  integer DATA_W    = 64,
    parameter  integer USER_W    = 2,
    parameter  integer HOLD      = 512,
    localparam integer AX_W      = ADDR_W + 35 + USER_W + MGR_ID_W,
    localparam integer W_W       = DATA_W + DATA_W / 8 + 1,
    localparam integer R_W       = DATA_W + 3
) (
    input logic             clk_i,
    input logic             rst_ni,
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
    input logic [  R_W-1:0] m_r_payload_i
);
  // AX payload fields (the fabric-channel packing, least significant first).
  localparam integer LEN_LSB = ADDR_W;
  localparam integer LOCK_LSB = ADDR_W + 13;
  localparam integer ATOP_LSB = ADDR_W + 29;
  localparam logic [5:0] ATOP_COMPARE = 6'b110001;
  localparam integer STRB_LSB = DATA_W;
  localparam integer WLAST_LSB = DATA_W + DATA_W / 8;
  localparam integer RESP_LSB = DATA_W;
  localparam integer RLAST_LSB = DATA_W + 2;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] EXOKAY = 2'b01;

  // ------------------------------------------------------------------------------------------
  // Handshake rules on every stream.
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
  // No exclusive towards the subordinate.
  // ------------------------------------------------------------------------------------------
  a_m_aw_lock_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !m_aw_valid_o || !m_aw_payload_o[LOCK_LSB])
  else $error("%m: AW towards the subordinate with AxLOCK = 1 (ID 0x%0h)", m_aw_id_o);

  a_m_ar_lock_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !m_ar_valid_o || !m_ar_payload_o[LOCK_LSB])
  else $error("%m: AR towards the subordinate with AxLOCK = 1 (ID 0x%0h)", m_ar_id_o);

  // ------------------------------------------------------------------------------------------
  // Transaction tracking. Every s_aw gets a sequence number; its fate (forwarded, left out) is
  // learned from m_aw, from m_w or from its B, whichever shows it first.
  // ------------------------------------------------------------------------------------------
  typedef logic [FID_W+AX_W-1:0] ax_t;
  localparam logic [1:0] ST_OPEN = 2'd0;
  localparam logic [1:0] ST_FWD = 2'd1;
  localparam logic [1:0] ST_DROP = 2'd2;
  longint unsigned aw_seq;
  ax_t aw_pay[longint unsigned];  // s_aw payload by sequence number
  logic [1:0] aw_st[longint unsigned];
  logic aw_wlast_in[longint unsigned];  // its WLAST was taken on s_w
  longint unsigned aw_q[$];  // not yet resolved on m_aw, in s_aw order
  longint unsigned aw_w_q[$];  // W order: the AW of each W burst, in s_aw order
  longint unsigned s_w_burst;  // index into aw_w_q of the burst s_w is on
  logic [W_W-1:0] w_q[$];  // s_w beats not yet on m_w or dropped, in order
  longint unsigned s_wq[int unsigned][$];  // per ID: s_aw sequence numbers without s_b
  longint unsigned m_bq[int unsigned][$];  // per ID: forwarded writes without B from below
  logic [1:0] below_b[longint unsigned];  // B from below, by sequence number
  ax_t ar_q[$];
  logic [FID_W+R_W-1:0] r_q[$];
  int unsigned s_rd_beats[int unsigned][$];  // beats owed per outstanding AR, per ID
  int unsigned m_rd_beats[int unsigned][$];
  logic s_rd_excl[int unsigned][$];  // the AR was exclusive (s side)
  int unsigned m_r_got[int unsigned];
  int unsigned s_r_got[int unsigned];

  // Failing exclusive writes' Bs (see the header). HOLD_BOUND: the page's bound on a hold,
  // counted from the acceptance. CAP_SLACK: counted cycles from the cycle in which the B is due
  // by the ports (hold over, WLAST taken, older Bs of its ID given) to its s_b handshake: the
  // record's due state, the B register, the s_b beat. B_WAIT_PER_FAIL: counted cycles a B from
  // below waits per failing write ahead of it.
  localparam longint unsigned HOLD_BOUND = 3 * HOLD + 192;
  localparam int unsigned CAP_SLACK = 3;
  localparam int unsigned B_WAIT_PER_FAIL = 2;
  longint unsigned cyc;  // cycles since the end of reset (0 first)
  longint unsigned fx_acc[longint unsigned];  // failing writes without s_b: acceptance cycle
  int unsigned fx_cnt[longint unsigned];  // their counted cycles while due past the bound
  logic b_stall_q;  // s_b was stalled (valid, not ready) in the cycle before
  longint unsigned cap_cand_q[$];  // failing writes due past the bound in a counted cycle before
  logic mb_ep;  // the B at m_b waits for the failing writes mb_fx (from its first such cycle)
  longint unsigned mb_fx[$];  // the failing writes of its ID ahead of it, oldest first
  int unsigned mb_cnt;  // its counted cycles of waiting
  logic mb_cand_q;  // it waited in the cycle before, a counted cycle but for a made B's entry
  logic mb_fired;
  // Counts for the end-of-run line (+HK_EXCL_DEBUG): failing writes, those whose B was due past
  // the hold bound, waits of a B from below for a failing write and the longest of them.
  longint unsigned n_fx;
  longint unsigned n_fx_late;
  longint unsigned n_mb_wait;
  int unsigned mb_cnt_max;

  function automatic int unsigned beats_of(input ax_t p);
    return int'(p[LEN_LSB+:8]) + 1;
  endfunction

  function automatic logic lock_of(input ax_t p);
    return p[LOCK_LSB];
  endfunction

  function automatic ax_t unlocked(input ax_t p);
    ax_t q;
    q = p;
    q[LOCK_LSB] = 1'b0;
    return q;
  endfunction

  // R beats an AW owes on its own ID: the R-beat rule (atomic engine page, "Responses,
  // exactly"): AtomicLoad, AtomicSwap AWLEN + 1, AtomicCompare max(1, (AWLEN + 1) / 2).
  function automatic int unsigned atomic_r_beats_of(input ax_t p);
    logic [5:0] atop;
    atop = p[ATOP_LSB+:6];
    if (!atop[5]) return 0;
    if (atop == ATOP_COMPARE) return (beats_of(p) / 2 > 1) ? beats_of(p) / 2 : 1;
    return beats_of(p);
  endfunction

  // The oldest write of ID i without a B on s_b, -1 if none.
  function automatic longint head_of(input int unsigned i);
    if (!s_wq.exists(i) || s_wq[i].size() == 0) return -1;
    return longint'(s_wq[i][0]);
  endfunction

  // The write answered by the B presented on s_b now (before this cycle's handshake), if it is
  // a failing exclusive write: the made B that entered the B register in the cycle before,
  // when that was a counted cycle. -1 otherwise.
  function automatic longint made_b_on_s_b();
    longint h;
    if (!s_b_valid_o) return -1;
    h = head_of(int'(s_b_id_o));
    if (h < 0 || !fx_acc.exists(unsigned'(h))) return -1;
    return h;
  endfunction

  // A write that was left out: it must be exclusive.
  task automatic drop(input longint unsigned q, input string why);
    a_drop_only_exclusive :
    assert (lock_of(aw_pay[q]))
    else
      $error(
          "%m: a normal write (ID 0x%0h) was not forwarded (%s)", aw_pay[q][FID_W+AX_W-1:AX_W], why
      );
    aw_st[q] = ST_DROP;
    foreach (aw_q[i]) begin
      if (aw_q[i] == q) begin
        aw_q.delete(i);
        break;
      end
    end
  endtask

  // The models are updated in place (blocking), step by step in channel order.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin : p_track
    ax_t exp;
    ax_t got;
    int unsigned id;
    longint unsigned q;
    logic matched;
    if (!rst_ni) begin
      aw_seq = 0;
      aw_pay.delete();
      aw_st.delete();
      aw_wlast_in.delete();
      aw_q.delete();
      aw_w_q.delete();
      s_w_burst = 0;
      w_q.delete();
      s_wq.delete();
      m_bq.delete();
      below_b.delete();
      ar_q.delete();
      r_q.delete();
      s_rd_beats.delete();
      m_rd_beats.delete();
      s_rd_excl.delete();
      m_r_got.delete();
      s_r_got.delete();
      cyc = 0;
      fx_acc.delete();
      fx_cnt.delete();
      b_stall_q = 1'b0;
      cap_cand_q.delete();
      mb_ep = 1'b0;
      mb_fx.delete();
      mb_cnt = 0;
      mb_cand_q = 1'b0;
      mb_fired = 1'b0;
    end else begin
      // Failing exclusive writes' Bs, on the state left by the cycles before this one.
      check_failing_b();
      // Requests in.
      if (s_aw_valid_i && s_aw_ready_o) begin
        q = aw_seq++;
        aw_pay[q] = {s_aw_id_i, s_aw_payload_i};
        aw_st[q] = ST_OPEN;
        aw_wlast_in[q] = 1'b0;
        aw_q.push_back(q);
        aw_w_q.push_back(q);
        // Its W burst may have come first (AXI lets W precede AW).
        if (s_w_burst >= 64'(aw_w_q.size())) aw_wlast_in[q] = 1'b1;
        id = int'(s_aw_id_i);
        s_wq[id].push_back(q);
        // An exclusive write taken without m_aw in its cycle fails: AW passes combinationally,
        // and no other write is forwarded while an exclusive write is at s_aw ("Exclusive
        // write", "Latency and throughput").
        if (lock_of({s_aw_id_i, s_aw_payload_i}) && !(m_aw_valid_o && m_aw_ready_i)) begin
          fx_acc[q] = cyc;
          fx_cnt[q] = 0;
          n_fx++;
          drop(q, "taken on s_aw without m_aw");
        end
        if (atomic_r_beats_of({s_aw_id_i, s_aw_payload_i}) != 0) begin
          s_rd_beats[id].push_back(atomic_r_beats_of({s_aw_id_i, s_aw_payload_i}));
          s_rd_excl[id].push_back(1'b0);
        end
      end
      if (s_ar_valid_i && s_ar_ready_o) begin
        ar_q.push_back({s_ar_id_i, s_ar_payload_i});
        id = int'(s_ar_id_i);
        s_rd_beats[id].push_back(beats_of({s_ar_id_i, s_ar_payload_i}));
        s_rd_excl[id].push_back(s_ar_payload_i[LOCK_LSB]);
      end
      if (s_w_valid_i && s_w_ready_o) begin
        w_q.push_back(s_w_payload_i);
        // W bursts follow the s_aw order; a beat may come before its AW (AXI).
        if (s_w_payload_i[WLAST_LSB]) begin
          if (s_w_burst < 64'(aw_w_q.size())) aw_wlast_in[aw_w_q[s_w_burst]] = 1'b1;
          s_w_burst++;
        end
      end
      // Requests out.
      if (m_aw_valid_o && m_aw_ready_i) begin
        got = {m_aw_id_o, m_aw_payload_o};
        matched = 1'b0;
        // The oldest unresolved s_aw, or exclusive writes left out before it.
        while (aw_q.size() > 0 && !matched) begin
          q = aw_q[0];
          if (unlocked(aw_pay[q]) == got) begin
            matched = 1'b1;
            void'(aw_q.pop_front());
            aw_st[q] = ST_FWD;
            id = int'(m_aw_id_o);
            m_bq[id].push_back(q);
            if (atomic_r_beats_of(aw_pay[q]) != 0)
              m_rd_beats[id].push_back(atomic_r_beats_of(aw_pay[q]));
          end else begin
            drop(q, "a later write was forwarded first");
          end
        end
        a_aw_has_source :
        assert (matched)
        else $error("%m: m_aw 0x%0h equals no s_aw waiting in order (lock aside)", got);
      end
      if (m_ar_valid_o && m_ar_ready_i) begin
        got = {m_ar_id_o, m_ar_payload_o};
        matched = 1'b0;
        foreach (ar_q[i]) begin
          if (!matched && ar_q[i][FID_W+AX_W-1:AX_W] == m_ar_id_o) begin
            exp = ar_q[i];
            ar_q.delete(i);
            matched = 1'b1;
            id = int'(m_ar_id_o);
            m_rd_beats[id].push_back(beats_of(exp));
            a_ar_unchanged :
            assert (got == unlocked(exp))
            else
              $error(
                  "%m: m_ar 0x%0h differs from the oldest s_ar of its ID 0x%0h (lock aside)",
                  got,
                  exp
              );
          end
        end
        a_ar_has_source :
        assert (matched)
        else $error("%m: AR on m_ar with no AR of its ID 0x%0h accepted on s_ar", m_ar_id_o);
      end
      if (m_w_valid_o && m_w_ready_i) begin
        matched = 1'b0;
        while (!matched && aw_w_q.size() > 0 && w_q.size() > 0) begin
          q = aw_w_q[0];
          // A burst of a write left out (or an exclusive one whose first beat is not this one)
          // is dropped whole.
          if (aw_st[q] == ST_DROP || (aw_st[q] == ST_OPEN && lock_of(
                  aw_pay[q]
              ) && w_q[0] != m_w_payload_o)) begin
            if (aw_st[q] != ST_DROP) drop(q, "its W beats did not pass");
            while (w_q.size() > 0 && !w_q[0][WLAST_LSB]) void'(w_q.pop_front());
            a_w_drop_whole :
            assert (w_q.size() > 0)
            else $error("%m: m_w beat while the W beats of a write left out are not all taken");
            if (w_q.size() > 0) void'(w_q.pop_front());
            void'(aw_w_q.pop_front());
            if (s_w_burst > 0) s_w_burst--;
          end else begin
            matched = 1'b1;
            a_w_unchanged :
            assert (m_w_payload_o == w_q[0])
            else
              $error("%m: m_w beat 0x%0h differs from its s_w beat 0x%0h", m_w_payload_o, w_q[0]);
            if (w_q[0][WLAST_LSB]) begin
              void'(aw_w_q.pop_front());
              if (s_w_burst > 0) s_w_burst--;
            end
            void'(w_q.pop_front());
          end
        end
        a_w_has_source :
        assert (matched)
        else $error("%m: W beat on m_w with no W beat accepted or no AW accepted for it");
      end
      // Responses in from below.
      if (m_b_valid_i && m_b_ready_o) begin
        id = int'(m_b_id_i);
        a_m_b_has_aw :
        assert (m_bq.exists(id) && m_bq[id].size() > 0)
        else $error("%m: B from below with ID 0x%0h and no AW of that ID without B", m_b_id_i);
        if (m_bq.exists(id) && m_bq[id].size() > 0) below_b[m_bq[id].pop_front()] = m_b_resp_i;
        mb_ep = 1'b0;
      end
      if (m_r_valid_i && m_r_ready_o) begin
        id = int'(m_r_id_i);
        a_m_r_has_ar :
        assert (m_rd_beats.exists(id) && m_rd_beats[id].size() > 0)
        else $error("%m: R beat from below with ID 0x%0h and no AR of that ID", m_r_id_i);
        r_q.push_back({m_r_id_i, m_r_payload_i});
        if (m_rd_beats.exists(id) && m_rd_beats[id].size() > 0) begin
          m_r_got[id] = m_r_got.exists(id) ? m_r_got[id] + 1 : 1;
          a_m_rlast :
          assert (m_r_payload_i[RLAST_LSB] == (m_r_got[id] == m_rd_beats[id][0]))
          else
            $error(
                "%m: RLAST %0d from below on beat %0d of %0d (ID 0x%0h)",
                m_r_payload_i[RLAST_LSB],
                m_r_got[id],
                m_rd_beats[id][0],
                m_r_id_i
            );
          if (m_r_payload_i[RLAST_LSB] || m_r_got[id] == m_rd_beats[id][0]) begin
            void'(m_rd_beats[id].pop_front());
            m_r_got[id] = 0;
          end
        end
      end
      // Responses out: per ID in s_aw order.
      if (s_b_valid_o && s_b_ready_i) begin
        id = int'(s_b_id_o);
        a_s_b_has_aw :
        assert (s_wq.exists(id) && s_wq[id].size() > 0)
        else $error("%m: B with ID 0x%0h and no AW of that ID without B (one B per AW)", s_b_id_o);
        if (s_wq.exists(id) && s_wq[id].size() > 0) begin
          q = s_wq[id].pop_front();
          if (fx_acc.exists(q)) begin
            fx_acc.delete(q);
            fx_cnt.delete(q);
          end
          if (aw_st[q] == ST_FWD) begin
            a_b_has_source :
            assert (below_b.exists(q))
            else $error("%m: B (ID 0x%0h) of a forwarded write before its B from below", s_b_id_o);
            if (below_b.exists(q)) begin
              a_b_resp_rule :
              assert (s_b_resp_o == ((lock_of(
                  aw_pay[q]
              ) && below_b[q] == OKAY) ? EXOKAY : below_b[q]))
              else
                $error(
                    "%m: B resp %0d (ID 0x%0h, exclusive %0d), from below %0d",
                    s_b_resp_o,
                    s_b_id_o,
                    lock_of(
                        aw_pay[q]
                    ),
                    below_b[q]
                );
              below_b.delete(q);
            end
          end else begin
            // Not forwarded: a failing exclusive write answered by the unit.
            if (aw_st[q] != ST_DROP) drop(q, "answered without a request below");
            a_b_local_okay :
            assert (s_b_resp_o == OKAY)
            else
              $error(
                  "%m: B resp %0d of a failing exclusive write (ID 0x%0h), expected OKAY",
                  s_b_resp_o,
                  s_b_id_o
              );
            a_b_local_after_wlast :
            assert (aw_wlast_in[q])
            else
              $error(
                  "%m: B of a failing exclusive write (ID 0x%0h) before its WLAST was taken",
                  s_b_id_o
              );
          end
        end
      end
      if (s_r_valid_o && s_r_ready_i) begin
        id = int'(s_r_id_o);
        a_s_r_has_ar :
        assert (s_rd_beats.exists(id) && s_rd_beats[id].size() > 0)
        else $error("%m: R beat with ID 0x%0h and no AR of that ID", s_r_id_o);
        a_r_has_source :
        assert (r_q.size() > 0)
        else $error("%m: R beat on s_r with no R beat from below");
        if (r_q.size() > 0 && s_rd_beats.exists(id) && s_rd_beats[id].size() > 0) begin
          logic [FID_W+R_W-1:0] rr;
          logic [FID_W+R_W-1:0] gr;
          logic ex;
          rr = r_q.pop_front();
          gr = {s_r_id_o, s_r_payload_o};
          ex = s_rd_excl[id][0];
          a_r_resp_rule :
          assert (gr == rr ||
                  (ex && rr[RESP_LSB+:2] == OKAY && gr[RESP_LSB+:2] == EXOKAY &&
                   {gr[FID_W+R_W-1:RESP_LSB+2], gr[RESP_LSB-1:0]} ==
                   {rr[FID_W+R_W-1:RESP_LSB+2], rr[RESP_LSB-1:0]}))
          else $error("%m: R beat 0x%0h, from below 0x%0h (exclusive %0d)", gr, rr, ex);
          s_r_got[id] = s_r_got.exists(id) ? s_r_got[id] + 1 : 1;
          a_s_rlast :
          assert (s_r_payload_o[RLAST_LSB] == (s_r_got[id] == s_rd_beats[id][0]))
          else
            $error(
                "%m: RLAST %0d on beat %0d of %0d (ID 0x%0h)",
                s_r_payload_o[RLAST_LSB],
                s_r_got[id],
                s_rd_beats[id][0],
                s_r_id_o
            );
          if (s_r_payload_o[RLAST_LSB] || s_r_got[id] == s_rd_beats[id][0]) begin
            void'(s_rd_beats[id].pop_front());
            void'(s_rd_excl[id].pop_front());
            s_r_got[id] = 0;
          end
        end
      end
      b_stall_q = s_b_valid_o && !s_b_ready_i;
      cyc++;
    end
  end

  // The B-side checks of the failing exclusive writes, called once per cycle out of reset
  // before the cycle's events are taken in: the candidates of the cycle before are counted
  // (unless the B now on s_b shows that the register took another failing write's made B),
  // then this cycle's candidates are found.
  task automatic check_failing_b();
    longint made;
    longint h;
    longint unsigned oldest;
    logic counted_cyc;
    string msg;
    made = made_b_on_s_b();
    // Cap: the candidates of the cycle before.
    foreach (cap_cand_q[k]) begin
      longint unsigned f;
      f = cap_cand_q[k];
      if (!fx_acc.exists(f) || (made >= 0 && longint'(f) != made)) continue;
      if (fx_cnt[f] == 0) n_fx_late++;
      fx_cnt[f]++;
      // Reported once, in the counted cycle past the slack.
      a_fail_b_cap :
      assert (fx_cnt[f] != CAP_SLACK + 1)
      else begin
        msg = $sformatf(
            {
              "B of the failing exclusive write (ID 0x%0h) accepted in cycle %0d after reset",
              " held past its cap: %0d cycles after its acceptance (bound %0d), due for %0d",
              " counted cycles (allowed %0d) without its B on s_b"
            },
            aw_pay[f][FID_W+AX_W-1:AX_W],
            fx_acc[f],
            cyc - 1 - fx_acc[f],
            HOLD_BOUND,
            fx_cnt[f],
            CAP_SLACK
        );
        $error("%m: %s", msg);
      end
    end
    cap_cand_q.delete();
    // The B from below: its cycle before.
    if (mb_cand_q && mb_ep) begin
      logic ahead;
      ahead = 1'b0;
      foreach (mb_fx[k]) if (longint'(mb_fx[k]) == made) ahead = 1'b1;
      oldest = fx_acc.exists(mb_fx[0]) ? fx_acc[mb_fx[0]] : 0;
      if (made < 0 || ahead) begin
        mb_cnt++;
        if (mb_cnt > mb_cnt_max) mb_cnt_max = mb_cnt;
        a_below_b_wait :
        assert (mb_fired || mb_cnt <= B_WAIT_PER_FAIL * mb_fx.size())
        else begin
          msg = $sformatf(
              {
                "B from below (ID 0x%0h) waits %0d counted cycles for %0d failing exclusive",
                " write(s) of its ID ahead of it (the oldest accepted in cycle %0d after reset);",
                " allowed %0d"
              },
              m_b_id_i,
              mb_cnt,
              mb_fx.size(),
              oldest,
              B_WAIT_PER_FAIL * mb_fx.size()
          );
          $error("%m: %s", msg);
        end
        if (mb_cnt > B_WAIT_PER_FAIL * mb_fx.size()) mb_fired = 1'b1;
      end
    end
    mb_cand_q   = 1'b0;
    // This cycle.
    counted_cyc = (cyc >= 2) && !b_stall_q && !(s_b_valid_o && !s_b_ready_i);
    foreach (fx_acc[f]) begin
      h = head_of(int'(aw_pay[f][FID_W+AX_W-1:AX_W]));
      if (counted_cyc && cyc >= fx_acc[f] + HOLD_BOUND && aw_wlast_in[f] && h == longint'(f))
        cap_cand_q.push_back(f);
    end
    if (m_b_valid_i && !m_b_ready_o) begin
      h = head_of(int'(m_b_id_i));
      if (!mb_ep && h >= 0 && fx_acc.exists(unsigned'(h))) begin
        mb_ep = 1'b1;
        n_mb_wait++;
        mb_fx.delete();
        foreach (s_wq[int'(m_b_id_i)][k]) begin
          if (!fx_acc.exists(s_wq[int'(m_b_id_i)][k])) break;
          mb_fx.push_back(s_wq[int'(m_b_id_i)][k]);
        end
        mb_cnt   = 0;
        mb_fired = 1'b0;
      end
      mb_cand_q = mb_ep && counted_cyc;
    end
  endtask

  /* verilator lint_on BLKSEQ */

  final begin : p_counts
    string line;
    if ($test$plusargs("HK_EXCL_DEBUG")) begin
      line = $sformatf(
          {
            "%0d failing exclusive writes, %0d due past the hold bound; %0d Bs from below",
            " waited for one (longest %0d counted cycles)"
          },
          n_fx,
          n_fx_late,
          n_mb_wait,
          mb_cnt_max
      );
      $display("HK_EXCL_CHK %m: %s", line);
    end
  end

endmodule

`endif  // HK_EXCL_MON_CHK_SV
