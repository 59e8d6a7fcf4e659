# Hickory-AXI: static timing of the synthesized netlist before placement, at the corner the
# configuration names (WC for `make synth`), run by OpenROAD through the flow's `run` target.
# Path classes: reg2reg (register to flop D pin), in2reg, reg2out, in2out, and recovery
# (register to a flop's asynchronous set or reset pin). The worst slack of a class is the
# minimum over every path group (clock pairs and the clock-crossing max-delay bounds alike),
# not the first group's. Resets are unbuffered until placement, so the recovery figure is
# printed for information only and judged by the layout flow. Fails (exit 1, after printing
# everything) when reg2reg, in2reg or reg2out has no path at all (a broken constraint or an
# empty netlist), when any setup endpoint has negative slack, or when an input pin reaches an
# output pin combinationally in the whole design (the port register slices promise that no such
# path exists; a unit synthesized alone may have one by design).
# Hold: the worst min-delay path of each class (reg2reg, in2reg, reg2out, in2out) and the count
# of hold endpoints with negative slack. Fails when reg2reg, in2reg or reg2out has no min-delay
# path (a port without a -min delay or an empty netlist). Negative hold slack is printed, not
# judged: before placement the clocks are ideal and no hold buffer exists yet; the layout flow
# repairs hold at the fast corner and make pnr judges it.
# Writes the HK_STA lines to $REPORTS_DIR/hk_sta.txt as well.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set hk_rpt $::env(REPORTS_DIR)/hk_sta.txt
set hk_f [open $hk_rpt w]
set hk_fail {}
proc hk_log {msg} {
  global hk_f
  puts $msg
  puts $hk_f $msg
}

set block [ord::get_db_block]
set n_inst 0
set macros {}
foreach inst [$block getInsts] {
  incr n_inst
  set m [[$inst getMaster] getName]
  if {[string match fake* $m]} { lappend macros "[$inst getName] $m" }
}
hk_log "HK_STA cells $n_inst"
hk_log "HK_STA macros [llength $macros]"
foreach m $macros { hk_log "HK_STA macro $m" }
report_design_area

set q_regs [all_registers]
set d_pins {}
set rst_pins {}
foreach pin [get_pins -of_objects $q_regs -filter "direction == input"] {
  set n [get_property $pin name]
  if {$n == "D"} { lappend d_pins $pin }
  if {$n == "RESETN" || $n == "SETN"} { lappend rst_pins $pin }
}
set in_pins [all_inputs -no_clocks]
set hk_classes [list \
  reg2reg [list -from $q_regs -to $d_pins] \
  in2reg [list -from $in_pins -to $d_pins] \
  reg2out [list -from $q_regs -to [all_outputs]] \
  in2out [list -from $in_pins -to [all_outputs]] \
  recovery [list -from $q_regs -to $rst_pins]]

# Worst path of a class: the minimum slack over the worst path of every group (setup: max, hold:
# min).
proc hk_worst {args} {
  return [hk_worst_of max {*}$args]
}
proc hk_worst_of {delay args} {
  set worst {}
  foreach path [find_timing_paths {*}$args -path_delay $delay -group_path_count 1 \
      -endpoint_path_count 1] {
    set s [get_property $path slack]
    if {$worst == {} || $s < [get_property $worst slack]} { set worst $path }
  }
  return $worst
}

set hk_worst_paths {}
foreach {name args} $hk_classes {
  if {$name == "recovery" && [llength $rst_pins] == 0} {
    hk_log "HK_STA worst recovery none"
    continue
  }
  set w [hk_worst {*}$args]
  if {$w == {}} {
    hk_log "HK_STA worst $name none"
    if {$name != "in2out" && $name != "recovery"} { lappend hk_fail "$name has no path" }
  } else {
    set s [get_property $w slack]
    set ep [get_full_name [get_property $w endpoint]]
    set sp [get_full_name [get_property $w startpoint]]
    hk_log [format "HK_STA worst %s %.1f from %s to %s" $name $s $sp $ep]
    lappend hk_worst_paths $name $args
    if {$name == "in2out" && $::env(DESIGN_NAME) == "hk_xbar"} {
      lappend hk_fail "an input pin reaches an output pin ($sp to $ep)"
    }
  }
}

# Worst slack per path group, for the report.
foreach path [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1] {
  set clk "unclocked"
  catch { set clk [get_property [get_property $path endpoint_clock] name] }
  hk_log [format "HK_STA group %s %.1f to %s" $clk [get_property $path slack] \
    [get_full_name [get_property $path endpoint]]]
}

set n_viol 0
foreach path [find_timing_paths -to [concat $d_pins [all_outputs]] -path_delay max \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0] {
  incr n_viol
}
hk_log "HK_STA failing_endpoints $n_viol"
if {$n_viol > 0} { lappend hk_fail "$n_viol setup endpoints with negative slack" }

# Hold (min-delay) paths per class.
set hk_hold_paths {}
foreach {name args} $hk_classes {
  if {$name == "recovery"} { continue }
  set w [hk_worst_of min {*}$args]
  if {$w == {}} {
    hk_log "HK_STA worst_hold $name none"
    if {$name != "in2out"} { lappend hk_fail "$name has no min-delay path" }
  } else {
    hk_log [format "HK_STA worst_hold %s %.1f from %s to %s" $name [get_property $w slack] \
      [get_full_name [get_property $w startpoint]] [get_full_name [get_property $w endpoint]]]
    lappend hk_hold_paths $name $args
  }
}
set n_hold_viol 0
foreach path [find_timing_paths -to [concat $d_pins [all_outputs]] -path_delay min \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0] {
  incr n_hold_viol
}
hk_log "HK_STA hold_failing_endpoints $n_hold_viol (before placement, not judged)"

foreach {name args} $hk_worst_paths {
  puts "---- worst $name paths"
  report_checks {*}$args -path_delay max -group_path_count 5 -endpoint_path_count 1 \
    -sort_by_slack -fields {fanout cap slew} -digits 1
}
foreach {name args} $hk_hold_paths {
  puts "---- worst $name hold paths"
  report_checks {*}$args -path_delay min -group_path_count 3 -endpoint_path_count 1 \
    -sort_by_slack -fields {fanout cap slew} -digits 1
}
foreach f $hk_fail { hk_log "HK_STA FAIL $f" }
close $hk_f
if {[llength $hk_fail] > 0} { exit 1 }
