// Hickory-AXI testbench: arbitration observer of one subordinate port, from the port's own
// signals only (never the design's internal signals). It records the grant order and counts
// the data beats of every grant:
// - grants: every AR and AW handshake, in order, with its cycle, manager (the fabric ID's top
//   field: {manager index, write-table bit, rid}, architecture "IDs"), AxLEN + 1
//   and AxQOS;
// - W beats: AXI4 has no WID; the W beats at a subordinate port follow its AW order (the request
//   crossbar's W-order rule), so each W beat belongs to the oldest AW whose beats are not all
//   seen; a W beat that the subordinate takes before its AW waits for it;
// - R beats: the RID names the manager; with a subordinate that answers in AR order (the
//   agent's reorder off) each R beat belongs to the oldest AR whose beats are not all seen, and
//   the observer reports an R beat whose RID names another manager than that AR.
// Shares over a window of grants count the data beats seen for those grants.
// W idle cycles: a cycle without a W handshake is charged to the manager of the oldest AW whose
// beats are not all seen (split into WVALID low, the data not there, and WVALID high with WREADY
// low), or counted as a cycle with no AW open (the address channel did not keep up).
class hk_arb_counter;
  localparam int unsigned MAX_MGR = hk_arb_table::MAX_MGR;
  localparam int CH_R = 0;  // AR grants and R beats
  localparam int CH_W = 1;  // AW grants and W beats

  typedef struct {
    longint unsigned cycle;
    int unsigned mgr;
    int unsigned beats;  // AxLEN + 1
    int unsigned seen;  // data beats seen
    bit [3:0] qos;
  } grant_t;

  int unsigned port;
  virtual hk_axi_if vif;
  int unsigned mgr_shift;  // ID >> mgr_shift = manager index
  grant_t grants[2][$];
  int unsigned head[2];  // oldest grant with data beats outstanding
  int unsigned w_early;  // W beats taken before their AW
  longint unsigned data_beats[2][MAX_MGR];
  longint unsigned w_idle_novalid[MAX_MGR];
  longint unsigned w_idle_noready[MAX_MGR];
  longint unsigned w_idle_noaw;
  int unsigned n_errors;

  function new(int unsigned s);
    port = s;
    vif = hk_dv_cfg::sub_vif[s];
    mgr_shift = hk_dv_cfg::fid_w - hk_dv_cfg::mgr_idx_w;
    clear();
  endfunction

  function void clear();
    for (int c = 0; c < 2; c++) begin
      grants[c].delete();
      head[c] = 0;
      for (int unsigned m = 0; m < MAX_MGR; m++) data_beats[c][m] = 0;
    end
    w_early = 0;
    for (int unsigned m = 0; m < MAX_MGR; m++) begin
      w_idle_novalid[m] = 0;
      w_idle_noready[m] = 0;
    end
    w_idle_noaw = 0;
  endfunction

  function void error(string msg);
    n_errors++;
    $error("hk_arb_counter sub%0d: %s", port, msg);
  endfunction

  // Forked once; runs for the whole test.
  task run();
    forever begin
      @(vif.mon_cb);
      if (!vif.mon_cb.aresetn) continue;
      sample ();
    end
  endtask

  protected function void add_grant(int c, bit [15:0] id, bit [7:0] len, bit [3:0] qos);
    grant_t g;
    g.cycle = hk_dv_cfg::cycle();
    g.mgr   = int'(id) >> mgr_shift;
    g.beats = int'(len) + 1;
    g.seen  = 0;
    g.qos   = qos;
    if (g.mgr >= hk_dv_cfg::num_mgr) error($sformatf("ID 0x%0h names no manager", id));
    grants[c].push_back(g);
  endfunction

  // One data beat on channel c, of manager m (from the RID) or of the W order (m < 0).
  protected function void add_beat(int c, int m);
    while (head[c] < grants[c].size() && grants[c][head[c]].seen >= grants[c][head[c]].beats)
    head[c]++;
    if (head[c] >= grants[c].size()) begin
      if (c == CH_W) w_early++;
      else error("R beat with no AR outstanding");
      return;
    end
    if (m >= 0 && grants[c][head[c]].mgr != m)
      error($sformatf(
            "R beat of manager %0d while the oldest open AR is manager %0d's",
            m,
            grants[c][head[c]].mgr
            ));
    grants[c][head[c]].seen++;
    data_beats[c][grants[c][head[c]].mgr]++;
  endfunction

  // A cycle without a W handshake: charged to the oldest open AW's manager, or to no AW.
  protected function void w_idle_cycle();
    int unsigned h;
    h = head[CH_W];
    while (h < grants[CH_W].size() && grants[CH_W][h].seen >= grants[CH_W][h].beats) h++;
    if (h >= grants[CH_W].size()) w_idle_noaw++;
    else if (!vif.mon_cb.wvalid) w_idle_novalid[grants[CH_W][h].mgr]++;
    else w_idle_noready[grants[CH_W][h].mgr]++;
  endfunction

  protected function void sample ();
    if (!(vif.mon_cb.wvalid && vif.mon_cb.wready)) w_idle_cycle();
    if (vif.mon_cb.awvalid && vif.mon_cb.awready) begin
      add_grant(CH_W, vif.mon_cb.awid, vif.mon_cb.awlen, vif.mon_cb.awqos);
      // W beats taken before this AW belong to it, up to its length (the rest to later AWs).
      begin
        int unsigned n;
        n = (w_early < int'(vif.mon_cb.awlen) + 1) ? w_early : int'(vif.mon_cb.awlen) + 1;
        w_early -= n;
        repeat (n) add_beat(CH_W, -1);
      end
    end
    if (vif.mon_cb.arvalid && vif.mon_cb.arready)
      add_grant(CH_R, vif.mon_cb.arid, vif.mon_cb.arlen, vif.mon_cb.arqos);
    if (vif.mon_cb.wvalid && vif.mon_cb.wready) add_beat(CH_W, -1);
    if (vif.mon_cb.rvalid && vif.mon_cb.rready) add_beat(CH_R, int'(vif.mon_cb.rid) >> mgr_shift);
  endfunction

  // Grants recorded on channel c.
  function int unsigned n_grants(int c);
    return grants[c].size();
  endfunction

  // All data beats of grants [0, n) seen.
  function bit data_done(int c, int unsigned n);
    if (n > grants[c].size()) return 1'b0;
    return n == 0 || grants[c][n-1].seen >= grants[c][n-1].beats;
  endfunction

  // Data beats per manager of grants [g0, g1) on channel c, and their total.
  function longint unsigned beats_of(int c, int unsigned g0, int unsigned g1,
                                     output longint unsigned per_mgr[MAX_MGR]);
    longint unsigned tot = 0;
    for (int unsigned m = 0; m < MAX_MGR; m++) per_mgr[m] = 0;
    for (int unsigned i = g0; i < g1 && i < grants[c].size(); i++) begin
      per_mgr[grants[c][i].mgr] += 64'(grants[c][i].seen);
      tot += 64'(grants[c][i].seen);
    end
    return tot;
  endfunction

  // Grants whose data beats were not all seen, and W beats without an AW (end of test).
  function void end_check();
    for (int c = 0; c < 2; c++) begin
      foreach (grants[c][i]) begin
        if (grants[c][i].seen != grants[c][i].beats) begin
          error($sformatf(
                "%s grant %0d (manager %0d, cycle %0d): %0d of %0d data beats seen",
                (c == CH_R) ? "AR" : "AW",
                i,
                grants[c][i].mgr,
                grants[c][i].cycle,
                grants[c][i].seen,
                grants[c][i].beats
                ));
          break;
        end
      end
    end
    if (w_early != 0) error($sformatf("%0d W beats with no AW at the end", w_early));
  endfunction
endclass
