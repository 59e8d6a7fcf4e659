// Hickory-AXI reference model: the QoS regulator register blocks (registers chapter, "QoS
// regulator registers"), one block of 0x80 bytes per manager m at 0x0800 + 0x80 x m, in the
// range 0x0800 - 0x0BFF. An access to the block of a manager that does not exist, or to an
// offset not listed, answers PSLVERR (reads 0, writes ignored). Byte strobes are honoured on
// every RW register; the W1C bits act on a write with strobe lane 0.
// The state registers (QOS_STATUS elevation fields and start bits, QOS_OUT_COUNT, the levels
// and the averages) come from hk_qos_model; where the state moved during the access window
// (the register is a snapshot of one cycle of the window), those bits are not compared.
typedef class hk_qos_model;

class hk_qos_reg_model;
  localparam bit [15:0] BLK_BASE = 16'h0800;
  localparam bit [15:0] BLK_END = 16'h0BFF;
  localparam int unsigned BLK_SIZE = 'h80;
  localparam int unsigned MAX_MGR = 8;
  localparam bit [6:0] OFS_CTRL = 7'h00;
  localparam bit [6:0] OFS_STATUS = 7'h04;
  localparam bit [6:0] OFS_OUT_LIMIT = 7'h08;
  localparam bit [6:0] OFS_OUT_COUNT = 7'h0C;
  localparam bit [6:0] OFS_RD_BYTES_RATE = 7'h10;
  localparam bit [6:0] OFS_RD_BYTES_DEPTH = 7'h14;
  localparam bit [6:0] OFS_RD_TXNS_RATE = 7'h18;
  localparam bit [6:0] OFS_RD_TXNS_DEPTH = 7'h1C;
  localparam bit [6:0] OFS_WR_BYTES_RATE = 7'h20;
  localparam bit [6:0] OFS_WR_BYTES_DEPTH = 7'h24;
  localparam bit [6:0] OFS_WR_TXNS_RATE = 7'h28;
  localparam bit [6:0] OFS_WR_TXNS_DEPTH = 7'h2C;
  localparam bit [6:0] OFS_LAT_TARGET = 7'h30;
  localparam bit [6:0] OFS_LAT_CFG = 7'h34;
  localparam bit [6:0] OFS_ELEV = 7'h38;
  localparam bit [6:0] OFS_OVR = 7'h3C;
  localparam bit [6:0] OFS_RD_BYTES_LEVEL = 7'h40;
  localparam bit [6:0] OFS_RD_TXNS_LEVEL = 7'h44;
  localparam bit [6:0] OFS_WR_BYTES_LEVEL = 7'h48;
  localparam bit [6:0] OFS_WR_TXNS_LEVEL = 7'h4C;
  localparam bit [6:0] OFS_RD_LAT_AVG = 7'h50;
  localparam bit [6:0] OFS_WR_LAT_AVG = 7'h54;
  // QOS_CTRL bits of one direction (read at 0, write at 8).
  localparam int unsigned CTRL_BYTES_EN = 0;
  localparam int unsigned CTRL_TXNS_EN = 1;
  localparam int unsigned CTRL_OUT_EN = 2;
  localparam int unsigned CTRL_LAT_EN = 3;
  localparam int unsigned CTRL_OVR_EN = 4;
  localparam int unsigned CTRL_WR = 8;
  localparam bit [31:0] CTRL_MASK = 32'h0000_1F1F;
  // QOS_STATUS bits.
  localparam int unsigned ST_RD_START = 0;
  localparam int unsigned ST_WR_START = 1;
  localparam int unsigned ST_RD_ELEV = 4;
  localparam int unsigned ST_WR_ELEV = 5;
  localparam int unsigned ST_RD_LEVEL = 8;
  localparam int unsigned ST_WR_LEVEL = 12;
  localparam int unsigned ST_RD_BYTES_RATE0 = 16;
  localparam int unsigned ST_RD_TXNS_RATE0 = 17;
  localparam int unsigned ST_RD_OUT_LIMIT0 = 18;
  localparam int unsigned ST_WR_BYTES_RATE0 = 20;
  localparam int unsigned ST_WR_TXNS_RATE0 = 21;
  localparam int unsigned ST_WR_OUT_LIMIT0 = 22;
  localparam int unsigned RD = 0;
  localparam int unsigned WR = 1;

  int unsigned num_mgr;

  // Registers, per manager.
  bit [31:0] ctrl[MAX_MGR];
  bit [31:0] out_limit[MAX_MGR];
  bit [23:0] bytes_rate[MAX_MGR][2];
  bit [19:0] bytes_depth[MAX_MGR][2];
  bit [23:0] txns_rate[MAX_MGR][2];
  bit [7:0] txns_depth[MAX_MGR][2];
  bit [31:0] lat_target[MAX_MGR];
  bit [31:0] lat_cfg[MAX_MGR];
  bit [31:0] elev_reg[MAX_MGR];
  bit [31:0] ovr[MAX_MGR];
  // Access window of the last W1C clear of each start bit (0, 0: none since reset); the bit's
  // value comes from the regulator model's elevation starts.
  longint unsigned clr_lo[MAX_MGR][2];
  longint unsigned clr_hi[MAX_MGR][2];
  // Every clear of each start bit (access windows, the last CLR_KEEP), for the QOS interrupt's
  // arming (QoS regulator page, "Interrupt": a start raises it only while its bit is clear).
  longint unsigned clr_lo_q[MAX_MGR][2][$];
  longint unsigned clr_hi_q[MAX_MGR][2][$];
  localparam int unsigned CLR_KEEP = 16;
  // The regulator models, for the state registers (set by hk_ref_model).
  hk_qos_model qm[MAX_MGR];
  // Writes to the QoS range since the start (for the tests).
  int unsigned n_writes;

  function new(int unsigned n_mgr);
    num_mgr = n_mgr;
    reset();
  endfunction

  function void reset();
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      ctrl[m] = '0;
      out_limit[m] = '0;
      for (int d = 0; d < 2; d++) begin
        bytes_rate[m][d]  = '0;
        bytes_depth[m][d] = '0;
        txns_rate[m][d]   = '0;
        txns_depth[m][d]  = '0;
      end
      lat_target[m] = '0;
      lat_cfg[m] = 32'd10;  // WIN_LOG2 = 10, AVG_SHIFT = 0
      elev_reg[m] = '0;
      ovr[m] = '0;
      clr_lo[m] = '{0, 0};
      clr_hi[m] = '{0, 0};
      for (int unsigned d = 0; d < 2; d++) begin
        clr_lo_q[m][d].delete();
        clr_hi_q[m][d].delete();
      end
    end
  endfunction

  static function bit in_range(bit [15:0] addr);
    return addr >= BLK_BASE && addr <= BLK_END;
  endfunction

  static function bit [15:0] reg_addr(int unsigned m, bit [6:0] ofs);
    return BLK_BASE + 16'(m * BLK_SIZE) + 16'(ofs);
  endfunction

  // Manager and offset of an address in the range; 0 when it names no register.
  function bit decode(bit [15:0] addr, output int unsigned m, output bit [6:0] ofs);
    bit [15:0] a;
    a   = {addr[15:2], 2'b00};
    m   = (32'(a) - 32'(BLK_BASE)) / BLK_SIZE;
    ofs = 7'((32'(a) - 32'(BLK_BASE)) % BLK_SIZE);
    if (m >= num_mgr) return 1'b0;
    return ofs <= OFS_WR_LAT_AVG;
  endfunction

  static function bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Field accessors of manager m, direction d (RD, WR).
  function bit ctrl_bit(int unsigned m, int unsigned d, int unsigned b);
    return ctrl[m][CTRL_WR*d+b];
  endfunction

  function int unsigned out_lim(int unsigned m, int unsigned d);
    return (d == RD) ? int'(out_limit[m][7:0]) : int'(out_limit[m][23:16]);
  endfunction

  function int unsigned target(int unsigned m, int unsigned d);
    return (d == RD) ? int'(lat_target[m][15:0]) : int'(lat_target[m][31:16]);
  endfunction

  function bit [3:0] elev_min(int unsigned m, int unsigned d);
    return (d == RD) ? elev_reg[m][3:0] : elev_reg[m][11:8];
  endfunction

  function bit [3:0] elev_max(int unsigned m, int unsigned d);
    return (d == RD) ? elev_reg[m][7:4] : elev_reg[m][15:12];
  endfunction

  function bit [3:0] ovr_val(int unsigned m, int unsigned d);
    return (d == RD) ? ovr[m][3:0] : ovr[m][7:4];
  endfunction

  // The RO configuration status bits of manager m (rate 0 with the bucket enabled, limit 0
  // with the limit enabled).
  function bit [31:0] cfg_status(int unsigned m);
    bit [31:0] s;
    s = '0;
    for (int unsigned d = 0; d < 2; d++) begin
      s[ST_RD_BYTES_RATE0+4*d] = ctrl_bit(m, d, CTRL_BYTES_EN) && bytes_rate[m][d] == 0;
      s[ST_RD_TXNS_RATE0+4*d]  = ctrl_bit(m, d, CTRL_TXNS_EN) && txns_rate[m][d] == 0;
      s[ST_RD_OUT_LIMIT0+4*d]  = ctrl_bit(m, d, CTRL_OUT_EN) && out_lim(m, d) == 0;
    end
    return s;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Accesses (addr within the range; the access ran in some cycle of [a_lo, a_hi])
  // ------------------------------------------------------------------------------------------
  function void read(bit [15:0] addr, longint unsigned a_lo, longint unsigned a_hi,
                     output bit [31:0] data, output bit [31:0] care, output bit slverr);
    int unsigned m;
    bit [6:0] ofs;
    data   = '0;
    care   = '1;
    slverr = 1'b0;
    if (!decode(addr, m, ofs)) begin
      slverr = 1'b1;
      return;
    end
    case (ofs)
      OFS_CTRL: data = ctrl[m];
      OFS_STATUS: begin
        bit [31:0] sd;
        bit [31:0] sc;
        data = cfg_status(m);
        care[1:0] = 2'b00;
        if (qm[m] != null) begin
          for (int unsigned d = 0; d < 2; d++) begin
            bit known;
            data[d] = qm[m].start_bit(d, clr_lo[m][d], clr_hi[m][d], a_lo, a_hi, known);
            care[d] = known;
          end
          qm[m].status_view(a_lo, a_hi, sd, sc);
          data = data | (sd & 32'h0000_FFF0);
          care = care & (sc | ~32'h0000_FFF0);
        end else begin
          care = care & ~32'h0000_FFF0;
        end
      end
      OFS_OUT_LIMIT: data = out_limit[m];
      OFS_OUT_COUNT: begin
        if (qm[m] != null) qm[m].count_view(a_lo, a_hi, data, care);
        else care = '0;
      end
      OFS_RD_BYTES_RATE: data = 32'(bytes_rate[m][RD]);
      OFS_RD_BYTES_DEPTH: data = 32'(bytes_depth[m][RD]);
      OFS_RD_TXNS_RATE: data = 32'(txns_rate[m][RD]);
      OFS_RD_TXNS_DEPTH: data = 32'(txns_depth[m][RD]);
      OFS_WR_BYTES_RATE: data = 32'(bytes_rate[m][WR]);
      OFS_WR_BYTES_DEPTH: data = 32'(bytes_depth[m][WR]);
      OFS_WR_TXNS_RATE: data = 32'(txns_rate[m][WR]);
      OFS_WR_TXNS_DEPTH: data = 32'(txns_depth[m][WR]);
      OFS_LAT_TARGET: data = lat_target[m];
      OFS_LAT_CFG: data = lat_cfg[m];
      OFS_ELEV: data = elev_reg[m];
      OFS_OVR: data = ovr[m];
      OFS_RD_BYTES_LEVEL, OFS_RD_TXNS_LEVEL, OFS_WR_BYTES_LEVEL, OFS_WR_TXNS_LEVEL: begin
        if (qm[m] != null)
          qm[m].level_view((32'(ofs) - 32'(OFS_RD_BYTES_LEVEL)) / 4, a_lo, a_hi, data, care);
        else care = '0;
      end
      OFS_RD_LAT_AVG, OFS_WR_LAT_AVG: begin
        if (qm[m] != null)
          qm[m].avg_view((ofs == OFS_RD_LAT_AVG) ? RD : WR, a_lo, a_hi, data, care);
        else care = '0;
      end
      default: slverr = 1'b1;
    endcase
  endfunction

  // A write in [a_lo, a_hi]; slverr: the expected PSLVERR. The regulator model of the manager
  // learns of it (new configuration from the end of the window).
  function void write(bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb, longint unsigned a_lo,
                      longint unsigned a_hi, output bit slverr);
    int unsigned m;
    bit [6:0] ofs;
    bit [31:0] k;
    slverr = 1'b0;
    if (!decode(addr, m, ofs)) begin
      slverr = 1'b1;
      return;
    end
    k = strobe_mask(strb);
    n_writes++;
    case (ofs)
      OFS_CTRL: ctrl[m] = (ctrl[m] & ~k) | (wdata & k & CTRL_MASK);
      OFS_STATUS: begin
        if (strb[0]) begin
          for (int unsigned d = 0; d < 2; d++) begin
            if (wdata[d]) begin
              clr_lo[m][d] = a_lo;
              clr_hi[m][d] = a_hi;
              clr_lo_q[m][d].push_back(a_lo);
              clr_hi_q[m][d].push_back(a_hi);
              if (clr_lo_q[m][d].size() > CLR_KEEP) begin
                void'(clr_lo_q[m][d].pop_front());
                void'(clr_hi_q[m][d].pop_front());
              end
            end
          end
        end
      end
      OFS_OUT_LIMIT: out_limit[m] = (out_limit[m] & ~k) | (wdata & k & 32'h00FF_00FF);
      OFS_RD_BYTES_RATE: bytes_rate[m][RD] = 24'((32'(bytes_rate[m][RD]) & ~k) | (wdata & k));
      OFS_RD_BYTES_DEPTH: bytes_depth[m][RD] = 20'((32'(bytes_depth[m][RD]) & ~k) | (wdata & k));
      OFS_RD_TXNS_RATE: txns_rate[m][RD] = 24'((32'(txns_rate[m][RD]) & ~k) | (wdata & k));
      OFS_RD_TXNS_DEPTH: txns_depth[m][RD] = 8'((32'(txns_depth[m][RD]) & ~k) | (wdata & k));
      OFS_WR_BYTES_RATE: bytes_rate[m][WR] = 24'((32'(bytes_rate[m][WR]) & ~k) | (wdata & k));
      OFS_WR_BYTES_DEPTH: bytes_depth[m][WR] = 20'((32'(bytes_depth[m][WR]) & ~k) | (wdata & k));
      OFS_WR_TXNS_RATE: txns_rate[m][WR] = 24'((32'(txns_rate[m][WR]) & ~k) | (wdata & k));
      OFS_WR_TXNS_DEPTH: txns_depth[m][WR] = 8'((32'(txns_depth[m][WR]) & ~k) | (wdata & k));
      OFS_LAT_TARGET: lat_target[m] = (lat_target[m] & ~k) | (wdata & k);
      OFS_LAT_CFG: lat_cfg[m] = (lat_cfg[m] & ~k) | (wdata & k & 32'h0000_071F);
      OFS_ELEV: elev_reg[m] = (elev_reg[m] & ~k) | (wdata & k & 32'h0000_FFFF);
      OFS_OVR: ovr[m] = (ovr[m] & ~k) | (wdata & k & 32'h0000_00FF);
      default: ;  // read-only: ignored without error
    endcase
    if (qm[m] != null) qm[m].cfg_written(a_lo, a_hi);
  endfunction

  static function string reg_name(bit [15:0] addr);
    int unsigned m;
    bit [6:0] ofs;
    string n;
    m   = (32'({addr[15:2], 2'b00}) - 32'(BLK_BASE)) / BLK_SIZE;
    ofs = 7'((32'({addr[15:2], 2'b00}) - 32'(BLK_BASE)) % BLK_SIZE);
    case (ofs)
      OFS_CTRL: n = "CTRL";
      OFS_STATUS: n = "STATUS";
      OFS_OUT_LIMIT: n = "OUT_LIMIT";
      OFS_OUT_COUNT: n = "OUT_COUNT";
      OFS_RD_BYTES_RATE: n = "RD_BYTES_RATE";
      OFS_RD_BYTES_DEPTH: n = "RD_BYTES_DEPTH";
      OFS_RD_TXNS_RATE: n = "RD_TXNS_RATE";
      OFS_RD_TXNS_DEPTH: n = "RD_TXNS_DEPTH";
      OFS_WR_BYTES_RATE: n = "WR_BYTES_RATE";
      OFS_WR_BYTES_DEPTH: n = "WR_BYTES_DEPTH";
      OFS_WR_TXNS_RATE: n = "WR_TXNS_RATE";
      OFS_WR_TXNS_DEPTH: n = "WR_TXNS_DEPTH";
      OFS_LAT_TARGET: n = "LAT_TARGET";
      OFS_LAT_CFG: n = "LAT_CFG";
      OFS_ELEV: n = "ELEV";
      OFS_OVR: n = "OVR";
      OFS_RD_BYTES_LEVEL: n = "RD_BYTES_LEVEL";
      OFS_RD_TXNS_LEVEL: n = "RD_TXNS_LEVEL";
      OFS_WR_BYTES_LEVEL: n = "WR_BYTES_LEVEL";
      OFS_WR_TXNS_LEVEL: n = "WR_TXNS_LEVEL";
      OFS_RD_LAT_AVG: n = "RD_LAT_AVG";
      OFS_WR_LAT_AVG: n = "WR_LAT_AVG";
      default: n = $sformatf("offset 0x%02h", ofs);
    endcase
    return $sformatf("QOS%0d_%s", m, n);
  endfunction
endclass
