// Hickory-AXI configuration smartnic-main: 8 managers, 8 subordinates, 256-bit fabric.
// Included inside the body of hk_xbar (and of the testbench top) through hk_cfg.vh.
// The architecture specification, section "Configurations", states the shipped values; where
// a value here differs from it, the known-issues list in the README gives the reason.

localparam integer HK_NUM_MGR = 8;
localparam integer HK_NUM_SUB = 8;
localparam integer HK_ADDR_W = 40;
localparam integer HK_DATA_W = 256;       // fabric data width
localparam integer HK_USER_W = 8;         // AWUSER / ARUSER
localparam integer HK_MGR_ID_W = 8;       // AXI ID width at the manager ports
localparam integer HK_RID_W = 4;          // remapped ID: 16 table entries per manager
localparam integer HK_MAX_OUT_RD = 32;    // outstanding reads per manager
localparam integer HK_MAX_OUT_WR = 32;    // outstanding writes per manager
localparam integer HK_ROB_RD_BEATS = 256;  // read reorder buffer per manager, fabric beats
localparam integer HK_W_ORDER_DEPTH = 8;  // granted AWs awaiting W data, per subordinate
localparam integer HK_ARB_SLOTS = 64;     // TDMA slots per arbiter frame table (share step 1/64 for 8 managers)

// Periphery (architecture specification, "Configurations"; the unit pages justify the values).
localparam integer HK_FW_REGIONS = 16;      // firewall regions per subordinate
localparam integer HK_FAULT_LOG_DEPTH = 16;  // fault-log FIFO entries
localparam integer HK_PERF_GROUPS = 16;     // performance counter groups
localparam integer HK_TRACE_ENTRY_W = 128;  // bits per trace RAM word
localparam integer HK_TRACE_ENTRIES = 512;  // trace RAM words

// Per-port data widths, 16 bits per port, port 0 in the least significant bits.
// Managers: 0-3 packet DMA (256), 4 host PCIe bridge (256), 5 CPU cluster (128), 6 wide packet
// DMA (512), 7 management CPU (64). Subordinates: 0-3 DDR channels (512), 4-5 packet-buffer SRAM
// (256), 6 PCIe outbound (256), 7 peripheral segment (64).
localparam [16*HK_NUM_MGR-1:0] HK_MGR_PORT_DATA_W = {
  16'd64, 16'd512, 16'd128, 16'd256, 16'd256, 16'd256, 16'd256, 16'd256
};
localparam [16*HK_NUM_SUB-1:0] HK_SUB_PORT_DATA_W = {
  16'd64, 16'd256, 16'd256, 16'd256, 16'd512, 16'd512, 16'd512, 16'd512
};

// Clock relation per port (1 = asynchronous to the fabric clock, through hk_axi_cdc). In the
// reference flow the host PCIe bridge (manager 4) and PCIe outbound (subordinate 6) run at
// 625 MHz, the DDR channels (subordinates 0-3) at 250 MHz.
localparam [HK_NUM_MGR-1:0] HK_MGR_PORT_ASYNC = 8'h10;
localparam [HK_NUM_SUB-1:0] HK_SUB_PORT_ASYNC = 8'h4F;

// Subordinate capabilities (1 = native). A subordinate without native exclusives gets an
// exclusive monitor, one without native atomics the atomic engine. No subordinate uses its own
// exclusive monitor: the ID remapper gives the read and the write of an exclusive pair
// different fabric IDs, so a monitor that matches them by AXI ID (as the AXI specification
// describes) would fail every exclusive write; the fabric's monitor matches by manager and
// manager ID instead (architecture specification, "Configurations").
localparam [HK_NUM_SUB-1:0] HK_SUB_NATIVE_EXCL = 8'h00;
localparam [HK_NUM_SUB-1:0] HK_SUB_NATIVE_ATOMIC = 8'h40;  // PCIe outbound
localparam integer HK_EXCL_MONITORS = 8;  // per subordinate without native exclusives

