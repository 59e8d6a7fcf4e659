// Hickory-AXI functional coverage, sampled from monitor transactions (through the scoreboard,
// which owns the mailboxes) and, for backpressure, from the port interfaces.
//
// Cover points:
// - cg_burst: burst type and length (1, 2-4, 5-8, 9-16, 17-64, 65-128, 129-256 beats; only the
//   legal pairs: FIXED up to 16, WRAP 2/4/8/16) crossed with the transfer size relative to the
//   port's data width (full, half, quarter, an eighth or less), and the direction; the class
//   also counts the requests per length class itself (bl_count, missing_incr_lengths()), since
//   the covergroup API reports no figures in Verilator;
// - cg_id_reuse: a new request whose manager ID is outstanding, to the same destination or to a
//   different one, per direction;
// - cg_resp: response codes at the manager ports per direction, from a subordinate or from the
//   error responder (EXOKAY is left out until the exclusive monitor is built);
// - cg_derr: decode errors per manager and direction;
// - cg_stall: backpressure per channel and side: the cycles that valid was high with ready low
//   before each handshake (0, 1, 2-3, 4-15, 16 or more). The transaction class has no stall
//   field, so the environment calls stall_cycle() with every port's sampled valids and readies
//   at every edge of the port's clock, from the same step as the port's monitor.
// Bins depend on the configuration (numbers of managers), so the class includes the
// configuration file: covergroup bins must be constants. Verilator reports coverage in the
// coverage data file, not through get_coverage().
class hk_coverage;
  `include "hk_cfg.vh"

  localparam int unsigned CH_AW = 0;
  localparam int unsigned CH_W = 1;
  localparam int unsigned CH_B = 2;
  localparam int unsigned CH_AR = 3;
  localparam int unsigned CH_R = 4;

  // Burst type and length class, legal pairs only.
  // Length classes: 1, 2-4, 5-8, 9-16 (FIXED and INCR), 17-64, 65-128, 129-256 (INCR).
  localparam int unsigned BL_FIXED_1 = 0;
  localparam int unsigned BL_FIXED_4 = 1;
  localparam int unsigned BL_FIXED_8 = 2;
  localparam int unsigned BL_FIXED_16 = 3;
  localparam int unsigned BL_INCR_1 = 4;
  localparam int unsigned BL_INCR_4 = 5;
  localparam int unsigned BL_INCR_8 = 6;
  localparam int unsigned BL_INCR_16 = 7;
  localparam int unsigned BL_INCR_64 = 8;
  localparam int unsigned BL_INCR_128 = 9;
  localparam int unsigned BL_INCR_256 = 10;
  localparam int unsigned BL_WRAP_2 = 11;
  localparam int unsigned BL_WRAP_4 = 12;
  localparam int unsigned BL_WRAP_8 = 13;
  localparam int unsigned BL_WRAP_16 = 14;
  localparam int unsigned BL_ILLEGAL = 15;
  localparam int unsigned BL_NUM = 16;

  covergroup cg_burst with function sample (int unsigned bl, int unsigned size_rel, bit is_write);
    cp_bl: coverpoint bl {
      bins fixed_1 = {BL_FIXED_1};
      bins fixed_2_4 = {BL_FIXED_4};
      bins fixed_5_8 = {BL_FIXED_8};
      bins fixed_9_16 = {BL_FIXED_16};
      bins incr_1 = {BL_INCR_1};
      bins incr_2_4 = {BL_INCR_4};
      bins incr_5_8 = {BL_INCR_8};
      bins incr_9_16 = {BL_INCR_16};
      bins incr_17_64 = {BL_INCR_64};
      bins incr_65_128 = {BL_INCR_128};
      bins incr_129_256 = {BL_INCR_256};
      bins wrap_2 = {BL_WRAP_2};
      bins wrap_4 = {BL_WRAP_4};
      bins wrap_8 = {BL_WRAP_8};
      bins wrap_16 = {BL_WRAP_16};
    }
    cp_size: coverpoint size_rel {
      bins full = {0}; bins half = {1}; bins quarter = {2}; bins eighth_or_less = {3};
    }
    cp_dir: coverpoint is_write {bins rd = {0}; bins wr = {1};}
    x_bl_size: cross cp_bl, cp_size;
    x_bl_dir: cross cp_bl, cp_dir;
  endgroup

  covergroup cg_id_reuse with function sample (int unsigned reuse, bit is_write);
    cp_reuse: coverpoint reuse {bins fresh = {0}; bins same_dest = {1}; bins other_dest = {2};}
    cp_dir: coverpoint is_write {bins rd = {0}; bins wr = {1};}
    x_reuse_dir: cross cp_reuse, cp_dir;
  endgroup

  covergroup cg_resp with function sample (bit [1:0] resp, bit is_write, bit from_err);
    cp_resp: coverpoint resp {bins okay = {2'b00}; bins slverr = {2'b10}; bins decerr = {2'b11};}
    cp_dir: coverpoint is_write {bins rd = {0}; bins wr = {1};}
    cp_src: coverpoint from_err {bins subordinate = {0}; bins error_responder = {1};}
    x_resp_dir: cross cp_resp, cp_dir;
  endgroup

  covergroup cg_derr with function sample (int unsigned mgr, bit is_write);
    cp_mgr: coverpoint mgr {bins m[] = {[0 : HK_NUM_MGR - 1]};}
    cp_dir: coverpoint is_write {bins rd = {0}; bins wr = {1};}
    x_mgr_dir: cross cp_mgr, cp_dir;
  endgroup

  covergroup cg_stall with function sample (bit sub_side, int unsigned ch, int unsigned wait_c);
    cp_side: coverpoint sub_side {bins manager_port = {0}; bins subordinate_port = {1};}
    cp_ch: coverpoint ch {
      bins aw = {CH_AW}; bins w = {CH_W}; bins b = {CH_B}; bins ar = {CH_AR}; bins r = {CH_R};
    }
    cp_wait: coverpoint wait_c {
      bins none = {0};
      bins one = {1};
      bins two_three = {[2 : 3]};
      bins four_15 = {[4 : 15]};
      bins many = {[16 : $]};
    }
    x_side_ch_wait: cross cp_side, cp_ch, cp_wait;
  endgroup

  longint unsigned n_req;
  longint unsigned n_rsp;
  longint unsigned bl_count[BL_NUM];  // requests per length class
  longint unsigned n_stall_samples;

  function new();
    cg_burst = new();
    cg_id_reuse = new();
    cg_resp = new();
    cg_derr = new();
    cg_stall = new();
  endfunction

  // Burst type and length class of a request.
  static function int unsigned burst_len_class(bit [1:0] burst, bit [7:0] len);
    int unsigned n;
    int unsigned c;
    n = int'(len) + 1;
    c = (n == 1) ? 0 : (n <= 4) ? 1 : (n <= 8) ? 2 : (n <= 16) ? 3 : (n <= 64) ? 4 : (n <= 128) ?
        5 : 6;
    case (burst)
      2'b00:   return (c <= 3) ? BL_FIXED_1 + c : BL_ILLEGAL;
      2'b01:   return BL_INCR_1 + c;
      2'b10: begin
        case (n)
          2: return BL_WRAP_2;
          4: return BL_WRAP_4;
          8: return BL_WRAP_8;
          16: return BL_WRAP_16;
          default: return BL_ILLEGAL;
        endcase
      end
      default: return BL_ILLEGAL;
    endcase
  endfunction

  // The INCR length classes that no request has hit yet ("" when all were hit).
  function string missing_incr_lengths();
    string names[7] = '{"1", "2-4", "5-8", "9-16", "17-64", "65-128", "129-256"};
    string s;
    s = "";
    for (int unsigned c = 0; c < 7; c++) begin
      if (bl_count[BL_INCR_1+c] == 0) s = {s, (s == "") ? "" : ", ", names[c]};
    end
    return s;
  endfunction

  // Size relative to a bus of bus_bytes bytes: 0 full, 1 half, 2 quarter, 3 an eighth or less.
  static function int unsigned size_class(bit [2:0] size, int unsigned bus_bytes);
    int unsigned lb;
    lb = $clog2(bus_bytes);
    if (int'(size) >= lb) return 0;
    return (lb - int'(size) >= 3) ? 3 : lb - int'(size);
  endfunction

  // A request at manager port mgr: reuse is the model's ID-reuse class, to_err whether the
  // error responder answers it, bus_bytes the port's data width.
  function void sample_req(int unsigned mgr, hk_axi_txn t, bit to_err, int unsigned reuse,
                           int unsigned bus_bytes);
    int unsigned bl;
    n_req++;
    bl = burst_len_class(t.burst, t.len);
    bl_count[bl]++;
    if (bl != BL_ILLEGAL) cg_burst.sample(bl, size_class(t.size, bus_bytes), t.is_write);
    cg_id_reuse.sample(reuse, t.is_write);
    if (to_err) cg_derr.sample(mgr, t.is_write);
  endfunction

  // A response at a manager port: every beat's code for reads, the B code for writes.
  function void sample_rsp(int unsigned mgr, hk_axi_txn t, bit from_err);
    n_rsp++;
    if (t.is_write) begin
      cg_resp.sample(t.bresp, 1'b1, from_err);
    end else begin
      foreach (t.rresp[i]) cg_resp.sample(t.rresp[i], 1'b0, from_err);
    end
  endfunction

  // Cycles that valid has been high with ready low, per side, port and channel.
  protected int unsigned wait_c[2][hk_dv_cfg::MAX_PORTS][5];

  // One edge of port p's clock on side sub_side: valid and ready of each channel (index CH_*)
  // as its monitor sampled them. in_reset (aresetn low) clears the port's counts. A handshake
  // samples cg_stall with the cycles its valid waited.
  function void stall_cycle(bit sub_side, int unsigned p, bit in_reset, bit [4:0] v, bit [4:0] r);
    if (in_reset) begin
      for (int unsigned c = 0; c < 5; c++) wait_c[sub_side][p][c] = 0;
      return;
    end
    for (int unsigned c = 0; c < 5; c++) begin
      if (!v[c]) continue;
      if (r[c]) begin
        cg_stall.sample(sub_side, c, wait_c[sub_side][p][c]);
        n_stall_samples++;
        wait_c[sub_side][p][c] = 0;
      end else begin
        wait_c[sub_side][p][c]++;
      end
    end
  endfunction
endclass
