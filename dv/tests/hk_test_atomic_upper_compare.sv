// Hickory-AXI test atomic_upper_compare: AtomicCompare whose address is the upper half of its
// outbound data (AMBA AXI protocol specification, "AtomicCompare": the compare value at AWADDR,
// which is aligned to half the outbound size; the swap value in the other, lower half of the
// container; AWBURST WRAP; a single transfer, AWLEN 0, is permitted with AWADDR not aligned to
// AWSIZE). First the case as it was seen: manager 0, AWATOP 0x31, AWLEN 0, AWSIZE 1, WRAP, AWADDR
// 0x2081 in subordinate 0's region. Then every outbound size of 2 to 32 bytes, from every
// manager to every subordinate, once with a compare value equal to memory and once different:
// a single transfer where the data fits the manager's bus, otherwise full-width WRAP beats from
// AWADDR (atomic engine page, "Transactions and legality"). Each compare follows a plain write
// of its container (so that memory is known) and is followed by a read of it. The whole
// container is strobed. The reference model predicts the R data, the B and the memory after the
// compare; the scoreboard checks them against the responses, with every checker on.
class hk_test_atomic_upper_compare extends hk_test_exatom_base;
  localparam bit [63:0] WINDOW = 64'h4000;  // offset of the managers' containers in a region
  longint unsigned n_upper;
  longint unsigned n_equal;
  int unsigned n_busy;  // managers still sending their cases

  function new();
    super.new("atomic_upper_compare");
    max_cycles = 3_000_000;
  endfunction

  // The AtomicCompare of manager m on the container at c (aligned to ob bytes) with its address
  // at the upper half; its compare value equals the bytes that write pw left there when equal.
  function hk_axi_txn upper_compare(int unsigned m, bit [63:0] c, int unsigned ob, bit [15:0] id,
                                    hk_axi_txn pw, bit equal);
    int unsigned bus;
    int unsigned sz;
    hk_axi_txn t;
    bit [7:0] v[$];
    bus = hk_dv_cfg::mgr_bytes(m);
    sz = (ob <= bus) ? ob : bus;
    t = new_txn(m, 1'b1, c + 64'(ob / 2), 2'b10, 8'(ob / sz - 1), 3'($clog2(sz)), id);
    t.atop = ATOP_COMPARE;
    t.lock = 1'b0;
    t.data.delete();
    t.strb.delete();
    for (int unsigned b = 0; b < t.num_beats(); b++) begin
      bit [511:0] d;
      for (int unsigned w = 0; w < 16; w++) d[32*w+:32] = $urandom;
      if (bus < 64) d = d & ((512'd1 << (8 * bus)) - 512'd1);
      t.data.push_back(d);
      t.strb.push_back(t.lane_mask(b, bus));
    end
    for (int unsigned i = 0; i < ob / 2; i++) begin
      int x;
      x = wbyte_of(pw, t.addr + 64'(i));
      if (x < 0) x = 0;
      v.push_back(equal ? 8'(x) : 8'(x) ^ ((i == 0) ? 8'h01 : 8'h00));
    end
    set_compare_value(t, v);
    n_atomics++;
    n_atop_kind[ATOP_COMPARE] = n_atop_kind.exists(ATOP_COMPARE) ? n_atop_kind[ATOP_COMPARE] + 1 :
        1;
    return t;
  endfunction

  // Plain write of the container, the compare, a read of the container.
  task one_case(int unsigned m, bit [63:0] c, int unsigned ob, bit equal);
    int unsigned bus;
    int unsigned beats;
    int id;
    hk_axi_txn pw;
    hk_axi_txn at;
    hk_axi_txn rb;
    bus   = hk_dv_cfg::mgr_bytes(m);
    beats = (ob > bus) ? ob / bus : 1;
    pw    = plain_write(m, c, beats);
    send_wait(pw);
    wait_atom_id(m, id);
    if (id < 0) begin
      error($sformatf("manager %0d: no atomic ID became free", m));
      return;
    end
    at = upper_compare(m, c, ob, 16'(id), pw, equal);
    atom_busy[m][16'(id)] = at;
    send_wait(at);
    n_upper++;
    if (equal) n_equal++;
    rb = incr_txn(m, 1'b0, c & ~64'(bus - 1), beats, plain_id(m));
    send_wait(rb);
  endtask

  task mgr_cases(int unsigned m);
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      int k;
      if (!atomic_ok(s)) continue;
      k = hk_dv_cfg::rule_of_sub(s);
      if (k < 0) continue;
      for (int unsigned z = 0; z < 5; z++) begin
        bit [63:0] c;
        c = hk_dv_cfg::rule_base[k] + WINDOW + 64'(m) * 64'h200 + 64'(z) * 64'h40;
        one_case(m, c, 2 << z, 1'b1);
        one_case(m, c, 2 << z, 1'b0);
      end
    end
  endtask

  virtual task body();
    int k;
    if (!need_fabric_units()) return;
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      k = hk_dv_cfg::rule_of_sub(s);
      if (k < 0 || hk_dv_cfg::rule_size(k) < WINDOW + 64'h1000) begin
        error($sformatf("subordinate %0d's region is too small for the test's containers", s));
        return;
      end
    end
    // Manager 0, 2 bytes, AWADDR 0x2081 (AWSIZE 1, AWLEN 0, WRAP) in subordinate 0's region.
    k = hk_dv_cfg::rule_of_sub(0);
    one_case(0, hk_dv_cfg::rule_base[k] + 64'h2080, 2, 1'b1);
    one_case(0, hk_dv_cfg::rule_base[k] + 64'h2080, 2, 1'b0);
    n_busy = hk_dv_cfg::num_mgr;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      automatic int unsigned mm = m;
      fork
        begin
          mgr_cases(mm);
          n_busy--;
        end
      join_none
    end
    wait (n_busy == 0);
    min_wr = 2 * n_upper;
    min_rd = n_upper;
    min_beats = 3 * n_upper;
    if (env.model.exa.n_atomic_checked == 0)
      error("the model checked the R data of no AtomicCompare");
  endtask

  virtual function void report();
    $display("HK_INFO %s: %0d AtomicCompare at the upper half (%0d with equal compare values)",
             name, n_upper, n_equal);
    report_exatom();
  endfunction
endclass
