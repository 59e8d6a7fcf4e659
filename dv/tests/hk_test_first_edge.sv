// Hickory-AXI test first_edge: every manager port presents a write and a read from the first
// edge after the fabric reset pin aresetn is released (hk_test_first_edge_base), and all of them
// complete with the reference model's data; every ready output at the pins (mgr_awready,
// mgr_wready, mgr_arready, sub_bready, sub_rready) is checked low during reset and in the cycle
// after (integration guide, "Resets"). A ready that is high at E2 takes a request that the
// port's units, still held by the synchronized reset, cannot keep.
class hk_test_first_edge extends hk_test_first_edge_base;
  function new();
    super.new("first_edge");
    check_ready = 1'b1;
  endfunction

  virtual function bit choose_ports();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) chosen[m] = 1'b1;
    return hk_dv_cfg::num_mgr > 0;
  endfunction
endclass
