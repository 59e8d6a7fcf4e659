// Hickory-AXI debug-manager test base: programming a transfer of the debug AXI manager through
// its registers (registers chapter, "Debug manager registers"; the debug manager's unit page,
// "Transfer"), waiting for it, reading its buffers back, and random manager traffic meanwhile.
// Every register access goes through the environment, so the scoreboard checks it against the
// debug manager's model (hk_dbg_model) or the register model; the debug manager's transactions
// reach the scoreboard through the passive monitor of its wires as fabric manager NUM_MGR's,
// checked like any manager's (routing, fields, data against the memory image, responses).
// Helpers state transfers; they predict nothing except where a test states its own directed
// expectation (an error code it provokes).
virtual class hk_test_dbg_base extends hk_test_base;
  localparam bit [15:0] DBG_ADDR_LO = 16'h3400;
  localparam bit [15:0] DBG_ADDR_HI = 16'h3404;
  localparam bit [15:0] DBG_CFG = 16'h3408;
  localparam bit [15:0] DBG_CMD = 16'h340C;
  localparam bit [15:0] DBG_STATUS = 16'h3410;
  localparam bit [15:0] DBG_WBUF = 16'h3800;
  localparam bit [15:0] DBG_RBUF = 16'h3C00;
  localparam bit [31:0] ST_W1C_ALL = 32'h0000_004E;
  localparam bit [1:0] FIXED = 2'b00;
  localparam bit [1:0] INCR = 2'b01;
  localparam bit [1:0] WRAP = 2'b10;

  // A debug transfer as a test states it.
  typedef struct {
    bit [63:0] addr;
    bit [3:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit write;
    bit [2:0] prot;
    bit [3:0] qos;
    bit [3:0] cache;
  } xfer_t;

  int unsigned wpb;  // 32-bit buffer words per beat
  int unsigned poll_max;  // DBG_STATUS polls before a transfer is declared hung
  bit big;  // smartnic-main: fewer and shorter cases (it simulates about ten times slower)
  // Background traffic of the manager ports (bg_traffic), while bg_on is set.
  bit bg_on;
  bit bg_running;
  int unsigned bg_depth;  // transactions queued per manager at most
  int unsigned bg_gap;  // cycles between two refills
  int unsigned bg_decerr_pct;  // of the background transactions to unmapped addresses
  int unsigned n_bg;
  int unsigned n_xfer;

  function new(string test_name);
    super.new(test_name);
    wpb = hk_dv_cfg::data_w / 32;
    poll_max = 400;
    big = hk_dv_cfg::num_mgr > 2;
    bg_depth = 2;
    bg_gap = 8;
  endfunction

  virtual task run();
    $display("HK_INFO %s: start", name);
    env = new();
    configure();
    env.build();
    connect();
    env.start();
    reset_dut(reset_cycles);
    if (env.dbm == null) error("the testbench has no interface on the debug manager's wires");
    else body();
    bg_stop();
    env.wait_idle(drain_cycles);
    env.end_checks(min_rd, min_wr, min_beats);
    env.report_perf();
    report();
  endtask

  // After the environment is built, before it starts (listeners of its reports).
  virtual function void connect();
  endfunction

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  task rd(bit [15:0] a, output bit [31:0] d, output bit e);
    env.reg_read(a, d, e);
  endtask

  task wr(bit [15:0] a, bit [31:0] d, bit [3:0] strb = 4'hF);
    env.reg_write(a, d, strb);
  endtask

  function bit [31:0] cfg_word(xfer_t x);
    bit [31:0] w;
    w = '0;
    w[3:0] = x.len;
    w[6:4] = x.size;
    w[9:8] = x.burst;
    w[12] = x.write;
    w[18:16] = x.prot;
    w[23:20] = x.qos;
    w[27:24] = x.cache;
    return w;
  endfunction

  // Random data into the write-buffer words of beats 0..len.
  task fill_wbuf(int unsigned len);
    for (int unsigned w = 0; w < (len + 1) * wpb; w++) wr(DBG_WBUF + 16'(4 * w), $urandom);
  endtask

  // Address, attributes and (for a write) the buffer; no START.
  task load_xfer(xfer_t x);
    if (x.write) fill_wbuf(32'(x.len));
    wr(DBG_ADDR_LO, x.addr[31:0]);
    if (hk_dv_cfg::addr_w > 32 || chance(20)) wr(DBG_ADDR_HI, x.addr[63:32]);
    wr(DBG_CFG, cfg_word(x));
  endtask

  task start();
    wr(DBG_CMD, 32'h1);
  endtask

  // Polls DBG_STATUS until BUSY = 0; st is the last value read; ok = 0 after poll_max polls.
  task wait_idle_dbg(output bit ok, output bit [31:0] st);
    bit e;
    ok = 1'b0;
    for (int unsigned i = 0; i < poll_max; i++) begin
      rd(DBG_STATUS, st, e);
      if (!st[0]) begin
        ok = 1'b1;
        return;
      end
      wait_cycles(4);
    end
    error($sformatf("the debug transfer did not complete within %0d status polls", poll_max));
  endtask

  // Reads the read-buffer words of beats 0..len (checked by the model against the R beats).
  task read_rbuf(int unsigned len);
    bit [31:0] d;
    bit e;
    for (int unsigned w = 0; w < (len + 1) * wpb; w++) rd(DBG_RBUF + 16'(4 * w), d, e);
  endtask

  // One transfer: W1C of the status bits, program, START, wait, read the buffer back for a
  // read. st: the final DBG_STATUS.
  task run_xfer(xfer_t x, output bit [31:0] st);
    bit ok;
    wr(DBG_STATUS, ST_W1C_ALL);
    load_xfer(x);
    start();
    wait_idle_dbg(ok, st);
    if (!ok) return;
    if (!x.write) read_rbuf(32'(x.len));
    n_xfer++;
  endtask

  // A transfer with the given expectation of RESP (the test's own, for the errors it provokes).
  task expect_resp(xfer_t x, bit [1:0] resp, string what);
    bit [31:0] st;
    run_xfer(x, st);
    if (st[5:4] != resp || st[6] != resp[1] || !st[1])
      error($sformatf(
            "%s: DBG_STATUS 0x%08h: RESP %0d RESP_ERR %0d DONE %0d, expected RESP %0d",
            what,
            st,
            st[5:4],
            st[6],
            st[1],
            resp
            ));
  endtask

  // ------------------------------------------------------------------------------------------
  // Transfers
  // ------------------------------------------------------------------------------------------
  function int unsigned max_size_fab();
    return $clog2(hk_dv_cfg::data_w / 8);
  endfunction

  // A legal transfer at address a (AMBA AXI and the page's rules): FIXED or INCR of 1 to 16
  // beats, any size, unaligned allowed (an INCR moved back in its page so that it does not cross
  // 4 KB); WRAP of 2, 4, 8 or 16 beats, aligned. Random PROT, QOS and CACHE.
  function xfer_t legal_xfer(bit [63:0] a, bit [1:0] burst, bit [2:0] size, int unsigned beats,
                             bit write);
    xfer_t x;
    bit [63:0] first;
    bit [63:0] last;
    x.burst = burst;
    x.size  = size;
    x.write = write;
    x.prot  = 3'($urandom);
    x.qos   = 4'($urandom);
    x.cache = LEGAL_CACHE[$urandom%10];
    if (burst == WRAP) begin
      beats = (beats <= 2) ? 2 : ((beats <= 4) ? 4 : ((beats <= 8) ? 8 : 16));
      a = (a >> size) << size;
    end
    x.len = 4'(beats - 1);
    if (burst == INCR) begin
      first = (a >> size) << size;
      last  = first + (64'(beats) << size) - 64'd1;
      if ((first >> 12) != (last >> 12))
        a = (a & ~64'(PAGE_BYTES - 1)) | (a & 64'((1 << size) - 1));
    end
    x.addr = a;
    return x;
  endfunction

  function string xfer_str(xfer_t x);
    return $sformatf(
        "%s addr 0x%0h len %0d size %0d burst %0d",
        x.write ? "write" : "read",
        x.addr,
        x.len,
        x.size,
        x.burst
    );
  endfunction

  // ------------------------------------------------------------------------------------------
  // Background traffic of the manager ports
  // ------------------------------------------------------------------------------------------
  // One long-lived process: every bg_gap cycles each manager's queue is topped up to bg_depth
  // with random legal transactions to random subordinates, while bg_on is set.
  task bg_start();
    if (bg_running) return;
    bg_on = 1'b1;
    bg_running = 1'b1;
    fork
      begin
        while (bg_on) begin
          for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
            if (env.mgr[m].req_q.size() < bg_depth) begin
              env.send(rand_txn(m, chance(50), bg_decerr_pct));
              n_bg++;
            end
          end
          wait_cycles(bg_gap);
        end
        bg_running = 1'b0;
      end
    join_none
  endtask

  task bg_stop();
    bg_on = 1'b0;
    wait (!bg_running);
  endtask
endclass
