# Hickory-AXI: make pnr's netlist split (yosys -c). Reads the hierarchical netlist
# HK_PNR_NETLIST and the list HK_PNR_OUT/children.txt (one line per instance of the top level
# that is a unit: module name and instance path), and writes for each distinct unit a flat
# netlist HK_PNR_OUT/<name>.v whose top module is renamed to the plain name
# hk_u_<module>_<n>. Two instances of one module with the same cell count are one unit (the
# first is laid out). Writes HK_PNR_OUT/../units.txt (name, instance path, cells),
# HK_PNR_OUT/../units_all.txt (every instance: name of its laid-out unit, instance path),
# HK_PNR_OUT/../units_glue.txt (the top level's own cells) and HK_PNR_OUT/../top.json (the top
# level alone: its nets and the units' connections, read by syn/hk_pnr_budget.py).
yosys -import
set out $::env(HK_PNR_OUT)
file mkdir $out
read_verilog $::env(HK_PNR_NETLIST)
hierarchy -top hk_xbar
design -save hk_all

set units_f [open "$out/../units.txt" w]
set all_f [open "$out/../units_all.txt" w]
set seen [dict create]
set f [open "$out/children.txt" r]
set children [split [string trim [read $f]] "\n"]
close $f
foreach line $children {
  set mod [lindex $line 0]
  set path [lindex $line 1]
  set base [lindex [split $mod "\$"] 0]
  design -load hk_all
  hierarchy -top $mod
  flatten
  set cells [lindex [regexp -inline {(\d+)\s+cells\n} [tee -q -s result.string stat]] 1]
  if {$cells == ""} { error "hk_pnr_split: no cell count for $mod" }
  set key "$base:$cells"
  if {[dict exists $seen $key]} {
    puts $all_f "[dict get $seen $key] $path"
    continue
  }
  set n [llength [dict filter $seen key "$base:*"]]
  set name "hk_u_${base}_$n"
  dict set seen $key $name
  puts $all_f "$name $path"
  yosys rename $mod $name
  write_verilog -noattr "$out/$name.v"
  puts $units_f "$name $path $cells"
}
close $units_f
close $all_f

# The standard cells that the top level keeps outside the units (not laid out by make pnr).
design -load hk_all
set glue [lindex [regexp -inline {(\d+)\s+cells\n} [tee -q -s result.string stat hk_xbar]] 1]
if {$glue == ""} { set glue 0 }
set glue_f [open "$out/../units_glue.txt" w]
puts $glue_f $glue
close $glue_f
design -load hk_all
select -module hk_xbar
write_json -selected "$out/../top.json"
