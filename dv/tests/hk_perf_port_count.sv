// Hickory-AXI benchmark support: a passive client of one port interface that counts handshakes
// at that port (the testbench's own view, never a design signal). The interface calls it at
// every edge of the port's clock. Window counters (R and W data beats, cleared by clear())
// give a manager's or a subordinate's beats per cycle; totals since the start (AW, AR, B and
// RLAST handshakes) give the transactions in flight at the port; while sampling is set, every
// cycle adds the count of transactions in flight to a histogram: reads presented and not yet
// answered plus writes presented and not yet answered (AR - RLAST + AW - B; mode IN_AR_B: AR -
// B, a read-modify-write from its read to its write's response; mode IN_AW_B: AW - B).
class hk_perf_port_count extends hk_axi_client_pkg::hk_axi_client;
  virtual hk_axi_if vif;
  // Window counters.
  longint unsigned  r_beats;
  longint unsigned  w_beats;
  longint unsigned  cycles;
  // Totals since the start.
  longint unsigned  n_aw;
  longint unsigned  n_ar;
  longint unsigned  n_b;
  longint unsigned  n_rlast;
  // In-flight histogram: hist[k] = cycles with k in flight while sampling.
  localparam int unsigned IN_BOTH = 0;
  localparam int unsigned IN_AR_B = 1;
  localparam int unsigned IN_AW_B = 2;
  bit sampling;
  int unsigned mode;
  longint unsigned hist[int];

  function new(virtual hk_axi_if port_vif);
    vif = port_vif;
  endfunction

  function void clear();
    r_beats = 0;
    w_beats = 0;
    cycles  = 0;
  endfunction

  function int in_flight();
    if (mode == IN_AR_B) return int'(n_ar) - int'(n_b);
    if (mode == IN_AW_B) return int'(n_aw) - int'(n_b);
    return int'(n_ar) - int'(n_rlast) + int'(n_aw) - int'(n_b);
  endfunction

  virtual function void on_edge();
    int k;
    if (!vif.mon_cb.aresetn) return;
    cycles++;
    if (vif.mon_cb.rvalid && vif.mon_cb.rready) begin
      r_beats++;
      if (vif.mon_cb.rlast) n_rlast++;
    end
    if (vif.mon_cb.wvalid && vif.mon_cb.wready) w_beats++;
    if (vif.mon_cb.awvalid && vif.mon_cb.awready) n_aw++;
    if (vif.mon_cb.arvalid && vif.mon_cb.arready) n_ar++;
    if (vif.mon_cb.bvalid && vif.mon_cb.bready) n_b++;
    if (sampling) begin
      k = in_flight();
      hist[k] = hist.exists(k) ? hist[k] + 1 : 1;
    end
  endfunction

  virtual function void on_reset();
  endfunction

  // Registers the counter with its port's interface (after the agents already registered).
  function void start();
    vif.clients.push_back(this);
  endfunction

  // Cycles sampled, and the largest k reached or exceeded in at least pct percent of them.
  function longint unsigned n_sampled();
    longint unsigned n;
    n = 0;
    foreach (hist[k]) n += hist[k];
    return n;
  endfunction

  function int level_at(int unsigned pct);
    longint unsigned n;
    longint unsigned acc;
    int best;
    n = n_sampled();
    best = 0;
    acc = 0;
    // From the highest level down: the first level whose cycles at or above it reach pct.
    for (int k = 1024; k >= 0; k--) begin
      if (hist.exists(k)) acc += hist[k];
      if (n != 0 && acc * 100 >= n * 64'(pct)) begin
        best = k;
        break;
      end
    end
    return best;
  endfunction

  function real mean_level();
    longint unsigned n;
    real s;
    n = n_sampled();
    s = 0.0;
    foreach (hist[k]) s += real'(k) * real'(hist[k]);
    return (n == 0) ? 0.0 : s / real'(n);
  endfunction

  function int max_level();
    int best;
    best = 0;
    foreach (hist[k]) if (k > best && hist[k] != 0) best = k;
    return best;
  endfunction
endclass
