# Hickory-AXI timing constraints for hk_xbar on ASAP7 (units: ps).
# Clocks of the reference flow: fabric aclk 500 MHz, APB pclk 125 MHz, asynchronous port clocks
# 625 MHz or 250 MHz (the configuration's ports, table below); no phase relation between them.
# Every port has a maximum input and output delay of HK_IO_FRACTION of its clock's period (the
# manager or subordinate outside the block is assumed to spend that share of the cycle, the
# block the rest; its ports are register slices or FIFO flops on both sides) and a minimum of 0
# (hk_io_min below), so that hold is checked at every port.
# Crossings between the clocks are constrained by syn/hk_cdc.sdc (read at the end).
set hk_cfg $::env(HK_CFG)
set hk_aclk_period 2000
set hk_pclk_period 8000
set hk_io_fraction 0.3

# Per configuration: address width, manager ID width, user width, fabric ID width, port data
# widths (port 0 first), asynchronous ports as {index period}.
if {$hk_cfg == "smartnic_main"} {
  set hk_addr_w 40
  set hk_mid_w 8
  set hk_user_w 8
  set hk_fid_w 9
  set hk_mgr_dw {256 256 256 256 256 128 512 64}
  set hk_sub_dw {512 512 512 512 256 256 256 64}
  set hk_mgr_async {{4 1600}}
  set hk_sub_async {{0 4000} {1 4000} {2 4000} {3 4000} {6 1600}}
} elseif {$hk_cfg == "bringup_min"} {
  set hk_addr_w 32
  set hk_mid_w 4
  set hk_user_w 2
  set hk_fid_w 5
  set hk_mgr_dw {64 64}
  set hk_sub_dw {64 64 32}
  set hk_mgr_async {}
  set hk_sub_async {{1 1600}}
} else {
  error "hk_xbar.sdc: unknown HK_CFG $hk_cfg"
}

create_clock -name aclk -period $hk_aclk_period [get_ports aclk]
create_clock -name pclk -period $hk_pclk_period [get_ports pclk]
foreach p $hk_mgr_async {
  create_clock -name mgr_aclk_[lindex $p 0] -period [lindex $p 1] \
    [get_ports "mgr_aclk\[[lindex $p 0]\]"]
}
foreach p $hk_sub_async {
  create_clock -name sub_aclk_[lindex $p 0] -period [lindex $p 1] \
    [get_ports "sub_aclk\[[lindex $p 0]\]"]
}
# Clock uncertainty: jitter and the skew that the clock tree will leave, before it exists (a
# margin of 5% of the fabric period for setup, a fixed 20 ps for hold), on every clock.
set_clock_uncertainty -setup [expr {$hk_aclk_period * 0.05}] [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]
# No clock groups: every path between two clocks must be constrained by syn/hk_cdc.sdc, so a
# crossing that is not there shows up as a timed (and failing) inter-clock path.

# Bits [k*w, (k+1)*w) of a flattened port vector.
proc hk_bits {name w k} {
  set l {}
  for {set b [expr {$k * $w}]} {$b < ($k + 1) * $w} {incr b} {
    lappend l [get_ports "$name\[$b\]"]
  }
  return $l
}

# Bits of port k in a data vector that concatenates per-port widths.
proc hk_data_bits {name widths k div} {
  set lsb 0
  for {set j 0} {$j < $k} {incr j} { set lsb [expr {$lsb + [lindex $widths $j] / $div}] }
  set l {}
  for {set b $lsb} {$b < $lsb + [lindex $widths $k] / $div} {incr b} {
    lappend l [get_ports "$name\[$b\]"]
  }
  return $l
}

# Inputs and outputs of manager or subordinate port k: {inputs outputs}.
proc hk_port_pins {side k} {
  global hk_addr_w hk_mid_w hk_user_w hk_fid_w hk_mgr_dw hk_sub_dw
  set ax {len 8 size 3 burst 2 lock 1 cache 4 prot 3 qos 4}
  if {$side == "mgr"} {
    set idw $hk_mid_w
    set dw $hk_mgr_dw
  } else {
    set idw $hk_fid_w
    set dw $hk_sub_dw
  }
  set req {}
  foreach ch {aw ar} {
    lappend req {*}[hk_bits ${side}_${ch}valid 1 $k] {*}[hk_bits ${side}_${ch}id $idw $k]
    lappend req {*}[hk_bits ${side}_${ch}addr $hk_addr_w $k]
    lappend req {*}[hk_bits ${side}_${ch}user $hk_user_w $k]
    foreach {f w} $ax { lappend req {*}[hk_bits ${side}_${ch}$f $w $k] }
    if {$side == "sub"} { lappend req {*}[hk_bits ${side}_${ch}region 4 $k] }
  }
  lappend req {*}[hk_bits ${side}_awatop 6 $k]
  lappend req {*}[hk_bits ${side}_wvalid 1 $k] {*}[hk_bits ${side}_wlast 1 $k]
  lappend req {*}[hk_data_bits ${side}_wdata $dw $k 1] {*}[hk_data_bits ${side}_wstrb $dw $k 8]
  lappend req {*}[hk_bits ${side}_bready 1 $k] {*}[hk_bits ${side}_rready 1 $k]
  set rsp {}
  lappend rsp {*}[hk_bits ${side}_awready 1 $k] {*}[hk_bits ${side}_arready 1 $k]
  lappend rsp {*}[hk_bits ${side}_wready 1 $k]
  lappend rsp {*}[hk_bits ${side}_bvalid 1 $k] {*}[hk_bits ${side}_bid $idw $k]
  lappend rsp {*}[hk_bits ${side}_bresp 2 $k]
  lappend rsp {*}[hk_bits ${side}_rvalid 1 $k] {*}[hk_bits ${side}_rid $idw $k]
  lappend rsp {*}[hk_bits ${side}_rresp 2 $k] {*}[hk_bits ${side}_rlast 1 $k]
  lappend rsp {*}[hk_data_bits ${side}_rdata $dw $k 1]
  # A manager port drives requests into the block; a subordinate port receives them.
  if {$side == "mgr"} { return [list $req $rsp] } else { return [list $rsp $req] }
}

