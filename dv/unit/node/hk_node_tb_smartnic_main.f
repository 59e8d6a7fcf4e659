-f rtl/hk_smartnic_main.f
+incdir+.
dv/unit/node/hk_node_if.sv
dv/unit/node/hk_node_pkg.sv
dv/unit/node/hk_node_bind.sv
dv/unit/node/hk_node_lat_chk.sv
dv/unit/node/hk_node_tb.sv
