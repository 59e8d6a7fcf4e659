Register block (``hk_regs``)
============================

``rtl/regs/hk_regs.v`` is the APB4 register block: identification, configuration and interrupt
registers, one arbiter block ``rtl/regs/hk_regs_arb.v`` per subordinate, and the register bus to
the units' register blocks. The register map, the access types and the register bus are
specified in "Hickory-AXI registers"; the ports are the ones in the architecture specification,
section "Unit interfaces", "Register block". This page describes how the RTL implements them.
The fault log (``hk_fault_log_regs``) and the snapshot (``hk_snap``) are register-bus blocks with
pages of their own (firewall and fault log page, snapshot page).

Structure
---------

::

   APB4 ---> decode paddr[15:11] = 0 ---> ID, VERSION, CFG0-CFG3, IRQ_STATUS, IRQ_ENABLE,
        |                                 IRQ_PENDING; hk_regs_arb x NUM_SUB (0x400-0x7FF)
        |                                 ---> arb_cfg_o, arb_swap_req_o (<--- arb_swap_ack_i)
        +--> unit-block page ---> rb_req_o / rb_* registers ---> QoS, fault log, firewall,
        |                        <--- rb_ack_i, rb_rdata_i, rb_err_i   perf, trace, debug, snap
        +--> other pages: PSLVERR
   irq_evt_i ---> IRQ_STATUS;  IRQ_STATUS & IRQ_ENABLE, ARB_STATUS & ARB_IRQ_EN ---> irq_o

Everything runs on the clock at ``clk_i`` with the reset at ``rst_ni``; at the top level
these are the fabric clock ``aclk`` and the fabric reset, and ``hk_apb_cdc`` carries the APB4
transfers from the ``pclk`` pins (``doc/units/cdc.rst``), so the events enter without a
crossing.

APB access
----------

* Address: 16 bits; ``paddr_i[1:0]`` is ignored.
* Own map: ``paddr_i[15:11]`` = 0 (0x0000-0x07FF). ``paddr_i[11:2]`` is compared with the word
  offsets of the own registers and, for 0x400-0x7FF, decoded by the arbiter blocks (below).
  These accesses have zero wait states: ``pready_o`` is high in the first access phase
  (``psel_i && penable_i``). An offset of the own map that is no register reads 0, writes
  nothing and gets ``pslverr_o``.
* Unit blocks: an access whose page ``paddr_i[15:8]`` is in a block's range of ``hk_regs.vh``
  (0x08 to 0x7F) starts one register-bus request in its first access-phase cycle
  (``rb_req_o`` in the next cycle, with ``rb_write_o``, ``rb_addr_o``, ``rb_wdata_o``,
  ``rb_strb_o`` (0 on reads) and ``rb_prot_o`` registered). ``pready_o`` is low until the cycle
  after ``rb_ack_i``, which completes the access with the captured ``rb_rdata_i`` and
  ``rb_err_i``. Without an acknowledge in the ``HK_RB_TIMEOUT`` (15) cycles after the request
  the access completes with ``pslverr_o`` and read data 0.
* Any other page (0x80 to 0xFF): read 0 and ``pslverr_o``, zero wait states.
* Read: ``prdata_o`` is the read multiplexer in the access phase of an own-map read, the
  captured block data in the completing cycle of a block read, and 0 otherwise. Reads have no
  side effects.
* Write: takes effect at the rising edge that ends the access phase (own map) or at the block's
  acknowledge at the latest (unit blocks). Writes to read-only registers are ignored without
  error.
* ``pprot_i``: passed to the unit blocks on ``rb_prot_o``; in the own map it is checked by the
  secure-configuration rule (section "Interrupt").
* Constant registers (ID, VERSION, CFG0 to CFG3) are localparams from the parameters. CFG3 at
  0x014 is {DBG_IDX[15:8] = NUM_MGR, NUM_FMGR[7:0]}: parameter ``NUM_FMGR``, the fabric managers
  (the manager ports and the debug manager, architecture specification "Fabric managers"),
  checked to be ``NUM_MGR + 1``. The parameters are checked at elaboration against the widths of
  their fields (for example NUM_MGR 1 to 16, RID_W 0 to 7 for the 8-bit remap entry count) and
  NUM_SUB against the map's 8 arbiter blocks.

Interrupt
---------

