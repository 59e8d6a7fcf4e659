// Hickory-AXI testbench: configuration of a subordinate agent (serves a subordinate port of the
// DUT from an hk_mem_model). Widths are the port's real widths; probabilities are in percent
// and are drawn once per cycle per channel; latencies are in cycles.
class hk_axi_sub_cfg;
  int unsigned port;  // subordinate port index, copied into every observed transaction
  int unsigned data_w = 64;  // port data width in bits, 8 to 512, a power of two
  int unsigned id_w = 4;  // AXI ID bits at the port, 1 to 16
  int unsigned addr_w = 32;  // address bits, 12 to 64
  int unsigned user_w = 0;  // AWUSER/ARUSER bits, 0 to 16

  // Chance that AWREADY / WREADY / ARREADY is high in a cycle.
  int unsigned awready_pct = 100;
  int unsigned wready_pct = 100;
  int unsigned arready_pct = 100;
  // WREADY only while an accepted AW still needs W beats (as the crossbar itself does);
  // otherwise up to w_hold_max beats are accepted ahead of their AW and held.
  bit w_wait_aw = 1'b0;
  int unsigned w_hold_max = 256;
  // Transactions accepted and not yet answered; AWREADY / ARREADY stay low at the limit.
  int unsigned max_out_wr = 256;
  int unsigned max_out_rd = 256;

  // Response latency, drawn per transaction: B from the later of the AW and the last W beat,
  // the first R beat from the AR handshake. 0 presents the response in the next cycle.
  int unsigned b_lat_min = 0;
  int unsigned b_lat_max = 0;
  int unsigned r_lat_min = 0;
  int unsigned r_lat_max = 0;
  // Chance that a channel with a response ready holds BVALID / RVALID low this cycle.
  int unsigned b_gap_pct = 0;
  int unsigned r_gap_pct = 0;
  // Responses leave out of order across IDs (a random ready one first), never within an ID.
  // With reorder = 0 the oldest ready response goes first and R bursts do not interleave.
  bit reorder = 1'b1;
  // Chance, per R beat, of switching to another ready burst of a different ID (interleaving at
  // beat granularity).
  int unsigned r_interleave_pct = 30;

  // Hold: while set, no B response and no R beat is presented (a subordinate that stops
  // answering); a response already presented stays valid until its handshake (AMBA AXI), and
  // AW, W and AR are still accepted. Clearing it lets the held responses go.
  bit hold_rsp = 1'b0;

  // Error injection per transaction: chance of SLVERR, and of DECERR. A write with an injected
  // error is still applied to memory; a read with one still returns memory data.
  int unsigned slverr_pct = 0;
  int unsigned decerr_pct = 0;
  // Further SLVERR chance for one direction only (reads, writes), added to slverr_pct.
  int unsigned slverr_rd_pct = 0;
  int unsigned slverr_wr_pct = 0;

  // Exclusive accesses and atomics (see hk_axi_sub_exatom). native_excl: the subordinate keeps
  // its own exclusive monitor (EXOKAY / OKAY); native_atomic: it executes AWATOP itself.
  // no_excl / no_atomic: the port must never receive AxLOCK = 1 / AWATOP != 0 (the crossbar's
  // exclusive monitor and atomic engine stand in front of it); receiving one is an error.
  // Without either flag an exclusive is served as a normal access with OKAY (AMBA AXI: a
  // subordinate without exclusive support) and an atomic as a normal write.
  bit native_excl = 1'b0;
  bit native_atomic = 1'b0;
  bit no_excl = 1'b0;
  bit no_atomic = 1'b0;

  function new(int unsigned port_index = 0);
    port = port_index;
  endfunction

  // Stops the run on a configuration the agent cannot serve.
  function void check(string name);
    if (data_w < 8 || data_w > 512 || (data_w & (data_w - 1)) != 0)
      $fatal(1, "%s: data_w %0d is not a power of two from 8 to 512", name, data_w);
    if (id_w < 1 || id_w > 16) $fatal(1, "%s: id_w %0d not in 1..16", name, id_w);
    if (addr_w < 12 || addr_w > 64) $fatal(1, "%s: addr_w %0d not in 12..64", name, addr_w);
    if (user_w > 16) $fatal(1, "%s: user_w %0d above 16", name, user_w);
    if (b_lat_min > b_lat_max || r_lat_min > r_lat_max)
      $fatal(1, "%s: latency minimum above maximum", name);
    if (slverr_pct + decerr_pct + slverr_rd_pct > 100 ||
        slverr_pct + decerr_pct + slverr_wr_pct > 100)
      $fatal(1, "%s: error chances above 100", name);
    if (max_out_wr == 0 || max_out_rd == 0) $fatal(1, "%s: outstanding limit of 0", name);
  endfunction

  function string sprint();
    return $sformatf(
        {
          "port %0d data %0d id %0d addr %0d user %0d ready aw %0d w %0d ar %0d",
          " lat b %0d-%0d r %0d-%0d gaps b %0d r %0d reorder %0d interleave %0d",
          " err slv %0d dec %0d"
        },
        port,
        data_w,
        id_w,
        addr_w,
        user_w,
        awready_pct,
        wready_pct,
        arready_pct,
        b_lat_min,
        b_lat_max,
        r_lat_min,
        r_lat_max,
        b_gap_pct,
        r_gap_pct,
        reorder,
        r_interleave_pct,
        slverr_pct,
        decerr_pct
    );
  endfunction
endclass
