Atomic engine (hk_atomic_eng)
=============================

Function
--------

``hk_atomic_eng`` (``rtl/atomic``) executes AXI atomic transactions (AWATOP not zero) for a
subordinate that cannot (``HK_SUB_NATIVE_ATOMIC[s] = 0``). It sits in the subordinate node, on
the fabric clock and at the fabric width, between the firewall and the exclusive monitor
(subordinate node page, "Function"):
``hk_fw`` -> ``hk_atomic_eng`` -> ``hk_excl_mon`` -> [tracker point] -> ``hk_sub_port``.

Each atomic (AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare; AMBA AXI protocol
specification, "Atomic transactions") is taken off the AW and W streams into one of
``NUM_SLOTS`` slots and run as a read-modify-write towards the subordinate: an AR for the target
bytes, the operation on the returned data, then an AW and W with the result. Up to
``NUM_SLOTS`` atomics are in progress at once, each with its own address-range lock, its own
snapshot of the older overlapping transactions in the node's in-flight tracker, and its own
operand and result buffers; one pipelined ALU is shared by the slots. All other traffic,
exclusive accesses included, passes through on wires, held only where it overlaps a lock
(below). The engine's R and B responses merge with the responses from below.

Modules:

====================  ======================================================================
Module                Job
====================  ======================================================================
``hk_atomic_eng``     the unit: the decode of the request at ``s_aw``, slot reservation and
                      take, the AW pass-through with the lock decision, arbitration of the
                      slots' AW and of the ALU, the overlap of the monitor's parked reads
``hk_atomic_arp``     the AR path: pass or park at ``s_ar``, the choice of ``m_ar`` among the
                      held request, the slots' reads, the park and ``s_ar``; the wait of the
                      take for an AR presented at the reservation
``hk_atomic_wp``      the W path: the two W-order FIFOs, the routing of W bursts to a slot, to
                      ``m_w``, and of a slot's result beats
``hk_atomic_rb``      the R and B paths: the slots' read beats and write responses taken from
                      below, the slots' own responses, the merges (``hk_atomic_rsp``)
``hk_atomic_slot``    one atomic in progress: its state, lock range, tracker snapshot, fields,
                      container buffer, original-value and result buffer
``hk_atomic_dp``      the shared data path: the W and R lane shifts into a slot's buffers, the
                      pipelined ALU, the W beats of a slot's result
``hk_atomic_park``    the AR park buffer (``PARK`` entries)
``hk_atomic_dec``     classification and legality of an atomic AW, its lock range
``hk_atomic_rng``     a request's byte range in its 4 KiB page, and whether it leaves the page
``hk_atomic_ovl``     the overlap of a range with each slot's lock
``hk_atomic_rsp``     the response merge, one on R and one on B
====================  ======================================================================

Ports
-----

The stream ports of the subordinate-side units in the architecture specification, section
"Unit interfaces" (identical on ``hk_excl_mon``), packed as in ``rtl/include/hk_fabric.vh``:
``clk_i, rst_ni``; upstream (from the firewall) ``s_aw_*``, ``s_w_*``, ``s_b_*``, ``s_ar_*``,
``s_r_*``; downstream (towards the exclusive monitor or ``hk_sub_port``) ``m_aw_*``, ``m_w_*``,
``m_b_*``, ``m_ar_*``, ``m_r_*``, each ``valid``/``ready``, IDs of ``FID_W`` bits, payloads of
``HK_AX_W``, ``HK_W_W``, 2 (B resp) and ``HK_R_W`` bits. The port table is in the exclusive
monitor's unit page, section "Ports". The in-flight tracker's ports (subordinate node page,
"In-flight tracker"):

==========================  ==================================================================
Port                        Meaning
==========================  ==================================================================
``trk_rd_ovl_i[TRK_RD]``    the tracker's read entries that overlap the request at ``s_aw``
                            (query port ``HK_TRK_Q_ATOMIC``), without the entries that retire in
                            this cycle
