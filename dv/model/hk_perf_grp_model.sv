// Hickory-AXI reference model: one counter group of the performance monitor (performance
// monitor page: "Cycle accounting", "Stall causes", "TDMA slot use", "Filter", "Latency
// histogram and statistics", "Counters, width and overflow"; registers chapter, "Performance
// monitor registers"): its configuration registers, its live counters, overflow flags and
// snapshot copies. hk_perf_model drives it once per counted cycle with the conditions of the
// source it is bound to, and applies the register writes at their register-bus cycle.
class hk_perf_grp_model;
  localparam int unsigned N_CNT = hk_perf_map::N_CNT;
  localparam longint unsigned MAX32 = 64'hFFFF_FFFF;
  localparam longint unsigned MAX48 = 64'hFFFF_FFFF_FFFF;

  int unsigned idx;
  // Configuration (reset values of the register map).
  bit [31:0] grp_ctrl;
  bit [31:0] flt_id;
  bit [31:0] flt_qos;
  bit [63:0] flt_base;
  bit [63:0] flt_limit;
  bit [31:0] hist_cfg;
  // Live state.
  longint unsigned live[N_CNT];  // counters 0..16 and 20..29 (32 bits)
  bit live_sat[N_CNT];  // saturated (saturate mode): no count, no overflow until a clear or load
  longint unsigned lat_sum;  // 48 bits
  bit lat_sat;  // the sum saturated (saturate mode): it adds nothing until a clear or a load
  int unsigned lat_min;
  int unsigned lat_max;
  bit [31:0] ovf;
  // Snapshot copies, as read at counter offset k.
  bit [31:0] snap[N_CNT];
  bit snap_valid;
  // Statistics for reports.
  longint unsigned n_cycles;  // cycles counted by this group since the last clear
  bit loaded;  // a counter was loaded since the last clear

  function new(int unsigned g);
    idx = g;
    reset();
  endfunction

  function void reset();
    grp_ctrl = 32'h0;
    flt_id = 32'hFFFF_0000;
    flt_qos = 32'h0000_0F00;
    flt_base = 64'h0;
    flt_limit = '1;
    hist_cfg = {16'd0, 16'd8};
    clear();
    // The snapshot copies are reset to the clear values (a snapshot taken at reset).
    snapshot();
  endfunction

  function void clear();
    for (int unsigned k = 0; k < N_CNT; k++) live[k] = 0;
    for (int unsigned k = 0; k < N_CNT; k++) live_sat[k] = 1'b0;
    lat_sum = 0;
    lat_sat = 1'b0;
    lat_min = 32'hFFFF;
    lat_max = 0;
    ovf = '0;
    n_cycles = 0;
    loaded = 1'b0;
  endfunction

  // Fields.
  function bit en();
    return grp_ctrl[hk_perf_map::GC_EN];
  endfunction
  function bit dir_wr();
    return grp_ctrl[hk_perf_map::GC_DIR];
  endfunction
  function bit sub_side();
    return grp_ctrl[hk_perf_map::GC_SUB];
  endfunction
  function int unsigned port();
    return int'(grp_ctrl[hk_perf_map::GC_PORT_LSB+:3]);
  endfunction
  function int unsigned flt_mode();
    return int'(grp_ctrl[hk_perf_map::GC_FLT_LSB+:2]);
  endfunction
  function bit bad_port();
    return sub_side() ? (port() >= hk_dv_cfg::num_sub) : (port() >= hk_dv_cfg::num_mgr);
  endfunction
  function int unsigned bin_w();
    return int'(hist_cfg[15:0]);
  endfunction
  function int unsigned bin_base();
    return int'(hist_cfg[31:16]);
  endfunction
  // Source index of hk_perf_model: {sub, port, dir}.
  function int unsigned src();
    return (sub_side() ? 16 : 0) + 2 * port() + (dir_wr() ? 1 : 0);
  endfunction

  function string src_str();
    return $sformatf(
        "%s %0d %s%s",
        sub_side() ? "subordinate" : "manager",
        port(),
        dir_wr() ? "write" : "read",
        bad_port() ? " (no such port)" : ""
    );
  endfunction

  // Register offsets of the group block that a write changes (RW fields; strobes honoured).
  static function bit [31:0] merge(bit [31:0] old, bit [31:0] wdata, bit [3:0] strb);
    bit [31:0] r;
    r = old;
    for (int b = 0; b < 4; b++) if (strb[b]) r[8*b+:8] = wdata[8*b+:8];
    return r;
  endfunction

  // A write of the group block at offset ofs (already known to be mapped), applied at its
  // register-bus cycle before that cycle's events are counted.
  function void write(bit [7:0] ofs, bit [31:0] wdata, bit [3:0] strb);
    case (ofs)
      hk_perf_map::GRP_CTRL: grp_ctrl = merge(grp_ctrl, wdata, strb) & 32'h0000_0377;
      hk_perf_map::GRP_OVF: begin
        bit [31:0] m;
        m   = merge(32'd0, wdata, strb);
        ovf = ovf & ~m;
      end
      hk_perf_map::FLT_ID: flt_id = merge(flt_id, wdata, strb);
      hk_perf_map::FLT_QOS: flt_qos = merge(flt_qos, wdata, strb) & 32'h0000_0F0F;
      hk_perf_map::FLT_ADDR_BASE_LO: flt_base[31:0] = merge(flt_base[31:0], wdata, strb);
      hk_perf_map::FLT_ADDR_BASE_HI: flt_base[63:32] = merge(flt_base[63:32], wdata, strb);
      hk_perf_map::FLT_ADDR_LIMIT_LO: flt_limit[31:0] = merge(flt_limit[31:0], wdata, strb);
      hk_perf_map::FLT_ADDR_LIMIT_HI: flt_limit[63:32] = merge(flt_limit[63:32], wdata, strb);
      hk_perf_map::HIST_CFG: hist_cfg = merge(hist_cfg, wdata, strb);
      default: begin
        if (ofs >= hk_perf_map::CNT_BASE && ofs < hk_perf_map::CNT_BASE + 8'(4 * N_CNT))
          load(int'(32'(ofs) - 32'(hk_perf_map::CNT_BASE)) / 4, wdata, strb);
      end
    endcase
  endfunction

  // Counter load: the live counter takes the written bytes.
  function void load(int unsigned k, bit [31:0] wdata, bit [3:0] strb);
    loaded = 1'b1;
    case (k)
      hk_perf_map::C_LAT_SUM_LO: begin
        lat_sum = {16'd0, lat_sum[47:32], merge(32'(lat_sum), wdata, strb)};
        lat_sat = 1'b0;
      end
      hk_perf_map::C_LAT_SUM_HI: begin
        bit [31:0] hi;
        lat_sat = 1'b0;
        hi = merge({16'd0, 16'(lat_sum >> 32)}, wdata, strb);
        lat_sum = {16'd0, hi[15:0], lat_sum[31:0]};
      end
      hk_perf_map::C_LAT_MINMAX: begin
        bit [31:0] mm;
        mm = merge({16'(lat_max), 16'(lat_min)}, wdata, strb);
        lat_min = int'(mm[15:0]);
        lat_max = int'(mm[31:16]);
      end
      default: begin
        live[k] = 64'(merge(32'(live[k]), wdata, strb));
        live_sat[k] = 1'b0;
      end
    endcase
  endfunction

  // Increment counter k by inc; returns 1 on an overflow (an increment that passes all ones;
  // a counter saturated by one is not passed again until a clear or a load).
  function bit inc(int unsigned k, longint unsigned n, bit sat);
    longint unsigned v;
    if (n == 0) return 1'b0;
    if (live_sat[k]) return 1'b0;
    v = live[k] + n;
    if (v > MAX32) begin
      live[k] = sat ? MAX32 : (v & MAX32);
      live_sat[k] = sat;
      ovf[k] = 1'b1;
      return 1'b1;
    end
    live[k] = v;
    return 1'b0;
  endfunction

  function bit match_txn(hk_perf_cond c);
    case (flt_mode())
      hk_perf_map::FLT_IDR: return c.txn_id >= flt_id[15:0] && c.txn_id <= flt_id[31:16];
      hk_perf_map::FLT_QOSR: return c.txn_qos >= flt_qos[3:0] && c.txn_qos <= flt_qos[11:8];
      hk_perf_map::FLT_ADDRW: return c.txn_addr >= flt_base && c.txn_addr <= flt_limit;
      default: return 1'b1;
    endcase
  endfunction

  function bit match_lat(hk_perf_cond c);
    if (flt_mode() == hk_perf_map::FLT_IDR)
      return c.lat_id >= flt_id[15:0] && c.lat_id <= flt_id[31:16];
    return 1'b1;
  endfunction

  // Histogram counter of latency l: thresholds T_k = BIN_BASE + k x BIN_W (exact).
  function int unsigned hist_bin(int unsigned l);
    longint unsigned t0;
    longint unsigned w;
    t0 = longint'(bin_base());
    w  = longint'(bin_w());
    if (longint'(l) < t0) return hk_perf_map::C_HIST_UNDER;
    if (longint'(l) >= t0 + 8 * w) return hk_perf_map::C_HIST_OVER;
    return hk_perf_map::C_HIST_0 + int'((longint'(l) - t0) / w);
  endfunction

  // One counted cycle with the bound source's conditions c (null: no such source, every
  // condition 0). Returns 1 when an overflow flag was set by this cycle's events.
  function bit count(hk_perf_cond c, bit sat);
    bit o;
    o = 1'b0;
    n_cycles++;
    if (c == null) return inc(hk_perf_map::C_IDLE, 1, sat);
    if (c.beat) o |= inc(hk_perf_map::C_XFER, 1, sat);
    else if (c.req) o |= inc(hk_perf_map::C_ARB, 1, sat);
    else o |= inc(hk_perf_map::C_IDLE, 1, sat);
    if (c.txn && match_txn(c)) begin
      o |= inc(hk_perf_map::C_TXNS, 1, sat);
      o |= inc(hk_perf_map::C_TXN_BEATS, 64'(c.txn_beats), sat);
    end
    o |= inc(hk_perf_map::C_STALL_ADDR, 64'(c.addr_v), sat);
    o |= inc(hk_perf_map::C_STALL_DATA, 64'(c.data_v), sat);
    o |= inc(hk_perf_map::C_STALL_ARB, 64'(c.lost), sat);
    o |= inc(hk_perf_map::C_STALL_WORDER, 64'(c.worder), sat);
    o |= inc(hk_perf_map::C_STALL_REMAP, 64'(c.remap), sat);
    o |= inc(hk_perf_map::C_STALL_ROB, 64'(c.rob), sat);
    o |= inc(hk_perf_map::C_STALL_QOS, 64'(c.qos), sat);
    o |= inc(hk_perf_map::C_STALL_FW, 64'(c.fw), sat);
    o |= inc(hk_perf_map::C_OWN_USED, 64'(c.own_used), sat);
    o |= inc(hk_perf_map::C_OWN_UNUSED, 64'(c.own_unu), sat);
    o |= inc(hk_perf_map::C_OTHER_USED, 64'(c.other), sat);
    if (c.lat && match_lat(c)) begin
      longint unsigned s;
      o |= inc(hk_perf_map::C_LAT_COUNT, 1, sat);
      s = lat_sum + longint'(c.lat_cycles);
      if (lat_sat) begin
        // Saturated: nothing added, no further overflow.
      end else if (s > MAX48) begin
        lat_sum = sat ? MAX48 : (s & MAX48);
        lat_sat = sat;
        ovf[hk_perf_map::OVF_LAT_SUM] = 1'b1;
        o = 1'b1;
      end else begin
        lat_sum = s;
      end
      if (c.lat_cycles < lat_min) lat_min = c.lat_cycles;
      if (c.lat_cycles > lat_max) lat_max = c.lat_cycles;
      o |= inc(hist_bin(c.lat_cycles), 1, sat);
    end
    return o;
  endfunction

  // The word counter offset k reads from the live state (what a snapshot copies).
  function bit [31:0] live_word(int unsigned k);
    case (k)
      hk_perf_map::C_LAT_SUM_LO: return 32'(lat_sum);
      hk_perf_map::C_LAT_SUM_HI: return {16'd0, 16'(lat_sum >> 32)};
      hk_perf_map::C_LAT_MINMAX: return {16'(lat_max), 16'(lat_min)};
      default: return 32'(live[k]);
    endcase
  endfunction

  function void snapshot();
    for (int unsigned k = 0; k < N_CNT; k++) snap[k] = live_word(k);
    snap_valid = 1'b1;
  endfunction

  // Expected read of offset ofs (mapped): data and the bits that are defined.
  function void read(bit [7:0] ofs, output bit [31:0] data, output bit [31:0] care);
    care = '1;
    case (ofs)
      hk_perf_map::GRP_CTRL: data = grp_ctrl;  // written masked: the other bits read 0
      hk_perf_map::GRP_STATUS: begin
        data = {30'd0, bin_w() == 0, bad_port()};
        care = 32'h0000_0003;
      end
      hk_perf_map::GRP_OVF: data = ovf & 32'h3FF3_FFFF;
      hk_perf_map::FLT_ID: data = flt_id;
      hk_perf_map::FLT_QOS: begin
        data = flt_qos;
        care = 32'h0000_0F0F;
      end
      hk_perf_map::FLT_ADDR_BASE_LO: data = flt_base[31:0];
      hk_perf_map::FLT_ADDR_BASE_HI: data = flt_base[63:32];
      hk_perf_map::FLT_ADDR_LIMIT_LO: data = flt_limit[31:0];
      hk_perf_map::FLT_ADDR_LIMIT_HI: data = flt_limit[63:32];
      hk_perf_map::HIST_CFG: data = hist_cfg;
      default: begin
        int unsigned k;
        k = int'(32'(ofs) - 32'(hk_perf_map::CNT_BASE)) / 4;
        data = snap[k];
        if (!snap_valid) care = '0;
      end
    endcase
  endfunction

  static function bit mapped(bit [7:0] ofs);
    case (ofs)
      hk_perf_map::GRP_CTRL, hk_perf_map::GRP_STATUS, hk_perf_map::GRP_OVF, hk_perf_map::FLT_ID,
      hk_perf_map::FLT_QOS, hk_perf_map::FLT_ADDR_BASE_LO, hk_perf_map::FLT_ADDR_BASE_HI,
      hk_perf_map::FLT_ADDR_LIMIT_LO, hk_perf_map::FLT_ADDR_LIMIT_HI, hk_perf_map::HIST_CFG:
      return 1'b1;
      default:
      return ofs >= hk_perf_map::CNT_BASE && ofs < hk_perf_map::CNT_BASE + 8'(4 * N_CNT) &&
          ofs[1:0] == 2'b00;
    endcase
  endfunction
endclass
