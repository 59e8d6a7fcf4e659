Common cells (``rtl/common``)
=============================

The common cells are the building blocks that every other unit instantiates: the register
slice, the synchronous FIFO, the round-robin arbiter, the synchronizers and the RAM wrappers.
Their port lists are the ones in the architecture specification, section "Unit interfaces",
"Common cells". Every cell checks its parameters at elaboration (``ERROR: <module>: ...`` and
``$finish``) and holds no assertion; the bound checkers are in ``dv/assertions``.

====================  ======================  ==============================================
Cell                  Latency (cycles)        State
====================  ======================  ==============================================
hk_reg_slice FULL     1                       2 entries of W bits, 2 valid flags
hk_reg_slice BYPASS   0                       none
hk_fifo_sync          1 (push to out_valid)   DEPTH entries of W bits, pointers, count, flags
hk_rr_arb             0 (req to gnt)          priority mask (N), hold flag, held grant (N)
hk_rr_pick            0 (combinational)       none
hk_sync               STAGES                  STAGES x W flops
hk_reset_sync         STAGES (release)        STAGES flops
hk_ram_1p, hk_ram_2p  1 (read)                DEPTH x W array, read data register
====================  ======================  ==============================================

Register slice (``hk_reg_slice``)
---------------------------------

``MODE = HK_SLICE_FULL`` (the value of ``rtl/include/hk_axi_defs.vh``): a two-entry skid
buffer.

* Entries: an output entry, which drives ``out_valid_o`` and ``out_data_o`` directly, and a skid
  entry. ``in_ready_o`` is the registered "skid entry empty" flag: low during reset and in the first
  cycle after its release (a register, so the reset net reaches flop reset pins only).
* A beat accepted while the output entry is empty, or is being taken in the same cycle, goes to
  the output entry. A beat accepted while the output entry is stalled (valid and
  ``out_ready_i`` low) goes to the skid entry, and ``in_ready_o`` falls in the next cycle. When
  the output entry is taken, the skid entry moves into it and ``in_ready_o`` rises again.
* Latency: one cycle from the input handshake to ``out_valid_o``. Throughput: one beat per cycle
  while ``out_ready_i`` stays high, with no bubble; ``in_ready_o`` is low only while both entries
  hold a beat.
* Why two entries: ``in_ready_o`` comes from a register, so it cannot fall in the cycle in which
  the output stalls. The beat accepted in that cycle needs a place; the skid entry is that
  place.
* Control (the two valid flags) is reset; the two data registers have enables and no reset.
* Order: the output entry always holds the older beat, so beats leave in arrival order.
* Reset: ``in_ready_o`` is low while ``rst_ni`` is low. A sender whose reset is released
  earlier than the slice's (a manager port's AXI reset against the fabric's synchronized
  reset) therefore sees no handshake, and no beat is lost.
* Timing: no combinational path from input to output. The deepest path is ``out_ready_i`` to
  the data register enables, about 5 two-input gate levels (Yosys unit-gate estimate).

``MODE = HK_SLICE_BYPASS``: the ports are wired through, no state, zero latency. The clock and
reset inputs are then unused (a Verilator waiver on the two port declarations says so).

Synchronous FIFO (``hk_fifo_sync``)
-----------------------------------

* Storage: DEPTH entries of W bits in flops, each with its own write enable and no reset. The
  head is read combinationally from the entry at the read pointer through an AND-OR multiplexer,
  so ``out_data_o`` is valid in the cycle ``out_valid_o`` is high (first word fall-through).
* Pointers: the write and read pointers advance by one and wrap to 0 by a compare with DEPTH-1,
  so any DEPTH >= 1 works (no modulo, no power-of-two rounding).
* Flags: ``count_o``, the full flag and the not-empty flag are registers computed from the next
  count. ``in_ready_o`` is a registered ``!full`` (low during reset and in the first cycle after its
  release), ``out_valid_o`` is ``!empty``;
  neither depends combinationally on the other side of the FIFO.
* Push and pop in the same cycle happen whenever both are possible, that is while
  ``0 < count_o < DEPTH``; the count is then unchanged. An empty FIFO cannot pop (the pushed
  entry appears in the next cycle) and a full FIFO cannot push (``in_ready_o`` is low even in
  the cycle it pops). A FIFO of depth 1 therefore moves one entry every two cycles; a FIFO of
  depth 2 or more sustains one per cycle.
