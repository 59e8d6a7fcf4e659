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
# wire delay). Nor, in this OpenROAD, the parasitics of a unit's port nets (from its port to the
# port buffer the flow placed next to it): read_spef -path annotates the nets inside an
# instance, but a net that crosses the instance's boundary is timed as the top-level net and
# stays unannotated. The annotation is checked: every unannotated driver or load must be on a
# unit's port net (or be a top-level port, or drive nothing); any other, a net inside a unit,
# fails the check.
# The top-level clock tree, which is not built, is modelled as one that balances the units:
# each unit's boundary constraints are relative to one register's clock pin of that unit (its
# -reference_pin per clock in the unit's 6_final.sdc), so the units assume a tree that gives
# every unit the same clock arrival at its reference pin. Without it every unit's clock pins
# see the clock at the same time and the skew between units is the difference of their own
# insertion delays (up to the whole insertion delay of the deepest unit). The model: for each clock
# and each instance with a register on it, the clock arrival at the instance's reference pin
# (the pin in its unit's 6_final.sdc, under the instance path) is taken per corner (WC, BC) and
# per early and late arrival (min and max), and the net from the clock's port to the leaf pins
# of that instance that the port's net reaches (the root clock buffers' inputs) is given a
# delay (on the net's timing arcs, as set_assigned_delay -net sets it, per corner, min and max)
# of the largest reference arrival over the clock's instances less this instance's (the net
# has no parasitics, so no wire delay of its own): every reference pin of a clock then sees
# the clock at the same time, that of the deepest unit. A unit that the clock reaches but that
# has no register on that clock gets no delay (one line says so).
# An instance with registers on a clock but no reference pin for it in its unit's constraints
# (no pin of the unit is constrained relative to that clock) takes the clock pin of its first
# register on the clock instead (one line says so).
# The arrivals are taken again after the delays, and a spread left above 0.5 ps fails. The
# top-level ports' input and output delays (syn/hk_xbar.sdc) are then given again relative to
# one balanced reference pin of their clock, as each unit's are to its own: the outside is
# assumed to be clocked by the same tree, at the registers' arrival.
# Prints HK_PNR top lines: per corner and clock the worst setup and hold slack WITHOUT the
# clock-tree model (the units' clock pins at the same time, one line each, for comparison
# only), per clock the spread of the reference arrivals (least and largest, and their
# instances) and the delay added per instance; then, with the model, per corner and clock the
# worst setup and hold slack, its path (start and end point) and the count of failing
# endpoints, and the worst setup and hold path through a unit boundary (a pin of a unit or
# glue instance). PASS or FAIL is judged on the figures with the model. Ends with
# "HK_PNR top PASS", or FAIL with the reasons, and exits 1 on a missing netlist or parasitics
# file, a pin inside a unit without parasitics, a reference pin that is missing, unclocked or
# not reached from its clock's port, an arrival not read, a spread left after the model, a clock
# without a setup or hold figure at either corner, or negative slack.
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

# Worst slack per clock (the endpoint's clock) at a scene, for a check (setup max, hold min):
# a dict of clock to {slack, path text}.
proc hk_worst {scene delay} {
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
  return $worst
}
set clk_names [lmap c [all_clocks] { get_property $c name }]

# Without the clock-tree model: for comparison only, not judged.
foreach scene {WC BC} {
  foreach {kind delay} {setup max hold min} {
    set worst [hk_worst $scene $delay]
    foreach clk $clk_names {
      if {![dict exists $worst $clk]} {
        hk_log "unbalanced $kind $scene $clk no path"
        continue
      }
      lassign [dict get $worst $clk] s text
      hk_log [format "unbalanced %s %s %s %.1f ps, %s" $kind $scene $clk $s $text]
    }
  }
}

