# Hickory-AXI clock-crossing constraints: a fragment that the main SDC sources after it has
# created the clocks. It defines two procedures; the main SDC calls one per converter instance
# with the instance path and the clock names, for example
#   source $::env(HK_SYN_DIR)/hk_cdc.sdc
#   hk_cdc_axi u_sub_cdc_1 fabric_clk sub_clk_1
#   hk_cdc_apb u_apb_cdc apb_clk fabric_clk
# The main SDC must not declare the clock pairs asynchronous with set_clock_groups: that would
# false-path every crossing and drop the bounds below. Paths between the clocks that these
# procedures do not name stay timed as synchronous paths, so a crossing that bypasses the
# converters shows up as a violation instead of being hidden.
#
# Bounded crossings use set_max_delay -ignore_clock_latency, this OpenSTA's equivalent of
# -datapath_only (it has no such flag): the bound applies to the data path alone, without the
# launch and capture clock latencies. Each bounded path also gets set_false_path -hold: the
# hold relation of two asynchronous clocks has no meaning; the synchronizer or the handshake
# guarantees that the value is stable when it is used.
#
# Units follow the clocks' own (picoseconds on ASAP7). Cell patterns are matched against each
# cell's path name from the top level: get_cells without -hierarchical, which matches a
# wildcard pattern at every level of a hierarchical netlist, so one pattern finds the same
# cells in the flattened netlist the synthesis flow writes ("<instance>.<register>...", cells
# of the top level) and in a netlist linked with its hierarchy (make pnr's assembled design,
# "<unit instance>/<register>": '?' and '*' match the divider); get_cells -hierarchical would
# match the cell's own name only.

# The cells of instance inst whose names match pattern (a glob on the part after the
# instance path); an empty list is an error, so a renamed register is never silently left out.
proc hk_cdc_cells {inst pattern} {
  set cells [get_cells "${inst}*${pattern}"]
  if {[llength $cells] == 0} {
    error "hk_cdc.sdc: no cell matches ${inst}*${pattern}"
  }
  return $cells
}

# A bounded crossing: max delay on the data path, no hold check.
proc hk_cdc_bound {delay from to} {
  set_max_delay -ignore_clock_latency $delay -from $from -to $to
  set_false_path -hold -from $from -to $to
}

# The first stage of the hk_sync instances whose names match pattern: the only flop of a
# synchronizer whose D pin samples the other domain. The later stages are ordinary paths of the
# receiving clock and stay timed (their slack is the metastability resolution time).
proc hk_cdc_sync_first {inst pattern} {
  return [hk_cdc_cells $inst "${pattern}sync_stage_q?0?*"]
}

# The asynchronous set and reset pins of the cells whose names match pattern: a reset
# synchronizer's flops take the other domain's reset there; their D pins stay timed.
proc hk_cdc_async_pins {inst pattern} {
  set pins {}
  foreach pin [get_pins -of_objects [hk_cdc_cells $inst $pattern] -filter "direction == input"] {
    set n [get_property $pin name]
    if {$n == "RESETN" || $n == "SETN"} { lappend pins $pin }
  }
  if {[llength $pins] == 0} {
    error "hk_cdc.sdc: no asynchronous set or reset pin on ${inst}*${pattern}"
  }
  return $pins
}

proc hk_cdc_period {clk} {
  return [get_property [get_clocks $clk] period]
}

