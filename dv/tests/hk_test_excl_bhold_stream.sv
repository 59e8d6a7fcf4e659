// Hickory-AXI test excl_bhold_stream: a failing exclusive write's held B holds back only the
// later Bs of its own ID; the Bs of other IDs pass (exclusive monitor page, "Exclusive write",
// "Hazards and deadlock": a held failing B never stops the subordinate's B channel for more
// than two cycles). At the first synchronous fabric-width subordinate with the crossbar's
// exclusive monitor and atomic engine (smartnic-main S4, bringup-min S0), zero-wait, with
// A = its base + 0x6000, B = base + 0x6400, C = base + 0x6800, every access 4 bytes, AxLEN 0:
// 1. M0 and M1 read A exclusively (ID 1); M0's exclusive write passes, M1's fails;
// 2. M1 reads A exclusively again (its failed pair now claims) and writes A exclusively 400
//    cycles after that read (within HOLD);
// 3. throughout, the stream manager writes single beats to the lines at C, one every 4 cycles,
//    at most 4 in flight (M2 with ID 0; with two managers M1 with ID 7);
// 4. 100 cycles after M1's read of step 2, M0 reads A exclusively, then writes A exclusively
//    (it fails behind M1's claim and its B is held) and at once writes B normally with ID 1.
// Measured: at the subordinate port the longest run of cycles with BVALID high and BREADY low;
// the stream's wait for each B (AW handshake to B handshake at the manager port), before step
// 4 (B before step 4 began) and after. Checks: that run is at most BSTALL_BOUND cycles; the
// stream's longest wait after step 4 is at most its longest wait before step 4 plus
// BSTALL_BOUND; M0's normal write and its failing exclusive write both get their B, the normal
// write's after the exclusive write's (per-ID order). The scoreboard and the reference model
// check every response; these checks compare only with the page's figures and the test's own
// measurements.
class hk_test_excl_bhold_stream extends hk_test_exlive_base;
  localparam int unsigned WORD_SIZE = 2;  // AxSIZE of 4 bytes
  localparam bit [15:0] ID = 16'd1;
  localparam bit [63:0] A_OFF = 64'h6000;
  localparam bit [63:0] B_OFF = 64'h6400;
  localparam bit [63:0] C_OFF = 64'h6800;
  localparam bit [63:0] C_SPAN = 64'h400;  // the stream's writes stay in [C, C + 0x400)
  localparam int unsigned STREAM_PERIOD = 4;
  localparam int unsigned STREAM_MAX_OUT = 4;
  localparam int unsigned STREAM_LEAD = 200;  // stream cycles before step 1 and after step 4
  localparam int unsigned M1_WRITE_DELAY = 400;
  localparam int unsigned STEP4_DELAY = 100;
  // Exclusive monitor page, "Hazards and deadlock": a B from below that waits for a failing
  // write stops the subordinate's B channel for at most two cycles (the record's release, then
  // the made B entering the unit's B register). Between the unit and the port, hk_sub_port's B
  // slice is a registered skid buffer (subordinate port page): its ready rises one cycle after
  // the slice drains, so the port may see one cycle more; and a made B takes the unit's B
  // register ahead of a B from below ("Exclusive write"), one more cycle. Bound: 2 + 1 + 1.
  localparam int unsigned BSTALL_BOUND = 4;

  int s;
  bit [63:0] a;
  bit [63:0] b;
  bit [63:0] c;
  int unsigned sm;  // stream manager
  bit [15:0] sid;  // stream ID
  bit stream_stop;
  bit stream_run;
  hk_axi_txn st_all[$];
  longint unsigned t_step4;
  // Subordinate port B channel: current and longest run of BVALID high with BREADY low, the
  // cycle the longest one ended, the longest before step 4 began and from then on.
  int unsigned stall_run;
  int unsigned stall_max;
  longint unsigned stall_max_end;
  int unsigned stall_max_pre;
  int unsigned stall_max_post;
  // Stream waits.
  longint unsigned wait_pre;
  longint unsigned wait_post;
  int unsigned n_pre;
  int unsigned n_post;
  // M0's step 4: the failing exclusive write and the normal write of the same ID.
  hk_axi_txn ex_wr;
  hk_axi_txn nm_wr;
  hk_axi_txn m1_wr;

  function new();
    super.new("excl_bhold_stream");
    max_cycles = 100_000;
  endfunction

  // The subordinate port's B channel, every cycle.
  task watch_b();
    virtual hk_axi_if vif;
    vif = hk_dv_cfg::sub_vif[s];
    forever begin
      @(vif.mon_cb);
      if (!vif.mon_cb.aresetn) begin
        stall_run = 0;
        continue;
      end
      if (vif.mon_cb.bvalid && !vif.mon_cb.bready) begin
        stall_run++;
        if (stall_run > stall_max) begin
          stall_max = stall_run;
          stall_max_end = hk_dv_cfg::cycle();
        end
        if (t_step4 == 0 && stall_run > stall_max_pre) stall_max_pre = stall_run;
        if (t_step4 != 0 && stall_run > stall_max_post) stall_max_post = stall_run;
      end else begin
        stall_run = 0;
      end
    end
  endtask

  // Step 3: one single-beat write of 4 bytes every STREAM_PERIOD cycles while fewer than
  // STREAM_MAX_OUT are in flight, to the words of the lines at C in turn, until stopped.
  task stream();
    hk_axi_txn   fly[$];
    hk_axi_txn   t;
    int unsigned n;
    n = 0;
    stream_run = 1'b1;
    while (!stream_stop) begin
      for (int i = int'(fly.size()) - 1; i >= 0; i--) if (fly[i].done) fly.delete(i);
      if (fly.size() < STREAM_MAX_OUT) begin
        t = new_txn(sm, 1'b1, c + ((64'(n) * 64'h44) % C_SPAN), 2'b01, 8'd0, 3'(WORD_SIZE), sid);
        env.send(t);
        fly.push_back(t);
        st_all.push_back(t);
        n++;
      end
      wait_cycles(STREAM_PERIOD);
    end
    stream_run = 1'b0;
  endtask

  task m1_late_write(hk_axi_txn rd, longint unsigned t_rd);
    while (hk_dv_cfg::cycle() < t_rd + 64'(M1_WRITE_DELAY)) wait_cycles(1);
    m1_wr = send_excl_write(rd, 64'($urandom), 4);
    wait_b(m1_wr);
  endtask

  virtual task body();
    bit [63:0] base;
    hk_axi_txn rd0;
    hk_axi_txn rd1;
    bit ok;
    bit m1_done;
    if (!need_fabric_units()) return;
    s = liveness_sub(C_OFF + C_SPAN, base);
    if (s < 0) return;
    if (hk_dv_cfg::num_mgr < 2) begin
      error("needs two managers");
      return;
    end
    a   = base + A_OFF;
    b   = base + B_OFF;
    c   = base + C_OFF;
    sm  = (hk_dv_cfg::num_mgr > 2) ? 2 : 1;
    sid = (hk_dv_cfg::num_mgr > 2) ? 16'd0 : 16'd7;
    sub_latency(s, 0, 0, 0, 0);
    fork
      watch_b();
    join_none
    // Step 3 runs throughout.
    fork
      stream();
    join_none
    wait_cycles(STREAM_LEAD);
    // Step 1.
    fail_one_pair("step 1", 0, 1, a, ID, WORD_SIZE, 4, 64'($urandom), 64'($urandom), ok);
    if (!ok) return;
    // Step 2.
    excl_read(1, a, ID, WORD_SIZE, rd1);
    if (!rd1.done) return;
    m1_done = 1'b0;
    fork
      begin
        m1_late_write(rd1, rd1.t_rsp);
        m1_done = 1'b1;
      end
    join_none
    // Step 4.
    while (hk_dv_cfg::cycle() < rd1.t_rsp + 64'(STEP4_DELAY)) wait_cycles(1);
    t_step4 = hk_dv_cfg::cycle();
    excl_read(0, a, ID, WORD_SIZE, rd0);
    if (!rd0.done) return;
    ex_wr = send_excl_write(rd0, 64'($urandom), 4);
    nm_wr = new_txn(0, 1'b1, b, 2'b01, 8'd0, 3'(WORD_SIZE), ID);
    env.send(nm_wr);
    env.mgr[0].wait_done(ex_wr, ok, 20000);
    if (!ok)
      error($sformatf("M0's exclusive write got no B within 20000 cycles: %s", ex_wr.sprint()));
    env.mgr[0].wait_done(nm_wr, ok, 20000);
    if (!ok)
      error($sformatf(
            "M0's normal write (ID %0d) got no B within 20000 cycles: %s", ID, nm_wr.sprint()));
    if (ex_wr.done && nm_wr.done && nm_wr.t_rsp <= ex_wr.t_rsp)
      error($sformatf(
            "M0's normal write got its B at cycle %0d, not after its older exclusive write's %s",
            nm_wr.t_rsp,
            $sformatf(
                "(cycle %0d) of the same ID", ex_wr.t_rsp
            )
            ));
    if (ex_wr.done && ex_wr.bresp != hk_axi_txn::RESP_OKAY)
      error($sformatf(
            "M0's exclusive write of step 4 got %s; the page fails it behind M1's claim (OKAY)",
            hk_axi_txn::resp_name(
                ex_wr.bresp
            )
            ));
    wait (m1_done);
    wait_cycles(STREAM_LEAD);
    stream_stop = 1'b1;
    wait (!stream_run);
    foreach (st_all[i]) begin
      env.mgr[sm].wait_done(st_all[i], ok, 20000);
      if (!ok) begin
        error($sformatf("stream write got no B within 20000 cycles: %s", st_all[i].sprint()));
        break;
      end
    end
    // The stream's waits, split at the start of step 4 by the cycle of their B.
    foreach (st_all[i]) begin
      longint unsigned w;
      if (!st_all[i].done) continue;
      w = st_all[i].t_rsp - st_all[i].t_req;
      if (st_all[i].t_rsp < t_step4) begin
        n_pre++;
        if (w > wait_pre) wait_pre = w;
      end else begin
        n_post++;
        if (w > wait_post) wait_post = w;
      end
    end
    if (n_pre == 0 || n_post == 0)
      error($sformatf(
            "the stream has %0d writes answered before step 4 and %0d after", n_pre, n_post));
    if (stall_max > BSTALL_BOUND)
      error($sformatf(
            "subordinate %0d: BVALID high with BREADY low for %0d cycles in a row %s %0d)",
            s,
            stall_max,
            "(bound",
            BSTALL_BOUND
            ));
    if (wait_post > wait_pre + 64'(BSTALL_BOUND))
      error($sformatf(
            "the stream's longest wait for a B grew from %0d cycles before step 4 to %0d %s %0d)",
            wait_pre,
            wait_post,
            "after it (bound: the wait before plus",
            BSTALL_BOUND
            ));
  endtask

  virtual function void report();
    $display("HK_INFO %s: subordinate %0d, stream from M%0d ID %0d, %0d writes; step 4 at %0d",
             name, s, sm, sid, st_all.size(), t_step4);
    $display("HK_INFO %s: longest BVALID-high BREADY-low run %0d cycles (ending at %0d; %0d %s",
             name, stall_max, stall_max_end, stall_max_pre,
             $sformatf("before step 4, %0d from step 4 on; bound %0d)", stall_max_post,
                       BSTALL_BOUND));
    $display("HK_INFO %s: stream's longest B wait %0d cycles before step 4 (%0d writes), %0d %s",
             name, wait_pre, n_pre, wait_post, $sformatf("after (%0d writes); bound %0d", n_post,
                                                         wait_pre + 64'(BSTALL_BOUND)));
    if (ex_wr != null && nm_wr != null)
      $display(
          "HK_INFO %s: M0 exclusive write B %s at %0d (%0d cycles after its AW), %s",
          name,
          hk_axi_txn::resp_name(
              ex_wr.bresp
          ),
          ex_wr.t_rsp,
          ex_wr.t_rsp - ex_wr.t_req,
          $sformatf(
              "normal write B %s at %0d (%0d cycles after its AW)",
              hk_axi_txn::resp_name(
                  nm_wr.bresp
              ),
              nm_wr.t_rsp,
              nm_wr.t_rsp - nm_wr.t_req
          )
      );
    if (m1_wr != null)
      $display(
          "HK_INFO %s: M1's exclusive write of step 2: B %s at %0d",
          name,
          hk_axi_txn::resp_name(
              m1_wr.bresp
          ),
          m1_wr.t_rsp
      );
    report_exatom();
  endfunction
endclass
