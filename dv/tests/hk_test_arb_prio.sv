// Hickory-AXI test arb_prio: the second level of the arbiter and its starvation rules, grant by
// grant against the reference model (arbiter page, "Priority, round-robin and send limit",
// "Starvation bound", "Reset values").
// Each phase programs the settings with the port idle, closes the target port's AWREADY and
// ARREADY, lets every manager queue its reads and writes (6, at most the crossbar's outstanding
// limit per manager, so that all stay at the arbiters until granted; with the phase's
// AxQOS and burst lengths), opens the port and waits until everything completes. The order of
// the AR and AW handshakes at the port is then replayed through hk_arb_model with the requests
// still queued per manager; each grant must be the model's choice. The first three grants of a
// phase are replayed unchecked: they are decided while the requests are still arriving (two
// fill the subordinate-port slice, one is held); so are the grants within ARRIVAL_MARGIN
// cycles of the phase's last address handshake at a manager port.
// Phases (bringup-min uses its two managers):
//   rr:      reset settings (QoS off) with random AxQOS: plain round-robin, whatever AxQOS;
//   qos:     QoS on, a distinct AxQOS per manager: strict priority order;
//   qos_rr:  QoS on, two groups of equal AxQOS: round-robin inside the higher group first;
//   limit:   send limits of 3 bursts, of 10 beats with 4-beat bursts (a grant that reaches
//            the limit ends the sequence), of 1, and 0: sequences of consecutive grants;
//   starve:  QoS on, manager 0 at AxQOS 0 under the others at 7: no grant to it while they
//            request (strict priority has no bound);
//   slot:    the same with a reserved slot for manager 0 in a frame of 4 slots: it is granted
//            once per frame while the others request (the bound a slot gives).
// The frame counts fabric cycles (arbiter page, "Frame and slots"): in the slot phase the model
// advances by the cycles between the grants' handshakes at the port, from a frame phase that the
// port does not show (the grant's first offer precedes its handshake at the port by the
// subordinate-port slice): the replay is tried at every phase of the frame and the phase with
// the fewest grants that are not the model's choice is reported (every grant must fit one).
// Does not check: cycle timing of the grants (only their order), QoS or send-limit changes
// between grants under traffic.
class hk_test_arb_prio extends hk_test_arb_base;
  localparam int unsigned SKIP = 3;
  // Cycles from an address handshake at a manager port until the request surely waits at the
  // arbiter (through converters and the node), plus the decisions held in the subordinate-port
  // slice (3 bursts).
  localparam longint unsigned ARRIVAL_MARGIN = 40;

  hk_arb_model mdl[2];
  int unsigned n_mis;
  int unsigned n_checked[2];  // grants checked over all phases, per channel

  function new();
    super.new("arb_prio");
    max_cycles = 1_000_000;
  endfunction

  // Programs t with the port idle; the model loads it too.
  task program_idle(hk_arb_table t);
    longint unsigned t_done;
    program_table(t, 5000, t_done, 1'b0);
    for (int c = 0; c < 2; c++) begin
      mdl[c].commit(t);
      void'(mdl[c].idle_swap());
      mdl[c].set_live(t);
    end
  endtask

  // Level at which an observed grant was decided, from the model's state (for a grant that
  // is not checked or not the model's choice).
  function int unsigned replay_level(hk_arb_model md, int unsigned m);
    if (md.active.frame_len != 0 && md.active.owner(md.pos) == int'(m))
      return hk_arb_model::LVL_SLOT;
    if (md.seq_valid && md.seq_mgr == m) return hk_arb_model::LVL_SEQ;
    return hk_arb_model::LVL_RR;
  endfunction

  // Checked grants of [g0, g1) on channel c that are not the choice of a copy of md started at
  // frame phase ph (rem0: the requests queued per manager at g0).
  function int unsigned replay_mis(int c, hk_arb_model md, int unsigned ph, int unsigned g0,
                                   int unsigned g1, int unsigned rem0[MAX_MGR],
                                   longint unsigned t_last);
    hk_arb_model x;
    int unsigned rem[MAX_MGR];
    bit req[MAX_MGR];
    int unsigned lvl;
    int unsigned n;
    int w;
    int unsigned obs;
    x = md.copy();
    x.set_phase(ph);
    rem = rem0;
    n   = 0;
    for (int unsigned g = g0; g < g1; g++) begin
      obs = cnt.grants[c][g].mgr;
      for (int unsigned m = 0; m < MAX_MGR; m++) req[m] = rem[m] > 0;
      if (g > g0) void'(x.advance(cnt.grants[c][g].cycle - cnt.grants[c][g-1].cycle));
      w = x.predict(req, qos, lvl);
      if (g - g0 >= SKIP && cnt.grants[c][g].cycle > t_last + ARRIVAL_MARGIN && w != int'(obs)) n++;
      x.granted(obs, cnt.grants[c][g].beats, (w == int'(obs)) ? lvl : replay_level(x, obs));
      if (rem[obs] > 0) rem[obs]--;
    end
    return n;
  endfunction

  // One phase: n_rd / n_wr bursts per manager.
  task phase(string tag, hk_arb_table t, int unsigned n_rd[MAX_MGR], int unsigned n_wr[MAX_MGR]);
    int unsigned g0[2];
    int unsigned g1[2];
    int unsigned rem[MAX_MGR];
    bit req[MAX_MGR];
    int w;
    int unsigned lvl;
    int unsigned lvl_obs;
    int unsigned obs;
    hk_axi_txn sent[$];
    hk_axi_txn t_new;
    longint unsigned t_all[2];
    int unsigned n_chk;
    bit checked;
    $display("HK_INFO %s phase %s: %s", name, tag, t.sprint());
    program_idle(t);
    env.sub_cfg[target].arready_pct = 0;
    env.sub_cfg[target].awready_pct = 0;
    for (int c = 0; c < 2; c++) g0[c] = cnt.n_grants(c);
    sent.delete();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
      for (int unsigned i = 0; i < n_rd[m]; i++) begin
        t_new = arb_txn(m, 1'b0);
        sent.push_back(t_new);
        env.send(t_new);
      end
      for (int unsigned i = 0; i < n_wr[m]; i++) begin
        t_new = arb_txn(m, 1'b1);
        sent.push_back(t_new);
        env.send(t_new);
      end
    end
    wait_cycles(400);
    env.sub_cfg[target].arready_pct = 100;
    env.sub_cfg[target].awready_pct = 100;
    env.wait_idle(drain_cycles);
    // The last address handshake of the phase at a manager port, per channel: a grant whose
    // decision may precede the arrival of some request at the arbiter is not checked.
    t_all[0] = 0;
    t_all[1] = 0;
    foreach (sent[i]) begin
      if (sent[i].t_req > t_all[sent[i].is_write]) t_all[sent[i].is_write] = sent[i].t_req;
    end
    for (int c = 0; c < 2; c++) begin
      string ch;
      ch = (c == CH_R) ? "AR" : "AW";
      n_chk = 0;
      g1[c] = cnt.n_grants(c);
      for (int unsigned m = 0; m < MAX_MGR; m++) rem[m] = (c == CH_R) ? n_rd[m] : n_wr[m];
      n_mis = 0;
      // The frame's phase at the phase's first grant (TDMA on): the one that explains the most
      // grants.
      if (t.frame_len != 0) begin
        int unsigned best;
        int unsigned best_mis;
        best = 0;
        best_mis = 32'hFFFF_FFFF;
        for (int unsigned ph = 0; ph < t.frame_cycles(); ph++) begin
          int unsigned nm_ph;
          nm_ph = replay_mis(c, mdl[c], ph, g0[c], g1[c], rem, t_all[c]);
          if (nm_ph < best_mis) begin
            best_mis = nm_ph;
            best = ph;
          end
        end
        mdl[c].set_phase(best);
        $display("HK_INFO %s %s: frame phase %0d at the first grant (%0d grants not explained)",
                 tag, ch, best, best_mis);
      end
      for (int unsigned g = g0[c]; g < g1[c]; g++) begin
        obs = cnt.grants[c][g].mgr;
        for (int unsigned m = 0; m < MAX_MGR; m++) req[m] = rem[m] > 0;
        if (g > g0[c]) void'(mdl[c].advance(cnt.grants[c][g].cycle - cnt.grants[c][g-1].cycle));
        w = mdl[c].predict(req, qos, lvl);
        checked = g - g0[c] >= SKIP && cnt.grants[c][g].cycle > t_all[c] + ARRIVAL_MARGIN;
        if (checked) n_chk++;
        if (checked && w != int'(obs)) begin
          n_mis++;
          if (n_mis <= 5)
            error($sformatf(
                  "%s %s grant %0d of the phase: manager %0d granted, the model chooses %0d",
                  tag,
                  ch,
                  g - g0[c],
                  obs,
                  w
                  ));
        end
        lvl_obs = (w == int'(obs)) ? lvl : replay_level(mdl[c], obs);
        mdl[c].granted(obs, cnt.grants[c][g].beats, lvl_obs);
        if (rem[obs] > 0) rem[obs]--;
        else error($sformatf("%s %s: more grants to manager %0d than it sent", tag, ch, obs));
      end
      if (g1[c] - g0[c] != (c == CH_R ? n_rd.sum() : n_wr.sum()))
        error($sformatf(
              "%s %s: %0d grants at the port for %0d sent",
              tag,
              ch,
              g1[c] - g0[c],
              (c == CH_R) ? n_rd.sum() : n_wr.sum()
              ));
      $display("HK_PERF %s %s: %0d grants, %0d checked, %0d not the model's choice", tag, ch,
               g1[c] - g0[c], n_chk, n_mis);
      n_checked[c] += n_chk;
    end
  endtask

  virtual task body();
    hk_arb_table t;
    int unsigned n_rd[MAX_MGR];
    int unsigned n_wr[MAX_MGR];
    int unsigned nm;
    nm = hk_dv_cfg::num_mgr;
    // The arbiter serves the fabric managers (the debug manager does not request here).
    for (int c = 0; c < 2; c++) mdl[c] = new(hk_dv_cfg::num_fmgr, hk_dv_cfg::arb_slots);
    n_rd = '{default: 0};
    n_wr = '{default: 0};
    // At most the crossbar's outstanding limit per manager (bringup-min: 4), so that every
    // queued request stays at the arbiter until it is granted.
    for (int unsigned m = 0; m < nm; m++) begin
      n_rd[m] = (hk_dv_cfg::max_out_rd < 6) ? hk_dv_cfg::max_out_rd : 6;
      n_wr[m] = (hk_dv_cfg::max_out_wr < 6) ? hk_dv_cfg::max_out_wr : 6;
    end
    // rr: reset settings, random AxQOS (ignored).
    for (int unsigned m = 0; m < nm; m++) qos[m] = 4'($urandom);
    t = new();
    phase("rr", t, n_rd, n_wr);
    // qos: distinct AxQOS.
    for (int unsigned m = 0; m < nm; m++) qos[m] = 4'((5 * m + 3) % 16);
    t = new();
    t.qos_en = 1'b1;
    phase("qos", t, n_rd, n_wr);
    // qos_rr: the odd managers at 9, the even ones at 4.
    for (int unsigned m = 0; m < nm; m++) qos[m] = (m % 2 == 1) ? 4'd9 : 4'd4;
    phase("qos_rr", t, n_rd, n_wr);
    // limit: QoS off; manager 0: 3 bursts of 8, manager 1: 10 beats with bursts of 4 (three
    // grants: 4, 8, then 12 reaches the limit), manager 2: 1 (one grant), the rest 0.
    for (int unsigned m = 0; m < nm; m++) qos[m] = 4'd0;
    t = new();
    t.send_limit[0] = 3 * burst_beats;
    t.send_limit[1] = 10;
    if (nm > 2) t.send_limit[2] = 1;
    mgr_beats[1] = 4;
    phase("limit", t, n_rd, n_wr);
    mgr_beats[1] = 0;
    // starve: manager 0 below the others.
    for (int unsigned m = 0; m < nm; m++) qos[m] = (m == 0) ? 4'd0 : 4'd7;
    t = new();
    t.qos_en = 1'b1;
    n_rd[0] = 3;
    n_wr[0] = 3;
    phase("starve", t, n_rd, n_wr);
    // slot: a reserved slot for manager 0 in a frame of 4.
    t.frame_len   = 4;
    t.slot_cycles = burst_beats;
    t.slot_res[0] = 1'b1;
    t.slot_mgr[0] = 0;
    phase("slot", t, n_rd, n_wr);
    check_slot_bound(4);
    for (int c = 0; c < 2; c++) begin
      if (n_checked[c] == 0)
        error($sformatf("no %s grant was checked in any phase", (c == CH_R) ? "AR" : "AW"));
    end
    // Reset settings for the drain.
    t = new();
    program_idle(t);
  endtask

  // In the last phase manager 0 must be granted within every frame of 4 grants while the
  // others request: between two of its grants at most 3 grants to others (both channels).
  function void check_slot_bound(int unsigned frame_grants);
    for (int c = 0; c < 2; c++) begin
      int unsigned gap;
      int unsigned seen0;
      gap   = 0;
      seen0 = 0;
      for (int g = int'(cnt.n_grants(c)) - 1; g >= 0 && seen0 < 3; g--) begin
        if (cnt.grants[c][g].mgr == 0) begin
          seen0++;
          if (seen0 > 1 && gap > frame_grants - 1)
            error($sformatf(
                  "slot: manager 0 waited %0d grants on %s (frame of %0d)",
                  gap,
                  (c == CH_R) ? "AR" : "AW",
                  frame_grants
                  ));
          gap = 0;
        end else begin
          gap++;
        end
      end
    end
  endfunction
endclass
