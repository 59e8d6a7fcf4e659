// hk_fw_check: verdict of one firewall channel (AW or AR) of one subordinate.
// Function: for every region of the active table, hit = EN && BASE <= page && page <= LIMIT,
// and the permission of the request (AxPROT admission, read mask and/or write mask of its
// manager); deny_o[r] = hit && !permission. allow_o = no region denies, and some region hits
// or the default action is allow: where regions overlap, the most restrictive wins.
// For the log, per region: the manager's mask bit fails (mfail_o), the AxPROT[1] admission
// fails (sfail_o), the AxPROT[0] admission fails (pfail_o); AxPROT[2] is the remaining cause.
// Latency: combinational. Two page comparators per region in parallel, the mask lookups beside
// them, then OR trees over the regions; no priority logic (the log encodes deny_o later).
// Handshakes: none.
// Parameters: NUM_MGR 1..9 fabric managers, MGR_IDX_W >= 1, ADDR_W 16..44, FW_REGIONS 1..16
// (checked by hk_fw).
`default_nettype none

module hk_fw_check #(
    parameter integer NUM_MGR    = 2,
    parameter integer MGR_IDX_W  = 1,
    parameter integer ADDR_W     = 32,
    parameter integer MGR_ID_W   = 4,
    parameter integer FW_REGIONS = 4
) (
    // Active table
    table_i,
    // Request
    page_i,
    mgr_i,
    prot_i,
    need_rd_i,
    need_wr_i,
    // Verdict
    allow_o,
    deny_o,
    mfail_o,
    sfail_o,
    pfail_o
);

  `include "hk_axi_defs.vh"
  `include "hk_fw.vh"

  // Active table
  input wire [HK_FW_CFG_W-1:0] table_i;  // loaded table (hk_fw.vh)
  // Request
  input wire [HK_FW_PAGE_W-1:0] page_i;  // AxADDR[ADDR_W-1:12]
  input wire [MGR_IDX_W-1:0] mgr_i;  // manager index (fabric ID field)
  input wire [HK_PROT_W-1:0] prot_i;  // AxPROT
  input wire need_rd_i;  // the request needs read permission
  input wire need_wr_i;  // the request needs write permission
  // Verdict
  output wire allow_o;  // the request may pass
  output wire [FW_REGIONS-1:0] deny_o;  // region r hits and does not permit the request
  output reg [FW_REGIONS-1:0] mfail_o;  // region r: the manager's mask bit is 0
  output reg [FW_REGIONS-1:0] sfail_o;  // region r: AxPROT[1] not admitted
  output reg [FW_REGIONS-1:0] pfail_o;  // region r: AxPROT[0] not admitted

  reg  [FW_REGIONS-1:0] fwc_hit;
  reg  [FW_REGIONS-1:0] fwc_perm;
  wire                  fwc_default_allow = table_i[HK_FW_CFG_DEFAULT_BIT];

  always @(*) begin : p_region
    integer r;
    reg [HK_FW_ENT_W-1:0] ent;
    reg [HK_FW_ADM_W-1:0] adm;
    reg rd_ok;
    reg wr_ok;
    reg prot_ok;
    reg sec_ok;
    reg priv_ok;
    reg instr_ok;
    integer m;
    for (r = 0; r < FW_REGIONS; r = r + 1) begin
      ent   = table_i[HK_FW_CFG_REGION_LSB+r*HK_FW_ENT_W+:HK_FW_ENT_W];
      adm   = ent[HK_FW_ENT_ADM_LSB+:HK_FW_ADM_W];
      // The manager's bit of each mask (AND-OR on the index); an index past NUM_MGR has none.
      rd_ok = 1'b0;
      wr_ok = 1'b0;
      for (m = 0; m < NUM_MGR; m = m + 1) begin
        if (mgr_i == m[MGR_IDX_W-1:0]) begin
          rd_ok = rd_ok | ent[HK_FW_ENT_RMASK_LSB+m];
          wr_ok = wr_ok | ent[HK_FW_ENT_WMASK_LSB+m];
        end
      end
      fwc_hit[r] = ent[HK_FW_ENT_EN_BIT] && (ent[HK_FW_ENT_BASE_LSB+:HK_FW_PAGE_W] <= page_i) &&
          (page_i <= ent[HK_FW_ENT_LIMIT_LSB+:HK_FW_PAGE_W]);
      sec_ok = prot_i[HK_PROT_NONSECURE_BIT] ? adm[HK_FW_ADM_NONSECURE] : adm[HK_FW_ADM_SECURE];
      priv_ok = prot_i[HK_PROT_PRIVILEGED_BIT] ? adm[HK_FW_ADM_PRIV] : adm[HK_FW_ADM_UNPRIV];
      instr_ok = prot_i[HK_PROT_INSTRUCTION_BIT] ? adm[HK_FW_ADM_INSTR] : adm[HK_FW_ADM_DATA];
      prot_ok = sec_ok && priv_ok && instr_ok;
      mfail_o[r] = (need_rd_i && !rd_ok) || (need_wr_i && !wr_ok);
      sfail_o[r] = !sec_ok;
      pfail_o[r] = !priv_ok;
      fwc_perm[r] = prot_ok && !mfail_o[r];
    end
  end

  assign deny_o  = fwc_hit & ~fwc_perm;
  assign allow_o = !(|deny_o) && ((|fwc_hit) || fwc_default_allow);

endmodule

`default_nettype wire
