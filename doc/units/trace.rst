Transaction trace (``hk_trace``)
================================

Function
--------

``hk_trace`` (``rtl/trace``) records selected transaction events of the fabric as fixed-size
packets into a ring in a trace RAM, on the fabric clock. A filter selects the events; each
selected event becomes one packet of one RAM word (``HK_TRACE_ENTRY_W`` = 128 bits) with a
timestamp from the shared time base ``top_time``, the manager, the subordinate, the ID, the
address, the burst attributes, the response and the latency. Software programs the unit and
reads the ring through its register block on the register bus (``rb_*``, range 0x3100 -
0x33FF, "Hickory-AXI registers", section "Trace registers").

The unit observes only. It has no ready output towards the fabric, so it never stalls traffic:
when more events are selected than it can queue, it drops them, counts them in a lost-packet
counter and writes a marker packet into the ring.

======================  ==========================  ==========================
Value                   smartnic-main               bringup-min
======================  ==========================  ==========================
Ring entries            512 (8 KB of 128-bit        256 (the requirements'
(``HK_TRACE_ENTRIES``)  words, the requirements'    256-entry trace buffer)
                        trace SRAM)
Entry width             128 bits                    128 bits
Managers observed       8 (32 event sources)        2 (8 event sources)
Source queue depth      2 packets per source        2 packets per source
======================  ==========================  ==========================

The bringup-min ring keeps the requirements' 256 entries: with 2 managers the event rate is a
quarter of smartnic-main's, so a ring of half the size covers a comparable time window.

Files and modules
-----------------

==================  ===========================================================================
Module              Function
==================  ===========================================================================
``hk_trace``        Unit top: one ``hk_trace_mgr`` per manager, the round-robin merge over the
                    managers, ``hk_trace_ring``, ``hk_trace_regs``.
``hk_trace_mgr``    One manager's four event sources (``hk_trace_src_req``,
                    ``hk_trace_src_rsp``: the filter in the observation cycle, one
                    source queue ``hk_fifo_sync`` per source), round-robin pick (``hk_rr_arb``)
                    that offers one queued record to the merge over the managers.
``hk_trace_ring``   Ring writer: the packet format (record to 128-bit entry, full TIME), marker
                    insertion, write pointer, wrap and stop-when-full, the one-port trace RAM
                    (``hk_ram_1p``), the lost-packet counter, the software read port of the
                    RAM.
``hk_trace_regs``   Register block on the register bus; control state (ACTIVE, triggers),
                    status, filter and trigger configuration, the read window; the interrupt
                    pulse.
==================  ===========================================================================

Shared names (packet fields, event types, register offsets, field positions) are in
``rtl/include/hk_trace.vh``.

Parameters
----------