* IRQ_STATUS and IRQ_ENABLE hold the source bits of "Hickory-AXI registers", "Interrupts":
  0, 1 and 3 to 8 (``IRQ_IMPL_MASK`` of ``hk_regs.vh``'s positions); bit 2 and bits 9 to 15
  read 0. Byte lane 0 (``pstrb_i[0]``) writes bits 0 to 7, lane 1 (``pstrb_i[1]``) bits 8 to 15,
  so DBG_DONE (7) and DBG_ERR (8) are in different lanes.
* IRQ_STATUS: next value = ``(status & ~clear) | set``, where ``clear`` is the strobed write data
  of a write to IRQ_STATUS and ``set`` is ``irq_evt_i`` of this cycle (one-cycle pulses of the
  units). A bit that is set and written 1 in the same cycle stays set, so no event is lost.
* IRQ_ENABLE: reset 0; a write stores the source bits only. IRQ_PENDING reads
  IRQ_STATUS & IRQ_ENABLE.
* Secure configuration: while ``secure_cfg_i`` (FW_GLOBAL.SECURE_CFG, from the fault log's
  block) is 1, a write to IRQ_STATUS or IRQ_ENABLE whose ``pprot_i[1:0]`` is not 2'b01 (secure,
  privileged) changes nothing and gets ``pslverr_o`` (firewall and fault log page, "Lock and
  PPROT rule"). Reads are not restricted.
* ``irq_o`` is a flop loaded with ``|(status_next & enable_next)`` ORed with the arbiter blocks'
  next ``ARB_STATUS & ARB_IRQ_EN``. It is therefore glitch-free and high in exactly the cycles
  in which a read in that cycle would show a common bit.

Arbiter blocks (``hk_regs_arb``)
--------------------------------

One ``hk_regs_arb`` per subordinate holds that subordinate's arbiter registers ("Hickory-AXI
registers", "Arbiter registers") and drives its configuration bus (``hk_arb.vh``) to the
request crossbar. ``hk_regs`` sets its ``NUM_MGR`` to ``NUM_FMGR``: slot values and send limits
name fabric managers (9 in smartnic-main, 3 in bringup-min).

* Decode: offsets 0x400 to 0x7FF (``paddr[15:10]`` = 000001); ``paddr[9:7]`` selects the block,
  and a block exists only for s < NUM_SUB; ``paddr[6:2]`` is the word within it. The send-limit
  words ARB_SEND_LIMIT_k are words 0x08 + k for k < ceil(NUM_FMGR / 2) (5 words, up to offset
  0x30, in smartnic-main; 2 in bringup-min); the slot words start at word 0x10. With NUM_FMGR
  odd (both shipped configurations) the last word's field [27:16] names no fabric manager: it is
  stored and read back, as the register description declares it read-write, and drives nothing.
  A block returns read data only when selected, so the blocks' read data and PSLVERR flags join
  the main read multiplexer by OR. ``pprot_i`` is not checked in these blocks.
* Registers: all reset; the configuration bus is their flop outputs (ARB_CTRL, the shadow frame
  length, slot length and slot table, the send limits). Byte strobes select the lanes written.
* Commit: a write of bit 0 of ARB_COMMIT sets PENDING and clears the per-channel done flags;
  ``swap_req`` of each channel is ``PENDING && !done``. Each ``swap_ack`` pulse sets its
  channel's done flag; the cycle in which both are done clears PENDING and sets SWAP_DONE.
  BAD_FRAME and BAD_SLOT are set at the commit from a compare of the shadow values (the frame
  length against ARB_SLOTS; the 4-bit value of each slot below the frame length against
  NUM_FMGR, in parallel: 0 is unreserved, m + 1 reserves the slot for fabric manager m, a larger
  value is BAD_SLOT).
* Lock: while PENDING, a write to the shadow registers or ARB_COMMIT changes nothing and raises
  PSLVERR in its access phase.

Latency
-------

* Own map: zero wait states; read data and PSLVERR in the first access phase. Unit blocks:
  ``rb_req_o`` in the cycle after the first access phase, PREADY in the cycle after the block's
  acknowledge (which comes at least one cycle after the request, "Hickory-AXI registers",
  "Register bus"). The top-level pins add the wait states of ``hk_apb_cdc``.
* An interrupt event sets IRQ_STATUS at the end of its cycle; an APB access in the next cycle
  sees it, and ``irq_o`` rises in that next cycle if enabled.
* A write to IRQ_STATUS or IRQ_ENABLE changes ``irq_o`` from the next cycle.
* A commit sets PENDING at the end of its access cycle; the arbiters see ``swap_req`` from the
  next cycle. A swap acknowledge (one cycle after the swap) updates ARB_STATUS at the end of its
  cycle.

Hazards and ordering
--------------------

* W1C clear and a new event in the same cycle: the bit stays set.
* One register-bus request at a time: the APB access holds PREADY low until it completes, and the
  completing cycle starts no second request.
* Clock domain: the block runs on ``aclk`` with the fabric reset; ``hk_apb_cdc`` carries the
  APB transfers from ``pclk``, so the events enter without a crossing.

Timing
------

The APB read path of the own map (decode, read multiplexer, ``prdata_o``) is combinational from
``paddr_i`` to the port, as APB4 with zero wait states requires; the arbiter blocks add a decode
of ``paddr[11:7]`` and an OR of NUM_SUB read words to it, and per block a compare of the shadow
frame length and slot entries (in parallel) to the commit. The register-bus request and answer
are registered in ``hk_regs``, so no unit's read multiplexer is on this path. Not measured for
the block alone; in bringup-min's whole-design synthesis (README, measured results) no path
fails.
