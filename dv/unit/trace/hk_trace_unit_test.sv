// Hickory-AXI trace unit testbench: the smoke test of one hk_trace instance. It drives events
// on the observation inputs, programs and reads the unit over the register bus and checks the
// ring's packets against packets built here from the trace unit page ("Packet format",
// "Filter") and the register map ("Trace registers"), never from the RTL's include.
// Phases: reset values, every event type, filters, a burst with loss and markers, stop mode,
// wrap mode, triggers and interrupt, BUSY in the cycle after a stop, the read window after
// CLEAR and a RD_PTR write, a START with a stop trigger while stopped, bad programming.
class hk_trace_unit_test #(
    int NM = 2,
    int NS = 3,
    int SIW = 2,
    int AW = 32,
    int IW = 4,
    int ENTRIES = 256,
    int LAT_DELAY = 0
);
  // Register offsets (Hickory-AXI registers, "Trace registers").
  localparam bit [15:0] CTRL = 16'h3100, CMD = 16'h3104, STATUS = 16'h3108, WR_PTR = 16'h310C;
  localparam bit [15:0] RD_PTR = 16'h3110, LOST = 16'h3114, INFO = 16'h3118, TRIG = 16'h3120;
  localparam bit [15:0] FCTRL = 16'h3140, FMGR = 16'h3144, FSUB = 16'h3148, FID = 16'h314C;
  localparam bit [15:0] ALO = 16'h3150, ALO_HI = 16'h3154, AHI = 16'h3158, AHI_HI = 16'h315C;
  localparam bit [15:0] DATA0 = 16'h3180;
  localparam bit [2:0] T_WR_REQ = 1, T_RD_REQ = 2, T_WR_RSP = 3, T_RD_RSP = 4, T_LOST = 7;

  virtual hk_trace_unit_if #(NM, SIW, AW, IW) vif;
  int errors;
  int cycle;
  bit [127:0] exp_q[$];  // packets expected in the ring (any order across sources)
  // Latency pulses waiting for their cycle: {due cycle, manager, read, value}.
  int lat_due[$];
  int lat_mgr[$];
  bit lat_rd[$];
  bit [15:0] lat_val[$];
  // Filter model state (mirrors what the test programmed).
  bit [5:0] f_ctrl;
  bit [NM-1:0] f_mgr;
  bit [8:0] f_sub;
  bit [7:0] f_match, f_mask;
  bit [39:0] f_lo, f_hi;
  int irq_count;

  function new(virtual hk_trace_unit_if #(NM, SIW, AW, IW) vif);
    this.vif = vif;
    errors = 0;
    cycle = 0;
    irq_count = 0;
  endfunction

  function void fail(string msg);
    errors++;
    $display("HK_TRACE_ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Cycle and register bus
  // ---------------------------------------------------------------------------------------
  task automatic step();
    @(negedge vif.clk);
    cycle++;
    if (vif.irq) irq_count++;
    vif.req_aw_valid = '0;
    vif.req_ar_valid = '0;
    vif.derr_aw_valid = '0;
    vif.derr_ar_valid = '0;
    vif.rsp_b_valid = '0;
    vif.rsp_r_valid = '0;
    vif.lat_wr_valid = '0;
    vif.lat_rd_valid = '0;
    vif.trig_fault = 1'b0;
    vif.trig_perf = 1'b0;
    vif.rb_req = 1'b0;
    for (int k = lat_due.size() - 1; k >= 0; k--) begin
      if (lat_due[k] == cycle) begin
        drive_lat(lat_mgr[k], lat_rd[k], lat_val[k]);
        lat_due.delete(k);
        lat_mgr.delete(k);
        lat_rd.delete(k);
        lat_val.delete(k);
      end
    end
  endtask

  task automatic steps(int n);
    repeat (n) step();
  endtask

  task automatic rb(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                    output bit [31:0] rdata, output bit err);
    int waited;
    vif.rb_req = 1'b1;
    vif.rb_write = write;
    vif.rb_addr = addr;
    vif.rb_wdata = wdata;
    vif.rb_strb = strb;
    vif.rb_prot = 3'b000;
    waited = 0;
    step();
    vif.rb_addr  = 16'($urandom);  // the fields are valid with the pulse only
    vif.rb_wdata = 32'($urandom);
    while (!vif.rb_ack) begin
      if (vif.rb_rdata != 0 || vif.rb_err) fail($sformatf("rdata/err without ack at 0x%h", addr));
      if (++waited > 8) begin
        fail($sformatf("no acknowledge within 8 cycles at 0x%h", addr));
        break;
      end
      step();
    end
    rdata = vif.rb_rdata;
    err   = vif.rb_err;
    step();
    if (vif.rb_ack) fail($sformatf("second acknowledge at 0x%h", addr));
  endtask

  task automatic wr(bit [15:0] addr, bit [31:0] data, bit exp_err = 1'b0);
    bit [31:0] rd;
    bit err;
    rb(1'b1, addr, data, 4'hF, rd, err);
    if (err != exp_err)
      fail($sformatf("write 0x%h = 0x%h: err %0d, expected %0d", addr, data, err, exp_err));
  endtask

  task automatic rd(bit [15:0] addr, output bit [31:0] data, input bit exp_err = 1'b0);
    bit err;
    rb(1'b0, addr, 32'd0, 4'h0, data, err);
    if (err != exp_err) fail($sformatf("read 0x%h: err %0d, expected %0d", addr, err, exp_err));
  endtask

  task automatic rd_check(bit [15:0] addr, bit [31:0] exp, bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] d;
    rd(addr, d);
    if ((d & mask) != (exp & mask))
      fail($sformatf("read 0x%h = 0x%h, expected 0x%h (mask 0x%h)", addr, d, exp, mask));
  endtask

  task automatic wait_idle();
    bit [31:0] st;
    int n = 0;
    do begin
      rd(STATUS, st);
      n++;
    end while ((st[0] || st[1]) && n < 200);
    if (st[0] || st[1]) fail("trace not idle after STOP");
  endtask

  // ---------------------------------------------------------------------------------------
  // Reference packets and filter (trace unit page)
  // ---------------------------------------------------------------------------------------
  function automatic bit [127:0] pkt_req(bit [2:0] typ, bit derr, int m, int sub, bit [39:0] addr,
                                         bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                                         bit [7:0] id, bit [31:0] t);
    bit [127:0] p = '0;
    p[31:0] = t;
    p[34:32] = typ;
    p[35] = derr;
    p[38:36] = m[2:0];
    p[42:40] = derr ? 3'd0 : sub[2:0];
    p[47:46] = derr ? 2'd0 : burst;
    p[55:48] = id;
    p[63:56] = derr ? 8'd0 : len;
    p[103:64] = addr;
    p[106:104] = derr ? 3'd0 : size;
    return p;
  endfunction

  function automatic bit [127:0] pkt_rsp(bit [2:0] typ, int m, bit [7:0] id, bit [1:0] resp,
                                         bit latv, bit [15:0] lat, bit [31:0] t);
    bit [127:0] p = '0;
    p[31:0] = t;
    p[34:32] = typ;
    p[38:36] = m[2:0];
    p[39] = latv;
    p[45:44] = resp;
    p[55:48] = id;
    p[127:112] = latv ? lat : 16'd0;
    return p;
  endfunction

  function automatic bit admit_req(bit wr, bit derr, int m, int sub, bit [39:0] addr, bit [7:0] id);
    bit ok = f_ctrl[0] && (wr ? f_ctrl[2] : f_ctrl[3]) && f_mgr[m];
    ok = ok && ((id & f_mask) == (f_match & f_mask));
    ok = ok && (derr ? f_sub[8] : f_sub[sub]);
    if (f_ctrl[5]) ok = ok && (addr >= f_lo) && (addr <= f_hi);
    return ok;
  endfunction

  function automatic bit admit_rsp(bit wr, int m, bit [7:0] id, bit [1:0] resp);
    bit ok = f_ctrl[1] && (wr ? f_ctrl[2] : f_ctrl[3]) && f_mgr[m];
    ok = ok && ((id & f_mask) == (f_match & f_mask));
    if (f_ctrl[4]) ok = ok && resp[1];
    return ok;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Event drivers: set the inputs for the current cycle; push the expected packet when the
  // model admits the event (the test keeps the trace active while it drives).
  // ---------------------------------------------------------------------------------------
  function automatic bit [39:0] mask_addr(bit [39:0] a);
    bit [39:0] mask = (AW >= 40) ? '1 : ((40'd1 << AW) - 40'd1);
    return a & mask;
  endfunction

  task automatic ev_req(bit wr, int m, int sub, bit [39:0] addr, bit [7:0] len, bit [2:0] size,
                        bit [1:0] burst, bit [7:0] id, bit active = 1'b1);
    addr = mask_addr(addr);
    id   = id & ((1 << IW) - 1);
    if (wr) begin
      vif.req_aw_valid[m] = 1'b1;
      vif.req_aw_sub[m*SIW+:SIW] = sub[SIW-1:0];
      vif.req_aw_addr[m*AW+:AW] = addr[AW-1:0];
      vif.req_aw_len[m*8+:8] = len;
      vif.req_aw_size[m*3+:3] = size;
      vif.req_aw_burst[m*2+:2] = burst;
      vif.req_aw_id[m*IW+:IW] = id[IW-1:0];
    end else begin
      vif.req_ar_valid[m] = 1'b1;
      vif.req_ar_sub[m*SIW+:SIW] = sub[SIW-1:0];
      vif.req_ar_addr[m*AW+:AW] = addr[AW-1:0];
      vif.req_ar_len[m*8+:8] = len;
      vif.req_ar_size[m*3+:3] = size;
      vif.req_ar_burst[m*2+:2] = burst;
      vif.req_ar_id[m*IW+:IW] = id[IW-1:0];
    end
    if (active && admit_req(wr, 1'b0, m, sub, addr, id)) begin
      exp_q.push_back(
          pkt_req(wr ? T_WR_REQ : T_RD_REQ, 1'b0, m, sub, addr, len, size, burst, id, vif.time_v));
    end
  endtask

  task automatic ev_derr(bit wr, int m, bit [39:0] addr, bit [7:0] id, bit active = 1'b1);
    addr = mask_addr(addr);
    id   = id & ((1 << IW) - 1);
    if (wr) begin
      vif.derr_aw_valid[m] = 1'b1;
      vif.derr_aw_addr[m*AW+:AW] = addr[AW-1:0];
      vif.derr_aw_id[m*IW+:IW] = id[IW-1:0];
      // The fields of the crossbar-side request are not valid: scramble them.
      vif.req_aw_len[m*8+:8] = 8'($urandom);
      vif.req_aw_sub[m*SIW+:SIW] = SIW'($urandom);
    end else begin
      vif.derr_ar_valid[m] = 1'b1;
      vif.derr_ar_addr[m*AW+:AW] = addr[AW-1:0];
      vif.derr_ar_id[m*IW+:IW] = id[IW-1:0];
      vif.req_ar_len[m*8+:8] = 8'($urandom);
    end
    if (active && admit_req(wr, 1'b1, m, 0, addr, id)) begin
      exp_q.push_back(pkt_req(wr ? T_WR_REQ : T_RD_REQ, 1'b1, m, 0, addr, 0, 0, 0, id, vif.time_v));
    end
  endtask

  task automatic drive_lat(int m, bit rdd, bit [15:0] v);
    if (rdd) begin
      vif.lat_rd_valid[m] = 1'b1;
      vif.lat_rd_cycles[m*16+:16] = v;
    end else begin
      vif.lat_wr_valid[m] = 1'b1;
      vif.lat_wr_cycles[m*16+:16] = v;
    end
  endtask

  // A response; latv = 0 sends no latency pulse for it.
  task automatic ev_rsp(bit wr, int m, bit [7:0] id, bit [1:0] resp, bit [15:0] lat,
                        bit latv = 1'b1, bit active = 1'b1);
    id = id & ((1 << IW) - 1);
    if (wr) begin
      vif.rsp_b_valid[m] = 1'b1;
      vif.rsp_b_id[m*IW+:IW] = id[IW-1:0];
      vif.rsp_b_resp[m*2+:2] = resp;
    end else begin
      vif.rsp_r_valid[m] = 1'b1;
      vif.rsp_r_id[m*IW+:IW] = id[IW-1:0];
      vif.rsp_r_resp[m*2+:2] = resp;
    end
    if (latv) begin
      if (LAT_DELAY == 0) drive_lat(m, !wr, lat);
      else begin
        lat_due.push_back(cycle + LAT_DELAY);
        lat_mgr.push_back(m);
        lat_rd.push_back(!wr);
        lat_val.push_back(lat);
      end
    end
    if (active && admit_rsp(wr, m, id, resp)) begin
      exp_q.push_back(pkt_rsp(wr ? T_WR_RSP : T_RD_RSP, m, id, resp, latv, lat, vif.time_v));
    end
  endtask

  // A random event on source src (0 WR_REQ, 1 RD_REQ, 2 WR_RSP, 3 RD_RSP) of manager m.
  task automatic ev_rand(int m, int src);
    bit [39:0] a = 40'({$urandom, $urandom});
    case (src)
      0, 1: begin
        if ($urandom_range(0, 5) == 0) ev_derr(src == 0, m, a, 8'($urandom));
        else
          ev_req(src == 0, m, $urandom_range(0, NS - 1), a, 8'($urandom), 3'($urandom),
                 2'($urandom_range(0, 2)), 8'($urandom));
      end
      default:
      ev_rsp(src == 2, m, 8'($urandom), 2'($urandom), 16'($urandom), $urandom_range(0, 3) != 0);
    endcase
  endtask

  // ---------------------------------------------------------------------------------------
  // Ring read-back and comparison
  // ---------------------------------------------------------------------------------------
  task automatic read_ring(output bit [127:0] got[$]);
    bit [31:0] wp, w0, w1, w2, w3;
    int start, n;
    got.delete();
    rd(WR_PTR, wp);
    start = wp[31] ? int'(wp[15:0]) : 0;
    n = wp[31] ? ENTRIES : int'(wp[15:0]);
    wr(RD_PTR, start);
    for (int i = 0; i < n; i++) begin
      rd(DATA0, w0);
      rd(DATA0 + 4, w1);
      rd(DATA0 + 8, w2);
      rd(DATA0 + 12, w3);
      got.push_back({w3, w2, w1, w0});
    end
  endtask

  // Every non-marker packet must match one expected packet; returns the sum of the marker
  // counts and the number of packets matched.
  task automatic match(bit [127:0] got[$], output longint mark_sum, output int matched,
                       input bit all_expected = 1'b1);
    mark_sum = 0;
    matched  = 0;
    foreach (got[i]) begin
      int idx[$];
      if (got[i][34:32] == T_LOST) begin
        mark_sum += longint'(got[i][95:64]);
        continue;
      end
      idx = exp_q.find_first_index(x) with (x == got[i]);
      if (idx.size() == 0)
        fail($sformatf("ring entry %0d 0x%032h matches no expected packet", i, got[i]));
      else begin
        exp_q.delete(idx[0]);
        matched++;
      end
    end
    if (all_expected && exp_q.size() != 0) begin
      fail($sformatf("%0d expected packets not in the ring, first 0x%032h", exp_q.size(), exp_q[0]
           ));
    end
  endtask

  task automatic check_ring_exact(int exp_lost = 0);
    bit [127:0] got[$];
    longint ms;
    int n;
    bit [31:0] lost;
    wait_idle();
    read_ring(got);
    match(got, ms, n);
    rd(LOST, lost);
    if (lost != 32'(exp_lost) || ms != longint'(exp_lost))
      fail($sformatf("LOST %0d, markers %0d, expected %0d", lost, ms, exp_lost));
    exp_q.delete();
  endtask

  task automatic restart(bit stop_mode = 1'b0);
    wr(CMD, 32'h2);  // STOP
    wait_idle();
    wr(CMD, 32'h4);  // CLEAR
    wr(CTRL, {31'd0, stop_mode});
    exp_q.delete();
  endtask

  task automatic set_filter(bit [5:0] c, bit [NM-1:0] m, bit [8:0] s, bit [7:0] match_v,
                            bit [7:0] mask_v, bit [39:0] lo, bit [39:0] hi);
    f_ctrl = c;
    f_mgr = m;
    f_sub = s;
    f_match = match_v & ((1 << IW) - 1);
    f_mask = mask_v & ((1 << IW) - 1);
    f_lo = lo;  // the bounds are 40 bits in every configuration
    f_hi = hi;
    wr(FCTRL, {26'd0, c});
    wr(FMGR, 32'(m));
    wr(FSUB, {23'd0, s});
    wr(FID, {8'd0, mask_v, 8'd0, match_v});
    wr(ALO, lo[31:0]);
    wr(ALO_HI, {24'd0, lo[39:32]});
    wr(AHI, hi[31:0]);
    wr(AHI_HI, {24'd0, hi[39:32]});
  endtask

  function automatic bit [8:0] all_subs();
    bit [8:0] s = 9'h100;
    for (int k = 0; k < NS; k++) s[k] = 1'b1;
    return s;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------
  task automatic phase_reset();
    rd_check(INFO, {8'd1, 8'd4, 16'(ENTRIES)});
    rd_check(FCTRL, 32'h0F);
    rd_check(FMGR, (NM == 32) ? '1 : ((32'd1 << NM) - 1));
    rd_check(FID, 32'd0);
    rd_check(FSUB, {23'd0, all_subs()});
    rd_check(STATUS, 32'd0);
    rd_check(WR_PTR, 32'd0);
    rd_check(LOST, 32'd0);
    rd_check(TRIG, 32'd0);
    rd_check(CTRL, 32'd0);
    rd_check(AHI, 32'hFFFF_FFFF);
    rd_check(AHI_HI, 32'hFF);
    rd_check(ALO_HI, 32'h0);
    f_ctrl = 6'h0F;
    f_mgr = '1;
    f_sub = 9'h1FF;
    f_match = 0;
    f_mask = 0;
    f_lo = 0;
    f_hi = '1;
  endtask

  // Every event type on every manager, spaced out; then a mixed random stretch below the
  // ring's write rate (no loss).
  task automatic phase_basic();
    restart();
    wr(CMD, 32'h1);
    for (int m = 0; m < NM; m++) begin
      ev_req(1'b1, m, m % NS, 40'h12_3456_7890 + 40'(m), 8'd7, 3'd5, 2'd1, 8'(m + 3));
      steps(3);
      ev_req(1'b0, m, (m + 1) % NS, 40'hAB_CDEF_0120 + 40'(m), 8'd255, 3'd2, 2'd2, 8'(m));
      steps(3);
      ev_derr(1'b1, m, 40'hFF_0000_1000, 8'd1);
      steps(2);
      ev_derr(1'b0, m, 40'hFF_0000_2000, 8'd2);
      steps(2);
      ev_rsp(1'b1, m, 8'd5, 2'b10, 16'd123);
      steps(4);
      ev_rsp(1'b0, m, 8'd6, 2'b11, 16'hFFFF);
      steps(4);
      ev_rsp(1'b0, m, 8'd7, 2'b00, 16'd9, 1'b0);  // no latency pulse
      steps(4);
    end
    for (int k = 0; k < 100; k++) begin
      ev_rand($urandom_range(0, NM - 1), $urandom_range(0, 3));
      steps(2);
    end
    steps(10);
    wr(CMD, 32'h2);
    check_ring_exact();
  endtask

  task automatic phase_filter();
    bit [NM-1:0] mm;
    for (int v = 0; v < 6; v++) begin
      restart();
      mm = (NM > 1) ? NM'($urandom) | NM'(1) : '1;
      case (v)
        0: set_filter(6'h0F, mm, all_subs(), 0, 0, 0, '1);  // manager mask
        1: set_filter(6'h0F, '1, 9'h001, 8'h3, 8'h3, 0, '1);  // sub 0 only, ID[1:0] = 3
        2: set_filter(6'h2D, '1, all_subs(), 0, 0, 40'h00_4000_0000, 40'h7F_7FFF_FFFF);  // window
        3: set_filter(6'h1E, '1, all_subs(), 0, 0, 0, '1);  // error responses only
        4: set_filter(6'h07, '1, 9'h100, 0, 0, 0, '1);  // writes; requests: decode errors only
        default: set_filter(6'h2B, '1, all_subs(), 8'h1, 8'h1, 40'h10, 40'h5);  // empty window
      endcase
      wr(CMD, 32'h1);
      for (int k = 0; k < 120; k++) begin
        ev_rand($urandom_range(0, NM - 1), $urandom_range(0, 3));
        steps(2);
      end
      steps(10);
      wr(CMD, 32'h2);
      check_ring_exact();
    end
    set_filter(6'h0F, '1, 9'h1FF, 0, 0, 0, '1);
  endtask

  // Every source of every manager fires in each of a few cycles: packets + TRACE_LOST must
  // equal the admitted events, and the markers must carry TRACE_LOST.
  task automatic phase_burst();
    bit [127:0] got[$];
    longint ms;
    int matched, total, cycles_n;
    bit [31:0] lost;
    restart();
    wr(CMD, 32'h1);
    cycles_n = (ENTRIES / (4 * NM)) - 2;
    if (cycles_n > 12) cycles_n = 12;
    for (int c = 0; c < cycles_n; c++) begin
      for (int m = 0; m < NM; m++) for (int s = 0; s < 4; s++) ev_rand(m, s);
      step();
    end
    total = exp_q.size();
    steps(20);
    wr(CMD, 32'h2);
    wait_idle();
    read_ring(got);
    match(got, ms, matched, 1'b0);
    rd(LOST, lost);
    if (matched + int'(lost) != total)
      fail($sformatf("burst: %0d packets + %0d lost != %0d events", matched, lost, total));
    if (ms != longint'(lost)) fail($sformatf("burst: markers carry %0d, TRACE_LOST %0d", ms, lost));
    if (lost == 0) fail("burst: no loss seen");
    $display("HK_RESULT burst events %0d packets %0d lost %0d", total, matched, lost);
    exp_q.delete();
  endtask

  // Stop mode: one packet per cycle fills the ring exactly; the rest are lost or not admitted.
  task automatic phase_stop_mode();
    bit [127:0] got[$];
    bit [127:0] exp_all[$];
    bit [31:0] st, lost;
    restart(1'b1);
    irq_count = 0;
    wr(CMD, 32'h1);
    for (int k = 0; k < ENTRIES + 20; k++) begin
      ev_req(1'b1, k % NM, 0, 40'(k), 8'(k), 3'd3, 2'd1, 8'(k));
      step();
    end
    steps(20);
    rd(STATUS, st);
    if (st[3:0] != 4'b1100 || st[10:8] != 3'b001) fail($sformatf("stop mode: STATUS 0x%h", st));
    rd_check(WR_PTR, 32'h8000_0000);
    if (irq_count != 1) fail($sformatf("stop mode: %0d interrupt pulses, expected 1", irq_count));
    exp_all = exp_q;
    read_ring(got);
    foreach (got[i]) begin
      if (got[i] != exp_all[i])
        fail($sformatf("stop mode: entry %0d 0x%032h, expected 0x%032h", i, got[i], exp_all[i]));
    end
    rd(LOST, lost);
    if (lost > 20) fail($sformatf("stop mode: TRACE_LOST %0d over 20", lost));
    wr(CMD, 32'h1, 1'b1);  // START refused while FULL
    wr(STATUS, 32'h100);  // W1C STOP_FULL
    rd_check(STATUS, 32'h0C);
    exp_q.delete();
  endtask

  // Wrap mode: ENTRIES + 10 packets; the oldest 10 are overwritten.
  task automatic phase_wrap();
    bit [127:0] got[$];
    bit [127:0] exp_all[$];
    restart();
    wr(CMD, 32'h1);
    for (int k = 0; k < ENTRIES + 10; k++) begin
      ev_rsp(1'b0, k % NM, 8'(k), 2'(k), 16'(k));
      step();
    end
    steps(10);
    wr(CMD, 32'h2);
    wait_idle();
    rd_check(WR_PTR, 32'h8000_000A);
    exp_all = exp_q;
    read_ring(got);
    foreach (got[i]) begin
      if (got[i] != exp_all[i+10])
        fail($sformatf("wrap: entry %0d 0x%032h, expected 0x%032h", i, got[i], exp_all[i+10]));
    end
    rd_check(LOST, 0);
    exp_q.delete();
  endtask

  task automatic phase_trigger();
    bit [31:0] st;
    restart();
    irq_count = 0;
    wr(TRIG, 32'h13);  // fault: start and stop (acts as stop), performance threshold: start
    rd_check(TRIG, 32'h13);
    vif.trig_perf = 1'b1;
    step();
    rd(STATUS, st);
    if (st[0] != 1'b1 || st[10] != 1'b1) fail($sformatf("start trigger: STATUS 0x%h", st));
    ev_req(1'b0, 0, 0, 40'h100, 8'd1, 3'd3, 2'd1, 8'd9);
    steps(5);
    vif.trig_fault = 1'b1;
    step();
    ev_req(1'b0, 0, 0, 40'h200, 8'd1, 3'd3, 2'd1, 8'd9, 1'b0);  // after the stop: not admitted
    steps(5);
    rd(STATUS, st);
    if (st[0] != 1'b0 || st[9] != 1'b1) fail($sformatf("stop trigger: STATUS 0x%h", st));
    if (irq_count != 1) fail($sformatf("stop trigger: %0d interrupt pulses", irq_count));
    check_ring_exact();
    wr(STATUS, 32'h600);
    rd_check(STATUS, 32'h0);
    wr(TRIG, 32'h0);
  endtask

  // A stop trigger in the cycle of an admitted event, and a register access whose access cycle
  // is the next one: the event is then in a capture register, not yet written, so BUSY reads 1
  // and CLEAR is refused (trace page, "Ring, modes, start and stop", "Bad programming").
  task automatic phase_busy_race();
    bit [31:0] d;
    bit err;
    for (int round = 0; round < 2; round++) begin
      restart();
      wr(TRIG, 32'h2);  // fault: stop
      wr(CMD, 32'h1);  // START
      steps(8);
      vif.trig_fault = 1'b1;
      ev_req(1'b0, 0, 0, 40'h100, 8'd1, 3'd3, 2'd1, 8'd9);
      if (exp_q.size() != 1) fail("busy race: the event was not admitted (test premise)");
      if (round == 0) begin
        rb(1'b1, CMD, 32'h4, 4'hF, d, err);  // CLEAR, access cycle after the event's
        if (!err) fail("busy race: CLEAR in the cycle after the last admitted event accepted");
      end else begin
        rb(1'b0, STATUS, 32'd0, 4'h0, d, err);
        if (err || d[1:0] == 2'b00)
          fail($sformatf("busy race: STATUS 0x%h after the last admitted event", d));
      end
      check_ring_exact();
      wr(STATUS, 32'h600);
      wr(TRIG, 32'h0);
    end
  endtask

  // CLEAR and a TRACE_RD_PTR write empty the read window: DATA1 - 3 read 0 and TRACE_DATA3
  // does not advance RD_PTR before the next TRACE_DATA0 read of a written entry (trace page,
  // "Reading the ring").
  task automatic phase_window();
    bit [31:0] d;
    restart();
    wr(CMD, 32'h1);  // START
    ev_req(1'b0, 0, 0, 40'h100, 8'd1, 3'd3, 2'd1, 8'd9);
    step();
    ev_req(1'b1, 0, 0, 40'h140, 8'd3, 3'd3, 2'd1, 8'd9);
    step();
    if (exp_q.size() != 2) fail("window: the events were not admitted (test premise)");
    wr(CMD, 32'h2);  // STOP
    wait_idle();
    exp_q.delete();
    rd(DATA0, d);
    if (d == 0) fail("window: entry 0 reads as unwritten (test premise)");
    wr(RD_PTR, 32'h1);
    rd_check(DATA0 + 4, 32'd0);
    rd_check(DATA0 + 8, 32'd0);
    rd_check(DATA0 + 12, 32'd0);
    rd_check(RD_PTR, 32'h1);  // no advance by the window of entry 0
    wr(RD_PTR, 32'h0);
    rd(DATA0, d);
    wr(CMD, 32'h4);  // CLEAR
    rd_check(DATA0 + 4, 32'd0);
    rd_check(DATA0 + 8, 32'd0);
    rd_check(DATA0 + 12, 32'd0);
    rd_check(RD_PTR, 32'h0);  // no advance by the window of the entry read before CLEAR
  endtask

  // A START command performed in the cycle of a stop trigger while ACTIVE = 0: the trigger has
  // no effect (no STOP_TRIG, no interrupt) and the trace starts (trace page, "Ring, modes, start
  // and stop", "Triggers").
  task automatic phase_start_stop_trig();
    bit [31:0] st;
    int waited;
    restart();
    wr(TRIG, 32'h2);  // fault: stop
    irq_count = 0;
    vif.rb_req = 1'b1;
    vif.rb_write = 1'b1;
    vif.rb_addr = CMD;
    vif.rb_wdata = 32'h1;  // START
    vif.rb_strb = 4'hF;
    vif.rb_prot = 3'b000;
    step();
    vif.trig_fault = 1'b1;  // the access cycle of the START
    step();
    waited = 0;
    while (!vif.rb_ack && waited < 8) begin
      step();
      waited++;
    end
    if (!vif.rb_ack || vif.rb_err) fail("START with a stop trigger: no acknowledge or PSLVERR");
    step();
    rd(STATUS, st);
    if (st[0] != 1'b1 || st[9] != 1'b0)
      fail($sformatf("START with a stop trigger while stopped: STATUS 0x%h", st));
    if (irq_count != 0)
      fail($sformatf("START with a stop trigger: %0d interrupt pulses", irq_count));
    wr(TRIG, 32'h0);
    wr(CMD, 32'h2);  // STOP
    wait_idle();
  endtask

  task automatic phase_badprog();
    bit [31:0] d;
    restart();
    wr(RD_PTR, 32'h3);
    wr(RD_PTR, ENTRIES, 1'b1);
    rd_check(RD_PTR, 32'h3);
    rd(DATA0, d);  // the ring is empty: an unwritten entry reads 0
    if (d != 0) fail("unwritten entry read non-zero");
    rd_check(DATA0 + 12, 32'd0);
    rd_check(RD_PTR, 32'h3);  // no advance past an unwritten entry
    rd_check(DATA0 + 4, 32'd0);
    wr(CMD, 32'h3, 1'b1);
    rd_check(STATUS, 32'h0);
    wr(CMD, 32'h1);
    wr(CMD, 32'h4, 1'b1);  // CLEAR while active
    wr(CTRL, 32'h1, 1'b1);  // MODE while active
    rd_check(CTRL, 32'h0);
    wr(CMD, 32'h2);
    rd(16'h31F0, d, 1'b1);  // offsets without a register
    wr(16'h33FC, 32'h1, 1'b1);
    rd(16'h3124, d, 1'b1);
    wr(INFO, 32'h0);  // read-only: ignored without error
    rd_check(INFO, {8'd1, 8'd4, 16'(ENTRIES)});
  endtask

  task automatic run();
    steps(5);
    phase_reset();
    phase_basic();
    phase_filter();
    phase_burst();
    phase_stop_mode();
    phase_wrap();
    phase_trigger();
    phase_busy_race();
    phase_window();
    phase_start_stop_trig();
    phase_badprog();
  endtask
endclass
