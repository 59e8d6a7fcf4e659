// Hickory-AXI test excl_monitor_replace: more exclusive readers than monitors at a subordinate
// served by the crossbar's exclusive monitor (HK_EXCL_MONITORS monitors; replacement per the
// exclusive monitor's unit page: re-arm the key's own monitor, else the lowest free one, else
// round robin). Phase 1, per subordinate without native exclusives: HK_EXCL_MONITORS + 2 keys
// {manager, ID} read exclusively one after the other, each its own 128-byte block; then each
// writes exclusively in the same order. Expected: the first two keys lost their monitors (OKAY,
// not performed), the others succeed (EXOKAY). Phase 2: 60 random steps over those keys and
// blocks (exclusive reads, exclusive writes of each key's last read, normal writes into the
// blocks), checked by the model's monitor slots. Needs the exclusive monitor in the top level.
// Subordinates without exclusive support (HK_SUB_EXCL_NONE) are skipped: no monitor, OKAY.
class hk_test_excl_monitor_replace extends hk_test_exatom_base;
  function new();
    super.new("excl_monitor_replace");
    max_cycles = 300_000;
  endfunction

  function int unsigned key_mgr(int unsigned k);
    return k % hk_dv_cfg::num_mgr;
  endfunction

  function bit [15:0] key_id(int unsigned k);
    return 16'(1 + k / hk_dv_cfg::num_mgr);
  endfunction

  task phase1(int unsigned s, bit [63:0] base, int unsigned nk);
    hk_axi_txn rd [$];
    hk_axi_txn wr;
    for (int unsigned k = 0; k < nk; k++) begin
      rd.push_back(excl_read_at(key_mgr(k), base + 64'(128 * k), key_id(k), 3, 1));
      send_wait(rd[k]);
    end
    for (int unsigned k = 0; k < nk; k++) begin
      bit [1:0] x;
      wr = excl_write_for(rd[k]);
      send_wait(wr);
      x = (k < 2) ? hk_axi_txn::RESP_OKAY : hk_axi_txn::RESP_EXOKAY;
      if (wr.bresp != x)
        error($sformatf(
              {
                "subordinate %0d, key %0d of %0d (manager %0d ID %0d): exclusive write %s,",
                " expected %s"
              },
              s,
              k,
              nk,
              key_mgr(
                  k
              ),
              key_id(
                  k
              ),
              hk_axi_txn::resp_name(
                  wr.bresp
              ),
              hk_axi_txn::resp_name(
                  x
              )
              ));
    end
  endtask

  task phase2(int unsigned s, bit [63:0] base, int unsigned nk);
    hk_axi_txn   last[int unsigned];
    hk_axi_txn   t;
    int unsigned k;
    int unsigned blk;
    for (int unsigned i = 0; i < 60; i++) begin
      k   = $urandom % nk;
      blk = $urandom % (nk / 2 + 1);
      case ($urandom % 3)
        0: begin
          t = excl_read_at(key_mgr(k), base + 64'(128 * blk), key_id(k), 3, 1);
          send_wait(t);
          last[k] = t;
        end
        1:
        if (last.exists(k)) begin
          t = excl_write_for(last[k]);
          send_wait(t);
        end
        default: begin
          t = plain_write(key_mgr(k), base + 64'(128 * blk));
          send_wait(t);
        end
      endcase
    end
  endtask

  virtual task body();
    int unsigned nk;
    bit [63:0] base;
    int k;
    if (!need_fabric_units()) return;
    nk = hk_dv_cfg::excl_monitors + 2;
    if (nk > hk_dv_cfg::num_mgr * (atom_id_lo() - 1)) nk = hk_dv_cfg::num_mgr * (atom_id_lo() - 1);
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      if (hk_dv_cfg::sub_native_excl[s]) continue;
      // A subordinate without exclusive support has no monitor: an exclusive gets OKAY.
      if (hk_dv_cfg::sub_excl_none[s]) continue;
      k = hk_dv_cfg::rule_of_sub(s);
      base = hk_dv_cfg::rule_base[k] + 64'h2000;
      phase1(s, base, nk);
      phase2(s, base, nk);
    end
  endtask

  virtual function void report();
    report_exatom();
  endfunction
endclass
