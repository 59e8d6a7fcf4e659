// Hickory-AXI test fw_perm: the firewall's permissions bit by bit (firewall and fault log page,
// "Regions", "Verdict"). On a target subordinate at the fabric width and clock, and on one with
// a width or clock converter:
// - masks: region k covers one page and clears one bit of RD_MASK or WR_MASK (manager k's read,
//   or manager k's write); every manager reads and writes every such page: exactly the cleared
//   bit's manager and direction get DECERR;
// - AxPROT: region k covers one page and clears one admission bit (ADM_SECURE, ADM_NONSECURE,
//   ADM_PRIV, ADM_UNPRIV, ADM_DATA, ADM_INSTR; as many at a time as there are regions); a read and
//   a write with each of the eight AxPROT values to each page: DECERR exactly where AxPROT needs
//   the cleared bit;
// - kinds: a write-only, a read-only and a read-write region; AtomicStore needs write,
//   AtomicLoad, AtomicSwap and AtomicCompare need read and write, an exclusive read needs read
//   and an exclusive write needs write.
// The test states the expected verdict of each request itself; the model decides every request
// too (and every fault-log record, drained after each phase).
class hk_test_fw_perm extends hk_test_fw_base;
  int unsigned targets[$];

  function new();
    super.new("fw_perm");
    max_cycles = 600_000;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  // Subordinates under test: the first at the fabric width and clock, and the first with a
  // converter (width or clock).
  function void pick_targets();
    int a;
    int b;
    a = -1;
    b = -1;
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      bit direct;
      direct = !hk_dv_cfg::sub_port_async[s] && hk_dv_cfg::sub_port_data_w[s] == hk_dv_cfg::data_w;
      if (direct && a < 0) a = s;
      if (!direct && b < 0) b = s;
    end
    if (a >= 0) targets.push_back(a);
    if (b >= 0 && !big) targets.push_back(b);
  endfunction

  // Masks: region k, page base + k: k < NUM_MGR clears manager k's read bit, NUM_MGR <= k <
  // 2 NUM_MGR clears manager k - NUM_MGR's write bit (as many as there are regions; the rest
  // in further rounds).
  task masks(int unsigned s);
    int unsigned nr;
    int unsigned total;
    nr = hk_dv_cfg::fw_regions;
    total = 2 * hk_dv_cfg::num_mgr;
    for (int unsigned k0 = 0; k0 < total; k0 += nr) begin
      hk_fw_table t;
      t = empty_table(1'b1);
      for (int unsigned k = k0; k < k0 + nr && k < total; k++) begin
        bit [31:0] pg;
        bit [15:0] rm;
        bit [15:0] wm;
        pg = page_of(page_addr(s, 16 + k));
        rm = all_mgrs();
        wm = all_mgrs();
        if (k < hk_dv_cfg::num_mgr) rm[k] = 1'b0;
        else wm[k-hk_dv_cfg::num_mgr] = 1'b0;
        set_region(t, k - k0, pg, pg, rm, wm, ADM_ALL);
      end
      load_table(s, t);
      for (int unsigned mm = 0; mm < hk_dv_cfg::num_mgr; mm++) begin
        automatic int unsigned m = mm;
        automatic int unsigned kk0 = k0;
        fork
          begin
            for (int unsigned k = kk0; k < kk0 + nr && k < total; k++) begin
              bit [63:0] a;
              a = page_addr(s, 16 + k, 64 * m);
              expect_verdict(txn(m, 1'b0, a, 3'($urandom), 8'(urange(0, 3))), k == m, $sformatf(
                             "mask test, sub %0d page %0d", s, k));
              expect_verdict(txn(m, 1'b1, a, 3'($urandom), 8'(urange(0, 3))),
                             k == hk_dv_cfg::num_mgr + m, $sformatf(
                             "mask test, sub %0d page %0d", s, k));
            end
          end
        join_none
      end
      wait fork;
      drain();
    end
  endtask

  // The admission bit that AxPROT value prot needs, for each of the three fields.
  static function bit needs_adm(bit [2:0] prot, int unsigned b);
    case (b)
      hk_fw_table::ADM_SECURE: return !prot[1];
      hk_fw_table::ADM_NONSECURE: return prot[1];
      hk_fw_table::ADM_PRIV: return prot[0];
      hk_fw_table::ADM_UNPRIV: return !prot[0];
      hk_fw_table::ADM_DATA: return !prot[2];
      default: return prot[2];
    endcase
  endfunction

  task prot_bits(int unsigned s);
    int unsigned nr;
    nr = hk_dv_cfg::fw_regions;
    for (int unsigned b0 = 0; b0 < 6; b0 += nr) begin
      hk_fw_table t;
      t = empty_table(1'b1);
      for (int unsigned b = b0; b < b0 + nr && b < 6; b++) begin
        bit [31:0] pg;
        bit [ 5:0] adm;
        pg = page_of(page_addr(s, 40 + b));
        adm = ADM_ALL;
        adm[b] = 1'b0;
        set_region(t, b - b0, pg, pg, all_mgrs(), all_mgrs(), adm);
      end
      load_table(s, t);
      for (int unsigned b = b0; b < b0 + nr && b < 6; b++) begin
        for (int unsigned p = 0; p < 8; p++) begin
          int unsigned m;
          m = $urandom % hk_dv_cfg::num_mgr;
          expect_verdict(txn(m, 1'b0, page_addr(s, 40 + b, 8 * p), 3'(p)), needs_adm(3'(p), b),
                         $sformatf("AxPROT test, sub %0d admission bit %0d, prot %0d", s, b, p));
          expect_verdict(txn(m, 1'b1, page_addr(s, 40 + b, 8 * p), 3'(p)), needs_adm(3'(p), b),
                         $sformatf("AxPROT test, sub %0d admission bit %0d, prot %0d", s, b, p));
        end
      end
      drain();
    end
  endtask

  // Request kinds against write-only (page 60), read-only (61) and read-write (62) regions.
  task kinds(int unsigned s);
    hk_fw_table t;
    bit [5:0] atops[4] = '{6'b010000, 6'b100000, 6'b110000, 6'b110001};
    bit need_rd[4] = '{1'b0, 1'b1, 1'b1, 1'b1};
    int unsigned nreg;
    t = empty_table(1'b1);
    nreg = (hk_dv_cfg::fw_regions < 3) ? hk_dv_cfg::fw_regions : 3;
    for (int unsigned k = 0; k < nreg; k++) begin
      bit [31:0] pg;
      pg = page_of(page_addr(s, 60 + k));
      set_region(t, k, pg, pg, (k == 0) ? 16'd0 : all_mgrs(), (k == 1) ? 16'd0 : all_mgrs(),
                 ADM_ALL);
    end
    load_table(s, t);
    for (int unsigned k = 0; k < nreg; k++) begin
      bit rd_ok;
      bit wr_ok;
      int unsigned m;
      rd_ok = k != 0;
      wr_ok = k != 1;
      m = $urandom % hk_dv_cfg::num_mgr;
      expect_verdict(txn(m, 1'b0, page_addr(s, 60 + k), 3'b000), !rd_ok, "kind test: read");
      expect_verdict(txn(m, 1'b1, page_addr(s, 60 + k), 3'b000), !wr_ok, "kind test: write");
      foreach (atops[i]) begin
        // Each atomic with an ID of its own (an atomic's ID is unique among outstanding ones).
        expect_verdict(atomic_txn(m, page_addr(s, 60 + k, 64 * i), atops[i], 3'b000, 16'(i + 1)),
                       !wr_ok || (need_rd[i] && !rd_ok), $sformatf(
                       "kind test: AWATOP 0x%0h", atops[i]));
      end
      // Exclusive pair.
      begin
        hk_axi_txn r;
        hk_axi_txn w;
        r = txn(m, 1'b0, page_addr(s, 60 + k, 512), 3'b000, 0, 3);
        r.lock = 1'b1;
        expect_verdict(r, !rd_ok, "kind test: exclusive read");
        w = txn(m, 1'b1, page_addr(s, 60 + k, 512), 3'b000, 0, 3);
        w.lock = 1'b1;
        expect_verdict(w, !wr_ok, "kind test: exclusive write");
      end
    end
    drain();
  endtask

  task drain();
    int unsigned n;
    prog.drain_log(n, drain_max);
    prog.clear(1'b1, 1'b1);
  endtask

  virtual task body();
    pick_targets();
    foreach (targets[i]) begin
      $display("HK_INFO %s: subordinate %0d", name, targets[i]);
      masks(targets[i]);
      prot_bits(targets[i]);
      kinds(targets[i]);
      load_table(targets[i], empty_table(1'b1));
    end
  endtask
endclass