``NUM_MGR`` (1 to 8, the manager ports: the top level passes ``HK_NUM_MGR``, not the fabric
managers' ``HK_NUM_FMGR``), ``NUM_SUB`` (1 to 8), ``SUB_IDX_W``, ``ADDR_W`` (1 to 40), ``MGR_ID_W``
(1 to 8), ``ENTRIES`` (``HK_TRACE_ENTRIES``, a power of two, 4 to 65536), ``ENTRY_W``
(``HK_TRACE_ENTRY_W``, must be 128), ``SRC_DEPTH`` (source queue depth, 1 to 8; 2 in both
configurations), ``LAT_DELAY`` (0 to 3: cycles from a response handshake at the manager node's
fabric-side AXI to the latency unit's ``lat_*_valid`` pulse for it). Each limit is checked at
elaboration (``ERROR: hk_trace: ...``); the limits come from the packet fields below.

Ports
-----

=============================  =================================================================
Port group                     Ports
=============================  =================================================================
Clock, reset                   ``clk_i`` (fabric clock), ``rst_ni``
Time base                      ``time_i[32]`` (``top_time``)
Requests issued (per manager   ``req_aw_valid_i[NUM_MGR]``, ``req_aw_ready_i[NUM_MGR]``,
m, at the request crossbar's   ``req_aw_sub_i[NUM_MGR][SUB_IDX_W]``,
input)                         ``req_aw_addr_i[NUM_MGR][ADDR_W]``, ``req_aw_len_i[NUM_MGR][8]``,
                               ``req_aw_size_i[NUM_MGR][3]``, ``req_aw_burst_i[NUM_MGR][2]``,
                               ``req_aw_id_i[NUM_MGR][MGR_ID_W]``; ``req_ar_*`` the same
Decode-error requests (per     ``derr_aw_valid_i[NUM_MGR]``, ``derr_aw_addr_i[NUM_MGR][ADDR_W]``,
manager)                       ``derr_aw_id_i[NUM_MGR][MGR_ID_W]``; ``derr_ar_*`` the same
Responses (per manager, at     ``rsp_b_valid_i[NUM_MGR]``, ``rsp_b_ready_i[NUM_MGR]``,
the manager node's fabric-     ``rsp_b_id_i[NUM_MGR][MGR_ID_W]``, ``rsp_b_resp_i[NUM_MGR][2]``;
side AXI)                      ``rsp_r_valid_i[NUM_MGR]``, ``rsp_r_ready_i[NUM_MGR]``,
                               ``rsp_r_last_i[NUM_MGR]``, ``rsp_r_id_i[NUM_MGR][MGR_ID_W]``,
                               ``rsp_r_resp_i[NUM_MGR][2]``
Latency (per manager, from     ``lat_wr_valid_i[NUM_MGR]``, ``lat_wr_cycles_i[NUM_MGR][16]``,
the latency unit)              ``lat_rd_valid_i[NUM_MGR]``, ``lat_rd_cycles_i[NUM_MGR][16]``
Triggers                       ``trig_fault_i``, ``trig_perf_i`` (one-cycle pulses)
Register bus                   ``rb_req_i, rb_write_i, rb_addr_i[16], rb_wdata_i[32],
                               rb_strb_i[4], rb_prot_i[3]``; ``rb_ack_o, rb_rdata_o[32],
                               rb_err_o``
Interrupt event                ``irq_o``: one-cycle pulse, to IRQ_STATUS bit ``HK_IRQ_TRACE``
=============================  =================================================================

The request and response groups carry the observed channels' valid and ready (and RLAST for
R) as they are at the observation point; ``hk_trace_mgr`` forms each event's handshake
qualifier from them (``req_aw_valid_i && req_aw_ready_i``, the same for AR and B, and
``rsp_r_valid_i && rsp_r_ready_i && rsp_r_last_i``), so the top level connects them by wire
only. The fields beside them are read in the handshake cycle only. ``derr_*_valid_i`` is a
qualifier itself, high for one cycle per event.

Events and observation points
-----------------------------

Per manager m there are four event sources, so at most ``4 x NUM_MGR`` events per cycle:

==========  ===================================================================================
Source      Event and observation point
==========  ===================================================================================
WR_REQ      A write request issued to the fabric: the AW handshake at the request crossbar's
            input from manager node m (``top_aw_valid[m]`` and ``top_aw_ready[m]``), with the
            decoded subordinate ``top_aw_sub[m]`` and the AX payload's address, AxLEN, AxSIZE,
            AxBURST and manager ID. Or a decode-error write: the cycle in which manager node
            m's error responder takes the AW (``derr_aw_valid``, with address and manager ID).
            Both come from the one output of the write remapper, so at most one per cycle.
RD_REQ      The same for AR (``top_ar_*``, ``derr_ar_*``).
WR_RSP      A B handshake at manager m's fabric-side AXI (``mgc_bvalid``, ``mgc_bready``), with
            BID (the manager ID) and BRESP. Decode-error writes give their DECERR B here too.
RD_RSP      The R handshake with RLAST at manager m's fabric-side AXI (``mgc_rvalid``,
            ``mgc_rready``, ``mgc_rlast``), with RID and the RRESP of that last beat. An atomic
            that returns data gives an RD_RSP event too: its R beats carry the AW's ID here;
            the latency unit gives no read pulse for them, so its packet has LAT_VALID = 0.
==========  ===================================================================================

The time of an event is the ``top_time`` value of its observation cycle. A request is taken
when it enters the crossbar (after decode and ID remapping, so at least two cycles after its
manager-port handshake, later when the arbiter makes it wait); a response when it leaves the
manager node towards the manager-port conversion, the point where the latency unit measures.

