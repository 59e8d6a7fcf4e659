// Hickory-AXI test qos_out_disable: an outstanding limit lowered below the count and then
// disabled holds nothing (QoS regulator page, "Outstanding limits": the gate terms are
// !RD_OUT_EN || ... and !WR_OUT_EN || ...; with the limit disabled the count still runs). The
// target subordinate answers after 600 to 700 cycles, so that every request below stays in
// flight through the register writes. For reads, then for writes, on manager 0:
//   1. the limit of the direction enabled at 2 (QOS_CTRL RD_OUT_EN or WR_OUT_EN), two reads
//      (writes) sent and admitted;
//   2. the limit written to 1 (below the count of 2);
//   3. QOS_CTRL written 0: the limit is disabled;
//   4. in the read phase two reads and an AtomicLoad follow (it counts as a read and as a
//      write), in the write phase one write and an AtomicStore (the manager node takes 4 writes
//      of a manager in bringup-min: configuration's MAX_OUT_WR).
// Checks: the gate admits them at once, so the direction's count reaches 5 (reads) or 4
// (writes) while the first two are still in flight, past the 4 and 3 that a lowered limit
// still enabled would allow (hk_qos_model's count at the ports); every transaction completes
// with the response and data that the reference model gives (scoreboard); QOS_OUT_COUNT read
// against the model at the end.
class hk_test_qos_out_disable extends hk_test_qos_base;
  localparam bit [5:0] ATOP_LOAD_ADD = 6'b100000;  // AtomicLoad, little-endian, ADD
  localparam bit [5:0] ATOP_STORE_ADD = 6'b010000;  // AtomicStore, little-endian, ADD
  bit [15:0] id_next;

  function new();
    super.new("qos_out_disable");
    max_cycles = 200_000;
  endfunction

  virtual function void configure();
    super.configure();
    env.sub_cfg[target].r_lat_min = 600;
    env.sub_cfg[target].r_lat_max = 700;
    env.sub_cfg[target].b_lat_min = 600;
    env.sub_cfg[target].b_lat_max = 700;
    env.sub_cfg[target].reorder   = 1'b0;
  endfunction

  // A one-beat request of manager 0 at the target, each with its own ID and its own bytes.
  function hk_axi_txn req(bit is_write, bit [5:0] atop);
    hk_axi_txn t;
    int k;
    bit [63:0] a;
    k = hk_dv_cfg::rule_of_sub(target);
    a = hk_dv_cfg::rule_base[k] + 64'h8000 + 64'(id_next) * 64'(fab_bytes());
    t = new_txn(0, is_write, a, 2'b01, 8'd0, 3'($clog2(8)), id_next);
    id_next = id_next + 16'd1;
    if (atop != 6'd0) begin
      t.atop = atop;
      t.lock = 1'b0;
    end
    if (is_write) fill_wdata(t, 100);
    return t;
  endfunction

  task phase(int unsigned d);
    hk_qos_model q;
    hk_axi_txn t[$];
    bit ok;
    int unsigned n;
    string dir;
    dir = (d == RD) ? "read" : "write";
    q = qm(0);
    id_next = 16'd0;
    // 1. The limit at 2, two requests in flight.
    if (d == RD) set_limits(0, 2, 8);
    else set_limits(0, 8, 2);
    set_ctrl(0, ctrl_bit(d, hk_qos_reg_model::CTRL_OUT_EN));
    for (int unsigned i = 0; i < 2; i++) t.push_back(req(d == WR, 6'd0));
    foreach (t[i]) env.send(t[i]);
    n = 0;
    while (q.cnt[d] < 2 && n < 2000) begin
      wait_cycles(1);
      n++;
    end
    if (q.cnt[d] != 2) begin
      error($sformatf("%s phase: count %0d with two requests sent, expected 2", dir, q.cnt[d]));
      return;
    end
    // 2. Lowered below the count; 3. disabled.
    if (d == RD) set_limits(0, 1, 8);
    else set_limits(0, 8, 1);
    set_ctrl(0, '0);
    q.clear_stats();
    // 4. Requests and an atomic.
    for (int unsigned i = 0; i < ((d == RD) ? 2 : 1); i++) t.push_back(req(d == WR, 6'd0));
    t.push_back(req(1'b1, (d == RD) ? ATOP_LOAD_ADD : ATOP_STORE_ADD));
    for (int unsigned i = 2; i < t.size(); i++) env.send(t[i]);
    n = 0;
    while (q.max_cnt[d] < 64'(t.size()) && !t[0].done && n < 2000) begin
      wait_cycles(1);
      n++;
    end
    $display("HK_INFO %s: %s phase: highest count %0d with the limit disabled, first two %s", name,
             dir, q.max_cnt[d], t[0].done ? "done" : "in flight");
    if (q.max_cnt[d] != 64'(t.size()))
      error($sformatf(
            "%s phase: the count reached %0d with the lowered limit disabled, expected %0d",
            dir,
            q.max_cnt[d],
            t.size()
            ));
    foreach (t[i]) begin
      env.mgr[0].wait_done(t[i], ok, 20000);
      if (!ok) error($sformatf("no response: %s", t[i].sprint()));
    end
    wait_mgr_idle(0);
    qchk(0, hk_qos_reg_model::OFS_OUT_COUNT);
  endtask

  virtual task body();
    if (hk_dv_cfg::max_out_rd < 4 || hk_dv_cfg::max_out_wr < 4) begin
      error("the test needs 4 reads and 4 writes in flight per manager");
      return;
    end
    phase(RD);
    phase(WR);
  endtask
endclass
