Clock conversion (``rtl/cdc``)
==============================

This page describes the clock converters: ``hk_fifo_async`` (``rtl/common``), the AXI clock
converter ``hk_axi_cdc`` with its one-sided reset, and the APB clock converter ``hk_apb_cdc``.
The port lists of ``hk_axi_cdc`` are the discrete AXI signal sets of the architecture
specification, section "Unit interfaces" (port-side converters); ``s_`` is the upstream side
(towards the manager, the unit is an AXI subordinate there) and ``m_`` the downstream side.

Placement
---------

* Manager port k with ``HK_MGR_PORT_ASYNC[k]``: pins on ``mgr_aclk[k]`` -> ``hk_axi_cdc``
  (``PORT_SIDE = HK_CDC_PORT_S``: the ``s_`` side runs on the port clock, the ``m_`` side on
  ``aclk``) -> width converter (if any) -> ``hk_mgr_node``.
* Subordinate port s with ``HK_SUB_PORT_ASYNC[s]``: ``hk_sub_port`` -> width converter (if any)
  -> ``hk_axi_cdc`` (``PORT_SIDE = HK_CDC_PORT_M``: ``s_`` on ``aclk``, ``m_`` on
  ``sub_aclk[s]``) -> pins.
* The converter runs at the port's data width. In this page the *port side* is the side named by
  PORT_SIDE (its clock and reset are the port's) and the *fabric side* is the other one.
* ``hk_apb_cdc`` sits between the APB pins (``pclk``, ``presetn``) and ``hk_regs``, which runs on
  ``aclk`` with the fabric reset. The interrupt events enter ``hk_regs`` directly on ``aclk``;
  ``irq`` is a register on ``aclk``.

Parameters: ``ID_W`` 1..32, ``ADDR_W`` 12..64, ``DATA_W`` a power of two in 32..1024,
``USER_W`` 1..64, ``DEPTH`` a power of two in 4..64 (the configurations use ``HK_CDC_DEPTH`` = 8),
``MAX_OUT`` a power of two in 2..64 (``HK_PORT_MAX_OUT``: 32 smartnic-main, 8 bringup-min),
``PORT_SIDE`` ``HK_CDC_PORT_S`` (0) or ``HK_CDC_PORT_M`` (1) (``rtl/include/hk_axi_defs.vh``).
Each is checked at elaboration.

Asynchronous FIFO (``hk_fifo_async``)
-------------------------------------

Parameters ``W`` (>= 1), ``DEPTH`` (a power of two, >= 2), ``STAGES`` (synchronizer flops,
>= 2, default 2), ``WR_COMMIT`` (0 or 1).

* Storage: DEPTH entries of W bits in flops clocked by the write clock, each with its own write
  enable and no reset. The read side reads the entry at its read pointer through an AND-OR
  multiplexer (first word fall-through). An entry is read only after the write pointer that
  covers it has crossed the synchronizer, so the read path is a multicycle path bounded by the
  constraints below.
* Pointers: ``log2(DEPTH) + 1`` bits, held as gray code in one register per side (the binary value
  is decoded from it with an XOR per bit from the top, so a side never holds two copies that
  could disagree).
  Each pointer crosses to the other side through ``hk_sync`` with ``STAGES`` flops. Gray code
  changes one bit per increment, so a sample taken during a change is the old or the new value.
* Flags: ``wr_ready_o`` (not full) is a register, computed from the next own pointer and the
  synchronized read pointer. ``rd_valid_o`` (not empty) is a register computed the same way with
  ``WR_COMMIT = 0``; with ``WR_COMMIT = 1`` it is the comparison of the read pointer register
  with the last synchronizer stage (no flag register), which gives back the write cycle that the
  commit adds (section "Sizing"). A push per write-clock cycle and a pop per read-clock cycle are
  possible while the FIFO is neither full nor empty.
* ``WR_COMMIT = 1``: the entry is written at the push edge and the write pointer advances one
  write-clock edge later, from a pending-commit flag that ``wr_commit_rst_ni`` clears. This is for
  a write side that may be reset alone while the read side runs: an asynchronous reset that
  arrives in the middle of a push clears the pending commit, so an entry whose flops may have
  captured a changing input is never published; a pointer bit that is in transition when the
  reset arrives resolves to the old or the new pointer, and the entry behind the new one was
  written a full cycle earlier. With ``WR_COMMIT = 0`` the pointer advances at the push edge.
* A pop takes effect only while the own read pointer differs from the synchronized write
  pointer (the flag says the same in normal operation; the comparison keeps the
  pointers ordered in the one cycle after an asynchronous reset of the reader's control logic).
* Resets: ``wr_rst_ni`` clears the write pointer, the full flag and the write side's
  synchronizer; ``rd_rst_ni`` the read pointer, the empty flag (``WR_COMMIT = 0``) and the read
  side's synchronizer.
  Both must be asserted together (the pointers of the two sides are equal only after both were
  cleared). ``hk_axi_cdc`` keeps the port side's pointers out of the port reset for that reason
  (section "One-sided reset").
* Latency from the push edge: after ``WR_COMMIT`` write-clock cycles the pointer is published;
  the first read-clock edge after that (0 to 1 read-clock cycle) starts the synchronizer;
  ``rd_valid_o`` rises at the (STAGES + 1)-th read-clock edge from there with ``WR_COMMIT = 0``
  and at the STAGES-th with ``WR_COMMIT = 1``, so with STAGES = 2 the entry can be popped 3 to 4
  read-clock cycles after publication without a commit, 2 to 3 with one.

Sizing. A slot written at time t0 can be written again after the reader has seen it, popped it
and the writer has seen the pop. With ``STAGES = 2`` the worst case (no metastability) is
``T_slot = 4 Tr + 4 Tw`` without a commit (per side: up to one cycle to the first synchronizer
edge, two synchronizer cycles, the flag register, and the handshake edge) and
``T_slot = Tw + 3 Tr + 4 Tw`` with one (the commit cycle, and no read flag register). A FIFO
sustains the slower side's full rate when ``DEPTH >= T_slot / max(Tw, Tr)``:

=================  ======  =========  ========  ===========  =================
writer -> reader   Tw ns   Tr ns      commit    T_slot ns    DEPTH needed
=================  ======  =========  ========  ===========  =================
625 -> 500         1.6     2.0        1         14.0         7.0
500 -> 625         2.0     1.6        0         14.4         7.2
250 -> 500         4.0     2.0        1         26.0         6.5
500 -> 250         2.0     4.0        0         24.0         6.0
500 -> 500         2.0     2.0        1         16.0         8.0
500 -> 500         2.0     2.0        0         16.0         8.0
=================  ======  =========  ========  ===========  =================

In ``hk_axi_cdc`` the port side writes with ``WR_COMMIT = 1`` and the fabric side with
``WR_COMMIT = 0``, so ``DEPTH = 8`` sustains one beat per cycle of the slower clock on every
channel at 625/500/250 MHz, with at least 1.6 ns of margin (the equal-clock rows, a port run on
the fabric clock, need exactly 8 entries in the worst phase, which is the phase of one common
clock, where no synchronizer flop can resolve late). With a flag register on both sides a
commit would add a write cycle to the round trip: 9 cycles with equal clocks, one entry per 9
cycles short of full rate (8 beats in 9 cycles, one lost cycle per INCR8 burst), and no margin
at 625 -> 500. The equal-clock row with a commit is what ``make perf`` measures at the
asynchronous ports, which it runs on the fabric clock (README, "Measured figures"); the other
rows are computed from the formula and were not measured on this FIFO.

AXI clock converter (``hk_axi_cdc``)
------------------------------------

Data path: five ``hk_fifo_async``, one per channel, ``STAGES = 2``:

=======  ================  ===================================================  ===========
FIFO     written on        payload                                              width
=======  ================  ===================================================  ===========
AW       ``s_`` clock      id, addr, len, size, burst, lock, cache, prot, qos,  ID_W+ADDR_W+
                           region, user, atop                                   USER_W+35
W        ``s_`` clock      data, strb, last                                     DATA_W*9/8+1
B        ``m_`` clock      id, resp                                             ID_W+2
AR       ``s_`` clock      AW without atop                                      AW - 6
R        ``m_`` clock      id, data, resp, last                                 ID_W+DATA_W+3
=======  ================  ===================================================  ===========

The FIFOs written by the port side use ``WR_COMMIT = 1``. The unit adds no register on the
FIFO outputs; every valid and ready at both sides is a FIFO flag ANDed with registered state of
the side (run flags, table room, hold flags), never with a reset; at a subordinate port
``s_awready_o`` and ``s_arready_o`` also see the atomic terms below. The flags at the port side
are registers; the valids of the FIFOs that the port writes, read on the fabric side, are the
pointer comparison of ``hk_fifo_async`` (two registers and a 4-bit compare), which stays inside
the block.

Latency per channel (push edge to valid at the far side, STAGES = 2), at the reference clocks:

=================================  ==========================  ===========================
Channel                            subordinate port (M side    manager port (S side port
                                   port, fabric 500 MHz)       625 MHz, fabric 500 MHz)
=================================  ==========================  ===========================
AW, W, AR (fabric -> port)         3 to 4 port cycles:         --
                                   12-16 ns at 250 MHz,
                                   4.8-6.4 ns at 625 MHz
AW, W, AR (port -> fabric)         --                          1 port cycle + 2 to 3 fabric
                                                               cycles: 5.6-7.6 ns
B, R (port -> fabric)              1 port cycle + 2 to 3       --
                                   fabric cycles: 8-10 ns
                                   at 250, 5.6-7.6 ns at 625
B, R (fabric -> port)              --                          3 to 4 port cycles:
                                                               4.8-6.4 ns
=================================  ==========================  ===========================

("3 to 4" cycles: 0 to 1 cycle to the first synchronizer edge, 2 synchronizer cycles and the
flag register; the beat is valid in the cycle after. "2 to 3": the same without the flag
register.) Measured on ``hk_fifo_async`` alone while every FIFO still had its read flag
register (time from the push edge to the read edge that pops, 40 pushes at drifting phase):
13.4-15.4 ns at 500 -> 250, 5.0-6.2 ns at 500 -> 625, 7.8-9.4 ns at 625 -> 500 with commit,
11.4 ns at 250 -> 500 with commit; without that register the last two are one fabric cycle
shorter by construction (5.8-7.4 ns and 9.4 ns), not measured again. On a manager port the
fabric side issues a W beat only for a burst whose AW it has already issued (a W beat leaves at
the earliest one fabric cycle after its AW's handshake), so that the fabric side can always
complete a burst it has started (section "One-sided reset").

Outstanding transactions. The fabric side counts the transactions in flight through the port,
at most MAX_OUT per direction; a new AW or AR waits (ready low) while its direction holds
MAX_OUT. Why 32 suffice on a DDR port of smartnic-main: 32 outstanding INCR8 reads are 256
beats, which cover about 200 cycles of memory latency at one beat per cycle; the requirements'
sizing gives the same figure.

* Subordinate port (fabric side ``s_``): a write table and a read table of MAX_OUT entries each,
  kept in acceptance order as a ring (allocation at the tail, the head skips retired entries,
  one per cycle). A write entry holds the AWID; a read entry holds the ARID, the beat count
  (ARLEN) and the beats delivered. An atomic AW that returns data (AtomicLoad, AtomicSwap,
  AtomicCompare) also takes a read entry with its AWID and its R beat count (AWLEN + 1, or
  half of it for AtomicCompare, at least 1). A B delivered at ``s_`` retires the oldest write
  entry with its ID; an R beat delivered at ``s_`` counts on the oldest read entry with its ID
  and retires it on RLAST. The match is done in the cycle after the handshake (registered ID),
  over all entries in parallel, oldest first from the head. A W pointer counts the W bursts
  (WLAST) accepted at ``s_``; the entries before it have all their W beats.
* Allocation: the read table takes two entries in one cycle (an AR and an atomic AW); when only
  one read entry is left and an atomic AW that returns data is offered, the AR waits
  (``s_arready_o`` depends on ``s_awvalid_i`` and ``s_awatop_i`` then, and ``s_awready_o`` on
  ``s_awatop_i``; none of them on a ready). A retired entry frees its slot only when the head
  passes it, so a transaction that stays outstanding while younger ones complete keeps the ring
  from reusing the slots behind it; with a subordinate that answers in order (a DDR controller
  per ID class) the ring holds MAX_OUT transactions.
* W ahead of AW: at a subordinate port the fabric may deliver W beats before their AW (the AXI
  rule allows it). In RUN they pass into the W FIFO as long as the W pointer is at most MAX_OUT
  bursts ahead of the write tail; while the port is down, a W beat is taken only for an
  accepted AW.
* Manager port (fabric side ``m_``): a counter of AWs issued without B, a counter of ARs (and of
  atomic AWs that return data) issued without their last R beat, and a FIFO (``hk_fifo_sync``,
  MAX_OUT entries) of the AWLEN of each issued AW whose W burst has not been issued completely,
  with a beat counter for its head. WLAST at ``m_`` comes from that count (it equals the
  manager's WLAST for an AXI-compliant manager). An AR and an atomic AW may pass in one cycle
  when MAX_OUT - 1 reads are in flight, so the read count can reach MAX_OUT + 1. No ID is
  needed: the fabric side never answers a manager.

Status outputs, all on the fabric-side clock: ``fab_port_down_o`` (1 from the fabric side's
detection of a port reset until it runs normally again), ``fab_wr_out_o`` and
``fab_rd_out_o`` (transactions in flight per direction, ``$clog2(MAX_OUT + 1)`` bits).

One-sided reset
---------------

The port side's reset (``s_rst_ni`` for ``HK_CDC_PORT_S``, ``m_rst_ni`` for ``HK_CDC_PORT_M``)
may be asserted alone at any time. A fabric reset must assert both resets (the top level
derives the port-domain reset from the port pin and the fabric reset); resetting the fabric side
alone is not supported.

Reset nets:

* Fabric side: every flop on the fabric side's reset.
* Port side, control (run flag, flush state, pending commits, the synchronizer of the
  acknowledge): the port reset.
* Port side, FIFO pointers, flags and their synchronizers: the *FIFO reset*, the fabric reset
  synchronized to the port clock by ``hk_reset_sync``. The port reset alone therefore never moves
  a pointer that the fabric side samples: the pointers stay consistent across it, and the two
  sides restore consistency by discarding entries instead of clearing pointers.
* Port reset towards the fabric side: an ``hk_reset_sync`` clocked by the fabric clock with the
  port reset as its input; its output (low as soon as the port reset is asserted, high
  ``STAGES`` fabric cycles after its release, so no reset pulse is too short to be seen) resets
  the acknowledge flag and a "port up" flag asynchronously; the "port up" flag (set by the first
  fabric edge after the release) enters an ``hk_sync`` as data (``port_ok``). No reset net
  reaches a D pin or logic.

Handshake signals (each through ``hk_sync``, 2 flops): ``port_ok`` (port reset seen by the
fabric side, as above), ``ack`` (fabric -> port: the fabric side has stopped using and discarding
the FIFOs and the port may run; cleared asynchronously by the port reset through the
synchronizer above, so the port never sees an acknowledge that is older than its reset),
``run`` (port -> fabric: the port side has discarded the fabric's old entries and runs).

Fabric-side states: ``INIT`` (after a fabric reset), ``RUN``, ``ERR`` (port down), ``DRAIN``
(port back, completing the transactions of the port-down period). Port-side states: ``FLUSH``
(reset state), ``RUN``.

Sequence, cycle by cycle enough for a test (Tf fabric, Tp port cycle; "+n" counts rising edges
of the side's clock after the event):

1. Port reset asserted (time T). The port side is in ``FLUSH`` at once: its AXI outputs are low
   (valid and ready), and it pops and discards every entry of the FIFOs the fabric side writes,
   one per port-clock cycle while the port clock runs. The pending commits are cleared. The
   acknowledge flag clears at T.
2. At the 3rd fabric edge after T (4th if a synchronizer flop resolves late) the fabric side
   enters ``ERR``: it stops writing the FIFOs towards the port, and pops and discards every entry
   of the FIFOs the port side writes, except an entry that it was presenting with valid high and
   that has not been taken: that one is held (AXI rule) and delivered normally. From then on it
   completes the transactions in flight (below).
3. Port reset released (port edge R). ``port_ok`` is high after the 5th fabric edge after R
   (the 6th if a flop resolves late): 2 edges of the reset synchronizer, 1 of the "port up"
   flag, 2 of ``hk_sync``. A
   settle counter then counts 4 fabric edges with ``port_ok`` high; at the next edge at which
   the FIFOs written by the port side are empty (as the fabric side sees them) the fabric side
   enters ``DRAIN`` and sets ``ack`` (at the earliest the 10th fabric edge after R). From
   ``DRAIN`` on it no longer discards.
4. ``ack`` is high at the port side after 2 to 3 port edges; at the next port edge at which the
   FIFOs written by the fabric side are empty (as the port side sees them) the port side enters
   ``RUN`` and sets ``run``: from the cycle after that edge its valids and readys follow the
   FIFOs.
5. ``run`` is high at the fabric side after 2 to 3 fabric edges; at the next fabric edge at
   which all work of the port-down period is complete (tables or counters empty, no held beat)
   the fabric side enters ``RUN``; ``fab_port_down_o`` falls with it.

A new port reset in any state restarts at step 1. After a fabric reset both sides start as in
step 3 with empty tables; ``INIT`` behaves as ``ERR`` except that it takes no new request and has
nothing to discard. The whole restart (steps 3 to 5) takes about 12 fabric cycles plus 4 port
cycles.

Subordinate port reset (``HK_CDC_PORT_M``), what the fabric side ``s_`` sees:

* In ``ERR``: new AWs and ARs are accepted while the table has room and answered with errors;
  W beats are accepted and discarded as long as they belong to an accepted AW (a W beat that is
  ahead of its AW waits until the AW is accepted). B: for the oldest write entry (in acceptance
  order) whose W beats have all been accepted, one B with its ID and SLVERR. R: for the oldest
  read entry, the remaining beats (ARLEN + 1 minus those already delivered) with its ID, SLVERR,
  RDATA 0 and RLAST on the last; then the next entry. Entries are answered in acceptance order,
  so per-ID order holds, and a burst that was partly delivered before the reset is completed
  with its remaining beats. B and R error beats go out at one per cycle (after each retired
  entry the head needs one cycle per skipped hole).
* Responses that the port side had written into the B and R FIFOs but that the fabric side had
  not yet delivered are discarded; their transactions are still in the tables and get SLVERR.
  So every transaction gets exactly one complete response.
* In ``DRAIN``: as ``ERR``, except that new ARs wait, and new AWs wait unless their W burst has
  already been accepted (a burst that ran ahead of its AW). The response FIFOs are no longer
  discarded.
* ``RUN`` again when both tables are empty, the W pointer has reached the write tail and
  ``run`` is seen.

Subordinate port reset, what the subordinate (``m_``) sees: all valids and readys low from the
reset; after step 4 a fresh start: the AW, W and AR FIFOs are empty, so the first beat it sees
is one the fabric side wrote in ``RUN`` after the restart. Requests that were still in the
FIFOs at the reset never reach the subordinate (before or after it); the fabric side answers
them with SLVERR like every other transaction in flight.

Manager port reset (``HK_CDC_PORT_S``), what the fabric side ``m_`` sees (it is the manager of
the downstream interface):

* In ``ERR``: an AW or AR that was presented and not yet taken stays presented until taken
  (and then counts as issued); the rest of the AW and AR FIFOs is discarded. W: a beat that was
  presented and not yet taken stays until taken; then, for every issued AW whose W burst is
  incomplete, in issue order, the remaining beats are issued with WSTRB = 0, WDATA = 0 and WLAST
  on the last beat of the burst; the W FIFO is discarded. B and R are accepted at once
  (ready high) and discarded, and count down the outstanding counters. Nothing is written into
  the B and R FIFOs.
* In ``DRAIN``: the same, except that the AW, AR and W FIFOs are no longer discarded (the
  manager writes new requests into them from step 4); they wait.
* ``RUN`` again when both counters are 0, every issued burst is complete and ``run`` is seen;
  then the manager's new requests go out.

Manager port reset, what the manager (``s_``) sees: all valids and readys low from the reset;
from step 4 a fresh interface with empty B and R FIFOs. It never sees a response to a
transaction it issued before the reset. An AW, W beat or AR that the port side had accepted but
the fabric side had neither issued nor was presenting when it entered ``ERR`` vanishes: it never
reaches the fabric (an AW whose AW never went out has none of its W beats sent either).

Outstanding counts return to 0 in every case before ``RUN``.

Constraints (``syn/hk_cdc.sdc``)
--------------------------------

The fragment defines two procedures that the main SDC calls after creating the clocks, one per
converter instance, with the clock names as arguments: ``hk_cdc_axi <instance> <s_ clock> <m_
clock>`` and ``hk_cdc_apb <instance> <pclk clock> <aclk clock>``. The main SDC must not put the
clock pairs into asynchronous clock groups (that would false-path every crossing); every path
between the two clocks that the procedures do not name stays timed as a synchronous path, so a
crossing that bypasses the converters fails timing instead of being hidden. A pattern that
matches no cell is an error.

* Gray pointers (the pointer register to the first flop of the other side's ``hk_sync``):
  ``set_max_delay -ignore_clock_latency`` of one period of the faster clock, the OpenSTA form
  of ``-datapath_only`` (this OpenSTA has no ``-datapath_only``). The bits of one pointer must
  arrive within one sampling period so that a sample sees at most one changing bit.
* FIFO storage (the entry flops to the read-clock logic behind the read multiplexer): the same
  bound; the entry is read only after its pointer has crossed, at least 2 read cycles later.
* APB converter request and response registers (held stable while their flag is up, captured
  two or more cycles after the flag was synchronized): one period of the capturing clock.
* Every bounded path also gets ``set_false_path -hold``: the hold relation of two asynchronous
  clocks means nothing; the synchronizer or handshake guarantees a stable value at use.
* Handshake flags (``port_ok``, ``run``, ``ack``; APB ``req``, ``ack``, ``rdy``):
  ``set_false_path`` from the other clock into the first flop of their ``hk_sync`` (single bits
  that may be seen a cycle late). The APB converter's ``pc_ok`` and "fabric up" flags are
  launched in the receiving clock (by a flop that the other side's reset clears through a
  reset synchronizer) and need no exception.
* Reset synchronizers fed by the other domain's reset (the fabric reset into the port clock,
  the port reset into the fabric clock; in the APB converter ``presetn`` and the fabric reset
  into both clocks): ``set_false_path`` from both clocks to their asynchronous reset pins;
  assertion is asynchronous by design and the chain makes the release synchronous.

Checked with OpenROAD's OpenSTA (``$FLOW_HOME``, ASAP7 slow corner, ideal clocks) on netlists
of the stock synthesis step: ``hk_axi_cdc`` at a subordinate port (64-bit, ID 4, MAX_OUT 8; and
512-bit, ID 8, MAX_OUT 32), at a manager port (256-bit, ID 8, MAX_OUT 32), port clock 625 MHz
against 500 MHz, and ``hk_apb_cdc`` (125/500 MHz). The fragment is accepted; every cross-clock
path is in the max-delay group (none is left as a synchronous cross-clock path), no cross-clock
hold check remains, and all meet their bound (worst 1.03 ns of slack of 1.6 ns, on the AWLEN
read from the AW FIFO into the W-length FIFO at a manager port). The storage flops' own
write-clock paths keep their normal setup and hold checks. Same-domain worst slack of the
512-bit subordinate-port instance after synthesis: 1.05 ns of 2.0 ns (fabric clock, write-table
count) and 1.03 ns of 1.6 ns (port clock, R FIFO full flag), about 50,500 cells.

Synchronizer stages: 2 everywhere (``hk_sync`` default); MTBF rests on the ASAP7 flop's
resolution time at 625 MHz; a library with a synchronizer cell replaces the chain in
``hk_sync``.

APB clock converter (``hk_apb_cdc``)
------------------------------------

Parameters: none besides the fixed APB widths (16-bit address, 32-bit data).

* ``pclk`` side (APB4 subordinate towards the pins): at the first access phase (``psel`` and
  ``penable``) of a transfer it captures pwrite, paddr, pwdata, pstrb and pprot into a request
  register and raises ``req``; PREADY is low (wait states) until the response is back.
* ``aclk`` side (APB4 requester towards ``hk_regs``): when the synchronized ``req`` is high and
  ``ack`` is low, it drives a setup phase (psel) and then access phases (psel, penable) until
  ``hk_regs`` gives PREADY, captures PRDATA and PSLVERR into a response register and raises
  ``ack``. It lowers ``ack`` when ``req`` has fallen.
* ``pclk`` side: when the synchronized ``ack`` is high it drives PREADY high for one cycle with
  PRDATA and PSLVERR from the response register (the access ends), lowers ``req``, and takes the
  next transfer only after the synchronized ``ack`` is low again (4-phase handshake, every flag
  through ``hk_sync``).
* Latency at 125 MHz / 500 MHz: 2-3 aclk (sync) + 2 aclk (setup, access) + 2-3 pclk (sync)
  + 1 pclk (PREADY register). Measured with a zero-wait-state register block: PREADY is high in
  the 6th or 7th access-phase cycle. The return to idle takes 2-3 aclk + 2-3 pclk more and
  overlaps the next transfer's setup phase.

Resets. ``presetn`` resets the ``pclk`` side, the fabric reset the ``aclk`` side; either may be
asserted alone at any time, also in the middle of a transfer. Each side also takes the other
side's reset through a reset synchronizer of its own clock (``hk_reset_sync`` or
``hk_reset_sync_dual``: asserted at once, released after 2 edges of the receiving clock), whose
output resets one flag; the flag enters an ``hk_sync`` as data, so no reset net reaches logic.

* ``rdy`` (``aclk`` -> ``pclk``): the ``aclk`` side is idle (no access, no ``ack``) and sees the
  ``pclk`` side out of reset. It is cleared at once by either reset (``hk_reset_sync_dual`` of
  the fabric reset and ``presetn`` on ``aclk``) and raised again only after the "``pclk`` side
  up" flag (reset by the same synchronizer) has crossed back through its ``hk_sync``
  (``pc_ok``). The ``pclk`` side starts a transfer only while its synchronized ``rdy`` is high,
  its synchronized ``ack`` is low and it sees the fabric up.
* ``pc_ok`` on the ``aclk`` side: low at least from the 3rd ``aclk`` edge after ``presetn`` is
  asserted until the 5th edge after it is released. An access during which ``pc_ok`` was seen
  low (a request raised before the ``pclk`` reset, taken from the ``req`` synchronizer before or
  just after the reset) is finished on the register bus (APB requires it) and not acknowledged;
  an ``ack`` that is high when ``pc_ok`` falls is dropped.
* ``req`` is set at a start and cleared at the end of the transfer, and reset by ``presetn``
  and by the fabric reset (``hk_reset_sync_dual`` on ``pclk``): a fabric reset clears it at
  once and it stays low until the next start, so the ``aclk`` side, whose ``req`` synchronizer
  restarts from 0, never sees a request that was raised before its own reset.
* "fabric up" flag on the ``pclk`` side (reset by the fabric reset through ``hk_reset_sync`` on
  ``pclk``, synchronized by ``hk_sync``): while the ``pclk`` side waits for ``ack`` and sees the
  fabric down, it ends the transfer with PSLVERR and PRDATA 0 (PREADY for one cycle as usual).

Argument, ``presetn`` alone (time T): the ``req`` flop clears at T, and the ``aclk`` side's
``req`` synchronizer shows 0 to its logic from the 4th ``aclk`` edge after T; ``pc_ok`` is seen
low by the 4th edge too, and stays low at least until the 5th edge after the release. So every
access that the ``aclk`` side starts on the old request starts by the 3rd edge and is either
finished before ``pc_ok`` is seen low (its ``ack`` is then dropped by the 4th edge) or marked and
not acknowledged. ``rdy`` fell at T and rises only when ``pc_ok`` is high again and the side is
idle, after all of this; the ``pclk`` side, whose own ``rdy`` synchronizer restarts from 0,
therefore starts its first transfer after its reset only after every old ``ack`` has fallen,
and the only ``ack`` it can see is that of its own new transfer. This holds for any ratio of
the two clocks (it counts edges of each side, no time). An APB transfer cut by ``presetn`` is
gone on the pins (the requester was reset with it); its access ran once or not at all.

Argument, fabric reset alone (time T): the ``aclk`` side (state, ``ack``, ``rdy``) and the
register block are reset at T, and ``req`` clears at T, so after its release the ``aclk`` side
sees ``req`` low until the ``pclk`` side starts a new transfer, which needs ``rdy``: an access is
never run again. The ``pclk`` side sees the fabric down from at most 3 ``pclk`` edges after T
for at least 5 edges after the release; a transfer that was waiting for its ``ack`` ends then
with PSLVERR (its access ran once, completed or cut by the reset of the register block, or not
at all), unless the ``ack`` of a completed access had already crossed, in which case it ends
normally with that access's response. A transfer started in the 3 ``pclk`` cycles after T on
a stale ``rdy`` ends the same way.

Traffic that shows the two races (for directed tests at the top level, both configurations):

* ``presetn`` during a slow access: hold the register block's PREADY low for 40 ``aclk``
  cycles on an access (a register whose read takes wait states, or a testbench hook on
  ``hk_regs``' PREADY), pulse ``presetn`` for 2 ``pclk`` cycles while it is in its access
  phase, then issue a new read of a different register with a known value. Expected: the new
  read returns its own register's value (before the fix it returned the first access's data
  and the new access never reached ``hk_regs``: count the accesses at ``hk_regs``, which must
  be 2 with the new one's address last). Repeat with the pulse at each of the first 8
  ``pclk`` cycles after the first access phase, and with a write to a W1C bit as the second
  access (it must take effect exactly once).
* Fabric reset during an APB access: start a read of a read-to-clear register (or count
  accesses at ``hk_regs``) and pulse ``aresetn`` for 2 ``aclk`` cycles 0 to 12 ``aclk`` cycles
  after the first access phase, while ``presetn`` stays high. Expected: the transfer ends
  (PREADY) with either the register's value or PSLVERR, and ``hk_regs`` sees the access at most
  once (before the fix the access ran a second time after the reset). The next transfer after
  the fabric reset completes normally.

Lint waivers
------------

None beyond the file-level ones of ``lint/verilator_waivers.vlt``.

Verification status
-------------------

APB converter with the reset race fixes: the regs test passed in both configurations
(``dv/run_tests.sh``, bringup-min and smartnic-main, seed 1), and port_reset_mgr in
smartnic-main; the directed tests of the two races described above are not written yet (the
verification side writes them from this page), and the SDC fragment with the new exceptions
was not run through OpenSTA on a netlist.


Run on debug testbenches that are not part of the repository's tests: random AXI traffic
with random ready and valid on both sides, 64-bit data, 4 IDs for reads and writes and 4 more
for AtomicLoad writes (one AW in five, which return AWLEN + 1 R beats), bursts of 1 to 8 beats,
checking per-ID order, RLAST, R and W data and that every transaction completes; at 500/250,
500/625 (subordinate port) and 625/500, 250/500 (manager port), with 8 port-side resets per run
at random times and lengths (1 to 20 port cycles), 3 to 5 seeds each (about 75 us of simulated
time per run, 3,000 to 6,000 writes and as many reads): no error, tables and counters back to 0
at the end, and each run of a subordinate port saw 60 to 110 SLVERR B and 230 to 430 SLVERR R
beats. The asynchronous FIFO alone at the four clock pairs: one entry per cycle
of the slower clock with both sides always ready. The APB converter with a register model with
random wait states and random ``presetn`` pulses: every read returns the last written value.
Not run: AtomicSwap and AtomicCompare (only the beat count formula differs), exclusive
accesses, wide IDs and data in simulation (only lint and elaboration), formal proofs.

These debug runs were made while every FIFO had its read flag register and were not repeated
after the FIFOs with a commit lost theirs. Run on the current state, with the FIFO checker and
the converter checker bound to every instance: bringup-min clock_mix, clock_mix_alt, width_mix
(seeds 1, 2) and port_reset_sub (seeds 1 to 5), smartnic-main clock_mix, clock_mix_alt and
port_reset_sub (seeds 1 to 3), all passing; smartnic-main port_reset_mgr stops on the firewall
scoreboard's known defect before it judges the converter (the test list of known failures), and
bringup-min has no asynchronous manager port for it. ``make perf``, whose 8-to-8 benchmark runs
every port on the fabric clock: S4 W (from the manager port M4, through its converter) and S6 R
(through the converter of S6) 1.000 beats per cycle, where the flag register on both sides gave
0.889. Seeds 2 and 3 of bringup-min port_reset_sub each have a read that reaches the
subordinate while a write is in progress there and returns some of that write's bytes, and a
port reset that then cuts the write short: the testbench's memory image treats the bytes of such
a write as unknown in that read's expectation too (with either form of the flag).