# The clock-tree model (header). Reference pins per unit: its 6_final.sdc's -reference_pin per
# clock of the unit, one pin each.
set ref_pins [dict create]
foreach u $units {
  set refs [dict create]
  foreach line [hk_lines $w/u/$u/results/asap7/$u/base/6_final.sdc] {
    if {![regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} $line -> pin]} { continue }
    if {![regexp {\-clock \[get_clocks \{([^\}]+)\}\]} $line -> uclk]} {
      lappend hk_fail "$u: a -reference_pin line without its clock: $line"
      continue
    }
    dict set refs $uclk $pin 1
  }
  dict for {uclk pins} $refs {
    if {[dict size $pins] != 1} {
      lappend hk_fail "$u: [dict size $pins] reference pins for its clock $uclk"
    }
  }
  dict set ref_pins $u [dict map {uclk pins} $refs { lindex [dict keys $pins] 0 }]
}
# A pin's clock arrival {min max} of the rising edge of clock clk at a scene, or {} if not
# found (report_arrival: one line per clock edge, "(clk ^) r min:max f min:max").
proc hk_clk_arrival {pin clk scene} {
  sta::redirect_string_begin
  report_arrival -scene $scene -digits 3 $pin
  set text [sta::redirect_string_end]
  foreach line [split $text "\n"] {
    if {[regexp {^\((\S+) \^\) r (\S+):(\S+) f } $line -> c lo hi] && $c == $clk &&
        [string is double -strict $lo] && [string is double -strict $hi]} {
      return [list $lo $hi]
    }
  }
  return {}
}
# Per clock: its port, the instances whose pins are on the port's net, the leaf pins that the
# net reaches per instance, and the reference pin of each instance with a register on the
# clock.
set src_clk [dict create]
foreach c [all_clocks] {
  foreach src [get_property $c sources] {
    dict set src_clk [get_full_name $src] [get_property $c name]
  }
}
set on_clk [dict create]
foreach line $insts {
  set path [lindex $line 1]
  foreach p [get_pins -of_objects [sta::find_instance $path]] {
    set n [get_nets -quiet -of_objects $p]
    if {$n != {} && $n != "NULL" && [dict exists $src_clk [get_full_name $n]]} {
      dict set on_clk [dict get $src_clk [get_full_name $n]] $path 1
    }
  }
}
set tree [dict create]
foreach c [all_clocks] {
  set clk [get_property $c name]
  set src [get_property $c sources]
  if {[llength $src] != 1} {
    lappend hk_fail "clock $clk: [llength $src] source pins, the model takes one"
    continue
  }
  set loads [dict create]
  foreach e [get_timing_edges -from $src] {
    set to [get_full_name [get_property $e to_pin]]
    set inst [lindex [split $to /] 0]
    if {![dict exists $unit_of_inst $inst]} {
      hk_log "clock $clk reaches $to, outside every unit instance: no delay"
      continue
    }
    dict lappend loads $inst [get_property $e to_pin]
  }
  set reached [expr {[dict exists $on_clk $clk] ? [dict keys [dict get $on_clk $clk]] : {}}]
  dict set tree $clk [dict create src $src loads $loads reached $reached refs [dict create]]
}
foreach line $insts {
  lassign $line u path
  dict for {uclk refname} [dict get $ref_pins $u] {
    set name $path/$refname
    set pin [sta::find_pin $name]
    if {$pin == "NULL" || $pin == ""} {
      lappend hk_fail "reference pin $name not found"
      continue
    }
    set clks [lmap c [get_property $pin clocks] { get_property $c name }]
    if {[llength $clks] != 1} {
      lappend hk_fail "reference pin $name has [llength $clks] clocks"
      continue
    }
    set clk [lindex $clks 0]
    if {![dict exists $tree $clk]} { continue }
    if {![dict exists $tree $clk loads $path]} {
      lappend hk_fail "clock $clk: reference pin $name, but the clock's port net reaches no pin\
        of $path"
      continue
    }
    if {[dict exists $tree $clk refs $path]} {
      lappend hk_fail "clock $clk: two reference pins in $path, the model takes one"
      continue
    }
    dict set tree $clk refs $path $pin
  }
}
# An instance that the clock's net reaches, with registers on the clock but no reference pin
# for it in its unit's constraints (no pin of the unit is constrained relative to it, e.g. a
# clock whose only pins are reset outputs): the clock pin of its first register on the clock
# (in all_registers' order) stands in.
dict for {clk t} $tree {
  set need [dict create]
  foreach path [dict keys [dict get $t loads]] {
    if {![dict exists $t refs $path]} { dict set need $path 1 }
  }
  if {[dict size $need] == 0} { continue }
  foreach p [all_registers -clock $clk -clock_pins] {
    set name [get_full_name $p]
    set path [lindex [split $name /] 0]
    if {![dict exists $need $path]} { continue }
    dict unset need $path
    dict set tree $clk refs $path $p
    hk_log "clock $clk: $path has no reference pin for it in its unit's constraints; the\
      register clock pin $name stands in"
    if {[dict size $need] == 0} { break }
  }
}
# The arrivals at the reference pins of one clock: dict instance -> scene -> {min max}.
proc hk_ref_arrivals {clk refs} {
  set arr [dict create]
  dict for {path pin} $refs {
    foreach scene {WC BC} {
      set a [hk_clk_arrival $pin $clk $scene]
      if {$a == {}} {
        lappend ::hk_fail "clock $clk: no arrival read at [get_full_name $pin] at $scene"
        return {}
      }
      dict set arr $path $scene $a
    }
  }
  return $arr
}
# Least and largest arrival over the instances: {lo lo_inst hi hi_inst}, index 0 min, 1 max.
proc hk_spread {arr scene i} {
  set lo {}
  set hi {}
  dict for {path sa} $arr {
    set a [lindex [dict get $sa $scene] $i]
    if {$lo == {} || $a < [lindex $lo 0]} { set lo [list $a $path] }
    if {$hi == {} || $a > [lindex $hi 0]} { set hi [list $a $path] }
  }
  return [concat $lo $hi]
}
# Delays (ps) on the net from the clock port src to its loads, at a scene, min or max: one pass
# over the port's timing edges, each edge to a load of the dict (load pin name -> delay) set as
# set_assigned_delay -net would (which looks each load up among all of the port's edges, a
# quadratic cost where a clock port reaches every register of a netlist without clock trees).
# Returns the number of loads set.
proc hk_net_delays {src delays scene mm} {
  set sc [sta::find_scene $scene]
  set n 0
  foreach v [$src vertices] {
    set it [$v out_edge_iterator]
    while {[$it has_next]} {
      set e [$it next]
      set to [get_full_name [[$e to] pin]]
      if {[dict exists $delays $to] && ![sta::timing_role_is_check [$e role]]} {
        set d [sta::time_ui_sta [dict get $delays $to]]
        foreach arc [$e timing_arcs] { sta::set_arc_delay $e $arc $sc $mm $d }
        incr n
      }
    }
    $it finish
  }
  return $n
}
dict for {clk t} $tree {
  set src [dict get $t src]
  set refs [dict get $t refs]
  foreach path [lsort -unique [concat [dict get $t reached] [dict keys [dict get $t loads]]]] {
    if {![dict exists $refs $path]} {
      hk_log "clock $clk reaches $path, which has no register on it: no delay"
    }
  }
  if {[dict size $refs] == 0} {
    hk_log "clock $clk: no instance with a register on it, no delay"
    continue
  }
  set arr [hk_ref_arrivals $clk $refs]
  if {$arr == {}} { continue }
  set target [dict create]
  foreach scene {WC BC} {
    foreach i {0 1} mm {min max} {
      lassign [hk_spread $arr $scene $i] lo lo_inst hi hi_inst
      hk_log [format "clock %s %s %s reference arrival %.1f ps (%s) to %.1f ps (%s), spread\
        %.1f ps, %d instances" $clk $scene $mm $lo $lo_inst $hi $hi_inst [expr {$hi - $lo}] \
        [dict size $refs]]
      dict set target $scene $i $hi
    }
  }
  set delays [dict create]
  set nloads 0
  dict for {path pin} $refs {
    set loads [dict get $t loads $path]
    incr nloads [llength $loads]
    set added {}
    foreach scene {WC BC} {
      foreach i {0 1} mm {min max} {
        set d [expr {[dict get $target $scene $i] - [lindex [dict get $arr $path $scene] $i]}]
        foreach l $loads { dict set delays $scene $mm [get_full_name $l] $d }
        lappend added [format %.1f $d]
      }
    }
    hk_log [format "clock %s delay to %s (%d pins): WC %s/%s BC %s/%s ps (min/max)" $clk $path \
      [llength $loads] {*}$added]
  }
  foreach scene {WC BC} {
    foreach mm {min max} {
      set n [hk_net_delays $src [dict get $delays $scene $mm] $scene $mm]
      if {$n != $nloads} {
        lappend hk_fail "clock $clk: $n of $nloads loads given a delay at $scene ($mm)"
      }
    }
  }
  # The arrivals again: every reference pin of the clock at the same time.
  set arr [hk_ref_arrivals $clk $refs]
  if {$arr == {}} { continue }
  foreach scene {WC BC} {
    foreach i {0 1} mm {min max} {
      lassign [hk_spread $arr $scene $i] lo lo_inst hi hi_inst
      set sp [expr {$hi - $lo}]
      hk_log [format "clock %s %s %s balanced: reference arrival %.1f to %.1f ps, spread %.1f ps" \
        $clk $scene $mm $lo $hi $sp]
      if {$sp > 0.5} {
        lappend hk_fail "clock $clk: spread of $sp ps left at $scene ($mm) after the model"
      }
    }
  }
  # The outside is clocked as the registers are: the clock's port delays relative to one
  # balanced reference pin (syn/hk_xbar.sdc, hk_io_reference).
  dict set hk_io_reference $clk [get_full_name [dict get $refs $hi_inst]]
}
# Every port's delays again, relative to the balanced reference pins.
hk_all_port_delays
dict for {clk pin} $hk_io_reference {
  hk_log "clock $clk: port delays relative to $pin"
}

# With the clock-tree model: worst slack per clock, scene and check, with its path, and the
# number of failing endpoints.
foreach scene {WC BC} {
  foreach {kind delay} {setup max hold min} {
    set worst [hk_worst $scene $delay]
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
