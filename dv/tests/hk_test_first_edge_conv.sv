// Hickory-AXI test first_edge_conv: every manager port narrower than the fabric (an upsizer at
// the port: M5 and M7 in smartnic-main) presents a write and a read from the first edge after
// the fabric reset pin aresetn is released (hk_test_first_edge_base), with every checker on; all
// of them complete with the reference model's data. The converters' bound protocol checkers see
// the port's valids from E2 on, while the converter is still held by the synchronized fabric
// reset: they judge those valids against the reset pin (AMBA AXI, "Reset"). A configuration
// without such a port has no case for this test (bringup-min).
class hk_test_first_edge_conv extends hk_test_first_edge_base;
  function new();
    super.new("first_edge_conv");
    check_ready = 1'b0;
  endfunction

  virtual function bit choose_ports();
    bit any;
    any = 1'b0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      chosen[m] = hk_dv_cfg::mgr_port_data_w[m] < hk_dv_cfg::data_w;
      any |= chosen[m];
    end
    return any;
  endfunction
endclass
