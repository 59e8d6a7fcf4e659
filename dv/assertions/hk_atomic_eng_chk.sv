// Hickory-AXI checker: hk_atomic_eng (atomic engine), bound to every instance; its ports and
// the tracker point of its subordinate node.
// Written from the atomic engine's unit page ("Read-modify-write sequence", "Address-range
// hazard lock", "Observable properties") and the AMBA AXI protocol specification, "Atomic
// transactions":
//   - the handshake rules on all ten streams (hk_stream_chk; the unit's outputs are quiet in
//     reset);
//   - no request leaves towards the subordinate with AWATOP != 0;
//   - the engine's own requests (an m_ request with the ID of an atomic the engine holds) carry
//     the atomic's address, AxLOCK = 0 and AWATOP = 0; its write comes after its read;
//   - one B per AW on each side: a B's ID has an AW of that ID without B (an atomic gets exactly
//     one B);
//   - R beat counts on each side: an R beat's ID has an outstanding AR, or (upstream) an atomic
//     that returns data; a burst has ARLEN + 1 beats, an atomic's R AWLEN + 1 beats
//     (AtomicCompare max(1, (AWLEN + 1) / 2)), RLAST on the last;
//   - older traffic, judged at the tracker point (atomic engine page, "Address-range hazard
//     lock", "Older traffic"; subordinate node page, "Retirement"): when the engine's read
//     leaves, no request forwarded on m_ before the atomic was accepted on s_aw whose byte range
//     overlaps the atomic's container is still in flight: a write until its B handshake at the
//     tracker point, a read (also one parked in the exclusive monitor between the engine and the
//     tracker point) until its last R beat there, both in an earlier cycle than the engine's
//     read. A write that the monitor takes without forwarding it (a failing exclusive write: no
//     AW at the tracker point in the cycle of its m_aw handshake, exclusive monitor page,
//     "Exclusive write") never reaches the subordinate and is not waited for. The tracker point's
//     handshakes come from the enclosing subordinate node (tp_ ports, its nets between the
//     monitor, or the engine where there is none, and hk_sub_port). The engine waits for the
//     older overlapping transactions only; its tracker compares 64-byte lines, a superset;
//   - hazard lock: from the engine's read to the end of its atomic (the write's B, or the read's
//     last beat when no write follows) no other request whose byte range overlaps the atomic's
//     container leaves on m_ar or m_aw.
// Model state is reset at a rising edge that samples rst_ni low.

`ifndef HK_ATOMIC_ENG_CHK_SV
`define HK_ATOMIC_ENG_CHK_SV

