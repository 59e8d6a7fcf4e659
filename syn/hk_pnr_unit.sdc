# Hickory-AXI: constraints for one unit of a configuration laid out alone (make pnr, unit by
# unit). Clocks: the requirements' reference clocks by port name. The fabric clock (500 MHz)
# on clk_i, aclk_i and fab_clk_i, and on port_clk_i of a converter at a synchronous port (the
# top level ties it to aclk: one clock on both pins); the APB clock (125 MHz) on pclk_i; an
# asynchronous port's clock on port_clk_i at HK_PNR_PORT_PERIOD (ps, empty for a synchronous
# port). Clock uncertainty as in syn/hk_xbar.sdc.
# Port delays: the boundary budget HK_PNR_BUDGET that make pnr derives (syn/hk_pnr_budget.tcl
# and .py) from the whole configuration's timing, one line per data pin (hk_budget: its clock,
# maximum input or output delay). At every boundary the two sides' maximum delays add up to
# one period, so a path that crosses units is held to one cycle end to end. Hold at a boundary
# between units is the receiving side's alone: an input's minimum delay is the line's last
# number (most of the earliest arrival at the boundary in the whole design, the driver's
# clock-to-Q and logic at the fast corner; 0 from a top-level port), and an output to another
# unit has no hold check (a hold-only false path, the line's "none": the receiving unit checks
# it), so that a path that only passes through a unit is not charged the hold margin twice.
# An output on a top-level port keeps the port's minimum delay of 0 ("edge"). A pin whose net
# the whole design drives from a constant ("const": no arrival there) starts or ends no path
# (a false path from the input or to the output).
# Every delay is given relative to the clock at one register of the unit (-reference_pin):
# after clock tree synthesis the launching or capturing register outside is assumed to see the
# same clock insertion delay as this unit's registers (a top-level clock tree that balances the
# units; the skew left between them is in the clock uncertainty). Without it, each unit would
# be charged its own insertion delay at every pin, on setup at the outputs and on hold at the
# inputs. A clock without a register in the unit times only pin-to-pin paths (no reference
# pin). A data pin without a budget line, a budget line for a pin that does not exist, or a unit
# without a clock pin is an error. A unit with two clocks has its clock crossings bounded by
# syn/hk_cdc.sdc (HK_PNR_CDC: apb, axi_sub or axi_mgr). The top-level glue (HK_PNR_CDC glue,
# syn/hk_pnr_glue.tcl) may have all three clocks, each with its own reset synchronizer: no path
# of it crosses between them by design, so none is bounded or excluded, and a crossing is timed
# as a synchronous path (and fails); its port clock needs HK_PNR_PORT_PERIOD. Reset inputs, and
# the glue's reset outputs (*_rst_no), are not timed in a unit: a reset's release is timed as
# recovery and removal at the flops it reaches in the assembled design (syn/hk_pnr_top.tcl).
# Units: ps.
set hk_fab_period 2000
set hk_pclk_period 8000
set hk_port_period $::env(HK_PNR_PORT_PERIOD)