# One hk_axi_cdc instance between clock s_clk (its s_ side) and m_clk (its m_ side).
proc hk_cdc_axi {inst s_clk m_clk} {
  set s_per [hk_cdc_period $s_clk]
  set m_per [hk_cdc_period $m_clk]
  set min_per [expr {min($s_per, $m_per)}]

  # Gray pointers, register in one domain to the first flop of hk_sync in the other. Bounded,
  # not false: the bits of one pointer must arrive within one sampling period of each other,
  # so that a sample taken during an increment sees at most the one changing bit. One period
  # of the faster clock bounds the skew between the bits.
  set wr_gray [hk_cdc_cells $inst "*_fifo*wr_gray_q*"]
  set rd_gray [hk_cdc_cells $inst "*_fifo*rd_gray_q*"]
  set wptr_sync [hk_cdc_cells $inst "*_fifo*u_wptr_sync*sync_stage_q*"]
  set rptr_sync [hk_cdc_cells $inst "*_fifo*u_rptr_sync*sync_stage_q*"]
  hk_cdc_bound $min_per $wr_gray $wptr_sync
  hk_cdc_bound $min_per $rd_gray $rptr_sync

  # FIFO storage, write-clock entry flops to the read-clock logic behind the read
  # multiplexer. An entry is read only after its write pointer has crossed (at least two read
  # cycles after the write), so one period of the read clock, the tighter of the two clocks
  # for a safe margin, bounds the path.
  # Only paths to the read clock: the entry flops' own write-clock paths stay normal
  # synchronous paths (setup and hold).
  foreach fifo {u_aw_fifo u_w_fifo u_ar_fifo} {
    hk_cdc_bound $min_per [hk_cdc_cells $inst "*${fifo}*fifo_mem_q*"] [get_clocks $m_clk]
  }
  foreach fifo {u_b_fifo u_r_fifo} {
    hk_cdc_bound $min_per [hk_cdc_cells $inst "*${fifo}*fifo_mem_q*"] [get_clocks $s_clk]
  }

  # Level flags of the reset handshake (port_ok, run, ack) into the first flop of their
  # hk_sync: single bits whose value may be sampled a cycle late, so no bound is needed. Only
  # the first stage: the stage-to-stage paths are timed in the receiving clock.
  set ok_first [hk_cdc_sync_first $inst "*u_rst*u_port_ok_sync*"]
  set run_first [hk_cdc_sync_first $inst "*u_rst*u_run_sync*"]
  set ack_first [hk_cdc_sync_first $inst "*u_rst*u_ack_sync*"]
  foreach c [list $s_clk $m_clk] {
    set_false_path -from [get_clocks $c] -to [concat $ok_first $run_first $ack_first]
  }

  # Reset synchronizers fed by the other domain's reset (the fabric reset into the port clock,
  # the port reset into the fabric clock): assertion is asynchronous by design and the release
  # is made synchronous by the chain itself, so the recovery and removal checks at their
  # asynchronous reset pins do not apply. Their D pins (stage to stage) stay timed.
  set rsync_rst [hk_cdc_async_pins $inst "*u_rst*rst_sync*rsync_stage_q*"]
  foreach c [list $s_clk $m_clk] {
    set_false_path -from [get_clocks $c] -to $rsync_rst
  }
}

# One hk_apb_cdc instance between the APB clock p_clk and the fabric clock a_clk.
proc hk_cdc_apb {inst p_clk a_clk} {
  set p_per [hk_cdc_period $p_clk]
  set a_per [hk_cdc_period $a_clk]

  # req and ack into the first flop of their hk_sync: level flags of a four-phase handshake.
  # The later stages are timed in the receiving clock.
  set_false_path -from [get_clocks $p_clk] -to [hk_cdc_sync_first $inst "*u_req_sync*"]
  set_false_path -from [get_clocks $a_clk] -to [hk_cdc_sync_first $inst "*u_ack_sync*"]
  # rdy (aclk side idle with the pclk side up) into its hk_sync on pclk: a level flag too.
  set_false_path -from [get_clocks $a_clk] -to [hk_cdc_sync_first $inst "*u_rdy_sync*"]

  # Reset synchronizers fed by the other domain's reset (presetn and the fabric reset into
  # pclk, the fabric reset and presetn into aclk): assertion is asynchronous by design, the
  # chain makes the release synchronous; their D pins stay timed.
  set rsync_rst [hk_cdc_async_pins $inst "*_rst_sync*rsync_stage_q*"]
  foreach c [list $p_clk $a_clk] {
    set_false_path -from [get_clocks $c] -to $rsync_rst
  }

  # Request and response registers: held stable while their flag is up and captured on the
  # other side at least two cycles after the flag was synchronized; one period of the
  # capturing clock bounds them.
  hk_cdc_bound $a_per [hk_cdc_cells $inst "*pc_req_data_q*"] \
    [hk_cdc_cells $inst "*ac_req_data_q*"]
  hk_cdc_bound $p_per [hk_cdc_cells $inst "*ac_rsp_data_q*"] \
    [hk_cdc_cells $inst "*pc_rsp_data_q*"]
}
