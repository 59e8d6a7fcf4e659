// Hickory-AXI testbench, configuration smartnic-main: the RTL, the interfaces, the testbench
// package, the bound checkers and the testbench top. Paths from the repository root.
-f rtl/hk_smartnic_main.f
+incdir+.
dv/agents/axi/hk_axi_if.sv
dv/agents/apb/hk_apb_if.sv
dv/tb/hk_obs_if.sv
dv/hk_dv_pkg.sv
dv/assertions/hk_bind.sv
dv/tb/hk_w_order_obs.sv
dv/tb/hk_tap_bind.sv
dv/tb/hk_tb_top.sv