Latency: the latency unit (the performance monitor's, one per manager) gives
``lat_wr_valid[m]`` with ``lat_wr_cycles[m]`` for each B
handshake and ``lat_rd_valid[m]`` with ``lat_rd_cycles[m]`` for each RLAST handshake at the same
interface, ``LAT_DELAY`` cycles after it. The unit delays each response event by ``LAT_DELAY``
cycles and pairs it with the latency pulse of that cycle: LAT_VALID = the pulse was present,
LATENCY = its cycle count (saturating at 0xFFFF, as the latency unit gives it); without a pulse
LAT_VALID = 0 and LATENCY = 0. The event's time stays that of the handshake.

The response observation point carries no subordinate and no address: response packets have
SUB = 0 and ADDR = 0, and the subordinate mask and the address window do not apply to them
(see "Filter"). Software pairs a response with its request by manager, direction and ID: per
manager, direction and ID the responses come in request order (the architecture
specification, "Ordering rules", rule 2).

Filter
------

The filter is the registers FILT_CTRL, FILT_MGR, FILT_SUB, FILT_ID and FILT_ADDR_* ("Trace
registers"). An event is *admitted* when the trace is active (STATUS.ACTIVE = 1) in its
observation cycle and all of the following hold:

* its class is enabled: FILT_CTRL.REQ_EN for WR_REQ/RD_REQ, FILT_CTRL.RSP_EN for WR_RSP/RD_RSP;
* its direction is enabled: FILT_CTRL.WR_EN for WR_REQ/WR_RSP, FILT_CTRL.RD_EN for
  RD_REQ/RD_RSP;
* manager mask: FILT_MGR bit m is 1;
* ID match: ``(ID & ID_MASK) == (ID_MATCH & ID_MASK)`` (ID_MASK = 0 admits every ID);
* requests only: subordinate mask: FILT_SUB bit s is 1 for a request decoded to subordinate s,
  FILT_SUB bit 8 (DERR) is 1 for a decode-error request;
* requests only, when FILT_CTRL.ADDR_EN = 1: ``ADDR_LO <= AxADDR <= ADDR_HI`` (unsigned, the
  address zero-extended to the 40 bits of the bounds in every configuration, bounds included;
  ADDR_LO > ADDR_HI admits no request);
* responses only, when FILT_CTRL.ERR_ONLY = 1: the response is SLVERR or DECERR (OKAY and
  EXOKAY are not errors). ERR_ONLY does not act on requests; REQ_EN = 0 with ERR_ONLY = 1
  records error responses only.

At reset the filter admits every event (FILT_CTRL = 0x0F, all masks set, ID_MASK = 0, window
off). The filter is applied in the event's observation cycle with the filter registers' values
of that cycle (for a response: of the cycle LAT_DELAY cycles after its handshake, where it
meets its latency pulse). A write to a filter register takes effect at the edge that starts its
acknowledge cycle, so it acts on the events observed from the acknowledge cycle on (responses:
whose handshake is LAT_DELAY cycles before or later). The filter registers should still be
changed while the trace is stopped, so that one trace holds one selection.

Every admitted event is either written to the ring as a packet or counted in TRACE_LOST; no
other outcome exists. This is the unit's invariant for checking: over any run, packets written
(not counting markers) + TRACE_LOST = admitted events.

Packet format
-------------

One packet is one 128-bit RAM word, read as four 32-bit words DATA0 - DATA3 (DATA k = bits
``[32k+31:32k]``). Fields that a packet type does not use are 0.

=====  =======  =============  ====================================================================
Word   Bits     Field          Meaning
=====  =======  =============  ====================================================================
0      31:0     TIME           ``top_time`` of the event's observation cycle; of a marker: the
                               cycle in which the writer takes it (the RAM write follows)
1      2:0      TYPE           1 WR_REQ, 2 RD_REQ, 3 WR_RSP, 4 RD_RSP, 7 LOST (marker); 0, 5, 6
                               are not used (an entry with TYPE 0 was never written by the unit)
1      3        DERR           request decoded to no subordinate (decode error); SUB, LEN, SIZE
                               and BURST are 0 for it
1      6:4      MGR            manager port index (0 to 7; the trace observes the manager ports
                               only, not the debug manager, fabric manager ``NUM_MGR``)
1      7        LAT_VALID      responses: LATENCY holds the latency unit's value
1      10:8     SUB            requests: subordinate index (0 with DERR)
1      11       (0)
1      13:12    RESP           responses: BRESP, or RRESP of the last R beat
1      15:14    BURST          requests: AxBURST
1      23:16    ID             manager ID (AxID, BID, RID at the manager node), zero-extended
1      31:24    LEN            requests: AxLEN
2      31:0     ADDR[31:0]     requests: AxADDR bits 31:0. LOST: the number of admitted events
                               dropped since the previous marker (or since CLEAR), saturating at
                               0xFFFF_FFFF
3      7:0      ADDR[39:32]    requests: AxADDR bits 39:32 (0 where ADDR_W <= 32)
3      10:8     SIZE           requests: AxSIZE
3      15:11    (0)
3      31:16    LATENCY        responses: fabric cycles from the AR/AW handshake to the response
                               handshake at the manager node's fabric-side AXI (latency unit)
=====  =======  =============  ====================================================================

Queues, merge and loss
----------------------

::

   per manager m:
    WR_REQ --> filter --> queue (SRC_DEPTH) --------------\
    RD_REQ --> filter --> queue (SRC_DEPTH) ---------------+--> rr pick (record) --\
    WR_RSP --> delay LAT_DELAY --> filter + latency --> queue --+                   |
    RD_RSP --> delay LAT_DELAY --> filter + latency --> queue --/                   |
   managers 0 .. NUM_MGR-1 ------------------> rr pick (record + MGR) ----------+
      --> ring writer (format, TIME, marker, pointer, full) --> RAM request register
      --> trace RAM (1 port)

* Filter and capture: in the observation cycle the filter decides on the observed fields and
  ACTIVE of that cycle, and an admitted event is written into its source queue in that cycle,
  with its fields and the low ``HK_TRC_TLO_W`` (10) bits of ``top_time`` of that cycle (TLO):
  the queue's entries are the capture registers. The event's handshake qualifier drives only
  the queue's push; the filter's compares load the observed fields (register outputs of the
  remapper and of the node's response path).
* Source queue: one ``hk_fifo_sync`` of SRC_DEPTH records per source (first word fall-through,
  a pushed record is at the head in the next cycle; a push and a pop in one cycle when it holds
  1 to SRC_DEPTH - 1 records). An admitted event that finds its queue full is dropped and
  counted (one per source per cycle at most).
* Record: the queues carry a compact record
  instead of the 128-bit packet: the source (WR_REQ, RD_REQ, WR_RSP, RD_RSP), TLO, the ID and
  one payload field that holds, for a request, DERR, SUB, LEN, SIZE, BURST and ADDR, for a
  response RESP, LAT_VALID and LATENCY; the merge over the managers adds MGR. Bit positions
  are in ``rtl/include/hk_trace.vh``; the record is internal, software sees only the packet.
* Per manager, a round-robin arbiter (``hk_rr_arb``, 4 requesters, in the source order WR_REQ,
  RD_REQ, WR_RSP, RD_RSP) offers one queued record; a round-robin arbiter over the managers
  offers one of those to the ring writer, and a record the writer takes leaves its source
  queue in that cycle. The queue heads are registers and both arbiters hold an untaken grant,
  so the offered record is stable until taken; from the queue heads through the two AND-OR
  multiplexers and the writer's format to the RAM request register there is no register
  between (no output slice per manager, no input slice at the writer). The merge moves one
  record per cycle without a bubble.
* The ring writer writes at most one entry per cycle. A software read of the RAM takes
  precedence over a write (the offered record waits one cycle in its source queue); a marker
  takes precedence over the waiting record (see below).
* Packet format at the writer: the record is expanded into the 128-bit packet of "Packet
  format" in the cycle the writer takes it, into the RAM request register. TIME is formed from
  TLO and ``top_time`` of that cycle (``Tw``): TIME[9:0] = TLO, TIME[31:10] = Tw[31:10] minus 1
  when TLO > Tw[9:0], else Tw[31:10]. This is the observation cycle's ``top_time`` exactly when
  the record reaches the writer fewer than 1,024 cycles after its observation. It always does:
  a record waits behind at most SRC_DEPTH - 1 records of its source queue;
  the manager's round-robin offers each waiting source at least once in every 4 records taken
  from the manager, and the merge takes from each waiting manager at least once in every
  NUM_MGR records; the writer takes a waiting record in every cycle except those of a software
  RAM read (at most one in 4 cycles: the bus has one request at a time and TRACE_DATA0 takes 4)
  and of a marker (at most one per 8 records while records wait). With the largest parameters
  (SRC_DEPTH 8, NUM_MGR 8, LAT_DELAY 3) that is at most (8 x 4) x 8 records ahead, written
  within about 600 cycles.

Loss therefore happens only at a source queue (its packets arrive faster than the merge takes
them, for instance when all sources of all managers are busy: 4 x NUM_MGR sources share one
entry per cycle) or at the ring in stop mode when it is full. A burst of one event on every
source in a single cycle is absorbed without loss. Within one source, packets enter the ring
in event order; across sources a packet can follow a younger one (at most by the queueing
delay), so software orders packets by TIME, and by source for equal times.

Markers (TYPE = LOST): the ring writer keeps a pending count of the drops since the last marker.
When it is not zero, the writer writes a marker carrying it (and clears it) in a cycle in which
the RAM is free of a software read and the ring can take an entry, if no packet waits at its
input or at least 8 packets have been written since the last marker. A marker thus closes each
stretch of losses as soon as the queues run dry, and appears at least every 9 entries while
losses continue. A drop reaches the pending count and TRACE_LOST four cycles after the cycle
in which it happens (a registered drop vector, group sums of 8, their total, the add); the count
in a marker is the drops counted up to the cycle in which the writer takes it. TRACE_LOST counts every drop
since CLEAR (saturating at 0xFFFF_FFFF); in stop mode the drops after the ring filled are in
TRACE_LOST only.

Ring, modes, start and stop
---------------------------

The ring holds ``ENTRIES`` entries; WR_PTR is the index of the next entry to be written, 0 after
CLEAR. Each write stores at WR_PTR and increments it modulo ENTRIES; the write that moves it
from ENTRIES - 1 to 0 sets WRAPPED.

* Wrap mode (TRACE_CTRL.MODE = 0): writing continues over the oldest entries. With WRAPPED = 1,
  the oldest entry is at WR_PTR and the newest at WR_PTR - 1.
* Stop mode (MODE = 1): the write into entry ENTRIES - 1 fills the ring: FULL and STOP_FULL are
  set, ACTIVE falls, ``irq_o`` pulses. Packets still queued reach the writer and are dropped
  and counted in TRACE_LOST (no marker: the ring is full). The ring holds entries 0 to
  ENTRIES - 1 in write order.

ACTIVE: 0 after reset. It is set by the command START and by a start trigger, and cleared by
the command STOP, by a stop trigger and by a full ring in stop mode; a stop wins over a start in
the same cycle, except that a stop trigger acts only while ACTIVE = 1 (while ACTIVE = 0 it has
no effect: a START command whose acknowledge cycle follows the trigger's cycle starts the
trace). A command changes ACTIVE at the clock edge that starts its acknowledge cycle
(an event observed in the acknowledge cycle sees the new value); a trigger pulse or the filling
write in cycle t changes it from cycle t + 1 (events of cycle t still see the old value).

BUSY (STATUS): admitted packets are in the unit's queues or pipeline and not yet written or
dropped. After a stop, the queued packets are still written (wrap mode, or stop mode while
the ring has room); software waits for ACTIVE = 0 and BUSY = 0 before it reads WR_PTR and the
ring. BUSY is the OR of the pipeline's valids of the previous cycle and of ACTIVE of the
previous cycle: an event admitted in the last active cycle t is in its source queue in t + 1,
which the registered OR shows only from t + 2, so BUSY reads 1 in the cycle after ACTIVE falls
whether or not such an event came. The refusals below use the same BUSY.

Triggers: ``trig_fault_i`` (a fault was logged; from the fault log) and ``trig_perf_i`` (a
performance counter crossed its threshold; from the performance monitor) are one-cycle pulses
on the fabric clock. TRACE_TRIG gives each two action bits, START and STOP (both 0: the
trigger is ignored; both 1: it acts as a stop). A start trigger sets
ACTIVE and START_TRIG (not while FULL = 1, as START); a stop trigger while ACTIVE = 1 clears
ACTIVE, sets STOP_TRIG and pulses ``irq_o``. A trigger whose action does not change ACTIVE has no
effect (a stop trigger while ACTIVE = 0 does not hold back a START command); a start trigger and
a stop trigger in the same cycle: the stop wins and START_TRIG is not set. In
``hk_xbar`` the fault trigger is the fault log's "fault logged" pulse; the counter-threshold
trigger is the performance monitor's threshold pulse (performance monitor page, "Counter
threshold trigger").

Interrupt: ``irq_o`` is a one-cycle pulse (a register) in the cycle after the trace stopped
because the ring filled in stop mode or because of a stop trigger; hk_regs latches it in
IRQ_STATUS bit HK_IRQ_TRACE. A stop by the STOP command raises no interrupt. TRACE_STATUS
tells which cause it was (STOP_FULL, STOP_TRIG).

CLEAR: WR_PTR = 0, WRAPPED = 0, FULL = 0, RD_PTR = 0, TRACE_LOST = 0, pending marker count 0,
STATUS sticky bits 0. The RAM content is not erased; the entries count as unwritten.

Reading the ring
----------------

Software sets TRACE_RD_PTR to an entry index and reads TRACE_DATA0 - TRACE_DATA3:

* A read of TRACE_DATA0 reads the RAM entry at RD_PTR into the window register (all 128 bits)
  and returns word 0; TRACE_DATA1 - 3 return words 1 - 3 of the window register, so the four
  words are one entry even while the writer runs.
* A read of TRACE_DATA3 advances RD_PTR by one, modulo ENTRIES, when the window holds a written
  entry (the last TRACE_DATA0 read found a written entry). To read the whole ring in order: RD_PTR = 0
  (WRAPPED = 0) or RD_PTR = WR_PTR (WRAPPED = 1), then four reads per entry.
* An entry counts as written when WRAPPED = 1 or RD_PTR < WR_PTR. A TRACE_DATA0 read of an
  unwritten entry (past the newest packet, or any entry after CLEAR) returns 0 (TYPE 0: no
  packet) without an error, clears the window register (DATA1 - 3 then read 0) and does not let
  TRACE_DATA3 advance RD_PTR, so software that reads on past the newest packet stops there.
* CLEAR and an accepted TRACE_RD_PTR write empty the window register likewise (DATA1 - 3 read
  0, TRACE_DATA3 does not advance RD_PTR until the next TRACE_DATA0 read of a written entry):
  the window never shows an entry other than the last one read at the current RD_PTR, and none
  after CLEAR.
* Reading while the trace is active in wrap mode may return an entry that is overwritten in the
  same moment (it is then the new one); stop the trace to read a consistent ring.

Bad programming:

* TRACE_RD_PTR written with a value >= ENTRIES: refused with PSLVERR, RD_PTR unchanged.
* TRACE_CMD with more than one command bit set: refused with PSLVERR, no effect.
* START in stop mode with FULL = 1: refused with PSLVERR (CLEAR first).
* CLEAR while ACTIVE = 1 or BUSY = 1: refused with PSLVERR.
* TRACE_CTRL written while ACTIVE = 1 or BUSY = 1: refused with PSLVERR, MODE unchanged.
* An offset of the range without a register: reads 0, writes nothing, PSLVERR.

Register access
---------------

The block decodes ``rb_addr_i`` in 0x3100 - 0x33FF (bits [15:8] from ``HK_RB_TRACE_FIRST`` to
``HK_RB_TRACE_LAST``) and acknowledges every request there exactly once: two cycles after
``rb_req_i`` for registers (one cycle to register the request, one to perform it into the
acknowledge register), four cycles for TRACE_DATA0 (the RAM read in between). A write takes
effect at the edge that starts its acknowledge cycle. ``rb_strb_i`` is honoured on the RW
registers (byte lanes with strobe 0 keep their value; a refused write changes nothing);
TRACE_CMD and the W1C bits of TRACE_STATUS act on a write with strobe lane 0 or 1, as their
bits lie. ``rb_prot_i`` is not checked. ``rb_rdata_o`` and ``rb_err_o`` are 0 outside the
acknowledge cycle.

Timing and throughput
---------------------

Pipelined for the 500 MHz fabric clock: the filter's widest logic is a 40-bit magnitude
compare per request source from the observed address (a register output of the remapper) and
the window registers, ANDed with the handshake qualifier into the source queue's push; the
handshake qualifier itself drives only that push (the queue's write enables and pointer).
From the queue heads to the RAM request register lie the two merge levels (a round-robin
arbiter and an AND-OR multiplexer each) and the writer's choice and format (wiring, a 10-bit
compare and a 22-bit decrement), and back the take's ready to the queue pops; the
RAM's address, data and enables come from the RAM request register; the lost count is a
registered population count followed by a saturating 32-bit add. Throughput: one entry per
cycle into the ring (less one per software window read and one per marker).

Latency: for an event that does not wait, the writer takes it in the cycle after its
observation cycle (from its source queue), WR_PTR advances at the end of that cycle, 1 cycle
after the observation cycle, and the RAM is written at the end of the next cycle (RAM request
register); a response takes LAT_DELAY cycles more.

RAM
---

``hk_ram_1p`` with DEPTH = ENTRIES and W = 128. Under ``HK_TECH_ASAP7`` the wrapper maps it to
the ASAP7 one-port macros of least area: 8 tiles of ``fakeram7_128x64`` for 512 x 128
(smartnic-main), 4 for 256 x 128 (bringup-min). One port suffices: the writer needs one write
per cycle and software reads are rare; a read takes the port for one cycle and the source
queue holds the record meanwhile. No write mask is needed: an entry is always written
whole.

Area
----

Budget (make synth-unit, cells without the ring RAM's macros): bringup-min at most 8,000
cells; smartnic-main is stated beside it. What keeps it small: no register stage before the
source queue (the filter decides in the observation cycle and the queue captures), 10 bits of
time instead of 32 in every queue entry, a record of the fields a source has instead of the
128-bit packet in every queue (the packet is formed once, at the writer), and no slice between
the queues and the writer (the merge and the writer take from the queue heads).

Synthesis (``make synth-unit``, ASAP7, slow corner, 2 ns clock, 30% of the period as input and
output delay, before placement; RAM macros not counted as cells):

=============================  ==================  ==================
Figure                         bringup-min         smartnic-main
=============================  ==================  ==================
Cells                          7,945               29,016
RAM macros                     4 fakeram7_128x64   8 fakeram7_128x64
Flops                          1,347               4,459
Worst slack, reg to reg        +944.2 ps           +750.5 ps
Worst slack, input to reg      +533.4 ps           +403.2 ps
Worst slack, reg to output     +1210.9 ps          +1210.9 ps
Failing endpoints              0                   0
=============================  ==================  ==================

With the handshakes formed in ``hk_trace_mgr`` (valid, ready and RLAST as inputs), bringup-min
measures 8,048 cells and 4 macros, worst slack reg to reg +974.7 ps, input to reg +552.0 ps,
reg to output +1210.9 ps, no failing endpoint (``make synth-unit SYN_TOP=hk_trace
SYN_CFG=bringup_min`` with the parameters below): 48 cells over the 8,000 budget (the known
issues list it); smartnic-main was not resynthesized with it.

Parameters: bringup-min NUM_MGR 2, NUM_SUB 3, SUB_IDX_W 2, ADDR_W 32, MGR_ID_W 4, ENTRIES 256;
smartnic-main NUM_MGR 8, NUM_SUB 8, SUB_IDX_W 3, ADDR_W 40, MGR_ID_W 8, ENTRIES 512; both
SRC_DEPTH 2, LAT_DELAY 0 (as ``hk_xbar`` sets them). bringup-min is within its budget. The
previous design was 16,020 cells in bringup-min (a hierarchical synthesis of the whole design)
and 60,613 in smartnic-main (``make synth-unit``). The worst register-to-register path of
smartnic-main runs from a source queue's valid through both arbiters and the writer's format
into the RAM request register. Not run: placement and routing, the whole crossbar's synthesis
with this unit.

The suite's trace tests in bringup-min (dv/run_tests.sh) pass on this design: trace_wrap (seeds
1 and 2), trace_stop, trace_burst, trace_trigger, trace_badprog; smartnic-main was not run.
Designer's check, not part of the suite, in Verilator: ``hk_trace`` alone in bringup-min with random request,
decode-error and response events on both managers and the time base crossing its 32-bit wrap,
the ring read back through TRACE_DATA0-3 and every packet compared field by field (TIME
included) with its event: 192 to 208 packets per run in three runs without loss, and one
source at one event per cycle for 200 cycles (200 packets, TRACE_LOST 0); no mismatch.

Known limits
------------

* Decode-error requests carry address and ID only: the decode-error event of the manager node
  has no length, size or burst.
* The read response is the RRESP of the last beat; an error on an earlier beat of the same read
  is not seen.
* Responses carry no subordinate and no address, and are not selected by the subordinate mask
  or the address window.
* The ring takes one entry per cycle. Unfiltered traffic can create more events than that (8
  managers with INCR8 reads and writes at full rate make about 4 events per cycle), and the
  excess is dropped and counted; the filter is there to narrow the selection to what the ring
  can take.
* No packet marks the cycle of a trigger; after a stop trigger the newest entries are the last
  ones before it (and those admitted in the trigger's own cycle).
* The request time is that of the request crossbar's input, two or more cycles after the
  manager-port handshake; the response time is that of the manager node's fabric-side AXI, before
  the port-side conversion.

