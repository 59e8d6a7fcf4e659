// Hickory-AXI testbench: the configuration as the testbench sees it.
// Every member is static: the testbench top fills them in at time 0 from rtl/include/hk_cfg.vh
// (the configuration define comes from the file list), before any test object is built, and
// every class reads them as hk_dv_cfg::<name>. The top also hands over the virtual interfaces,
// keeps the cycle counter, samples irq and runs the reset controller that tests drive through
// reset_req.
class hk_dv_cfg;
  // Ports and fabric managers: up to 8 manager ports plus the debug manager (fabric manager
  // NUM_MGR, the architecture specification's "Fabric managers"), up to 8 subordinate ports.
  localparam int unsigned MAX_PORTS = 9;
  localparam int unsigned MAX_RULES = 16;

  // Configuration name: "bringup_min" or "smartnic_main".
  static string cfg_name;

  // Numbers of ports and widths (architecture specification, "Configurations").
  static int unsigned num_mgr;
  static int unsigned num_sub;
  static int unsigned addr_w;
  static int unsigned data_w;  // fabric data width
  static int unsigned user_w;
  static int unsigned mgr_id_w;  // AXI ID width at the manager ports
  static int unsigned rid_w;  // remapped ID width
  // Fabric managers (architecture specification, "Fabric managers"): the manager ports 0 to
  // num_mgr - 1 and the debug manager, fabric manager dbg_idx = num_mgr; num_fmgr = num_mgr + 1.
  // The manager index field of the fabric ID (mgr_idx_w bits) names a fabric manager.
  static int unsigned num_fmgr;
  static int unsigned dbg_idx;
  static int unsigned mgr_idx_w;
  static int unsigned sub_idx_w;
  static int unsigned fid_w;  // AXI ID width at the subordinate ports
  static int unsigned max_out_rd;  // outstanding reads per manager
  static int unsigned max_out_wr;  // outstanding writes per manager
  static int unsigned w_order_depth;
  static int unsigned wgate_depth;  // write-burst gate FIFO behind an upsizer, fabric beats
  static int unsigned derr_log_depth;
  static int unsigned arb_slots;  // slots of each arbiter frame table (ARB_SLOTS)
  static int unsigned mgr_port_data_w[MAX_PORTS];
  static int unsigned sub_port_data_w[MAX_PORTS];
  static bit mgr_port_async[MAX_PORTS];
  static bit sub_port_async[MAX_PORTS];
  static bit [4:0] mgr_slice;  // {R, AR, B, W, AW}, 1 = full register slice
  static bit [4:0] sub_slice;
  // Exclusive accesses and atomics (architecture specification, "Configurations"): per
  // subordinate, 1 when the subordinate has its own exclusive monitor / executes AWATOP itself;
  // exclusive monitors per subordinate without native exclusives. fabric_exatom is 1 when the
  // top level contains the exclusive monitor and the atomic engine in front of the subordinates
  // that lack them; while it is 0 exclusives and atomics pass to every subordinate unchanged.
  static bit sub_native_excl[MAX_PORTS];
  static bit sub_native_atomic[MAX_PORTS];
  // 1 where the subordinate does not support exclusives (HK_SUB_EXCL_NONE): no monitor in its
  // node; an exclusive is passed on as a normal access and gets OKAY (subordinate node page).
  static bit sub_excl_none[MAX_PORTS];
  static int unsigned excl_monitors;
  static bit fabric_exatom;
  // Firewall and fault log (firewall and fault log page): regions per subordinate, fault-log
  // FIFO entries; has_fw is 1 when the top level has a firewall in every subordinate node and
  // the fault log in the register block.
  static int unsigned fw_regions;
  static bit fw_reset_allow;  // the firewall's table at reset allows everything (DEFAULT_ALLOW)
  static int unsigned fault_log_depth;
  static bit has_fw;

  // Address map: rule k matches when (addr & rule_mask[k]) == rule_base[k].
  static int unsigned num_rules;
  static bit [63:0] rule_base[MAX_RULES];
  static bit [63:0] rule_mask[MAX_RULES];
  static int unsigned rule_sub[MAX_RULES];
  static bit [3:0] rule_region[MAX_RULES];

  // Virtual interfaces, set by the testbench top's per-port generate blocks.
  static virtual hk_axi_if mgr_vif[MAX_PORTS];
  static virtual hk_axi_if sub_vif[MAX_PORTS];
  static virtual hk_apb_if apb_vif;
  // The debug manager's AXI wires towards its manager node (the dbm_* wires of hk_xbar), observed
  // only: every field is driven from the design.
  static virtual hk_axi_if dbm_vif;
  // Fabric-internal observation points of the performance monitor and the trace.
  static virtual hk_obs_if obs_vif;
  // Trigger pulses into the trace (bit 0 fault, bit 1 performance-counter threshold): the test
  // sets a bit, the testbench top drives a one-cycle pulse on that trigger input of the trace
  // (standing in for a producer that the top level does not connect yet) and clears the bit.
  static bit [1:0] trig_pulse_req;
  // 1 when the testbench top can drive the trigger inputs.
  static bit trig_drive_ok;

  // Run control: test name and seed (+HK_TEST, +HK_SEED), watchdog limit in aclk cycles.
  static string test_name;
  static int unsigned seed;
  static longint unsigned max_cycles;

  // Cycle counter: number of aclk rising edges before the current one. The top updates it on
  // the falling edge, so every reader at a rising edge sees the same value.
  static longint unsigned cycle_q;
  // irq output of the block, sampled by the top on every aclk edge.
  static bit irq_q;
  // Reset controller: while reset_req is 1 the top drives every reset (aresetn, presetn and the
  // per-port resets) low; assertion and release happen at a falling edge of aclk. It starts
  // asserted; the test base releases it.
  static bit reset_req = 1'b1;
  // Per-port reset requests, added to reset_req for that port's mgr_aresetn / sub_aresetn only.
  static bit mgr_reset_req[MAX_PORTS];
  static bit sub_reset_req[MAX_PORTS];
  // One-sided requests, added to reset_req: aresetn alone (the per-port resets and presetn stay
  // high), presetn alone.
  static bit fabric_reset_req;
  static bit apb_reset_req;
  // 1 while every reset output of the controller is high (out of reset).
  static bit reset_done_q;
  // Per subordinate, from the request crossbar's W-order observer (hk_w_order_obs): cycles in
  // which the W-order FIFO was full while another granted AW waited, and the highest occupancy.
  static longint unsigned w_order_full_wait[MAX_PORTS];
  static int unsigned w_order_max[MAX_PORTS];

  static function longint unsigned cycle();
    return cycle_q;
  endfunction

  static function bit irq();
    return irq_q;
  endfunction

  // Bytes per data beat of manager port m / subordinate port s.
  static function int unsigned mgr_bytes(int unsigned m);
    return mgr_port_data_w[m] / 8;
  endfunction

  static function int unsigned sub_bytes(int unsigned s);
    return sub_port_data_w[s] / 8;
  endfunction

  // Manager port m has a write-burst gate (width conversion page, "Write-burst gate"): it sits
  // behind the upsizer of a manager port narrower than the fabric.
  static function bit mgr_wgate(int unsigned m);
    return m < num_mgr && mgr_port_data_w[m] < data_w;
  endfunction

  // Address mask of addr_w bits.
  static function bit [63:0] addr_mask();
    return (addr_w >= 64) ? '1 : ((64'd1 << addr_w) - 64'd1);
  endfunction

  // Size in bytes of the region of rule k (the mask's complement within addr_w bits, plus one).
  static function bit [63:0] rule_size(int unsigned k);
    return ((~rule_mask[k]) & addr_mask()) + 64'd1;
  endfunction

  // Stimulus helpers on the address map as the configuration states it. They choose addresses;
  // they predict nothing (the reference model decides where a request goes).
  static function bit in_any_rule(bit [63:0] addr);
    for (int unsigned k = 0; k < num_rules; k++) begin
      if ((addr & rule_mask[k]) == rule_base[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // First rule that names subordinate s, or -1.
  static function int rule_of_sub(int unsigned s);
    for (int unsigned k = 0; k < num_rules; k++) begin
      if (rule_sub[k] == s) return int'(k);
    end
    return -1;
  endfunction

  static function string sprint();
    string s;
    s = $sformatf(
        "config %s: %0d managers, %0d subordinates, ADDR_W %0d, DATA_W %0d",
        cfg_name,
        num_mgr,
        num_sub,
        addr_w,
        data_w
    );
    s = {
      s,
      $sformatf(
          ", MGR_ID_W %0d, RID_W %0d, FID_W %0d, outstanding %0d/%0d",
          mgr_id_w,
          rid_w,
          fid_w,
          max_out_rd,
          max_out_wr
      )
    };
    for (int unsigned k = 0; k < num_rules; k++) begin
      s = {
        s,
        $sformatf(
            "\n  rule %0d: base 0x%0h mask 0x%0h -> subordinate %0d region %0d",
            k,
            rule_base[k],
            rule_mask[k],
            rule_sub[k],
            rule_region[k]
        )
      };
    end
    return s;
  endfunction
endclass
