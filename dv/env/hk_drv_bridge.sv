// Hickory-AXI testbench: the SystemVerilog side of the DPI-C bridge (dv/dpi/hk_drv_bridge.cpp)
// that runs the C driver (sw/hk_driver.c) against the RTL. run_step() starts one step of the
// driver test program (dv/dpi/hk_drv_prog.c) in its own thread and serves its register
// accesses one at a time, in this process: hk_drv_next() waits while the program computes and
// returns its next access (or the end of the step); the access is made here with the APB
// requester, and hk_drv_reply() hands the read data back. Only this process touches the
// simulation; the program's accesses fall in the same cycles in every run.
// Every access is checked by the testbench's models where they predict it: the performance
// monitor's range against hk_perf_model (through hk_perf_env), hk_regs' own registers, the
// arbiters, the regulators, the firewalls, the fault log and the debug manager against the
// register, arbiter, QoS, firewall, fault-log and debug-manager models (through hk_env's
// reg_read / reg_write and the scoreboard). The trace and snapshot ranges are passed through
// unchecked (the tests check what the driver returns, for example with the trace decoder); a
// PSLVERR there is an error unless raw_err_ok is set. Reads of the fault log's head words are kept (flog_addr / flog_data) so
// that a test can decode the records itself and compare them with the driver's.
import "DPI-C" function int hk_drv_begin(input int step);
import "DPI-C" function int hk_drv_next(
  output int addr,
  output int wdata
);
import "DPI-C" function void hk_drv_reply(input int rdata);
import "DPI-C" function void hk_drv_set_param(
  input int idx,
  input int value
);
import "DPI-C" function int hk_drv_rc();
import "DPI-C" function int hk_drv_n_results();
import "DPI-C" function int hk_drv_result(input int idx);

class hk_drv_bridge;
  localparam int unsigned KIND_DONE = 0;
  localparam int unsigned KIND_READ = 1;
  localparam int unsigned KIND_WRITE = 2;
  localparam bit [15:0] FLOG_HEAD_FIRST = 16'h0C10;
  localparam bit [15:0] FLOG_HEAD_LAST = 16'h0C20;
  localparam bit [15:0] TRACE_FIRST = 16'h3100;  // passed through: trace, snapshot
  localparam bit [15:0] TRACE_LAST = 16'h33FF;
  localparam bit [15:0] SNAP_FIRST = 16'h4000;
  localparam bit [15:0] SNAP_LAST = 16'h7FFF;

  hk_env env;
  hk_perf_env pe;
  bit [2:0] prot;  // PPROT of the driver's accesses
  bit raw_err_ok;
  int unsigned n_errors;
  longint unsigned n_reads;
  longint unsigned n_writes;
  longint unsigned n_raw;  // accesses passed through unchecked
  longint unsigned n_slverr;
  bit [15:0] flog_addr[$];
  bit [31:0] flog_data[$];
  int unsigned res_pos;  // next result word for take()

  function new(hk_env e, hk_perf_env p);
    env  = e;
    pe   = p;
    prot = 3'b001;  // secure, privileged: what FW_GLOBAL.SECURE_CFG requires
  endfunction

  function void error(string msg);
    n_errors++;
    $error("hk_drv_bridge: %s", msg);
  endfunction

  static function bit is_raw(bit [15:0] a);
    return (a >= TRACE_FIRST && a <= TRACE_LAST) || (a >= SNAP_FIRST && a <= SNAP_LAST);
  endfunction

  // One access of the program, routed to the checker that predicts it.
  task access (bit wr, bit [31:0] addr32, bit [31:0] wdata, output bit [31:0] rdata);
    bit [15:0] a;
    bit err;
    bit [2:0] p;
    rdata = '0;
    if (addr32 > 32'h0000_FFFF || addr32[1:0] != 2'b00) begin
      error($sformatf("the driver accessed offset 0x%08h, outside the 16-bit word map", addr32));
      return;
    end
    a = addr32[15:0];
    p = env.apb.prot;
    env.apb.prot = prot;
    if (wr) n_writes++;
    else n_reads++;
    if (hk_perf_env::in_perf(a)) begin
      if (wr) pe.perf_wr(a, wdata);
      else pe.perf_rd(a, rdata, "driver");
      err = env.apb.last_slverr;
    end else if (is_raw(a)) begin
      n_raw++;
      if (wr) begin
        env.apb.write(a, wdata);
        err = env.apb.last_slverr;
      end else begin
        env.apb.read(a, rdata, err);
      end
      if (err && !raw_err_ok)
        error($sformatf("driver %s of 0x%04h: PSLVERR", wr ? "write" : "read", a));
    end else if (wr) begin
      env.reg_write(a, wdata);
      err = env.apb.last_slverr;
    end else begin
      env.reg_read(a, rdata, err);
      if (a >= FLOG_HEAD_FIRST && a <= FLOG_HEAD_LAST) begin
        flog_addr.push_back(a);
        flog_data.push_back(rdata);
      end
    end
    if (err) n_slverr++;
    env.apb.prot = p;
  endtask

  // Runs step `step` of the program to its end; rc: its result code.
  task run_step(int unsigned step, output int rc);
    int kind;
    int addr;
    int wdata;
    bit [31:0] rdata;
    res_pos = 0;
    if (hk_drv_begin(int'(step)) != 0) begin
      error($sformatf("step %0d: the previous step is still running", step));
      rc = -100;
      return;
    end
    forever begin
      kind = hk_drv_next(addr, wdata);
      if (kind == KIND_DONE) break;
      access (kind == KIND_WRITE, 32'(addr), 32'(wdata), rdata);
      hk_drv_reply(int'(rdata));
    end
    rc = hk_drv_rc();
    $display("HK_INFO hk_drv_bridge: step %0d done (rc %0d, %0d result words; %0d reads, %0d %s",
             step, rc, hk_drv_n_results(), n_reads, n_writes,
             $sformatf("writes, %0d unchecked, %0d PSLVERR so far)", n_raw, n_slverr));
  endtask

  function void set_param(int unsigned idx, bit [31:0] v);
    hk_drv_set_param(int'(idx), int'(v));
  endfunction

  function int unsigned n_results();
    return int'(hk_drv_n_results());
  endfunction

  // The next result word of the last step (in the program's order); 0 past the end (an error).
  function bit [31:0] take();
    bit [31:0] v;
    if (res_pos >= n_results()) begin
      error($sformatf("result word %0d asked, the step returned %0d", res_pos, n_results()));
      return '0;
    end
    v = 32'(hk_drv_result(int'(res_pos)));
    res_pos++;
    return v;
  endfunction
endclass
