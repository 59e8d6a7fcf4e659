// Hickory-AXI test excl_fail_intervening: an exclusive write must fail after an intervening
// write to its bytes (AMBA AXI protocol specification, "Exclusive accesses"). Per subordinate
// and round: a manager reads a bus word exclusively; another manager (or, every other round,
// the same manager with another ID) writes the word; the exclusive write of the same address,
// size, length and ID follows. Checks, besides the scoreboard's: the exclusive write gets OKAY
// and is not performed (a read-back shows the intervening write's bytes). Where the crossbar's
// monitor serves the subordinate, a control pair without an intervening write must get EXOKAY
// on the read and the write, and the read-back shows the exclusive write's bytes. Subordinates
// with native exclusives answer by their own monitor (matched on the AXI ID at the port): there
// the control pair is left to the model. Without the crossbar's monitor in the top level only
// subordinates with native exclusives are tested (the others would perform the write).
// Subordinates without exclusive support (HK_SUB_EXCL_NONE) are skipped: no monitor, OKAY.
class hk_test_excl_fail_intervening extends hk_test_exatom_base;
  int unsigned n_rounds;

  function new();
    super.new("excl_fail_intervening");
    n_rounds   = 4;
    max_cycles = 200_000;
  endfunction

  task check_bytes(hk_axi_txn rb, hk_axi_txn w, bit [63:0] lo, int unsigned n, string what);
    for (int unsigned i = 0; i < n; i++) begin
      int v;
      v = wbyte_of(w, lo + 64'(i));
      if (v >= 0 && byte_of(rb, lo + 64'(i)) != 8'(v)) begin
        error($sformatf(
              "%s: byte 0x%0h reads 0x%02h, expected 0x%02h (%s)",
              what,
              lo + 64'(i),
              byte_of(
                  rb, lo + 64'(i)
              ),
              8'(v),
              w.sprint()
              ));
        return;
      end
    end
  endtask

  task round(int unsigned s, int unsigned r);
    int unsigned m;
    int unsigned o;
    bit [15:0] id;
    hk_axi_txn rd;
    hk_axi_txn iw;
    hk_axi_txn wr;
    hk_axi_txn rb;
    bit fab;
    m   = r % hk_dv_cfg::num_mgr;
    o   = (r % 2 == 0) ? (m + 1) % hk_dv_cfg::num_mgr : m;
    fab = !hk_dv_cfg::sub_native_excl[s];
    id  = plain_id(m);
    rd  = excl_read_at(m, rand_addr_in_sub(s), id, max_size(m), 1);
    send_wait(rd);
    if (fab)
      foreach (rd.rresp[b])
        if (rd.rresp[b] != hk_axi_txn::RESP_EXOKAY)
          error($sformatf(
                "exclusive read answered %s, expected EXOKAY: %s",
                hk_axi_txn::resp_name(
                    rd.rresp[b]
                ),
                rd.sprint()
                ));
    iw = plain_write(o, rd.addr);
    if (o == m) while (iw.id == id) iw.id = plain_id(m);
    send_wait(iw);
    wr = excl_write_for(rd);
    send_wait(wr);
    if (wr.bresp != hk_axi_txn::RESP_OKAY)
      error($sformatf(
            "exclusive write after an intervening write answered %s, expected OKAY: %s",
            hk_axi_txn::resp_name(
                wr.bresp
            ),
            wr.sprint()
            ));
    rb = incr_txn(m, 1'b0, rd.addr, 1, plain_id(m));
    send_wait(rb);
    check_bytes(rb, iw, rd.addr, rd.num_bytes(), "read-back after the failed exclusive write");
    if (!fab) return;
    // Control: no intervening write.
    rd = excl_read_at(m, rd.addr, id, max_size(m), 1);
    send_wait(rd);
    wr = excl_write_for(rd);
    send_wait(wr);
    if (wr.bresp != hk_axi_txn::RESP_EXOKAY)
      error($sformatf(
            "exclusive write without an intervening write answered %s, expected EXOKAY: %s",
            hk_axi_txn::resp_name(
                wr.bresp
            ),
            wr.sprint()
            ));
    rb = incr_txn(m, 1'b0, rd.addr, 1, plain_id(m));
    send_wait(rb);
    check_bytes(rb, wr, rd.addr, rd.num_bytes(), "read-back after the exclusive write");
  endtask

  virtual task body();
    env.profile_random(30);
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) begin
      if (!hk_dv_cfg::sub_native_excl[s] && !hk_dv_cfg::fabric_exatom) begin
        $display(
            {"HK_INFO %s: subordinate %0d skipped: no native exclusives and no exclusive monitor",
             " in the top level"}, name, s);
        continue;
      end
      if (hk_dv_cfg::sub_excl_none[s]) begin
        $display({"HK_INFO %s: subordinate %0d skipped: it does not support exclusives (an",
                  " exclusive gets OKAY)"}, name, s);
        continue;
      end
      for (int unsigned r = 0; r < n_rounds; r++) round(s, r);
    end
  endtask

  virtual function void report();
    report_exatom();
  endfunction
endclass
