// hk_perf_bank: the RAM-backed event counters of one counter group (doc/units/perf.rst,
// "Counter storage"): per counter the low HK_PERF_LO_W bits, a pending carry, the zero and
// saturation flags and the snapshot's low bits and flags in flops; the upper HK_PERF_HI_W bits
// of the live value and of the snapshot copy in the monitor's counter RAM (hk_perf_store).
// Function: every cycle each counter adds its increment to its low bits; a carry out is held
// (cp) until the store's flush adds it to the RAM word. Live value = {hi, lo} with hi = all
// ones when saturated, cp when the RAM word reads as zero (z: after a clear or reset), else
// RAM + cp. Clear, load, saturate, overflow and snapshot act in the cycle of their command as
// hk_perf_cnt does; the snapshot copies the low bits and flags, and the flush (or a load)
// writes the snapshot's upper bits into the RAM word. Commit (cm_i): the store presents the
// RAM word of counter cm_idx_i; this block returns the new word. Load: the live word of the
// loaded counter (side_*_i, read by the store one cycle earlier) gives the bytes not written.
// Read (rd_idx_i): the snapshot value from the side word read in the request cycle.
// Latency: as hk_perf_cnt (the count includes inc_i from the next cycle); rd_val_o and wr_o /
// wr_word_o are combinational in their cycle; thr_*_o are registered (stage A of the trigger).
// Handshakes: none. Timing: an HK_PERF_LO_W-bit add per counter; 32:1 selects by index.
// Parameters: none (widths and the counter set from hk_perf.vh).
`default_nettype none

module hk_perf_bank (
    input  wire        clk_i,           // fabric clock
    input  wire        rst_ni,          // asynchronous reset, active low
    // Counting
    input  wire [31:0] inc_i,           // increment bit of counter k (registered upstream)
    input  wire        sat_i,           // counters saturate
    input  wire        clr_i,           // clear
    input  wire        snap_i,          // snapshot
    input  wire        load_i,          // load counter load_idx_i
    input  wire [ 4:0] load_idx_i,      // its index
    input  wire [31:0] load_data_i,     // load value
    input  wire [ 3:0] load_strb_i,     // byte strobes
    output wire [31:0] ovf_o,           // counter k passed all ones in this update
    // Side word from the store (the cycle after its side read)
    input  wire [21:0] side_live_i,     // live upper bits in the RAM
    input  wire [21:0] side_live_p1_i,  // the same plus one
    input  wire [21:0] side_snap_i,     // snapshot upper bits in the RAM
    // Flush commit of counter cm_idx_i (F2 of the store)
    input  wire        cm_i,            // commit in this group
    input  wire [ 4:0] cm_idx_i,        // counter index
    input  wire [21:0] cm_live_i,       // its RAM live bits
    input  wire [21:0] cm_live_p1_i,    // plus one
    input  wire        cm_ones_i,       // cm_live_i is all ones
    input  wire        cm_m1_i,         // cm_live_i is all ones minus one
    input  wire [21:0] cm_snap_i,       // its RAM snapshot bits
    // RAM write (commit or load)
    output wire        wr_o,            // write the RAM word of this group's counter
    output wire [43:0] wr_word_o,       // {live, snapshot} upper bits (0 without wr_o)
    // Register read, the cycle after the request
    input  wire [ 4:0] rd_idx_i,        // counter index
    output wire [31:0] rd_val_o,        // snapshot value (side word of the request cycle)
    // Threshold trigger, stage A (registered while thr_en_i)
    input  wire        thr_en_i,        // load the select registers
    input  wire [ 4:0] thr_cnt_i,       // counter index
    output wire [ 9:0] thr_lo_o,        // its low bits
    output wire        thr_cp_o,        // its pending carry
    output wire        thr_z_o,         // its RAM word reads as zero
    output wire        thr_sat_o        // it is saturated
);

  `include "hk_perf.vh"

  localparam integer LW = HK_PERF_LO_W;
  localparam integer HW = HK_PERF_HI_W;
  localparam [HW-1:0] HI_ONES = {HW{1'b1}};
  localparam [LW-1:0] LO_ONES = {LW{1'b1}};

  generate
    if ((LW != 10) || (HW != 22) || (HK_PERF_CNT_W != LW + HW)) begin : g_err_w
      initial begin
        $display("ERROR: hk_perf_bank: HK_PERF_LO_W = %0d, HK_PERF_HI_W = %0d must be 10, 22", LW,
                 HW);
        $finish;
      end
    end
  endgenerate

  function [31:0] pbk_merge32;
    input [31:0] old;
    input [31:0] data;
    input [3:0] strb;
    integer b;
    begin
      pbk_merge32 = old;
      for (b = 0; b < 4; b = b + 1) begin
        pbk_merge32[b*8+:8] = strb[b] ? data[b*8+:8] : old[b*8+:8];
      end
    end
  endfunction

  // Per-counter state (index k; only the RAM-backed indices have flops).
  wire [32*LW-1:0] pbk_lo_q;  // live low bits
  wire [     31:0] pbk_cp_q;  // carry pending for the RAM word
  wire [     31:0] pbk_z_q;  // the RAM live word reads as zero (clear, reset)
  wire [     31:0] pbk_f1_q;  // the committed upper bits are all ones
  wire [     31:0] pbk_sat_q;  // saturated
  wire [32*LW-1:0] pbk_slo_q;  // snapshot: low bits
  wire [     31:0] pbk_sp_q;  // snapshot: upper bits not yet in the RAM
  wire [     31:0] pbk_scp_q;  // snapshot: the pending carry at the snapshot
  wire [     31:0] pbk_sz_q;  // snapshot: the RAM word read as zero at the snapshot
  wire [     31:0] pbk_ssat_q;  // snapshot: saturated at the snapshot

  // Snapshot upper bits from a RAM live word (and the same plus one), by the snapshot flags.
  function [HW-1:0] pbk_snap_hi;
    input ssat;
    input sz;
    input scp;
    input [HW-1:0] live;
    input [HW-1:0] live_p1;
    begin
      if (ssat) begin
        pbk_snap_hi = HI_ONES;
      end else if (sz) begin
        pbk_snap_hi = {{(HW - 1) {1'b0}}, scp};
      end else begin
        pbk_snap_hi = scp ? live_p1 : live;
      end
    end
  endfunction

  // Bit offsets of the selected counters' low bits (index x LW).
  wire [8:0] pbk_ld_base = {4'd0, load_idx_i} * 9'd10;
  wire [8:0] pbk_rd_base = {4'd0, rd_idx_i} * 9'd10;
  wire [8:0] pbk_thr_base = {4'd0, thr_cnt_i} * 9'd10;

  // ---------------------------------------------------------------------------------------
  // Load: the loaded counter's live value (one select), merged with the written bytes.
  // ---------------------------------------------------------------------------------------
  wire [LW-1:0] pbk_ld_lo = pbk_lo_q[pbk_ld_base+:LW];
  wire pbk_ld_cp = pbk_cp_q[load_idx_i];
  wire pbk_ld_z = pbk_z_q[load_idx_i];
  wire pbk_ld_sat = pbk_sat_q[load_idx_i];
  wire [HW-1:0] pbk_ld_hi = pbk_ld_sat ? HI_ONES : pbk_snap_hi(
      1'b0, pbk_ld_z, pbk_ld_cp, side_live_i, side_live_p1_i
  );
  wire [31:0] pbk_ld_val = pbk_merge32({pbk_ld_hi, pbk_ld_lo}, load_data_i, load_strb_i);
  wire [HW-1:0] pbk_ld_vhi = pbk_ld_val[31:LW];
  wire [LW-1:0] pbk_ld_vlo = pbk_ld_val[LW-1:0];
  wire pbk_ld_vones = (pbk_ld_vhi == HI_ONES);
  wire pbk_ld_sp = pbk_sp_q[load_idx_i];
  wire [HW-1:0] pbk_ld_snap = pbk_ld_sp ? pbk_snap_hi(
      pbk_ssat_q[load_idx_i],
      pbk_sz_q[load_idx_i],
      pbk_scp_q[load_idx_i],
      side_live_i,
      side_live_p1_i
  ) : side_snap_i;
  wire pbk_ld_ram = load_i && HK_PERF_RAM_CNT[load_idx_i];

  // ---------------------------------------------------------------------------------------
  // Commit: the new RAM word of counter cm_idx_i.
  // ---------------------------------------------------------------------------------------
  wire pbk_cm_cp = pbk_cp_q[cm_idx_i];
  wire pbk_cm_z = pbk_z_q[cm_idx_i];
  wire pbk_cm_sp = pbk_sp_q[cm_idx_i];
  wire [HW-1:0] pbk_cm_live = pbk_snap_hi(1'b0, pbk_cm_z, pbk_cm_cp, cm_live_i, cm_live_p1_i);
  wire [HW-1:0] pbk_cm_snap = pbk_cm_sp ? pbk_snap_hi(
      pbk_ssat_q[cm_idx_i], pbk_sz_q[cm_idx_i], pbk_scp_q[cm_idx_i], cm_live_i, cm_live_p1_i
  ) : cm_snap_i;
  // The committed upper bits are all ones (a zero word plus a carry never is).
  wire pbk_cm_f1 = !pbk_cm_z && (pbk_cm_cp ? cm_m1_i : cm_ones_i);
  wire pbk_cm_ram = cm_i && HK_PERF_RAM_CNT[cm_idx_i];

  assign wr_o = pbk_ld_ram || pbk_cm_ram;
  assign wr_word_o = pbk_ld_ram ? {pbk_ld_vhi, pbk_ld_snap} :
      (pbk_cm_ram ? {pbk_cm_live, pbk_cm_snap} : 44'd0);

  // ---------------------------------------------------------------------------------------
  // Counters.
  // ---------------------------------------------------------------------------------------
  wire [31:0] pbk_ovf;

  genvar gk;
  generate
    for (gk = 0; gk < 32; gk = gk + 1) begin : g_cnt
      if (HK_PERF_RAM_CNT[gk]) begin : g_ram
        wire          ld = load_i && (load_idx_i == gk);
        wire          cm = cm_i && (cm_idx_i == gk);
        wire [  LW:0] sum;
        wire [LW-1:0] base = ld ? pbk_ld_vlo : (clr_i ? {LW{1'b0}} : pbk_lo_q[gk*LW+:LW]);
        wire          hi_ones = ld ? pbk_ld_vones : (!clr_i && pbk_f1_q[gk]);
        wire          sat_keep = pbk_sat_q[gk] && !clr_i && !ld;
        wire          carry;
        wire          ovf;
        wire          sat_d;

        assign sum   = {1'b0, base} + {{LW{1'b0}}, inc_i[gk]};
        assign carry = sum[LW];
        // A carry while one is pending cannot come: the flush visits every counter within
        // fewer cycles than 2**LW increments (doc/units/perf.rst, "Counter storage").
        assign ovf   = carry && hi_ones && !sat_keep;
        assign sat_d = sat_keep || (ovf && sat_i);

        reg [LW-1:0] lo_q;
        reg          cp_q;
        reg          z_q;
        reg          f1_q;
        reg          sat_q;
        reg [LW-1:0] slo_q;
        reg          sp_q;
        reg          scp_q;
        reg          sz_q;
        reg          ssat_q;

        always @(posedge clk_i or negedge rst_ni) begin : p_live
          if (!rst_ni) begin
            lo_q  <= {LW{1'b0}};
            cp_q  <= 1'b0;
            z_q   <= 1'b1;
            f1_q  <= 1'b0;
            sat_q <= 1'b0;
          end else begin
            lo_q  <= sat_d ? LO_ONES : sum[LW-1:0];
            sat_q <= sat_d;
            if (ld || clr_i || cm) begin
              cp_q <= carry;
            end else begin
              cp_q <= cp_q || carry;
            end
            if (ld) begin
              z_q  <= 1'b0;
              f1_q <= pbk_ld_vones;
            end else if (clr_i) begin
              z_q  <= 1'b1;
              f1_q <= 1'b0;
            end else if (cm) begin
              z_q  <= 1'b0;
              f1_q <= pbk_cm_f1;
            end
          end
        end

        // Snapshot: the live low bits and flags before this cycle's update; its upper bits
        // reach the RAM at the counter's next commit or load.
        always @(posedge clk_i or negedge rst_ni) begin : p_snap
          if (!rst_ni) begin
            slo_q  <= {LW{1'b0}};
            sp_q   <= 1'b1;
            scp_q  <= 1'b0;
            sz_q   <= 1'b1;
            ssat_q <= 1'b0;
          end else if (snap_i) begin
            slo_q  <= lo_q;
            sp_q   <= 1'b1;
            scp_q  <= cp_q;
            sz_q   <= z_q;
            ssat_q <= sat_q;
          end else if (ld || cm) begin
            sp_q <= 1'b0;
          end
        end

        assign pbk_lo_q[gk*LW+:LW]  = lo_q;
        assign pbk_cp_q[gk]         = cp_q;
        assign pbk_z_q[gk]          = z_q;
        assign pbk_f1_q[gk]         = f1_q;
        assign pbk_sat_q[gk]        = sat_q;
        assign pbk_slo_q[gk*LW+:LW] = slo_q;
        assign pbk_sp_q[gk]         = sp_q;
        assign pbk_scp_q[gk]        = scp_q;
        assign pbk_sz_q[gk]         = sz_q;
        assign pbk_ssat_q[gk]       = ssat_q;
        assign pbk_ovf[gk]          = ovf;
      end else begin : g_none
        // Not RAM-backed: the group keeps these (TXN_BEATS, the latency statistics).
        assign pbk_lo_q[gk*LW+:LW]  = {LW{1'b0}};
        assign pbk_cp_q[gk]         = 1'b0;
        assign pbk_z_q[gk]          = 1'b0;
        assign pbk_f1_q[gk]         = 1'b0;
        assign pbk_sat_q[gk]        = 1'b0;
        assign pbk_slo_q[gk*LW+:LW] = {LW{1'b0}};
        assign pbk_sp_q[gk]         = 1'b0;
        assign pbk_scp_q[gk]        = 1'b0;
        assign pbk_sz_q[gk]         = 1'b0;
        assign pbk_ssat_q[gk]       = 1'b0;
        assign pbk_ovf[gk]          = 1'b0;
      end
    end
  endgenerate

  assign ovf_o = pbk_ovf;

  // The flop counters' indices have no state here.
  (* unused *)
  wire [63:0] pbk_unused_idx = {inc_i & ~HK_PERF_RAM_CNT, pbk_f1_q & ~HK_PERF_RAM_CNT};

  // ---------------------------------------------------------------------------------------
  // Register read: the snapshot copy of counter rd_idx_i.
  // ---------------------------------------------------------------------------------------
  wire [HW-1:0] pbk_rd_hi = pbk_sp_q[rd_idx_i] ? pbk_snap_hi(
      pbk_ssat_q[rd_idx_i], pbk_sz_q[rd_idx_i], pbk_scp_q[rd_idx_i], side_live_i, side_live_p1_i
  ) : side_snap_i;
  assign rd_val_o = {pbk_rd_hi, pbk_slo_q[pbk_rd_base+:LW]};

  // ---------------------------------------------------------------------------------------
  // Threshold trigger, stage A: the selected counter's low bits and flags, registered.
  // ---------------------------------------------------------------------------------------
  reg [LW-1:0] pbk_thr_lo_q;
  reg pbk_thr_cp_q;
  reg pbk_thr_z_q;
  reg pbk_thr_sat_q;

  always @(posedge clk_i) begin : p_thr
    if (thr_en_i) begin
      pbk_thr_lo_q  <= pbk_lo_q[pbk_thr_base+:LW];
      pbk_thr_cp_q  <= pbk_cp_q[thr_cnt_i];
      pbk_thr_z_q   <= pbk_z_q[thr_cnt_i];
      pbk_thr_sat_q <= pbk_sat_q[thr_cnt_i];
    end
  end

  assign thr_lo_o  = pbk_thr_lo_q;
  assign thr_cp_o  = pbk_thr_cp_q;
  assign thr_z_o   = pbk_thr_z_q;
  assign thr_sat_o = pbk_thr_sat_q;

endmodule

`default_nettype wire
