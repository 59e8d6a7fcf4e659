// Hickory-AXI test excl_split_race: the requirements' directed corner case "an exclusive store
// racing a normal write that a downsizer has split". The exclusive is held on a subordinate
// with the crossbar's exclusive monitor whose port is narrower than the fabric (bringup-min:
// subordinate 2, 32 bits against the 64-bit fabric), so the subordinate port's downsizer splits
// the racing write into pieces: a full-width INCR burst of more bytes than 256 narrow beats
// carry becomes at least two pieces at the subordinate. Per round: manager 0's exclusive read of
// 8 bytes at X in the burst's last quarter; then manager 1's burst over X and manager 0's
// exclusive write, sent in a random order with 0 to 700 cycles between them (the burst takes
// about 512 narrow beats at the port); then a read-back of X. The reference model predicts the
// outcome and the data exactly (the monitor clears on the burst at its order point; a failing
// exclusive write is answered by the monitor and never reaches the subordinate). The test
// reads the scoreboard's converter pieces: the burst must reach the subordinate as two pieces
// or more, and the test fails unless both outcomes are seen: an exclusive write that failed
// with a piece of the burst at the subordinate between the exclusive read and the failed
// write's answer, and one that succeeded although the burst raced it. Every eighth round is a
// control whose burst ends one byte before X: its exclusive write must succeed.
class hk_test_excl_split_race extends hk_test_exlive_base;
  int unsigned n_rounds;
  int unsigned n_ok;
  int unsigned n_fail;
  int unsigned n_fail_between;  // failed, with a piece between the read and the answer
  int unsigned n_ok_raced;  // succeeded, with the burst in flight when the write was sent
  int unsigned n_split;

  function new();
    super.new("excl_split_race");
    n_rounds   = 40;
    max_cycles = 600_000;
  endfunction

  // The scoreboard's converter record of t, a request that this test sent. The scoreboard
  // keeps the manager monitor's copy of a request, an object of its own (another uid than the
  // sent one), so the record is found by port, direction, ID, address, size and length: the
  // newest such record (the scoreboard numbers requests in their order of arrival).
  function hk_conv_orig piece_rec(hk_axi_txn t);
    hk_conv_orig best;
    best = null;
    foreach (env.sb.conv.rec_of_uid[u]) begin
      hk_conv_orig o;
      hk_axi_txn   q;
      o = env.sb.conv.rec_of_uid[u];
      if (o.r == null || o.r.mreq == null) continue;
      q = o.r.mreq;
      if (o.r.mgr != t.port || q.is_write != t.is_write || q.id != t.id) continue;
      if (q.addr != t.addr || q.len != t.len || q.size != t.size) continue;
      if (best == null || o.r.uid > best.r.uid) best = o;
    end
    return best;
  endfunction

  // Cycle of the first piece of t at the subordinate, or 0.
  function longint unsigned piece_first(hk_axi_txn t);
    hk_conv_orig o;
    o = piece_rec(t);
    if (o == null || o.pieces.size() == 0) return 0;
    return o.pieces[0].req.t_req;
  endfunction

  virtual task body();
    int s;
    int unsigned m;
    int unsigned w;
    int unsigned fb;
    int unsigned total;
    int unsigned beats;
    int unsigned off;
    bit [63:0] x;
    bit [63:0] start;
    hk_axi_txn rd;
    hk_axi_txn nw;
    hk_axi_txn ew;
    hk_axi_txn rb;
    hk_conv_orig o;
    longint unsigned t_rd;
    longint unsigned t_end;
    bit ok;
    bit miss;
    bit between;
    bit raced;
    if (!need_fabric_units()) return;
    s = monitor_sub(1'b1);
    if (s < 0) begin
      error("no subordinate with an exclusive monitor behind a downsizing port");
      return;
    end
    // Two managers at the fabric width (a manager's own converter would split the burst above
    // the monitor instead).
    m = hk_dv_cfg::num_mgr;
    w = hk_dv_cfg::num_mgr;
    for (int unsigned k = 0; k < hk_dv_cfg::num_mgr; k++) begin
      if (hk_dv_cfg::mgr_bytes(k) != hk_dv_cfg::data_w / 8) continue;
      if (m == hk_dv_cfg::num_mgr) m = k;
      else if (w == hk_dv_cfg::num_mgr) w = k;
    end
    if (w == hk_dv_cfg::num_mgr) begin
      error("fewer than two manager ports at the fabric width");
      return;
    end
    fb = hk_dv_cfg::mgr_bytes(w);
    // More bytes than 256 beats of the narrow port carry, within one 4 KB page.
    total = 512 * hk_dv_cfg::sub_port_data_w[s] / 8;
    if (total > PAGE_BYTES) total = PAGE_BYTES;
    beats = total / fb;
    if (beats > 256) beats = 256;
    total = beats * fb;
    sub_latency(s, 0, 4, 0, 4);
    for (int unsigned r = 0; r < n_rounds; r++) begin
      miss = (r % 8 == 7);
      start = rand_addr_in_sub(s) & ~64'(PAGE_BYTES - 1);
      off = (total - total / 4) + 8 * ($urandom % (total / 32));
      x = start + 64'(off);
      rd = excl_read_at(m, x, plain_id(m), 3, 1);
      send_wait(rd);
      t_rd = piece_first(rd);
      // The control round's burst ends one byte before X.
      nw   = incr_txn(w, 1'b1, start, miss ? int'((x - start) / 64'(fb)) : beats, plain_id(w));
      fill_wdata(nw, 100);
      ew = excl_write_for(rd);
      raced = 1'b0;
      if (chance(50)) begin
        env.send(nw);
        wait_cycles(urange(0, 700));
        raced = !nw.done;
        env.send(ew);
      end else begin
        env.send(ew);
        wait_cycles(urange(0, 24));
        raced = 1'b1;
        env.send(nw);
      end
      env.mgr[w].wait_done(nw, ok, 40000);
      if (!ok) error($sformatf("no response: %s", nw.sprint()));
      env.mgr[m].wait_done(ew, ok, 40000);
      if (!ok) error($sformatf("no response: %s", ew.sprint()));
      // Where the pieces landed.
      o = piece_rec(nw);
      if (o == null || o.pieces.size() < 2) begin
        error($sformatf(
              "the burst reached the subordinate as %0d piece(s), not split: %s",
              (o == null) ? 0 : o.pieces.size(),
              nw.sprint()
              ));
      end else begin
        n_split++;
      end
      t_end = piece_first(ew);
      if (t_end == 0) t_end = ew.t_rsp;  // not forwarded: answered by the monitor
      between = 1'b0;
      if (o != null && t_rd != 0) begin
        foreach (o.pieces[i])
        if (o.pieces[i].req.t_req > t_rd && o.pieces[i].req.t_req < t_end) between = 1'b1;
      end
      if (ew.bresp == hk_axi_txn::RESP_EXOKAY) begin
        n_ok++;
        if (!miss && raced) n_ok_raced++;
      end else begin
        n_fail++;
        if (!miss && between) n_fail_between++;
      end
      if (miss && ew.bresp != hk_axi_txn::RESP_EXOKAY)
        error($sformatf(
              "exclusive write failed (%s) although the burst missed its bytes: %s",
              hk_axi_txn::resp_name(
                  ew.bresp
              ),
              ew.sprint()
              ));
      rb = incr_txn(m, 1'b0, x & ~64'(hk_dv_cfg::mgr_bytes(m) - 1), 1, plain_id(m));
      send_wait(rb);
    end
    if (n_fail_between == 0)
      error("no round failed with a piece of the split burst between the exclusive read and write");
    if (n_ok_raced == 0)
      error("no round succeeded with the split burst racing the exclusive write");
  endtask

  virtual function void report();
    $display({"HK_INFO %s: %0d exclusive writes succeeded (%0d with the burst racing), %0d",
              " failed (%0d with a piece between read and write); %0d bursts split"}, name, n_ok,
               n_ok_raced, n_fail, n_fail_between, n_split);
    report_exatom();
  endfunction
endclass
