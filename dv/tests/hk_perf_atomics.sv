// Hickory-AXI benchmark perf_atomics: "one manager issuing atomics to its own lines (10 % of
// its requests) costs the other managers at most 5 % of their beats per cycle against the same
// run without atomics". All managers stream INCR8 reads and writes to the subordinate of
// hk_perf_node_base; manager 0 replaces one request in ten (drawn per request) by a one-beat
// atomic to one of 64 lines of its own (a 4 KB page that no other manager touches and that its
// own streams do not use): AtomicStore ADD, AtomicLoad ADD, AtomicSwap of 8 bytes or
// AtomicCompare of 16, drawn evenly. In the baseline the same draws send a plain write of the
// same address, size and data instead (the same run without atomics). Each atomic or write of
// these has an ID of its own among manager 0's outstanding ones (IDs from 128 up; the streams
// use 0 to 7), as AXI requires of an atomic. Figure: the other managers' beats per cycle,
// disturbed over baseline, at least 0.95.
class hk_perf_atomics extends hk_perf_node_base;
  localparam int unsigned ATOMIC_PCT = 10;
  localparam bit [63:0] ATOMIC_PAGE_OFF = 64'h80_0000;  // manager 0's own lines
  localparam int unsigned N_LINES = 64;
  localparam int unsigned ID_LO = 128;
  localparam bit [5:0] ATOPS[4] = '{6'b010000, 6'b100000, 6'b110000, 6'b110001};

  hk_axi_txn id_txn[int unsigned];  // last special request per ID
  longint unsigned n_special[2];

  function new();
    super.new("perf_atomics");
    what_special = "manager 0, one request in ten an atomic to its own lines";
  endfunction

  // A free special ID of manager 0, or -1.
  function int free_id();
    int unsigned n;
    n = (1 << hk_dv_cfg::mgr_id_w) - ID_LO;
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned id;
      id = ID_LO + i;
      if (!id_txn.exists(id) || id_txn[id].done || id_txn[id].aborted) return int'(id);
    end
    return -1;
  endfunction

  function hk_axi_txn special_txn(int unsigned m, int unsigned id);
    hk_axi_txn t;
    bit [5:0] atop;
    bit [2:0] sz;
    bit [63:0] a;
    int unsigned line_ofs;
    atop = ATOPS[$urandom%4];
    sz   = (atop == 6'b110001) ? 3'd4 : 3'd3;
    if (int'(sz) > max_size(m)) sz = 3'(max_size(m));
    line_ofs = ($urandom % N_LINES) * 64;
    a = sub_addr(ATOMIC_PAGE_OFF + 64'(line_ofs));
    a = (a >> sz) << sz;
    t = new_txn(m, 1'b1, a, 2'b01, 8'd0, sz, 16'(id));
    t.cache = CACHE_NORMAL_BUF;
    t.prot = 3'b000;
    t.atop = disturb ? atop : 6'd0;
    fill_wdata(t, 100);
    id_txn[id] = t;
    n_special[disturb]++;
    return t;
  endfunction

  virtual function hk_axi_txn next_txn(int unsigned m, bit is_write);
    int id;
    if (m == 0 && chance(ATOMIC_PCT)) begin
      id = free_id();
      if (id >= 0) return special_txn(m, id);
    end
    return stream_burst(m, is_write);
  endfunction

  virtual function void report();
    $display("HK_PERF %s: manager 0 sent %0d plain writes in the baseline, %0d atomics after",
             name, n_special[0], n_special[1]);
    if (n_special[1] == 0) error("no atomic was sent");
    super.report();
  endfunction
endclass
