// Hickory-AXI test tdma_wait: the slot owner's worst-case wait in cycles (arbiter page, "Slot
// owner's worst-case wait"): while TDMA is on, a request of manager m that appears at the
// arbiter in cycle t is taken by cycle t + G_m + 3 x (H - 1), G_m the longest run of frame
// cycles outside m's slots, H the most cycles the port sees one grant offered.
// Stimulus: a frame of one slot per manager port (smartnic-main 8, bringup-min 2) of
// 2 x burst_beats cycles, manager 0 owning slot 0, every other manager streaming reads and
// writes of burst_beats beats to the target port (which takes two of each at a time,
// bringup-min one), so that every cycle of the frame outside slot 0 has a requester and every
// grant waits for the port. QoS is on and the others send AxQOS 15, manager 0 AxQOS 0: the
// second level alone would never grant manager 0 while they request (strict priority), so only
// the first level (the slot owner wins in its slot, whatever AxQOS the others send) keeps the
// bound. Manager 0 sends n_probe single requests of burst_beats beats,
// alternately reads and writes, each after the previous one completed and a random delay of up
// to two frames (so they arrive at every phase of the frame, mostly outside slot 0).
// Checks, from the ports (the arbiter's own handshakes are not visible there): the cycles from
// a probe's handshake at manager 0's port to its handshake at the target port are at most
// D + G_0 + 4 x P, with D = 3 cycles (the zero-load path, architecture specification,
// "Transaction path and latency"), G_0 = F - L for one slot of L cycles in a frame of F, and P
// the longest interval between two handshakes of that channel at the target port measured in
// the run: a grant offered waits at most P cycles for the subordinate-port slice to free
// (H - 1 <= P), and after it is taken at most P more cycles in the slice. The test also
// requires a probe to have waited longer than half a frame (the race: arrival outside its
// slot) in each channel, and prints the largest wait beside the bound.
class hk_test_tdma_wait extends hk_test_arb_base;
  int unsigned n_probe;
  localparam longint unsigned PATH_D = 3;

  function new();
    super.new("tdma_wait");
    max_cycles = 1_000_000;
    n_probe = 40;
  endfunction

  virtual task body();
    hk_arb_table t;
    hk_arb_table off;
    longint unsigned t_done;
    longint unsigned dummy[MAX_MGR];
    hk_axi_txn pr[$];
    hk_axi_txn p;
    bit ok;
    int unsigned g0[2];
    int unsigned g1[2];
    longint unsigned f;
    longint unsigned l;
    longint unsigned gap[2];
    longint unsigned worst[2];
    longint unsigned bound[2];
    int unsigned n_long[2];
    int unsigned k[2];
    off = new();
    t = new();
    t.qos_en = 1'b1;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) qos[m] = (m == 0) ? 4'd0 : 4'd15;
    t.frame_len   = hk_dv_cfg::num_mgr;
    t.slot_cycles = 2 * burst_beats;
    for (int unsigned s = 0; s < t.frame_len; s++) begin
      t.slot_res[s] = 1'b1;
      t.slot_mgr[s] = s;
    end
    f = 64'(t.frame_cycles());
    l = 64'(t.slot_cycles);
    for (int unsigned m = 1; m < hk_dv_cfg::num_mgr; m++) begin
      feed_rd[m] = 1'b1;
      feed_wr[m] = 1'b1;
    end
    start_feeding();
    program_table(t, swap_bound(off), t_done);
    measure(64, dummy, dummy);
    for (int c = 0; c < 2; c++) g0[c] = cnt.n_grants(c);
    for (int unsigned i = 0; i < n_probe; i++) begin
      wait_cycles(urange(0, int'(2 * f)));
      p = arb_txn(0, (i % 2) != 0);
      env.send(p);
      env.mgr[0].wait_done(p, ok, 100_000);
      if (!ok) error($sformatf("probe %0d: no response: %s", i, p.sprint()));
      pr.push_back(p);
    end
    for (int c = 0; c < 2; c++) g1[c] = cnt.n_grants(c);
    stop_feeding();
    // The port's admission interval P per channel over the probes' window.
    for (int c = 0; c < 2; c++) begin
      gap[c] = 0;
      for (int unsigned g = g0[c] + 1; g < g1[c]; g++) begin
        longint unsigned d;
        d = cnt.grants[c][g].cycle - cnt.grants[c][g-1].cycle;
        if (d > gap[c]) gap[c] = d;
      end
      bound[c] = PATH_D + (f - l) + 4 * gap[c];
      worst[c] = 0;
      n_long[c] = 0;
      k[c] = g0[c];
    end
    // Manager 0's grants at the port, in order, are its probes of that channel.
    foreach (pr[i]) begin
      int c;
      longint unsigned w;
      c = pr[i].is_write ? CH_W : CH_R;
      while (k[c] < g1[c] && cnt.grants[c][k[c]].mgr != 0) k[c]++;
      if (k[c] >= g1[c]) begin
        error($sformatf("probe %0d: no grant of manager 0 at the target port", i));
        continue;
      end
      w = cnt.grants[c][k[c]].cycle - pr[i].t_req;
      k[c]++;
      if (w > worst[c]) worst[c] = w;
      if (2 * w > f) n_long[c]++;
      if (w > bound[c])
        error($sformatf(
              {
                "probe %0d (%s): taken at the target port %0d cycles after manager 0's ",
                "handshake, past the slot owner's bound of %0d (D %0d + G %0d + 4 x P %0d)"
              },
              i,
              (c == CH_R) ? "AR" : "AW",
              w,
              bound[c],
              PATH_D,
              f - l,
              gap[c]
              ));
    end
    for (int c = 0; c < 2; c++) begin
      $display("HK_PERF tdma_wait %s: worst wait %0d cycles, bound %0d (frame %0d, slot %0d, %s",
               (c == CH_R) ? "AR" : "AW", worst[c], bound[c], f, l,
               $sformatf("P %0d); %0d probes waited more than half a frame", gap[c], n_long[c]));
      if (n_long[c] == 0)
        error($sformatf(
              "%s: no probe waited more than half a frame: the race outside the slot was not made",
              (c == CH_R) ? "AR" : "AW"
              ));
    end
    env.wait_idle(drain_cycles);
    t = new();
    program_table(t, swap_bound(off) + int'(f), t_done);
  endtask
endclass