* Latency: one cycle from a push to ``out_valid_o`` when the FIFO was empty.
* Timing: the read multiplexer is log2(DEPTH) levels after the read-pointer register; the count
  and flag update is an increment/decrement of clog2(DEPTH+1) bits and a compare.

Round-robin pick (``hk_rr_pick``)
---------------------------------

``hk_rr_pick #(N)``: ``req_i[N]``, ``mask_i[N]`` (thermometer mask: the requesters at or above
the priority pointer), ``gnt_o[N]`` (one-hot, zero without a request), ``above_o[N]`` (the
requesters strictly above the grant: the next mask after it). The same two parallel priority
encoders as ``hk_rr_arb``, without state: for an arbiter that keeps its own pointer and grant
hold because its candidate set may shrink between grants (the two-level subordinate arbiter,
``doc/units/arbiter.rst``), which ``hk_rr_arb``'s contract does not allow. ``hk_rr_arb`` keeps
its own copy of the encoders, unchanged.

Round-robin arbiter (``hk_rr_arb``)
-----------------------------------

* Priority: a thermometer mask ``arb_mask_q`` marks the requesters at or above the priority
  pointer. Two priority encoders run in parallel, one on ``req_i & arb_mask_q`` and one on
  ``req_i``; the masked one wins when it finds a request, otherwise the unmasked one (wrap
  around). Each encoder output bit is the request ANDed with a wide NOR of the lower requests,
  so the depth grows with log2(N), not with N. For N = 9 the whole loop from the mask register
  through the grant back to the mask register is 17 two-input gate levels (Yosys unit-gate
  estimate).
* Rotation: on ``gnt_valid_o && ack_i`` the mask becomes "strictly above the granted index", so
  the requester after the acknowledged one has the highest priority next. After the highest
  index the mask is empty and requester 0 comes first. After reset requester 0 has the highest
  priority.
* Grant hold: a grant that is not acknowledged is registered (``arb_hold_q``,
  ``arb_hold_gnt_q``) and given again in the next cycle, whatever other requests appear. The
  held grant is ANDed with ``req_i``, so a grant is never given without a request; requesters
  must not withdraw a request (AXI rule), and if one does, the grant drops for that cycle.
* Fairness: a requester that keeps its request is granted within N acknowledged grants.
* ``gnt_idx_o`` is the OR of the indices of the set grant bits (0 without a grant).
* State: N + 1 + N flops, all reset.

Synchronizer (``hk_sync``)
--------------------------

STAGES flops per bit (at least 2), clocked by the receiving clock, reset to 0. Use it only for
level signals whose bits may be sampled independently, or for gray-coded values; a multi-bit
value needs a handshake or an asynchronous FIFO. This file is the technology wrapper: its body
is the generic flop chain, which the ASAP7 flow also uses, because that library has no
dedicated synchronizer cell. A library with such a cell replaces the chain here.

Reset synchronizer (``hk_reset_sync``)
--------------------------------------

A chain of STAGES flops cleared asynchronously by ``rst_ni`` and shifting in a 1. ``rst_no`` is
the last flop: it goes low as soon as ``rst_ni`` goes low and high after STAGES rising edges of
``clk_i`` once ``rst_ni`` is high. One instance per clock domain.

RAM wrappers (``hk_ram_1p``, ``hk_ram_2p``)
-------------------------------------------

Behaviour (both): synchronous, one cycle of read latency, no write mask, no reset of the array
(a word reads as unknown until written). ``rdata_o`` is loaded by a read and holds that value
until the next read.

* ``hk_ram_1p``: one port. ``req_i && we_i`` writes, ``req_i && !we_i`` reads. After a write
  cycle ``rdata_o`` is not defined (a macro may change it).
* ``hk_ram_2p``: one write and one read port on one clock. A read and a write of the same
  address at the same edge return the OLD word; the new word is readable from the next edge.
* DEPTH >= 2 (the address has ``clog2(DEPTH)`` bits), W >= 1.

Without ``HK_TECH_ASAP7`` both are behavioural arrays (``g_flops``), for simulation and for any
technology whose flow maps them itself.

