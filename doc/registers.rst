Hickory-AXI registers
=====================

The register block ``hk_regs`` is an APB4 subordinate (AMBA APB protocol specification, APB4)
with a 16-bit address and 32-bit data. Its own registers (offsets 0x0000 to 0x07FF) complete in
their first access phase; an offset in a unit's block (see "Register bus") holds ``pready`` low
until the block answers, and any other offset reads 0 and returns ``pslverr`` at once. A write
to a read-only register is ignored without error. ``pstrb`` is honoured on read-write registers
(byte lanes with a 0 strobe keep their value). ``pprot`` is passed to the unit blocks, which
state their own rules; hk_regs' own registers do not check it. Addresses are byte offsets; every
register is 32 bits, word aligned. ``paddr[1:0]`` is ignored.

The SystemRDL description ``rtl/regs/hk_regs.rdl`` (with ``rtl/regs/rdl/``) is the one
source of the register map: ``make regs`` generates from it the C header ``sw/hk_regs.h``, the
IP-XACT description ``sw/hk_regs.xml``, the register-map chapters ``registers_smartnic_main``
and ``registers_bringup_min`` (every register with its fields, access types and reset values,
arrays unrolled for the configuration) and the testbench's register tables; ``make lint``
fails when a generated file is not up to date, and the test ``reg_map`` checks every register's
address, reset value and access type against the table. The register RTL is written by hand.
The tables below describe the registers with their rules; the generated chapters list them.

Access types: RO read-only, RW read-write, W1C write 1 to clear, WO write-only (reads 0).

Register map
------------

========  ==================  ======  =========================================================
Offset    Name                Access  Fields
========  ==================  ======  =========================================================
0x000     ID                  RO      [31:0] 0x484B_4158 (ASCII "HKAX")
0x004     VERSION             RO      [31:24] major = 0, [23:16] minor = 1, [15:0] patch = 0
0x008     CFG0                RO      [7:0] NUM_MGR, [15:8] NUM_SUB, [31:16] fabric DATA_W
0x00C     CFG1                RO      [7:0] ADDR_W, [15:8] MGR_ID_W, [23:16] remap table
                                      entries (2**RID_W), [31:24] FID_W
0x010     CFG2                RO      [7:0] MAX_OUT_RD, [15:8] MAX_OUT_WR, [23:16]
                                      W_ORDER_DEPTH, [31:24] USER_W
0x014     CFG3                RO      [7:0] NUM_FMGR (fabric managers: manager ports and the
                                      debug manager), [15:8] DBG_IDX (the debug manager's
                                      fabric manager index, NUM_MGR)
0x020     IRQ_STATUS          W1C     latched interrupt events, unmasked ("Interrupts"): [0]
                                      FAULT (a fault record entered the fault log); [1]
                                      FAULT_OVF (a fault was not logged); [3] FW; [4] QOS; [5]
                                      PERF; [6] TRACE; [7] DBG_DONE; [8] DBG_ERR; [2],
                                      [15:9] reserved, read 0
0x024     IRQ_ENABLE          RW      [15:0] enable per IRQ_STATUS bit (reserved bits read 0);
                                      reset 0
0x028     IRQ_PENDING         RO      [15:0] IRQ_STATUS & IRQ_ENABLE
0x400     ARB blocks          mixed   one block per subordinate s = 0 .. NUM_SUB-1 at 0x400 +
                                      0x80 x s, up to 0x7FF ("Arbiter registers")
0x0800    QoS blocks          mixed   0x80 per manager m at 0x0800 + 0x80 x m, up to 0x0BFF
                                      ("QoS regulator registers")
