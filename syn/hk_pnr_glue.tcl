# Hickory-AXI: make pnr's top-level glue and assembled top level (yosys -c, after
# syn/hk_pnr_split.tcl). Reads the hierarchical netlist HK_PNR_NETLIST, HK_PNR_OUT/children.txt and
# HK_PNR_OUT/../units_all.txt, and the ASAP7 Liberty views (port directions of the standard
# cells) from FLOW_HOME (default /opt/orfs/flow). Writes:
# - HK_PNR_OUT/hk_u_glue.v: module hk_u_glue, the top level's own standard cells (the cells of
#   hk_xbar that are not units: reset synchronizers, time counter, OR trees), flat, with one port
#   bit per net that a glue cell touches and that also touches a unit pin or a top-level port;
#   an output where a glue cell drives the net, an input otherwise. Clock ports by the names that
#   syn/hk_pnr_unit.sdc looks for: aclk_i (aclk), pclk_i (pclk), port_clk_i (the one
#   asynchronous port clock mgr_aclk[k] or sub_aclk[k] that reaches the glue; more than one is an
#   error). Reset inputs aresetn_i, presetn_i, port_resetn_i (mgr_aresetn[k] or sub_aresetn[k]),
#   which the SDC's reset patterns catch. Every other port is named after its net (the top-level
#   port's name where the net is one, else the net's name without a scope, characters other than
#   letters, digits and '_' replaced by '_'); bits of one name form a vector port. A data port
#   whose glue cone reaches registers on pclk or on the port clock only (the reset
#   synchronizers' outputs) is prefixed pclk_ or port_, so that make pnr's budget gives it that
#   clock (syn/hk_pnr_budget.py); a port whose cone reaches no register (an OR between units) is on
#   the fabric clock; a cone on two clocks is an error.
# - HK_PNR_OUT/glue_pins.txt: one line per port bit of hk_u_glue, "<port bit> <net name>...", the
#   top-level names of its net (the top-level port first), for the budget step.
# - HK_PNR_OUT/hk_xbar_top.v: the assembled top level, module hk_xbar with the original ports, one
#   instance per unit (named by its instance path, of its laid-out unit's module hk_u_...,
#   units_all.txt) and one instance "glue" of hk_u_glue. Nets that are not ports are named
#   n<bit> (the bit number of the netlist's JSON view).
# - the line "hk_u_glue glue <cells>" in HK_PNR_OUT/../units.txt and "hk_u_glue glue" in
#   units_all.txt (replacing earlier ones).
# Then links the assembled top level with the unit netlists HK_PNR_OUT/<unit>.v and the glue
# (hierarchy -check; a port width mismatch is an error too) and fails unless it has the
# hierarchical netlist's total cell count.
yosys -import
set out $::env(HK_PNR_OUT)
set work [file dirname [file normalize $out]]
set flow /opt/orfs/flow
if {[info exists ::env(FLOW_HOME)] && $::env(FLOW_HOME) != ""} { set flow $::env(FLOW_HOME) }
set lib_dir $flow/platforms/asap7/lib/NLDM
set libs [lsort [glob -nocomplain $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*]]
set macro_libs [lsort [glob -nocomplain $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]]
if {[llength $libs] == 0} { error "hk_pnr_glue: no ASAP7 Liberty view in $lib_dir" }