# Minimum delays of every port: 0. On an input, the outside launching register's clock-to-Q
# and logic are not known, so no credit is taken for them: the data may change at the clock
# edge, and the block's own path must cover its capture flop's hold. On an output, 0 gives the
# outside capture flop a hold requirement at the clock edge: the block's output must not change
# before the edge (plus the hold uncertainty), as if the outside path had no delay of its own.
set hk_io_min 0

# Input delays (max and min) on pins ins and output delays on pins outs, clock clk of period
# period. The delays are relative to the clock at its port, unless hk_io_reference names a
# register clock pin for clk (make pnr's timing of the assembled design, syn/hk_pnr_top.tcl,
# after it has modelled the top-level clock tree: the outside is then clocked as the block's
# registers are).
set hk_io_reference [dict create]
proc hk_io_delays {clk period ins outs} {
  global hk_io_fraction hk_io_min hk_io_reference
  set d [expr {$period * $hk_io_fraction}]
  set ref {}
  if {[dict exists $hk_io_reference $clk]} {
    set ref [list -reference_pin [dict get $hk_io_reference $clk]]
  }
  if {[llength $ins] > 0} {
    set_input_delay -max $d -clock $clk {*}$ref $ins
    set_input_delay -min $hk_io_min -clock $clk {*}$ref $ins
  }
  if {[llength $outs] > 0} {
    set_output_delay -max $d -clock $clk {*}$ref $outs
    set_output_delay -min $hk_io_min -clock $clk {*}$ref $outs
  }
}

proc hk_port_delays {side k clk period} {
  set pins [hk_port_pins $side $k]
  hk_io_delays $clk $period [lindex $pins 0] [lindex $pins 1]
}

# Every port's delays: synchronous ports on aclk, asynchronous ports on their own clocks; APB4
# on pclk; the interrupt and the exclusive monitors' events are register outputs on aclk (the
# events an OR of one register per subordinate).
proc hk_all_port_delays {} {
  global hk_mgr_async hk_sub_async hk_mgr_dw hk_sub_dw hk_aclk_period hk_pclk_period
  set async_mgr_idx [lmap p $hk_mgr_async {lindex $p 0}]
  set async_sub_idx [lmap p $hk_sub_async {lindex $p 0}]
  for {set k 0} {$k < [llength $hk_mgr_dw]} {incr k} {
    set i [lsearch -exact $async_mgr_idx $k]
    if {$i < 0} {
      hk_port_delays mgr $k aclk $hk_aclk_period
    } else {
      hk_port_delays mgr $k mgr_aclk_$k [lindex [lindex $hk_mgr_async $i] 1]
    }
  }
  for {set k 0} {$k < [llength $hk_sub_dw]} {incr k} {
    set i [lsearch -exact $async_sub_idx $k]
    if {$i < 0} {
      hk_port_delays sub $k aclk $hk_aclk_period
    } else {
      hk_port_delays sub $k sub_aclk_$k [lindex [lindex $hk_sub_async $i] 1]
    }
  }
  hk_io_delays pclk $hk_pclk_period \
    [get_ports {psel penable pwrite paddr[*] pwdata[*] pstrb[*] pprot[*]}] \
    [get_ports {pready prdata[*] pslverr}]
  hk_io_delays aclk $hk_aclk_period {} [get_ports {irq top_excl_evt_o[*]}]
}
hk_all_port_delays

# Resets: asserted asynchronously, released through a reset synchronizer in each domain, so the
# top-level reset inputs have no timed path except the synchronizers' asynchronous pins
# (recovery and removal are checked at the synchronizer flops by their own clocks).
set_false_path -from [get_ports {aresetn presetn mgr_aresetn[*] sub_aresetn[*]}]

# Clock-domain crossings (gray pointers, FIFO storage, synchronizer inputs, the APB handshake):
# one call per clock converter instance. '?' stands for the brackets of a generate index, which
# are pattern characters in get_cells, and for the character after the converter's instance
# name: '.' in the flattened netlist (make synth), '/' in make pnr's hierarchical netlist, whose
# converters are kept as units.
source $::env(HK_ROOT)/syn/hk_cdc.sdc
foreach p $hk_mgr_async {
  set k [lindex $p 0]
  hk_cdc_axi "g_mgr?${k}?.u_mgr_conv?g_cdc.u_cdc." mgr_aclk_$k aclk
}
foreach p $hk_sub_async {
  set k [lindex $p 0]
  hk_cdc_axi "g_sub?${k}?.u_sub_conv?g_cdc.u_cdc." aclk sub_aclk_$k
}
hk_cdc_apb "u_apb_cdc?" pclk aclk

# The port-side reset synchronizer of an asynchronous port takes the fabric reset input as its
# second asynchronous reset (hk_reset_sync_dual): no timed path, as for every reset input above.
