// Hickory-AXI test addr_map: the address map at its edges.
// - The reference model's address map (hk_addr_map, typed from the architecture specification,
//   section "Address map") is compared rule by rule with the RTL's configuration include as the
//   testbench top read it (hk_dv_cfg): number of rules, address width, base, mask, subordinate
//   and region. A rule that differs fails the test.
// - Every manager reads and writes one byte at the first and the last byte of every rule's
//   region and at the first byte past it (the next region's first byte, or an unmapped address
//   that gets DECERR; none past the top of the address space), so that a decoder mask or compare
//   error at a region's end is caught whatever the random tests draw. The addresses come from
//   the specification's table; the scoreboard predicts each destination with the model's map.
class hk_test_addr_map extends hk_test_base;
  longint unsigned n_sent;

  function new();
    super.new("addr_map");
    max_cycles = 200_000;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  // The model's map against the include's.
  function void compare_maps();
    hk_addr_map am;
    am = env.model.amap;
    if (am.addr_w != hk_dv_cfg::addr_w)
      error($sformatf(
            "address width: the specification gives %0d, the configuration include %0d",
            am.addr_w,
            hk_dv_cfg::addr_w
            ));
    if (am.num_rules != hk_dv_cfg::num_rules)
      error($sformatf(
            "the specification gives %0d address rules, the configuration include %0d",
            am.num_rules,
            hk_dv_cfg::num_rules
            ));
    for (int unsigned k = 0; k < am.num_rules && k < hk_dv_cfg::num_rules; k++) begin
      if (am.base[k] != hk_dv_cfg::rule_base[k] || am.mask[k] != hk_dv_cfg::rule_mask[k] ||
          am.sub[k] != hk_dv_cfg::rule_sub[k] || am.region[k] != hk_dv_cfg::rule_region[k])
        error($sformatf(
              {
                "rule %0d: the specification gives base 0x%0h mask 0x%0h subordinate %0d region",
                " %0d, the configuration include base 0x%0h mask 0x%0h subordinate %0d region %0d"
              },
              k,
              am.base[k],
              am.mask[k],
              am.sub[k],
              am.region[k],
              hk_dv_cfg::rule_base[k],
              hk_dv_cfg::rule_mask[k],
              hk_dv_cfg::rule_sub[k],
              hk_dv_cfg::rule_region[k]
              ));
    end
    $display("HK_INFO %s: %0d rules compared with the configuration include", name, am.num_rules);
  endfunction

  // A one-byte read and a one-byte write of manager m at address a.
  function void touch(int unsigned m, bit [63:0] a, bit [15:0] id);
    hk_axi_txn t;
    t = new_txn(m, 1'b0, a, 2'b01, 8'd0, 3'd0, id);
    env.send(t);
    t = new_txn(m, 1'b1, a, 2'b01, 8'd0, 3'd0, id);
    env.send(t);
    n_sent += 2;
  endfunction

  virtual task body();
    hk_addr_map am;
    bit [63:0] top;
    compare_maps();
    am  = env.model.amap;
    top = (am.addr_w >= 64) ? '1 : ((64'd1 << am.addr_w) - 64'd1);
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      for (int unsigned k = 0; k < am.num_rules; k++) begin
        touch(m, am.base[k], 16'(k));
        touch(m, am.base[k] + am.size[k] - 64'd1, 16'(k));
        if (am.base[k] + am.size[k] - 64'd1 < top) touch(m, am.base[k] + am.size[k], 16'(k));
      end
      env.wait_idle(drain_cycles);
    end
    min_rd = n_sent / 2;
    min_wr = n_sent / 2;
    min_beats = n_sent;
  endtask
endclass
