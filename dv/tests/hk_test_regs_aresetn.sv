// Hickory-AXI test regs_aresetn: the fabric reset alone during a register read
// (clock-conversion page, "Argument, fabric reset alone"; integration guide, "Resets"). Per
// round a read of CFG0 is started and aresetn is held low for 2 aclk cycles from the 0th to the
// 12th aclk cycle after its first access phase (each in turn) while presetn stays high. The
// transfer ends (PREADY) with CFG0's value (the configuration's NUM_MGR, NUM_SUB, DATA_W;
// registers chapter, "Register map") or with PSLVERR and PRDATA 0; after the release the next
// read of CFG0 returns the value without PSLVERR (checked by the test and by the scoreboard's
// register model). No AXI traffic runs.
class hk_test_regs_aresetn extends hk_test_base;
  localparam int unsigned MAX_DELAY = 12;
  int unsigned n_rounds;
  int unsigned n_value;
  int unsigned n_slverr;

  function new();
    super.new("regs_aresetn");
    n_rounds = 2 * (MAX_DELAY + 1);
    min_rd = 0;
    min_wr = 0;
    min_beats = 0;
  endfunction

  function bit [31:0] cfg0_value();
    return {16'(hk_dv_cfg::data_w), 8'(hk_dv_cfg::num_sub), 8'(hk_dv_cfg::num_mgr)};
  endfunction

  virtual task body();
    bit [31:0] d;
    bit e;
    for (int unsigned r = 0; r < n_rounds; r++) begin
      int unsigned k;
      k = r % (MAX_DELAY + 1);
      fork
        env.apb.read(hk_reg_model::OFS_CFG0, d, e);
        begin
          int unsigned n;
          n = 0;
          do begin
            @(posedge hk_dv_cfg::apb_vif.pclk);
            n++;
          end while (!(hk_dv_cfg::apb_vif.psel && hk_dv_cfg::apb_vif.penable) && n < 1000);
          wait_cycles(k);
          hk_dv_cfg::fabric_reset_req = 1'b1;
          wait_cycles(2);
          hk_dv_cfg::fabric_reset_req = 1'b0;
        end
      join
      if (e && d == '0) n_slverr++;
      else if (!e && d == cfg0_value()) n_value++;
      else
        error($sformatf(
              "round %0d (reset %0d cycles into the access): CFG0 read 0x%08h pslverr %0d,%s",
              r,
              k,
              d,
              e,
              " expected the register's value or PSLVERR with PRDATA 0"
              ));
      wait (hk_dv_cfg::reset_done_q);
      wait_cycles(urange(8, 16));
      env.reg_read(hk_reg_model::OFS_CFG0, d, e);
      if (d != cfg0_value() || e)
        error($sformatf(
              "round %0d: CFG0 0x%08h pslverr %0d after the fabric reset, expected 0x%08h",
              r,
              d,
              e,
              cfg0_value()
              ));
    end
  endtask

  virtual function void report();
    $display("HK_INFO %s: %0d rounds: %0d ended with CFG0's value, %0d with PSLVERR", name,
             n_rounds, n_value, n_slverr);
  endfunction
endclass
