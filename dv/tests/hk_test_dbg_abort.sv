// Hickory-AXI test dbg_abort: the debug manager's abort, time-out and secure bit (debug manager
// page, "Abort", "Time-out", "Security"; registers chapter, "Debug manager registers").
// Subordinate 0 answers reads 300 cycles after their AR. Cases, each with the test's own check
// of DBG_STATUS beside the model's (hk_dbg_model checks every register access and the
// transaction on the wires):
// - ABORT while idle: ignored (no status bit set);
// - ABORT of a read in flight: the read completes with ABORTED = 1, DONE = 0;
// - time-out: DBG_TIMEOUT = 100 and subordinate 0 holds its responses: BUSY falls with
//   TIMEOUT = 1 and DRAIN = 1, DONE = 0; a START is then refused (REFUSED) and DBG_CFG writes
//   get PSLVERR; the subordinate lets the response go, DRAIN falls, and a new transfer completes
//   with DONE;
// - time-out after an ABORT: TIMEOUT and ABORTED;
// - secure bit: a START written with PPROT[1] = 1 (non-secure) issues AxPROT[1] = 1 although
//   DBG_CFG.PROT[1] = 0, and NONSEC reads 1; a secure START issues the programmed bit.
class hk_test_dbg_abort extends hk_test_dbg_base;
  localparam bit [15:0] DBG_TIMEOUT = 16'h3414;
  localparam int unsigned ST_ABORTED = 7;
  localparam int unsigned ST_TIMEOUT = 13;
  localparam int unsigned ST_DRAIN = 14;
  localparam int unsigned ST_NONSEC = 15;
  localparam bit [31:0] W1C_ALL = 32'h0000_20CE;

  function new();
    super.new("dbg_abort");
  endfunction

  virtual function void configure();
    super.configure();
    env.profile_quiet();
    env.sub_cfg[0].r_lat_min = 300;
    env.sub_cfg[0].r_lat_max = 300;
  endfunction

  function xfer_t rd_xfer(int unsigned k);
    xfer_t x;
    int r;
    r = hk_dv_cfg::rule_of_sub(0);
    x = legal_xfer(hk_dv_cfg::rule_base[r] + 64'(256 * k), INCR, 3'(max_size_fab()), 4, 1'b0);
    x.prot = 3'b000;
    return x;
  endfunction

  task status(output bit [31:0] st);
    bit e;
    rd(DBG_STATUS, st, e);
  endtask

  function void expect_bits(bit [31:0] st, bit [31:0] mask, bit [31:0] val, string what);
    if ((st & mask) != val)
      error($sformatf("%s: DBG_STATUS 0x%08h, expected 0x%08h on bits 0x%08h", what, st, val, mask
            ));
  endfunction

  // Polls until DRAIN = 0 (bounded).
  task wait_drain(output bit [31:0] st);
    for (int unsigned i = 0; i < poll_max; i++) begin
      status(st);
      if (!st[ST_DRAIN]) return;
      wait_cycles(4);
    end
    error("DRAIN did not fall");
  endtask

  virtual task body();
    bit [31:0] st;
    bit ok;
    bit e;
    xfer_t x;
    env.apb.prot = 3'b001;
    // ABORT while idle.
    wr(DBG_STATUS, W1C_ALL);
    wr(DBG_CMD, 32'h2);
    status(st);
    expect_bits(st, 32'h0000_E0CF, 32'h0, "ABORT while idle");
    // ABORT of a read in flight.
    x = rd_xfer(0);
    load_xfer(x);
    start();
    wait_cycles(20);
    wr(DBG_CMD, 32'h2);
    wait_idle_dbg(ok, st);
    expect_bits(st, (32'd1 << ST_ABORTED) | 32'h3, 32'd1 << ST_ABORTED, "aborted read");
    read_rbuf(32'(x.len));
    // Time-out with the subordinate holding its responses.
    wr(DBG_STATUS, W1C_ALL);
    wr(DBG_TIMEOUT, 32'd100);
    env.sub_cfg[0].hold_rsp = 1'b1;
    x = rd_xfer(1);
    load_xfer(x);
    start();
    wait_idle_dbg(ok, st);
    expect_bits(st, (32'd1 << ST_TIMEOUT) | (32'd1 << ST_DRAIN) | 32'h3,
                (32'd1 << ST_TIMEOUT) | (32'd1 << ST_DRAIN), "time-out");
    start();
    status(st);
    expect_bits(st, 32'h5, 32'h4, "START while DRAIN");
    env.reg_write(DBG_CFG, cfg_word(x));
    env.sub_cfg[0].hold_rsp = 1'b0;
    wait_drain(st);
    // A new transfer completes.
    wr(DBG_STATUS, W1C_ALL);
    wr(DBG_TIMEOUT, 32'd0);
    x = rd_xfer(2);
    load_xfer(x);
    start();
    wait_idle_dbg(ok, st);
    expect_bits(st, (32'd1 << ST_TIMEOUT) | 32'h3, 32'h2, "transfer after the drain");
    read_rbuf(32'(x.len));
    // Time-out after an ABORT.
    wr(DBG_STATUS, W1C_ALL);
    wr(DBG_TIMEOUT, 32'd150);
    env.sub_cfg[0].hold_rsp = 1'b1;
    x = rd_xfer(3);
    load_xfer(x);
    start();
    wait_cycles(10);
    wr(DBG_CMD, 32'h2);
    wait_idle_dbg(ok, st);
    expect_bits(st, (32'd1 << ST_TIMEOUT) | (32'd1 << ST_ABORTED) | 32'h3,
                (32'd1 << ST_TIMEOUT) | (32'd1 << ST_ABORTED), "time-out after ABORT");
    env.sub_cfg[0].hold_rsp = 1'b0;
    wait_drain(st);
    wr(DBG_TIMEOUT, 32'd0);
    // The secure bit: a non-secure START forces AxPROT[1] = 1.
    wr(DBG_STATUS, W1C_ALL);
    x = rd_xfer(4);
    load_xfer(x);
    env.apb.prot = 3'b011;
    start();
    env.apb.prot = 3'b001;
    wait_idle_dbg(ok, st);
    expect_bits(st, (32'd1 << ST_NONSEC) | 32'h3, (32'd1 << ST_NONSEC) | 32'h2, "non-secure START");
    wr(DBG_STATUS, W1C_ALL);
    x = rd_xfer(5);
    load_xfer(x);
    start();
    wait_idle_dbg(ok, st);
    expect_bits(st, (32'd1 << ST_NONSEC) | 32'h3, 32'h2, "secure START");
    min_rd = 0;
    min_wr = 0;
    min_beats = 0;
  endtask
endclass