module hk_atomic_eng_chk #(
    parameter  integer FID_W     = 4,
    parameter  integer MGR_IDX_W = 1,
    parameter  integer RID_W     = 2,
    parameter  integer MGR_ID_W  = 4,
    parameter  integer ADDR_W    = 32,
    parameter  integer DATA_W    = 64,
    parameter  integer USER_W    = 2,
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
    input logic [  R_W-1:0] m_r_payload_i,
    // Handshakes at the tracker point (request towards hk_sub_port, its responses).
    input logic             tp_aw_valid_i,
    input logic             tp_aw_ready_i,
    input logic [FID_W-1:0] tp_aw_id_i,
    input logic             tp_ar_valid_i,
    input logic             tp_ar_ready_i,
    input logic [FID_W-1:0] tp_ar_id_i,
    input logic             tp_b_valid_i,
    input logic             tp_b_ready_i,
    input logic [FID_W-1:0] tp_b_id_i,
    input logic             tp_r_valid_i,
    input logic             tp_r_ready_i,
    input logic [FID_W-1:0] tp_r_id_i,
    input logic [  R_W-1:0] tp_r_payload_i
);
  localparam integer LEN_LSB = ADDR_W;
  localparam integer SIZE_LSB = ADDR_W + 8;
  localparam integer BURST_LSB = ADDR_W + 11;
  localparam integer LOCK_LSB = ADDR_W + 13;
  localparam integer ATOP_LSB = ADDR_W + 29;
  localparam integer RLAST_LSB = DATA_W + 2;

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
  // No atomic towards the subordinate.
  // ------------------------------------------------------------------------------------------
  a_m_aw_atop_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !m_aw_valid_o || m_aw_payload_o[ATOP_LSB+:6] == 6'd0)
  else
    $error(
        "%m: AW towards the subordinate with AWATOP 0x%0h (ID 0x%0h)",
        m_aw_payload_o[ATOP_LSB+:6],
        m_aw_id_o
    );

  // ------------------------------------------------------------------------------------------
  // Tracking
  // ------------------------------------------------------------------------------------------
  typedef struct {
    logic [63:0] addr;
    logic [63:0] lo;  // container
    logic [63:0] hi;
    logic [5:0] atop;
    longint unsigned t_aw;  // s_aw handshake
    logic rd_seen;  // the engine's read left
    logic rd_done;  // ... and completed
    logic wr_seen;  // the engine's write left
    logic wr_done;  // ... and had its B
    longint unsigned t_lock;  // the engine's read left in this cycle
    longint unsigned t_end;  // the lock ended in this cycle
  } atom_t;

  typedef struct {
    longint unsigned t;
    logic [63:0] lo;
    logic [63:0] hi;
    int unsigned id;
  } req_t;

  // A transaction forwarded on m_ and not yet answered at the tracker point.
  typedef struct {
    longint unsigned t;  // its m_ handshake
    logic [63:0] lo;
    logic [63:0] hi;
    logic below;  // it has passed the tracker point
  } fly_t;

  longint unsigned cyc;
  atom_t atoms[int unsigned];  // atomics accepted on s_aw and not answered on s_b, by ID
  int unsigned s_wr_open[int unsigned];
  int unsigned m_wr_open[int unsigned];
  int unsigned s_r_owed[int unsigned][$];  // beats owed per outstanding read or atomic, by ID
  int unsigned m_r_owed[int unsigned][$];
  int unsigned s_r_got[int unsigned];
  int unsigned m_r_got[int unsigned];
  fly_t rd_fly[int unsigned][$];  // reads in flight by ID, in m_ar order
  fly_t wr_fly[int unsigned][$];  // writes forwarded below the tracker point, by ID
  req_t recent[$];  // m_ requests of the last cycles, for the hazard-lock check

  function automatic int unsigned atomic_r_beats(input logic [5:0] atop, input logic [7:0] len);
    if (!atop[5]) return 0;
    if (atop == 6'b110001) return (len == 8'd0) ? 1 : (int'(len) + 1) / 2;
    return int'(len) + 1;
  endfunction

  // Byte range of a request (the exclusive monitor's unit page, "Writes and overlap").
  function automatic void range_of(input logic [AX_W-1:0] p, output logic [63:0] lo,
                                   output logic [63:0] hi);
    logic [63:0] a;
    logic [63:0] nb;
    logic [63:0] total;
    a = 64'(p[ADDR_W-1:0]);
    nb = 64'd1 << p[SIZE_LSB+:3];
    total = nb * (64'(p[LEN_LSB+:8]) + 64'd1);
    case (p[BURST_LSB+:2])
      2'b00: begin
        lo = a & ~(nb - 64'd1);
        hi = lo + nb - 64'd1;
      end
      2'b10: begin
        lo = a & ~(total - 64'd1);
        hi = lo + total - 64'd1;
      end
      default: begin
        lo = a & ~(nb - 64'd1);
        hi = lo + total - 64'd1;
      end
    endcase
  endfunction

  // The engine's read for atomic id leaves in this cycle: the transaction x of ID f, forwarded
  // on m_ and not answered at the tracker point, must be younger than the atomic or must not
  // overlap its container.
  function automatic void older_check(input int unsigned id, input int unsigned f, input fly_t x,
                                      input string kind);
    a_eng_read_after_older :
    assert (x.t > atoms[id].t_aw || x.hi < atoms[id].lo || atoms[id].hi < x.lo)
    else
      $error(
          "%s",
          $sformatf(
              {
                "%m: the engine's read for atomic ID 0x%0h left while the %s ID 0x%0h on",
                " [0x%0h, 0x%0h], forwarded in cycle %0d before the atomic was accepted",
                " (cycle %0d), had no %s at the tracker point"
              },
              id,
              kind,
              f,
              x.lo,
              x.hi,
              x.t,
              atoms[id].t_aw,
              (kind == "read") ? "last R beat" : "B"
          )
      );
  endfunction

  // The lock of atomic id has ended in cycle c: no other request overlapping its container may
  // have left after its read and up to c.
  function automatic void lock_end(input int unsigned id, input longint unsigned c);
    atoms[id].t_end = c;
    foreach (recent[i]) begin
      a_hazard_lock :
      assert (!(recent[i].id != id && recent[i].t > atoms[id].t_lock && recent[i].t <= c &&
                recent[i].lo <= atoms[id].hi && atoms[id].lo <= recent[i].hi))
      else
        $error(
            "%s",
            $sformatf(
                {
                  "%m: request ID 0x%0h on [0x%0h, 0x%0h] left in cycle %0d inside the hazard lock",
                  " of the atomic ID 0x%0h on [0x%0h, 0x%0h] (cycles %0d to %0d)"
                },
                recent[i].id,
                recent[i].lo,
                recent[i].hi,
                recent[i].t,
                id,
                atoms[id].lo,
                atoms[id].hi,
                atoms[id].t_lock,
                c
            )
        );
    end
  endfunction

  // The models are updated in place (blocking), step by step in channel order.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin : p_track
    int unsigned id;
    logic [63:0] lo;
    logic [63:0] hi;
    atom_t a;
    req_t q;
    if (!rst_ni) begin
      atoms.delete();
      s_wr_open.delete();
      m_wr_open.delete();
      s_r_owed.delete();
      m_r_owed.delete();
      s_r_got.delete();
      m_r_got.delete();
      rd_fly.delete();
      wr_fly.delete();
      recent.delete();
      cyc = 0;
    end else begin
      cyc++;
      // Upstream requests.
      if (s_aw_valid_i && s_aw_ready_o) begin
        id = int'(s_aw_id_i);
        s_wr_open[id] = s_wr_open.exists(id) ? s_wr_open[id] + 1 : 1;
        if (s_aw_payload_i[ATOP_LSB+:6] != 6'd0) begin
          logic [63:0] ob;
          ob = (64'(s_aw_payload_i[LEN_LSB+:8]) + 64'd1) << s_aw_payload_i[SIZE_LSB+:3];
          a = '{default: '0};
          a.addr = 64'(s_aw_payload_i[ADDR_W-1:0]);
          a.lo = a.addr & ~(ob - 64'd1);
          a.hi = a.lo + ob - 64'd1;
          a.atop = s_aw_payload_i[ATOP_LSB+:6];
          a.t_aw = cyc;
          atoms[id] = a;
          if (a.atop[5]) s_r_owed[id].push_back(atomic_r_beats(a.atop, s_aw_payload_i[LEN_LSB+:8]));
        end
      end
      if (s_ar_valid_i && s_ar_ready_o) begin
        id = int'(s_ar_id_i);
        s_r_owed[id].push_back(int'(s_ar_payload_i[LEN_LSB+:8]) + 1);
      end
      // Downstream requests.
      if (m_ar_valid_o && m_ar_ready_i) begin
        id = int'(m_ar_id_o);
        m_r_owed[id].push_back(int'(m_ar_payload_o[LEN_LSB+:8]) + 1);
        range_of(m_ar_payload_o, lo, hi);
        rd_fly[id].push_back('{t: cyc, lo: lo, hi: hi, below: 1'b0});
        if (atoms.exists(id) && !atoms[id].rd_seen) begin
          // The engine's read.
          a_eng_read_fields :
          assert (64'(m_ar_payload_o[ADDR_W-1:0]) == atoms[id].addr && !m_ar_payload_o[LOCK_LSB])
          else
            $error(
                "%s",
                $sformatf(
                    {
                      "%m: the engine's read for atomic ID 0x%0h has address 0x%0h lock %0d,",
                      " expected 0x%0h lock 0"
                    },
                    id,
                    m_ar_payload_o[ADDR_W-1:0],
                    m_ar_payload_o[LOCK_LSB],
                    atoms[id].addr
                )
            );
          atoms[id].rd_seen = 1'b1;
          atoms[id].t_lock  = cyc;
          foreach (rd_fly[f]) begin
            if (f != id) foreach (rd_fly[f][k]) older_check(id, f, rd_fly[f][k], "read");
          end
          foreach (wr_fly[f]) begin
            if (f != id) foreach (wr_fly[f][k]) older_check(id, f, wr_fly[f][k], "write");
          end
        end else begin
          q.t  = cyc;
          q.lo = lo;
          q.hi = hi;
          q.id = id;
          recent.push_back(q);
        end
      end
      if (m_aw_valid_o && m_aw_ready_i) begin
        id = int'(m_aw_id_o);
        m_wr_open[id] = m_wr_open.exists(id) ? m_wr_open[id] + 1 : 1;
        range_of(m_aw_payload_o, lo, hi);
        // The AW path to the tracker point is combinational: a forwarded write passes it in
        // this cycle.
        if (tp_aw_valid_i && tp_aw_ready_i && int'(tp_aw_id_i) == id)
          wr_fly[id].push_back('{t: cyc, lo: lo, hi: hi, below: 1'b1});
        if (atoms.exists(id)) begin
          a_eng_write_after_read :
          assert (atoms[id].rd_done && !atoms[id].wr_seen)
          else
            $error(
                "%s",
                $sformatf(
                    {
                      "%m: the engine's write for atomic ID 0x%0h before its read completed,",
                      " or a second one"
                    },
                    id
                )
            );
          a_eng_write_fields :
          assert (64'(m_aw_payload_o[ADDR_W-1:0]) == atoms[id].addr && !m_aw_payload_o[LOCK_LSB])
          else
            $error(
                "%m: the engine's write for atomic ID 0x%0h has address 0x%0h, expected 0x%0h",
                id,
                m_aw_payload_o[ADDR_W-1:0],
                atoms[id].addr
            );
          atoms[id].wr_seen = 1'b1;
        end else begin
          q.t  = cyc;
          q.lo = lo;
          q.hi = hi;
          q.id = id;
          recent.push_back(q);
        end
      end
      while (recent.size() > 0 && recent[0].t + 100000 < cyc) void'(recent.pop_front());
      // The tracker point, after the engine's read of this cycle was judged: a read reaches it
      // in m_ar order per ID (the monitor keeps one ID's reads in order), and one ID's
      // responses return in order there.
      if (tp_ar_valid_i && tp_ar_ready_i) begin
        id = int'(tp_ar_id_i);
        if (rd_fly.exists(id)) begin
          foreach (rd_fly[id][k]) begin
            if (!rd_fly[id][k].below) begin
              rd_fly[id][k].below = 1'b1;
              break;
            end
          end
        end
      end
      if (tp_r_valid_i && tp_r_ready_i && tp_r_payload_i[RLAST_LSB]) begin
        id = int'(tp_r_id_i);
        if (rd_fly.exists(id)) begin
          foreach (rd_fly[id][k]) begin
            if (rd_fly[id][k].below) begin
              rd_fly[id].delete(k);
              break;
            end
          end
        end
      end
      if (tp_b_valid_i && tp_b_ready_i) begin
        id = int'(tp_b_id_i);
        if (wr_fly.exists(id) && wr_fly[id].size() > 0) void'(wr_fly[id].pop_front());
      end
      // Downstream responses.
      if (m_b_valid_i && m_b_ready_o) begin
        id = int'(m_b_id_i);
        a_m_b_has_aw :
        assert (m_wr_open.exists(id) && m_wr_open[id] > 0)
        else $error("%m: B from below with ID 0x%0h and no AW of that ID without B", m_b_id_i);
        if (m_wr_open.exists(id) && m_wr_open[id] > 0) m_wr_open[id]--;
        if (atoms.exists(id) && atoms[id].wr_seen && !atoms[id].wr_done) begin
          atoms[id].wr_done = 1'b1;
          lock_end(id, cyc);
        end
      end
      if (m_r_valid_i && m_r_ready_o) begin
        id = int'(m_r_id_i);
        a_m_r_has_ar :
        assert (m_r_owed.exists(id) && m_r_owed[id].size() > 0)
        else $error("%m: R beat from below with ID 0x%0h and no AR of that ID", m_r_id_i);
        if (m_r_owed.exists(id) && m_r_owed[id].size() > 0) begin
          m_r_got[id] = m_r_got.exists(id) ? m_r_got[id] + 1 : 1;
          a_m_rlast :
          assert (m_r_payload_i[RLAST_LSB] == (m_r_got[id] == m_r_owed[id][0]))
          else
            $error(
                "%m: RLAST %0d from below on beat %0d of %0d (ID 0x%0h)",
                m_r_payload_i[RLAST_LSB],
                m_r_got[id],
                m_r_owed[id][0],
                m_r_id_i
            );
          if (m_r_payload_i[RLAST_LSB] || m_r_got[id] == m_r_owed[id][0]) begin
            void'(m_r_owed[id].pop_front());
            m_r_got[id] = 0;
            if (atoms.exists(id) && atoms[id].rd_seen && !atoms[id].rd_done) begin
              atoms[id].rd_done = 1'b1;
              atoms[id].t_end   = cyc;  // the lock ends here unless a write follows
            end
          end
        end
      end
      // Upstream responses.
      if (s_b_valid_o && s_b_ready_i) begin
        id = int'(s_b_id_o);
        a_s_b_has_aw :
        assert (s_wr_open.exists(id) && s_wr_open[id] > 0)
        else $error("%m: B with ID 0x%0h and no AW of that ID without B (one B per AW)", s_b_id_o);
        if (s_wr_open.exists(id) && s_wr_open[id] > 0) s_wr_open[id]--;
        if (atoms.exists(id)) begin
          if (atoms[id].rd_seen && !atoms[id].wr_seen) lock_end(id, atoms[id].t_end);
          if (!atoms[id].atop[5] || !s_r_owed.exists(id) || s_r_owed[id].size() == 0)
            atoms.delete(id);
          else atoms[id].wr_done = 1'b1;
        end
      end
      if (s_r_valid_o && s_r_ready_i) begin
        id = int'(s_r_id_o);
        a_s_r_has_request :
        assert (s_r_owed.exists(id) && s_r_owed[id].size() > 0)
        else $error("%m: R beat with ID 0x%0h and no read or atomic of that ID", s_r_id_o);
        if (s_r_owed.exists(id) && s_r_owed[id].size() > 0) begin
          s_r_got[id] = s_r_got.exists(id) ? s_r_got[id] + 1 : 1;
          a_s_rlast :
          assert (s_r_payload_o[RLAST_LSB] == (s_r_got[id] == s_r_owed[id][0]))
          else
            $error(
                "%m: RLAST %0d on beat %0d of %0d (ID 0x%0h)",
                s_r_payload_o[RLAST_LSB],
                s_r_got[id],
                s_r_owed[id][0],
                s_r_id_o
            );
          if (s_r_payload_o[RLAST_LSB] || s_r_got[id] == s_r_owed[id][0]) begin
            void'(s_r_owed[id].pop_front());
            s_r_got[id] = 0;
            // An atomic that returns data is done with its B and its last R beat.
            if (atoms.exists(id) && atoms[id].atop[5] && !s_wr_open.exists(id)) atoms.delete(id);
            else if (atoms.exists(id) && atoms[id].atop[5] && s_wr_open[id] == 0) atoms.delete(id);
          end
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule

`endif  // HK_ATOMIC_ENG_CHK_SV
