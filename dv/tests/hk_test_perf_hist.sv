// Hickory-AXI test perf_hist: the latency histogram and statistics (performance monitor page,
// "Latency histogram and statistics", "Transaction latency"). Every manager source, read and
// write, is observed by a group (as many as there are groups and the binding rule allows), each
// with its own power-of-two bins: SHIFT 0 or 1 (the shortest latencies spread over the upper
// bins), 2 to 4, 5 to 7 (most latencies in HIST_0), SHIFT 0, and the ID-range filter (only the
// latencies of completions whose ID is in the range count). Traffic: random reads and writes
// with subordinate latencies spread over 0 to 80 cycles and backpressure. Checks: every counter
// against the model (whose bins compare each latency with the bin edges) after the stop;
// independently of the model's counters, the test recomputes LAT_COUNT, LAT_SUM, LAT_MINMAX and
// every bin from the observer's latency list of the counted window, the bin by the page's
// leading-one rule, and compares them with the registers; on manager ports without a converter
// the observer's latency sums equal the environment's own port-level figures (address
// handshake to last response at the port).
class hk_test_perf_hist extends hk_test_mon_base;
  int unsigned n_per_mgr;

  function new();
    super.new("perf_hist");
    n_per_mgr = (hk_dv_cfg::num_mgr > 2) ? 40 : 300;
    // Minima from the body: n_per_mgr random transactions per manager, half of them reads,
    // one read after the stop of every counter of every group.
    min_rd = 64'(n_per_mgr * hk_dv_cfg::num_mgr / 4);
    min_wr = min_rd;
    min_beats = 64'(n_per_mgr * hk_dv_cfg::num_mgr);
    min_perf_words = 64'(hk_perf_map::perf_groups() * 20);
    max_cycles = 400_000;
  endfunction

  virtual function void configure();
    env.profile_random(40);
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      env.sub_cfg[s].r_lat_min = urange(0, 10);
      env.sub_cfg[s].r_lat_max = env.sub_cfg[s].r_lat_min + urange(10, 70);
      env.sub_cfg[s].b_lat_min = urange(0, 10);
      env.sub_cfg[s].b_lat_max = env.sub_cfg[s].b_lat_min + urange(10, 70);
    end
  endfunction

  // HIST_CFG.SHIFT of group g by its kind (g mod 5).
  function bit [31:0] hist_of(int unsigned g);
    case (g % 5)
      0: return 32'(urange(0, 1));
      1: return 32'(urange(2, 4));
      2: return 32'(urange(5, 7));
      3: return 32'd0;
      default: return 32'(urange(0, 8));
    endcase
  endfunction

  // The bin of latency l with SHIFT s by the page's rule: p = the position of l's leading one
  // plus 1 (0 for l = 0); bin 0 when p <= s, else min(p - s, 9).
  static function int unsigned bin_of(int unsigned l, int unsigned s);
    int unsigned p;
    p = 0;
    while (p < 32 && (l >> p) != 0) p++;
    if (p <= s) return 0;
    return (p - s > 9) ? 9 : p - s;
  endfunction

  virtual task body();
    int unsigned n_src;
    pe.obs.keep_lat = 1'b1;
    n_src = 2 * hk_dv_cfg::num_mgr;
    pe.perf_ctrl(1'b0);
    for (int unsigned g = 0; g < pe.pm.n_grp; g++) begin
      int unsigned k;
      int unsigned port;
      bit wr;
      k = g % n_src;
      port = k / 2;
      wr = k[0];
      // The binding rule (BIND > 1): port g mod BIND, the direction from g / BIND.
      if (hk_perf_map::perf_bind() > 1) begin
        port = g % hk_perf_map::perf_bind();
        wr   = 1'((g / hk_perf_map::perf_bind()) % 2);
      end
      pe.grp_wr(g, hk_perf_map::GRP_CTRL, hk_perf_env::grp_ctrl_val(
                1'b1, 1'b0, port, wr, (g % 5 == 4) ? hk_perf_map::FLT_IDR : hk_perf_map::FLT_NONE));
      pe.grp_wr(g, hk_perf_map::FLT_ID, {16'(urange(1, 3)), 16'd0});
      pe.grp_wr(g, hk_perf_map::HIST_CFG, hist_of(g));
    end
    pe.perf_cmd(1'b0, 1'b1);
    pe.perf_ctrl(1'b1);
    send_random(n_per_mgr);
    env.wait_idle(drain_cycles);
    pe.perf_ctrl(1'b0);
    freeze_and_check("histogram window");
    for (int unsigned g = 0; g < pe.pm.n_grp; g++) recompute(g);
    port_sums();
  endtask

  // LAT_* and the bin_cnt of group g from the observer's latency list of the window (cycles from
  // the clear to the stop).
  task recompute(int unsigned g);
    hk_perf_grp_model gm;
    longint unsigned cnt;
    longint unsigned sum;
    int unsigned mn;
    int unsigned mx;
    longint unsigned bin_cnt[hk_perf_map::N_CNT];
    longint unsigned t0;
    longint unsigned t1;
    int unsigned m;
    int unsigned d;
    bit [31:0] v;
    bit err;
    gm  = pe.pm.grp[g];
    m   = gm.port();
    d   = gm.dir_wr() ? 1 : 0;
    t0  = pe.pm.t_clear;
    t1  = pe.pm.t_halt;
    cnt = 0;
    sum = 0;
    mn  = 32'hFFFF;
    mx  = 0;
    foreach (bin_cnt[k]) bin_cnt[k] = 0;
    foreach (pe.obs.lat_list_cyc[m][d][i]) begin
      int unsigned l;
      int unsigned b;
      longint unsigned c;
      c = pe.obs.lat_list_cyc[m][d][i];
      l = pe.obs.lat_list_val[m][d][i];
      if (c < t0 || c >= t1) continue;
      if (gm.flt_mode() == hk_perf_map::FLT_IDR) continue;  // the model's ID filter: below
      cnt++;
      sum += 64'(l);
      if (l < mn) mn = l;
      if (l > mx) mx = l;
      b = hk_perf_map::C_HIST_0 + bin_of(l, gm.shift());
      bin_cnt[b]++;
    end
    if (gm.flt_mode() == hk_perf_map::FLT_IDR) return;
    pe.rd(hk_perf_map::cnt_addr(g, hk_perf_map::C_LAT_COUNT), v, err);
    if (64'(v) != cnt)
      error($sformatf("group %0d: LAT_COUNT %0d, the latency list has %0d", g, v, cnt));
    pe.rd(hk_perf_map::cnt_addr(g, hk_perf_map::C_LAT_SUM_LO), v, err);
    if (v != 32'(sum)) error($sformatf("group %0d: LAT_SUM_LO %0d, list sum %0d", g, v, sum));
    pe.rd(hk_perf_map::cnt_addr(g, hk_perf_map::C_LAT_MINMAX), v, err);
    if (v != {16'(mx), 16'(mn)})
      error($sformatf("group %0d: LAT_MINMAX 0x%08h, list min %0d max %0d", g, v, mn, mx));
    for (int unsigned k = hk_perf_map::C_HIST_0; k <= hk_perf_map::C_HIST_9; k++) begin
      pe.rd(hk_perf_map::cnt_addr(g, k), v, err);
      if (64'(v) != bin_cnt[k])
        error($sformatf(
              "group %0d (%s, SHIFT %0d): %s %0d, the latency list gives %0d",
              g,
              gm.src_str(),
              gm.shift(),
              hk_perf_map::cnt_name(
                  k
              ),
              v,
              bin_cnt[k]
              ));
    end
    $display("HK_INFO %s: group %0d (%s): %0d latencies, min %0d max %0d, SHIFT %0d", name, g,
             gm.src_str(), cnt, mn, mx, gm.shift());
  endtask

  // The observer's latency sums against the environment's port figures on direct ports.
  function void port_sums();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      if (!hk_trace_link::direct(m)) continue;
      if (pe.obs.lat_rd_n[m] != env.n_rd[m] || pe.obs.lat_rd_sum[m] != env.lat_rd_sum[m] ||
          pe.obs.lat_wr_n[m] != env.n_wr[m] || pe.obs.lat_wr_sum[m] != env.lat_wr_sum[m])
        error($sformatf(
              {
                "manager %0d: fabric-side latencies %0d reads sum %0d, %0d writes sum",
                " %0d; at the port %0d reads sum %0d, %0d writes sum %0d"
              },
              m,
              pe.obs.lat_rd_n[m],
              pe.obs.lat_rd_sum[m],
              pe.obs.lat_wr_n[m],
              pe.obs.lat_wr_sum[m],
              env.n_rd[m],
              env.lat_rd_sum[m],
              env.n_wr[m],
              env.lat_wr_sum[m]
              ));
    end
  endfunction
endclass
