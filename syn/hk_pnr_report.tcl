# Hickory-AXI: make pnr's report of one laid-out unit, run by OpenROAD through the flow's `run`
# target on the final database (6_final.odb, 6_final.sdc, 6_final.spef). Prints HK_PNR lines:
# cells (standard cells without fill, tap and decap cells), macros, area and utilisation,
# signal nets and routed nets, the router's DRC violations (5_route_drc.rpt), the worst setup
# and hold slack per clock at the slow (WC) and fast (BC) corners, and the fabric clock's
# achieved frequency (1 / (period - worst WC setup slack)). Ends with "HK_PNR <unit> PASS", or
# FAIL with the reasons, and exits 1 on a missing file, a unit without the fabric clock (every
# unit has a fabric-side clock pin), a clock without a setup or hold figure at either corner, an
# unrouted net, a DRC violation or negative slack.
source $::env(SCRIPTS_DIR)/load.tcl
set hk_name $::env(DESIGN_NAME)
set hk_fail {}
proc hk_log {msg} { puts "HK_PNR $::hk_name $msg" }

foreach f {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file exists $::env(RESULTS_DIR)/$f]} {
    hk_log "FAIL missing $f"
    exit 1
  }
}
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set n_cells 0
set n_macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set m [$master getName]
  if {[string match fake* $m]} { incr n_macros; continue }
  if {[regexp {^(FILLER|TAPCELL|DECAP)} $m]} { continue }
  incr n_cells
}
hk_log "cells $n_cells"
hk_log "macros $n_macros"
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_um2 [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set area [rsz::design_area]
hk_log [format "area %.1f um2 utilisation %.1f %%" [expr {$area * 1e12}] \
  [expr {100.0 * $area * 1e12 / $core_um2}]]

set n_sig 0
set n_routed 0
foreach net [$block getNets] {
  if {[$net getSigType] != "SIGNAL"} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr n_sig
  if {[$net getWire] != "NULL"} { incr n_routed }
}
hk_log "nets $n_sig routed $n_routed"
if {$n_routed != $n_sig} { lappend hk_fail "[expr {$n_sig - $n_routed}] nets not routed" }

set drc_rpt $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_rpt]} {
  lappend hk_fail "missing 5_route_drc.rpt"
} else {
  set fh [open $drc_rpt r]
  set n_drc [regexp -all -line {^\s*violation type:} [read $fh]]
  close $fh
  hk_log "drc $n_drc"
  if {$n_drc > 0} { lappend hk_fail "$n_drc DRC violations" }
}

# Worst slack per clock (the endpoint's clock) and corner, setup (max) and hold (min).
set fab_period {}
set hk_clk_names {}
foreach clk [all_clocks] {
  lappend hk_clk_names [get_property $clk name]
  if {[get_property $clk name] == "fab"} { set fab_period [get_property $clk period] }
}
if {$fab_period == {}} { lappend hk_fail "no fabric clock (fab)" }
set fab_setup {}
foreach scene {WC BC} {
  foreach {kind delay} {setup max hold min} {
    set worst [dict create]
    foreach path [find_timing_paths -scenes $scene -path_delay $delay -group_path_count 1 \
        -endpoint_path_count 1] {
      set clk unclocked
      catch { set clk [get_property [get_property $path endpoint_clock] name] }
      set s [get_property $path slack]
      if {![dict exists $worst $clk] || $s < [dict get $worst $clk]} { dict set worst $clk $s }
    }
    foreach clk $hk_clk_names {
      if {![dict exists $worst $clk]} { lappend hk_fail "no $kind path at $scene on $clk" }
    }
    dict for {clk s} $worst {
      hk_log [format "%s %s %s %.1f ps" $kind $scene $clk $s]
      if {$s < 0} { lappend hk_fail "negative $kind slack at $scene on $clk" }
      if {$kind == "setup" && $scene == "WC" && $clk == "fab"} { set fab_setup $s }
    }
  }
}
if {$fab_period != {} && $fab_setup != {}} {
  hk_log [format "fmax fab %.0f MHz" [expr {1.0e6 / ($fab_period - $fab_setup)}]]
} elseif {$fab_period != {}} {
  lappend hk_fail "no setup path on the fabric clock at WC"
}

if {[llength $hk_fail] == 0} {
  hk_log "PASS"
} else {
  foreach f $hk_fail { hk_log "FAIL $f" }
  exit 1
}
