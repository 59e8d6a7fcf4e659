// Hickory-AXI configuration bringup-min: 2 managers, 3 subordinates, 64-bit fabric.
// Included inside the body of hk_xbar (and of the testbench top) through hk_cfg.vh.
// The architecture specification, section "Configurations", states the shipped values; where
// a value here differs from it, the known-issues list in the README gives the reason.

localparam integer HK_NUM_MGR = 2;
localparam integer HK_NUM_SUB = 3;
localparam integer HK_ADDR_W = 32;
localparam integer HK_DATA_W = 64;        // fabric data width
localparam integer HK_USER_W = 2;         // AWUSER / ARUSER
localparam integer HK_MGR_ID_W = 4;       // AXI ID width at the manager ports
localparam integer HK_RID_W = 2;          // remapped ID: 4 table entries per manager
localparam integer HK_MAX_OUT_RD = 4;     // outstanding reads per manager
localparam integer HK_MAX_OUT_WR = 4;     // outstanding writes per manager
localparam integer HK_ROB_RD_BEATS = 32;  // read reorder buffer per manager, fabric beats
localparam integer HK_W_ORDER_DEPTH = 4;  // granted AWs awaiting W data, per subordinate
localparam integer HK_ARB_SLOTS = 16;     // TDMA slots per arbiter frame table (share step 1/16 for 2 managers)

// Periphery (architecture specification, "Configurations"; the unit pages justify the values).
localparam integer HK_FW_REGIONS = 4;       // firewall regions per subordinate
localparam integer HK_FAULT_LOG_DEPTH = 4;  // fault-log FIFO entries
localparam integer HK_PERF_GROUPS = 4;      // performance counter groups
localparam integer HK_TRACE_ENTRY_W = 128;  // bits per trace RAM word
localparam integer HK_TRACE_ENTRIES = 256;  // trace RAM words