``trk_wr_ovl_i[TRK_WR]``    the same for the write entries
``trk_rd_free_i[TRK_RD]``   one-hot or zero: the read entry that retires in this cycle
``trk_wr_free_i[TRK_WR]``   the same for the write entries
``trk_rd_prev_i[TRK_RD]``   one-hot or zero: the read entry allocated in the previous cycle (the
                            AR handshake at the tracker point one cycle before; a register)
``mon_pk_wait_i[MPARK]``    the exclusive monitor's park entries that hold a read not yet
                            forwarded (registered in the monitor; zero where the node has no
                            monitor)
``mon_pk_fwd_i[MPARK]``     one-hot or zero: the park entry whose read is forwarded in this
                            cycle (its handshake at the tracker point)
``mon_pk_page_i``,          per park entry: its read's page ``ARADDR[ADDR_W-1:12]``
``mon_pk_lo_i``,            (``MPARK*(ADDR_W-12)`` bits), first and last byte offsets in the
``mon_pk_hi_i``,            page (``MPARK*12`` bits each) and whether the range leaves the page
``mon_pk_wild_i``           (``MPARK`` bits), the range of section "Address-range hazard lock",
                            registered in the monitor when the read is parked
==========================  ==================================================================

The monitor's park ports exist because the tracker point is below the exclusive monitor: a read
that passed the engine and is parked in the monitor (an exclusive read waiting for its older
writes, or a read of a parked read's fabric ID) is older than every atomic taken after it but is
not yet in the tracker (section "Address-range hazard lock", "Older traffic").

Parameters
----------

=================  =================================================  ==============  ===========
Parameter          Meaning                                            smartnic-main   bringup-min
=================  =================================================  ==============  ===========
``FID_W``          fabric ID width, ``MGR_IDX_W + 1 + RID_W``         9               5
``MGR_IDX_W``      manager index width (fabric managers: the          4               2
                   managers and the debug manager)
``RID_W``          remapped ID width                                  4               2
``MGR_ID_W``       manager ID width                                   8               4
``ADDR_W``         address width                                      40              32
``DATA_W``         fabric data width                                  256             64
``USER_W``         AxUSER width                                       8               2
``NUM_SLOTS``      atomics in progress at once (``HK_ATOMIC_SLOTS``)  4               2
``TRK_RD``         the tracker's read entries (``HK_SUB_TRK_RD``)     32              8
``TRK_WR``         the tracker's write entries (``HK_SUB_TRK_WR``)    32              8
``PARK``           AR park buffer entries                             2               2
``MPARK``          the exclusive monitor's park entries (its          4               4
                   ``PARK``)
``WQ_DEPTH``       AWs whose W beats are not yet all passed, per      8               8
                   W-order FIFO
``R_REG``          1: R output register after the merge; 0: none      0               0
                   (grant-held select)
``B_REG``          the same on B                                      0               0
=================  =================================================  ==============  ===========