# Clock name, period and pins, in the order of the roles used by the budget (fab, pclk, port).
set hk_fab_pins [get_ports -quiet {clk_i aclk_i fab_clk_i}]
if {$hk_port_period == ""} {
  set hk_fab_pins [concat $hk_fab_pins [get_ports -quiet port_clk_i]]
}
set hk_clocks {}
if {[llength $hk_fab_pins] > 0} {
  create_clock -name fab -period $hk_fab_period $hk_fab_pins
  lappend hk_clocks fab $hk_fab_period $hk_fab_pins
}
if {[llength [get_ports -quiet pclk_i]] == 1} {
  create_clock -name pclk -period $hk_pclk_period [get_ports pclk_i]
  lappend hk_clocks pclk $hk_pclk_period [get_ports pclk_i]
}
if {$hk_port_period != "" && [llength [get_ports -quiet port_clk_i]] == 1} {
  create_clock -name port -period $hk_port_period [get_ports port_clk_i]
  lappend hk_clocks port $hk_port_period [get_ports port_clk_i]
}
if {[llength $hk_clocks] == 0} {
  error "hk_pnr_unit.sdc: no clock port on $::env(DESIGN_NAME)"
}
set_clock_uncertainty -setup [expr {$hk_fab_period * 0.05}] [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

set hk_clk_ports {}
foreach {name period pins} $hk_clocks { set hk_clk_ports [concat $hk_clk_ports $pins] }
set hk_rst_ports [get_ports -quiet {*rst_ni *resetn_i}]
# The glue's reset outputs (its synchronizers' outputs to the units' reset pins).
set hk_rst_outs [get_ports -quiet *_rst_no]

# The reference pin of each clock: the clock pin of its first register.
set hk_ref [dict create]
foreach {name period pins} $hk_clocks {
  set regs [all_registers -clock $name -edge_triggered]
  if {[llength $regs] > 0} {
    dict set hk_ref $name [get_pins -of_objects [lindex $regs 0] -filter "is_clock == 1"]
  } else {
    dict set hk_ref $name {}
  }
}

# One data pin's budget: its clock, its maximum delay (input or output, by direction) and its
# hold term: an input's minimum delay, an output's hold requirement (edge or none).
set hk_budgeted [dict create]
proc hk_budget {pin clk dmax {hold 0}} {
  global hk_budgeted hk_ref
  set p [get_ports -quiet $pin]
  if {[llength $p] != 1} {
    error "hk_pnr_unit.sdc: budget for $pin, which is not a port of $::env(DESIGN_NAME)"
  }
  set ref {}
  if {[dict get $hk_ref $clk] != {}} { set ref [list -reference_pin [dict get $hk_ref $clk]] }
  if {$hold == "const"} {
    # Driven by a constant in this configuration: no path starts at the pin or reaches it.
    if {[get_property $p direction] == "input"} {
      set_input_delay -max $dmax -clock $clk {*}$ref $p
      set_false_path -from $p
    } else {
      set_output_delay -max $dmax -clock $clk {*}$ref $p
      set_false_path -to $p
    }
  } elseif {[get_property $p direction] == "input"} {
    if {![string is double -strict $hold]} {
      error "hk_pnr_unit.sdc: minimum delay $hold of input $pin is not a number"
    }
    set_input_delay -max $dmax -clock $clk {*}$ref $p
    set_input_delay -min $hold -clock $clk {*}$ref $p
  } else {
    set_output_delay -max $dmax -clock $clk {*}$ref $p
    switch $hold {
      0 - edge { set_output_delay -min 0 -clock $clk {*}$ref $p }
      none {
        set_output_delay -min 0 -clock $clk {*}$ref $p
        set_false_path -hold -to $p
      }
      default { error "hk_pnr_unit.sdc: hold $hold for $pin is neither edge nor none" }
    }
  }
  dict set hk_budgeted [get_full_name $p] 1
}
source $::env(HK_PNR_BUDGET)
set hk_missing {}
foreach p [concat [delete_from_list [all_inputs] [concat $hk_clk_ports $hk_rst_ports]] \
    [delete_from_list [all_outputs] $hk_rst_outs]] {
  if {![dict exists $hk_budgeted [get_full_name $p]]} { lappend hk_missing [get_full_name $p] }
}
if {[llength $hk_missing] > 0} {
  error "hk_pnr_unit.sdc: no budget for [llength $hk_missing] pins, [lrange $hk_missing 0 9]"
}

if {$::env(HK_PNR_CDC) == "glue"} {
  if {$hk_port_period == "" && [llength [get_ports -quiet port_clk_i]] == 1} {
    error "hk_pnr_unit.sdc: the glue's port_clk_i without HK_PNR_PORT_PERIOD"
  }
} elseif {[llength $hk_clocks] == 6} {
  source $::env(HK_ROOT)/syn/hk_cdc.sdc
  set hk_clk1 [lindex $hk_clocks 0]
  set hk_clk2 [lindex $hk_clocks 3]
  switch $::env(HK_PNR_CDC) {
    apb { hk_cdc_apb "" $hk_clk2 $hk_clk1 }
    axi_sub { hk_cdc_axi "g_cdc.u_cdc." $hk_clk1 $hk_clk2 }
    axi_mgr { hk_cdc_axi "g_cdc.u_cdc." $hk_clk2 $hk_clk1 }
    default { error "hk_pnr_unit.sdc: two clocks but HK_PNR_CDC is $::env(HK_PNR_CDC)" }
  }
} elseif {[llength $hk_clocks] > 6} {
  error "hk_pnr_unit.sdc: more than two clocks on $::env(DESIGN_NAME)"
}
if {[llength $hk_rst_ports] > 0} { set_false_path -from $hk_rst_ports }
# A reset output's release is timed as recovery and removal at the flops it reaches, in the
# assembled design (syn/hk_pnr_top.tcl), where the path through the units' reset buffers is.
if {[llength $hk_rst_outs] > 0} { set_false_path -to $hk_rst_outs }
