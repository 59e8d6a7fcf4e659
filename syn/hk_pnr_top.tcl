# Hickory-AXI: make pnr's timing of the assembled design (syn/hk_pnr.sh runs it through the
# flow's `run` target once every unit has passed). Reads the Liberty views of both corners (WC
# and BC) as the flow's scripts do, every laid-out unit's routed netlist
# (HK_PNR_WORK/u/<unit>/results/asap7/<unit>/base/6_final.v), the assembled top level
# HK_PNR_WORK/units/hk_xbar_top.v (syn/hk_pnr_glue.tcl: one instance per unit, of its laid-out
# module, and the glue), links hk_xbar with its hierarchy, reads syn/hk_xbar.sdc, annotates each
# instance with its unit's extracted parasitics (6_final.spef, read_spef -path per instance, so
# a unit laid out once for several instances is annotated on each) and propagates the clocks.
# Not modelled: the top level itself is not laid out, so the wires between the units and
# between units and ports have no parasitics (a driver sees only its loads' pin capacitance, no
# wire delay), and the clocks reach every unit's clock pins at the same time (no top-level clock
# tree: the skew between units is the difference of their own insertion delays). Nor, in this
# OpenROAD, the parasitics of a unit's port nets (from its port to the port buffer the flow
# placed next to it): read_spef -path annotates the nets inside an instance, but a net that
# crosses the instance's boundary is timed as the top-level net and stays unannotated. The
# annotation is checked: every unannotated driver or load must be on a unit's port net (or be
# a top-level port, or drive nothing); any other, a net inside a unit, fails the check.
# Prints HK_PNR top lines: per corner and clock the worst setup and hold slack, its path (start
# and end point) and the count of failing endpoints, and the worst setup and hold path through
# a unit boundary (a pin of a unit or glue instance). Ends with "HK_PNR top PASS", or FAIL with
# the reasons, and exits 1 on a missing netlist or parasitics file, a pin inside a unit without
# parasitics, a clock without a setup or hold figure at either corner, or negative slack.
source $::env(SCRIPTS_DIR)/load.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
set hk_fail {}
proc hk_log {msg} { puts "HK_PNR top $msg" }
proc hk_lines {file} {
  set f [open $file r]
  set lines [split [string trim [read $f]] "\n"]
  close $f
  return $lines
}

set w $::env(HK_PNR_WORK)
set missing 0
foreach f [list $w/units.txt $w/units_all.txt $w/units/hk_xbar_top.v] {
  if {![file exists $f]} {
    hk_log "FAIL missing $f"
    set missing 1
  }
}
if {$missing} { exit 1 }
set units [lmap line [hk_lines $w/units.txt] { lindex $line 0 }]
set insts [hk_lines $w/units_all.txt]
foreach u $units {
  set base $w/u/$u/results/asap7/$u/base
  foreach ext {v spef} {
    if {![file exists $base/6_final.$ext]} {
      hk_log "FAIL missing $base/6_final.$ext"
      set missing 1
    }
  }
}
if {$missing} { exit 1 }

read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) { read_lef $lef }
foreach u $units { read_verilog $w/u/$u/results/asap7/$u/base/6_final.v }
read_verilog $w/units/hk_xbar_top.v
link_design -hier hk_xbar
read_sdc $::env(HK_ROOT)/syn/hk_xbar.sdc
foreach line $insts {
  lassign $line u path
  read_spef -path $path $w/u/$u/results/asap7/$u/base/6_final.spef
}
set_propagated_clock [all_clocks]
hk_log "units [llength $units] instances [llength $insts]"
hk_log "top-level nets without parasitics [llength [get_nets *]]"

# The annotation: report_parasitic_annotation's unannotated drivers (one leading space) and the
# unannotated loads of partially annotated drivers (two). Each must be on a unit's port net
# (the net's own name, after its last '/', is a port of the unit or joined to one by an assign
# in its netlist), a top-level port or unconnected; any other is inside a unit.
set port_nets [dict create]
foreach u $units {
  set f [open $w/u/$u/results/asap7/$u/base/6_final.v r]
  set text [read $f]
  close $f
  set names [dict create]
  set decl {^\s*(?:input|output|inout)\s*(?:\[[^]]*\])?\s*(\S+)\s*;}
  foreach {- n} [regexp -all -inline -line $decl $text] {
    dict set names [string trimleft $n \\] 1
  }
  foreach {- a b} [regexp -all -inline -line {^\s*assign\s+(\S+)\s*=\s*(\S+)\s*;} $text] {
    foreach n [list $a $b] { dict set names [regsub {\[\d+\]$} [string trimleft $n \\] {}] 1 }
  }
  dict set port_nets $u $names
}
set unit_of_inst [dict create]
foreach line $insts { dict set unit_of_inst [lindex $line 1] [lindex $line 0] }
proc hk_on_port_net {name} {
  set parts [split $name /]
  if {[llength $parts] < 2} { return 1 }
  set pin [sta::find_pin $name]
  if {$pin == "NULL"} { return 0 }
  set net [get_nets -quiet -of_objects $pin]
  if {$net == {} || $net == "NULL"} { return 1 }
  set inst [lindex $parts 0]
  if {![dict exists $::unit_of_inst $inst]} { return 0 }
  set local [regsub {\[\d+\]$} [lindex [split [get_full_name $net] /] end] {}]
  return [dict exists $::port_nets [dict get $::unit_of_inst $inst] $local]
}
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set ann [sta::redirect_string_end]
set n_port 0
set inside {}
set section ""
foreach line [split $ann "\n"] {
  if {[regexp {^Found \d+ unannotated} $line]} { set section drivers; continue }
  if {[regexp {^Found \d+ partially} $line]} { set section loads; continue }
  if {($section == "drivers" && [regexp {^ (\S+)$} $line -> name]) ||
      ($section == "loads" && [regexp {^  (\S+)$} $line -> name])} {
    if {[hk_on_port_net $name]} { incr n_port } else { lappend inside $name }
  }
}
if {$section != "loads"} { lappend hk_fail "report_parasitic_annotation not understood" }
hk_log "unannotated pins on unit port nets or top-level ports $n_port, inside units\
  [llength $inside]"
