// Hickory-AXI test base: the flow every test follows (build the environment, let the test set
// its agent profiles, start, reset, run the body, drain, end-of-test checks) and the stimulus
// helpers that tests share: legal random AXI transactions on the configuration's address map,
// write data and strobes, decode-error addresses, waiting and reset pulses.
// Stimulus only: no helper predicts a response; the reference model and the scoreboard do.
virtual class hk_test_base;
  localparam int unsigned PAGE_BYTES = 4096;  // AXI: a burst must not cross a 4 KB boundary
  // AxCACHE values that the AMBA AXI protocol specification, "Memory types", allows.
  localparam bit [3:0] LEGAL_CACHE[10] = '{
      4'b0000,
      4'b0001,
      4'b0010,
      4'b0011,
      4'b0110,
      4'b0111,
      4'b1010,
      4'b1011,
      4'b1110,
      4'b1111
  };

  string name;
  longint unsigned max_cycles;  // watchdog limit (cycles) unless +HK_MAX_CYCLES is given
  int unsigned reset_cycles;  // length of the reset at the start
  int unsigned drain_cycles;  // wait_idle: cycles without any handshake that make a hang
  int unsigned n_errors;
  hk_env env;
  // Completed reads, writes and data beats (all managers) that the test must reach at its end;
  // a test sets them from what its body sends (a body that sends nothing fails).
  longint unsigned min_rd;
  longint unsigned min_wr;
  longint unsigned min_beats;

  // Hot window per subordinate: most addresses fall into a few pages so that reads meet
  // earlier writes and managers meet each other's data.
  int unsigned hot_pages;
  int unsigned hot_pct;
  // ID pool: IDs are drawn from the first id_pool IDs with id_pool_pct percent probability,
  // otherwise from the whole manager ID space (deliberate reuse of IDs).
  int unsigned id_pool;
  int unsigned id_pool_pct;

  function new(string test_name);
    name = test_name;
    max_cycles = 200_000;
    reset_cycles = 20;
    drain_cycles = 50_000;
    hot_pages = 4;
    hot_pct = 80;
    id_pool = 3;
    id_pool_pct = 60;
    min_rd = 1;
    min_wr = 1;
    min_beats = 2;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Flow
  // ------------------------------------------------------------------------------------------
  // Set agent profiles (env.mgr_cfg / env.sub_cfg through the env's profile functions) before
  // the agents are built.
  virtual function void configure();
  endfunction

  pure virtual task body();

  virtual task run();
    $display("HK_INFO %s: start", name);
    env = new();
    configure();
    env.build();
    env.start();
    reset_dut(reset_cycles);
    body();
    env.wait_idle(drain_cycles);
    env.end_checks(min_rd, min_wr, min_beats);
    env.report_perf();
    report();
  endtask

  // Summary of the test's own figures (latency, throughput), printed before the result line.
  virtual function void report();
  endfunction

  function void error(string msg);
    n_errors++;
    $error("%s: %s", name, msg);
  endfunction

  virtual function int unsigned errors();
    return n_errors + ((env != null) ? env.errors() : 0);
  endfunction

  // Called by the watchdog before the test is failed: what is still pending.
  function void report_hang();
    if (env != null) env.report_hang();
  endfunction

  // ------------------------------------------------------------------------------------------
  // Time and reset
  // ------------------------------------------------------------------------------------------
  task wait_cycles(int unsigned n);
    repeat (n) @(posedge hk_dv_cfg::mgr_vif[0].aclk);
  endtask

  // Asserts every reset for n cycles at a falling edge of aclk (asynchronous to the rising
  // edge), then releases it and waits until the controller reports all resets released.
  task reset_dut(int unsigned n);
    hk_dv_cfg::reset_req = 1'b1;
    wait_cycles(n);
    hk_dv_cfg::reset_req = 1'b0;
    wait (hk_dv_cfg::reset_done_q);
    wait_cycles(4);
  endtask

  // ------------------------------------------------------------------------------------------
  // Random numbers
  // ------------------------------------------------------------------------------------------
  function int unsigned urange(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function bit [63:0] urand64();
    return {$urandom, $urandom};
  endfunction

  // ------------------------------------------------------------------------------------------
  // Address map helpers (stimulus only)
  // ------------------------------------------------------------------------------------------
  // log2 of the bytes per beat of manager port m.
  function int unsigned max_size(int unsigned m);
    return $clog2(hk_dv_cfg::mgr_bytes(m));
  endfunction

  // A random address in subordinate s's region: in the hot window with hot_pct percent, else
  // anywhere in the region.
  function bit [63:0] rand_addr_in_sub(int unsigned s);
    int k;
    bit [63:0] size;
    bit [63:0] off;
    k = hk_dv_cfg::rule_of_sub(s);
    if (k < 0) begin
      error($sformatf("no address rule names subordinate %0d", s));
      return 0;
    end
    size = hk_dv_cfg::rule_size(k);
    if (chance(hot_pct)) begin
      off = urand64() % (64'(hot_pages) * PAGE_BYTES);
    end else begin
      off = urand64() % size;
    end
    return hk_dv_cfg::rule_base[k] + off;
  endfunction

  // A random address that no rule of the map matches, together with its whole 4 KB page (rule
  // regions are multiples of 4 KB, so a burst that stays in the page stays unmapped).
  function bit [63:0] rand_unmapped_addr();
    bit [63:0] a;
    for (int i = 0; i < 10000; i++) begin
      a = urand64() & hk_dv_cfg::addr_mask();
      if (!hk_dv_cfg::in_any_rule(
              a
          ) && !hk_dv_cfg::in_any_rule(
              a & ~64'(PAGE_BYTES - 1)
          ) && !hk_dv_cfg::in_any_rule(
              a | 64'(PAGE_BYTES - 1)
          )) begin
        return a;
      end
    end
    error("found no unmapped address in the address map");
    return 0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Transactions
  // ------------------------------------------------------------------------------------------
  function bit [15:0] rand_id(int unsigned m);
    int unsigned n_ids;
    n_ids = 1 << hk_dv_cfg::mgr_id_w;
    if (chance(id_pool_pct)) return 16'($urandom % ((id_pool < n_ids) ? id_pool : n_ids));
    return 16'($urandom % n_ids);
  endfunction

  // A transaction with the given header and random attributes (cache, prot, qos, user).
  function hk_axi_txn new_txn(int unsigned m, bit is_write, bit [63:0] addr, bit [1:0] burst,
                              bit [7:0] len, bit [2:0] size, bit [15:0] id);
    hk_axi_txn t = new();
    t.is_write = is_write;
    t.port = m;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.lock = 1'b0;
    t.cache = LEGAL_CACHE[$urandom%10];
    t.prot = 3'($urandom);
    t.qos = 4'($urandom);
    t.region = 4'd0;
    t.user = 16'($urandom) & 16'((1 << hk_dv_cfg::user_w) - 1);
    t.atop = 6'd0;
    if (is_write) fill_wdata(t, 90);
    return t;
  endfunction

  // Write data and strobes of every beat: random data in the port's lanes, strobes on the
  // beat's active byte lanes (all of them with full_pct percent, else a random subset).
  function void fill_wdata(hk_axi_txn t, int unsigned full_pct);
    int unsigned bus_bytes;
    bit [63:0] lanes;
    bit [511:0] d;
    bus_bytes = hk_dv_cfg::mgr_bytes(t.port);
    t.data.delete();
    t.strb.delete();
    for (int unsigned b = 0; b <= t.len; b++) begin
      lanes = active_lanes(t, b, bus_bytes);
      for (int unsigned w = 0; w < 16; w++) d[32*w+:32] = $urandom;
      if (bus_bytes < 64) d = d & ((512'd1 << (8 * bus_bytes)) - 512'd1);
      if (!chance(full_pct)) lanes = lanes & urand64();
      t.data.push_back(d);
      t.strb.push_back(lanes);
    end
  endfunction

  // Byte lanes that beat b of t may use on a bus of bus_bytes bytes (AMBA AXI protocol
  // specification, "Data read and write structure"): from the beat address up to the end of its
  // size-aligned container; the first beat of an unaligned INCR starts at its address.
  function bit [63:0] active_lanes(hk_axi_txn t, int unsigned b, int unsigned bus_bytes);
    bit [63:0] a;
    int unsigned nb;
    int unsigned lo;
    int unsigned hi;
    bit [63:0] m;
    a  = t.beat_addr(b);
    nb = 1 << t.size;
    lo = int'(a % 64'(bus_bytes));
    hi = int'(((a / 64'(nb)) * 64'(nb)) % 64'(bus_bytes)) + nb;  // end of the container
    m  = '0;
    for (int unsigned i = lo; i < hi; i++) m[i] = 1'b1;
    return m;
  endfunction

  // Largest number of beats from addr with the given size before the next 4 KB boundary.
  function int unsigned beats_to_page_end(bit [63:0] addr, bit [2:0] size);
    bit [63:0] aligned;
    aligned = (addr >> size) << size;
    return int'((64'(PAGE_BYTES) - (aligned % 64'(PAGE_BYTES))) >> size);
  endfunction

  // A random INCR length: classes 1, 2-4, 5-8, 9-16, 17-64, 65-128 and 129-256 beats (the
  // coverage bins) with weights 15, 20, 20, 20, 17, 4 and 4 percent, so that every class is hit
  // in a random test of a few hundred INCR bursts, at about the mean length of 23 beats.
  function int unsigned rand_incr_beats();
    int unsigned r;
    r = $urandom % 100;
    if (r < 15) return 1;
    if (r < 35) return urange(2, 4);
    if (r < 55) return urange(5, 8);
    if (r < 75) return urange(9, 16);
    if (r < 92) return urange(17, 64);
    if (r < 96) return urange(65, 128);
    return urange(129, 256);
  endfunction

  // A random legal transaction of manager m to address addr's region: INCR (any length, the
  // 4 KB rule kept by shortening), WRAP (2, 4, 8 or 16 beats, aligned) or FIXED (up to 16
  // beats), narrow sizes, unaligned INCR and FIXED start addresses.
  function hk_axi_txn rand_txn_at(int unsigned m, bit is_write, bit [63:0] addr);
    int unsigned r;
    bit [1:0] burst;
    bit [2:0] size;
    int unsigned beats;
    int unsigned room;
    r = $urandom % 100;
    burst = (r < 60) ? 2'b01 : ((r < 80) ? 2'b10 : 2'b00);
    size = chance(60) ? 3'(max_size(m)) : 3'(urange(0, max_size(m)));
    case (burst)
      2'b10: begin  // WRAP: aligned to the size, 2/4/8/16 beats
        beats = 2 << urange(0, 3);
        addr  = (addr >> size) << size;
      end
      2'b00: begin  // FIXED: up to 16 beats
        beats = urange(1, 16);
        if (chance(80)) addr = (addr >> size) << size;
      end
      default: begin  // INCR: every length class of the coverage bins, weighted
        beats = rand_incr_beats();
        // A long burst fits a 4 KB page only with a narrow size: at most 4096 / beats bytes
        // per beat; it starts in the first bytes of its page when the page's rest is short.
        while (size > 0 && (beats << size) > PAGE_BYTES) size--;
        if (chance(70)) addr = (addr >> size) << size;
        room = beats_to_page_end(addr, size);
        if (beats > room) begin
          addr = (addr & ~64'(PAGE_BYTES - 1)) | (addr & 64'((1 << size) - 1));
          room = beats_to_page_end(addr, size);
        end
        if (beats > room) beats = room;
      end
    endcase
    return new_txn(m, is_write, addr, burst, 8'(beats - 1), size, rand_id(m));
  endfunction

  // A random legal transaction of manager m to subordinate s.
  function hk_axi_txn rand_txn_to(int unsigned m, bit is_write, int unsigned s);
    return rand_txn_at(m, is_write, rand_addr_in_sub(s));
  endfunction

  // A random legal transaction of manager m to a random subordinate, or with decerr_pct
  // percent to an unmapped address.
  function hk_axi_txn rand_txn(int unsigned m, bit is_write, int unsigned decerr_pct = 0);
    if (chance(decerr_pct)) return rand_txn_at(m, is_write, rand_unmapped_addr());
    return rand_txn_to(m, is_write, $urandom % hk_dv_cfg::num_sub);
  endfunction

  // An INCR burst of the port's full width.
  function hk_axi_txn incr_txn(int unsigned m, bit is_write, bit [63:0] addr, int unsigned beats,
                               bit [15:0] id);
    return new_txn(m, is_write, addr, 2'b01, 8'(beats - 1), 3'(max_size(m)), id);
  endfunction
endclass
