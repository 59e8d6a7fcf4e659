// hk_fw_rec: fault record of one firewall channel (firewall and fault log page, "Verdict",
// "Record").
// Function: in the judgment cycle the cause of a denied request is encoded beside the verdict
// (CAUSE PROTO with PROTO FW_4K for a crossing burst, else CAUSE FW_REGION with the lowest
// denying region and the first failing check of that region: manager mask, AxPROT[1],
// AxPROT[0], AxPROT[2]; else CAUSE FW_NONE); d1 registers it with the record fields (address,
// length, size, AxPROT, AxLOCK, AWATOP, manager ID and index); d2 registers the record.
// Latency: valid_o two cycles after deny_i.
// Handshakes: none (one-cycle pulses; the log never stalls).
// Parameters: ADDR_W, MGR_ID_W, NUM_MGR, FW_REGIONS as hk_fw (checked there).
`default_nettype none

module hk_fw_rec #(
    parameter integer NUM_MGR    = 2,
    parameter integer ADDR_W     = 32,
    parameter integer MGR_ID_W   = 4,
    parameter integer FW_REGIONS = 4
) (
    // Clock and reset
    clk_i,
    rst_ni,
    // Denied request, in its judgment cycle
    deny_i,
    rec_i,
    cross_i,
    dvec_i,
    mfail_i,
    sfail_i,
    pfail_i,
    // Fault event
    valid_o,
    rec_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fw.vh"

  // Clock and reset
  input wire clk_i;  // fabric clock
  input wire rst_ni;  // asynchronous reset, active low
  // Denied request
  input wire deny_i;  // one cycle: a request is denied
  input wire [HK_FLT_SRC_W-1:0] rec_i;  // its record fields (cause, region, perm, proto 0)
  input wire cross_i;  // the burst crosses a 4 KB boundary
  input wire [FW_REGIONS-1:0] dvec_i;  // regions that deny it
  input wire [FW_REGIONS-1:0] mfail_i;  // regions whose manager mask bit fails
  input wire [FW_REGIONS-1:0] sfail_i;  // regions that do not admit its AxPROT[1]
  input wire [FW_REGIONS-1:0] pfail_i;  // regions that do not admit its AxPROT[0]
  // Fault event
  output wire valid_o;  // one cycle: a record
  output wire [HK_FLT_SRC_W-1:0] rec_o;  // the record

  reg                    frc_v_d1_q;
  reg                    frc_v_d2_q;
  reg [HK_FLT_SRC_W-1:0] frc_rec_d1_q;
  reg [HK_FLT_SRC_W-1:0] frc_rec_d2_q;
  reg [HK_FLT_SRC_W-1:0] frc_rec_s0;

  // The lowest denying region (a priority encoder, off the verdict path: it feeds only the
  // record register), its failed check, the cause.
  always @(*) begin : p_cause
    integer r;
    reg found;
    reg [HK_FLT_IDX_W-1:0] idx;
    reg [HK_FLT_PERM_W-1:0] perm;
    found = 1'b0;
    idx   = {HK_FLT_IDX_W{1'b0}};
    perm  = HK_FLT_PERM_NONE;
    for (r = FW_REGIONS - 1; r >= 0; r = r - 1) begin
      if (dvec_i[r]) begin
        found = 1'b1;
        idx   = r[HK_FLT_IDX_W-1:0];
        if (mfail_i[r]) begin
          perm = HK_FLT_PERM_MASK;
        end else if (sfail_i[r]) begin
          perm = HK_FLT_PERM_SECURE;
        end else if (pfail_i[r]) begin
          perm = HK_FLT_PERM_PRIV;
        end else begin
          perm = HK_FLT_PERM_INSTR;
        end
      end
    end
    frc_rec_s0 = rec_i;
    if (cross_i) begin
      frc_rec_s0[HK_FLT_CAUSE_LSB+:HK_FLT_CAUSE_W] = HK_FLT_CAUSE_PROTO;
      frc_rec_s0[HK_FLT_PROTO_LSB+:HK_FLT_PROTO_W] = HK_FLT_PROTO_FW_4K;
    end else if (found) begin
      frc_rec_s0[HK_FLT_CAUSE_LSB+:HK_FLT_CAUSE_W] = HK_FLT_CAUSE_FW_REGION;
      frc_rec_s0[HK_FLT_REGION_LSB+:HK_FLT_IDX_W]  = idx;
      frc_rec_s0[HK_FLT_PERM_LSB+:HK_FLT_PERM_W]   = perm;
    end else begin
      frc_rec_s0[HK_FLT_CAUSE_LSB+:HK_FLT_CAUSE_W] = HK_FLT_CAUSE_FW_NONE;
    end
  end

  always @(posedge clk_i) begin
    if (deny_i) begin
      frc_rec_d1_q <= frc_rec_s0;
    end
    if (frc_v_d1_q) begin
      frc_rec_d2_q <= frc_rec_d1_q;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frc_v_d1_q <= 1'b0;
      frc_v_d2_q <= 1'b0;
    end else begin
      frc_v_d1_q <= deny_i;
      frc_v_d2_q <= frc_v_d1_q;
    end
  end

  assign valid_o = frc_v_d2_q;
  assign rec_o   = frc_rec_d2_q;

endmodule

`default_nettype wire