if {[llength $inside] > 0} {
  lappend hk_fail "[llength $inside] pins inside units without parasitics, e.g.\
    [lrange $inside 0 2]"
}

proc hk_name {pin} { return [get_full_name $pin] }
# A path's start point (and its clock) and end point; an end point at an asynchronous set or
# reset pin is a recovery (setup) or removal (hold) check.
proc hk_path_text {path} {
  set sc unclocked
  catch { set sc [get_property [get_property $path startpoint_clock] name] }
  set end [hk_name [get_property $path endpoint]]
  set check [expr {[regexp {/(SETN|RESETN)$} $end] ? " (asynchronous pin)" : ""}]
  return "from [hk_name [get_property $path startpoint]] ($sc) to $end$check"
}

# Worst slack per clock (the endpoint's clock), scene and check, with its path, and the number
# of failing endpoints.
set clk_names [lmap c [all_clocks] { get_property $c name }]
foreach scene {WC BC} {
  foreach {kind delay} {setup max hold min} {
    set worst [dict create]
    foreach path [find_timing_paths -scenes $scene -path_delay $delay -group_path_count 1 \
        -endpoint_path_count 1] {
      set clk unclocked
      catch { set clk [get_property [get_property $path endpoint_clock] name] }
      set s [get_property $path slack]
      if {![dict exists $worst $clk] || $s < [lindex [dict get $worst $clk] 0]} {
        # The path's text now: the next find_timing_paths frees this path.
        dict set worst $clk [list $s [hk_path_text $path]]
      }
    }
    set failing [dict create]
    foreach path [find_timing_paths -scenes $scene -path_delay $delay -slack_max 0 \
        -group_path_count 100000000 -endpoint_path_count 1] {
      if {[get_property $path slack] >= 0} { continue }
      set clk unclocked
      catch { set clk [get_property [get_property $path endpoint_clock] name] }
      dict set failing $clk [hk_name [get_property $path endpoint]] 1
    }
    foreach clk $clk_names {
      if {![dict exists $worst $clk]} { lappend hk_fail "no $kind path at $scene on $clk" }
    }
    dict for {clk sp} $worst {
      lassign $sp s text
      set nf [expr {[dict exists $failing $clk] ? [dict size [dict get $failing $clk]] : 0}]
      hk_log [format "%s %s %s %.1f ps, %d failing endpoints, %s" $kind $scene $clk $s $nf $text]
      if {$s < 0} { lappend hk_fail "negative $kind slack at $scene on $clk ($nf endpoints)" }
    }
  }
}

# The worst paths through a unit boundary: through any pin of a unit or glue instance.
set bpins {}
foreach line $insts {
  set path [lindex $line 1]
  set bpins [concat $bpins [get_pins -quiet "[string map {[ \\[ ] \\]} $path]/*"]]
}
hk_log "unit boundary pins [llength $bpins]"
if {[llength $bpins] == 0} { lappend hk_fail "no unit boundary pin found" }
foreach scene {WC BC} {
  foreach {kind delay} {setup max hold min} {
    set best {}
    foreach path [find_timing_paths -scenes $scene -path_delay $delay -through $bpins \
        -group_path_count 1 -endpoint_path_count 1] {
      set s [get_property $path slack]
      if {$best == {} || $s < [lindex $best 0]} { set best [list $s [hk_path_text $path]] }
    }
    if {$best == {}} {
      lappend hk_fail "no $kind path through a unit boundary at $scene"
      continue
    }
    lassign $best s text
    hk_log [format "boundary %s %s %.1f ps, %s" $kind $scene $s $text]
  }
}

if {[llength $hk_fail] == 0} {
  hk_log "PASS"
} else {
  hk_log "FAIL [join $hk_fail {; }]"
  exit 1
}
