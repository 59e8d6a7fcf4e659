# Hickory-AXI: the whole configuration's timing at the unit boundaries, for make pnr's budgets
# (syn/hk_pnr.sh runs it through the flow's `run` target in the hierarchical synthesis's work
# folder). Reads the hierarchical netlist 1_2_yosys.v, linked flat, with syn/hk_xbar.sdc at the
# slow corner (WC), and for every line of $HK_PNR_BUDGET_DIR/pins.txt (a unit pin and the
# top-level names of its net, syn/hk_pnr_budget.py map) writes timing.txt: the instance, the
# pin, "in" or "out" as seen from the unit (out when the net's driver is inside the unit), the
# worst arrival at the driver and the worst slack through it ("none" when the net has no
# arrival or no required time), "port" when a top-level port is on the net ("-" otherwise),
# the net's name, and the earliest arrival at the driver over both corners ("none" without).
# Pre-placement wires have no delay, so the driver's arrival is the boundary's. The top-level
# glue (instance "glue", syn/hk_pnr_glue.tcl) is the top level's own cells: a driver is inside
# it when it is in none of the units' instances. Fails on a pin whose net is not found.
source $::env(SCRIPTS_DIR)/load.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) { read_lef $lef }
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design hk_xbar
read_sdc $::env(HK_ROOT)/syn/hk_xbar.sdc
# The timing graph is built by the first timing report; pin properties need it.
report_wns
report_tns

set dir $::env(HK_PNR_BUDGET_DIR)
set in_f [open "$dir/pins.txt" r]
set pin_lines [split [string trim [read $in_f]] "\n"]
close $in_f
set out_f [open "$dir/timing.txt" w]

# The units' instance paths, for the glue's test of a driver inside it.
set unit_paths [lsearch -all -inline -not -exact \
  [lsort -unique [lmap line $pin_lines { lindex $line 0 }]] glue]
proc hk_inside {path drv_name} {
  if {$path != "glue"} { return [expr {[string first "$path/" $drv_name] == 0}] }
  foreach p $::unit_paths {
    if {[string first "$p/" $drv_name] == 0} { return 0 }
  }
  return 1
}

proc hk_net {name} {
  set n [get_nets -quiet $name]
  if {[llength $n] == 0} {
    set n [get_nets -quiet [string map {[ \\[ ] \\]} $name]]
  }
  return $n
}
proc hk_num {v} {
  if {$v == "" || [string match -nocase *inf* $v]} { return none }
  return [format %.1f $v]
}
# The earliest arrival at a pin over both corners (the fast corner's, in practice).
proc hk_arrival_min {pin} {
  set a none
  foreach v [list [get_property $pin arrival_min_rise] [get_property $pin arrival_min_fall]] {
    set v [hk_num $v]
    if {$v != "none" && ($a == "none" || $v < $a)} { set a $v }
  }
  return $a
}
proc hk_arrival {pin} {
  set a none
  foreach v [list [get_property $pin arrival_max_rise] [get_property $pin arrival_max_fall]] {
    set v [hk_num $v]
    if {$v != "none" && ($a == "none" || $v > $a)} { set a $v }
  }
  return $a
}

set n_lines 0
set missing {}
foreach line $pin_lines {
  set path [lindex $line 0]
  set pin [lindex $line 1]
  set names [lrange $line 2 end]
  incr n_lines
  if {$names == "const"} {
    puts $out_f "$path $pin in none none - const none"
    continue
  }
  set net {}
  foreach name $names {
    set net [hk_net $name]
    if {[llength $net] == 1} { break }
  }
  if {[llength $net] != 1} {
    lappend missing "$path/$pin"
    continue
  }
  set drv [get_pins -quiet -of_objects $net -filter "direction == output"]
  if {[llength $drv] == 1} {
    set dir_u [expr {[hk_inside $path [get_full_name $drv]] ? "out" : "in"}]
    set arr [hk_arrival $drv]
    set amin [hk_arrival_min $drv]
    set slack [hk_num [get_property $drv slack_max]]
  } else {
    # Driven by a top-level input port (or undriven): the arrival at a load pin.
    set port [get_ports -quiet -of_objects $net -filter "direction == input"]
    set loads [get_pins -quiet -of_objects $net -filter "direction == input"]
    set dir_u in
    if {[llength $port] == 1 && [llength $loads] > 0} {
      set arr [hk_arrival [lindex $loads 0]]
      set amin [hk_arrival_min [lindex $loads 0]]
      set slack [hk_num [get_property $port slack_max]]
    } else {
      set arr none
      set amin none
      set slack none
    }
  }
  set on_port [expr {[llength [get_ports -quiet -of_objects $net]] > 0 ? "port" : "-"}]
  puts $out_f "$path $pin $dir_u $arr $slack $on_port [get_full_name $net] $amin"
}
close $out_f
puts "hk_pnr_budget.tcl: $n_lines pins, [llength $missing] nets not found"
if {[llength $missing] > 0} {
  puts "hk_pnr_budget.tcl: FAILED: no net for [lrange $missing 0 19]"
  exit 1
}
