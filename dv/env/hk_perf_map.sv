// Hickory-AXI testbench: the register map of the performance monitor and of the trace as the
// registers chapter and the performance monitor page give it ("Performance monitor registers",
// "Trace registers"; performance monitor page, "Registers", "Source binding"): offsets, fields
// and counter indices, typed in from the specification (never taken from the RTL's include
// files), and the configuration values of the unit pages. The monitor has no snapshot copy:
// 0x3018 (formerly SNAP_TIME) and 0x3024 (formerly PERF_THR_VAL) name no register, PERF_CMD
// bit 0 (formerly SNAPSHOT) is reserved.
class hk_perf_map;
  // Performance monitor: group g at PERF_GRP_BASE + PERF_GRP_STRIDE x g, global block.
  localparam bit [15:0] PERF_GRP_BASE = 16'h2000;
  localparam bit [15:0] PERF_GRP_STRIDE = 16'h0100;
  localparam bit [15:0] PERF_GLB = 16'h3000;
  localparam bit [15:0] PERF_FIRST = 16'h2000;
  localparam bit [15:0] PERF_LAST = 16'h30FF;
  // Global block.
  localparam bit [15:0] PERF_CTRL = 16'h3000;
  localparam bit [15:0] PERF_CMD = 16'h3004;
  localparam bit [15:0] PERF_STATUS = 16'h3008;
  localparam bit [15:0] PERF_OVF = 16'h300C;
  localparam bit [15:0] PERF_INFO = 16'h3010;
  localparam bit [15:0] PERF_ELAPSED = 16'h3014;
  localparam bit [15:0] PERF_FORMER_SNAP_TIME = 16'h3018;  // no register
  localparam bit [15:0] PERF_THR_SEL = 16'h3020;
  localparam bit [15:0] PERF_FORMER_THR_VAL = 16'h3024;  // no register
  localparam bit [15:0] PERF_THR_STATUS = 16'h3028;
  // PERF_THR_SEL fields.
  localparam int unsigned THR_GRP_LSB = 0;
  localparam int unsigned THR_CNT_LSB = 8;
  localparam int unsigned THR_EN = 31;
  // PERF_CTRL fields.
  localparam int unsigned CTRL_RUN = 0;
  localparam int unsigned CTRL_FREEZE = 1;
  localparam int unsigned CTRL_SAT = 2;
  localparam int unsigned CTRL_FREEZE_ON_OVF = 3;
  // PERF_CMD fields (bit 0 reserved: a write of 1 has no effect).
  localparam int unsigned CMD_RESERVED0 = 0;
  localparam int unsigned CMD_CLEAR = 1;
  // PERF_STATUS fields.
  localparam int unsigned STATUS_COUNTING = 0;
  localparam int unsigned STATUS_OVF_FROZEN = 1;
  localparam int unsigned STATUS_ELAPSED_OVF = 2;
  // Group block offsets.
  localparam bit [7:0] GRP_CTRL = 8'h00;
  localparam bit [7:0] GRP_STATUS = 8'h04;
  localparam bit [7:0] GRP_OVF = 8'h08;
  localparam bit [7:0] FLT_ID = 8'h10;
  localparam bit [7:0] FLT_QOS = 8'h14;
  localparam bit [7:0] FLT_ADDR_BASE_LO = 8'h18;
  localparam bit [7:0] FLT_ADDR_BASE_HI = 8'h1C;
  localparam bit [7:0] FLT_ADDR_LIMIT_LO = 8'h20;
  localparam bit [7:0] FLT_ADDR_LIMIT_HI = 8'h24;
  localparam bit [7:0] HIST_CFG = 8'h28;
  localparam bit [7:0] CNT_BASE = 8'h40;
  // GRP_CTRL fields.
  localparam int unsigned GC_EN = 0;
  localparam int unsigned GC_DIR = 1;
  localparam int unsigned GC_SUB = 2;
  localparam int unsigned GC_PORT_LSB = 4;
  localparam int unsigned GC_FLT_LSB = 8;
  // GRP_STATUS fields.
  localparam int unsigned GS_BAD_PORT = 0;
  // Filter modes.
  localparam int unsigned FLT_NONE = 0;
  localparam int unsigned FLT_IDR = 1;
  localparam int unsigned FLT_QOSR = 2;
  localparam int unsigned FLT_ADDRW = 3;
  // Counter indices (offset CNT_BASE + 4k). C_IDLE is derived (ELAPSED - CYC_ARB - CYC_XFER):
  // read-only, no overflow.
  localparam int unsigned C_IDLE = 0;
  localparam int unsigned C_ARB = 1;
  localparam int unsigned C_XFER = 2;
  localparam int unsigned C_TXNS = 3;
  localparam int unsigned C_TXN_BEATS = 4;
  localparam int unsigned C_STALL_ADDR = 5;
  localparam int unsigned C_STALL_DATA = 6;
  localparam int unsigned C_STALL_ARB = 7;
  localparam int unsigned C_STALL_WORDER = 8;
  localparam int unsigned C_STALL_REMAP = 9;
  localparam int unsigned C_STALL_ROB = 10;
  localparam int unsigned C_STALL_QOS = 11;
  localparam int unsigned C_STALL_FW = 12;
  localparam int unsigned C_OWN_USED = 13;
  localparam int unsigned C_OWN_UNUSED = 14;
  localparam int unsigned C_OTHER_USED = 15;
  localparam int unsigned C_LAT_COUNT = 16;
  localparam int unsigned C_LAT_SUM_LO = 17;
  localparam int unsigned C_LAT_SUM_HI = 18;
  localparam int unsigned C_LAT_MINMAX = 19;
  localparam int unsigned C_HIST_0 = 20;  // HIST_0 .. HIST_9: power-of-two bins
  localparam int unsigned C_HIST_9 = 29;
  localparam int unsigned N_CNT = 30;  // counter offsets 0x40 .. 0xB4
  localparam int unsigned HIST_BINS = 10;
  // GRP_OVF: the bits of the counters that can overflow (1 to 17, 20 to 29).
  localparam bit [31:0] GRP_OVF_MASK = 32'h3FF3_FFFE;
  // GRP_OVF bit of LAT_SUM.
  localparam int unsigned OVF_LAT_SUM = 17;

  // Trace registers (absolute offsets).
  localparam bit [15:0] TRACE_FIRST = 16'h3100;
  localparam bit [15:0] TRACE_LAST = 16'h33FF;
  localparam bit [15:0] TRACE_CTRL = 16'h3100;
  localparam bit [15:0] TRACE_CMD = 16'h3104;
  localparam bit [15:0] TRACE_STATUS = 16'h3108;
  localparam bit [15:0] TRACE_WR_PTR = 16'h310C;
  localparam bit [15:0] TRACE_RD_PTR = 16'h3110;
  localparam bit [15:0] TRACE_LOST = 16'h3114;
  localparam bit [15:0] TRACE_INFO = 16'h3118;
  localparam bit [15:0] TRACE_TRIG = 16'h3120;
  localparam bit [15:0] FILT_CTRL = 16'h3140;
  localparam bit [15:0] FILT_MGR = 16'h3144;
  localparam bit [15:0] FILT_SUB = 16'h3148;
  localparam bit [15:0] FILT_ID = 16'h314C;
  localparam bit [15:0] FILT_ADDR_LO = 16'h3150;
  localparam bit [15:0] FILT_ADDR_LO_HI = 16'h3154;
  localparam bit [15:0] FILT_ADDR_HI = 16'h3158;
  localparam bit [15:0] FILT_ADDR_HI_HI = 16'h315C;
  localparam bit [15:0] TRACE_DATA0 = 16'h3180;
  localparam bit [15:0] TRACE_DATA1 = 16'h3184;
  localparam bit [15:0] TRACE_DATA2 = 16'h3188;
  localparam bit [15:0] TRACE_DATA3 = 16'h318C;
  // TRACE_CMD bits.
  localparam int unsigned TCMD_START = 0;
  localparam int unsigned TCMD_STOP = 1;
  localparam int unsigned TCMD_CLEAR = 2;
  // TRACE_STATUS bits.
  localparam int unsigned TS_ACTIVE = 0;
  localparam int unsigned TS_BUSY = 1;
  localparam int unsigned TS_FULL = 2;
  localparam int unsigned TS_WRAPPED = 3;
  localparam int unsigned TS_STOP_FULL = 8;
  localparam int unsigned TS_STOP_TRIG = 9;
  localparam int unsigned TS_START_TRIG = 10;
  // FILT_CTRL bits.
  localparam int unsigned FC_REQ_EN = 0;
  localparam int unsigned FC_RSP_EN = 1;
  localparam int unsigned FC_WR_EN = 2;
  localparam int unsigned FC_RD_EN = 3;
  localparam int unsigned FC_ERR_ONLY = 4;
  localparam int unsigned FC_ADDR_EN = 5;
  // Packet types (word 1 [2:0]).
  localparam bit [2:0] PKT_WR_REQ = 3'd1;
  localparam bit [2:0] PKT_RD_REQ = 3'd2;
  localparam bit [2:0] PKT_WR_RSP = 3'd3;
  localparam bit [2:0] PKT_RD_RSP = 3'd4;
  localparam bit [2:0] PKT_LOST = 3'd7;
  // Trace packet format version (TRACE_INFO [31:24]).
  localparam int unsigned TRACE_FMT_VERSION = 1;
  // Register-bus acknowledge delays (cycles after rb_req): performance monitor 4 (a read samples
  // in rb_req + 2); trace 2, and 4 for TRACE_DATA0.
  localparam int unsigned PERF_ACK_DELAY = 4;
  localparam int unsigned TRACE_ACK_DELAY = 2;
  localparam int unsigned TRACE_DATA0_ACK_DELAY = 4;
  // Interrupt bits of IRQ_STATUS (registers chapter, "Interrupts").
  localparam int unsigned IRQ_PERF = 5;
  localparam int unsigned IRQ_TRACE = 6;
  localparam bit [15:0] IRQ_STATUS = 16'h0020;
  localparam bit [15:0] IRQ_ENABLE = 16'h0024;

  // Configuration values (architecture specification, "Configurations"; unit pages).
  static function int unsigned perf_groups();
    return (hk_dv_cfg::num_mgr > 2) ? 16 : 4;
  endfunction

  // BIND (performance monitor page, "Source binding"): 8 with more than 16 sources, else 1;
  // group g observes port p only when p mod BIND = g mod BIND.
  static function int unsigned perf_bind();
    return (2 * (hk_dv_cfg::num_mgr + hk_dv_cfg::num_sub) > 16) ? 8 : 1;
  endfunction

  static function bit bind_ok(int unsigned g, int unsigned p);
    return (p % perf_bind()) == (g % perf_bind());
  endfunction

  // ID_W of the filter's ID range: max(MGR_ID_W, FID_W).
  static function int unsigned flt_id_w();
    return (hk_dv_cfg::mgr_id_w > hk_dv_cfg::fid_w) ? hk_dv_cfg::mgr_id_w : hk_dv_cfg::fid_w;
  endfunction

  static function int unsigned trace_entries();
    return (hk_dv_cfg::num_mgr > 2) ? 512 : 256;
  endfunction

  static function bit [15:0] grp_addr(int unsigned g, bit [7:0] ofs);
    return PERF_GRP_BASE + 16'(g) * PERF_GRP_STRIDE + 16'(ofs);
  endfunction

  static function bit [15:0] cnt_addr(int unsigned g, int unsigned k);
    return grp_addr(g, CNT_BASE + 8'(4 * k));
  endfunction

  static function string cnt_name(int unsigned k);
    case (k)
      C_IDLE: return "CYC_IDLE";
      C_ARB: return "CYC_ARB";
      C_XFER: return "CYC_XFER";
      C_TXNS: return "TXNS";
      C_TXN_BEATS: return "TXN_BEATS";
      C_STALL_ADDR: return "STALL_ADDR";
      C_STALL_DATA: return "STALL_DATA";
      C_STALL_ARB: return "STALL_ARB";
      C_STALL_WORDER: return "STALL_WORDER";
      C_STALL_REMAP: return "STALL_REMAP";
      C_STALL_ROB: return "STALL_ROB";
      C_STALL_QOS: return "STALL_QOS";
      C_STALL_FW: return "STALL_FW";
      C_OWN_USED: return "SLOT_OWN_USED";
      C_OWN_UNUSED: return "SLOT_OWN_UNUSED";
      C_OTHER_USED: return "SLOT_OTHER_USED";
      C_LAT_COUNT: return "LAT_COUNT";
      C_LAT_SUM_LO: return "LAT_SUM_LO";
      C_LAT_SUM_HI: return "LAT_SUM_HI";
      C_LAT_MINMAX: return "LAT_MINMAX";
      default: begin
        if (k >= C_HIST_0 && k <= C_HIST_9) return $sformatf("HIST_%0d", k - C_HIST_0);
        return $sformatf("counter %0d", k);
      end
    endcase
  endfunction
endclass
