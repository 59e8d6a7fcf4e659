// Hickory-AXI testbench: configuration of a manager agent (drives a manager port of the DUT).
// Widths are the port's real widths; probabilities are in percent and are drawn once per cycle
// per channel.
class hk_axi_mgr_cfg;
  int unsigned port;  // manager port index, copied into every transaction
  int unsigned data_w = 64;  // port data width in bits, 8 to 512, a power of two
  int unsigned id_w = 4;  // AXI ID bits at the port, 1 to 16
  int unsigned addr_w = 32;  // address bits, 12 to 64
  int unsigned user_w = 0;  // AWUSER/ARUSER bits, 0 to 16

  // Outstanding transactions (address issued or being presented, response not complete).
  int unsigned max_out_wr = 8;
  int unsigned max_out_rd = 8;

  // Valid gaps: chance that a channel with something to send holds its valid low this cycle.
  int unsigned aw_gap_pct = 0;
  int unsigned w_gap_pct = 0;  // per W beat, also inside a burst
  int unsigned ar_gap_pct = 0;

  // Chance that BREADY / RREADY is high in a cycle.
  int unsigned bready_pct = 100;
  int unsigned rready_pct = 100;

  // Position of a write's W beats relative to its AW: before (W may start as soon as the write
  // is admitted, ahead of its AW), with (W starts with AWVALID) or after (W starts after the AW
  // handshake). Chances in percent; after takes the rest. W data always follows AW order.
  int unsigned w_before_pct = 20;
  int unsigned w_with_pct = 40;
  // AW paced by the data, as a bridge that forwards posted writes issues it: a write's AW is
  // presented only once every earlier write has sent its W beats or presents its last one, so
  // the next AW goes with the previous burst's last W beat. With W after its AW (both chances
  // 0) the burst's first W beat follows one cycle after its AW handshake.
  bit aw_at_last_w = 1'b0;

  // Report every completed (or aborted) transaction to the agent's done_mbx.
  bit post_done = 1'b1;

  function new(int unsigned port_index = 0);
    port = port_index;
  endfunction

  // Stops the run on a configuration the agent cannot drive.
  function void check(string name);
    if (data_w < 8 || data_w > 512 || (data_w & (data_w - 1)) != 0)
      $fatal(1, "%s: data_w %0d is not a power of two from 8 to 512", name, data_w);
    if (id_w < 1 || id_w > 16) $fatal(1, "%s: id_w %0d not in 1..16", name, id_w);
    if (addr_w < 12 || addr_w > 64) $fatal(1, "%s: addr_w %0d not in 12..64", name, addr_w);
    if (user_w > 16) $fatal(1, "%s: user_w %0d above 16", name, user_w);
    if (max_out_wr == 0 || max_out_rd == 0) $fatal(1, "%s: outstanding limit of 0", name);
    if (w_before_pct + w_with_pct > 100) $fatal(1, "%s: W position chances above 100", name);
  endfunction

  function string sprint();
    return $sformatf(
        {
          "port %0d data %0d id %0d addr %0d user %0d out %0d/%0d gaps %0d/%0d/%0d",
          " ready b %0d r %0d W before %0d with %0d AW at last W %0d"
        },
        port,
        data_w,
        id_w,
        addr_w,
        user_w,
        max_out_wr,
        max_out_rd,
        aw_gap_pct,
        w_gap_pct,
        ar_gap_pct,
        bready_pct,
        rready_pct,
        w_before_pct,
        w_with_pct,
        aw_at_last_w
    );
  endfunction
endclass
