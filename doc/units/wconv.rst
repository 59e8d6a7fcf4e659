Width converters
================

This page describes ``hk_axi_upsizer`` and ``hk_axi_downsizer`` (``rtl/wconv``) and their
helper modules ``hk_wconv_slots`` (response slot table), ``hk_wconv_up_conv`` (the upsizer's
request conversion) and ``hk_wconv_dn_split`` (the downsizer's burst splitter). The AXI rules
cited are those of the AMBA AXI protocol specification; a section is named by its title.

Function and placement
----------------------

A width converter joins an AXI interface of one data width to an AXI interface of another, on
the fabric clock. Both sides carry the full AXI signal set of the port-side converters (the
architecture specification, section "Unit interfaces"): AW with AWATOP, W, B, AR and R, with
AxUSER and no WUSER, BUSER or RUSER. The upstream side (prefix ``s_``, an AXI subordinate) faces
the manager, the downstream side (prefix ``m_``, an AXI manager) faces the subordinate.

* ``hk_axi_upsizer #(ID_W, ADDR_W, USER_W, S_DATA_W, M_DATA_W, MAX_OUT)``, ``S_DATA_W <
  M_DATA_W``: a narrow upstream side, a wide downstream side.
* ``hk_axi_downsizer #(ID_W, ADDR_W, USER_W, S_DATA_W, M_DATA_W, MAX_OUT)``, ``S_DATA_W >
  M_DATA_W``: a wide upstream side, a narrow downstream side.

Placement at the top level: on a manager port whose width differs from the fabric, between the
port (or its clock converter) and ``hk_mgr_node``; on a subordinate port, between
``hk_sub_port`` and the port (or its clock converter). A port at the fabric width has no
converter. Instances of the shipped configurations:

================  ==========================  ==================  ======================
Configuration     Port                        Module              S_DATA_W -> M_DATA_W
================  ==========================  ==================  ======================
bringup-min       subordinate 2               downsizer           64 -> 32
smartnic-main     managers 0-4 (256-bit)      none                fabric width
smartnic-main     manager 5 (CPU, 128-bit)    upsizer             128 -> 256
smartnic-main     manager 7 (64-bit)          upsizer             64 -> 256
smartnic-main     manager 6 (512-bit)         downsizer           512 -> 256
smartnic-main     subordinates 0-3 (DDR)      upsizer             256 -> 512
smartnic-main     subordinate 7 (64-bit)      downsizer           256 -> 64
================  ==========================  ==================  ======================

Both modules are generic for data widths of 32 to 1024 bits (powers of two) and a ratio
``M_DATA_W / S_DATA_W`` (upsizer) or ``S_DATA_W / M_DATA_W`` (downsizer) of 2 to 16. ``ID_W``
is the AXI ID width at the place of the instance (the manager ID width on a manager port, the
fabric ID width on a subordinate port). ``MAX_OUT`` is ``HK_PORT_MAX_OUT`` of the configuration
(32 in smartnic-main, 8 in bringup-min).

Terms: the *narrow* side and the *wide* side; a *beat* is one data transfer; for the
downsizer a *piece* is one burst that it issues downstream for part of an upstream burst. NB
is the narrow bus width in bytes, WB the wide one, ``RATIO = WB / NB``. An upstream burst's
*container* is the wrap boundary of a WRAP burst, ``(AxLEN + 1) << AxSIZE`` bytes, aligned to
its size.

Fields passed unchanged
-----------------------

AxID, AxPROT, AxQOS, AxREGION, AxUSER and AxCACHE pass unchanged on every transaction and every
piece. AWATOP passes unchanged (an atomic is never split, see below). B and R carry the ID of
their transaction. AxADDR, AxLEN, AxSIZE, AxBURST and AxLOCK pass unchanged except where a rule
below changes them.

Upsizer rules
-------------

An upstream transaction is either *packed* or *unpacked*; it is never split and never merged
with another transaction, so exactly one downstream transaction follows each upstream one, in
the same order, with exactly one B or one R burst back.

A transaction is packed when all of these hold: AxCACHE[1] = 1 (Modifiable), AxLOCK = 0 (not
exclusive), AWATOP = 0 (not atomic; AR has none), AxLEN > 0, and AxBURST is INCR, or WRAP
whose container is at most WB or whose start address is aligned to WB. (From any other start
the last narrow beats of a WRAP fall into its first wide beat again, which a wide WRAP cannot
repeat; such a WRAP is unpacked.) An atomic is packed by its own rule (see "Atomics"). Several
narrow beats then share one wide beat:

* INCR: AxSIZE becomes ``log2(WB)``, AxADDR is kept (an unaligned start address is allowed for
  INCR), AxLEN becomes the number of wide beats that the burst's bytes touch, minus one:
  ``((AxADDR mod WB aligned down to 2^AxSIZE) + (AxLEN << AxSIZE) + 2^AxSIZE - 1) >>
  log2(WB)``. The wide burst covers exactly the wide-aligned blocks of the narrow burst, so it
  crosses no 4 KB boundary that the narrow burst does not cross (none).
* WRAP with a container larger than WB, start aligned to WB: AxBURST stays WRAP, AxSIZE
  becomes ``log2(WB)``, AxLEN becomes ``container / WB - 1`` (2, 4 or 8 beats, a legal WRAP
  length), AxADDR is unchanged. The wrap boundary is unchanged.
* WRAP with a container of at most WB: one beat, AxBURST INCR, AxLEN 0, AxSIZE =
  ``log2(container)``, AxADDR = the container's base. The beat reads or writes exactly the
  container.
* Write data: the narrow beats are written into a wide beat register at the byte lanes of their
  addresses (lane ``(address mod WB) / NB``), byte by byte where WSTRB is set, and the wide
  beat's WSTRB is the OR of the placed strobes. A wide beat is sent when the next narrow
  address falls into another wide beat, or on WLAST. A byte whose strobe is low is zero: the
  wide beat register is not cleared between wide beats or transactions, so the merge takes a
  byte of the register only where a strobe of the current wide beat has set it (without this,
  an earlier transaction's bytes, on a subordinate port another manager's, would reach the
  subordinate on strobe-low lanes). The same holds for an unpacked beat (its other lanes are
  zero) and for the lanes of a narrow beat whose own strobes are low.
* Read data: each wide R beat yields the narrow beats whose addresses it holds, in burst order,
  each with the wide beat's RRESP; RLAST is set on the narrow beat number AxLEN + 1 of the
  upstream burst (counted per transaction in its read slot). The downstream RLAST of a packed
  read is not needed: the count decides.

Otherwise the transaction is unpacked, following the rules for Non-modifiable transactions in
the specification's section "Memory attributes" (chapter "Transaction attributes"):
AxADDR, AxSIZE, AxLEN, AxBURST, AxLOCK and AxPROT are not changed, the transaction is not split
and not merged. As section "Narrow transfers" (chapter "Transaction structure", "Data read and
write structure") allows, the upstream beats become narrow transfers on the wide bus: each
narrow beat is one wide beat, its data and strobes on the wide byte lanes of its address (all
other strobes low), and each wide R beat yields one narrow beat from the lanes of its address,
with RLAST and RRESP of the wide beat. The address of each beat follows the burst type as in
section "Burst address": INCR steps by ``2^AxSIZE`` from the aligned start, WRAP wraps at the
container, FIXED repeats the start address. Exclusive accesses, FIXED bursts and single-beat
transactions are unpacked even when Modifiable; so is a WRAP larger than WB with
a start address not aligned to WB.

Traffic that shows the zero lanes (for a test): through an upsizer (smartnic-main S0-S3,
256 -> 512, or M7, 64 -> 256), a full-strobe write burst (every byte 0xA5, for example INCR4 at
the narrow size from a wide-aligned address) followed by a write of one narrow beat to the
other half of the same wide-aligned block, WSTRB with only its low byte set. At the
subordinate, the second write's wide W beat must carry WDATA 0 on every byte whose WSTRB bit is
low (without the masking it carries 0xA5 from the first write on the lanes the second write
does not strobe). The same with the two writes from two managers to one subordinate port shows
the cross-manager case; an unpacked (Non-modifiable) single beat shows it for unpacked writes.

Exclusive accesses (upsizer). An exclusive is unpacked, so it reaches the subordinate with
AxLOCK, its address, size and length, and the subordinate's exclusive monitor sees the same
bytes as the manager's. Its B (EXOKAY or OKAY) and its R beats pass unchanged.

Atomics (upsizer). An atomic (AWATOP != 0) is converted as one transaction, never split. The
specification's section "Atomic transactions" makes an atomic whose data (1 to 32 bytes, a
power of two) fits the data bus a single transfer of the data's size, so the upsizer packs it:
AxSIZE becomes ``log2(data bytes)`` and AxLEN 0 when the data fits a wide beat (always in the
shipped instances, whose wide side is at least 256 bits), otherwise AxSIZE ``log2(WB)`` and
AxLEN ``data bytes / WB - 1``. AWADDR and AWBURST are kept (an AtomicCompare whose address is
the upper half of its data keeps WRAP and its address). Its narrow W beats are merged into the
wide beat as for a packed write. An AtomicLoad, AtomicSwap or AtomicCompare also takes a slot
of the read response table at AW time; its wide R beats, which arrive on R with the AW's ID,
are unpacked into as many narrow beats as the upstream burst has (AWLEN + 1) for AtomicLoad and
AtomicSwap, and half as many (at least one) for AtomicCompare, whose read data is half its
write data; the lanes follow the addresses from AWADDR in steps of AWSIZE. RLAST is set on the
last of these narrow beats.

B (upsizer). One downstream transaction per upstream one: B passes unchanged.

Downsizer rules
---------------

A transaction whose AxSIZE is at most ``log2(NB)`` fits the narrow bus: it passes with its
address, length, size, burst and lock unchanged (one piece), each wide beat is one narrow beat
on the lanes of its address, each narrow R beat one wide R beat.

A transaction whose AxSIZE exceeds ``log2(NB)`` ("wide") is converted to narrow bursts of size
``log2(NB)``. The beats of one upstream beat are the narrow beats that its bytes touch: from
the upstream beat's first byte (the start address for the first beat of an unaligned INCR or
FIXED burst) to the end of its ``2^AxSIZE`` block. The pieces, all with the upstream ID, all
other fields as in "Fields passed unchanged":