// Per-port data widths, 16 bits per port, port 0 in the least significant bits. Subordinate 2
// (peripheral segment) is a 32-bit port behind a downsizer.
localparam [16*HK_NUM_MGR-1:0] HK_MGR_PORT_DATA_W = {16'd64, 16'd64};
localparam [16*HK_NUM_SUB-1:0] HK_SUB_PORT_DATA_W = {16'd32, 16'd64, 16'd64};

// Clock relation per port (1 = asynchronous to the fabric clock, through hk_axi_cdc).
// Subordinate 1 (packet-buffer SRAM) runs on its own clock (625 MHz in the reference flow).
localparam [HK_NUM_MGR-1:0] HK_MGR_PORT_ASYNC = 2'b00;
localparam [HK_NUM_SUB-1:0] HK_SUB_PORT_ASYNC = 3'b010;

// Subordinate capabilities (1 = native). A subordinate without native exclusives gets an
// exclusive monitor, one without native atomics the atomic engine. No subordinate uses its own
// exclusive monitor: the ID remapper gives the read and the write of an exclusive pair
// different fabric IDs, so a monitor that matches them by AXI ID (as the AXI specification
// describes) would fail every exclusive write; the fabric's monitor matches by manager and
// manager ID instead (architecture specification, "Configurations").
localparam [HK_NUM_SUB-1:0] HK_SUB_NATIVE_EXCL = 3'b000;
localparam [HK_NUM_SUB-1:0] HK_SUB_NATIVE_ATOMIC = 3'b000;
localparam integer HK_EXCL_MONITORS = 2;  // per subordinate without native exclusives

// Subordinate node (subordinate node page): in-flight tracker entries per direction (the
// transactions in flight below the node's units at one subordinate: 32 INCR8 reads cover 256
// beats, enough for a DDR channel's latency), the tracker's page tag bits (fewer than the page
// number: a folded tag, conservative), atomics in progress per atomic engine, subordinates that
// do not support exclusives (no monitor; an exclusive gets OKAY, never EXOKAY), and the
// firewall's table at reset (1 = allow everything until the first commit).
localparam integer HK_SUB_TRK_RD = 8;
localparam integer HK_SUB_TRK_WR = 8;
localparam integer HK_SUB_TRK_TAG_W = 20;
localparam integer HK_ATOMIC_SLOTS = 2;
localparam [HK_NUM_SUB-1:0] HK_SUB_EXCL_NONE = 3'b000;
localparam integer HK_FW_RESET_ALLOW = 1;

// Conversion units: transactions in flight per direction through a width or clock converter,
// and the entries of each asynchronous FIFO.
localparam integer HK_PORT_MAX_OUT = 8;
localparam integer HK_CDC_DEPTH = 8;
// Write-burst gate behind the upsizer of a manager port narrower than the fabric: fabric W
// beats held so that an AW leaves only with its burst's data, per manager port, 16 bits per
// port (port 0 in the least significant bits). Two of the longest gated bursts (INCR8 at the
// fabric width), so that the next burst collects while the previous one waits for its grant.
// Ports without an upsizer have no gate and ignore their value. HK_WGATE_DEPTH is the value
// of the gated ports, which the testbench's arbitration share model reads.
localparam integer HK_WGATE_DEPTH = 16;
localparam [16*HK_NUM_MGR-1:0] HK_MGR_WGATE_DEPTH = {HK_NUM_MGR{16'd16}};

// Register-slice mode per channel, {R, AR, B, W, AW}, 1 = full (skid buffer), 0 = bypass.
localparam [4:0] HK_MGR_SLICE = 5'b11111;
localparam [4:0] HK_SUB_SLICE = 5'b11111;
// W buffer per manager node, fabric beats between the manager-port W slice and the W steering
// (manager port page, "W buffer"): with the full slices above, a manager whose AW leads its
// first W beat by zero or more cycles keeps WREADY high in the steady state.
localparam integer HK_MGR_W_BUF_DEPTH = 4;

// Slice masks of the width converters, per port, 10 bits per port (port 0 in the least
// significant bits): {M_SLICE, S_SLICE}, each {R, AR, B, W, AW}, 1 = full, 0 = bypass (width
// conversion page, "Pipeline and latency"). The converter's slices merge with the port
// slices: on a manager port the node's full slices are the port register, so the converter's
// AR (both sides) and its R input are bypassed (AR request conversion in front of the node's
// AR slice); on a subordinate port the node's slices face the converter's upstream side, so
// its AR input and R output are bypassed, and its R input from the port too (the slot lookup
// register is the R stage); behind a downsizer, whose piece generator is a register, its AR
// output slice is bypassed as well. Ports without a width converter ignore their bits.
localparam [10*HK_NUM_MGR-1:0] HK_MGR_CONV_SLICE = {
  10'b11111_11111,  // manager 1
  10'b11111_11111   // manager 0
};
localparam [10*HK_NUM_SUB-1:0] HK_SUB_CONV_SLICE = {
  10'b00111_00111,  // subordinate 2
  10'b11111_11111,  // subordinate 1
  10'b11111_11111   // subordinate 0
};

// Address map: rule k matches when (addr & MASK_k) == BASE_k. Rule 0 in the least significant
// bits. Addresses that match no rule receive DECERR.
localparam integer HK_NUM_RULES = 3;
localparam [HK_NUM_RULES*HK_ADDR_W-1:0] HK_RULE_BASE = {
  32'h8000_0000,  // rule 2: subordinate 2, peripheral segment, 16 MiB
  32'h4000_0000,  // rule 1: subordinate 1, packet-buffer SRAM, 256 MiB
  32'h0000_0000   // rule 0: subordinate 0, DDR, 1 GiB
};
localparam [HK_NUM_RULES*HK_ADDR_W-1:0] HK_RULE_MASK = {
  32'hFF00_0000,
  32'hF000_0000,
  32'hC000_0000
};
localparam [HK_NUM_RULES*4-1:0] HK_RULE_SUB = {4'd2, 4'd1, 4'd0};
localparam [HK_NUM_RULES*4-1:0] HK_RULE_REGION = {4'd0, 4'd0, 4'd0};