Defaults: ``NUM_SLOTS`` 2, ``TRK_RD`` and ``TRK_WR`` 8, ``PARK`` 2, ``WQ_DEPTH`` 8, ``R_REG`` and
``B_REG`` 1. ``R_REG`` and ``B_REG`` are set by the subordinate node (section "Response merge
and output registers"); in both shipped configurations they are 0.

Checks at elaboration (``ERROR: hk_atomic_eng: ...`` and ``$finish``): ``FID_W = MGR_IDX_W + 1
+ RID_W``; ``MGR_IDX_W``, ``RID_W`` at least 1; ``MGR_ID_W`` 1..32; ``ADDR_W`` 16..64;
``DATA_W`` a power of two, 64..1024; ``USER_W`` 1..64; ``NUM_SLOTS`` 1..8; ``TRK_RD``,
``TRK_WR`` 1..64; ``PARK`` 1..4; ``MPARK`` 1..16; ``WQ_DEPTH`` at least 1; ``R_REG``, ``B_REG`` 0 or 1.

Atomic transactions executed
----------------------------

Notation: ``BB = DATA_W / 8`` bytes per beat; outbound bytes ``OB = (AWLEN + 1) * 2^AWSIZE``
(the W data); inbound bytes ``IB`` (the original data and the bytes read and written). The
*container* is ``[C, C + OB - 1]`` with ``C`` = AWADDR aligned down to ``OB``.

================  ==============  ==========  =================================================
AWATOP            Transaction     IB          Legal (else: error, below)
================  ==============  ==========  =================================================
``01 e ooo``      AtomicStore     ``OB``      ``OB`` 1, 2, 4 or 8; AWLEN 0; AWADDR aligned to
                                              ``OB``
``10 e ooo``      AtomicLoad      ``OB``      as AtomicStore
``110000``        AtomicSwap      ``OB``      as AtomicStore
``110001``        AtomicCompare   ``OB / 2``  ``OB`` 2, 4, 8, 16 or 32; AWADDR aligned to ``IB``;
                                              if ``OB <= BB``: AWLEN 0; if ``OB > BB``: AWSIZE
                                              equal to ``log2(BB)`` (full-width beats),
                                              AWLEN + 1 = ``OB / BB``, and AWBURST WRAP when
                                              AWADDR is not aligned to ``OB`` (INCR or WRAP when
                                              it is)
other ``11xxxx``  reserved        -           never legal
================  ==============  ==========  =================================================

A multi-beat AtomicCompare must use full-width beats (the AMBA AXI protocol specification,
"Atomic transactions": a transaction of more than one transfer has AWSIZE equal to the data bus
width); one with a narrower AWSIZE is illegal, whatever its total size. ``e`` is AWATOP[3], the
endianness of an AtomicStore or AtomicLoad (1 = big-endian); ``ooo`` is AWATOP[2:0]: ADD, CLR,
EOR, SET, SMAX, SMIN, UMAX, UMIN. On a 64-bit fabric an AtomicCompare of 16 or 32 bytes spans 2
or 4 W beats; on a 256-bit fabric every legal atomic is one W beat.

Operands, with every value taken in memory byte order (byte 0 at the lowest address):

* AtomicStore, AtomicLoad, AtomicSwap: the operand ``D`` is the ``OB`` W bytes at the address.
* AtomicCompare: the compare value is the ``IB`` W bytes at AWADDR; the swap value is the other
  half of the container (AMBA AXI protocol specification, "AtomicCompare"). With AWADDR = ``C``
  the compare value is the lower half, with AWADDR = ``C + IB`` the upper half.
* The original value ``V`` is the ``IB`` bytes at AWADDR read from the subordinate.
* The container bytes are taken from their byte lanes (for a multi-beat AtomicCompare, beat by
  beat from the chunk of AWADDR, wrapping in the container); WSTRB of an atomic is not looked
  at.

Result written to the ``IB`` bytes at AWADDR:

=================  ==============================================================================
Operation          Result
=================  ==============================================================================
ADD                ``V + D`` modulo ``2^(8 IB)``
CLR                ``V AND NOT D``
EOR                ``V XOR D``
SET                ``V OR D``
SMAX, SMIN         the greater / smaller of ``V`` and ``D`` as two's-complement numbers
UMAX, UMIN         the greater / smaller as unsigned numbers
AtomicSwap         ``D``
AtomicCompare      the swap value if ``V`` equals the compare value (all ``IB`` bytes); otherwise
                   no write
=================  ==============================================================================

For ADD, SMAX, SMIN, UMAX and UMIN the bytes are a number in little-endian order (e = 0: byte 0
least significant) or big-endian order (e = 1: byte 0 most significant); CLR, EOR and SET are
bitwise and do not depend on e.

Read-modify-write sequence
--------------------------

All the engine's requests carry the atomic's own fabric ID (write-table bit 1): the AMBA AXI
protocol specification requires an atomic's ID to be unused by any other outstanding
transaction, and the write-table bit keeps it different from every read at the subordinate, so
the engine recognizes its own R and B by the ID. The other AX fields (cache, prot, qos, region,
user, manager ID) are copied from the atomic's AW; lock is 0 and atop 0.

1. *Reserve* (cycle 0): the atomic is at ``s_aw``, it overlaps no lock (otherwise it is held
   like any AW, below), a slot is free and the input W-order FIFO has room. The lowest free slot
   loads the atomic's fields and lock range; the lock holds from the next cycle. The atomic is
   not yet accepted (``s_aw_ready`` low). An illegal atomic skips the reservation: it is taken
   into a free slot at once, with no lock, no snapshot and no request below.
2. *Take* (cycle 1 at the earliest): ``s_aw_ready`` high. The slot registers its *snapshot*,
   the tracker's overlap vectors ``trk_rd_ovl_i`` and ``trk_wr_ovl_i`` for the atomic at
   ``s_aw``, and the exclusive monitor's park entries that hold a read not yet forwarded whose
   range overlaps the atomic's (``mon_pk_wait_i`` and the park ranges). The take waits while an AR that was presented on ``m_ar`` in the reserve cycle and
   not accepted is still unaccepted (it is older than the lock and is not withdrawn; once
   accepted it is in the tracker). Every AW that passed before the atomic has been accepted on
   ``m_aw`` (the atomic is at the head of AW, and the AW path is wires to the tracker point), so
   every older write is in the tracker at the take; the AR taken in the reserve cycle is too,
   and from cycle 1 the lock holds the overlapping ARs. From then on a snapshot bit is cleared
   when ``trk_rd_free_i`` / ``trk_wr_free_i`` shows that entry retiring; a park bit is cleared
   when ``mon_pk_fwd_i`` shows that read forwarded, and in the next cycle the read entry that
   the tracker allocated for it (``trk_rd_prev_i``, unless it retires in that cycle) is set in
   the snapshot, so the atomic then waits for that read's last beat like for any tracked read.
   The forward is the AR handshake at the tracker point, the latest signal of the node's
   request path, so the slot registers the move (one flag) instead of reading the allocation
   in the same cycle; the flag keeps the snapshot non-zero in the cycle between. The atomic's W beats
   are taken from the W stream (in AW order) into the slot's container buffer.
3. *Read*: when the snapshot is zero (every older overlapping transaction has completed,
   including the reads that were parked in the exclusive monitor at the take), the
   slot requests ``m_ar``: ``ARADDR`` = AWADDR, ``ARSIZE = log2(min(IB, BB))``,
   ``ARLEN = IB / BB - 1`` if ``IB > BB`` else 0, ``ARBURST`` INCR. The R beats (1, or 2 for a
   16-byte compare on a 64-bit fabric) are taken as they arrive: their original value ``V``
   (the ``IB`` bytes at AWADDR, shifted to byte 0) goes into the slot's value buffer; for
   AtomicLoad, AtomicSwap and AtomicCompare the beat goes on to the fabric in the same
   handshake (data and RLAST as returned, EXOKAY turned into OKAY), for AtomicStore it is
   consumed.
4. *Compute*: after the last R beat and the last W beat, the slot requests the ALU (section
   "Pipeline"); one slot enters per cycle. AtomicSwap and AtomicCompare finish in the issue
   cycle (the result is a copy of W bytes, the compare equality is one 128-bit compare), the
   arithmetic operations after three cycles. The result replaces ``V`` in the value buffer.
5. *Write* (skipped after a read error or a failed compare): the slot requests ``m_aw`` with
   the read's address, size, length and burst; then its W beats with the result in the byte
   lanes of the addressed bytes, WSTRB set on exactly those bytes (the other lanes carry copies
   of the result).
6. *Respond*: the write's B, when it arrives with the atomic's ID, goes on to the fabric as
   the atomic's B (EXOKAY turned into OKAY) and its handshake ends the lock and frees the slot.
   Without a write (read error, failed compare, illegal atomic) the slot presents its own B.

Responses, exactly:

==============================  ==========================================  =================
Case                            R beats (Load, Swap, Compare)               B
==============================  ==========================================  =================
read OKAY, write B OKAY         read beats, OKAY                            OKAY
read OKAY, write B error        read beats, OKAY                            the write's
                                                                            SLVERR / DECERR
read beat(s) with an error      read beats as returned, each with its own   resp of the first
                                resp; no write                              beat with an error
AtomicCompare, values differ    read beats, OKAY; no write                  OKAY
not legal (table above)         the R-beat rule below, data 0, SLVERR,      SLVERR
                                RLAST on the last; nothing is sent to the
                                subordinate
==============================  ==========================================  =================

R-beat rule, the same for every unit that answers an atomic with read data (this engine, the
firewall's denial and the manager node's decode-error responder; architecture specification,
"Error behaviour"): AtomicLoad, AtomicSwap and the reserved ``11xxxx`` codes get ``AWLEN + 1``
beats, AtomicCompare gets ``max(1, (AWLEN + 1) / 2)`` beats, AtomicStore none. For a legal
atomic this is the engine's read: one beat when ``IB <= BB`` (the original data in the byte lanes
of the addressed bytes), ``IB / BB`` beats otherwise (an AtomicCompare of ``AWLEN + 1`` beats
returns half as many). The engine presents an illegal atomic's R beats after its W beats have
been dropped, and its B after the last of them.

