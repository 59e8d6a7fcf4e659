// Hickory-AXI test dbg_rw: the debug AXI manager reaches every subordinate of the configuration
// (its unit page, "Transfer"; registers chapter, "Debug manager registers"). For every
// subordinate, every burst type (FIXED, INCR, WRAP) and both directions, transfers of several
// sizes (the full fabric width and narrower) and lengths (1 to 16 beats; WRAP 2, 4, 8, 16),
// INCR and FIXED also at unaligned addresses, each a write followed by a read of the same
// bytes and further reads of random places, under random back-pressure and latency at every
// subordinate port while every manager port sends random traffic. The debug manager's model
// checks every register access, the header and W beats (WDATA from DBG_WBUF, WSTRB by the AXI
// lane rules), RESP, RBEATS and DBG_RBUF; the scoreboard checks the debug manager's
// transactions as fabric manager NUM_MGR's (routing to the right subordinate, header, W data,
// read data against the memory image) and IRQ_STATUS bit 7.
class hk_test_dbg_rw extends hk_test_dbg_base;
  int unsigned per_case;  // transfers per subordinate, burst type and direction
  int unsigned n_narrow;
  int unsigned n_unaligned;
  int unsigned n_len[17];
  int unsigned len_next;  // the last FIXED or INCR write length
  int unsigned n_one;  // writes so far

  function new();
    super.new("dbg_rw");
    max_cycles = 3_000_000;
    per_case   = big ? 1 : 3;
  endfunction

  virtual function void configure();
    env.profile_random(40);
  endfunction

  // A size for case i: the full width first, then narrower ones.
  function bit [2:0] size_of(int unsigned i);
    if (i == 0) return 3'(max_size_fab());
    return 3'(urange(0, max_size_fab()));
  endfunction

  // WRAP: 2, 4, 8, 16 beats by case; FIXED and INCR: 1 to 16 in turn over the test's writes
  // (every length at least once), a random length for the other reads.
  function int unsigned beats_of(int unsigned i, bit [1:0] burst, bit next = 1'b1);
    if (burst == WRAP) return 2 << (i % 4);
    if (!next) return urange(1, 16);
    len_next = (len_next % 16) + 1;
    return len_next;
  endfunction

  task one(int unsigned s, bit [1:0] burst, int unsigned i);
    xfer_t w;
    xfer_t r;
    bit [31:0] st;
    bit [63:0] a;
    a = rand_addr_in_sub(s);
    // Aligned to the size on every other write, otherwise as drawn (INCR and FIXED unaligned).
    w = legal_xfer(a, burst, size_of(i), beats_of(i, burst), 1'b1);
    n_one++;
    if (n_one % 2 == 0)
      w = legal_xfer((a >> w.size) << w.size, burst, w.size, 32'(w.len) + 1, 1'b1);
    if (w.size < 3'(max_size_fab())) n_narrow++;
    if ((w.addr & ((64'd1 << w.size) - 64'd1)) != 0) n_unaligned++;
    n_len[32'(w.len)+1]++;
    run_xfer(w, st);
    if (st[5:4] != 2'b00)
      error($sformatf("subordinate %0d, %s: RESP %0d", s, xfer_str(w), st[5:4]));
    // The same bytes read back, with other attributes.
    r = w;
    r.write = 1'b0;
    r.prot = 3'($urandom);
    r.qos = 4'($urandom);
    run_xfer(r, st);
    if (st[5:4] != 2'b00)
      error($sformatf("subordinate %0d, %s: RESP %0d", s, xfer_str(r), st[5:4]));
    // A read elsewhere in the subordinate.
    r = legal_xfer(rand_addr_in_sub(s), burst, size_of(i + 1), beats_of(i + 1, burst, 1'b0), 1'b0);
    run_xfer(r, st);
  endtask

  virtual task body();
    bit [1:0] bursts[3] = '{INCR, FIXED, WRAP};
    bg_start();
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      foreach (bursts[b]) begin
        for (int unsigned i = 0; i < per_case; i++) one(s, bursts[b], i);
      end
      $display("HK_INFO %s: subordinate %0d done, %0d transfers so far", name, s, n_xfer);
    end
    bg_stop();
    min_rd = 1;
    min_wr = 1;
  endtask

  virtual function void report();
    string l;
    l = "";
    for (int unsigned n = 1; n <= 16; n++)
    if (n_len[n] != 0) l = {l, $sformatf(" %0d:%0d", n, n_len[n])};
    $display("%s",
             $sformatf(
                 {"HK_INFO %s: %0d debug transfers (%0d narrow, %0d unaligned writes), lengths%s;",
                  " %0d background transactions"}, name, n_xfer, n_narrow, n_unaligned, l, n_bg));
    for (int unsigned n = 1; n <= 16; n++)
    if (n_len[n] == 0) error($sformatf("no debug write of %0d beats", n));
    if (n_unaligned == 0 || n_narrow == 0) error("no unaligned or no narrow debug write");
    if (env.model.dbg.n_rd == 0 || env.model.dbg.n_wr == 0)
      error("the debug manager completed no read or no write");
  endfunction
endclass
