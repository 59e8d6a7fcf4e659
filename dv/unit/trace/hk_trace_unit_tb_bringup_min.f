// Hickory-AXI trace unit testbench, configuration bringup-min: the RTL, the interface, the test,
// the bound checkers and the top. Paths from the repository root.
-f rtl/hk_bringup_min.f
+incdir+.
dv/unit/trace/hk_trace_unit_if.sv
dv/unit/trace/hk_trace_unit_test.sv
dv/unit/trace/hk_trace_unit_bind.sv
dv/unit/trace/hk_trace_unit_tb.sv
