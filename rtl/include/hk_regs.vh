// Hickory-AXI register block: interrupt bit positions of IRQ_STATUS, IRQ_ENABLE and
// IRQ_PENDING (Hickory-AXI registers, "Interrupts"), and the register-bus block ranges
// (Hickory-AXI registers, "Register map"). Included inside a module body.

// Interrupt sources: one-cycle event pulses latched in IRQ_STATUS. Bit HK_IRQ_ARB is reserved
// and reads 0: the arbiter blocks interrupt through their own ARB_STATUS and ARB_IRQ_EN.
localparam integer HK_IRQ_W = 16;
localparam integer HK_IRQ_FAULT = 0;  // a fault was written to the fault log
localparam integer HK_IRQ_FAULT_OVF = 1;  // a fault was not logged
localparam integer HK_IRQ_ARB = 2;  // reserved (arbiter blocks: ARB_STATUS, ARB_IRQ_EN)
localparam integer HK_IRQ_FW = 3;  // firewall configuration status (set at a commit)
localparam integer HK_IRQ_QOS = 4;  // a regulator started raising AxQOS
localparam integer HK_IRQ_PERF = 5;  // a performance counter overflowed
localparam integer HK_IRQ_TRACE = 6;  // the trace stopped (full in stop mode, or a trigger)
localparam integer HK_IRQ_DBG_DONE = 7;  // a debug-manager transfer completed
localparam integer HK_IRQ_DBG_ERR = 8;  // a debug-manager START refused, or SLVERR / DECERR

// Register-bus block ranges: byte address bits [15:8] (256-byte pages).
localparam [7:0] HK_RB_QOS_FIRST = 8'h08;  // 0x0800 - 0x0BFF
localparam [7:0] HK_RB_QOS_LAST = 8'h0B;
localparam [7:0] HK_RB_FLOG_FIRST = 8'h0C;  // 0x0C00 - 0x0FFF
localparam [7:0] HK_RB_FLOG_LAST = 8'h0F;
localparam [7:0] HK_RB_FW_FIRST = 8'h10;  // 0x1000 - 0x1FFF
localparam [7:0] HK_RB_FW_LAST = 8'h1F;
localparam [7:0] HK_RB_PERF_FIRST = 8'h20;  // 0x2000 - 0x30FF
localparam [7:0] HK_RB_PERF_LAST = 8'h30;
localparam [7:0] HK_RB_TRACE_FIRST = 8'h31;  // 0x3100 - 0x33FF
localparam [7:0] HK_RB_TRACE_LAST = 8'h33;
localparam [7:0] HK_RB_DBG_FIRST = 8'h34;  // 0x3400 - 0x3FFF
localparam [7:0] HK_RB_DBG_LAST = 8'h3F;
localparam [7:0] HK_RB_SNAP_FIRST = 8'h40;  // 0x4000 - 0x7FFF
localparam [7:0] HK_RB_SNAP_LAST = 8'h7F;
// Cycles hk_regs waits for a block's acknowledge before it answers PSLVERR (a range whose
// block is not built in this release, or a block that does not answer).
localparam integer HK_RB_TIMEOUT = 15;

// Outstanding-transaction snapshot: widths of the count fields of SNAP_OUT, SNAP_ROB and
// SNAP_*_ENTRY (Hickory-AXI registers, "Snapshot registers"), which the manager nodes' snapshot
// outputs use too.
localparam integer HK_SNAP_CNT_W = 8;  // COUNT, SNAP_OUT.RD/WR, SNAP_ROB.WR_HELD
localparam integer HK_SNAP_BEATS_W = 16;  // SNAP_ROB.RD_BEATS
