Register block (``hk_regs``)
============================

``rtl/regs/hk_regs.v`` is the APB4 register block; ``rtl/regs/hk_regs_derr_log.v`` is its
decode-error log and ``rtl/regs/hk_regs_arb.v`` one subordinate's arbiter registers. The
register map, the access types and the log's rules are specified in "Hickory-AXI registers";
the ports are the ones in the architecture specification, section
"Unit interfaces", "Register block". This page describes how the RTL implements them.

Structure
---------

::

   APB4 ---> access decode ---> write enables ---> IRQ_ENABLE, IRQ_STATUS (W1C), POP
        <--- read mux <--------- CFG constants, IRQ regs, log head, counts
   derr_valid/addr/id ---> hk_regs_derr_log: pick + count ---> hk_fifo_sync (log)
                                                        \----> drop counter
   APB4 (0x400-0x7FF) ---> hk_regs_arb x NUM_SUB ---> arb_cfg_o, arb_swap_req_o --> crossbar
                                   ^---- arb_swap_ack_i
   IRQ_STATUS & IRQ_ENABLE, ARB_STATUS & ARB_IRQ_EN (next values) ---> irq register ---> irq_o

Everything runs on the clock at ``clk_i`` with the reset at ``rst_ni``; at the top level
these are the fabric clock ``aclk`` and the fabric reset, and ``hk_apb_cdc`` carries the APB4
transfers from the ``pclk`` pins (``doc/units/cdc.rst``), so the events enter without a
crossing.

APB access
----------

* Zero wait states at this block: ``pready_o`` is tied high, so every access ends in its first
  access phase (``psel_i && penable_i``). The setup phase has no effect. At the top-level pins
  an access has the wait states of ``hk_apb_cdc``.
* Decode: ``paddr_i[11:2]`` is compared with the word offsets of the map; ``paddr_i[1:0]`` is
  ignored.
* Read: ``prdata_o`` is the read multiplexer in the access phase of a read and 0 otherwise.
  Reads have no side effects. ``pslverr_o`` is high in the access phase of an access (read or
  write) to an offset outside the map, which reads 0 and writes nothing.
* Write: takes effect at the rising edge that ends the access phase. Writes to read-only
  registers are ignored without error. ``pstrb_i[0]`` gates the writes of IRQ_ENABLE and
  IRQ_STATUS (all their writable bits are in byte 0); a write to DERR_LOG_POP pops whatever its
  strobes. ``pprot_i`` is not checked.
* Constant registers (ID, VERSION, CFG0 to CFG3) are localparams from the parameters. CFG3 at
  0x014 is {DBG_IDX[15:8] = NUM_MGR, NUM_FMGR[7:0]}: parameter ``NUM_FMGR``, the fabric managers
  (the manager ports and the debug manager, architecture specification "Fabric managers"),
  checked to be ``NUM_MGR + 1``. The parameters are checked at elaboration against the widths of
  their fields (for example
  NUM_MGR 1 to 16 for the 4-bit manager index of DERR_LOG_INFO, RID_W 0 to 7 for the 8-bit remap
  entry count, DERR_LOG_DEPTH 1 to 254).

Interrupt
---------

* IRQ_STATUS: two flops. Next value = ``(status & ~clear) | set``, where ``clear`` is the written
  data of a strobed write to IRQ_STATUS and ``set`` is {dropped, logged} from the log in this
  cycle. A bit that is set and written 1 in the same cycle stays set, so no event is lost.
* IRQ_ENABLE: two flops, reset 0.
* ``irq_o`` is a flop loaded with ``|(status_next & enable_next)``. It is therefore glitch-free
  and high in exactly the cycles in which IRQ_STATUS and IRQ_ENABLE, as a read in that cycle
  returns them, have a common bit.

Decode-error log (``hk_regs_derr_log``)
---------------------------------------

Events: ``derr_valid_i`` has 2 x NUM_MGR bits, bit 2m for a read of manager m and 2m+1 for a
write; each is a one-cycle pulse with its address and manager-side ID.

* Pick: the lowest set bit wins (each pick bit is the event ANDed with a wide NOR of the lower
  events), and its index, address and ID are selected by AND-OR multiplexers. The index holds
  the direction in bit 0 and the manager above it; an entry is {ID, index, address}.
* Accept: the picked event is pushed into the log FIFO (``hk_fifo_sync``) in its own cycle when
  the log holds fewer than DERR_LOG_DEPTH entries, or when the head is popped in the same cycle.
  The second case needs a push into a FIFO that is logically full; the FIFO therefore has
  DERR_LOG_DEPTH + 1 entries, and the accept rule keeps at most DERR_LOG_DEPTH of them occupied
  (DERR_LOG_STATUS never shows more).
