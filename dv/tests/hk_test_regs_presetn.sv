// Hickory-AXI test regs_presetn: presetn alone during a register read (integration guide,
// "Resets": presetn resets the APB side of the clock converter, the register block is reset by
// aresetn only; clock-conversion page, "Argument, presetn alone"). IRQ_ENABLE is written 0x10;
// then per round a read is started (of ID, CFG0 or IRQ_ENABLE in turn) and presetn is held low
// for 2 pclk cycles from the 0th to the 3rd pclk cycle of its access phase (each in turn); the
// cut transfer is gone on the pins. After the release, ID and IRQ_ENABLE are read: ID is
// 0x484B4158 and IRQ_ENABLE still 0x10 (registers chapter, "Register map"), checked by the test
// and by the scoreboard's register model; the fabric side carries no traffic.
class hk_test_regs_presetn extends hk_test_base;
  localparam bit [31:0] IRQ_EN_VALUE = 32'h0000_0010;
  localparam bit [31:0] ID_VALUE = 32'h484B_4158;
  int unsigned n_rounds;

  function new();
    super.new("regs_presetn");
    n_rounds = 12;
    min_rd = 0;
    min_wr = 0;
    min_beats = 0;
  endfunction

  task pclk_cycles(int unsigned n);
    repeat (n) @(posedge hk_dv_cfg::apb_vif.pclk);
  endtask

  // Starts a read of addr and holds presetn low for 2 pclk cycles from pclk cycle k of its
  // access phase.
  task cut_read(bit [15:0] addr, int unsigned k);
    bit [31:0] d;
    bit e;
    fork
      env.apb.read(addr, d, e);
      begin
        int unsigned n;
        n = 0;
        do begin
          pclk_cycles(1);
          n++;
        end while (!(hk_dv_cfg::apb_vif.psel && hk_dv_cfg::apb_vif.penable) && n < 1000);
        pclk_cycles(k);
        if (hk_dv_cfg::apb_vif.pready)
          error($sformatf("the read of 0x%03h ended before pclk cycle %0d of its access", addr, k));
        hk_dv_cfg::apb_reset_req = 1'b1;
        pclk_cycles(2);
        hk_dv_cfg::apb_reset_req = 1'b0;
      end
    join
    wait (hk_dv_cfg::reset_done_q);
  endtask

  virtual task body();
    bit [31:0] d;
    bit e;
    bit [15:0] cut_addr[3];
    cut_addr = '{hk_reg_model::OFS_ID, hk_reg_model::OFS_CFG0, hk_reg_model::OFS_IRQ_ENABLE};
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, IRQ_EN_VALUE);
    env.reg_read(hk_reg_model::OFS_IRQ_ENABLE, d, e);
    if (d != IRQ_EN_VALUE || e) error($sformatf("IRQ_ENABLE 0x%08h pslverr %0d", d, e));
    for (int unsigned r = 0; r < n_rounds; r++) begin
      cut_read(cut_addr[r%3], r % 4);
      pclk_cycles(urange(0, 8));
      env.reg_read(hk_reg_model::OFS_ID, d, e);
      if (d != ID_VALUE || e)
        error($sformatf(
              "round %0d: ID 0x%08h pslverr %0d after presetn, expected 0x%08h", r, d, e, ID_VALUE
              ));
      env.reg_read(hk_reg_model::OFS_IRQ_ENABLE, d, e);
      if (d != IRQ_EN_VALUE || e)
        error($sformatf(
              "round %0d: IRQ_ENABLE 0x%08h pslverr %0d after presetn, expected 0x%08h",
              r,
              d,
              e,
              IRQ_EN_VALUE
              ));
    end
  endtask
endclass
