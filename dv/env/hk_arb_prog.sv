// Hickory-AXI testbench: programs the arbiter of one subordinate port over APB as the registers
// chapter's programming sequence says ("Arbiter registers"): wait for PENDING = 0; write
// ARB_CTRL and the send limits (they act directly), ARB_FRAME_LEN, ARB_SLOT_LEN and the slot
// words; write 1 to ARB_COMMIT; wait for SWAP_DONE; clear it. Every access goes through the
// environment, so the scoreboard checks it against the register model.
class hk_arb_prog;
  localparam bit [15:0] BLK_BASE = hk_arb_reg_model::BLK_BASE;

  hk_env env;

  function new(hk_env e);
    env = e;
  endfunction

  static function bit [15:0] reg_addr(int unsigned s, bit [6:0] ofs);
    return BLK_BASE + 16'(s * hk_arb_reg_model::BLK_SIZE) + 16'(ofs);
  endfunction

  task wr(int unsigned s, bit [6:0] ofs, bit [31:0] d, bit [3:0] strb = 4'hF);
    env.reg_write(reg_addr(s, ofs), d, strb);
  endtask

  task rd(int unsigned s, bit [6:0] ofs, output bit [31:0] d, output bit slverr);
    env.reg_read(reg_addr(s, ofs), d, slverr);
  endtask

  // ARB_CTRL and the send-limit words of t (no swap needed).
  task write_live(int unsigned s, hk_arb_table t);
    wr(s, hk_arb_reg_model::OFS_CTRL, {31'd0, t.qos_en});
    // ARB_SEND_LIMIT_k for k < ceil(NUM_FMGR / 2): fabric managers 2k and 2k + 1.
    for (int unsigned k = 0; k < (hk_dv_cfg::num_fmgr + 1) / 2; k++) begin
      bit [31:0] w;
      w = '0;
      w[11:0] = 12'(t.send_limit[2*k]);
      if (2 * k + 1 < hk_dv_cfg::num_fmgr) w[27:16] = 12'(t.send_limit[2*k+1]);
      wr(s, hk_arb_reg_model::OFS_SEND_LIMIT + 7'(4 * k), w);
    end
  endtask

  // The shadow registers of t: frame length, slot length, slot words (4 bits per slot: 0 =
  // unreserved, m + 1 = reserved for fabric manager m).
  task write_shadow(int unsigned s, hk_arb_table t);
    wr(s, hk_arb_reg_model::OFS_FRAME_LEN, 32'(t.frame_len));
    wr(s, hk_arb_reg_model::OFS_SLOT_LEN, 32'(t.slot_cycles - 1));
    for (int unsigned k = 0; k < hk_dv_cfg::arb_slots / 8; k++) begin
      bit [31:0] w;
      w = '0;
      for (int unsigned j = 0; j < 8; j++) begin
        w[4*j+:4] = t.slot_res[8*k+j] ? 4'(t.slot_mgr[8*k+j] + 1) : 4'd0;
      end
      wr(s, hk_arb_reg_model::OFS_SLOT + 7'(4 * k), w);
    end
  endtask

  task commit(int unsigned s);
    wr(s, hk_arb_reg_model::OFS_COMMIT, 32'h1);
  endtask

  // Polls ARB_STATUS until PENDING is 0; ok = 0 when that takes more than max_cycles.
  // waited: cycles from the call.
  task wait_swap(int unsigned s, int unsigned max_cycles, output bit ok,
                 output longint unsigned waited);
    bit [31:0] d;
    bit e;
    longint unsigned t0;
    t0 = hk_dv_cfg::cycle();
    ok = 1'b0;
    forever begin
      rd(s, hk_arb_reg_model::OFS_STATUS, d, e);
      waited = hk_dv_cfg::cycle() - t0;
      if (!e && !d[hk_arb_reg_model::ST_PENDING]) begin
        ok = 1'b1;
        return;
      end
      if (waited > 64'(max_cycles)) return;
    end
  endtask

  // The whole sequence; the swap must be seen done within max_cycles; SWAP_DONE is cleared.
  task program_all(int unsigned s, hk_arb_table t, int unsigned max_cycles, output bit ok);
    longint unsigned waited;
    wait_swap(s, max_cycles, ok, waited);
    if (!ok) return;
    write_live(s, t);
    write_shadow(s, t);
    commit(s);
    wait_swap(s, max_cycles, ok, waited);
    wr(s, hk_arb_reg_model::OFS_STATUS, 32'h1);
  endtask
endclass