// Subordinate node (subordinate node page): in-flight tracker entries per direction (the
// transactions in flight below the node's units at one subordinate: 32 INCR8 reads cover 256
// beats, enough for a DDR channel's latency), the tracker's page tag bits (fewer than the page
// number: a folded tag, conservative), atomics in progress per atomic engine, subordinates that
// do not support exclusives (no monitor; an exclusive gets OKAY, never EXOKAY), and the
// firewall's table at reset (1 = allow everything until the first commit).
localparam integer HK_SUB_TRK_RD = 32;
localparam integer HK_SUB_TRK_WR = 32;
localparam integer HK_SUB_TRK_TAG_W = 12;
localparam integer HK_ATOMIC_SLOTS = 4;
localparam [HK_NUM_SUB-1:0] HK_SUB_EXCL_NONE = 8'h40;  // PCIe outbound
localparam integer HK_FW_RESET_ALLOW = 1;

// Conversion units: transactions in flight per direction through a width or clock converter
// (32 INCR8 reads cover 256 beats, enough for a DDR channel's latency), and the entries of
// each asynchronous FIFO.
localparam integer HK_PORT_MAX_OUT = 32;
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
  10'b00111_10111,  // manager 7
  10'b00111_10111,  // manager 6
  10'b00111_10111,  // manager 5
  10'b11111_11111,  // manager 4
  10'b11111_11111,  // manager 3
  10'b11111_11111,  // manager 2
  10'b11111_11111,  // manager 1
  10'b11111_11111   // manager 0
};
localparam [10*HK_NUM_SUB-1:0] HK_SUB_CONV_SLICE = {
  10'b00111_00111,  // subordinate 7
  10'b11111_11111,  // subordinate 6
  10'b11111_11111,  // subordinate 5
  10'b11111_11111,  // subordinate 4
  10'b01111_00111,  // subordinate 3
  10'b01111_00111,  // subordinate 2
  10'b01111_00111,  // subordinate 1
  10'b01111_00111   // subordinate 0
};

// Address map: rule k matches when (addr & MASK_k) == BASE_k. Rule 0 in the least significant
// bits. Addresses that match no rule receive DECERR.
localparam integer HK_NUM_RULES = 8;
localparam [HK_NUM_RULES*HK_ADDR_W-1:0] HK_RULE_BASE = {
  40'h30_0000_0000,  // rule 7: subordinate 7, peripheral segment, 256 MiB
  40'h20_0000_0000,  // rule 6: subordinate 6, PCIe outbound, 64 GiB
  40'h10_0400_0000,  // rule 5: subordinate 5, packet-buffer SRAM 1, 64 MiB
  40'h10_0000_0000,  // rule 4: subordinate 4, packet-buffer SRAM 0, 64 MiB
  40'h0C_0000_0000,  // rule 3: subordinate 3, DDR channel 3, 16 GiB
  40'h08_0000_0000,  // rule 2: subordinate 2, DDR channel 2, 16 GiB
  40'h04_0000_0000,  // rule 1: subordinate 1, DDR channel 1, 16 GiB
  40'h00_0000_0000   // rule 0: subordinate 0, DDR channel 0, 16 GiB
};
localparam [HK_NUM_RULES*HK_ADDR_W-1:0] HK_RULE_MASK = {
  40'hFF_F000_0000,
  40'hF0_0000_0000,
  40'hFF_FC00_0000,
  40'hFF_FC00_0000,
  40'hFC_0000_0000,
  40'hFC_0000_0000,
  40'hFC_0000_0000,
  40'hFC_0000_0000
};
localparam [HK_NUM_RULES*4-1:0] HK_RULE_SUB = {
  4'd7, 4'd6, 4'd5, 4'd4, 4'd3, 4'd2, 4'd1, 4'd0
};
localparam [HK_NUM_RULES*4-1:0] HK_RULE_REGION = {
  4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0
};
