# Hickory-AXI: constraints for one unit synthesized alone (make synth-unit): its clock clk_i at
# the fabric clock's 500 MHz, maximum input and output delays of 30% of the period on every
# other port (a fixed share for the neighbour, for ranking units: the layout's boundary budgets
# are make pnr's), minimum delays of 0 (as in syn/hk_xbar.sdc: no credit for the neighbour's
# clock-to-Q on an input, a hold requirement at the edge on an output), the clock uncertainty
# of syn/hk_xbar.sdc, no timed path from the reset (released synchronously by the caller's
# reset synchronizer). Units: ps.
set hk_period 2000
set hk_io [expr {$hk_period * 0.3}]
create_clock -name clk -period $hk_period [get_ports clk_i]
set_clock_uncertainty -setup [expr {$hk_period * 0.05}] [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]
set hk_in [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $hk_io -clock clk $hk_in
set_input_delay -min 0 -clock clk $hk_in
set_output_delay -max $hk_io -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]
