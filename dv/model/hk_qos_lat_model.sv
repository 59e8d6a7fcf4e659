// Hickory-AXI reference model: the latency monitor of one direction of a QoS regulator, for one
// assumed phase of the regulator's window counter, written from the QoS regulator page,
// "Latency, moving average and AxQOS elevation". Per cycle c while LAT_EN is 1:
//   S = S + count(c);  T = T + (completion in c - 1 ? TARGET : 0)
// In the window's last cycle e (window counter WC[k-1:0] all ones) S_n, T_n are taken and the
// sums restart; X_n = (S_n - T_n) - AVG_{n-1}, AVG_n = AVG_{n-1} + (X_n >>> AVG_SHIFT); the
// window misses when AVG_n > 0. Elevation state (ELEV, LEVEL, MET) after each window, with
// STEP = 1 + [4 AVG_n > T_n] + [4 AVG_n > 2 T_n] + [4 AVG_n > 3 T_n] and N = 4 release windows:
// a miss starts an elevation at min(ELEV_MIN + STEP - 1, MAX') or raises LEVEL by STEP up to
// MAX' = max(ELEV_MIN, ELEV_MAX), MET = 0; a met window while elevated counts MET up, and the
// N-th consecutive one lowers LEVEL by one down to ELEV_MIN, then releases (hysteresis). The new
// state acts on requests from cycle e + 5 on (the page's pipeline timing), when an elevation
// start also pulses the regulator's start event.
// The regulator's window counter starts at 0 in the first cycle after its reset, which the
// ports do not show: hk_qos_model runs one instance per assumed offset of that cycle.
class hk_qos_lat_model;
  typedef struct {
    longint unsigned act;  // first cycle in which the new state acts
    bit elev;
    bit [3:0] level;
    bit start;
    bit release_;
    longint avg;
  } upd_t;

  // Configuration (from the register model, applied by hk_qos_model).
  bit en;
  int unsigned target;
  int unsigned win_log2;  // clamped to 4 .. 16
  int unsigned shift;
  bit [3:0] elev_min;
  bit [3:0] elev_max;  // as programmed; max(min, max) acts

  // State.
  longint s_sum;
  longint t_sum;
  bit cpl_q;
  longint avg;
  bit elev;
  bit [3:0] level;
  int unsigned met;  // consecutive met windows while elevated
  localparam int unsigned RELEASE_N = 4;  // HK_QOS_RELEASE_WINDOWS
  upd_t pend[$];
  // Events: cycles from which an elevation started / was released (new state acting), the
  // windows evaluated and the misses, since the last clear.
  longint unsigned starts[$];
  longint unsigned releases[$];
  longint unsigned n_windows;
  longint unsigned n_miss;
  longint unsigned last_change;  // cycle from which ELEV / LEVEL last changed
  // The AVG register as software reads it (the page's timing: AVG_n is registered at the end of
  // e + 3, so it reads from cycle e + 4 of the window's last cycle e): its values with the cycle
  // from which each holds (the last few), and those computed but not yet registered.
  typedef struct {
    longint unsigned c;
    longint v;
  } avg_t;
  avg_t avg_hist[$];
  avg_t avg_pend[$];
  localparam int unsigned AVG_KEEP = 8;

  function new();
    reset();
  endfunction

  function void reset();
    en = 1'b0;
    target = 0;
    win_log2 = 10;
    shift = 0;
    elev_min = 0;
    elev_max = 0;
    clear_state();
    starts.delete();
    releases.delete();
    n_windows = 0;
    n_miss = 0;
    last_change = 0;
    avg_hist.delete();
  endfunction

  function void clear_state();
    s_sum = 0;
    t_sum = 0;
    cpl_q = 1'b0;
    avg   = 0;
    elev  = 1'b0;
    level = 0;
    met   = 0;
    pend.delete();
    avg_pend.delete();
  endfunction

  // The AVG register holds v from cycle c on.
  function void avg_set(longint unsigned c, longint v);
    avg_t a;
    if (avg_hist.size() > 0 && avg_hist[$].v == v) return;
    a.c = c;
    a.v = v;
    avg_hist.push_back(a);
    while (avg_hist.size() > AVG_KEEP) void'(avg_hist.pop_front());
  endfunction

  // The AVG register in a read that sampled it in some cycle of [lo, hi]: known = 1 when it
  // held one value v over the whole interval.
  function void avg_at(longint unsigned lo, longint unsigned hi, output longint v,
                       output bit known);
    int i;
    v = 0;
    known = 1'b0;
    // The value in force at lo: the last entry from lo or before (none: the reset value 0).
    i = -1;
    foreach (avg_hist[j]) if (avg_hist[j].c <= lo) i = j;
    if (i < 0 && avg_hist.size() > 0 && avg_hist[0].c <= hi) return;
    if (i < 0 && avg_hist.size() == AVG_KEEP) return;  // history too short to tell
    v = (i < 0) ? 0 : avg_hist[i].v;
    // No change in (lo, hi], none still to be registered by hi.
    for (int j = i + 1; j < avg_hist.size(); j++) if (avg_hist[j].c <= hi) return;
    foreach (avg_pend[j]) if (avg_pend[j].c <= hi) return;
    known = 1'b1;
  endfunction

  static function int unsigned clamp_log2(int unsigned k);
    if (k < 4) return 4;
    if (k > 16) return 16;
    return k;
  endfunction

  function bit [3:0] max_eff();
    return (elev_max < elev_min) ? elev_min : elev_max;
  endfunction

  // AxQOS presented for a request whose base value (override or the request's own) is base.
  function bit [3:0] presented(bit [3:0] base);
    if (elev && level > base) return level;
    return base;
  endfunction

  // End of cycle c: count = the direction's outstanding count in c, cpl = a completion in c,
  // wc = the window counter in c (this instance's assumed phase).
  function void step(longint unsigned c, int unsigned count, bit cpl, longint unsigned wc);
    longint unsigned mask;
    // State computed for earlier windows that acts from the next cycle on.
    while (pend.size() > 0 && pend[0].act <= c + 1) begin
      upd_t u;
      u = pend.pop_front();
      if (u.elev != elev || u.level != level) last_change = u.act;
      elev  = u.elev;
      level = u.level;
      if (u.start) starts.push_back(u.act);
      if (u.release_) releases.push_back(u.act);
    end
    while (avg_pend.size() > 0 && avg_pend[0].c <= c + 1) begin
      avg_set(avg_pend[0].c, avg_pend[0].v);
      void'(avg_pend.pop_front());
    end
    if (!en) begin
      if (elev || level != 0) last_change = c + 1;
      clear_state();
      avg_set(c + 1, 0);
      return;
    end
    s_sum += longint'(count);
    if (cpl_q) t_sum += longint'(target);
    cpl_q = cpl;
    mask  = (64'd1 << clamp_log2(win_log2)) - 1;
    if ((wc & mask) == mask) window_end(c);
  endfunction

  protected function void window_end(longint unsigned e);
    longint x;
    upd_t u;
    bit miss;
    bit cur_elev;
    bit [3:0] cur_level;
    int unsigned step_n;
    int unsigned lv;
    longint t_n;
    x = (s_sum - t_sum) - avg;
    avg = avg + (x >>> shift);
    t_n = t_sum;
    s_sum = 0;
    t_sum = 0;
    miss = avg > 0;
    step_n = 1 + ((4 * avg > t_n) ? 1 : 0) + ((4 * avg > 2 * t_n) ? 1 : 0) +
        ((4 * avg > 3 * t_n) ? 1 : 0);
    n_windows++;
    if (miss) n_miss++;
    // The state this update starts from: the last one scheduled, else the current one.
    cur_elev  = elev;
    cur_level = level;
    if (pend.size() > 0) begin
      cur_elev  = pend[$].elev;
      cur_level = pend[$].level;
    end
    u.act = e + 5;
    u.avg = avg;
    begin
      avg_t a;
      a.c = e + 4;
      a.v = avg;
      avg_pend.push_back(a);
    end
    u.start = 1'b0;
    u.release_ = 1'b0;
    u.elev = cur_elev;
    u.level = cur_level;
    if (miss && !cur_elev) begin
      lv      = int'(elev_min) + step_n - 1;
      u.elev  = 1'b1;
      u.level = (lv > int'(max_eff())) ? max_eff() : 4'(lv);
      u.start = 1'b1;
      met     = 0;
    end else if (miss) begin
      lv      = int'(cur_level) + step_n;
      u.level = (lv > int'(max_eff())) ? max_eff() : 4'(lv);
      met     = 0;
    end else if (cur_elev) begin
      if (met < RELEASE_N - 1) begin
        met++;
      end else begin
        met = 0;
        if (cur_level > elev_min) begin
          u.level = cur_level - 4'd1;
        end else begin
          u.elev = 1'b0;
          u.level = 0;
          u.release_ = 1'b1;
        end
      end
    end else begin
      met = 0;
    end
    pend.push_back(u);
  endfunction
endclass