ASAP7 mapping
~~~~~~~~~~~~~

With ``HK_TECH_ASAP7`` defined, an array of at most 4,096 bits stays a flop array (the layout
flow maps those to flops), and a larger one is built from ASAP7 fake memory macros by
``rtl/common/tech/hk_ram_1p_asap7.v`` and ``rtl/common/tech/hk_ram_2p_asap7.v``. These two files
are needed only with ``HK_TECH_ASAP7``; the macros themselves come from the platform's abstract
and timing views.

One-port RAMs use one of five fakeram7 macros (one port, no write mask; ports ``clk``,
``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``):

====================  =====  ====  ===============================
Macro                 Words  Bits  Area with 2 um halo (um\ :sup:`2`)
====================  =====  ====  ===============================
fakeram7_256x256      256    256   3278
fakeram7_64x256       64     256   1892
fakeram7_128x64       128    64    530
fakeram7_256x32       256    32    569
fakeram7_2048x39      2048   39    4151
====================  =====  ====  ===============================

Selection, at elaboration by constant functions: for each macro, the tiles needed are
``ceil(DEPTH / words) x ceil(W / bits)``; the macro with the least total area (outline plus the
2 um placement halo the flow keeps around each macro) wins, on equal area the one with fewer
tiles. Tile arrangement:

* ROWS = ceil(DEPTH / words) rows of COLS = ceil(W / bits) columns. All tiles of a row share the
  low address bits (the macro's address width; zero-extended when DEPTH is smaller than the
  macro). The address bits above select the row: only that row's ``ce_in`` is raised.
* Column c stores ``wdata_i[c*bits +: bits]``; the last column is padded with zeros and its
  padding outputs are not used.
* For a read, the row index is registered with the read and selects that row's outputs in the
  next cycle through an AND-OR multiplexer (one level per doubling of ROWS after the macro's
  218 ps clock-to-output).

Examples:

==============  ================  ============
DEPTH x W       Macro             Rows x cols
==============  ================  ============
256 x 256       fakeram7_256x256  1 x 1
256 x 259       fakeram7_256x32   1 x 9
300 x 20        fakeram7_256x32   2 x 1
512 x 64        fakeram7_128x64   4 x 1
1024 x 128      fakeram7_128x64   8 x 2
4096 x 40       fakeram7_2048x39  2 x 2
32 x 512        fakeram7_64x256   1 x 2
==============  ================  ============

Two-port RAMs use ``fakeregfile_64x64`` (64 words of 64 bits, 1R1W; ports ``wclk``, ``wen_in``,
``waddr_in``, ``wdata_in``, ``wmask_in``, ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``).
Both clocks are ``clk_i`` and the write mask is all ones. Rows of 64 words, columns of 64 bits,
the write address selects the row whose ``wen_in`` is raised and the read address the row
whose ``ren_in`` is raised; the read row is registered as above. Example: 256 x 64 is 4 x 1
tiles, 64 x 65 is 1 x 2.

A shape that needs more than 64 tiles, or DEPTH below 2, is refused at elaboration with an
``ERROR: hk_ram_1p_asap7: ...`` (or ``hk_ram_2p_asap7``) message.

Simulation models: ``dv/models/asap7`` holds one model per macro named after it
(``fakeram7_*`` through the shared ``hk_model_fakeram_1p``, and ``fakeregfile_64x64``). They
state the behaviour the wrappers rely on, since the platform ships no functional model:
active-high enables, ``rd_out`` loaded only by a read (it holds across writes), and on the
register file a read and a write of the same word at one edge return the old word. The
wrappers with these models pass ``verilator --lint-only -Wall -DHK_TECH_ASAP7``, slang and the
Yosys elaboration check, and a random write/read comparison against a queue-based reference
for the shapes above matched both with and without ``HK_TECH_ASAP7``. No unit uses a RAM yet.

Lint waivers
------------

* ``hk_reg_slice``: Verilator UNUSEDSIGNAL on ``clk_i`` and ``rst_ni``, unused in BYPASS mode.
* ``hk_ram_1p_asap7``, ``hk_ram_2p_asap7``: Verilator UNUSEDSIGNAL on the macro output bus and
  the selected row, whose padding bits of the last column are not used.
