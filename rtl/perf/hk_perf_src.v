// hk_perf_src: stage 0 of the performance monitor. Forms the condition bits of every source
// (port and direction) once from the observed signals and registers them (evt_o); the
// transaction and latency fields of every source leave unregistered (fld_o), for the groups'
// field selects and filters (doc/units/perf.rst, "Observation points", "Source binding").
// Sources: index 2p + d for manager port p, 2 (NUM_MGR + s) + d for subordinate port s; d = 0
// read, 1 write. Conditions: hk_perf.vh, HK_PERF_E_*. fld_o per source, from bit 0: the TXN
// and LAT handshakes of this cycle, {id, qos, addr, len} of a TXN, then {latency cycles,
// latency id} of a LAT event (ID_W-bit IDs).
// Latency: evt_o one cycle (the condition register); fld_o combinational.
// Handshakes: none; observation only.
// Timing: per source an OR over at most NUM_SUB or NUM_FMGR terms of arbiter bits, from
// registers and handshakes of the fabric, into the condition register; the fields are wires.
// Parameters: NUM_MGR (manager ports), NUM_SUB 1..8; NUM_FMGR = NUM_MGR + 1 (fabric managers:
// the arbiter vectors; the debug manager is the last); ADDR_W; MGR_ID_W, FID_W <= ID_W <= 16.
`default_nettype none

module hk_perf_src #(
    parameter integer NUM_MGR  = 2,
    parameter integer NUM_FMGR = NUM_MGR + 1,
    parameter integer NUM_SUB  = 3,
    parameter integer ADDR_W   = 32,
    parameter integer MGR_ID_W = 4,
    parameter integer FID_W    = 4,
    parameter integer ID_W     = 4,
    parameter integer E_W      = 15,                           // condition bits (checked)
    parameter integer B_W      = 15 + 2 * 4 + 4 + 32 + 8 + 16  // conditions and fields (checked)
) (
    input wire clk_i,  // fabric clock
    input wire rst_ni,  // asynchronous reset, active low
    // Manager ports: fabric-side AXI (mgc), per manager m
    input wire [NUM_MGR-1:0] m_ar_valid_i,  // ARVALID
    input wire [NUM_MGR-1:0] m_ar_ready_i,  // ARREADY
    input wire [NUM_MGR*MGR_ID_W-1:0] m_ar_id_i,  // ARID
    input wire [NUM_MGR*4-1:0] m_ar_qos_i,  // ARQOS
    input wire [NUM_MGR*ADDR_W-1:0] m_ar_addr_i,  // ARADDR
    input wire [NUM_MGR*8-1:0] m_ar_len_i,  // ARLEN
    input wire [NUM_MGR-1:0] m_r_valid_i,  // RVALID
    input wire [NUM_MGR-1:0] m_r_ready_i,  // RREADY
    input wire [NUM_MGR*MGR_ID_W-1:0] m_r_id_i,  // RID
    input wire [NUM_MGR-1:0] m_aw_valid_i,  // AWVALID
    input wire [NUM_MGR-1:0] m_aw_ready_i,  // AWREADY
    input wire [NUM_MGR*MGR_ID_W-1:0] m_aw_id_i,  // AWID
    input wire [NUM_MGR*4-1:0] m_aw_qos_i,  // AWQOS
    input wire [NUM_MGR*ADDR_W-1:0] m_aw_addr_i,  // AWADDR
    input wire [NUM_MGR*8-1:0] m_aw_len_i,  // AWLEN
    input wire [NUM_MGR-1:0] m_w_valid_i,  // WVALID
    input wire [NUM_MGR-1:0] m_w_ready_i,  // WREADY
    input wire [NUM_MGR*MGR_ID_W-1:0] m_b_id_i,  // BID
    // Manager nodes, regulators and latency units, per manager m
    input wire [NUM_MGR-1:0] m_ar_req_i,  // AR at the request crossbar
    input wire [NUM_MGR-1:0] m_aw_req_i,  // AW at the request crossbar
    input wire [NUM_MGR-1:0] m_rd_stall_full_i,  // read remapper full
    input wire [NUM_MGR-1:0] m_rd_stall_dest_i,  // AR needs reorder space
    input wire [NUM_MGR-1:0] m_rd_stall_space_i,  // AR needs reorder space
    input wire [NUM_MGR-1:0] m_wr_stall_full_i,  // write remapper full
    input wire [NUM_MGR-1:0] m_rd_qos_stall_i,  // regulator holds the AR
    input wire [NUM_MGR-1:0] m_wr_qos_stall_i,  // regulator holds the AW
    input wire [NUM_MGR-1:0] m_lat_rd_valid_i,  // read completes
    input wire [NUM_MGR*16-1:0] m_lat_rd_cycles_i,  // its latency
    input wire [NUM_MGR-1:0] m_lat_wr_valid_i,  // write completes
    input wire [NUM_MGR*16-1:0] m_lat_wr_cycles_i,  // its latency
    // Subordinate ports: the subordinate nodes' fabric-side streams, per subordinate s
    input wire [NUM_SUB-1:0] s_ar_valid_i,  // AR valid
    input wire [NUM_SUB-1:0] s_ar_ready_i,  // AR ready
    input wire [NUM_SUB*FID_W-1:0] s_ar_id_i,  // fabric ID
    input wire [NUM_SUB*4-1:0] s_ar_qos_i,  // AxQOS
    input wire [NUM_SUB*ADDR_W-1:0] s_ar_addr_i,  // AxADDR
    input wire [NUM_SUB*8-1:0] s_ar_len_i,  // AxLEN
    input wire [NUM_SUB-1:0] s_r_valid_i,  // R valid
    input wire [NUM_SUB-1:0] s_r_ready_i,  // R ready
    input wire [NUM_SUB-1:0] s_aw_valid_i,  // AW valid
    input wire [NUM_SUB-1:0] s_aw_ready_i,  // AW ready
    input wire [NUM_SUB*FID_W-1:0] s_aw_id_i,  // fabric ID
    input wire [NUM_SUB*4-1:0] s_aw_qos_i,  // AxQOS
    input wire [NUM_SUB*ADDR_W-1:0] s_aw_addr_i,  // AxADDR
    input wire [NUM_SUB*8-1:0] s_aw_len_i,  // AxLEN
    input wire [NUM_SUB-1:0] s_w_valid_i,  // W valid
    input wire [NUM_SUB-1:0] s_w_ready_i,  // W ready
    input wire [NUM_SUB-1:0] s_ar_drain_i,  // firewall holds AR
    input wire [NUM_SUB-1:0] s_aw_drain_i,  // firewall holds AW
    // Arbiters, index c = 2s (AW of s) or 2s + 1 (AR of s); [c][m] at c*NUM_FMGR+m
    input wire [2*NUM_SUB*NUM_FMGR-1:0] arb_req_i,  // m requests channel c
    input wire [2*NUM_SUB*NUM_FMGR-1:0] arb_take_i,  // m's request is taken
    input wire [2*NUM_SUB-1:0] arb_lvl1_i,  // first-level grant
    input wire [2*NUM_SUB*NUM_FMGR-1:0] arb_owner_i,  // m owns the current slot
    input wire [2*NUM_SUB-1:0] arb_reserved_i,  // the current slot is reserved
    input wire [NUM_SUB*NUM_FMGR-1:0] w_order_wait_i,  // [s][m]: m's W waits at s
    // Per source
    output wire [2*(NUM_MGR+NUM_SUB)*E_W-1:0] evt_o,  // condition registers
    output wire [2*(NUM_MGR+NUM_SUB)*(B_W-E_W+2)-1:0] fld_o  // handshakes, fields
);

  `include "hk_perf.vh"

  localparam integer NSRC = 2 * (NUM_MGR + NUM_SUB);
  localparam integer B_ID_LSB = HK_PERF_E_NUM;
  localparam integer B_QOS_LSB = B_ID_LSB + ID_W;
  localparam integer B_ADDR_LSB = B_QOS_LSB + 4;
  localparam integer B_LEN_LSB = B_ADDR_LSB + ADDR_W;
  localparam integer B_LAT_LSB = B_LEN_LSB + 8;
  localparam integer B_LID_LSB = B_LAT_LSB + 16;
  localparam integer B_W_EXP = B_LID_LSB + ID_W;
  localparam integer CH_AW = 0;  // arbiter channel offset within a subordinate
  localparam integer CH_AR = 1;

  generate
    if (E_W != HK_PERF_E_NUM) begin : g_err_e_w
      initial begin
        $display("ERROR: hk_perf_src: E_W = %0d must be %0d", E_W, HK_PERF_E_NUM);
        $finish;
      end
    end
    if (B_W != B_W_EXP) begin : g_err_b_w
      initial begin
        $display("ERROR: hk_perf_src: B_W = %0d must be %0d", B_W, B_W_EXP);
        $finish;
      end
    end
    if ((ID_W < MGR_ID_W) || (ID_W < FID_W) || (ID_W > 16)) begin : g_err_id_w
      initial begin
        $display("ERROR: hk_perf_src: ID_W = %0d must cover MGR_ID_W and FID_W, at most 16", ID_W);
        $finish;
      end
    end
  endgenerate

  reg [2*NUM_MGR*B_W-1:0] psr_mgr_d;  // manager sources
  reg [2*NUM_SUB*B_W-1:0] psr_sub_d;  // subordinate sources
  wire [NSRC*B_W-1:0] psr_src_d = {psr_sub_d, psr_mgr_d};

  // Manager sources.
  always @(*) begin : p_mgr
    integer m;
    integer s;
    integer d;
    integer k;
    integer c;
    reg [B_W-1:0] b;
    reg lost;
    reg wow;
    reg own_used;
    reg own_unused;
    reg other;
    reg others_taken;
    for (m = 0; m < NUM_MGR; m = m + 1) begin
      for (d = 0; d < 2; d = d + 1) begin
        b = {B_W{1'b0}};
        lost = 1'b0;
        wow = 1'b0;
        own_used = 1'b0;
        own_unused = 1'b0;
        other = 1'b0;
        for (s = 0; s < NUM_SUB; s = s + 1) begin
          c = 2 * s + ((d == 1) ? CH_AW : CH_AR);
          others_taken = 1'b0;
          for (k = 0; k < NUM_FMGR; k = k + 1) begin
            if (k != m) begin
              others_taken = others_taken | arb_take_i[c*NUM_FMGR+k];
            end
          end
          lost = lost | (arb_req_i[c*NUM_FMGR+m] & others_taken);
          own_used = own_used | (arb_take_i[c*NUM_FMGR+m] & arb_lvl1_i[c]);
          own_unused = own_unused | (arb_owner_i[c*NUM_FMGR+m] & ~arb_req_i[c*NUM_FMGR+m]);
          other = other | (arb_owner_i[c*NUM_FMGR+m] & others_taken & ~arb_lvl1_i[c]);
          wow = wow | w_order_wait_i[s*NUM_FMGR+m];
        end
        if (d == 0) begin
          b[HK_PERF_E_BEAT]      = m_r_valid_i[m] & m_r_ready_i[m];
          b[HK_PERF_E_REQ]       = m_ar_req_i[m];
          b[HK_PERF_E_ADDR_V]    = m_ar_valid_i[m] & ~m_ar_ready_i[m];
          b[HK_PERF_E_DATA_V]    = m_r_valid_i[m] & ~m_r_ready_i[m];
          b[HK_PERF_E_REMAP]     = m_rd_stall_full_i[m];
          b[HK_PERF_E_ROB]       = m_rd_stall_dest_i[m] | m_rd_stall_space_i[m];
          b[HK_PERF_E_QOS]       = m_rd_qos_stall_i[m];
          b[HK_PERF_E_TXN]       = m_ar_valid_i[m] & m_ar_ready_i[m];
          b[HK_PERF_E_LAT]       = m_lat_rd_valid_i[m];
          b[B_ID_LSB+:MGR_ID_W]  = m_ar_id_i[m*MGR_ID_W+:MGR_ID_W];
          b[B_QOS_LSB+:4]        = m_ar_qos_i[m*4+:4];
          b[B_ADDR_LSB+:ADDR_W]  = m_ar_addr_i[m*ADDR_W+:ADDR_W];
          b[B_LEN_LSB+:8]        = m_ar_len_i[m*8+:8];
          b[B_LAT_LSB+:16]       = m_lat_rd_cycles_i[m*16+:16];
          b[B_LID_LSB+:MGR_ID_W] = m_r_id_i[m*MGR_ID_W+:MGR_ID_W];
        end else begin
          b[HK_PERF_E_BEAT]      = m_w_valid_i[m] & m_w_ready_i[m];
          b[HK_PERF_E_REQ]       = m_aw_req_i[m];
          b[HK_PERF_E_ADDR_V]    = m_aw_valid_i[m] & ~m_aw_ready_i[m];
          b[HK_PERF_E_DATA_V]    = m_w_valid_i[m] & ~m_w_ready_i[m];
          b[HK_PERF_E_WORDER]    = wow;
          b[HK_PERF_E_REMAP]     = m_wr_stall_full_i[m];
          b[HK_PERF_E_QOS]       = m_wr_qos_stall_i[m];
          b[HK_PERF_E_TXN]       = m_aw_valid_i[m] & m_aw_ready_i[m];
          b[HK_PERF_E_LAT]       = m_lat_wr_valid_i[m];
          b[B_ID_LSB+:MGR_ID_W]  = m_aw_id_i[m*MGR_ID_W+:MGR_ID_W];
          b[B_QOS_LSB+:4]        = m_aw_qos_i[m*4+:4];
          b[B_ADDR_LSB+:ADDR_W]  = m_aw_addr_i[m*ADDR_W+:ADDR_W];
          b[B_LEN_LSB+:8]        = m_aw_len_i[m*8+:8];
          b[B_LAT_LSB+:16]       = m_lat_wr_cycles_i[m*16+:16];
          b[B_LID_LSB+:MGR_ID_W] = m_b_id_i[m*MGR_ID_W+:MGR_ID_W];
        end
        b[HK_PERF_E_LOST]           = lost;
        b[HK_PERF_E_OWN_USED]       = own_used;
        b[HK_PERF_E_OWN_UNUSED]     = own_unused;
        b[HK_PERF_E_OTHER]          = other;
        psr_mgr_d[(2*m+d)*B_W+:B_W] = b;
      end
    end
  end

  // Subordinate sources.
  always @(*) begin : p_sub
    integer s;
    integer d;
    integer k;
    integer c;
    reg [B_W-1:0] b;
    reg any_req;
    reg any_take;
    reg any_wait;
    reg owner_req;
    reg wow;
    for (s = 0; s < NUM_SUB; s = s + 1) begin
      for (d = 0; d < 2; d = d + 1) begin
        b = {B_W{1'b0}};
        c = 2 * s + ((d == 1) ? CH_AW : CH_AR);
        any_req = 1'b0;
        any_take = 1'b0;
        any_wait = 1'b0;
        owner_req = 1'b0;
        wow = 1'b0;
        for (k = 0; k < NUM_FMGR; k = k + 1) begin
          any_req = any_req | arb_req_i[c*NUM_FMGR+k];
          any_take = any_take | arb_take_i[c*NUM_FMGR+k];
          any_wait = any_wait | (arb_req_i[c*NUM_FMGR+k] & ~arb_take_i[c*NUM_FMGR+k]);
          owner_req = owner_req | (arb_req_i[c*NUM_FMGR+k] & arb_owner_i[c*NUM_FMGR+k]);
          wow = wow | w_order_wait_i[s*NUM_FMGR+k];
        end
        if (d == 0) begin
          b[HK_PERF_E_BEAT]     = s_r_valid_i[s] & s_r_ready_i[s];
          b[HK_PERF_E_ADDR_V]   = s_ar_valid_i[s] & ~s_ar_ready_i[s];
          b[HK_PERF_E_DATA_V]   = s_r_valid_i[s] & ~s_r_ready_i[s];
          b[HK_PERF_E_FW]       = s_ar_drain_i[s];
          b[HK_PERF_E_TXN]      = s_ar_valid_i[s] & s_ar_ready_i[s];
          b[B_ID_LSB+:FID_W]    = s_ar_id_i[s*FID_W+:FID_W];
          b[B_QOS_LSB+:4]       = s_ar_qos_i[s*4+:4];
          b[B_ADDR_LSB+:ADDR_W] = s_ar_addr_i[s*ADDR_W+:ADDR_W];
          b[B_LEN_LSB+:8]       = s_ar_len_i[s*8+:8];
        end else begin
          b[HK_PERF_E_BEAT]     = s_w_valid_i[s] & s_w_ready_i[s];
          b[HK_PERF_E_ADDR_V]   = s_aw_valid_i[s] & ~s_aw_ready_i[s];
          b[HK_PERF_E_DATA_V]   = s_w_valid_i[s] & ~s_w_ready_i[s];
          b[HK_PERF_E_WORDER]   = wow;
          b[HK_PERF_E_FW]       = s_aw_drain_i[s];
          b[HK_PERF_E_TXN]      = s_aw_valid_i[s] & s_aw_ready_i[s];
          b[B_ID_LSB+:FID_W]    = s_aw_id_i[s*FID_W+:FID_W];
          b[B_QOS_LSB+:4]       = s_aw_qos_i[s*4+:4];
          b[B_ADDR_LSB+:ADDR_W] = s_aw_addr_i[s*ADDR_W+:ADDR_W];
          b[B_LEN_LSB+:8]       = s_aw_len_i[s*8+:8];
        end
        b[HK_PERF_E_REQ]            = any_req;
        b[HK_PERF_E_LOST]           = any_take & any_wait;
        b[HK_PERF_E_OWN_USED]       = any_take & arb_lvl1_i[c];
        b[HK_PERF_E_OWN_UNUSED]     = arb_reserved_i[c] & ~owner_req;
        b[HK_PERF_E_OTHER]          = any_take & ~arb_lvl1_i[c] & arb_reserved_i[c];
        psr_sub_d[(2*s+d)*B_W+:B_W] = b;
      end
    end
  end

  // Condition registers: reset (control: they feed counters). The fields are not registered
  // here: the groups register what they select.
  localparam integer E_N = HK_PERF_E_NUM;
  localparam integer F_N = B_W - E_N;
  reg [NSRC*E_N-1:0] psr_evt_q;

  always @(posedge clk_i or negedge rst_ni) begin : p_evt_regs
    integer k;
    if (!rst_ni) begin
      psr_evt_q <= {(NSRC * E_N) {1'b0}};
    end else begin
      for (k = 0; k < NSRC; k = k + 1) begin
        psr_evt_q[k*E_N+:E_N] <= psr_src_d[k*B_W+:E_N];
      end
    end
  end

  genvar gk;
  generate
    for (gk = 0; gk < NSRC; gk = gk + 1) begin : g_out
      assign evt_o[gk*E_N+:E_N] = psr_evt_q[gk*E_N+:E_N];
      assign fld_o[gk*(F_N+2)+:F_N+2] = {
        psr_src_d[gk*B_W+E_N+:F_N], psr_src_d[gk*B_W+HK_PERF_E_LAT], psr_src_d[gk*B_W+HK_PERF_E_TXN]
      };
    end
  endgenerate

endmodule

`default_nettype wire
