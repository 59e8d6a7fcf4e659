// Hickory-AXI: subordinate node and its in-flight tracker (subordinate node page,
// "In-flight tracker").
// Included inside a module body after hk_axi_defs.vh. The including module must declare the
// parameter ADDR_W.

// Address granule of the tracker's byte ranges: 64-byte lines inside a 4 KB page. An entry
// holds a page tag, the first and the last line of its burst, and a flag for a burst that
// leaves its page (illegal in AXI; such an entry overlaps every query).
localparam integer HK_TRK_PAGE_LSB = 12;  // address bit of page bit 0
localparam integer HK_TRK_LINE_LSB = 6;  // address bit of line bit 0
localparam integer HK_TRK_LINE_W = HK_TRK_PAGE_LSB - HK_TRK_LINE_LSB;  // lines per page: 64
localparam integer HK_TRK_PAGE_W = ADDR_W - HK_TRK_PAGE_LSB;  // page number bits

// Query ports of hk_sub_track, one per user in the node. Each returns, for the request that
// its user presents, the valid entries that overlap it (per direction) and the valid entries
// with its fabric ID (per direction), without the entries that retire in the same cycle.
localparam integer HK_TRK_Q_ATOMIC = 0;  // hk_atomic_eng: the atomic at its s_aw input
localparam integer HK_TRK_Q_EXCL_AR = 1;  // hk_excl_mon: the read at its s_ar input
localparam integer HK_TRK_Q_EXCL_AW = 2;  // hk_excl_mon: the write at its s_aw input
localparam integer HK_TRK_NUM_Q = 3;
// Park entries of the exclusive monitor; the atomic engine sees them (its MPARK).
localparam integer HK_EXCL_PARK = 4;
// Query outputs that the node reads (bit q for query port q): the tracker's Q_* parameters for
// a figure of the unit alone with the node's comparators (the node leaves the other vectors
// unconnected, so synthesis removes them there):
// the atomic's overlapping read and write entries, the exclusive read's overlapping write
// entries and read entries of its fabric ID, the exclusive write's write entries of its ID.
localparam [31:0] HK_TRK_Q_RD_OVL = 32'd1 << HK_TRK_Q_ATOMIC;
localparam [31:0] HK_TRK_Q_WR_OVL = (32'd1 << HK_TRK_Q_ATOMIC) | (32'd1 << HK_TRK_Q_EXCL_AR);
localparam [31:0] HK_TRK_Q_RD_FID = 32'd1 << HK_TRK_Q_EXCL_AR;
localparam [31:0] HK_TRK_Q_WR_FID = 32'd1 << HK_TRK_Q_EXCL_AW;
