// Hickory-AXI test width_mix: random traffic over the paths that cross a width converter (a
// manager or subordinate port whose width differs from the fabric's: the architecture
// specification, "Configurations"), mixed with traffic over the other paths. Every manager
// generates bursts legal on its own bus (sizes up to its port width, INCR of 1 to 256 beats
// within 4 KB, WRAP of 2 to 16 beats, FIXED up to 16 beats, narrow and unaligned starts,
// Modifiable and Non-modifiable AxCACHE), and a share of long full-width INCR bursts to the end
// of a page, which a downsizer must split; most requests go to the subordinates whose path from
// that manager is converted. Random backpressure, latency, reordering and interleaving, SLVERR
// and DECERR injected. The scoreboard checks the converted paths at byte level (hk_sb_conv) and
// the rest field by field. The test fails when the configuration has no converted path (there is
// nothing to check) and when none of its transactions was split while a downsizer is present.
class hk_test_width_mix extends hk_test_base;
  int unsigned n_per_mgr;
  int unsigned n_rounds;

  function new();
    super.new("width_mix");
    n_rounds   = 4;
    n_per_mgr  = (hk_dv_cfg::num_mgr > 2) ? 120 : 700;
    // About half of what the body completes in each direction, at least.
    min_rd     = hk_dv_cfg::num_mgr * n_per_mgr / 4;
    min_wr     = min_rd;
    min_beats  = min_rd + min_wr;
    max_cycles = 600_000;
  endfunction

  function bit converted(int unsigned m, int unsigned s);
    return hk_dv_cfg::mgr_port_data_w[m] != hk_dv_cfg::data_w ||
        hk_dv_cfg::sub_port_data_w[s] != hk_dv_cfg::data_w;
  endfunction

  function bit has_downsizer();
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++)
    if (hk_dv_cfg::mgr_port_data_w[m] > hk_dv_cfg::data_w) return 1'b1;
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++)
    if (hk_dv_cfg::sub_port_data_w[s] < hk_dv_cfg::data_w) return 1'b1;
    return 1'b0;
  endfunction

  // A subordinate for manager m: a converted path with 75 percent when m has one.
  function int unsigned pick_sub(int unsigned m);
    int unsigned c[$];
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) if (converted(m, s)) c.push_back(s);
    if (c.size() > 0 && chance(75)) return c[$urandom%c.size()];
    return $urandom % hk_dv_cfg::num_sub;
  endfunction

  // A full-width INCR burst from a random offset to the end of its 4 KB page.
  function hk_axi_txn long_txn(int unsigned m, bit is_write, int unsigned s);
    bit [63:0] a;
    int unsigned beats;
    a = rand_addr_in_sub(s) >> max_size(m) << max_size(m);
    beats = beats_to_page_end(a, 3'(max_size(m)));
    if (beats > 256) beats = 256;
    return incr_txn(m, is_write, a, beats, rand_id(m));
  endfunction

  virtual task body();
    int unsigned n_conv;
    int unsigned s;
    n_conv = 0;
    for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++)
      for (int unsigned ss = 0; ss < hk_dv_cfg::num_sub; ss++) if (converted(m, ss)) n_conv++;
    if (n_conv == 0) begin
      error({
            "every port of this configuration is at the fabric width: no path crosses a",
            " width converter, nothing to check"
            });
      return;
    end
    $display("HK_INFO %s: %0d of %0d manager-subordinate paths cross a width converter", name,
             n_conv, hk_dv_cfg::num_mgr * hk_dv_cfg::num_sub);
    for (int unsigned r = 0; r < n_rounds; r++) begin
      env.profile_random(urange(10, 80));
      env.sub_errors(urange(0, 4), urange(0, 2));
      env.b_codes(20, 40);
      for (int unsigned m = 0; m < hk_dv_cfg::num_mgr; m++) begin
        for (int unsigned i = 0; i < n_per_mgr / n_rounds; i++) begin
          s = pick_sub(m);
          if (chance(12)) env.send(long_txn(m, chance(50), s));
          else if (chance(2)) env.send(rand_txn_at(m, chance(50), rand_unmapped_addr()));
          else env.send(rand_txn_to(m, chance(50), s));
        end
      end
      env.wait_idle(drain_cycles);
    end
    if (env.sb.conv.n_orig == 0) error("no transaction crossed a width converter");
    if (has_downsizer() && env.sb.conv.n_multi == 0)
      error("a downsizer is on some path, but no transaction was split into pieces");
  endtask
endclass
