// Hickory-AXI reference model: one counter group of the performance monitor (performance
// monitor page: "Cycle accounting", "Stall causes", "TDMA slot use", "Source binding", "Filter",
// "Latency histogram and statistics", "Counters, width and overflow", "Registers"): its
// configuration registers, its live counters and overflow flags. There is no snapshot copy:
// a read returns the live counters (hk_perf_model takes the expectation at the read's request
// cycle), and CYC_IDLE is no counter but ELAPSED - CYC_ARB - CYC_XFER at the read
// (hk_perf_model forms it). hk_perf_model drives the group once per counted cycle with the
// conditions of the source it is bound to, and applies the register writes at their
// register-bus cycle.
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
  longint unsigned live[N_CNT];  // counters 1..16 and 20..29 (32 bits); 0 is derived
  longint unsigned lat_sum;  // 48 bits
  int unsigned lat_min;
  int unsigned lat_max;
  bit [31:0] ovf;
  bit [31:0] ovf_now;  // counters that overflowed in the last counted cycle (trigger)
  // Statistics for reports.
  longint unsigned n_cycles;  // cycles counted by this group since the last clear
  longint unsigned n_idle;  // of them without a data beat or a request (the idle class)
  bit loaded;  // a counter was loaded since the last clear

  function new(int unsigned g);
    idx = g;
    reset();
  endfunction

  // Field masks of the configuration registers (reserved bits read 0 and ignore writes).
  static function bit [31:0] id_mask();
    bit [31:0] f;
    f = (32'd1 << hk_perf_map::flt_id_w()) - 32'd1;
    return (f << 16) | f;
  endfunction
  static function bit [63:0] addr_mask();
    return (hk_dv_cfg::addr_w >= 64) ? '1 : ((64'd1 << hk_dv_cfg::addr_w) - 64'd1);
  endfunction

  function void reset();
    grp_ctrl = 32'h0;
    flt_id = 32'hFFFF_0000 & id_mask();
    flt_qos = 32'h0000_0F00;
    flt_base = 64'h0;
    flt_limit = addr_mask();
    hist_cfg = 32'd0;
    clear();
  endfunction

  function void clear();
    for (int unsigned k = 0; k < N_CNT; k++) live[k] = 0;
    lat_sum = 0;
    lat_min = 32'hFFFF;
    lat_max = 0;
    ovf = '0;
    ovf_now = '0;
    n_cycles = 0;
    n_idle = 0;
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
  // A port that does not exist, or one that the binding rule does not give this group.
  function bit bad_port();
    if (sub_side() ? (port() >= hk_dv_cfg::num_sub) : (port() >= hk_dv_cfg::num_mgr)) return 1'b1;
    return !hk_perf_map::bind_ok(idx, port());
  endfunction
  function int unsigned shift();
    return int'(hist_cfg[3:0]);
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
  // register-bus cycle before that cycle's events are counted (configuration other than EN
  // acts from T + 2 on: the tests program groups while no cycle is counted).
  function void write(bit [7:0] ofs, bit [31:0] wdata, bit [3:0] strb);
    case (ofs)
      hk_perf_map::GRP_CTRL: grp_ctrl = merge(grp_ctrl, wdata, strb) & 32'h0000_0377;
      hk_perf_map::GRP_OVF: begin
        bit [31:0] m;
        m   = merge(32'd0, wdata, strb);
        ovf = ovf & ~m;
      end
      hk_perf_map::FLT_ID: flt_id = merge(flt_id, wdata, strb) & id_mask();
      hk_perf_map::FLT_QOS: flt_qos = merge(flt_qos, wdata, strb) & 32'h0000_0F0F;
      hk_perf_map::FLT_ADDR_BASE_LO:
      flt_base[31:0] = merge(flt_base[31:0], wdata, strb) & addr_mask() [31:0];
      hk_perf_map::FLT_ADDR_BASE_HI:
      flt_base[63:32] = merge(flt_base[63:32], wdata, strb) & addr_mask() [63:32];
      hk_perf_map::FLT_ADDR_LIMIT_LO:
      flt_limit[31:0] = merge(flt_limit[31:0], wdata, strb) & addr_mask() [31:0];
      hk_perf_map::FLT_ADDR_LIMIT_HI:
      flt_limit[63:32] = merge(flt_limit[63:32], wdata, strb) & addr_mask() [63:32];
      hk_perf_map::HIST_CFG: hist_cfg = merge(hist_cfg, wdata, strb) & 32'h0000_000F;
      default: begin
        // A counter load needs all four strobes; CYC_IDLE (derived) ignores writes.
        if (ofs >= hk_perf_map::CNT_BASE && ofs < hk_perf_map::CNT_BASE + 8'(4 * N_CNT) &&
            strb == 4'hF && ofs != hk_perf_map::CNT_BASE)
          load(int'(32'(ofs) - 32'(hk_perf_map::CNT_BASE)) / 4, wdata);
      end
    endcase
  endfunction

  // Counter load: the live counter takes the written value (LAT_SUM_HI bits [47:32] of the sum
  // from [15:0], LAT_MINMAX both halves).
  function void load(int unsigned k, bit [31:0] wdata);
    loaded = 1'b1;
    case (k)
      hk_perf_map::C_LAT_SUM_LO: lat_sum = {16'd0, lat_sum[47:32], wdata};
      hk_perf_map::C_LAT_SUM_HI: lat_sum = {16'd0, wdata[15:0], lat_sum[31:0]};
      hk_perf_map::C_LAT_MINMAX: begin
        lat_min = int'(wdata[15:0]);
        lat_max = int'(wdata[31:16]);
      end
      default: live[k] = 64'(wdata);
    endcase
  endfunction

  // One update of a counter of value v (max: its all-ones value) by n events ("Counters, width
  // and overflow"): wrap, an overflow when v + n exceeds max; saturate, min(v + n, max), an
  // overflow when v is below max and v + n reaches it; a counter at max stays there without
  // an overflow. Returns the overflow.
  static function bit update(inout longint unsigned v, input longint unsigned n,
                             input longint unsigned max, input bit sat);
    longint unsigned x;
    if (n == 0) return 1'b0;
    if (sat) begin
      if (v >= max) return 1'b0;
      x = v + n;
      if (x >= max) begin
        v = max;
        return 1'b1;
      end
      v = x;
      return 1'b0;
    end
    x = v + n;
    if (x > max) begin
      v = x & max;
      return 1'b1;
    end
    v = x;
    return 1'b0;
  endfunction

  // Increment counter k by n; returns 1 on an overflow (its GRP_OVF bit is set).
  function bit inc(int unsigned k, longint unsigned n, bit sat);
    longint unsigned v;
    v = live[k];
    if (update(v, n, MAX32, sat)) begin
      live[k] = v;
      ovf[k] = 1'b1;
      ovf_now[k] = 1'b1;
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

  // Histogram bin of latency l (power-of-two bins, SHIFT S): HIST_0 for l < 2**S, HIST_j for
  // 2**(S+j-1) <= l < 2**(S+j) (j = 1 .. 8), HIST_9 for l >= 2**(S+8). Written from the table,
  // by comparison with the bin edges.
  function int unsigned hist_bin(int unsigned l);
    longint unsigned s;
    s = longint'(shift());
    if (longint'(l) < (64'd1 << s)) return hk_perf_map::C_HIST_0;
    for (int unsigned j = 1; j <= 8; j++)
    if (longint'(l) < (64'd1 << (s + 64'(j)))) return hk_perf_map::C_HIST_0 + j;
    return hk_perf_map::C_HIST_9;
  endfunction

  // One counted cycle with the bound source's conditions c (null: no such source, every
  // condition 0). Returns 1 when an overflow flag was set by this cycle's events.
  function bit count(hk_perf_cond c, bit sat);
    bit o;
    o = 1'b0;
    ovf_now = '0;
    n_cycles++;
    if (c == null) begin  // no source: only the derived CYC_IDLE moves
      n_idle++;
      return 1'b0;
    end
    if (c.beat) o |= inc(hk_perf_map::C_XFER, 1, sat);
    else if (c.req) o |= inc(hk_perf_map::C_ARB, 1, sat);
    else n_idle++;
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
      o |= inc(hk_perf_map::C_LAT_COUNT, 1, sat);
      if (update(lat_sum, longint'(c.lat_cycles), MAX48, sat)) begin
        ovf[hk_perf_map::OVF_LAT_SUM] = 1'b1;
        ovf_now[hk_perf_map::OVF_LAT_SUM] = 1'b1;
        o = 1'b1;
      end
      if (c.lat_cycles < lat_min) lat_min = c.lat_cycles;
      if (c.lat_cycles > lat_max) lat_max = c.lat_cycles;
      o |= inc(hist_bin(c.lat_cycles), 1, sat);
    end
    return o;
  endfunction

  // The word counter offset k reads from the live state (k = 0: the derived CYC_IDLE with the
  // global ELAPSED el).
  function bit [31:0] live_word(int unsigned k, bit [31:0] el = 32'd0);
    case (k)
      hk_perf_map::C_IDLE:
      return el - 32'(live[hk_perf_map::C_ARB]) - 32'(live[hk_perf_map::C_XFER]);
      hk_perf_map::C_LAT_SUM_LO: return 32'(lat_sum);
      hk_perf_map::C_LAT_SUM_HI: return {16'd0, 16'(lat_sum >> 32)};
      hk_perf_map::C_LAT_MINMAX: return {16'(lat_max), 16'(lat_min)};
      default: return 32'(live[k]);
    endcase
  endfunction

  // Expected read of offset ofs (mapped) from the live state: data and the bits that are
  // defined; el: ELAPSED for the derived CYC_IDLE.
  function void read(bit [7:0] ofs, bit [31:0] el, output bit [31:0] data, output bit [31:0] care);
    care = '1;
    case (ofs)
      hk_perf_map::GRP_CTRL: data = grp_ctrl;  // written masked: the other bits read 0
      hk_perf_map::GRP_STATUS: data = {31'd0, bad_port()};
      hk_perf_map::GRP_OVF: data = ovf & hk_perf_map::GRP_OVF_MASK;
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
        data = live_word(k, el);
        // The regulator stall and the firewall drain are not formed per cycle here: their
        // conditions are the regulator's and the firewall's internal state. hk_perf_env
        // checks them on the design's values against the QoS model's held cycles and the
        // firewall scoreboard's denials (check_design).
        if (k == hk_perf_map::C_STALL_QOS || k == hk_perf_map::C_STALL_FW) care = '0;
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