* Drops: every other event of the cycle (counted by a balanced adder tree over the events
  without the picked one), plus the picked one when it is refused, is added to a 16-bit counter
  that saturates at 0xFFFF. Two sums, count + others and count + others + 1, are formed in
  parallel and the refusal, which arrives late through the APB pop decode, only selects one.
  A write of 1 to IRQ_STATUS[1] restarts the count with the drops of its own cycle.
* ``logged`` (an entry was written) and ``dropped`` (at least one event was dropped) pulse in the
  cycle of the events and set IRQ_STATUS[0] and [1].
* Head: DERR_LOG_INFO, DERR_LOG_ADDR_LO and DERR_LOG_ADDR_HI are read combinationally from the
  FIFO head. When the log is empty they read 0 (only bit 0 of DERR_LOG_INFO is specified then).
  DERR_LOG_ADDR_HI is the address above bit 31, zero-extended, and 0 for ADDR_W <= 32.
* Pop: a write to DERR_LOG_POP pops the head; on an empty log it does nothing.

Arbiter blocks (``hk_regs_arb``)
--------------------------------

One ``hk_regs_arb`` per subordinate holds that subordinate's arbiter registers ("Hickory-AXI
registers", "Arbiter registers") and drives its configuration bus (``hk_arb.vh``) to the
request crossbar. ``hk_regs`` sets its ``NUM_MGR`` to ``NUM_FMGR``: slot values and send limits
name fabric managers (9 in smartnic-main, 3 in bringup-min).

* Decode: offsets 0x400 to 0x7FF (``paddr[11:10]`` = 01); ``paddr[9:7]`` selects the block, and a
  block exists only for s < NUM_SUB; ``paddr[6:2]`` is the word within it. The send-limit words
  ARB_SEND_LIMIT_k are words 0x08 + k for k < ceil(NUM_FMGR / 2) (5 words, up to offset 0x30, in
  smartnic-main; 2 in bringup-min); the slot words start at word 0x10. With NUM_FMGR odd (both
  shipped configurations) the last word's field [27:16] names no fabric manager: it is stored
  and read back, as the register description declares it read-write, and drives nothing. A block returns read
  data only when selected, so the blocks' read data and PSLVERR flags join the main read
  multiplexer by OR.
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
* Interrupt: each block's ``ARB_STATUS & ARB_IRQ_EN``, from the next register values, is ORed
  into the next value of the ``irq_o`` register, so ``irq_o`` stays glitch-free and follows the
  registers as a read sees them.

Latency
-------

* APB at this block: zero wait states; read data and PSLVERR in the access phase (the
  top-level pins add the wait states of ``hk_apb_cdc``).
* An event updates the log, DERR_LOG_STATUS and IRQ_STATUS at the end of its cycle; an APB
  access in the next cycle sees it, and ``irq_o`` rises in that next cycle if enabled.
* A write to IRQ_STATUS or IRQ_ENABLE changes ``irq_o`` from the next cycle.

* A commit sets PENDING at the end of its access cycle; the arbiters see ``swap_req`` from the
  next cycle. A swap acknowledge (one cycle after the swap) updates ARB_STATUS at the end of its
  cycle.

Buffers
-------

The log FIFO: DERR_LOG_DEPTH entries (4 in both shipped configurations) of
ADDR_W + clog2(2 x NUM_MGR) + MGR_ID_W bits, plus the spare entry above. Decode errors are rare
and software drains the log at interrupt time; the drop counter and IRQ_STATUS[1] record what
did not fit.

Hazards and ordering
--------------------

* Same-cycle events: fixed priority, lowest index first, the others counted as dropped.
* A pop of a full log and an event in the same cycle: the event takes the freed entry.
* W1C clear and a new event in the same cycle: the bit stays set; a drop in the cycle that
  clears the drop counter is counted after the clear.
* Software that reads the drop count and then clears it loses the drops that happen between
  the read and the clear; the map has no atomic read-and-clear.
* Clock domain: the block runs on ``aclk`` with the fabric reset; ``hk_apb_cdc`` carries the
  APB transfers from ``pclk``, so the events enter without a crossing.

Timing
------

Yosys unit-gate estimates, without placement or a cell library: the longest path is from
``derr_valid_i`` through the pick, the drop-event adder tree and the 16-bit saturating add into
the drop counter, about 27 gate levels in bringup-min (4 event inputs) and 42 in smartnic-main
(16 event inputs), counted with Yosys's ripple-carry adders. That fits the reference APB clock
of 125 MHz with a wide margin; the block runs on the 500 MHz fabric clock, so this is the path
to check in synthesis (in bringup-min's whole-design synthesis no path fails; smartnic-main
was not synthesized whole). The arbiter blocks add a
decode of ``paddr[11:7]`` and an OR of NUM_SUB read words to the read path, and per block a
compare of the shadow frame length and slot entries (in parallel) to the commit. The APB read
path (decode, read multiplexer, ``prdata_o``) is combinational from ``paddr_i`` to the port,
as APB4 with zero wait states requires.