An EXOKAY from below (not expected: the engine's requests are not exclusive) counts as OKAY.

Address-range hazard lock
-------------------------

The lock makes the atomic indivisible with respect to all traffic that passes the engine:

* *Range*: the container ``[C, C + OB - 1]`` (at most 32 bytes, aligned), one per slot, held
  from the cycle after the reservation until the handshake of the write's B, or until the read
  ends the atomic (read error, failed compare).
* *Range of a request*: from AxADDR, AxLEN, AxSIZE, AxBURST, a superset of its bytes: INCR from
  AxADDR aligned to AxSIZE to that plus ``(AxLEN + 1) << AxSIZE`` minus one, WRAP the wrap
  container, FIXED one transfer (the exclusive monitor's unit page, section "Writes and
  overlap"). It *overlaps* a lock when it is in the lock's 4 KiB page (address bits
  ``ADDR_W-1..12``) and the offsets overlap, or whenever its range leaves its own page (illegal
  in AXI): such a request overlaps every lock, including one on the next page that the request
  runs into.
* *Later ARs*: an AR at ``s_ar`` that overlaps a lock, or that has the fabric ID of a parked AR,
  is *parked*: it is accepted into the park buffer (``PARK`` entries, its payload and range), so
  that later ARs that overlap no lock pass it. A parked AR is presented on ``m_ar`` when it
  overlaps no lock (the overlap is compared every cycle against the slots' locks, so a lock that
  starts while it is parked holds it too) and no older parked AR has its ID; ARs of one ID leave
  in their order. With the park buffer full, an AR that must be parked waits at ``s_ar`` (the
  ARs behind it wait with it).
* *Later AWs*: an AW at ``s_aw`` that overlaps a lock (an atomic included) stays at the head of
  AW until the lock ends; the AWs behind it wait with it. Rule and cost: a held write's W beats
  are at the head of the W stream from the firewall, ahead of every later write's, and AXI W
  data carries no ID, so a later AW can pass a held one only if the held one's W beats are
  buffered. That would take a W buffer for a whole burst per held AW (256 beats of
  ``DATA_W`` bits: 8 KiB at smartnic-main, behind the RAM wrapper); it is not built. The AW
  channel stalls only while an overlapping write waits, at most for one atomic's read and
  write below the engine.
* *Older traffic*: the atomic's read waits until its snapshot is zero: every read and write
  entry of the tracker that overlapped the atomic at the take has retired, and every read that
  was parked in the exclusive monitor at the take (below the engine, above the tracker point)
  and overlaps the atomic has been forwarded and has had its last R beat. The park entry's
  range is compared like a lock (same page and overlapping offsets, or either range leaving its
  page); at its forward the read's tracker entry replaces the park bit. Non-overlapping
  older traffic is not waited for. The tracker compares 64-byte lines with a folded page tag
  (subordinate node page, "In-flight tracker"), so a snapshot may hold an entry that does not
  overlap the bytes, never miss one that does.
* Valid stability: a pass-through AR presented on ``m_ar`` and not accepted when a lock starts
  stays presented until taken; it is older than the atomic and the take waits for it (step 2).
  A pass-through AW never sees a lock start while it is presented, because a lock starts only
  from the atomic at the head of AW.

Resulting order: the atomic is ordered after every overlapping transaction that passed the
engine before its reservation (a read still parked in the exclusive monitor below included),
and before every overlapping transaction that arrives after it. An exclusive write counts as a normal write here, and the exclusive monitor below sees the
engine's write (it clears the overlapping monitors). Atomics with disjoint containers run
concurrently; an atomic that overlaps another's lock waits at the head of AW like any write.

Pass-through traffic
--------------------

=====================================  ======  =================================================
Path                                   Cycles  Stage
=====================================  ======  =================================================
AW, AR: ``s_`` handshake to ``m_``     0       wires; valid gated by the lock and park
                                               decisions, computed from the request at ``s_``
                                               (the firewall's register)
AR from the park buffer                1 min.  the park register
W: ``s_`` handshake to ``m_``          0       wires; the beat leaves when the W-order heads
                                               say pass-through
B, R: ``m_`` handshake to ``s_``       0       ``R_REG`` / ``B_REG`` 0 (shipped
                                               configurations): the merge with the engine's
                                               responses is a grant-held select, no register
                                       1       ``R_REG`` / ``B_REG`` 1: output register
                                               (``hk_reg_slice``) after the merge
=====================================  ======  =================================================

One beat per cycle per channel. The engine has no AW, AR or W input register: the firewall's
input register is the node's only register on AW and AR above ``hk_sub_port`` (subordinate node
page, "Latency budget"). On ``m_ar`` a request presented and not accepted keeps the port; else
a slot's AR (round-robin among the slots), else a parked AR that may leave, else the AR at
``s_ar``. On ``m_aw`` a pass-through AW presented and not accepted keeps the port; else a slot's
AW (round-robin), else the AW at ``s_aw``. A slot requests each port once per atomic, so
pass-through traffic loses at most ``NUM_SLOTS`` cycles per atomic on each.

Write data order: an input W-order FIFO (atomic or pass-through, and the slot) is pushed at
each ``s_aw`` handshake; an output W-order FIFO (engine or pass-through, and the slot) at each
``m_aw`` handshake. A W burst at ``s_w`` goes to its slot's container buffer when the input
head says atomic; a pass-through W burst leaves when both heads say pass-through; a slot's W
beats leave when the output head names it. Both FIFOs are ``hk_fifo_sync`` of ``WQ_DEPTH``
entries and pop on WLAST; a full FIFO stalls the AW that would push it. A slot issues its AW
only with its result computed, so its W beats are ready when the output head reaches them.

Response merge and output registers
-----------------------------------

``hk_atomic_rsp`` merges the engine's own responses (a slot's B, an illegal atomic's R beats;
one slot at a time, round-robin, an illegal atomic's R burst kept whole) with the responses
from below, which include the engine's read beats of an AtomicLoad, AtomicSwap or
AtomicCompare and the engine's write B, forwarded as the atomic's:

* ``REG = 1`` (``R_REG``, ``B_REG`` = 1): the merge feeds an output register (``hk_reg_slice``,
  full); one cycle on the channel.
* ``REG = 0``: no register; the output is a 2:1 select between the engine's registers and the
  stream from below. A response from below presented and not taken holds the select (a
  one-bit register, set while it waits), so an engine response that becomes valid meanwhile
  waits behind it and the output stays stable, as the AMBA AXI protocol requires for a
  response that waits for READY. The engine holds its own response until taken.

The subordinate node sets ``REG = 0`` on R where ``hk_sub_port``'s R slice is in full mode (the
exclusive monitor between them passes R on wires behind the engine), and on B where the
exclusive monitor's B register or ``hk_sub_port``'s B slice is in full mode.