0x0C00    Fault log           mixed   0x0C00 to 0x0FFF ("Fault log and firewall global
                                      registers")
0x1000    Firewall blocks     mixed   0x200 per subordinate s at 0x1000 + 0x200 x s, up to
                                      0x1FFF ("Firewall registers")
0x2000    Performance groups  mixed   0x100 per group g at 0x2000 + 0x100 x g, up to 0x2FFF;
                                      global control 0x3000 to 0x30FF ("Performance monitor
                                      registers")
0x3100    Trace               mixed   0x3100 to 0x33FF ("Trace registers")
0x3400    Debug manager       mixed   0x3400 to 0x3FFF ("Debug manager registers")
0x4000    Snapshot            mixed   0x4000 to 0x7FFF ("Snapshot registers")
========  ==================  ======  =========================================================

All other offsets return ``pslverr``, among them the arbiter blocks of subordinates that do not
exist and the slot and send-limit words beyond the configuration's ARB_SLOTS and NUM_FMGR. A
unit block that is not built answers nothing; hk_regs then returns ``pslverr`` after its
timeout.

Register bus
------------

hk_regs reaches the units' register blocks over one internal bus on the fabric clock
(``rtl/include/hk_regs.vh`` names the ranges):

* An APB access phase whose address is in a block's range (256-byte pages 0x08 to 0x7F of the
  table above) starts one request: ``rb_req`` is high for one cycle with ``rb_write``,
  ``rb_addr`` (byte address, bits [1:0] zero), ``rb_wdata``, ``rb_strb`` (0 on reads) and
  ``rb_prot`` (the access's PPROT), all registered, stable while the request is out.
* The block that owns the address answers exactly once, at least one cycle after the request
  and within 8 cycles, with a one-cycle ``rb_ack`` from a register, ``rb_rdata`` (zero in every
  other cycle, so the blocks' answers combine by OR) and ``rb_err`` (PSLVERR: an offset of its
  range that is no register, or an access the block refuses, for example by PPROT). A write
  takes effect no later than its acknowledge.
* hk_regs captures the answer and completes the APB access in the next cycle: ``pready`` high
  with ``prdata`` and ``pslverr``. Without an answer within 15 cycles it completes with
  ``pslverr`` and read data 0.

An access to a unit block therefore takes 2 + A more fabric cycles than one to hk_regs' own
registers, A being the cycles from the request to the block's answer: at least three more
(A = 1: the request cycle, the answer's cycle, the completing cycle), and more where the block
answers later (the fault log's block answers two cycles after the request: four more). The APB
clock converter's latency comes on top of both. Register read multiplexers stay inside each
block (a registered answer), so no path runs from a unit's registers through the whole map in
one cycle.

Interrupts
----------

IRQ_STATUS latches one-cycle events from the units; a write of 1 clears a bit (byte lanes with a
0 strobe clear nothing); an event in the same cycle as its clear leaves the bit set. IRQ_ENABLE
selects the bits that drive ``irq``; IRQ_PENDING shows IRQ_STATUS & IRQ_ENABLE. ``irq`` is a
register on the fabric clock, high while IRQ_PENDING is not zero or while an arbiter block has
``ARB_STATUS & ARB_IRQ_EN`` not zero (the arbiter blocks keep their own status; bit 2 is
reserved). Each unit's own status registers say which instance raised its bit.

Once FW_GLOBAL.SECURE_CFG is 1, writes to IRQ_STATUS and IRQ_ENABLE need PPROT[1:0] = 2'b01
(secure, privileged); any other write is refused with ``pslverr`` and changes nothing (firewall
and fault log page, "Lock and PPROT rule"). IRQ_PENDING and reads are not restricted.

========  ===========  ============================================================================
Bit       Name         Source
========  ===========  ============================================================================
0         FAULT        a fault record entered the fault log
1         FAULT_OVF    a fault was not logged (lost)
3         FW           a firewall commit point found an overlap or a bad region
4         QOS          a regulator started raising AxQOS on a missed latency target
5         PERF         a performance counter overflowed
6         TRACE        the trace stopped: full in stop mode, or a trigger
7         DBG_DONE     a debug-manager transfer completed
8         DBG_ERR      a debug-manager start was refused (busy or illegal attributes), or a
                       transfer ended with SLVERR or DECERR
========  ===========  ============================================================================

Fault log
---------

Decode errors and firewall denials are recorded in the fault log at 0x0C00 ("Fault log and
firewall global registers"); the register block's own range holds no log.

Clock: the register block runs on the fabric clock ``aclk`` behind the APB clock converter
``hk_apb_cdc``, so the events, the arbiter configuration and the swap acknowledges connect
without a crossing, and an APB access has wait states.

Arbiter registers
-----------------

Each subordinate port s has a block at 0x400 + 0x80 x s that programs the two-level arbiter of
its AW and AR channels (``doc/units/arbiter.rst``). Offsets below are relative to the block.
"Shadow" registers are copied into the port's frame, which both channels read, by a commit, at
the frame's next boundary; the others act at the next arbitration.

========  ==================  ======  =========================================================
Offset    Name                Access  Fields
========  ==================  ======  =========================================================
+0x00     ARB_CTRL            RW      [0] QOS_EN: 1 = AxQOS priority on the second level, 0 =
                                      equal priority (plain round-robin with send limit);
                                      reset 0
+0x04     ARB_FRAME_LEN       RW      shadow, [6:0] frame length in slots, 0 to ARB_SLOTS; 0 =
                                      TDMA off; reset 0
+0x08     ARB_SLOT_LEN        RW      shadow, [7:0] slot length in fabric clock cycles minus 1
                                      (1 to 256 cycles); reset 7 (8 cycles)
+0x0C     ARB_COMMIT          WO      a write with bit 0 = 1 requests the swap of the shadow
                                      registers into the active tables; reads 0
+0x10     ARB_STATUS          mixed   [0] SWAP_DONE (W1C): both channels have swapped; [1]
                                      PENDING (RO): a swap is requested and not yet done by
                                      both channels; [2] BAD_FRAME (W1C): the last commit had
                                      ARB_FRAME_LEN > ARB_SLOTS (TDMA off is loaded); [3]
                                      BAD_SLOT (W1C): the last commit had a slot within the
                                      frame with a value above NUM_FMGR (loaded as
                                      unreserved); reset 0
+0x14     ARB_IRQ_EN          RW      [0], [2], [3]: interrupt enable of ARB_STATUS bits 0, 2,
                                      3; reset 0
+0x20+4k  ARB_SEND_LIMIT_k    RW      k = 0 .. ceil(NUM_FMGR/2)-1: [11:0] send
                                      limit of fabric manager 2k, [27:16] of 2k+1, in beats;
                                      0 and 1: one grant per sequence; reset 0
+0x40+4k  ARB_SLOT_k          RW      shadow, k = 0 .. ARB_SLOTS/8-1: slot 8k+j
                                      in bits [4j+3:4j]: 0 = unreserved, m + 1 = reserved for
                                      fabric manager m (m = NUM_MGR: the debug manager);
                                      reset 0 (unreserved)
========  ==================  ======  =========================================================

ARB_SLOTS is 64 in smartnic-main (8 slot words) and 16 in bringup-min (2 slot words).

Rules:

* Byte strobes are honoured on every RW register; the W1C bits and ARB_COMMIT act on a write
  with strobe lane 0.
* While PENDING is 1, writes to ARB_FRAME_LEN, ARB_SLOT_LEN, ARB_SLOT_k and ARB_COMMIT are
  ignored and return ``pslverr``: the shadow copy cannot change under a swap in progress, and a
  commit while a swap is pending has no effect. ARB_CTRL, ARB_SEND_LIMIT_k, ARB_STATUS and
  ARB_IRQ_EN stay writable.
* BAD_FRAME and BAD_SLOT are evaluated on the shadow values at the commit (they cannot change
  until the swap); SWAP_DONE is set in the cycle both channels acknowledge the swap (the
  port's one frame acknowledges both in the same cycle).
* A set and a W1C clear of the same bit in the same cycle: the bit stays set.
* ``irq`` is also high while any block has ``ARB_STATUS & ARB_IRQ_EN`` not zero (ARB_IRQ_EN
  is the enable; IRQ_STATUS and IRQ_ENABLE do not include the arbiter blocks); it falls when
  software clears those ARB_STATUS bits or their enables. Software finds the source by reading
  the ARB_STATUS of each block.

Programming sequence: wait for PENDING = 0; write ARB_FRAME_LEN, ARB_SLOT_LEN and the slot
words; write 1 to ARB_COMMIT; wait for SWAP_DONE (poll or interrupt); write 1 to clear it. The
swap happens in the last cycle of the port's frame, for AW and AR together (at once with TDMA
off), at most one frame (ARB_FRAME_LEN x (ARB_SLOT_LEN + 1) cycles) after the commit, and never
drains traffic.

Fault log and firewall global registers
---------------------------------------

Range 0x0C00-0x0FFF, served by the fault log's register-bus block (``hk_fault_log_regs``). The
log's behaviour is specified in the firewall and fault log page, section "Fault log". Offsets
in the range that are not listed return ``pslverr``. Byte strobes: the WO and W1C actions and
the set-only bits act on a write with strobe lane 0. PPROT and LOCK do not restrict the fault
log's registers; FW_GLOBAL follows the firewall's rules below.

========  ==================  ======  =========================================================
Offset    Name                Access  Fields
========  ==================  ======  =========================================================
0x0C00    FLOG_STATUS         RO      [7:0] COUNT: records in the FIFO; [8] FULL: COUNT =
                                      FAULT_LOG_DEPTH; [16] OVF: an event was lost since the
                                      last FLOG_CLEAR.LOST; [17] FIRST_VALID: the first-fault
                                      registers hold a record; reset 0
0x0C04    FLOG_LOST           RO      [31:0] events not logged since the last FLOG_CLEAR.LOST,
                                      saturating at 0xFFFF_FFFF; reset 0
0x0C08    FLOG_CLEAR          WO      [0] LOST: zero FLOG_LOST, OVF, FLOG_LOST_MAP0 and
                                      FLOG_LOST_MAP1; [1] FIRST: empty the first-fault
                                      registers; reads 0
0x0C0C    FLOG_POP            WO      a write with strobe lane 0 (any value) removes the head
                                      record; ignored when the FIFO is empty; reads 0
0x0C10    FLOG_HEAD_INFO      RO      head record INFO word (below); 0 when empty
0x0C14    FLOG_HEAD_ADDR_LO   RO      head record AxADDR[31:0]
0x0C18    FLOG_HEAD_ADDR_HI   RO      head record AxADDR[ADDR_W-1:32]
0x0C1C    FLOG_HEAD_ATTR      RO      head record ATTR word (below)
0x0C20    FLOG_HEAD_TIME      RO      head record TIME
0x0C30    FLOG_FIRST_INFO     RO      first-fault INFO word; 0 when FIRST_VALID = 0
0x0C34    FLOG_FIRST_ADDR_LO  RO      first-fault AxADDR[31:0]
0x0C38    FLOG_FIRST_ADDR_HI  RO      first-fault AxADDR[ADDR_W-1:32]
0x0C3C    FLOG_FIRST_ATTR     RO      first-fault ATTR word
0x0C40    FLOG_FIRST_TIME     RO      first-fault TIME
0x0C44    FLOG_CFG            RO      [7:0] FAULT_LOG_DEPTH, [15:8] FW_REGIONS per
                                      subordinate, [23:16] NUM_EVT event sources
0x0C48    FLOG_LOST_MAP0      RO      bit e: an event of source e (0-31) was lost since the
                                      last FLOG_CLEAR.LOST; reset 0
0x0C4C    FLOG_LOST_MAP1      RO      bit e - 32: the same for sources 32 to NUM_EVT - 1 (0
                                      when NUM_EVT <= 32); reset 0
0x0C80    FW_GLOBAL           RW1S    [0] LOCK, [1] SECURE_CFG: set-only (a write of 1 sets,
                                      0 has no effect), cleared by reset only; reset 0
0x0C84    FW_SUMMARY          RO      [7:0] bit s: FW_STATUS.PENDING of subordinate s;
                                      [15:8] OVERLAP of s; [23:16] BAD of s
========  ==================  ======  =========================================================

Record words (head and first fault alike):

========  ====================================================================================
Word      Fields
========  ====================================================================================
INFO      [0] VALID; [1] WRITE (1) / read (0); [3:2] CAUSE: 0 decode error, 1 firewall region,
          2 firewall no region (default deny), 3 protocol fault; [7:4] REGION (CAUSE 1, else
          0); [11:8] manager index; [15:12] subordinate index (firewall records; else 0);
          [31:16] manager ID, zero-extended
ATTR      [7:0] AxLEN; [10:8] AxSIZE; [11] AxLOCK; [14:12] AxPROT; [21:16] AWATOP (0 for a
          read); [26:24] PERM (CAUSE 1: 1 manager mask, 2 AxPROT[1], 3 AxPROT[0], 4 AxPROT[2]
          admission failed, of the lowest denying region); [30:28] PROTO (CAUSE 3: 1 4 KB
          crossing at a manager port, 2 W beats not AWLEN + 1, 3 4 KB crossing at a
          firewall); other bits 0
TIME      [31:0] fabric cycle (``top_time``) in which the event reached the log
========  ====================================================================================

Reading the log: read FLOG_HEAD_INFO; while VALID is 1, read the other head words and write
FLOG_POP. FW_GLOBAL writes are refused with ``pslverr`` (no effect) once LOCK is set, and,
once SECURE_CFG is set, unless PPROT[1:0] = 2'b01 (secure, privileged). Once SECURE_CFG is
set, FLOG_POP and FLOG_CLEAR writes need the same secure privileged PPROT, or they are refused
with ``pslverr`` and pop or clear nothing (LOCK does not restrict them).

Firewall registers
------------------

Range 0x1000-0x1FFF, served by the firewall's register-bus block (``hk_fw_regs``): one block
of 0x200 bytes per subordinate s at 0x1000 + 0x200 x s, s < NUM_SUB; the blocks of
subordinates that do not exist, and unlisted offsets, return ``pslverr``. Offsets below are
relative to the block. "Shadow": written by software, loaded into the firewall by a commit
(firewall and fault log page, section "Shadow table, commit and configuration check"). Reads
of shadow registers return the shadow value.

========  ==================  ======  =========================================================
Offset    Name                Access  Fields
========  ==================  ======  =========================================================
+0x000    FW_CTRL             RW      shadow, [0] DEFAULT_ALLOW: 1 = an address in no enabled
                                      region is allowed, 0 = denied; reset FW_RESET_ALLOW
                                      (1 in both shipped configurations)
+0x004    FW_COMMIT           WO      a write with bit 0 = 1 starts a commit; reads 0
+0x008    FW_STATUS           mixed   [0] PENDING (RO): a commit is started and its commit
                                      point not reached; [1] COMMIT_DONE (W1C): set in the
                                      cycle after a commit point; [2] OVERLAP (RO): the table
                                      in force has overlapping enabled regions; [3] BAD (RO):
                                      the table in force has a bad region; reset 0
+0x00C    FW_OVERLAP_MAP      RO      [FW_REGIONS-1:0] bit r: region r of the table in force
                                      overlaps another enabled region; reset 0
+0x010    FW_BAD_MAP          RO      [FW_REGIONS-1:0] bit r: region r of the table in force
                                      is bad; reset 0
+0x014    FW_CFG              RO      [7:0] FW_REGIONS; [15:8] ADDR_W; [23:16] NUM_FMGR
+0x100    REGION_BASE_r       RW      shadow, r = 0 .. FW_REGIONS-1 at +0x100 + 0x10 x r: [31:0]
                                      first page, address bits [43:12]; reset 0
+0x104    REGION_LIMIT_r      RW      shadow, [31:0] last page (inclusive), address bits
                                      [43:12]; reset 0
+0x108    REGION_PERM_r       RW      shadow, [NUM_FMGR-1:0] RD_MASK (bit m: fabric manager
                                      m may read), [16+NUM_FMGR-1:16] WR_MASK (bit m: fabric
                                      manager m may write; bit NUM_MGR: the debug manager);
                                      other bits read 0; reset 0
+0x10C    REGION_CTRL_r       RW      shadow, [0] EN; [1] ADM_SECURE; [2] ADM_NONSECURE; [3]
                                      ADM_PRIV; [4] ADM_UNPRIV; [5] ADM_DATA; [6] ADM_INSTR;
                                      reset 0
========  ==================  ======  =========================================================

Rules:

* Byte strobes are honoured on every RW register; FW_COMMIT and the W1C bit act on a write with
  strobe lane 0.
* While PENDING is 1, writes to FW_CTRL, the region registers and FW_COMMIT are refused with
  ``pslverr`` and have no effect. FW_STATUS stays writable.
* Once FW_GLOBAL.LOCK is 1, writes to FW_CTRL, FW_COMMIT and the region registers are refused
  with ``pslverr``; FW_STATUS stays writable. Once FW_GLOBAL.SECURE_CFG is 1, every write in
  0x1000-0x1FFF needs PPROT[1:0] = 2'b01 (secure, privileged), or it is refused with
  ``pslverr``. Reads are never refused.
* A set and a W1C clear of COMMIT_DONE in the same cycle: the bit stays set.
* The firewall's configuration event (OVERLAP or BAD at a commit point) sets
  IRQ_STATUS[HK_IRQ_FW] (bit 3); FW_SUMMARY and each block's FW_STATUS tell which subordinate.

Programming sequence: wait for PENDING = 0; write FW_CTRL and the region registers; write 1 to
FW_COMMIT; wait for COMMIT_DONE (poll); write 1 to clear it; read OVERLAP and BAD. Optionally
set FW_GLOBAL.SECURE_CFG and then FW_GLOBAL.LOCK.

QoS regulator registers
-----------------------

The QoS regulators (``doc/units/qos.rst``) are programmed by the register-bus block
``hk_qos_regs``, which owns 0x0800 - 0x0BFF: one block of 0x80 bytes per manager m at 0x0800 +
0x80 x m. Offsets below are relative to the block. An access to the block of a manager m >=
NUM_MGR, or to an offset not listed, is acknowledged with PSLVERR (reads 0, writes ignored).
PPROT is not checked. Byte strobes are honoured on every RW register; the W1C bits act on a
write with strobe lane 0. Every access is acknowledged two cycles after its register-bus
request; a write takes effect at the end of the cycle after the request, so the regulator uses
the new value from the acknowledge's cycle on.

========  =====================  ======  =======================================================
Offset    Name                   Access  Fields
========  =====================  ======  =======================================================
+0x00     QOS_CTRL               RW      [0] RD_BYTES_EN, [1] RD_TXNS_EN, [2] RD_OUT_EN,
                                         [3] RD_LAT_EN, [4] RD_OVR_EN; [8] WR_BYTES_EN,
                                         [9] WR_TXNS_EN, [10] WR_OUT_EN, [11] WR_LAT_EN,
                                         [12] WR_OVR_EN; reset 0
+0x04     QOS_STATUS             mixed   [0] RD_ELEV_START (W1C): a read elevation started;
                                         [1] WR_ELEV_START (W1C); [4] RD_ELEVATED (RO),
                                         [5] WR_ELEVATED (RO); [11:8] RD_LEVEL (RO),
                                         [15:12] WR_LEVEL (RO): the elevation levels;
                                         [16] RD_BYTES_RATE0, [17] RD_TXNS_RATE0 (RO: the
                                         bucket is enabled with rate 0 and does not limit),
                                         [18] RD_OUT_LIMIT0 (RO: the limit is enabled with
                                         value 0 and acts as 1); [20] WR_BYTES_RATE0,
                                         [21] WR_TXNS_RATE0, [22] WR_OUT_LIMIT0; reset 0
+0x08     QOS_OUT_LIMIT          RW      [7:0] RD_LIMIT, [23:16] WR_LIMIT: outstanding
                                         limits (reads include atomics with read data);
                                         reset 0
+0x0C     QOS_OUT_COUNT          RO      [7:0] read count, [23:16] write count
+0x10     QOS_RD_BYTES_RATE      RW      [23:0] bytes per cycle, [23:16] integer,
                                         [15:0] fraction in 1/65,536; reset 0
+0x14     QOS_RD_BYTES_DEPTH     RW      [19:0] bucket depth in bytes; reset 0
+0x18     QOS_RD_TXNS_RATE       RW      [23:0] transactions per cycle, as the byte rate;
                                         reset 0
+0x1C     QOS_RD_TXNS_DEPTH      RW      [7:0] bucket depth in transactions; reset 0
+0x20     QOS_WR_BYTES_RATE      RW      as QOS_RD_BYTES_RATE, for writes
+0x24     QOS_WR_BYTES_DEPTH     RW      as QOS_RD_BYTES_DEPTH
+0x28     QOS_WR_TXNS_RATE       RW      as QOS_RD_TXNS_RATE
+0x2C     QOS_WR_TXNS_DEPTH      RW      as QOS_RD_TXNS_DEPTH
+0x30     QOS_LAT_TARGET         RW      [15:0] read target, [31:16] write target, in cycles;
                                         reset 0
+0x34     QOS_LAT_CFG            RW      [4:0] WIN_LOG2: window of 2^WIN_LOG2 cycles; reads
                                         back as written; values below 4 act as 4, above 16
                                         as 16; reset 10; [10:8] AVG_SHIFT: moving-average
                                         shift 0 .. 7, reset 0
+0x38     QOS_ELEV               RW      [3:0] RD_ELEV_MIN, [7:4] RD_ELEV_MAX,
                                         [11:8] WR_ELEV_MIN, [15:12] WR_ELEV_MAX; reset 0
+0x3C     QOS_OVR                RW      [3:0] RD_OVR, [7:4] WR_OVR: AxQOS override values
                                         (used with RD_OVR_EN / WR_OVR_EN); reset 0
+0x40     QOS_RD_BYTES_LEVEL     RO      read byte bucket level (signed, sign-extended)
+0x44     QOS_RD_TXNS_LEVEL      RO      read transaction bucket level (signed)
+0x48     QOS_WR_BYTES_LEVEL     RO      write byte bucket level (signed)
+0x4C     QOS_WR_TXNS_LEVEL      RO      write transaction bucket level (signed)
+0x50     QOS_RD_LAT_AVG         RO      read moving average AVG (signed, saturated to 32
                                         bits)
+0x54     QOS_WR_LAT_AVG         RO      write moving average AVG (signed, saturated)
========  =====================  ======  =======================================================

Rules:

* A set of RD_ELEV_START / WR_ELEV_START and its W1C clear in the same cycle: the bit stays
  set. The register block's IRQ_STATUS bit HK_IRQ_QOS (bit 4) latches the regulators'
  one-cycle elevation-start pulses (ORed over managers); QOS_STATUS of each block tells which
  manager and direction raised it.
* The RO state registers are snapshots of the cycle after the request; the levels and counts
  move every cycle under traffic.

Programming sequence for a rate limit: write the depth, then the rate, then the enable bit in
QOS_CTRL (the bucket starts full when it becomes active). For latency elevation: write
QOS_LAT_TARGET, QOS_LAT_CFG and QOS_ELEV, then the LAT_EN bit; enable the interrupt with
IRQ_ENABLE bit 4.

Performance monitor registers
-----------------------------

The performance monitor (performance monitor specification, "Registers") decodes 0x2000 -
0x30FF on the register bus: counter group g (g = 0 .. ``HK_PERF_GROUPS`` - 1) at 0x2000 + 0x100
x g, the global block at 0x3000. Every access is acknowledged four cycles after its request and
samples its value two cycles after it. Offsets in this range that name no register, and the
blocks of groups at or above ``HK_PERF_GROUPS`` (16 in smartnic-main, 4 in bringup-min), return
``pslverr`` and read 0; writes to read-only registers are ignored without error; byte strobes
are honoured on RW configuration registers, and a counter load needs all four; ``pprot`` is not
checked. Reads return the live counters; ``PERF_CTRL.FREEZE`` gives a consistent set. Timing of
writes: a write acts on the events of the cycle of its register-bus request and later (the unit
page, "Control").

Global block (offsets from 0x3000):

========  ==================  ======  =========================================================
Offset    Name                Access  Fields
========  ==================  ======  =========================================================
+0x00     PERF_CTRL           RW      [0] RUN; [1] FREEZE (also set by hardware on an overflow
                                      when FREEZE_ON_OVF = 1); [2] SAT: 1 = saturate, 0 =
                                      wrap; [3] FREEZE_ON_OVF; reset 0
+0x04     PERF_CMD            WO      [1] CLEAR: clear all counters and overflow flags, on a
                                      write with strobe lane 0; [0] reserved (no effect);
                                      reads 0
+0x08     PERF_STATUS         mixed   [0] COUNTING (RO): RUN = 1 and FREEZE = 0; [1]
                                      OVF_FROZEN (W1C): FREEZE was set by an overflow; [2]
                                      ELAPSED_OVF (W1C): ELAPSED overflowed; reset 0
+0x0C     PERF_OVF            RO      bit g: GRP_OVF of group g is not zero
+0x10     PERF_INFO           RO      [7:0] HK_PERF_GROUPS; [15:8] histogram bins between
                                      HIST_0 and HIST_9 (8); [23:16] counter width (32);
                                      [31:24] BIND (unit page, "Source binding")
+0x14     ELAPSED             RW      read: counted cycles (live); write with all strobes:
                                      loads it
+0x20     PERF_THR_SEL        RW      [3:0] GRP, [12:8] CNT, [31] EN; reset 0
+0x28     PERF_THR_STATUS     W1C     [0] HIT: the threshold trigger pulsed; reset 0
========  ==================  ======  =========================================================

0x3018 (formerly ``SNAP_TIME``) and 0x3024 (formerly ``PERF_THR_VAL``) name no register.

Group block (offsets from 0x2000 + 0x100 x g):

========  ==================  ======  =========================================================
Offset    Name                Access  Fields
========  ==================  ======  =========================================================
+0x00     GRP_CTRL            RW      [0] EN; [1] DIR: 0 = read, 1 = write; [2] SUB: 0 =
                                      manager port, 1 = subordinate port; [6:4] PORT; [9:8]
                                      FLT_MODE: 0 none, 1 ID range, 2 AxQOS range, 3 address
                                      window; reset 0
+0x04     GRP_STATUS          RO      [0] BAD_PORT (unit page, "Bad programming")
+0x08     GRP_OVF             W1C     bit k: counter k (table below) overflowed, for k = 1 to
                                      17 and 20 to 29 (17: LAT_SUM); bits 0, 18, 19, 30, 31
                                      read 0; reset 0
+0x10     FLT_ID              RW      [ID_W-1:0] ID_LO, [16+ID_W-1:16] ID_HI; reset ID_LO = 0,
                                      ID_HI = all ones (0x01FF_0000 in smartnic-main,
                                      0x001F_0000 in bringup-min)
+0x14     FLT_QOS             RW      [3:0] QOS_LO, [11:8] QOS_HI; reset 0x0000_0F00
+0x18     FLT_ADDR_BASE_LO    RW      base [31:0]; reset 0
+0x1C     FLT_ADDR_BASE_HI    RW      base [BND_W-1:32] in bits [BND_W-33:0]
                                      (smartnic-main [7:0], bringup-min [0:0]); reset 0
+0x20     FLT_ADDR_LIMIT_LO   RW      limit [31:0], inclusive; reset 0xFFFF_FFFF
+0x24     FLT_ADDR_LIMIT_HI   RW      limit [BND_W-1:32] as for the base; reset all ones
                                      (0x0000_00FF in smartnic-main, 0x0000_0001 in
                                      bringup-min)
+0x28     HIST_CFG            RW      [3:0] SHIFT; reset 0
+0x40+4k  counter k           RW      read: the live counter; write with all strobes: loads
                                      it; k = 0 (CYC_IDLE) is RO, derived
========  ==================  ======  =========================================================

Counters of a group (k, offset 0x40 + 4k):

=====  ================  ==========================================================================
k      Name              Counts (unit page: "Cycle accounting", "Stall causes", "TDMA slot use")
=====  ================  ==========================================================================
0      CYC_IDLE          derived: ELAPSED - CYC_ARB - CYC_XFER (unit page, "Cycle accounting")
1      CYC_ARB           counted cycles without a data beat with a request at an arbiter
2      CYC_XFER          counted cycles with a data beat (= the data beats, fabric width)
3      TXNS              address handshakes that pass the filter
4      TXN_BEATS         AxLEN + 1 of those handshakes
5      STALL_ADDR        address channel valid without ready at the observation point
6      STALL_DATA        data channel valid without ready at the observation point
7      STALL_ARB         lost arbitration
8      STALL_WORDER      W-order wait (write)
9      STALL_REMAP       ID-remapper stall (manager ports)
10     STALL_ROB         reorder-space stall (manager reads)
11     STALL_QOS         regulator stall (manager ports)
12     STALL_FW          firewall drain (subordinate ports)
13     SLOT_OWN_USED     own slot used
14     SLOT_OWN_UNUSED   own slot unused
15     SLOT_OTHER_USED   slot used by another manager
16     LAT_COUNT         latency events that pass the filter (manager ports)
17     LAT_SUM_LO        sum of their latencies [31:0]
18     LAT_SUM_HI        [15:0]: sum [47:32]; a load of it loads bits [47:32]
19     LAT_MINMAX        [15:0] minimum, [31:16] maximum latency (0xFFFF and 0 after a clear);
                         a load sets both
20-29  HIST_0 - HIST_9   latencies in bin k - 20 (unit page, "Latency histogram and statistics")
=====  ================  ==========================================================================

Trace registers
---------------

The transaction trace (``doc/units/trace.rst``) owns 0x3100 - 0x33FF on the register bus.
Offsets are absolute. ENTRIES is 512 in smartnic-main and 256 in bringup-min; PSLVERR cases
are listed in the unit page, section "Reading the ring" ("Bad programming").

========  ==================  ======  =========================================================
Offset    Name                Access  Fields
========  ==================  ======  =========================================================
0x3100    TRACE_CTRL          RW      [0] MODE: 0 = wrap, 1 = stop when full; reset 0. Refused
                                      (PSLVERR) while ACTIVE or BUSY
0x3104    TRACE_CMD           WO      [0] START, [1] STOP, [2] CLEAR; one bit per write
                                      (several: PSLVERR, no effect); reads 0
0x3108    TRACE_STATUS        mixed   [0] ACTIVE (RO), [1] BUSY (RO): admitted packets not yet
                                      written or dropped, and in the cycle after ACTIVE fell
                                      (trace page, "Ring, modes, start and stop"), [2] FULL
                                      (RO): stop mode, the ring filled, [3] WRAPPED (RO); [8]
                                      STOP_FULL (W1C): stopped because the ring filled, [9]
                                      STOP_TRIG (W1C): stopped by a trigger, [10] START_TRIG
                                      (W1C): started by a trigger;
                                      reset 0. A set and a clear in one cycle: the bit stays set
0x310C    TRACE_WR_PTR        RO      [PTR_W-1:0] index of the next entry written; [31]
                                      WRAPPED
0x3110    TRACE_RD_PTR        RW      [PTR_W-1:0] entry index of the read window (PTR_W =
                                      clog2(ENTRIES)); reset 0; a write whose bits [15:0] are
                                      >= ENTRIES is refused (PSLVERR); advanced by a read of
                                      TRACE_DATA3; a write (and CLEAR) empties the window
                                      register
0x3114    TRACE_LOST          RO      [31:0] admitted events dropped since CLEAR, saturating
0x3118    TRACE_INFO          RO      [15:0] ENTRIES (0 = 65536), [23:16] 32-bit words per
                                      entry (4), [31:24] packet format version (1)
0x3120    TRACE_TRIG          RW      fault trigger: [0] START, [1] STOP; performance-counter
                                      threshold trigger: [4] START, [5] STOP; both bits of a
                                      trigger set: it stops; reset 0
0x3140    FILT_CTRL           RW      [0] REQ_EN, [1] RSP_EN, [2] WR_EN, [3] RD_EN, [4]
                                      ERR_ONLY, [5] ADDR_EN; reset 0x0F
0x3144    FILT_MGR            RW      [NUM_MGR-1:0] manager mask; reset all ones; other bits 0
0x3148    FILT_SUB            RW      [NUM_SUB-1:0] subordinate mask, [8] DERR (decode-error
                                      requests); reset all ones; other bits 0
0x314C    FILT_ID             RW      [7:0] ID_MATCH, [23:16] ID_MASK (bits MGR_ID_W and above
                                      read 0); reset 0 (every ID)
0x3150    FILT_ADDR_LO        RW      address window low bound, bits [31:0]; reset 0
0x3154    FILT_ADDR_LO_HI     RW      [7:0] low bound bits [39:32] (the bounds are 40 bits in
                                      every configuration); reset 0
0x3158    FILT_ADDR_HI        RW      address window high bound (included), bits [31:0]; reset
                                      all ones
0x315C    FILT_ADDR_HI_HI     RW      [7:0] high bound bits [39:32]; reset 0xFF
0x3180    TRACE_DATA0         RO      entry RD_PTR, word 0; the read loads the window register
                                      from the RAM (0 for an unwritten entry)
0x3184    TRACE_DATA1         RO      window register, word 1
0x3188    TRACE_DATA2         RO      window register, word 2
0x318C    TRACE_DATA3         RO      window register, word 3; the read advances RD_PTR when
                                      the window holds a written entry
========  ==================  ======  =========================================================

Programming sequence: STOP and wait for ACTIVE = 0 and BUSY = 0; CLEAR; write TRACE_CTRL, the
filter and TRACE_TRIG; START (or arm a start trigger). To read: STOP (or wait for the
interrupt), wait for BUSY = 0, read TRACE_WR_PTR, set TRACE_RD_PTR to the oldest entry and read
four words per entry; TRACE_LOST gives the drops.

Debug manager registers
-----------------------

Range 0x3400-0x3FFF, served by the debug manager's register-bus block (``hk_dbg_regs``;
``doc/units/dbg.rst``). Other offsets of the range return ``pslverr``. ``NW = 16 x DATA_W / 32``
buffer words (128 in smartnic-main, 32 in bringup-min).

=========  ==================  ======  =========================================================
Offset     Name                Access  Fields
=========  ==================  ======  =========================================================
0x3400     DBG_ADDR_LO         RW      [31:0] start address bits [31:0]; reset 0
0x3404     DBG_ADDR_HI         RW      [ADDR_W-33:0] address bits [ADDR_W-1:32] (one stored,
                                       unused bit when ADDR_W = 32); reset 0
0x3408     DBG_CFG             RW      [3:0] LEN; [6:4] SIZE; [9:8] BURST (reset 1, INCR);
                                       [12] WRITE; [18:16] PROT; [23:20] QOS; [27:24] CACHE
0x340C     DBG_CMD             WO      [0] START; [1] ABORT; reads 0
0x3410     DBG_STATUS          mixed   [0] BUSY (RO); [1] DONE (W1C); [2] REFUSED (W1C); [3]
                                       BAD_PROG (W1C); [5:4] RESP (RO); [6] RESP_ERR (W1C);
                                       [7] ABORTED (W1C); [12:8] RBEATS (RO); [13] TIMEOUT
                                       (W1C); [14] DRAIN (RO); [15] NONSEC (RO); reset 0
0x3414     DBG_TIMEOUT         RW      [31:0] LIMIT: cycle limit of a transfer, 0 = none; reset 0
0x3800+4w  DBG_WBUF_w          RW      w = 0 .. NW-1: bits [32 (w mod (DATA_W/32)) +: 32] of
                                       write beat w / (DATA_W/32); reset 0
0x3C00+4w  DBG_RBUF_w          RO      the same layout for the read beats; reset 0
=========  ==================  ======  =========================================================

While BUSY or DRAIN is 1, writes to DBG_ADDR_LO, DBG_ADDR_HI, DBG_CFG, DBG_TIMEOUT and
DBG_WBUF_w are ignored and return ``pslverr``. A W1C bit is cleared by a 1 written with the
strobe of its byte lane. The secure bit of the transfer's AxPROT is DBG_CFG.PROT[1] OR the
PPROT[1] of the START write (``doc/units/dbg.rst``, "Security").

Snapshot registers
------------------

Range 0x4000-0x7FFF, served by the snapshot's register-bus block (``hk_snap``;
``doc/units/snapshot.rst``). Other offsets of the range return ``pslverr``; every register is RO
except SNAP_CMD, and every reset value is 0. SNAP_TIME, SNAP_OUT, SNAP_ROB and the ages are
captured by CAPTURE (the ages once SCAN is 0 again); the entry registers are read live, the
table of the cycle after the request, and an entry not in use reads 0.

=================  ==================  ======  ================================================
Offset             Name                Access  Fields
=================  ==================  ======  ================================================
0x4000             SNAP_CMD            WO      [0] CAPTURE; reads 0
0x4004             SNAP_STATUS         RO      [0] VALID: a capture has been taken,
                                               [1] SCAN: the age scan runs (ages read 0)
0x4008             SNAP_TIME           RO      [31:0] time base in the capture cycle
0x4100+0x100m      SNAP_OUT_m          RO      [7:0] RD, [23:16] WR: transactions in flight
+0x04              SNAP_ROB_m          RO      [15:0] RD_BEATS, [23:16] WR_HELD
+0x08              SNAP_AGE_RD_m       RO      [31:0] age of the oldest read in flight
                                               in the capture cycle
+0x0C              SNAP_AGE_WR_m       RO      [31:0] the same for writes
+0x40+4e           SNAP_RD_ENTRY_m_e   RO      read remapper entry e (live): [7:0] COUNT,
                                               [15:8] MID, [19:16] DEST, [20] DEST_ERR,
                                               [31] VALID
+0x80+4e           SNAP_WR_ENTRY_m_e   RO      write remapper entry e, the same fields
=================  ==================  ======  ================================================

m = 0 .. NUM_FMGR-1 (the debug manager last), e = 0 .. 2**RID_W-1.
