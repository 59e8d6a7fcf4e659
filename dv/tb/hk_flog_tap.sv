// Hickory-AXI testbench tap: bound to hk_fault_log_regs, records the fault events as they reach
// the fault log (firewall and fault log page, "Event sources": one record per valid source with
// its index and source record, hk_fw.vh) and the fabric reset (its assertion, and the first
// cycle out of reset, in which top_time is 0) into hk_fw_probe. Ports only.
`ifndef HK_FLOG_TAP_SV
`define HK_FLOG_TAP_SV

module hk_flog_tap
  import hk_dv_pkg::*;
#(
    parameter  integer NUM_MGR  = 2,
    parameter  integer NUM_SUB  = 3,
    parameter  integer ADDR_W   = 32,
    parameter  integer MGR_ID_W = 4,
    localparam integer NUM_EVT  = 2 * NUM_MGR + 2 * NUM_SUB,
    // Source record: address, AxLEN, AxSIZE, AxPROT, manager ID, manager index (4), cause (2),
    // region (4), AxLOCK (1), AWATOP (6), failed permission (3), protocol fault (3), least
    // significant first.
    localparam integer SRC_W    = ADDR_W + 8 + 3 + 3 + MGR_ID_W + 4 + 2 + 4 + 1 + 6 + 3 + 3
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [      NUM_EVT-1:0] evt_valid_i,
    input logic [NUM_EVT*SRC_W-1:0] evt_rec_i
);
  localparam integer LEN_LSB = ADDR_W;
  localparam integer SIZE_LSB = LEN_LSB + 8;
  localparam integer PROT_LSB = SIZE_LSB + 3;
  localparam integer MID_LSB = PROT_LSB + 3;
  localparam integer MGR_LSB = MID_LSB + MGR_ID_W;
  localparam integer CAUSE_LSB = MGR_LSB + 4;
  localparam integer REGION_LSB = CAUSE_LSB + 2;
  localparam integer LOCK_LSB = REGION_LSB + 4;
  localparam integer ATOP_LSB = LOCK_LSB + 1;
  localparam integer PERM_LSB = ATOP_LSB + 6;
  localparam integer PROTO_LSB = PERM_LSB + 3;

  bit in_reset_q;

  initial begin : p_count
    in_reset_q = 1'b1;
    hk_fw_probe::n_flog_taps++;
  end

  always @(posedge clk_i) begin : p_tap
    hk_fw_probe::rec_t r;
    if (!rst_ni) begin
      if (!in_reset_q) begin
        r = hk_fw_probe::blank(hk_fw_probe::K_RESET, hk_dv_cfg::cycle());
        hk_fw_probe::push(r);
      end
      in_reset_q <= 1'b1;
    end else begin
      if (in_reset_q) begin
        r = hk_fw_probe::blank(hk_fw_probe::K_RESET, hk_dv_cfg::cycle());
        r.is_write = 1'b1;  // release: top_time is 0 in this cycle
        hk_fw_probe::push(r);
      end
      in_reset_q <= 1'b0;
      for (int i = 0; i < NUM_EVT; i++) begin
        if (evt_valid_i[i]) begin
          logic [SRC_W-1:0] s;
          s = evt_rec_i[i*SRC_W+:SRC_W];
          r = hk_fw_probe::blank(hk_fw_probe::K_EVT, hk_dv_cfg::cycle());
          r.e_idx = i;
          r.addr = 64'(s[ADDR_W-1:0]);
          r.len = s[LEN_LSB+:8];
          r.size = s[SIZE_LSB+:3];
          r.prot = s[PROT_LSB+:3];
          r.mid = 16'(s[MID_LSB+:MGR_ID_W]);
          r.e_mgr = s[MGR_LSB+:4];
          r.e_cause = s[CAUSE_LSB+:2];
          r.e_region = s[REGION_LSB+:4];
          r.lock = s[LOCK_LSB];
          r.atop = s[ATOP_LSB+:6];
          r.e_perm = s[PERM_LSB+:3];
          r.e_proto = s[PROTO_LSB+:3];
          hk_fw_probe::push(r);
        end
      end
    end
  end
endmodule

`endif  // HK_FLOG_TAP_SV