Per-ID order: an R beat from below whose ID is a slot's, while that slot waits for its read, is
the engine's; a B whose ID is a slot's while that slot waits for its write's B is the engine's.
Every other response passes. The atomic's ID is used by no other outstanding transaction (AXI
rule above), so taking the engine's responses out or forwarding them as the atomic's changes
the order of no ID's responses. The engine's own R beats (illegal atomics) may interleave with
other IDs' beats from below, as AXI allows for different IDs.

Pipeline
--------

The data path is shared by the slots; each step is a short logic depth for the 500 MHz fabric
clock:

=====  ========================================================================================
Step   Work
=====  ========================================================================================
W      each atomic W beat's container bytes, moved to byte 0 by halving on the container's
       aligned lane offset (one 2:1 select per offset bit, not a byte shifter), into its slot's
       32-byte container buffer
R      each R beat of a slot's read: ``V`` moved to byte 0 the same way, into the slot's 16-byte
       value buffer
E1     issue (one slot per cycle, round-robin): the slot's buffers selected; AtomicCompare: the
       compare and swap halves of the container, the 128-bit equality with ``V``, the swap
       value into the slot's result; AtomicSwap: ``D`` into the result; arithmetic: ``V`` and
       ``D`` cut to the inbound bytes, byte-reversed for big-endian, registered