* INCR: one INCR burst over the same bytes, split where it would exceed 256 beats. The split
  points are the boundaries aligned to ``256 * NB`` bytes (1 KB on a 32-bit bus, 2 KB on a
  64-bit bus; with NB of 16 bytes or more no split is ever needed, as no burst spans more than
  4 KB). An aligned split point is a multiple of ``2^AxSIZE``, so every piece ends at the end
  of an upstream beat, and no piece crosses a 4 KB boundary, which the upstream burst does
  not cross. At most 4 pieces.
* WRAP whose converted length ``(AxLEN + 1) << (AxSIZE - log2(NB))`` is 2, 4, 8 or 16: one
  WRAP burst of that length at the same address (aligned to NB, as it is aligned to AxSIZE) and
  the same container.
* Other WRAP: one INCR piece from the start address to the container's end, and, unless the
  start address is the container's base, a second INCR piece from the base to the byte before
  the start address. Each piece is at most 256 beats (a container is at most 16 wide beats)
  and lies inside the container.
* FIXED: AxLEN + 1 pieces, one per upstream beat, each an INCR burst from the start address to
  the end of its ``2^AxSIZE`` block.

Write data: each wide W beat is sent as its narrow beats, one per cycle, data and strobes from
the lanes ``(address mod WB) / NB``; WLAST is set on the last beat of each piece (the piece
FIFO gives each piece's length), and the upstream WLAST ends the transaction's W command. The
W beats of a piece may leave before its AW is accepted downstream (AXI allows W before AW):
the downsizer never waits for AWREADY, nor for the whole upstream W burst, before sending W.

Read data: narrow R beats are placed into the wide beat at the lanes of their addresses; the
wide beat is sent when the next narrow address falls into another ``2^AxSIZE`` block or on the
last narrow beat of the transaction; its RRESP is the worst RRESP of its narrow beats (order
DECERR, SLVERR, OKAY, EXOKAY, worst first), RLAST is set once, on the wide beat that holds the
last narrow beat of the last piece. Lanes of a wide beat that none of its narrow beats wrote
(a narrow transfer, the first beat of an unaligned burst) are zero: the slot's register is not
cleared between transactions, and without this an earlier transaction's data (on a
subordinate port, another manager's) would leave on them. Narrow beats of different IDs may
interleave; each
transaction assembles its wide beat in its own slot, so no interleaving within one ID is
created and wide beats of different IDs may interleave as the narrow ones did.

Write responses: the downsizer waits for the B of every piece and returns exactly one B per
upstream write, after the last piece's B, with the worst BRESP of the pieces (same order).
Below the converter each piece is a request of its own, judged by the firewall per piece:
across a commit some pieces may be performed and others denied, and the merged B is then the
worst response, DECERR (firewall and fault log page, "Points in time").

Exclusive accesses (downsizer). An exclusive converted to one piece of at most 16 narrow beats
keeps AxLOCK, and its response (EXOKAY or OKAY; for a read, per beat, merged as above) is
returned. An exclusive that needs several pieces (a FIXED burst of more than one wide beat, or
a WRAP of more than 16 narrow beats whose start address is not its container's base), or one
piece of more than 16 narrow beats (a 128-byte exclusive on a 32-bit narrow bus: the
specification's exclusive access restrictions allow at most 16 transfers), is issued with
AxLOCK = 0 on every piece: the specification's section "Exclusive accesses" lets an exclusive
access fail, and a normal access returns OKAY, so the merged response is OKAY (or an error),
which the manager reads as an exclusive failure. Such an exclusive read returns its data as a
normal read. Such an exclusive write is sent with WSTRB all low on every narrow beat, so it
changes no byte: a failed exclusive write leaves memory unchanged, as that section requires.

Atomics (downsizer). An atomic carries at most 32 bytes of write data (section "Atomic
transactions"), so its converted burst is at most 8 beats on the narrowest (32-bit) bus: one
INCR piece, or one WRAP piece of 2, 4 or 8 beats for an AtomicCompare whose start address is
not aligned to its data size. An atomic is therefore never split and keeps AWATOP. Its W beats
are sent as for any write. An AtomicLoad, AtomicSwap or AtomicCompare takes a slot in the read
response table at AW time; its narrow R beats, which arrive on R with the AW's ID, are placed
into the wide R beat at the lanes of the addresses of the AW burst from its start address, as
for a read; RLAST of the upstream R is set on the wide beat that holds the downstream RLAST.

Ordering and IDs
----------------

* Requests leave in arrival order on each of AW and AR; the downsizer issues all pieces of a
  transaction, in address order, before the next transaction. So per ID, downstream order is
  upstream order, and the subordinate returns the pieces of one ID in that order.
* W follows AW order: the W command FIFO is written in AW order and the W path takes its
  commands in that order.
* Responses are matched to their transaction by ID in the response slot table
  (``hk_wconv_slots``): the table keeps, per ID, the order in which the transactions were
  issued, and a response is given to the oldest open transaction of its ID. B and R of
  different IDs may arrive interleaved; each is processed against its own slot. Per-ID
  response order is the subordinate's order, which AXI requires to be issue order.
* The converters add no interleaving inside one ID: the upsizer sends all narrow beats of a
  wide beat before the next wide beat, and the downsizer sends a wide beat only when it is
  complete, both in arrival order of their ID.

Pipeline and latency
--------------------

Every channel enters through an ``hk_reg_slice`` and leaves through another (the upsizer's B
through one slice). With every slice full (the default of ``S_SLICE`` and ``M_SLICE``), every
output of both modules (valid, ready, data) comes from a register. Cycles from the input
handshake to the output valid, without backpressure, with every slice full:

=========================  ======  ==========================================================
Path                       Cycles  Stages
=========================  ======  ==========================================================
Upsizer AW, AR             2       input slice; conversion (length add) into the output slice
Upsizer W                  2       input slice; placement into the wide beat and, when the
                                   beat is complete, into the output slice. A packed wide beat
                                   leaves 2 cycles after its last narrow beat. The W command
                                   is written when the AW enters its output slice; when the W
                                   command FIFO is empty and the walker takes a new command in
                                   that cycle, the command goes straight into the walker's
                                   register (bypass), so the first W beat leaves 3 cycles after
                                   AW and W arrive together, and a burst whose AW arrives one
                                   cycle before its first W beat starts without an idle cycle.
Upsizer B                  1       one slice
Upsizer R                  3       input slice; slot lookup register; unpack into the output
                                   slice (one narrow beat per cycle)
Downsizer AW, AR           4       input slice; decode register (end offset, mode); piece
                                   generator register; output slice (one piece per cycle)
Downsizer W                2       input slice; lane select into the output slice (one narrow
                                   beat per cycle). A piece's W beats start one cycle after
                                   its AW is presented (5 cycles after AW and W arrive
                                   together).
Downsizer B                3       input slice; slot lookup register; merge into the output
                                   slice (the last piece's B only)
Downsizer R                3       input slice; slot lookup register; assembly into the output
                                   slice (a wide beat leaves 3 cycles after its last narrow
                                   beat)
=========================  ======  ==========================================================

W command bypass, why: without it the command of a burst reached the walker one cycle after
the burst's first W beat whenever the AW came only one cycle ahead of its data (a manager
that issues each AW one cycle before its W, the shape a new user tries first), and the W
input stalled for one cycle per such burst: 0.941 of the path's 32 bytes per cycle from M0 to
S0 in smartnic-main (one idle WREADY cycle in 17 at M0, right after every second AW at S0).
Traffic that shows it (for a test or the benchmark): a manager that presents each INCR8 AW
together with the last W beat of the previous burst (so the AW handshake is one cycle before
the burst's first W beat), 8 writes in flight, full-width beats, a zero-wait subordinate that
is always ready, through a 256 -> 512 upsizer (M0 -> S0 in smartnic-main, every port on the
fabric clock); W must carry one narrow beat per cycle (WREADY never low at the manager in the
steady state). Measured on a debug bench of ``hk_sub_conv`` alone (256 -> 512, with and
without the clock converter, not part of the repository's tests): 889 W beats in 1,000 cycles
before the bypass, 1,000 after.

Merged slices (``S_SLICE``, ``M_SLICE``). Each module takes two 5-bit masks in the order
{R, AR, B, W, AW} of the configuration's slice masks: ``S_SLICE`` for the slices on its upstream
side (AW, W and AR input, B and R output), ``M_SLICE`` for those on its downstream side (AW, W
and AR output, R input, and the downsizer's B input); 1 = full, 0 = bypass (wires). AW, W and B
must stay full (an elaboration check): the AW input slice keeps the atomic's read-slot
priority on registers, so no AR ready follows an AW pin. The configurations set them per port
(``HK_MGR_CONV_SLICE`` and ``HK_SUB_CONV_SLICE``, {M_SLICE, S_SLICE} per port) so that a
converter's stages merge with the port slices of the node it joins, instead of adding their
own:

* Manager port (M5, M6, M7 in smartnic-main): the node's full port slices register the
  fabric side. The converter bypasses its AR input and AR output slices and its R input slice
  (``S_SLICE`` = ``5'b10111``, ``M_SLICE`` = ``5'b00111``). The upsizer's AR conversion (one
  add of at most 16 bits and a shift, ``hk_wconv_up_conv``) and its read-slot allocation then
  lie between the AR pins and the node's AR slice, so AR adds no cycle; the downsizer's AR adds
  its decode and piece-generator registers (2). Behind the upsizer, ARREADY at the pins is the
  node slice's ready (a register) ANDed with registered slot and priority flags and with the
  QoS regulator's AR gate (a function of registers), which sits between the converter and the
  node; behind the downsizer it is the ready of its decode register (section "Handshakes and
  hazards", reset). R: the slot lookup register and
  the R output slice (2 cycles); the lookup compares the ID from the node's R slice register.
* Subordinate port (smartnic-main S0-S3 upsizers, S7 and bringup-min S2 downsizers): the
  node's full port slices register the fabric side. The converter bypasses its AR input and R
  output slices (``S_SLICE`` = ``5'b00111``) and its R input slice (``M_SLICE`` =
  ``5'b01111``; the slot lookup compares the ID at the port's R pins, or at the clock
  converter's R FIFO output, into the lookup register). The upsizer keeps its AR output slice
  (its conversion is combinational), so AR adds 1 cycle; the downsizer also bypasses its AR
  output slice (``M_SLICE`` = ``5'b00111``): its piece generator is a register, so the AR pins
  come from registers through the piece-length subtraction (at most 12 bits), and AR adds 2
  cycles (decode, generator). R adds 1 cycle (the lookup register) in both.

Cycles added to a path by the converter with these settings (the path without a converter
has AR 4 and R 3 in ``make test``, latency):

=========================  ======  ======  ================================================
Placement                  AR      R       Stages left
=========================  ======  ======  ================================================
Manager port, upsizer      0       2       R: lookup register, R output slice
Manager port, downsizer    2       2       AR: decode, piece generator; R: lookup, output
Subordinate port, upsizer  1       1       AR: output slice; R: lookup register
Subordinate port,          2       1       AR: decode, piece generator; R: lookup register
downsizer
=========================  ======  ======  ================================================

R stays above the requirements' 3 cycles behind every converter: the unpack (upsizer) or
assembly (downsizer) state is per transaction and found by an ID lookup, which needs its
register; moving it into the reorder buffer's tag, so that lane selection happens in the
reorder buffer's output stage, is not done (see the known-issues list). Measured figures are
in "Verification status" below.

Throughput: every stream moves one beat per cycle on its narrow side. The upsizer takes one
narrow W beat per cycle (a 256 -> 512 upsizer accepts one fabric beat per cycle) and sends one
narrow R beat per cycle; the downsizer sends one narrow W beat per cycle and takes one narrow
R beat per cycle. So the wide side of a converter runs at ``1 / RATIO`` of a beat per cycle
for packed or wide traffic, which is the same byte rate; a 512-bit DDR port at half the fabric
clock and the fabric at 32 bytes per cycle match. Address channels take one transaction (or
one piece) per cycle; back-to-back transactions have no idle cycle. Transactions in flight:
up to ``MAX_OUT`` reads and ``MAX_OUT`` writes (see Buffers); new requests wait only when a
table or FIFO is full.

Timing: the W paths hold the current W command (and, in the downsizer, the current piece
length) in registers loaded from their FIFOs, so no FIFO read multiplexer lies on a ready or
data path. Whether a narrow beat ends its wide beat is decided from the address register by an
AND of its bits between the transfer size and the wide (upsizer) or upstream-beat (downsizer)
boundary, with no adder; the address increment (at most 12 bits) only feeds the address
register. The deepest paths are the slot lookup (an ID compare per slot, a one-hot select and
the successor select of a slot freed in the same cycle), which ends in the lookup register, and
the response walker (a one-hot select of the slot's state, the lane decode and a RATIO-to-1
AND-OR data multiplexer into the output slice). The length and piece computations are adds of
at most 16 bits, one per stage.

Buffers
-------

===========================  ==========================  ========================================
Buffer                       Size                        Why
===========================  ==========================  ========================================
Input and output slices      2 entries per channel and   Registered valid, ready and data on
                             side                        both sides at one beat per cycle.
Upsizer W command FIFO       ``MAX_OUT`` entries         One entry per accepted AW whose W beats
                                                         are not all placed; W may lag its AW
                                                         by up to ``MAX_OUT`` transactions.
Upsizer write counter        ``clog2(MAX_OUT + 1)``      Writes from AW acceptance to the B
                             bits                        handshake: at most ``MAX_OUT`` in
                                                         flight, as for reads (the B itself
                                                         needs no table).
Upsizer wide W register      1 wide beat                 Collects the narrow beats of one wide
                                                         beat (packed writes).
Upsizer read slot table      ``MAX_OUT`` slots           One per read, or atomic with read
                                                         data, in flight: burst state to unpack
                                                         its R beats whatever the interleaving.
Downsizer W command FIFO     ``MAX_OUT`` entries         One entry per write transaction whose
                                                         W is not all sent.
Downsizer piece FIFO         ``MAX_OUT`` entries         One entry (length, last flag) per write
                                                         piece issued whose W is not all sent,
                                                         so W never waits for AWREADY.
Downsizer write slot table   ``MAX_OUT`` slots           One per write in flight: pieces still
                                                         to answer and the merged BRESP.
Downsizer read slot table    ``MAX_OUT`` slots, each     One per read (or atomic with read data)
                             with a lane-valid mask;     in flight.
                             the collected lanes in      Narrow beats of different
                             RATIO RAMs (``hk_ram_2p``,  IDs interleave, so each transaction
                             ``MAX_OUT`` words of        assembles its wide beat in its own
                             M_DATA_W bits each)         slot.
===========================  ==========================  ========================================

Area of the downsizer at manager port 6 of smartnic-main (``make synth-unit
SYN_TOP=hk_axi_downsizer SYN_PARAMS="ID_W 8 ADDR_W 40 USER_W 8 S_DATA_W 512 M_DATA_W 256
MAX_OUT 32"``, ASAP7, slow corner, every slice full): 105,804 cells and no RAM with the wide
beat register per slot in flops (32 x 512 bits); 43,193 cells and 8 RAM tiles (two lane RAMs
of 32 x 256 bits, each 4 ``fakeregfile_64x64`` tiles) with the lanes in RAM. Worst
register-to-register slack at 500 MHz +968.5 ps before, +843.3 ps after (the slot one-hot to
the forwarding flag's address compare); no failing endpoint in either.
With the out-of-reset flags (the same command, this state): 43,258 cells and 8 tiles, worst
register-to-register slack +794.1 ps (the R lookup's slot one-hot to the forwarding flag), no
failing setup endpoint. The upsizer of S0-S3 in smartnic-main (``make synth-unit
SYN_TOP=hk_axi_upsizer SYN_PARAMS="ID_W 9 ADDR_W 40 USER_W 8 S_DATA_W 256 M_DATA_W 512 MAX_OUT
32"``, this state): 34,376 cells, no RAM, +1038.2 ps, no failing setup endpoint. This page
sets no area budget for either converter (known issues).

Handshakes and hazards
----------------------

* AXI valid/ready on both sides; an output valid is held with its payload until taken (the
  output slices). No ready depends on a valid of the same side: the slices break every path.
* A request is taken from its input slice only when its resources are free in the same cycle:
  the upsizer's AW needs a W command FIFO entry and a write count below ``MAX_OUT`` (and, for
  an atomic with read data, a read slot),
  its AR a read slot; the downsizer's AW, when it leaves the decode register, needs a W command
  entry and a write slot (and a read slot for an atomic with read data), its AR a read slot.
  One read slot is allocated per cycle. While an atomic with read data waits for its
  resources (in the upsizer's AW input slice, in the downsizer's decode register), no AR takes
  a read slot: the atomic goes first, chosen from registers so that the slot table's ID
  compare does not follow the handshake logic. The atomic waits only for resources that W and
  the responses free, so the AR is delayed, never blocked. Exception in the upsizer: an AR
  already offered to its output slice and not yet taken keeps its offer (valid held until
  ready): a registered hold flag gives it the allocation port until the output slice takes it,
  and an atomic that arrives meanwhile waits for that handshake. The hold is set only for an
  AR offered while no atomic waits, so the atomic waits for at most one AR.
* W before AW upstream: the W path waits for its command, as AXI allows a subordinate to wait
  for AWVALID before WREADY. Downstream, W never waits for AWREADY (the piece FIFO is written
  when the piece enters the AW output slice). Deadlock: the AW path waits only for FIFO and
  table space, which W and the responses free without depending on new AWs.
* Response after free: the slot lookup and the freeing of a slot (last beat or last B) happen
  in consecutive stages. A response looked up in the cycle its ID's oldest slot is freed is
  given the next slot of that ID (the table's per-ID link), so no response is matched to a
  freed slot.
* A B or R whose ID has no open transaction (a protocol error of the subordinate) is taken and
  dropped.
* Downsizer R lanes in RAM: the lanes that a slot has collected for its current wide beat are
  kept in RATIO two-port RAMs (``hk_ram_2p``, one per narrow lane, ``MAX_OUT`` words of
  M_DATA_W bits), not in flops; the lane-valid mask stays in flops. A narrow beat that does not
  end its wide beat writes its lane at its slot's word; the beat that ends it is sent with the
  lanes read from the RAMs and is not written. The lanes of a beat are read at the edge at
  which the beat enters the lookup register (address: the slot that the lookup gives), so
  they are there with it in the assembly stage, and the read register holds them while the
  beat waits. Hazard: the beat leaving the lookup register may write its slot at the same
  edge at which the next beat of the same slot reads it; the RAM then returns the old word
  (``hk_ram_2p``: a read and a write of one address at one edge give the old word), so the
  written lane and its data are kept in a forwarding register for that edge and replace the
  RAM's lane. No other write can reach a slot between its read and its use (a slot's beats
  pass the lookup register one at a time). A lane that is stale or unwritten is masked to
  zero by the lane-valid flags. Traffic that exercises the forwarding (for a test): INCR reads
  of wide beats through a downsizer with the subordinate returning the narrow beats of one ID
  back to back (always valid), with ready always high upstream; every wide beat's data must
  be the concatenation of its narrow beats. Interleaving two IDs beat by beat exercises the
  RAM without forwarding.
* Reset: control state (slice valids, FIFO pointers, slot valid, head, tail and counters) is
  reset; data, address and ID registers have enables and no reset. Every ready that a
  converter drives on an input channel is low during reset and in the first cycle after its
  release, so a request or response presented at the first edge after the sender's reset
  (AMBA AXI, "Reset") waits and is not lost. A full input slice's ready is its registered flag
  (common cells page). Behind a bypassed input slice, the stage that takes the beat ANDs an
  out-of-reset flag into its ready (a flop that reset clears and the first clock edge after
  the release sets; the reset net reaches its reset pin only): the downsizer's decode register
  (``hk_wconv_dn_split``) on AR, and the slot lookup register on R in both converters.
  So at smartnic-main M6 ARREADY, and at smartnic-main S7 and bringup-min S2 RREADY, is low
  during reset and in the cycle after. The upsizer's AR with both its slices bypassed has no
  stage of its own: its ARREADY is the downstream ARREADY ANDed with registered flags, low
  whenever the node's is. In steady state the flags are 1 and add no cycle.

Write-burst gate (``hk_axi_wgate``)
-----------------------------------

Behind the upsizer of a manager port narrower than the fabric (smartnic-main M5, 128 bits, and
M7, 64 bits), ``hk_mgr_conv`` places ``hk_axi_wgate #(AW_W, W_W, DEPTH, MAX_OUT)`` between the
upsizer's AW and W outputs and the manager node. Why: the request crossbar grants an AW and
then the subordinate's W channel takes that burst's W beats in grant order (architecture
specification, "Ordering rules"). A narrow manager produces a fabric beat only every RATIO
cycles (packed) or sends narrow data in fabric beats one per cycle, so without the gate its granted
burst stalls the subordinate's W channel for the cycles the upsizer still needs to collect it
(the hotspot benchmark: 9 idle W cycles per 8-beat burst of the 64-bit manager, 3 per burst of
the 128-bit one).

* W: the upsizer's W beats (fabric width) enter a FIFO of ``DEPTH`` beats (``hk_fifo_sync``)
  and leave it in order; they may leave before their AW, as AXI allows and as the manager node
  accepts (its W slice waits for the route). ``DEPTH`` is per port (``HK_MGR_WGATE_DEPTH``, 16
  bits per manager port): 16 in both configurations, two of the longest gated bursts (INCR8 at
  the fabric width), so that the next burst collects while the previous one, collected, waits
  for its grant at a busy subordinate. ``HK_WGATE_DEPTH`` (16) is the gated ports' value that
  the testbench's arbitration share model reads.
* AW: the oldest AW waits until the last W beat of its burst has entered the FIFO. The upsizer
  sends W in AW order, so a counter of WLAST beats entered less AWs passed (signed) decides it:
  the AW passes while the counter is positive. An AW whose burst has not been collected passes
  only when that burst alone is longer than the FIFO (AWLEN + 1 > ``DEPTH``, from the AW's own
  AWLEN, an input of the gate) and the FIFO is full; such a burst behaves as without the gate.
  A FIFO full of earlier bursts' beats (W held at a busy subordinate, which is exactly the case
  under contention) no longer releases an AW whose burst fits: that AW would otherwise be
  granted with its data still to come and hold the subordinate's W channel. A presented AW
  stays presented until taken (a registered hold flag).
* Deadlock: the W FIFO fills from the upsizer, whose W path depends on its AW having entered
  its AW output slice, not on the AW's handshake at the gate (section "Pipeline and latency").
  For a burst that fits the FIFO, the beats ahead of it in the FIFO belong to AWs already
  passed, whose W the subordinates take without waiting for this AW, so the FIFO drains and
  the burst is collected. A longer burst passes once the FIFO is full. So an AW waiting at the
  gate always gets its burst's W beats or a full FIFO with its own beats.
* Traffic that shows the release rule (for a test): from M7 (64-bit) in smartnic-main, two
  INCR8 fabric-width writes (INCR32 at 64 bits each, or INCR8 of 256-bit data through the
  upsizer) to a subordinate whose W channel another manager holds busy, so that the first
  burst's beats fill the FIFO; the second AW must not reach the subordinate before its own
  WLAST has entered the gate (before the change it was released as soon as the FIFO was full).
  A burst longer than 16 fabric beats (INCR32 at 256 bits, from M5 as INCR64 at 128 bits) must
  still pass once the FIFO is full.
* Cost: W one cycle (the FIFO). AW: a burst's AW leaves in the cycle after its WLAST entered
  the FIFO, instead of before its first W beat, so it waits for the collection of the burst
  (one narrow beat per cycle: 8 cycles for an INCR8 of narrow beats, 32 for 8 fabric beats from
  the 64-bit manager); a write's completion (AW to B) grows by that time at an idle subordinate,
  and a busy subordinate spends no W cycle waiting for it. Reads are not affected. Measured
  (``make test``, test latency, smartnic-main, single writes of 1, 4 and 8 beats from M5, M6
  and M7, M6 without a gate): AW at the subordinate 9 to 13 cycles after the manager port's
  handshake (7 to 9 without the gate), first W beat 10 to 14 (8 to 11); measured before the
  release rule and the merged converter slices, not rerun since (see "Verification status").
  Storage: ``DEPTH`` x (FAB_DATA_W x 9 / 8 + 1) flops, 4,624 per gated port in smartnic-main
  at ``DEPTH`` 16 (2,312 at 8).
* Not done: cut-through (releasing the AW once the remaining narrow beats would arrive before
  the subordinate needs them, from the beats still missing, the port's ratio and the shortest
  AW-to-W path). The testbench's gate checker (the rule "an AW is first presented only when
  its burst is collected or the FIFO is full") would have to change with it, and that checker
  is written by the verification side from this page; the gate's AW latency therefore still
  includes the collection of the burst.
* Measured effect (``make test``, arb_hotspot, smartnic-main, all 8 managers on S4): W 1.000
  beats per cycle with TDMA and AxQOS priority on and with plain round-robin (0.910 and 0.843
  without the gate), R 0.942 unchanged; the target figures of ``make perf`` unchanged, its
  uniform-traffic reference figures R / W 0.267 / 0.250 (0.282 / 0.249 without the gate).

Parameters ``AW_W`` >= 1, ``W_W`` >= 2 (WLAST in bit 0), ``DEPTH`` >= 2, ``MAX_OUT`` >= 1, each
checked at elaboration. Ports: besides the AW payload, ``s_awlen_i`` carries the AW's AWLEN.

Parameters
----------

Checked at elaboration (``ERROR: <module>: ...`` and ``$finish``): ``ID_W`` 1..32, ``ADDR_W``
12..64, ``USER_W`` 1..64, ``S_DATA_W`` and ``M_DATA_W`` powers of two in 32..1024, a ratio of 2
to 16 in the module's direction, ``MAX_OUT`` 2..64.

Verification status
-------------------

Runs (``dv/run_tests.sh``; the converter tests that this page describes are not written
yet), this state first:

* With the out-of-reset flags on the input readies (section "Handshakes and hazards", reset):
  bringup-min width_mix (seeds 1, 2), clock_mix, port_reset_sub (seeds 1 to 3),
  reset_under_traffic (seeds 1, 2), smoke and latency, 10 runs passed; smartnic-main
  width_mix, port_reset_mgr and latency passed. Latency (test latency): synchronous ports
  without a converter AR 4 and first R beat 3 in both configurations; width converter at S2
  AR 6 and R 5; at the smartnic-main manager ports AR 4 to 6 (mean 4.67) and R 5 to 6; at S7
  AR 6 and R 7. A bench of the whole block with every valid low (not part of the
  repository's tests) that records, for every ready pin, the first ``aclk`` edge at which it
  is high (the first edge that samples ``aresetn`` high counted as the 1st): every ready pin
  of a synchronous port at the 4th in both configurations (smartnic-main M6 ARREADY and S7
  RREADY included), those behind a clock converter later (bringup-min S1 and smartnic-main
  S0-S3 and S6 at the 17th, M4 at the 14th); the same bench on the bringup-min tree without
  the flags gave S2 RREADY high during reset. ``dv/unit/wconv/run.sh``: 8 runs passed, every
  narrow side at 1.000 beats per cycle in the rate test.
* ``dv/unit/wconv/run.sh`` (every converter instance of the unit testbench, every slice full,
  the checkers bound): 8 runs passed, the steady-state rates 1.000 beats per cycle on every
  narrow side, with the downsizer's lanes in RAM.
* bringup-min, with the per-port slice masks, the gate's release rule, the lanes in RAM and the
  downsizer's AR output slice bypassed at S2: smoke, regs, latency, throughput, width_mix,
  clock_mix, clock_mix_alt, port_reset_sub (seeds 1 to 3), rand_traffic (seeds 1 to 3),
  tdma_share and arb_badprog, 16 runs passed. Latency (test latency), width converter at S2:
  AR 6 and first R beat 5 (8 and 7 before); the R figure includes the collection of a wide
  beat from its two narrow beats.
* smartnic-main, with the per-port slice masks of the first attempt (the downsizer's AR output
  slice of S7 still full), the zero lanes and the W command bypass, before the gate's release
  rule and the lanes in RAM: smoke, latency, regs, width_mix, clock_mix, clock_mix_alt and
  port_reset_mgr passed. Latency: width converter at the manager port AR 4 to 6 (mean 4.67;
  4 through the upsizers, 6 through the downsizer of M6), first R beat at most 6; width
  converter at S7 AR 7 and R 7 (8 and 9 before; the R figure includes the collection of a wide
  beat from its four narrow beats). ``make perf``'s perf_one_to_one (``PERF=1``): M0 -> S0
  W and R 1.000 of the path's 32 bytes per cycle; its managers do not issue the AW one cycle
  before the W data, so it does not show the bypass's effect (the benchmark lacks that traffic
  shape); the S0-S3 and S5 target lines fail as listed in the known issues (0.500 beats of the
  subordinate's width at the narrowest bus).
* The W command bypass: a debug bench of ``hk_sub_conv`` alone (256 -> 512, with and without
  the clock converter; AW presented with the previous burst's last W beat, INCR8, 8 in flight,
  zero-wait subordinate), not part of the repository's tests: 889 W beats in 1,000 cycles
  before, 1,000 after.

Not run: the gate's release rule (and its depth of 16), the lanes in RAM and the second
latency attempt at smartnic-main (the top-level build of that state did not finish in the time
available and was stopped; the gate's rule was checked only on a debug bench of
``hk_axi_wgate`` alone, not part of the repository's tests: a burst that fits waits while the
FIFO is full of earlier bursts, a longer one passes at full), the traffic shapes written above
for the zero lanes and the gate, and ``make synth`` of a whole configuration with the merged
slices (only the downsizer alone was synthesized).

Not handled
-----------

* AXI3 write interleaving (W beats of different transactions mixed): not AXI4, not supported.
* The lanes of an AtomicCompare's read data are taken from AWADDR onwards (the compare value's
  location); a subordinate that returns them elsewhere is not supported.
* A downstream response with more beats than the transaction expects: the extra beats of a
  packed upsizer read, or beats after the downsizer's last piece, are matched to the next open
  transaction of the ID (or dropped if there is none). The converters do not check subordinate
  protocol errors.
