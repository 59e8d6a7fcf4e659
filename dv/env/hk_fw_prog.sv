// Hickory-AXI testbench: programs the firewalls and reads the fault log over APB as the
// register map's programming sequences say ("Firewall registers": wait for PENDING = 0; write
// FW_CTRL and the region registers; write 1 to FW_COMMIT; wait for COMMIT_DONE; clear it;
// "Fault log and firewall global registers": read FLOG_HEAD_INFO; while VALID, read the other
// head words and write FLOG_POP). Every access goes through the environment, so the scoreboard
// checks it against the firewall and fault-log models; nothing here predicts a value.
class hk_fw_prog;
  localparam bit [15:0] FW_BASE = hk_fw_model::FW_BASE;
  localparam bit [15:0] BLK = hk_fw_model::BLK_SIZE;

  hk_env env;
  // PPROT of the accesses made here (secure privileged: what SECURE_CFG requires).
  bit [2:0] prot = 3'b001;

  function new(hk_env e);
    env = e;
  endfunction

  static function bit [15:0] fw_addr(int unsigned s, bit [15:0] ofs);
    return FW_BASE + 16'(s) * BLK + ofs;
  endfunction

  static function bit [15:0] region_addr(int unsigned s, int unsigned r, int unsigned w);
    return fw_addr(s, hk_fw_model::OFS_REGION + 16'(16 * r + 4 * w));
  endfunction

  task wr(bit [15:0] a, bit [31:0] d, bit [3:0] strb = 4'hF);
    bit [2:0] p;
    p = env.apb.prot;
    env.apb.prot = prot;
    env.reg_write(a, d, strb);
    env.apb.prot = p;
  endtask

  task rd(bit [15:0] a, output bit [31:0] d, output bit e);
    bit [2:0] p;
    p = env.apb.prot;
    env.apb.prot = prot;
    env.reg_read(a, d, e);
    env.apb.prot = p;
  endtask

  // One region's four words (shadow). REGION_PERM: RD_MASK at [15:0], WR_MASK at [31:16], bit m
  // for fabric manager m (bits of managers that do not exist are written and read back 0).
  task write_region(int unsigned s, int unsigned r, bit [31:0] base, bit [31:0] limit,
                    bit [15:0] rd_mask, bit [15:0] wr_mask, bit [5:0] adm, bit en);
    wr(region_addr(s, r, 0), base);
    wr(region_addr(s, r, 1), limit);
    wr(region_addr(s, r, 2), {wr_mask, rd_mask});
    wr(region_addr(s, r, 3), {25'd0, adm, en});
  endtask

  // The shadow table of subordinate s from t (register words as written): FW_CTRL and the
  // first n_regions regions (all by default; the others keep their shadow values).
  task write_table(int unsigned s, hk_fw_table t, int unsigned n_regions = 0);
    wr(fw_addr(s, hk_fw_model::OFS_CTRL), {31'd0, t.default_allow});
    if (n_regions == 0 || n_regions > t.n_regions) n_regions = t.n_regions;
    for (int unsigned r = 0; r < n_regions; r++)
      write_region(s, r, t.base[r], t.limit[r], t.rd_mask[r], t.wr_mask[r], t.adm[r], t.en[r]);
  endtask

  // Polls FW_STATUS until PENDING is 0; ok = 0 after max_cycles. The last status read is d.
  task wait_idle(int unsigned s, int unsigned max_cycles, output bit ok, output bit [31:0] d);
    bit e;
    longint unsigned t0;
    t0 = hk_dv_cfg::cycle();
    ok = 1'b0;
    forever begin
      rd(fw_addr(s, hk_fw_model::OFS_STATUS), d, e);
      if (!d[hk_fw_model::ST_PENDING]) begin
        ok = 1'b1;
        return;
      end
      if (hk_dv_cfg::cycle() - t0 > 64'(max_cycles)) return;
    end
  endtask

  // FW_COMMIT, then wait for the commit point (PENDING = 0, COMMIT_DONE = 1), clear COMMIT_DONE.
  task commit(int unsigned s, int unsigned max_cycles, output bit ok);
    bit [31:0] d;
    wr(fw_addr(s, hk_fw_model::OFS_COMMIT), 32'h1);
    wait_idle(s, max_cycles, ok, d);
    if (ok) wr(fw_addr(s, hk_fw_model::OFS_STATUS), 32'h2);
  endtask

  // The programming sequence for table t on subordinate s.
  task load_table(int unsigned s, hk_fw_table t, int unsigned max_cycles, output bit ok,
                  input int unsigned n_regions = 0);
    bit [31:0] d;
    wait_idle(s, max_cycles, ok, d);
    if (!ok) return;
    write_table(s, t, n_regions);
    commit(s, max_cycles, ok);
  endtask

  // Reads FW_STATUS, FW_OVERLAP_MAP and FW_BAD_MAP (checked by the model).
  task read_status(int unsigned s, output bit [31:0] st, output bit [31:0] ovl,
                   output bit [31:0] bad);
    bit e;
    rd(fw_addr(s, hk_fw_model::OFS_STATUS), st, e);
    rd(fw_addr(s, hk_fw_model::OFS_OVERLAP_MAP), ovl, e);
    rd(fw_addr(s, hk_fw_model::OFS_BAD_MAP), bad, e);
  endtask

  // Fault log: FLOG_STATUS and FLOG_LOST, then every head record (five words) and its pop, at
  // most max_n of them (under a stream of faults the log refills while it is read). n: records
  // read.
  task drain_log(output int unsigned n, input int unsigned max_n = 256);
    bit [31:0] d;
    bit e;
    n = 0;
    rd(hk_flog_model::OFS_STATUS, d, e);
    rd(hk_flog_model::OFS_LOST, d, e);
    for (int unsigned i = 0; i < max_n; i++) begin
      rd(hk_flog_model::OFS_HEAD, d, e);
      if (!d[0]) break;
      for (int unsigned w = 1; w < 5; w++) rd(hk_flog_model::OFS_HEAD + 16'(4 * w), d, e);
      wr(hk_flog_model::OFS_POP, $urandom);
      n++;
    end
    rd(hk_flog_model::OFS_STATUS, d, e);
  endtask

  // The five first-fault words.
  task read_first();
    bit [31:0] d;
    bit e;
    for (int unsigned w = 0; w < 5; w++) rd(hk_flog_model::OFS_FIRST + 16'(4 * w), d, e);
  endtask

  // FLOG_CLEAR: bit 0 LOST, bit 1 FIRST.
  task clear(bit lost, bit first);
    wr(hk_flog_model::OFS_CLEAR, {30'd0, first, lost});
  endtask
endclass