E2     one 64-bit adder and the unsigned and signed 64-bit compares, in parallel (signed as
       unsigned with the sign bit of the inbound size inverted), and the result selected by
       AWATOP (bitwise operations, max/min by the compare flags, sum), registered
E3     the result cut to the inbound bytes, byte-reversed back for big-endian, into the slot's
       result
Wout   the slot's result repeated over its write beat (the inbound bytes are aligned, so every
       lane position they can take holds them; the lanes outside WSTRB are not looked at), with
       the strobes of the addressed bytes
=====  ========================================================================================

Latency of an atomic with no older overlapping traffic and no contention, derived from the RTL
(not measured in a unit simulation), cycles from the reservation (cycle 0): take 1, the
engine's AR 2, result 1 cycle (swap, compare) or 3 cycles (arithmetic) after both the last R
beat and the last W beat are in, the engine's AW in the cycle after the result, its W beats from
the cycle after the AW handshake, the atomic's B in the cycle of the write's B from below
(``B_REG`` 0), the lock released in the cycle after that handshake. The R beats of a Load, Swap
or Compare reach the fabric in the cycle they arrive from below (``R_REG`` 0).

Buffers and state, and why
--------------------------

* Per slot: state, the atomic's ID and AX fields, the lock range (page and two 12-bit offsets),
  the snapshot (``TRK_RD + TRK_WR + MPARK`` bits), the container buffer (32 bytes, the largest outbound
  data), the value buffer (16 bytes, the largest inbound data: ``V``, then the result), resp of
  the first read error. No R beat buffer: the engine's read beats are forwarded as they arrive.
