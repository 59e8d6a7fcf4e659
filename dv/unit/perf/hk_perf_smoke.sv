// Hickory-AXI performance-monitor smoke check (the unit's own, not its verification): random
// observation signals in every cycle, four groups programmed over the register bus (manager
// read without filter and with a histogram, subordinate write with an AxQOS filter, manager
// read with an ID filter, a group bound to a port that does not exist), a counter preloaded
// to overflow; the class counts every condition itself from the unit page's tables, cycle by
// cycle in the counting window given by its own rb_req cycles, then takes a snapshot, reads
// every register and compares. Then overflow phases, each against the same cycle count: the
// 48-bit latency sum saturating with a snapshot in the cycle after the overflowing event,
// FREEZE_ON_OVF with the sum's overflow (counting stops four cycles after the event), and
// saturated counters and ELAPSED that a W1C of their flags does not make overflow again (unit
// page, "Counters, width and overflow"). Signals are driven and sampled at the falling edge.
class hk_perf_smoke;
  localparam int NM = 2;
  localparam int NS = 3;
  localparam int G = 4;
  localparam int NC = 30;
  virtual hk_perf_if vif;
  int n_err = 0;
  int unsigned cyc = 0;
  bit running = 0;
  int unsigned elapsed = 0;
  int n_irq = 0;
  // Group configuration (model) and expected counters.
  bit en[G];
  bit dir[G];
  bit sub[G];
  int port[G];
  int mode[G];
  int id_lo[G], id_hi[G], q_lo[G], q_hi[G];
  bit [31:0] a_base[G], a_limit[G];
  int bin_w[G], bin_base[G];
  bit [31:0] cnt[G][NC];
  longint unsigned lsum[G];
  int lmin[G], lmax[G];
  bit [NC-1:0] ovf[G];
  // Overflow behaviour (PERF_CTRL) and state: saturated flags, the freeze by an overflow.
  bit sat_mode = 0;
  bit freeze_on_ovf = 0;
  bit frozen = 0;
  longint freeze_from = -1;  // first cycle not counted after an overflow (-1: none)
  bit cyc_ovf;  // an overflow in this cycle's update
  bit lsum_ovf_now;  // the latency sum overflowed in this cycle's update
  int n_rises = 0;  // flags that went from 0 to 1
  bit [NC-1:0] satf[G];
  bit lsat[G];
  bit elapsed_ovf = 0;
  bit elapsed_sat = 0;
  // Snapshot copies, taken at the SNAPSHOT write's cycle.
  bit [31:0] snap_cnt[G][NC];
  longint unsigned snap_lsum[G];
  int snap_lmin[G], snap_lmax[G];
  int unsigned snap_elapsed;

  function new(virtual hk_perf_if vif);
    this.vif = vif;
    foreach (en[g]) begin
      en[g] = 0;
      dir[g] = 0;
      sub[g] = 0;
      port[g] = 0;
      mode[g] = 0;
      id_lo[g] = 0;
      id_hi[g] = 16'hFFFF;
      q_lo[g] = 0;
      q_hi[g] = 15;
      a_base[g] = 0;
      a_limit[g] = 32'hFFFF_FFFF;
      bin_w[g] = 8;
      bin_base[g] = 0;
      lsum[g] = 0;
      lmin[g] = 16'hFFFF;
      lmax[g] = 0;
      ovf[g] = '0;
      satf[g] = '0;
      lsat[g] = 0;
      foreach (cnt[g][k]) cnt[g][k] = 0;
    end
  endfunction

  function void error(string s);
    n_err++;
    $display("HK_PERF_ERROR cycle %0d: %s", cyc, s);
  endfunction

  function bit b(logic v);
    return (v === 1'b1);
  endfunction

  // Random observation signals for this cycle.
  function void drive_random();
    vif.m_ar_valid = $urandom;
    vif.m_ar_ready = $urandom;
    vif.m_r_valid = $urandom;
    vif.m_r_ready = $urandom;
    vif.m_aw_valid = $urandom;
    vif.m_aw_ready = $urandom;
    vif.m_w_valid = $urandom;
    vif.m_w_ready = $urandom;
    vif.m_ar_req = $urandom;
    vif.m_aw_req = $urandom;
    vif.m_ar_id = $urandom;
    vif.m_aw_id = $urandom;
    vif.m_r_id = $urandom;
    vif.m_b_id = $urandom;
    vif.m_ar_qos = $urandom;
    vif.m_aw_qos = $urandom;
    vif.m_ar_addr = {$urandom, $urandom};
    vif.m_aw_addr = {$urandom, $urandom};
    vif.m_ar_len = $urandom;
    vif.m_aw_len = $urandom;
    vif.m_rd_stall_full = $urandom;
    vif.m_rd_stall_dest = $urandom;
    vif.m_rd_stall_space = $urandom;
    vif.m_wr_stall_full = $urandom;
    vif.m_rd_qos_stall = $urandom;
    vif.m_wr_qos_stall = $urandom;
    vif.m_lat_rd_valid = $urandom;
    vif.m_lat_wr_valid = $urandom;
    vif.m_lat_rd_cycles = {16'($urandom % 64), 16'($urandom % 64)};
    vif.m_lat_wr_cycles = {16'($urandom % 64), 16'($urandom % 64)};
    vif.s_ar_valid = $urandom;
    vif.s_ar_ready = $urandom;
    vif.s_r_valid = $urandom;
    vif.s_r_ready = $urandom;
    vif.s_aw_valid = $urandom;
    vif.s_aw_ready = $urandom;
    vif.s_w_valid = $urandom;
    vif.s_w_ready = $urandom;
    vif.s_ar_drain = $urandom;
    vif.s_aw_drain = $urandom;
    vif.s_ar_id = $urandom;
    vif.s_aw_id = $urandom;
    vif.s_ar_qos = $urandom;
    vif.s_aw_qos = $urandom;
    vif.s_ar_addr = {$urandom, $urandom, $urandom};
    vif.s_aw_addr = {$urandom, $urandom, $urandom};
    vif.s_ar_len = $urandom;
    vif.s_aw_len = $urandom;
    vif.arb_req = $urandom;
    vif.arb_take = $urandom;
    vif.arb_owner = $urandom;
    vif.arb_lvl1 = $urandom;
    vif.arb_reserved = $urandom;
    vif.w_order_wait = $urandom;
  endfunction

  // Conditions of source (sub, p, d) in this cycle, from the unit page's table.
  typedef struct {
    bit beat, req, addr_v, data_v, lost, worder, remap, rob, qos, fw;
    bit own_used, own_unu, other, txn, lat;
    int id, q, len, lat_c, lid;
    bit [31:0] addr;
  } cond_t;

  function cond_t cond(bit s, int p, bit d);
    cond_t c;
    int ch;
    c = '{default: 0};
    if (!s) begin
      if (p >= NM) return c;
      c.beat = d ? (vif.m_w_valid[p] & vif.m_w_ready[p]) : (vif.m_r_valid[p] & vif.m_r_ready[p]);
      c.req = d ? vif.m_aw_req[p] : vif.m_ar_req[p];
      c.addr_v = d ? (vif.m_aw_valid[p] & !vif.m_aw_ready[p]) : (vif.m_ar_valid[p] & !vif.m_ar_ready[p]);
      c.data_v = d ? (vif.m_w_valid[p] & !vif.m_w_ready[p]) : (vif.m_r_valid[p] & !vif.m_r_ready[p]);
      for (int t = 0; t < NS; t++) begin
        bit others;
        ch = 2 * t + (d ? 0 : 1);
        others = 0;
        for (int k = 0; k < NM; k++) if (k != p) others |= vif.arb_take[ch*NM+k];
        c.lost |= vif.arb_req[ch*NM+p] & others;
        c.own_used |= vif.arb_take[ch*NM+p] & vif.arb_lvl1[ch];
        c.own_unu |= vif.arb_owner[ch*NM+p] & !vif.arb_req[ch*NM+p];
        c.other |= vif.arb_owner[ch*NM+p] & others & !vif.arb_lvl1[ch];
        if (d) c.worder |= vif.w_order_wait[t*NM+p];
      end
      c.remap = d ? vif.m_wr_stall_full[p] : vif.m_rd_stall_full[p];
      c.rob = d ? 0 : (vif.m_rd_stall_dest[p] | vif.m_rd_stall_space[p]);
      c.qos = d ? vif.m_wr_qos_stall[p] : vif.m_rd_qos_stall[p];
      c.txn = d ? (vif.m_aw_valid[p] & vif.m_aw_ready[p]) : (vif.m_ar_valid[p] & vif.m_ar_ready[p]);
      c.id = d ? vif.m_aw_id[p*4+:4] : vif.m_ar_id[p*4+:4];
      c.q = d ? vif.m_aw_qos[p*4+:4] : vif.m_ar_qos[p*4+:4];
      c.addr = d ? vif.m_aw_addr[p*32+:32] : vif.m_ar_addr[p*32+:32];
      c.len = d ? vif.m_aw_len[p*8+:8] : vif.m_ar_len[p*8+:8];
      c.lat = d ? vif.m_lat_wr_valid[p] : vif.m_lat_rd_valid[p];
      c.lat_c = d ? vif.m_lat_wr_cycles[p*16+:16] : vif.m_lat_rd_cycles[p*16+:16];
      c.lid = d ? vif.m_b_id[p*4+:4] : vif.m_r_id[p*4+:4];
    end else begin
      bit any_take, any_wait, owner_req;
      if (p >= NS) return c;
      ch = 2 * p + (d ? 0 : 1);
      c.beat = d ? (vif.s_w_valid[p] & vif.s_w_ready[p]) : (vif.s_r_valid[p] & vif.s_r_ready[p]);
      c.addr_v = d ? (vif.s_aw_valid[p] & !vif.s_aw_ready[p]) : (vif.s_ar_valid[p] & !vif.s_ar_ready[p]);
      c.data_v = d ? (vif.s_w_valid[p] & !vif.s_w_ready[p]) : (vif.s_r_valid[p] & !vif.s_r_ready[p]);
      any_take = 0;
      any_wait = 0;
      owner_req = 0;
      for (int k = 0; k < NM; k++) begin
        c.req |= vif.arb_req[ch*NM+k];
        any_take |= vif.arb_take[ch*NM+k];
        any_wait |= vif.arb_req[ch*NM+k] & !vif.arb_take[ch*NM+k];
        owner_req |= vif.arb_req[ch*NM+k] & vif.arb_owner[ch*NM+k];
        if (d) c.worder |= vif.w_order_wait[p*NM+k];
      end
      c.lost = any_take & any_wait;
      c.own_used = any_take & vif.arb_lvl1[ch];
      c.own_unu = vif.arb_reserved[ch] & !owner_req;
      c.other = any_take & !vif.arb_lvl1[ch] & vif.arb_reserved[ch];
      c.fw = d ? vif.s_aw_drain[p] : vif.s_ar_drain[p];
      c.txn = d ? (vif.s_aw_valid[p] & vif.s_aw_ready[p]) : (vif.s_ar_valid[p] & vif.s_ar_ready[p]);
      c.id = d ? vif.s_aw_id[p*4+:4] : vif.s_ar_id[p*4+:4];
      c.q = d ? vif.s_aw_qos[p*4+:4] : vif.s_ar_qos[p*4+:4];
      c.addr = d ? vif.s_aw_addr[p*32+:32] : vif.s_ar_addr[p*32+:32];
      c.len = d ? vif.s_aw_len[p*8+:8] : vif.s_ar_len[p*8+:8];
    end
    return c;
  endfunction

  // An increment that passes all ones is an overflow; with SAT the counter then stays at all
  // ones and is not passed again until a clear or a load.
  function void inc(int g, int k, int unsigned by = 1);
    bit [32:0] s;
    if (satf[g][k]) return;
    s = {1'b0, cnt[g][k]} + by;
    if (s[32]) begin
      if (!ovf[g][k]) n_rises++;
      ovf[g][k] = 1;
      cyc_ovf   = 1;
      if (sat_mode) begin
        s[31:0] = 32'hFFFF_FFFF;
        satf[g][k] = 1;
      end
    end
    cnt[g][k] = s[31:0];
  endfunction

  function void add_lat(int g, int l);
    if (lsat[g]) return;
    lsum[g] += longint'(l);
    if (lsum[g] >= (64'd1 << 48)) begin
      if (!ovf[g][17]) n_rises++;
      ovf[g][17] = 1;
      cyc_ovf = 1;
      lsum_ovf_now = 1;
      if (sat_mode) begin
        lsum[g] = (64'd1 << 48) - 1;
        lsat[g] = 1;
      end else lsum[g] -= (64'd1 << 48);
    end
  endfunction

  // Count the events of this cycle.
  function void model_cycle();
    cyc_ovf = 0;
    lsum_ovf_now = 0;
    if (freeze_from >= 0 && longint'(cyc) >= freeze_from) begin
      frozen = 1;
      freeze_from = -1;
    end
    if (!running || frozen) return;
    if (!elapsed_sat) begin
      if (elapsed == 32'hFFFF_FFFF) begin
        if (!elapsed_ovf) n_rises++;
        elapsed_ovf = 1;
        cyc_ovf = 1;
        if (sat_mode) elapsed_sat = 1;
        else elapsed = 0;
      end else elapsed++;
    end
    for (int g = 0; g < G; g++) begin
      cond_t c;
      bit m;
      if (!en[g]) continue;
      c = cond(sub[g], port[g], dir[g]);
      if (c.beat) inc(g, 2);
      else if (c.req) inc(g, 1);
      else inc(g, 0);
      case (mode[g])
        1: m = (c.id >= id_lo[g]) && (c.id <= id_hi[g]);
        2: m = (c.q >= q_lo[g]) && (c.q <= q_hi[g]);
        3: m = (c.addr >= a_base[g]) && (c.addr <= a_limit[g]);
        default: m = 1;
      endcase
      if (c.txn && m) begin
        inc(g, 3);
        inc(g, 4, c.len + 1);
      end
      if (c.addr_v) inc(g, 5);
      if (c.data_v) inc(g, 6);
      if (c.lost) inc(g, 7);
      if (c.worder) inc(g, 8);
      if (c.remap) inc(g, 9);
      if (c.rob) inc(g, 10);
      if (c.qos) inc(g, 11);
      if (c.fw) inc(g, 12);
      if (c.own_used) inc(g, 13);
      if (c.own_unu) inc(g, 14);
      if (c.other) inc(g, 15);
      if (c.lat && (mode[g] != 1 || (c.lid >= id_lo[g] && c.lid <= id_hi[g]))) begin
        int bin;
        inc(g, 16);
        add_lat(g, c.lat_c);
        if (c.lat_c < lmin[g]) lmin[g] = c.lat_c;
        if (c.lat_c > lmax[g]) lmax[g] = c.lat_c;
        if (c.lat_c < bin_base[g]) bin = 0;
        else if (c.lat_c >= bin_base[g] + 8 * bin_w[g]) bin = 9;
        else bin = 1 + (c.lat_c - bin_base[g]) / bin_w[g];
        inc(g, 20 + bin);
      end
    end
    // FREEZE_ON_OVF: the events of cycles t to t + 3 are counted, those of t + 4 on are not.
    if (cyc_ovf && freeze_on_ovf && freeze_from < 0) freeze_from = longint'(cyc) + 4;
  endfunction

  // One cycle: sample this cycle's outputs, drive its inputs, count it.
  task step(bit random = 1);
    @(negedge vif.clk);
    cyc++;
    vif.time_v = cyc;
    if (b(vif.irq)) n_irq++;
    if (random) drive_random();
    model_cycle();
  endtask

  // Register-bus access in cycle T (the cycle of the rb_req pulse); returns data and error.
  task access (bit wr, bit [15:0] a, bit [31:0] d, output bit [31:0] rd, output bit err,
               input bit [3:0] strb = 4'hF);
    int n;
    @(negedge vif.clk);
    cyc++;
    vif.time_v = cyc;
    if (b(vif.irq)) n_irq++;
    drive_random();
    vif.rb_req   = 1;
    vif.rb_write = wr;
    vif.rb_addr  = a;
    vif.rb_wdata = d;
    vif.rb_strb  = strb;
    if (wr) model_write(a, d);
    model_cycle();
    step();
    vif.rb_req = 0;
    n = 0;
    while (!b(
        vif.rb_ack
    )) begin
      step();
      if (++n > 8) begin
        error($sformatf("no acknowledge for 0x%04h", a));
        break;
      end
    end
    rd  = vif.rb_rdata;
    err = b(vif.rb_err);
    if (n != 2) error($sformatf("acknowledge of 0x%04h %0d cycles after the request", a, n + 1));
  endtask

  // Model of the register writes that matter for the counts (applied in cycle T).
  function void model_write(bit [15:0] a, bit [31:0] d);
    int g;
    if (a == 16'h3000) begin
      running = d[0];
      frozen = d[1];
      sat_mode = d[2];
      freeze_on_ovf = d[3];
    end
    if (a == 16'h3004 && d[0]) begin
      snap_cnt = cnt;
      snap_lsum = lsum;
      snap_lmin = lmin;
      snap_lmax = lmax;
      snap_elapsed = elapsed;
    end
    if (a == 16'h3004 && d[1]) begin
      foreach (cnt[g2]) begin
        foreach (cnt[g2][k]) cnt[g2][k] = 0;
        lsum[g2] = 0;
        lmin[g2] = 16'hFFFF;
        lmax[g2] = 0;
        ovf[g2]  = '0;
        satf[g2] = '0;
        lsat[g2] = 0;
      end
      elapsed = 0;
      elapsed_ovf = 0;
      elapsed_sat = 0;
    end
    if (a == 16'h3008 && d[2]) elapsed_ovf = 0;
    if (a == 16'h3014) begin
      elapsed = d;
      elapsed_sat = 0;
    end
    if (a[15:12] == 2 && a[11:8] < G) begin
      g = a[11:8];
      case (a[7:0])
        8'h00: begin
          en[g]   = d[0];
          dir[g]  = d[1];
          sub[g]  = d[2];
          port[g] = d[6:4];
          mode[g] = d[9:8];
        end
        8'h10: begin
          id_lo[g] = d[15:0];
          id_hi[g] = d[31:16];
        end
        8'h14: begin
          q_lo[g] = d[3:0];
          q_hi[g] = d[11:8];
        end
        8'h18: a_base[g] = d;
        8'h20: a_limit[g] = d;
        8'h28: begin
          bin_w[g] = d[15:0];
          bin_base[g] = d[31:16];
        end
        8'h08: ovf[g] = ovf[g] & ~d[NC-1:0];
        8'h84: begin
          lsum[g] = {lsum[g][63:32], d};
          lsat[g] = 0;
        end
        8'h88: begin
          lsum[g] = {16'd0, d[15:0], lsum[g][31:0]};
          lsat[g] = 0;
        end
        8'h8C: begin
          lmin[g] = d[15:0];
          lmax[g] = d[31:16];
        end
        default: begin
          if (a[7:0] >= 8'h40 && a[7:0] < 8'hB8) begin
            cnt[g][(a[7:0]-8'h40)/4]  = d;
            satf[g][(a[7:0]-8'h40)/4] = 0;
          end
        end
      endcase
    end
  endfunction

  task wr(bit [15:0] a, bit [31:0] d);
    bit [31:0] rd;
    bit err;
    access (1, a, d, rd, err);
    if (err) error($sformatf("write 0x%04h: PSLVERR", a));
  endtask

  task check(bit [15:0] a, bit [31:0] exp, string what);
    bit [31:0] rd;
    bit err;
    access (0, a, 0, rd, err);
    if (err) error($sformatf("read 0x%04h (%s): PSLVERR", a, what));
    else if (rd !== exp)
      error($sformatf("%s (0x%04h) = 0x%08h, expected 0x%08h", what, a, rd, exp));
  endtask

  task check_err(bit wr_, bit [15:0] a);
    bit [31:0] rd;
    bit err;
    access (wr_, a, 32'h1234_5678, rd, err);
    if (!err) error($sformatf("access to 0x%04h: no PSLVERR", a));
    if (rd != 0) error($sformatf("access to 0x%04h: read data 0x%08h with PSLVERR", a, rd));
  endtask

  // The snapshot copies against the model's copies of the SNAPSHOT write's cycle; the flags
  // live (read while stopped).
  task check_snap(string what);
    for (int g = 0; g < G; g++) begin
      for (int k = 0; k < NC; k++) begin
        bit [31:0] e;
        if (k == 17) e = snap_lsum[g][31:0];
        else if (k == 18) e = {16'd0, snap_lsum[g][47:32]};
        else if (k == 19) e = {16'(snap_lmax[g]), 16'(snap_lmin[g])};
        else e = snap_cnt[g][k];
        check(16'h2000 + 16'(g * 256) + 16'h40 + 16'(4 * k), e, $sformatf(
              "%s: group %0d counter %0d", what, g, k));
      end
      check(16'h2008 + 16'(g * 256), {2'b00, ovf[g]}, $sformatf("%s: group %0d GRP_OVF", what, g));
    end
    check(16'h3014, snap_elapsed, $sformatf("%s: ELAPSED", what));
  endtask

  // Stopped and cleared, then PERF_CTRL = ctrl (RUN 0) and the latency sum of group 0 loaded
  // to 2**48 - 256.
  task prepare_sum(bit [31:0] ctrl);
    wr(16'h3000, 32'h0);
    wr(16'h3004, 32'h2);  // CLEAR
    wr(16'h3000, ctrl);
    wr(16'h2084, 32'hFFFF_FF00);
    wr(16'h2088, 32'h0000_FFFF);
  endtask

  // SAT: the sum saturates; a SNAPSHOT whose request cycle is the one after the overflowing
  // latency event copies all ones.
  task phase_sum_sat();
    int n;
    prepare_sum(32'h4);
    wr(16'h3000, 32'h5);  // RUN, SAT
    n = 0;
    do begin
      step();
      n++;
    end while (!lsum_ovf_now && n < 2000);
    if (!lsum_ovf_now) error("sum phase: the latency sum did not overflow (test premise)");
    wr(16'h3004, 32'h1);  // SNAPSHOT, requested in the cycle after the overflowing event
    wr(16'h3000, 32'h4);  // stop
    repeat (6) step();
    check_snap("sum saturated, snapshot after the overflow");
  endtask

  // FREEZE_ON_OVF with the sum's overflow in wrap mode: counting stops four cycles after the
  // overflowing event, as for every counter.
  task phase_freeze_sum();
    int n;
    prepare_sum(32'h8);
    wr(16'h3000, 32'h9);  // RUN, FREEZE_ON_OVF
    n = 0;
    do begin
      step();
      n++;
    end while (!frozen && n < 2000);
    if (!frozen) error("freeze phase: no freeze by the latency sum's overflow (test premise)");
    repeat (10) step();
    wr(16'h3004, 32'h1);  // SNAPSHOT
    wr(16'h3000, 32'h0);  // stop
    repeat (6) step();
    check_snap("freeze on the latency sum's overflow");
  endtask

  // SAT: group 0's cycle counters and ELAPSED loaded to all ones saturate at their next count;
  // after a W1C of their flags they stay saturated without a further overflow (no flag, no
  // interrupt).
  task phase_sat_once();
    int irq0;
    int rises0;
    wr(16'h3000, 32'h0);
    wr(16'h3004, 32'h2);  // CLEAR
    wr(16'h3000, 32'h4);  // SAT, stopped
    for (int k = 0; k < 3; k++) wr(16'h2040 + 16'(4 * k), 32'hFFFF_FFFF);
    wr(16'h3014, 32'hFFFF_FFFF);  // ELAPSED
    wr(16'h3000, 32'h5);  // RUN, SAT
    repeat (200) step();
    if (satf[0][2:0] != 3'b111 || !elapsed_sat)
      error("saturate phase: a cycle counter or ELAPSED did not saturate (test premise)");
    wr(16'h2008, 32'hFFFF_FFFF);  // GRP_OVF of group 0: W1C
    wr(16'h3008, 32'h0000_0004);  // ELAPSED_OVF: W1C
    irq0   = n_irq;
    rises0 = n_rises;
    repeat (200) step();
    wr(16'h3000, 32'h4);  // stop
    repeat (6) step();
    check(16'h2008, {2'b00, ovf[0]}, "saturated counters after a W1C: group 0 GRP_OVF");
    check(16'h3008, {29'd0, elapsed_ovf, 2'b00}, "saturated ELAPSED after a W1C: PERF_STATUS");
    if (n_rises == rises0 && n_irq != irq0)
      error($sformatf("saturated counters after a W1C: %0d HK_IRQ_PERF pulses", n_irq - irq0));
    wr(16'h3004, 32'h1);  // SNAPSHOT
    check_snap("saturated counters");
  endtask

  task run();
    vif.rst_n  = 0;
    vif.rb_req = 0;
    vif.time_v = 0;
    drive_random();
    repeat (5) @(negedge vif.clk);
    vif.rst_n = 1;
    repeat (3) step();
    // Groups: 0 manager 0 read, histogram base 2 width 4; 1 subordinate 1 write, AxQOS 4..9;
    // 2 manager 1 read, ID 2..5; 3 manager port 5 (does not exist).
    wr(16'h2028, 32'h0002_0004);
    wr(16'h2000, 32'h0000_0001);
    wr(16'h2114, 32'h0000_0904);
    wr(16'h2100, 32'h0000_0207);
    wr(16'h2210, 32'h0005_0002);
    wr(16'h2200, 32'h0000_0111);
    wr(16'h2300, 32'h0000_0051);
    // Counter loads: CYC_XFER of group 0 close to wrapping.
    wr(16'h2048, 32'hFFFF_FFC0);
    wr(16'h3004, 32'h0000_0002);  // CLEAR: model below
    foreach (cnt[g]) begin
      foreach (cnt[g][k]) cnt[g][k] = 0;
      lsum[g] = 0;
      lmin[g] = 16'hFFFF;
      lmax[g] = 0;
      ovf[g]  = '0;
    end
    elapsed = 0;
    wr(16'h2048, 32'hFFFF_FFC0);
    wr(16'h3000, 32'h0000_0001);  // RUN
    repeat (3000) step();
    wr(16'h3000, 32'h0000_0000);  // stop
    repeat (6) step();
    wr(16'h3004, 32'h0000_0001);  // SNAPSHOT
    for (int g = 0; g < G; g++) begin
      for (int k = 0; k < NC; k++) begin
        bit [31:0] e;
        if (k == 17) e = lsum[g][31:0];
        else if (k == 18) e = {16'd0, lsum[g][47:32]};
        else if (k == 19) e = {16'(lmax[g]), 16'(lmin[g])};
        else e = cnt[g][k];
        check(16'h2000 + 16'(g * 256) + 16'h40 + 16'(4 * k), e, $sformatf(
              "group %0d counter %0d", g, k));
      end
      check(16'h2008 + 16'(g * 256), {2'b00, ovf[g]}, $sformatf("group %0d GRP_OVF", g));
    end
    check(16'h3014, elapsed, "ELAPSED");
    check(16'h2304, 32'h1, "group 3 GRP_STATUS (bad port)");
    check_err(0, 16'h200C);
    check_err(0, 16'h2400);
    check_err(1, 16'h2400);
    check_err(0, 16'h30FC);
    check_err(0, 16'h20B8);
    check(16'h3010, 32'h0020_0804, "PERF_INFO");
    if (n_irq < 1) error("no HK_IRQ_PERF pulse for the overflow of group 0 CYC_XFER");
    phase_sum_sat();
    phase_freeze_sum();
    phase_sat_once();
    $display("HK_RESULT perf_smoke cycles %0d elapsed %0d irq pulses %0d", cyc, elapsed, n_irq);
    for (int g = 0; g < G; g++)
      $display(
          "HK_RESULT group %0d idle %0d arb %0d xfer %0d txns %0d lat %0d sum %0d",
          g,
          cnt[g][0],
          cnt[g][1],
          cnt[g][2],
          cnt[g][3],
          cnt[g][16],
          lsum[g]
      );
  endtask
endclass
