Integrating Hickory-AXI
=======================

This guide is for the SoC team that instantiates ``hk_xbar``. It describes the files, clocks,
resets, ports, configuration parameters, constraints, RAM macros, the software bring-up with the
C driver, the interrupt and the debug manager's access, as the repository holds them. Where a
feature is specified but not built yet, the README's known-issues list says so; this guide
points there instead of repeating it.

Files
-----

* ``rtl/hk_rtl.f``: every RTL source in dependency order and ``+incdir+rtl/include``. Paths are
  relative to the repository root.
* ``rtl/hk_bringup_min.f``, ``rtl/hk_smartnic_main.f``: one per configuration; each sets the
  configuration define (``HK_CFG_BRINGUP_MIN`` or ``HK_CFG_SMARTNIC_MAIN``) and includes
  ``rtl/hk_rtl.f``. Compile exactly one of them. The top module is ``hk_xbar``.
* ``rtl/common/tech/*.v``: the ASAP7 mappings of the RAM wrappers, read only with
  ``HK_TECH_ASAP7`` (section "RAM macros").
* ``syn/hk_xbar.sdc``, ``syn/hk_cdc.sdc``: timing constraints (section "Timing constraints").
* ``sw/hk_regs.h`` (C register header), ``sw/hk_regs.xml`` (IP-XACT register description),
  ``sw/hk_driver.h`` / ``sw/hk_driver.c`` (the driver), all generated or written from the
  SystemRDL description ``rtl/regs/hk_regs.rdl`` (``make regs`` regenerates the first two).
* ``hickory_axi.core``: a FuseSoC core description (CAPI2) with the same file sets and the
  lint, test and elaboration targets, for flows that use FuseSoC; the Makefile does not use it.
* A new configuration is a new ``rtl/include/hk_cfg_<name>.vh`` with the same localparams, a
  branch in ``hk_cfg.vh``, a file list, a branch in ``syn/hk_xbar.sdc`` (which lists each
  configuration's port widths and asynchronous ports) and register parameters in the
  Makefile's ``REGS_PARAMS_*``. The RTL checks the values at elaboration (section
  "Configuration parameters").

Clocks
------

=================  ==============  ===============================================================
Clock              Reference flow  Use
=================  ==============  ===============================================================
``aclk``           500 MHz         the fabric, every synchronous port, the register block
                                   ``hk_regs`` and every unit's registers, the interrupt output
``mgr_aclk[k]``    625 MHz (M4 of  manager port k when the configuration marks it asynchronous
                   smartnic-main)  (``HK_MGR_PORT_ASYNC[k] = 1``); no load otherwise
``sub_aclk[s]``    250 MHz (S0-S3  subordinate port s when ``HK_SUB_PORT_ASYNC[s] = 1``; no load
                   of smartnic-    otherwise
                   main), 625 MHz
                   (S6; S1 of
                   bringup-min)
``pclk``           125 MHz         the APB4 pins only; ``hk_apb_cdc`` takes each transfer to
                                   ``aclk``
=================  ==============  ===============================================================

The clocks have no required phase or frequency relation to each other: every crossing goes
through a clock converter (``hk_axi_cdc`` on the five AXI channels of an asynchronous port,
``hk_apb_cdc`` for the APB port; ``doc/units/cdc.rst``). The ``mgr_aclk``/``sub_aclk`` bit of a
synchronous port is unused: tie it to ``aclk``. The reference flow's frequencies are those the
SDC constrains; other frequencies need a new SDC branch, not an RTL change. The width converters
run on ``aclk``; a clock converter runs at its port's width.

The time base of the fault log, the performance monitor and the trace (``hk_timestamp``) counts
``aclk`` cycles since the fabric reset and wraps after 2^32 cycles (8.6 s at 500 MHz).

Resets
------

===================  ==================  ========================================================
Reset                Clock               Resets
===================  ==================  ========================================================
``aresetn``          ``aclk``            the fabric, every synchronous port, the register block
                                         and the fabric side of every clock converter; also the
                                         port side of every asynchronous port's converter
                                         (through ``hk_reset_sync_dual``)
``mgr_aresetn[k]``   ``mgr_aclk[k]``     the port side of asynchronous manager port k only
``sub_aresetn[s]``   ``sub_aclk[s]``     the port side of asynchronous subordinate port s only
``presetn``          ``pclk``            the APB side of ``hk_apb_cdc``
===================  ==================  ========================================================

* All resets are active low, asserted asynchronously and released synchronously inside the
  block (``hk_reset_sync``, ``hk_reset_sync_dual``, two stages). The clocks must run for the
  release to take effect. During reset and in the cycle after, every valid and ready output is
  low.
* Order: the resets need no order among themselves; ``hk_apb_cdc``'s handshake runs through
  synchronizers on both sides, so neither side needs the other's reset. The register block is
  on ``aclk``: an APB transfer is answered only while ``aresetn`` is released, so software starts
  its accesses after the fabric reset.
* ``aresetn`` under traffic abandons every transaction in flight: the managers and subordinates
  outside the block must be reset with it.
* One-sided reset: the reset of an asynchronous port (``mgr_aresetn[k]``, ``sub_aresetn[s]``)
  may be asserted alone at any time while the fabric carries traffic. The port's clock
  converter completes the transactions in flight through that port on the fabric side with
  error responses (SLVERR) and resumes after the release (``doc/units/cdc.rst``, "One-sided
  reset"). A synchronous port has no reset of its own: its ``mgr_aresetn``/``sub_aresetn`` bit
  has no load.
* After ``aresetn``: every firewall region is disabled with the default action allow, TDMA is
  off and arbitration is plain round-robin, no QoS regulation, the performance monitor and the
  trace are stopped, every interrupt enable is 0. Traffic can run without any software.

Ports
-----

Port vectors are flattened, port ``k`` at ``[k*W +: W]``; the data and strobe vectors
concatenate the ports' own widths (``HK_MGR_PORT_DATA_W``, ``HK_SUB_PORT_DATA_W``), port 0 in
the least significant bits. The full list with widths is in ``rtl/top/hk_xbar.v`` and the
architecture specification, section "Top level".

=====================  ====================  ===============================================
Port group             Clock                 Signals
=====================  ====================  ===============================================
Clocks and resets      (own)                 ``aclk aresetn mgr_aclk mgr_aresetn sub_aclk
                                             sub_aresetn pclk presetn``
Manager port k         ``mgr_aclk[k]`` if    AXI4 subordinate interface with AWATOP:
(``mgr_*``)            asynchronous, else    ``mgr_aw* mgr_w* mgr_b* mgr_ar* mgr_r*``; IDs of
                       ``aclk``              ``HK_MGR_ID_W`` bits; no AxREGION input
Subordinate port s     ``sub_aclk[s]`` if    AXI4 manager interface with AWATOP and
(``sub_*``)            asynchronous, else    AxREGION: ``sub_aw* sub_w* sub_b* sub_ar*
                       ``aclk``              sub_r*``; IDs are fabric IDs of ``HK_FID_W``
                                             bits
APB4 register port     ``pclk``              ``psel penable pwrite paddr[15:0] pwdata[31:0]
                                             pstrb[3:0] pprot[2:0] pready prdata[31:0]
                                             pslverr``
Interrupt              ``aclk``              ``irq``
Exclusive events       ``aclk``              ``top_excl_evt_o[HK_NUM_FMGR]``: one bit per
                                             fabric manager (the manager ports, then the debug
                                             manager), one-cycle pulses, an OR of registers
=====================  ====================  ===============================================

* A subordinate must return on B and R the ID it received (``{manager index, write-table bit,
  rid}``); the response crossbar routes by it. AxREGION at a subordinate port comes from the
  matching address rule.
* A subordinate with native exclusives or atomics is declared in the configuration
  (``HK_SUB_NATIVE_EXCL``, ``HK_SUB_NATIVE_ATOMIC``); the others get the fabric's exclusive
  monitor and atomic engine. The architecture specification, "Configurations", explains why
  every shipped subordinate uses the fabric's monitor.
* With the shipped slice masks (all ones) every AXI port is registered inside the block: inputs
  go to a register slice or a FIFO flop, outputs come from one. A slice in bypass mode makes that
  port combinational to the next unit.
* ``top_excl_evt_o[m]`` pulses when an exclusive reservation of fabric manager ``m`` at any
  subordinate's exclusive monitor is lost to another manager (an overlapping write, or the
  replacement of its monitor; exclusive monitor page, "Event output"): the ORed events of the
  subordinates, for a manager that waits for an event between exclusive sequences (an Arm
  core's event input, for example). Leave it open where no manager uses it.
* The trace's trigger inputs are internal (the fault log's event and the performance monitor's
  counter threshold trigger); there are no trigger pins.

Configuration parameters
------------------------

The parameters are localparams of ``rtl/include/hk_cfg_<name>.vh``; ``hk_cfg.vh`` derives
``HK_DBG_IDX = HK_NUM_MGR`` (the debug manager's fabric manager index), ``HK_NUM_FMGR =
HK_NUM_MGR + 1``, ``HK_MGR_IDX_W = clog2(HK_NUM_FMGR)``, ``HK_SUB_IDX_W`` and ``HK_FID_W``. The legal range is the intersection of the
elaboration checks of the units that take the value (an illegal value prints ``ERROR:
<module>: ...`` and stops elaboration in Yosys and the simulation at time zero; the architecture
specification, "Conventions"). Read from the RTL's checks:

==========================  ================  ==================  ===============================
Parameter                   smartnic-main     bringup-min         Legal range (checked by)
==========================  ================  ==================  ===============================
``HK_NUM_MGR``              8                 2                   1..8 (hk_xbar, hk_trace)
``HK_NUM_SUB``              8                 3                   1..8 (hk_xbar, hk_regs map)
``HK_ADDR_W``               40                32                  32..40 (hk_perf_grp >= 32,
                                                                  hk_trace <= 40)
``HK_DATA_W`` (fabric)      256               64                  power of two, 64..512
                                                                  (hk_atomic_eng >= 64,
                                                                  hk_mgr_conv <= 512)
``HK_MGR_PORT_DATA_W``,     64..512           32..64              power of two, 32..512, ratio to
``HK_SUB_PORT_DATA_W``                                            the fabric 1 or 2..16
                                                                  (hk_mgr_conv, hk_sub_conv,
                                                                  the width converters)
``HK_USER_W``               8                 2                   1..64
``HK_MGR_ID_W``             8                 4                   1..8 (hk_trace's ID field)
``HK_RID_W``                4                 2                   1..4 (hk_snap: 16 entries per
                                                                  block); ``HK_FID_W`` =
                                                                  ``HK_MGR_IDX_W + 1 + HK_RID_W``
                                                                  at most 12 (hk_atomic_order)
``HK_MAX_OUT_RD/_WR``       32 / 32           4 / 4               1..64 (hk_snap's reorder tags)
``HK_ROB_RD_BEATS``         256               32                  power of two >= 2 (hk_rob_rd)
``HK_W_ORDER_DEPTH``        8                 4                   >= 1
``HK_ARB_SLOTS``            64                16                  8..64, a multiple of 8
                                                                  (hk_arb_slot)
``HK_FW_REGIONS``           16                4                   power of two, 2..16 (hk_fw)
``HK_FAULT_LOG_DEPTH``      16                4                   1..254 (hk_fault_log)
``HK_PERF_GROUPS``          16                4                   1..16 (hk_perf)
``HK_TRACE_ENTRIES``        512               256                 power of two, 4..65536
                                                                  (hk_trace)
``HK_TRACE_ENTRY_W``        128               128                 128 (the packet format)
``HK_PORT_MAX_OUT``         32                8                   power of two, 2..64
                                                                  (hk_axi_cdc, converters)
``HK_CDC_DEPTH``            8                 8                   power of two, 4..64
                                                                  (hk_axi_cdc)
``HK_EXCL_MONITORS``        8                 2                   1..64 (hk_excl_mon)
``HK_MGR_SLICE``,           ``5'b11111``      ``5'b11111``        per channel {R, AR, B, W, AW};
``HK_SUB_SLICE``                                                  the manager slice needs AW, B,
                                                                  AR and R full (hk_perf_lat)
``HK_RULE_*``,              8 rules           3 rules             non-overlapping, bases inside
``HK_NUM_RULES``                                                  their masks, subordinates below
                                                                  ``HK_NUM_SUB`` (hk_addr_dec)
==========================  ================  ==================  ===============================

The ranges are what the checks accept; only the two shipped configurations are verified
(``make lint elab test``). The register map has room for 8 subordinates and 8 managers
(``doc/registers.rst``).

Timing constraints
------------------

``syn/hk_xbar.sdc`` (read by the OpenROAD flow through ``syn/config.mk``; units ps on ASAP7):

* Clocks: ``aclk`` 2,000 ps, ``pclk`` 8,000 ps, and one clock per asynchronous port with the
  configuration's period (1,600 ps or 4,000 ps). No clock groups are declared.
* Port delays: every AXI input and output of a port has a maximum input or output delay of 30 %
  of its clock's period (``hk_io_fraction``), on the port's own clock; the APB pins on
  ``pclk``; ``irq`` and ``top_excl_evt_o`` output delays on ``aclk``. The logic outside the
  block may therefore take 30 % of the cycle on each port (the block's ports are register
  slices or FIFO flops on both sides). The minimum delay of every port is 0: no credit is taken
  for the outside register's clock-to-Q on an input, and an output must not change before the
  clock edge plus the hold uncertainty, so hold is checked at every port.
* Resets: ``set_false_path`` from ``aresetn``, ``presetn``, ``mgr_aresetn[*]`` and
  ``sub_aresetn[*]``: they reach only reset synchronizers, whose recovery and removal are timed
  at the synchronizer flops by their own clocks (``make elab`` checks that no reset input
  reaches other logic).
* Clock crossings: ``syn/hk_cdc.sdc`` defines ``hk_cdc_axi`` (one call per ``hk_axi_cdc``
  instance) and ``hk_cdc_apb`` (for ``hk_apb_cdc``). Gray pointers into their synchronizers
  and the FIFO storage towards the reading clock are bounded with ``set_max_delay
  -ignore_clock_latency`` by one period of the faster clock (or of the reading clock), with
  their hold checks false; level flags of the reset and APB handshakes into their first
  synchronizer flop are false paths; the APB request and response registers are bounded by one
  period of the capturing clock. Each procedure fails when a pattern matches no cell, so a
  renamed register is never dropped silently.
* Do not declare the clocks asynchronous with ``set_clock_groups``: that would false-path every
  crossing and drop the bounds; a crossing that bypasses the converters would then be hidden
  instead of showing up as a failing path.
* An integrator who changes a clock's frequency changes its period in the SDC's configuration
  branch; the crossing bounds follow the periods.

RAM macros
----------

Two RAM wrappers in ``rtl/common`` (``doc/units/common.rst``, "RAM wrappers"):

* ``hk_ram_2p`` (one write and one read port, one clock): the read reorder buffer of every
  manager node (``hk_rob_rd``, ``HK_ROB_RD_BEATS`` entries of a fabric beat and its response,
  ``HK_DATA_W + 2`` bits).
* ``hk_ram_1p`` (one port): the trace ring (``hk_trace_ring``, ``HK_TRACE_ENTRIES`` x 128).

Without ``HK_TECH_ASAP7`` both are behavioural arrays (simulation and any other flow). With
``HK_TECH_ASAP7`` an array of at most 4,096 bits stays in flops and a larger one is tiled from
the ASAP7 platform's macros by ``rtl/common/tech/hk_ram_1p_asap7.v`` (one-port ``fakeram7_*``:
256x256, 64x256, 128x64, 256x32, 2048x39, the least area chosen at elaboration) and
``rtl/common/tech/hk_ram_2p_asap7.v`` (``fakeregfile_64x64``, 1R1W). The README gives the tiles
of smartnic-main (20 ``fakeregfile_64x64`` per reorder buffer, 8 ``fakeram7_128x64`` for the
trace). ``syn/config.mk`` lists the macros' LEF and Liberty views (``ADDITIONAL_LEFS``,
``ADDITIONAL_LIBS``, added to both corners); ``dv/models`` has simulation models of the macros
written for the testbench. For another technology, write a mapping with the same ports behind
the wrappers' ``HK_TECH_*`` switch; the units never instantiate a macro directly.

Software bring-up
-----------------

The C driver (``sw/hk_driver.h``) runs on the generated header ``sw/hk_regs.h``. Register access
goes through two functions that the integrator supplies in ``hk_dev_t`` (``read32`` and
``write32`` of one 32-bit register at a byte offset of the APB map), or ``hk_dev_mmio`` for
plain memory-mapped access. Every wait polls a status register at most ``poll_limit`` times and
returns ``HK_E_TIMEOUT`` after that. The driver takes no lock. The test ``drv_smoke`` runs this
driver against the RTL through DPI-C (``dv/dpi``; ``doc/test_plan.rst``).

Power-up and bring-up sequence:

1. Release the resets (section "Resets") with the clocks running.
2. ``hk_init``: checks ID and VERSION, reads CFG0 to CFG3, FLOG_CFG, PERF_INFO and TRACE_INFO
   into ``dev->cfg`` and checks that they agree (``NUM_FMGR = NUM_MGR + 1``, ``DBG_IDX =
   NUM_MGR``, port counts and widths in range). ``ARB_SLOTS`` is not reported by any register:
   software takes it from the configuration (64 or 16) for ``hk_arb_program``.
3. Firewalls, per subordinate: ``hk_fw_program`` (regions, read and write masks per fabric
   manager, admission bits, default action) and ``hk_fw_wait_commit``; check ``OVERLAP`` and
   ``BAD`` in the returned FW_STATUS. Then, if the table must not change until reset,
   ``hk_fw_lock`` (optionally with ``SECURE_CFG``, after which firewall writes need secure
   privileged APB accesses).
4. Arbiters, per subordinate: ``hk_arb_set_send_limit``, ``hk_arb_set_qos``, then
   ``hk_arb_program`` (slot owners as fabric manager indices, encoded by the driver as ``m + 1``,
   0 unreserved) and ``hk_arb_wait_swap``; check ``BAD_FRAME`` and ``BAD_SLOT``. A swap happens
   at a frame boundary and never drains traffic, so this step may run under traffic.
5. QoS regulators, per manager port: ``hk_qos_set_rate``, ``hk_qos_set_out_limit``,
   ``hk_qos_set_latency``.
6. Observation: ``hk_perf_bind`` per counter group, ``hk_perf_start``; ``hk_trace_filter`` and
   ``hk_trace_start``.
7. Interrupts: ``hk_irq_enable`` with the sources to serve (section "Interrupt").

At run time: ``hk_fault_drain`` on FAULT / FAULT_OVF; ``hk_perf_snapshot`` and
``hk_perf_read_group`` for the counters; ``hk_trace_read`` (stops the trace and dumps the ring
oldest entry first); ``hk_snap_capture`` and ``hk_snap_read`` for the outstanding-transaction
snapshot; ``hk_dbg_write`` and ``hk_dbg_read`` for one debug-manager transfer (they poll
DBG_STATUS for DONE, REFUSED or BAD_PROG and report SLVERR or DECERR as ``HK_E_RESP``). The
register map and every programming sequence are in ``doc/registers.rst``.

Interrupt
---------

``irq`` is a level output, a register on ``aclk`` (not ``pclk``): synchronize it where the
interrupt controller runs on another clock. It is high while ``IRQ_STATUS & IRQ_ENABLE`` is not
zero or while an arbiter block has ``ARB_STATUS & ARB_IRQ_EN`` not zero (``doc/registers.rst``,
"Interrupts"). IRQ_STATUS bits (write 1 to clear): 0 FAULT, 1 FAULT_OVF, 3 FW, 4 QOS, 5 PERF,
6 TRACE, 7 DBG_DONE, 8 DBG_ERR; each unit's own status registers tell which instance raised its
bit. The driver's ``hk_fault_drain`` clears FAULT before it reads the log, so a record logged
during the drain raises the interrupt again.

Debug manager
-------------

The debug AXI manager (``doc/units/dbg.rst``) is fabric manager ``NUM_MGR``: it reaches every
subordinate through the firewalls and arbiters like a manager port, with the AxPROT, AxQOS and
AxCACHE that software writes into DBG_CFG. Its registers (0x3400-0x3FFF) have no PPROT rule of
their own: any requester that can issue APB transfers to the block can start debug transfers.
Who may reach them is the integrator's decision, for example:

* decode ``paddr`` 0x3400-0x3FFF in the APB interconnect in front of ``hk_xbar`` and give that
  window only to a debug or secure requester;
* or deny the debug manager in the firewalls (clear bit ``NUM_MGR`` of ``RD_MASK`` and
  ``WR_MASK`` of the regions, and a default action of deny where needed), then lock them
  (``hk_fw_lock``) so that the debug manager cannot reopen them through the APB port.

The firewall then still checks each debug transfer with its programmed AxPROT; the fault log
records its denials with manager index ``NUM_MGR``.

Known limitations
-----------------

The README's "Known issues" list is the complete list: features not built yet, missed targets,
failing tests and checks not run. Points that concern integration in particular:

* A register range whose unit is not built answers PSLVERR after the register bus timeout
  (``doc/registers.rst``, "Register bus"); the known-issues list names those units.
* ``ARB_SLOTS`` and the per-port widths and clocking are not readable by software; they are
  configuration constants.
* ``syn/hk_xbar.sdc`` repeats each configuration's port widths, ID widths and asynchronous ports
  by hand; a new configuration needs a branch there.
* The generated ``sw/hk_regs.h`` is generated with the smartnic-main parameters (its arrays have
  smartnic-main's sizes); the block offsets are the same in every configuration, and the driver
  takes the sizes from ``hk_init``.
* ``hickory_axi.core`` repeats the file lists of ``rtl/hk_rtl.f`` and the testbench file lists;
  no check keeps them in step.