* The ALU's stage registers: 2 x 64 bits after E1, 64 bits after E2.
* AR park buffer: ``PARK`` entries of the AR's ID, payload and range offsets. Two entries let
  one ID's held AR and one other held AR wait while the rest pass; a third held AR waits at
  ``s_ar``.
* Two W-order FIFOs of ``WQ_DEPTH`` entries of ``1 + clog2(NUM_SLOTS)`` bits.
* No per-ID counters: the in-flight tracker of the node keeps the older transactions.

Hazards and deadlock
--------------------

Every wait points from a younger request to an older one (subordinate node page, "Ordering
rules of the node"):

* A slot's read waits for tracker entries that were valid at its take: they are below the
  engine and retire without it (their W beats are ahead of every later burst's in the W order,
  their responses pass the merge, which the engine never blocks for long).
* A parked AR or a held AW waits for the locks of older atomics; a lock ends with the write's B,
  which depends only on the snapshot (older), the atomic's own W beats (ahead of the held AW's
  in the W stream, because the atomic was accepted first) and the subordinate.
* A slot's AW and W need ``m_aw`` and ``m_w``: a held AW is not presented, so it never occupies
  ``m_aw``; the slot's W entry in the output W-order FIFO follows only older bursts, whose W
  beats are ahead in the W stream or already in their slot.
* An atomic waiting for a free slot holds the AW channel behind it; the slots in progress need
  nothing from that channel.
* Valid stability: a request presented on ``m_ar`` or ``m_aw`` keeps the port until taken; the
  engine's own requests come from registers and stay until taken.
