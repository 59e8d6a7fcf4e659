// Hickory-AXI test w_order_full: the request crossbar's W-order FIFO of a subordinate filled to
// its depth (HK_W_ORDER_DEPTH: 8 in smartnic-main, 4 in bringup-min) while another granted AW
// waits for it, the state the architecture's W-ordering rule must survive without deadlock.
// For each subordinate of the test, every manager sends writes of 4 to 16 beats there with its
// W beats right behind its AWs, while the subordinate takes W beats rarely (WREADY 5%), so that
// granted AWs pile up in the FIFO faster than their WLASTs leave it; once the W-order observer
// (hk_w_order_obs) has seen the FIFO full with an AW waiting, WREADY returns to 100% and the
// writes drain. Fails when a subordinate's FIFO never held its depth with an AW waiting, or
// when the writes do not drain (the scoreboard checks the data as everywhere).
class hk_test_w_order_full extends hk_test_base;
  int unsigned n_subs;  // subordinates visited (all in bringup-min, a synchronous and a converted
                        // one in smartnic-main, whose model runs slower)
  int unsigned n_rounds;

  function new();
    super.new("w_order_full");
    n_rounds = 2;
    max_cycles = 400_000;
    min_rd = 0;  // writes only; min_wr counts the writes the body sends
    min_wr = 0;
  endfunction

  virtual function void configure();
    env.profile_quiet();
  endfunction

  // Subordinate i of the visit list.
  function int unsigned sub_of(int unsigned i);
    if (hk_dv_cfg::num_sub <= 3) return i;
    return (i == 0) ? 4 : 0;  // smartnic-main: S4 (fabric width, synchronous), S0 (converted)
  endfunction

  virtual task body();
    int unsigned s;
    int unsigned per_mgr;
    int unsigned waited;
    bit ok;
    n_subs  = (hk_dv_cfg::num_sub <= 3) ? hk_dv_cfg::num_sub : 2;
    per_mgr = (hk_dv_cfg::max_out_wr < 6) ? hk_dv_cfg::max_out_wr : 6;
    for (int unsigned i = 0; i < n_subs; i++) begin
      s = sub_of(i);
      for (int unsigned r = 0; r < n_rounds; r++) begin
        env.sub_cfg[s].wready_pct = 5;
        for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
          for (int unsigned k = 0; k < per_mgr; k++) begin
            env.send(incr_txn(m, 1'b1, rand_addr_in_sub(s) & ~64'h3FF, urange(4, 16), rand_id(m)));
            min_wr++;
          end
        end
        // Wait for the state (at most 20,000 cycles), then let the writes drain.
        waited = 0;
        while (hk_dv_cfg::w_order_full_wait[s] == 0 && waited < 20_000) begin
          wait_cycles(10);
          waited += 10;
        end
        env.sub_cfg[s].wready_pct = 100;
        env.wait_idle_ok(50_000, ok);
        if (!ok) begin
          error($sformatf("subordinate %0d, round %0d: the writes did not drain", s, r));
          return;
        end
      end
      $display(
          "HK_INFO %s: subordinate %0d: W-order FIFO full with an AW waiting in %0d cycles, highest occupancy %0d of %0d",
          name, s, hk_dv_cfg::w_order_full_wait[s], hk_dv_cfg::w_order_max[s],
          hk_dv_cfg::w_order_depth);
      if (hk_dv_cfg::w_order_full_wait[s] == 0 ||
          hk_dv_cfg::w_order_max[s] != hk_dv_cfg::w_order_depth)
        error($sformatf(
              {
                "subordinate %0d: the W-order FIFO never held its depth %0d with another AW",
                " waiting (full-and-waiting cycles %0d, highest occupancy %0d)"
              },
              s,
              hk_dv_cfg::w_order_depth,
              hk_dv_cfg::w_order_full_wait[s],
              hk_dv_cfg::w_order_max[s]
              ));
    end
    min_beats = min_wr;
  endtask
endclass
