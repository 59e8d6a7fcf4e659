# Hickory-AXI: Yosys template of the FuseSoC elaboration targets (hickory_axi.core, elab_*).
# Edalize's procedures (edalize_yosys_procs.tcl) name the files as read_verilog calls, the
# defines as verilog_defines and the include directories as verilog_defaults; they are
# collected here and read with read_slang, as make elab does, and the project's checks
# (hk_elab_checks.ys, copied into the work root) run on the result.
yosys -import
source edalize_yosys_procs.tcl
set hk_files {}
set hk_defs {}
set hk_incs {}
proc read_verilog {args} { lappend ::hk_files [lindex $args end] }
proc verilog_defines {args} { foreach a $args { lappend ::hk_defs [regsub {=[Tt]rue$} $a ""] } }
proc verilog_defaults {args} { foreach a $args { if {$a ne "-add"} { lappend ::hk_incs $a } } }
set_defines
set_incdirs
read_files
yosys read_slang {*}$hk_defs {*}$hk_incs {*}$hk_files --top $top
yosys script hk_elab_checks.ys
yosys write_json $name.json