* Reads that passed the engine before the take but are still held in the exclusive monitor
  below (an exclusive read waiting for older writes, or a read of a parked read's fabric ID) are
  in the snapshot through the monitor's park ports, so the atomic's read is issued only after
  their last R beat. Such a read waits only for older writes, older parked reads of its ID, a
  monitor to arm (at most ``PROT`` cycles) and an exclusive write's decision, none of which
  waits for the engine, so the wait has no cycle.
* Reset: slot states, locks, flags, snapshots, park valid bits and FIFO state are reset; data
  buffers have no reset.

Timing
------

The pass-through AR and AW valid paths run from the firewall's register through the range
computation (a shift and a 16-bit add), ``NUM_SLOTS`` range compares and the park-ID compares,
the port selection, then through the exclusive monitor into ``hk_sub_port``'s slice; the
budget for this chain is about 1.2 ns of logic. The tracker's overlap vectors and the compare of
the atomic's container with the monitor's park ranges (registers; a page equality and two 12-bit
compares per entry) end in the slots' snapshot registers. The R and B paths from ``hk_sub_port``'s slices run through
``NUM_SLOTS`` ID compares and the select. The ALU's heaviest stage is E2 (one 64-bit add and
two 64-bit compares from registers into registers). Figures: section "Implementation figures".

Implementation figures
----------------------

``make synth-unit SYN_TOP=hk_atomic_eng SYN_CFG=smartnic_main SYN_PARAMS="FID_W 9 MGR_IDX_W 4
RID_W 4 MGR_ID_W 8 ADDR_W 40 DATA_W 256 USER_W 8 NUM_SLOTS 4 TRK_RD 32 TRK_WR 32 PARK 2
WQ_DEPTH 8 R_REG 0 B_REG 0"`` (ASAP7, slow corner, 2 ns clock, 600 ps input and output delays,
static timing before placement): 24,759 cells, 3,243 um2, 2,953 flops (budget 25,000 cells,
subordinate node page, "Area budgets per unit"); worst slack register to register +714.1 ps,
input to register +210.0 ps, register to output +418.3 ps, input to output -225.1 ps: 4
failing endpoints, on the pass-through path from ``s_ar_payload_i`` through the range
computation and the lock compare to ``s_ar_ready_o`` (the unit constraints leave 800 ps between
two 600 ps delays). In the node the path starts at the firewall's register and ends in the
tracker's flags and ``hk_sub_port``'s slices, and meets 500 MHz there (subordinate node page,
"Implementation figures": the request path into the tracker's read full flag +405.8 ps, into
the slots' snapshots +472.9 ps at smartnic-main). Not run: placement, routing, the fast corner
of the engine alone. An earlier version of the data path (byte shifters for the W and R capture
and the W output, the ALU select after E2) measured 27,901 cells.

Size after the split (non-blank, non-comment lines, port lists and parameter checks included):
``hk_atomic_eng`` 721, ``hk_atomic_arp`` 207, ``hk_atomic_wp`` 203, ``hk_atomic_rb`` 228 (the
engine was 947 before).

Limitations
-----------

* ``NUM_SLOTS`` atomics in progress; a further atomic waits at the head of AW.
* A held overlapping AW blocks the AWs behind it (rule and cost above).
* With ``PARK`` ARs parked, a further AR that must be parked blocks the ARs behind it.
* The engine relies on the AXI rule that an atomic's ID is not used by another outstanding
  transaction; a manager that breaks it can have a response taken for the engine's.

Observable properties
---------------------

For checkers and tests: pass-through requests, beats and responses are unchanged and in order
per ID; every atomic gets exactly one B and, for Load, Swap and Compare, the R beats of the
R-beat rule; memory after a sequence of atomics and normal accesses equals a reference model
that performs each atomic indivisibly between its take and its write, in the order above; no
request that overlaps a lock range is on ``m_ar``/``m_aw`` from the cycle after the
reservation to the end of the lock, except the engine's own and an AR that was being presented
in the reservation cycle; the engine's read is not issued while an older transaction that
overlaps the atomic is in flight below the engine, a read parked in the exclusive monitor
included. A transaction is in flight from its handshake at the engine's ``m_ar`` or ``m_aw``
to its last R beat or its B at the tracker point (section "Address-range hazard lock", "Older
traffic"). Older transactions that do not overlap the atomic may still be in flight when the
engine's read leaves.
