// Hickory-AXI test fw_rand: random firewall tables with random traffic; the model decides every
// request (firewall and fault log page, "Verdict", "Points in time"; requirements, "Address
// decoder and firewall"). Per round: every subordinate gets a random table (random default
// action; regions over the first pages of its range, some overlapping, some with LIMIT below
// BASE, random read and write masks and admission bits, mostly admitting), committed with the
// traffic idle; then every manager sends random traffic (all burst kinds, random AxPROT, IDs
// reused) into those pages with random backpressure and latency at every port; then the fault
// log is drained and every firewall's status read. The scoreboard checks each verdict, that no
// denied request reaches a subordinate, the DECERR responses and every log record; the test
// fails when no request was denied or none allowed.
class hk_test_fw_rand extends hk_test_fw_base;
  int unsigned n_rounds;
  int unsigned n_per_mgr;
  int unsigned n_pages;

  function new();
    super.new("fw_rand");
    n_rounds = (hk_dv_cfg::num_mgr > 2) ? 2 : 6;
    n_per_mgr = (hk_dv_cfg::num_mgr > 2) ? 12 : 120;
    n_pages = 8;
    max_cycles = 1_500_000;
  endfunction

  virtual function void configure();
    env.profile_random(40);
    hot_pages = n_pages;
    hot_pct   = 95;
  endfunction

  function bit [5:0] rand_adm();
    bit [5:0] a;
    for (int unsigned b = 0; b < 6; b++) a[b] = chance(85);
    return a;
  endfunction

  // A bit per fabric manager (the debug manager's too: it is programmed and read back).
  function bit [15:0] rand_mask();
    bit [15:0] m;
    m = '0;
    for (int unsigned b = 0; b < hk_dv_cfg::num_fmgr; b++) m[b] = chance(75);
    return m & all_mgrs();
  endfunction

  function hk_fw_table rand_table(int unsigned s);
    hk_fw_table t;
    bit [31:0] p0;
    t  = empty_table(chance(60));
    p0 = page_of(page_addr(s, 0));
    for (int unsigned r = 0; r < hk_dv_cfg::fw_regions; r++) begin
      bit [31:0] b;
      bit [31:0] l;
      if (!chance(70)) continue;
      b = p0 + 32'(urange(0, n_pages - 1));
      l = b + 32'(urange(0, 3));
      if (chance(8)) l = b - 1;  // bad: LIMIT below BASE, covers nothing
      set_region(t, r, b, l, rand_mask(), rand_mask(), rand_adm());
    end
    return t;
  endfunction

  task traffic(int unsigned m);
    for (int unsigned i = 0; i < n_per_mgr; i++) begin
      hk_axi_txn t;
      t = rand_txn(m, chance(50), 1);
      t.prot = 3'($urandom);
      env.send(t);
      if (chance(20)) wait_cycles(urange(1, 20));
    end
  endtask

  virtual task body();
    for (int unsigned rd = 0; rd < n_rounds; rd++) begin
      int unsigned n;
      env.profile_random(urange(10, 70));
      for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) load_table(s, rand_table(s));
      for (int unsigned mm = 0; mm < hk_dv_cfg::num_mgr; mm++) begin
        automatic int unsigned m = mm;
        fork
          traffic(m);
        join_none
      end
      wait fork;
      env.wait_idle(drain_cycles);
      prog.drain_log(n, drain_max);
      for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
        bit [31:0] st;
        bit [31:0] ovl;
        bit [31:0] bad;
        prog.read_status(s, st, ovl, bad);
      end
      prog.read_first();
      prog.clear(1'b1, 1'b1);
      $display("HK_INFO %s: round %0d done at cycle %0d, %0d records drained", name, rd,
               hk_dv_cfg::cycle(), n);
    end
    open_all();
  endtask

  virtual function void report();
    super.report();
    if (env.sb.fwsb.n_denied == 0) error("no request was denied");
    if (env.sb.fwsb.n_allowed == 0) error("no request was allowed");
  endfunction
endclass
