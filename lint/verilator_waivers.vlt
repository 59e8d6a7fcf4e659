`verilator_config
// Lint waivers of the shipped RTL for Verilator. Each waiver names its reason.

// The shared include files (hk_axi_defs.vh, hk_fabric.vh, hk_cfg.vh) declare every AXI encoding,
// payload field and configuration value in each module that includes them; a module uses only
// the few it needs.
lint_off -rule UNUSEDPARAM -file "*rtl/*"

// Per-port clocks and resets serve asynchronous ports only; the bits of synchronous ports have
// no load.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hk_xbar.v" -match "*mgr_aclk*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hk_xbar.v" -match "*mgr_aresetn*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hk_xbar.v" -match "*sub_aclk*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hk_xbar.v" -match "*sub_aresetn*"

// The reset synchronizer's last stage is the asynchronous reset of the flops it serves while it
// is itself a synchronously clocked flop: that is its function (asynchronous assertion,
// synchronous release), not a mixed-use mistake. The same holds for hk_reset_sync_dual.
lint_off -rule SYNCASYNCNET -file "*rtl/common/hk_reset_sync.v"
lint_off -rule SYNCASYNCNET -file "*rtl/common/hk_reset_sync_dual.v"

// The manager nodes' idle flags have no reader: the outstanding-transaction snapshot reads the
// remappers' totals instead.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hk_xbar.v" -match "*top_wr_idle*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hk_xbar.v" -match "*top_rd_idle*"
