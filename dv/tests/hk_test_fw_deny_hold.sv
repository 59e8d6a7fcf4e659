// Hickory-AXI test fw_deny_hold: a denial holds only its own manager (firewall and fault log
// page, "Denial, hold and ordering"; subordinate node page, "the node's design rule").
// Subordinate 0 answers reads 200 cycles after their AR; its firewall denies manager 0 one page
// (region 0) and allows everything else. Manager 1 streams INCR8 reads and writes to the
// subordinate throughout (four of each in flight, so that waiting reads do not stop its
// writes). Manager 0 sends, with one ID, an allowed read, a read into the denied page, and,
// HOLD_GAP cycles after the denied read left its port, an allowed read; the same with writes
// (the denied write's W beats drained). Expected, from the page: the denied read's DECERR waits
// for the older allowed read of its manager (200 cycles) and precedes the younger one (per-ID
// order: R bursts of the ID in issue order); the same for the writes' B; while manager 0's
// denial is pending, manager 1's beats keep moving at the subordinate (at least MIN_BEATS R and
// W beats of manager 1 at its port between the denied request's address handshake and its
// response); the reference model checks every response, record and memory effect.
// The younger request is sent after the hold has risen: the page lets a request of the denied
// manager granted in the judgment cycle wait at the input register's output until the denial's
// response is taken, with the channel's later requests of every manager waiting behind it
// (section "Denial, hold and ordering"), so only a younger request granted after the judgment
// leaves other managers free to pass.
class hk_test_fw_deny_hold extends hk_test_fw_base;
  localparam int unsigned R_LAT = 200;
  localparam int unsigned MIN_BEATS = 16;
  // Cycles from the denied request's handshake at manager 0's port to the younger request:
  // more than the path from the port through the manager node and the request crossbar to the
  // firewall's judgment and the registered hold.
  localparam int unsigned HOLD_GAP = 32;

  hk_perf_port_count cnt1;
  bit feeding;

  function new();
    super.new("fw_deny_hold");
  endfunction

  virtual function void configure();
    super.configure();
    env.profile_quiet();
    env.sub_cfg[0].r_lat_min = R_LAT;
    env.sub_cfg[0].r_lat_max = R_LAT;
  endfunction

  task feed1();
    hk_axi_txn   live[2][$];
    int unsigned i;
    i = 0;
    while (feeding) begin
      for (int unsigned w = 0; w < 2; w++)
      for (int k = live[w].size() - 1; k >= 0; k--) if (live[w][k].done) live[w].delete(k);
      while (live[i%2].size() < 4) begin
        hk_axi_txn t;
        t = txn(
            1,
            (i % 2) != 0,
            page_addr(
                0, 4 + (i / 2) % 4, 64 * ((i / 8) % 32)
            ),
            3'b000,
            8'd7,
            -1,
            16'(i % 4)
        );
        env.send(t);
        live[i%2].push_back(t);
        i++;
      end
      if (live[i%2].size() >= 4) i++;
      wait_cycles(1);
    end
  endtask

  // Sends a (allowed), d (denied), b (allowed) of one ID and checks their order and verdicts;
  // counts manager 1's beats while d is pending.
  task triple(bit is_write);
    hk_axi_txn a;
    hk_axi_txn d;
    hk_axi_txn b;
    bit ok;
    longint unsigned b0;
    string what;
    what = is_write ? "write" : "read";
    a = txn(0, is_write, page_addr(0, 1), 3'b000, 8'd7, -1, 16'd5);
    d = txn(0, is_write, page_addr(0, 8), 3'b000, 8'd7, -1, 16'd5);
    b = txn(0, is_write, page_addr(0, 2), 3'b000, 8'd7, -1, 16'd5);
    env.send(a);
    env.send(d);
    while (d.t_req == 0 && !d.done) wait_cycles(1);
    b0 = cnt1.r_beats + cnt1.w_beats;
    wait_cycles(HOLD_GAP);
    env.send(b);
    env.mgr[0].wait_done(d, ok, drain_cycles);
    if (!ok) error($sformatf("denied %s: no response", what));
    if (cnt1.r_beats + cnt1.w_beats - b0 < 64'(MIN_BEATS))
      error($sformatf(
            "manager 1 moved %0d beats while manager 0's denied %s was pending %s",
            cnt1.r_beats + cnt1.w_beats - b0,
            what,
            $sformatf(
                "(at least %0d expected: the denial holds only its own manager)", MIN_BEATS
            )
            ));
    else
      $display(
          "HK_INFO %s: manager 1 moved %0d beats during the denied %s (%0d cycles)",
          name,
          cnt1.r_beats + cnt1.w_beats - b0,
          what,
          d.t_rsp - d.t_req
      );
    env.mgr[0].wait_done(b, ok, drain_cycles);
    if (!a.done || !b.done) begin
      error($sformatf("%s: an allowed request was not answered", what));
      return;
    end
    if (!(a.t_rsp < d.t_rsp && d.t_rsp < b.t_rsp))
      error($sformatf(
            "%s responses of ID 5 out of order: allowed %0d, denied %0d, allowed %0d",
            what,
            a.t_rsp,
            d.t_rsp,
            b.t_rsp
            ));
    if (is_write ? d.bresp != hk_axi_txn::RESP_DECERR :
        (d.rresp.size() == 0 || d.rresp[0] != hk_axi_txn::RESP_DECERR))
      error($sformatf("the denied %s did not get DECERR", what));
  endtask

  virtual task body();
    hk_fw_table t;
    t = empty_table(1'b1);
    set_region(t, 0, page_of(page_addr(0, 8)), page_of(page_addr(0, 8)), all_mgrs() & ~16'd1,
               all_mgrs() & ~16'd1, ADM_ALL);
    load_table(0, t);
    cnt1 = new(hk_dv_cfg::mgr_vif[1]);
    cnt1.start();
    feeding = 1'b1;
    fork
      feed1();
    join_none
    wait_cycles(400);
    triple(1'b0);
    triple(1'b1);
    feeding = 1'b0;
    min_rd  = 1;
    min_wr  = 1;
  endtask
endclass