# A JSON reader for yosys's write_json output: objects become dicts, arrays lists, strings and
# numbers their text (yosys numbers net bits from 2, so a bit is a number and a constant bit the
# string "0", "1", "x" or "z").
proc hk_json_value {} {
  set t [lindex $::hk_tok $::hk_pos]
  incr ::hk_pos
  switch -- $t {
    "\{" {
      set d [dict create]
      while {[lindex $::hk_tok $::hk_pos] != "\}"} {
        set k [hk_json_value]
        dict set d $k [hk_json_value]
      }
      incr ::hk_pos
      return $d
    }
    "\[" {
      set l {}
      while {[lindex $::hk_tok $::hk_pos] != "\]"} { lappend l [hk_json_value] }
      incr ::hk_pos
      return $l
    }
    default {
      if {[string index $t 0] == "\""} {
        return [string map {\\\\ \\ \\\" \" \\/ /} [string range $t 1 end-1]]
      }
      return $t
    }
  }
}
proc hk_json_read {file} {
  set f [open $file r]
  set text [read $f]
  close $f
  set ::hk_tok [regexp -all -inline {"(?:[^"\\]|\\.)*"|[-+0-9.eE]+|[][{}]|true|false|null} $text]
  set ::hk_pos 0
  return [hk_json_value]
}

proc hk_read_lines {file} {
  set f [open $file r]
  set lines [split [string trim [read $f]] "\n"]
  close $f
  return $lines
}

# Cell count of the design hierarchy below top (the last "<n> cells" of stat).
proc hk_total_cells {top} {
  set s [tee -q -s result.string stat -top $top]
  set m [regexp -all -inline {(\d+)\s+cells\n} $s]
  if {[llength $m] == 0} { error "hk_pnr_glue: no cell count in stat of $top" }
  return [lindex $m end]
}

foreach lib [concat $libs $macro_libs] { read_liberty -lib $lib }
read_verilog $::env(HK_PNR_NETLIST)
hierarchy -top hk_xbar
set total_cells [hk_total_cells hk_xbar]
select hk_xbar
write_json -selected $out/glue_top.json
select -clear
set top [dict get [hk_json_read $out/glue_top.json] modules hk_xbar]
file delete $out/glue_top.json

# The units: module name and instance path (children.txt), and the laid-out unit of each
# instance (units_all.txt, without a glue line of an earlier run).
set unit_type [dict create]
foreach line [hk_read_lines $out/children.txt] {
  dict set unit_type [lindex $line 1] [lindex $line 0]
}
set unit_of [dict create]
set all_lines {}
foreach line [hk_read_lines $work/units_all.txt] {
  if {[lindex $line 0] == "hk_u_glue"} { continue }
  lappend all_lines $line
  dict set unit_of [lindex $line 1] [lindex $line 0]
}
set cells [dict get $top cells]
dict for {path mod} $unit_type {
  if {![dict exists $cells $path] || [dict get $cells $path type] != $mod} {
    error "hk_pnr_glue: no instance $path of $mod in hk_xbar"
  }
  if {![dict exists $unit_of $path]} { error "hk_pnr_glue: $path is not in units_all.txt" }
}

# Connectivity per net bit: the glue cells' pins, the units' pins and the top-level ports.
set glue_cells {}
set glue_drv [dict create]
set glue_loads [dict create]
set unit_drv [dict create]
set unit_in [dict create]
set unit_pin [dict create]
dict for {name c} $cells {
  set is_unit [dict exists $unit_type $name]
  if {!$is_unit} {
    lappend glue_cells $name
    if {![dict exists $c port_directions]} {
      error "hk_pnr_glue: top-level cell $name of type [dict get $c type] is neither a unit\
        nor a standard cell of the Liberty views"
    }
  }
  set dirs [dict get $c port_directions]
  dict for {pin bits} [dict get $c connections] {
    if {![dict exists $dirs $pin]} {
      error "hk_pnr_glue: no direction for pin $pin of $name ([dict get $c type])"
    }
    set dir [dict get $dirs $pin]
    if {$dir == "inout"} { error "hk_pnr_glue: inout pin $name/$pin" }
    foreach b $bits {
      if {![string is integer -strict $b] || $b < 2} { continue }
      if {$is_unit} {
        dict set unit_pin $b 1
        if {$dir == "output"} {
          dict lappend unit_drv $b "$name/$pin"
        } else {
          dict lappend unit_in $b $pin
        }
      } elseif {$dir == "output"} {
        if {[dict exists $glue_drv $b]} { error "hk_pnr_glue: net bit $b has two glue drivers" }
        dict set glue_drv $b [list $name $pin]
      } else {
        dict lappend glue_loads $b [list $name $pin]
      }
    }
  }
}
set n_glue [llength $glue_cells]

# Top-level port bits: bit -> list of {port index-or-empty direction}.
set port_of [dict create]
set netnames [dict get $top netnames]
dict for {p pd} [dict get $top ports] {
  set bits [dict get $pd bits]
  set off 0
  set upto 0
  if {[dict exists $netnames $p offset]} { set off [dict get $netnames $p offset] }
  if {[dict exists $netnames $p upto]} { set upto [dict get $netnames $p upto] }
  set n [llength $bits]
  for {set i 0} {$i < $n} {incr i} {
    set b [lindex $bits $i]
    if {![string is integer -strict $b] || $b < 2} { continue }
    set idx ""
    if {$n > 1 || $off != 0} { set idx [expr {$upto ? $off + $n - 1 - $i : $off + $i}] }
    dict lappend port_of $b [list $p $idx [dict get $pd direction]]
  }
}

# All top-level names of a bit (top-level ports first, then names without a scope, shorter
# first).
set bit_names [dict create]
dict for {name nd} $netnames {
  set bits [dict get $nd bits]
  set off 0
  set upto 0
  if {[dict exists $nd offset]} { set off [dict get $nd offset] }
  if {[dict exists $nd upto]} { set upto [dict get $nd upto] }
  set n [llength $bits]
  for {set i 0} {$i < $n} {incr i} {
    set b [lindex $bits $i]
    if {![string is integer -strict $b] || $b < 2} { continue }
    if {$n == 1 && $off == 0} {
      set bn $name
    } else {
      set bn "$name\[[expr {$upto ? $off + $n - 1 - $i : $off + $i}]\]"
    }
    set rank [expr {[dict exists [dict get $top ports] $name] ? 0 :
      ([string first . $name] < 0 && [string index $name 0] != "_") ? 1 : 2}]
    dict lappend bit_names $b [list $rank [string length $bn] $bn]
  }
}
proc hk_names {b} {
  if {![dict exists $::bit_names $b]} { return [list "n$b"] }
  return [lmap e [lsort -index 1 -integer [lsort -index 0 -integer [dict get $::bit_names $b]]] \
    { lindex $e 2 }]
}

# The glue's port bits and their directions.
set glue_nets [lsort -integer -unique [concat [dict keys $glue_drv] [dict keys $glue_loads]]]
set gport_bits {}
set gdir [dict create]
foreach b $glue_nets {
  if {![dict exists $unit_pin $b] && ![dict exists $port_of $b]} { continue }
  set top_in 0
  if {[dict exists $port_of $b]} {
    foreach e [dict get $port_of $b] { if {[lindex $e 2] == "input"} { set top_in 1 } }
  }
  set others [expr {[dict exists $unit_drv $b] ? [llength [dict get $unit_drv $b]] : 0}]
  incr others $top_in
  if {[dict exists $glue_drv $b]} {
    if {$others > 0} { error "hk_pnr_glue: net [lindex [hk_names $b] 0] has several drivers" }
    dict set gdir $b output
  } else {
    if {$others != 1} {
      error "hk_pnr_glue: glue input [lindex [hk_names $b] 0] has $others drivers"
    }
    dict set gdir $b input
  }
  lappend gport_bits $b
}

# Clock and reset inputs by their top-level port.
set gname [dict create]
set role [dict create]
set port_clk ""
set port_rst ""
foreach b $gport_bits {
  if {![dict exists $port_of $b]} { continue }
  foreach e [dict get $port_of $b] {
    lassign $e p idx dir
    if {$dir != "input"} { continue }
    set name ""
    switch -- $p {
      aclk { set name aclk_i; set r clock }
      pclk { set name pclk_i; set r clock }
      mgr_aclk - sub_aclk {
        if {$port_clk != "" && $port_clk != "$p\[$idx\]"} {
          error "hk_pnr_glue: two asynchronous port clocks reach the glue, $port_clk and\
            $p\[$idx\]"
        }
        set port_clk "$p\[$idx\]"
        set name port_clk_i
        set r clock
      }
      aresetn { set name aresetn_i; set r reset }
      presetn { set name presetn_i; set r reset }
      mgr_aresetn - sub_aresetn {
        if {$port_rst != "" && $port_rst != "$p\[$idx\]"} {
          error "hk_pnr_glue: two port resets reach the glue, $port_rst and $p\[$idx\]"
        }
        set port_rst "$p\[$idx\]"
        set name port_resetn_i
        set r reset
      }
    }
    if {$name != ""} {
      dict set gname $b $name
      dict set role $b $r
    }
  }
}
if {$port_rst != "" && $port_clk == ""} {
  error "hk_pnr_glue: port reset $port_rst reaches the glue without its port clock"
}
# The clock role of each glue register (a cell with a CLK pin), by the net on its CLK pin.
set clk_role [dict create]
foreach b $gport_bits {
  if {[dict exists $gname $b]} {
    switch [dict get $gname $b] {
      aclk_i { dict set clk_role $b fab }
      pclk_i { dict set clk_role $b pclk }
      port_clk_i { dict set clk_role $b port }
    }
  }
}
set reg_role [dict create]
foreach name $glue_cells {
  set conn [dict get $cells $name connections]
  if {[dict exists $conn CLK]} {
    set b [lindex [dict get $conn CLK] 0]
    if {![dict exists $clk_role $b]} {
      error "hk_pnr_glue: glue register $name is clocked by [lindex [hk_names $b] 0], not by a\
        top-level clock port"
    }
    dict set reg_role $name [dict get $clk_role $b]
  }
}
# The clock of a data port bit: the clocks of the glue registers in its cone (backward from
# an output, forward from an input, through the combinational glue cells).
proc hk_cone_roles {b dir} {
  set roles {}
  set seen [dict create]
  set todo [list $b]
  while {[llength $todo] > 0} {
    set n [lindex $todo 0]
    set todo [lrange $todo 1 end]
    if {[dict exists $seen $n]} { continue }
    dict set seen $n 1
    if {$dir == "output"} {
      if {![dict exists $::glue_drv $n]} { continue }
      set cs [list [lindex [dict get $::glue_drv $n] 0]]
    } else {
      if {![dict exists $::glue_loads $n]} { continue }
      set cs [lmap e [dict get $::glue_loads $n] { lindex $e 0 }]
    }
    foreach c $cs {
      if {[dict exists $::reg_role $c]} {
        lappend roles [dict get $::reg_role $c]
        continue
      }
      set dirs [dict get $::cells $c port_directions]
      dict for {pin bits} [dict get $::cells $c connections] {
        if {($dir == "output") == ([dict get $dirs $pin] == "input")} {
          foreach x $bits { if {[string is integer -strict $x] && $x >= 2} { lappend todo $x } }
        }
      }
    }
  }
  return [lsort -unique $roles]
}
# Reset outputs: a glue output (a reset synchronizer's) whose every load is a unit's reset pin
# and that is not a top-level port. Named *_rst_no: the unit constraints give them no budget,
# since a reset's release is timed as recovery and removal at the flops it reaches, in the
# assembled design (syn/hk_pnr_top.tcl).
foreach b $gport_bits {
  if {[dict exists $role $b] || [dict get $gdir $b] != "output"} { continue }
  if {[dict exists $port_of $b] || ![dict exists $unit_in $b]} { continue }
  set all_rst 1
  foreach pin [dict get $unit_in $b] {
    if {![regexp {(rst_ni|resetn_i)$} $pin]} { set all_rst 0 }
  }
  if {$all_rst} { dict set role $b rstout }
}
set n_comb 0
foreach b $gport_bits {
  if {[dict exists $role $b]} { continue }
  set rs [hk_cone_roles $b [dict get $gdir $b]]
  if {[llength $rs] > 1} {
    error "hk_pnr_glue: glue port net [lindex [hk_names $b] 0] reaches registers on $rs"
  }
  if {[llength $rs] == 0} {
    incr n_comb
    set rs fab
  }
  dict set role $b $rs
}

# Data port names: the net's first name, sanitized, prefixed by its clock unless fab; bits of
# one name and direction form a vector when their indices are distinct and contiguous.
set groups [dict create]
foreach b $gport_bits {
  if {[dict exists $gname $b]} { continue }
  set n [lindex [hk_names $b] 0]
  set idx ""
  if {[regexp {^(.*)\[(\d+)\]$} $n -> base idx]} { set n $base }
  set n [regsub -all {[^A-Za-z0-9_]} $n _]
  if {[regexp {^[0-9]} $n]} { set n "n_$n" }
  set r [dict get $role $b]
  if {$r == "rstout"} {
    if {![regexp {_rst_no$} $n]} { set n "${n}_rst_no" }
  } elseif {$r != "fab"} {
    set n "${r}_$n"
  } elseif {[regexp {^(pclk|port)_} $n]} {
    error "hk_pnr_glue: fabric-clock glue port $n has a clock prefix"
  }
  dict lappend groups [list $n [dict get $gdir $b]] [list $b $idx]
}
set used [dict create]
foreach n {aclk_i pclk_i port_clk_i aresetn_i presetn_i port_resetn_i} { dict set used $n 1 }
set gports {}
dict for {key members} $groups {
  lassign $key n dir
  set idxs [lmap m $members { lindex $m 1 }]
  set vec [expr {[lsearch -exact $idxs ""] < 0 && [llength [lsort -unique $idxs]] ==
    [llength $idxs]}]
  if {$vec} {
    set lo [tcl::mathfunc::min {*}$idxs]
    set hi [tcl::mathfunc::max {*}$idxs]
    if {$hi - $lo + 1 != [llength $idxs]} { set vec 0 }
  }
  set base $n
  set k 1
  while {[dict exists $used $n]} { set n "${base}_$k"; incr k }
  if {$vec && [llength $members] > 1} {
    dict set used $n 1
    lappend gports [list $n $dir $hi $lo]
    foreach m $members { dict set gname [lindex $m 0] "$n\[[lindex $m 1]\]" }
  } else {
    foreach m $members {
      lassign $m b idx
      set s [expr {$idx == "" ? $n : "${n}_$idx"}]
      set bs $s
      set k 1
      while {[dict exists $used $s]} { set s "${bs}_$k"; incr k }
      dict set used $s 1
      lappend gports [list $s $dir "" ""]
      dict set gname $b $s
    }
  }
}
foreach b $gport_bits {
  set s [dict get $gname $b]
  if {[regexp {rst_ni$|resetn_i$} $s] && [dict get $role $b] != "reset"} {
    error "hk_pnr_glue: data port $s would be taken for a reset input"
  }
}
foreach b $gport_bits {
  if {[dict exists $role $b] && [lsearch {clock reset} [dict get $role $b]] >= 0} {
    lappend gports [list [dict get $gname $b] input "" ""]
  }
}
set gports [lsort -index 0 $gports]

# Verilog text helpers.
proc hk_id {s} {
  if {[regexp {^[A-Za-z_][A-Za-z0-9_]*$} $s]} { return $s }
  return "\\$s "
}
# A port bit "name[i]" or a scalar "name" as a Verilog reference.
proc hk_ref {s} {
  if {[regexp {^(.*)(\[\d+\])$} $s -> base sel]} { return "[hk_id $base]$sel" }
  return [hk_id $s]
}
proc hk_const {b} {
  switch -- $b {
    0 { return "1'b0" }
    1 { return "1'b1" }
    z { return "1'bz" }
    default { return "1'bx" }
  }
}
# A connection's bits (LSB first) as a Verilog expression, through a bit -> name map.
proc hk_expr {bits map} {
  set parts {}
  foreach b [lreverse $bits] {
    if {![string is integer -strict $b] || $b < 2} {
      lappend parts [hk_const $b]
    } elseif {[dict exists $map $b]} {
      lappend parts [hk_ref [dict get $map $b]]
    } else {
      lappend parts "n$b"
      dict set ::hk_wires $b 1
    }
  }
  if {[llength $parts] == 1} { return [lindex $parts 0] }
  return "\{[join $parts {, }]\}"
}
proc hk_decl {dir n hi lo} {
  if {$hi == ""} { return "  $dir [hk_id $n];" }
  return "  $dir \[$hi:$lo\] [hk_id $n];"
}

# hk_u_glue.v
set hk_wires [dict create]
set body {}
foreach name [lsort $glue_cells] {
  set c [dict get $cells $name]
  set pins {}
  dict for {pin bits} [dict get $c connections] {
    lappend pins "    .[hk_id $pin]([hk_expr $bits $gname])"
  }
  lappend body "  [dict get $c type] [hk_id $name] (\n[join $pins ",\n"]\n  );"
}
set f [open $out/hk_u_glue.v w]
puts $f "// Generated by syn/hk_pnr_glue.tcl (make pnr) from [file tail $::env(HK_PNR_NETLIST)]:\
  the top\n// level's own standard cells of hk_xbar, $n_glue cells."
puts $f "module hk_u_glue ("
puts $f [join [lmap p $gports { string cat "    " [hk_id [lindex $p 0]] }] ",\n"]
puts $f ");"
foreach p $gports {
  lassign $p n dir hi lo
  puts $f [hk_decl $dir $n $hi $lo]
}
foreach b [lsort -integer [dict keys $hk_wires]] { puts $f "  wire n$b;" }
puts $f [join $body "\n"]
puts $f "endmodule"
close $f

# glue_pins.txt
set f [open $out/glue_pins.txt w]
set n_in 0
set n_out 0
foreach b $gport_bits {
  puts $f "[dict get $gname $b] [join [hk_names $b] { }]"
  if {[dict get $gdir $b] == "input"} { incr n_in } else { incr n_out }
}
close $f

# hk_xbar_top.v: port bits by their port name, every other net n<bit>.
set pmap [dict create]
set aliases {}
dict for {p pd} [dict get $top ports] {
  set bits [dict get $pd bits]
  set off 0
  set upto 0
  if {[dict exists $netnames $p offset]} { set off [dict get $netnames $p offset] }
  if {[dict exists $netnames $p upto]} { set upto [dict get $netnames $p upto] }
  set n [llength $bits]
  for {set i 0} {$i < $n} {incr i} {
    set b [lindex $bits $i]
    set s $p
    if {$n > 1 || $off != 0} { set s "$p\[[expr {$upto ? $off + $n - 1 - $i : $off + $i}]\]" }
    if {![string is integer -strict $b] || $b < 2} {
      lappend aliases [list $s [hk_const $b]]
    } elseif {[dict exists $pmap $b]} {
      lappend aliases [list $s [dict get $pmap $b]]
    } else {
      dict set pmap $b $s
    }
  }
}
set hk_wires [dict create]
set body {}
foreach path [lsort [dict keys $unit_type]] {
  set c [dict get $cells $path]
  set pins {}
  dict for {pin bits} [dict get $c connections] {
    lappend pins "    .[hk_id $pin]([hk_expr $bits $pmap])"
  }
  lappend body "  [dict get $unit_of $path] [hk_id $path] (\n[join $pins ",\n"]\n  );"
}
set gconn [dict create]
foreach b $gport_bits {
  set s [dict get $gname $b]
  set base $s
  regexp {^(.*)\[\d+\]$} $s -> base
  dict lappend gconn $base [list $s $b]
}
set pins {}
foreach p $gports {
  lassign $p n dir hi lo
  set bits {}
  if {$hi == ""} {
    set bits [list [lindex [lsearch -inline -index 0 -exact [dict get $gconn $n] $n] 1]]
  } else {
    for {set i $lo} {$i <= $hi} {incr i} {
      lappend bits [lindex [lsearch -inline -index 0 -exact [dict get $gconn $n] "$n\[$i\]"] 1]
    }
  }
  lappend pins "    .[hk_id $n]([hk_expr $bits $pmap])"
}
lappend body "  hk_u_glue glue (\n[join $pins ",\n"]\n  );"
set f [open $out/hk_xbar_top.v w]
puts $f "// Generated by syn/hk_pnr_glue.tcl (make pnr) from [file tail $::env(HK_PNR_NETLIST)]:\
  the\n// assembled top level, one instance per unit (its laid-out module) and the glue."
puts $f "module hk_xbar ("
puts $f [join [lmap p [dict keys [dict get $top ports]] { string cat "    " [hk_id $p] }] ",\n"]
puts $f ");"
dict for {p pd} [dict get $top ports] {
  set n [llength [dict get $pd bits]]
  set off 0
  set upto 0
  if {[dict exists $netnames $p offset]} { set off [dict get $netnames $p offset] }
  if {[dict exists $netnames $p upto]} { set upto [dict get $netnames $p upto] }
  if {$n == 1 && $off == 0} {
    puts $f [hk_decl [dict get $pd direction] $p "" ""]
  } elseif {$upto} {
    puts $f [hk_decl [dict get $pd direction] $p $off [expr {$off + $n - 1}]]
  } else {
    puts $f [hk_decl [dict get $pd direction] $p [expr {$off + $n - 1}] $off]
  }
}
set wires [dict keys $hk_wires]
foreach b [lsort -integer $wires] { puts $f "  wire n$b;" }
foreach a $aliases {
  lassign $a s rhs
  if {![string match "1'b*" $rhs]} { set rhs [hk_ref $rhs] }
  puts $f "  assign [hk_ref $s] = $rhs;"
}
puts $f [join $body "\n"]
puts $f "endmodule"
close $f

# The unit lists with the glue.
set f [open $work/units_all.txt w]
foreach line $all_lines { puts $f $line }
puts $f "hk_u_glue glue"
close $f
set ulines [lsearch -all -inline -not -glob [hk_read_lines $work/units.txt] "hk_u_glue *"]
set f [open $work/units.txt w]
foreach line $ulines { puts $f $line }
puts $f "hk_u_glue glue $n_glue"
close $f

# Link check: the assembled top level with the unit netlists and the glue.
design -reset
foreach lib [concat $libs $macro_libs] { read_liberty -lib $lib }
foreach line $ulines { read_verilog $out/[lindex $line 0].v }
read_verilog $out/hk_u_glue.v
read_verilog $out/hk_xbar_top.v
set log [tee -q -s result.string hierarchy -check -top hk_xbar]
if {[regexp {Resizing cell port[^\n]*} $log m]} { error "hk_pnr_glue: link: $m" }
set asm_cells [hk_total_cells hk_xbar]
if {$asm_cells != $total_cells} {
  error "hk_pnr_glue: the assembled top level has $asm_cells cells, the netlist $total_cells"
}
puts "hk_pnr_glue: $n_glue glue cells, [llength $gports] ports, [llength $gport_bits] port bits\
  ($n_in in, $n_out out, $n_comb on the fabric clock through no register), port clock\
  [expr {$port_clk == "" ? "none" : $port_clk}]; assembled top level links, $asm_cells cells"
