# Hickory-AXI: constraints for one unit of a configuration laid out alone (make pnr, unit by
# unit). The clocks are the requirements' reference clocks: the fabric clock at 500 MHz on
# clk_i, aclk_i or fab_clk_i, the APB clock at 125 MHz on pclk_i, and an asynchronous port's
# clock on port_clk_i at the period HK_PNR_PORT_PERIOD (ps) that the unit list gives for that
# port. Every other port gets an input or output delay of 30 % of its clock's period (the
# neighbouring units' share, as in syn/hk_xbar.sdc). A unit with two clocks names the pins of
# its second clock by prefix (HK_PNR_SIDE2: "m_" or "s_", the converter's port side); its clock
# crossings get the bounds of syn/hk_cdc.sdc. Clock uncertainty as in syn/hk_xbar.sdc. Reset
# inputs are not timed as data (released by the caller's reset synchronizer; recovery and
# removal are checked inside the unit). Units: ps.
set hk_fab_period 2000
set hk_pclk_period 8000
set hk_io_fraction 0.3

set hk_clocks {}
foreach {port name period} [list clk_i fab $hk_fab_period aclk_i fab $hk_fab_period \
    fab_clk_i fab $hk_fab_period pclk_i pclk $hk_pclk_period \
    port_clk_i port $::env(HK_PNR_PORT_PERIOD)] {
  if {[llength [get_ports -quiet $port]] == 1} {
    create_clock -name $name -period $period [get_ports $port]
    lappend hk_clocks $name $port $period
  }
}
if {[llength $hk_clocks] == 0} {
  error "hk_pnr_unit.sdc: no clock port on $::env(DESIGN_NAME)"
}
set_clock_uncertainty -setup [expr {$hk_fab_period * 0.05}] [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

set hk_clk_ports {}
set hk_rst_ports {}
foreach {name port period} $hk_clocks { lappend hk_clk_ports [get_ports $port] }
foreach p [get_ports -quiet {*rst_ni *resetn_i}] { lappend hk_rst_ports $p }
set hk_data_in [delete_from_list [all_inputs] [concat $hk_clk_ports $hk_rst_ports]]
set hk_data_out [all_outputs]

# The first clock (in the order above) times every data pin; a second clock takes the pins of
# its side (HK_PNR_SIDE2) and the unit's clock crossings are bounded.
set hk_clk1 [lindex $hk_clocks 0]
set hk_per1 [lindex $hk_clocks 2]
if {[llength $hk_clocks] == 3} {
  set_input_delay [expr {$hk_per1 * $hk_io_fraction}] -clock $hk_clk1 $hk_data_in
  set_output_delay [expr {$hk_per1 * $hk_io_fraction}] -clock $hk_clk1 $hk_data_out
} elseif {[llength $hk_clocks] == 6} {
  set hk_clk2 [lindex $hk_clocks 3]
  set hk_per2 [lindex $hk_clocks 5]
  set side2 $::env(HK_PNR_SIDE2)
  set in2 [get_ports -quiet "${side2}*"]
  set in1 [delete_from_list $hk_data_in $in2]
  set out1 [delete_from_list $hk_data_out $in2]
  set in2 [delete_from_list $hk_data_in $in1]
  set out2 [delete_from_list $hk_data_out $out1]
  if {[llength $in2] == 0 || [llength $out2] == 0} {
    error "hk_pnr_unit.sdc: no pin of prefix $side2 on $::env(DESIGN_NAME)"
  }
  set_input_delay [expr {$hk_per1 * $hk_io_fraction}] -clock $hk_clk1 $in1
  set_output_delay [expr {$hk_per1 * $hk_io_fraction}] -clock $hk_clk1 $out1
  set_input_delay [expr {$hk_per2 * $hk_io_fraction}] -clock $hk_clk2 $in2
  set_output_delay [expr {$hk_per2 * $hk_io_fraction}] -clock $hk_clk2 $out2
  source $::env(HK_ROOT)/syn/hk_cdc.sdc
  switch $::env(HK_PNR_CDC) {
    apb { hk_cdc_apb "" $hk_clk2 $hk_clk1 }
    axi_sub { hk_cdc_axi "g_cdc.u_cdc." $hk_clk1 $hk_clk2 }
    axi_mgr { hk_cdc_axi "g_cdc.u_cdc." $hk_clk2 $hk_clk1 }
    default { error "hk_pnr_unit.sdc: two clocks but HK_PNR_CDC is $::env(HK_PNR_CDC)" }
  }
} else {
  error "hk_pnr_unit.sdc: more than two clocks on $::env(DESIGN_NAME)"
}
set_false_path -from $hk_rst_ports
