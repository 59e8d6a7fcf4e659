// Hickory-AXI test excl_poll_hang: an exclusive write is answered within a bound that no other
// manager's requests extend, while a failed pair polls the location with exclusive reads
// (exclusive monitor page, "Exclusive write", "Liveness rule", "Hazards and deadlock"; AMBA AXI
// protocol specification, "Exclusive accesses": a manager need not complete an exclusive
// sequence). At the first synchronous fabric-width subordinate with the crossbar's exclusive
// monitor and atomic engine (smartnic-main S4, bringup-min S0), zero-wait, on word A = its base
// + 0x6C00, every access 4 bytes (AxSIZE 2, AxLEN 0, INCR) with ID 1:
// 1. M0 reads A exclusively, then M1 reads A exclusively;
// 2. M0 writes A exclusively (passes, clearing M1's monitor), then M1 writes A exclusively
//    (fails: M1's pair is failed);
// 3. from then on M1 reads A exclusively every 60 cycles, one read in flight, and never writes;
// 4. 100 cycles later M0 runs exclusive pairs (read, write of a new value) until one passes.
// Nothing but M0's exclusive writes writes A after step 2. Checks:
// (a) each exclusive write of M0 in step 4 gets its B within B_BOUND cycles of its AW
//     handshake while M1 polls (M1 polls for at least POLL_MIN cycles after step 4 begins);
// (b) one of M0's pairs passes within MAX_TRIES attempts, while M1 still polls;
// (c) the data is exact: M1's polls return the value of M0's step-2 write until M0's passing
//     write of step 4 has had its B and that write's value after it, and A ends at the value
//     of M0's last passing exclusive write.
// The scoreboard and the reference model check every response; these checks compare only with
// values that the test wrote and with the page's figures.
class hk_test_excl_poll_hang extends hk_test_exlive_base;
  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned WORD_SIZE = 2;  // AxSIZE of 4 bytes
  localparam bit [15:0] ID = 16'd1;
  localparam bit [63:0] A_OFF = 64'h6C00;
  localparam int unsigned POLL_PERIOD = 60;
  localparam int unsigned STEP4_DELAY = 100;
  localparam int unsigned POLL_MIN = 3000;
  // HOLD of the node's monitor in both configurations (exclusive monitor page, "Parameters").
  localparam int unsigned HOLD = 512;
  // Exclusive monitor page, "Hazards and deadlock": a failing write's hold lasts fewer than
  // 3 * HOLD + 192 = 1,728 cycles after its acceptance, whatever any manager requests later;
  // its B is then due (its W beats go with its AW here, and M0 has no older write of its ID).
  // PATH_SLACK covers the cycles from the AW handshake at the manager port to the acceptance
  // at the unit (manager port slice, remapper, request crossbar, the firewall's register, the
  // decision's waits of at most a few cycles) and from the made B to the B handshake at the
  // manager (the unit's B register, response crossbar, manager port slice): a handful of
  // cycles each (architecture specification, "Latency": 4 cycles for a request to reach the
  // subordinate, 3 for a response to come back), well within 32.
  localparam int unsigned PATH_SLACK = 32;
  localparam int unsigned B_BOUND = 3 * HOLD + 192 + PATH_SLACK;  // 1,760 cycles
  // Liveness rule: a pair that polls with exclusive reads (no write between them) leaves the
  // failed pairs at its second read's arm, M1's second poll here, 60 cycles before step 4; from
  // then on no claim is ahead of M0's pair, so its first pair passes unless something else
  // took its monitor. Two attempts more allow for that (a failure behind a claim that was still
  // there, and the pair's rejoining); a third failure in a row is a failure of the rule.
  localparam int unsigned MAX_TRIES = 3;

  int s;
  bit [63:0] a;
  // M1's polling: running, number of polls, the cycle of its last poll's response; stop_req
  // asks it to stop once POLL_MIN cycles have passed since step 4 began.
  bit poll_run;
  bit stop_req;
  int unsigned n_polls;
  longint unsigned t_step4;
  longint unsigned t_poll_end;
  // Values written by M0's passing exclusive writes: step 2 (v_old) and step 4 (v_new), and
  // the cycle of the B of the passing step-4 write (0: none yet); the values of every exclusive
  // write that M0 has sent in step 4 (a poll that overlaps the passing write's B may see it).
  bit [63:0] sent_vals[$];
  bit [63:0] v_old;
  bit [63:0] v_new;
  bit [63:0] v_last;
  longint unsigned t_new_b;
  // M0's step 4: attempts, their B waits (AW handshake to B handshake), success.
  int unsigned n_tries;
  longint unsigned b_wait[$];
  bit [1:0] b_resp[$];
  int unsigned polls_during[$];
  bit passed;
  int unsigned pass_try;
  bit hung;
  longint unsigned late_after_stop;
  int unsigned n_poll_data_bad;

  function new();
    super.new("excl_poll_hang");
    max_cycles = 100_000;
  endfunction

  // Value (4 bytes) that a one-beat read rd returned at a.
  function bit [63:0] word_of(hk_axi_txn rd);
    bit [7:0] v[$];
    read_bytes(rd, a, WORD_BYTES, v);
    return le_value(v);
  endfunction

  // A value of 4 bytes that differs from the ones given.
  function bit [63:0] fresh_value(bit [63:0] x, bit [63:0] y);
    bit [63:0] r;
    do r = 64'($urandom); while (r == x || r == y);
    return r;
  endfunction

  function bit sent_value(bit [63:0] x);
    foreach (sent_vals[i]) if (sent_vals[i] == x) return 1'b1;
    return 1'b0;
  endfunction

  // Step 3: M1 reads A exclusively every POLL_PERIOD cycles, one read in flight, until stopped.
  // Each poll returns the step-2 value until M0's passing step-4 write has had its B, and that
  // write's value after it (a poll whose AR follows that B).
  task poll();
    hk_axi_txn rd;
    longint unsigned t_next;
    bit [63:0] x;
    poll_run = 1'b1;
    t_next   = hk_dv_cfg::cycle();
    while (!stop_req) begin
      while (hk_dv_cfg::cycle() < t_next) wait_cycles(1);
      t_next = hk_dv_cfg::cycle() + 64'(POLL_PERIOD);
      excl_read(1, a, ID, WORD_SIZE, rd);
      n_polls++;
      if (!rd.done) break;
      x = word_of(rd);
      if (t_new_b != 0 && rd.t_req > t_new_b) begin
        if (x != v_new) begin
          n_poll_data_bad++;
          error($sformatf(
                "M1's poll %0d (AR at cycle %0d, after the B of M0's passing write at %0d) %s",
                n_polls,
                rd.t_req,
                t_new_b,
                $sformatf(
                    "read 0x%0h, expected the written 0x%0h", x, v_new
                )
                ));
        end
      end else if (x != v_old && !sent_value(x)) begin
        n_poll_data_bad++;
        error($sformatf(
              "M1's poll %0d (AR at cycle %0d) read 0x%0h, expected 0x%0h (M0's step-2 write) %s",
              n_polls,
              rd.t_req,
              x,
              v_old,
              "or a value of an exclusive write that M0 has sent in step 4"
              ));
      end
    end
    t_poll_end = hk_dv_cfg::cycle();
    poll_run   = 1'b0;
  endtask

  // Waits for write wr's B; fails the test unless it comes within B_BOUND cycles of the AW
  // handshake while M1 polls. Returns the wait (AW handshake to B handshake), or 0 with
  // hung = 1 when it did not come within the bound.
  task wait_b_bounded(hk_axi_txn wr, output longint unsigned w);
    w = 0;
    while (!wr.done && !wr.aborted &&
           (wr.t_req == 0 || hk_dv_cfg::cycle() <= wr.t_req + 64'(B_BOUND)))
      wait_cycles(1);
    if (wr.done) begin
      w = wr.t_rsp - wr.t_req;
      if (w > 64'(B_BOUND))
        error($sformatf(
              "M0's exclusive write got its B %0d cycles after its AW handshake (bound %0d)",
              w,
              B_BOUND
              ));
      if (!poll_run)
        error($sformatf(
              "M0's exclusive write got its B at cycle %0d, after M1 stopped polling at %0d",
              wr.t_rsp,
              t_poll_end
              ));
      return;
    end
    hung = 1'b1;
    error($sformatf(
          "M0's exclusive write (AW at cycle %0d) got no B within %0d cycles %s (%0d polls)",
          wr.t_req,
          B_BOUND,
          "while M1 polled A with exclusive reads",
          n_polls
          ));
  endtask

  // Step 4: M0 runs exclusive pairs on A until one passes, at most MAX_TRIES.
  task m0_pairs();
    hk_axi_txn rd;
    hk_axi_txn wr;
    longint unsigned w;
    int unsigned p0;
    bit [63:0] x;
    while (!passed && n_tries < MAX_TRIES && !hung) begin
      excl_read(0, a, ID, WORD_SIZE, rd);
      if (!rd.done) return;
      x  = fresh_value(v_old, v_last);
      p0 = n_polls;
      sent_vals.push_back(x);
      wr = send_excl_write(rd, x, WORD_BYTES);
      n_tries++;
      wait_b_bounded(wr, w);
      if (hung) begin
        // Its B is still owed: wait for it after M1 has stopped, and report when it came.
        bit ok;
        wait (!poll_run);
        env.mgr[0].wait_done(wr, ok, 20000);
        if (!ok) begin
          error("M0's exclusive write got no B within 20000 cycles after M1 stopped polling");
        end else begin
          late_after_stop = wr.t_rsp - t_poll_end;
          b_wait.push_back(wr.t_rsp - wr.t_req);
          b_resp.push_back(wr.bresp);
          polls_during.push_back(n_polls - p0);
          if (wr.bresp == hk_axi_txn::RESP_EXOKAY) v_last = x;
        end
        break;
      end
      b_wait.push_back(w);
      b_resp.push_back(wr.bresp);
      polls_during.push_back(n_polls - p0);
      if (wr.bresp == hk_axi_txn::RESP_EXOKAY) begin
        v_new = x;
        v_last = x;
        t_new_b = wr.t_rsp;
        passed = 1'b1;
        pass_try = n_tries;
        if (!poll_run)
          error($sformatf(
                "M0's exclusive pair passed at cycle %0d, after M1 stopped polling", wr.t_rsp));
      end
    end
    if (!passed)
      error($sformatf(
            "M0's exclusive pair on A did not pass within %0d attempts while M1 polled (%0d %s",
            MAX_TRIES,
            n_tries,
            "attempts made)"
            ));
  endtask

  virtual task body();
    bit [63:0] base;
    bit ok;
    bit [63:0] x;
    bit [63:0] v_init;
    bit m0_done;
    if (!need_fabric_units()) return;
    s = liveness_sub(A_OFF + 64'(WORD_BYTES), base);
    if (s < 0) return;
    if (hk_dv_cfg::num_mgr < 2) begin
      error("needs two managers");
      return;
    end
    a = base + A_OFF;
    sub_latency(s, 0, 0, 0, 0);
    v_init = 64'($urandom);
    value_write(0, a, v_init, WORD_BYTES);
    // Steps 1 and 2.
    v_old = fresh_value(v_init, v_init);
    x = fresh_value(v_old, v_init);
    fail_one_pair("step 2", 0, 1, a, ID, WORD_SIZE, WORD_BYTES, v_old, x, ok);
    if (!ok) return;
    v_last = v_old;
    $display("HK_INFO %s: subordinate %0d, A = 0x%0h; step 2 done at cycle %0d", name, s, a,
             hk_dv_cfg::cycle());
    // Step 3.
    fork
      poll();
    join_none
    wait_cycles(STEP4_DELAY);
    // Step 4.
    t_step4 = hk_dv_cfg::cycle();
    m0_done = 1'b0;
    fork
      begin
        m0_pairs();
        m0_done = 1'b1;
      end
    join_none
    // M1 polls for at least POLL_MIN cycles after step 4 began, and on while M0's pairs run
    // (unless M0's write hangs: then it stops after POLL_MIN, and the B is awaited after it).
    while (hk_dv_cfg::cycle() < t_step4 + 64'(POLL_MIN) || (!m0_done && !hung)) wait_cycles(1);
    stop_req = 1'b1;
    wait (!poll_run);
    wait (m0_done);
    // (c) A holds the value of M0's last passing exclusive write.
    value_read(0, a, WORD_BYTES, x);
    if (x != v_last)
      error($sformatf(
            "A reads 0x%0h at the end, expected 0x%0h (M0's last passing write)", x, v_last));
  endtask

  virtual function void report();
    $display("HK_INFO %s: step 4 at cycle %0d, M1 polled %0d times until cycle %0d (%0d %s", name,
             t_step4, n_polls, t_poll_end, t_poll_end - t_step4, "cycles after step 4)");
    foreach (b_wait[i])
    $display(
        "HK_INFO %s: M0 attempt %0d: B %s %0d cycles after its AW (bound %0d), %0d polls of M1 %s",
        name,
        i + 1,
        hk_axi_txn::resp_name(
            b_resp[i]
        ),
        b_wait[i],
        B_BOUND,
        polls_during[i],
        "meanwhile"
    );
    if (hung)
      $display(
          "HK_INFO %s: the held B came %0d cycles after M1 stopped polling", name, late_after_stop
      );
    if (passed)
      $display(
          "HK_INFO %s: M0 passed at attempt %0d (at most %0d); %0d wrong poll values",
          name,
          pass_try,
          MAX_TRIES,
          n_poll_data_bad
      );
    else
      $display(
          "HK_INFO %s: M0 did not pass in %0d attempts (at most %0d); %0d wrong poll values",
          name,
          n_tries,
          MAX_TRIES,
          n_poll_data_bad
      );
    report_exatom();
  endfunction
endclass
