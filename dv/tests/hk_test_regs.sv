// Hickory-AXI test regs: the register block over APB, every access compared with the register
// model (the register map of the registers chapter and the configuration): ID, VERSION and
// CFG0-CFG3; reset values; writes to read-only registers ignored; paddr[1:0] ignored; PSLVERR
// and read data 0 on unmapped offsets; IRQ_ENABLE read-write with byte strobes; IRQ_STATUS set by
// a decode error and cleared by writing 1; irq with the enable off and on; FLOG_POP on an
// empty log; then a random sequence of reads and writes of every offset.
class hk_test_regs extends hk_test_base;
  localparam bit [15:0] MAPPED[14] = '{
      16'h000,
      16'h004,
      16'h008,
      16'h00C,
      16'h010,
      16'h014,
      16'h020,
      16'h024,
      16'h028,
      16'h030,
      16'h034,
      16'h038,
      16'h03C,
      16'h040
  };
  // Unmapped: holes of hk_regs' own range, offsets without a register in the debug manager's
  // and the snapshot's ranges, the range above 0x8000, and block ranges whose unit is not built
  // yet (answered after the register bus timeout).
  localparam bit [15:0] UNMAPPED[11] = '{
      16'h018,
      16'h01C,
      16'h02C,
      16'h044,
      16'h100,
      16'h3FC,
      16'h3414,
      16'h400C,
      16'h7FFC,
      16'h8000,
      16'hFFFC
  };
  int unsigned n_random;

  function new();
    super.new("regs");
    n_random   = 400;
    max_cycles = 100_000;
  endfunction

  task rd(bit [15:0] a);
    bit [31:0] d;
    bit e;
    env.reg_read(a, d, e);
  endtask

  // Field f of a register read, against the configuration value v (registers chapter).
  function void field(string what, bit [31:0] d, int unsigned lsb, int unsigned w, int unsigned v);
    bit [31:0] got;
    got = (d >> lsb) & ((32'd1 << w) - 1);
    if (got != (v & ((32'd1 << w) - 1)))
      error($sformatf("%s = %0d, the configuration gives %0d", what, got, v));
  endfunction

  // ID, VERSION and CFG0-CFG3 field by field, against the register map and the configuration
  // (independently of the register model, which the scoreboard also compares).
  task identification();
    bit [31:0] d;
    bit e;
    env.reg_read(hk_reg_model::OFS_ID, d, e);
    if (d != 32'h484B_4158 || e) error($sformatf("ID 0x%08h pslverr %0d", d, e));
    env.reg_read(hk_reg_model::OFS_VERSION, d, e);
    field("VERSION major", d, 24, 8, 0);
    field("VERSION minor", d, 16, 8, 1);
    field("VERSION patch", d, 0, 16, 0);
    env.reg_read(hk_reg_model::OFS_CFG0, d, e);
    field("CFG0 NUM_MGR", d, 0, 8, hk_dv_cfg::num_mgr);
    field("CFG0 NUM_SUB", d, 8, 8, hk_dv_cfg::num_sub);
    field("CFG0 DATA_W", d, 16, 16, hk_dv_cfg::data_w);
    env.reg_read(hk_reg_model::OFS_CFG1, d, e);
    field("CFG1 ADDR_W", d, 0, 8, hk_dv_cfg::addr_w);
    field("CFG1 MGR_ID_W", d, 8, 8, hk_dv_cfg::mgr_id_w);
    field("CFG1 remap entries", d, 16, 8, 1 << hk_dv_cfg::rid_w);
    field("CFG1 FID_W", d, 24, 8, hk_dv_cfg::fid_w);
    env.reg_read(hk_reg_model::OFS_CFG2, d, e);
    field("CFG2 MAX_OUT_RD", d, 0, 8, hk_dv_cfg::max_out_rd);
    field("CFG2 MAX_OUT_WR", d, 8, 8, hk_dv_cfg::max_out_wr);
    field("CFG2 W_ORDER_DEPTH", d, 16, 8, hk_dv_cfg::w_order_depth);
    field("CFG2 USER_W", d, 24, 8, hk_dv_cfg::user_w);
    // CFG3: fabric managers (the manager ports and the debug manager) and the debug manager's
    // fabric manager index (architecture specification, "Fabric managers").
    env.reg_read(hk_reg_model::OFS_CFG3, d, e);
    field("CFG3 NUM_FMGR", d, 0, 8, hk_dv_cfg::num_mgr + 1);
    field("CFG3 DBG_IDX", d, 8, 8, hk_dv_cfg::num_mgr);
    field("CFG3 bits 31:16", d, 16, 16, 0);
  endtask

  task decode_error(int unsigned m, bit is_write);
    hk_axi_txn t;
    bit ok;
    t = new_txn(m, is_write, rand_unmapped_addr(), 2'b01, 8'd0, 3'(max_size(m)), 16'd0);
    env.send(t);
    env.mgr[m].wait_done(t, ok, 5000);
    if (!ok) error($sformatf("decode error got no response: %s", t.sprint()));
  endtask

  virtual task body();
    bit [15:0] a;
    // Reset values and identification.
    identification();
    foreach (MAPPED[i]) rd(MAPPED[i]);
    env.check_irq();
    // paddr[1:0] is ignored.
    for (int unsigned b = 1; b < 4; b++) rd(16'h000 | 16'(b));
    for (int unsigned b = 1; b < 4; b++) rd(16'h008 | 16'(b));
    // Writes to read-only registers are ignored without error.
    for (int unsigned i = 0; i < 6; i++) begin
      env.reg_write(MAPPED[i], $urandom);
      rd(MAPPED[i]);
    end
    // Unmapped offsets: PSLVERR, read data 0.
    foreach (UNMAPPED[i]) begin
      rd(UNMAPPED[i]);
      env.reg_write(UNMAPPED[i], $urandom);
    end
    // IRQ_ENABLE with byte strobes.
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'h3, 4'b1110);
    rd(hk_reg_model::OFS_IRQ_ENABLE);
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'hFFFF_FFFF, 4'b0001);
    rd(hk_reg_model::OFS_IRQ_ENABLE);
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'h0);
    rd(hk_reg_model::OFS_IRQ_ENABLE);
    // Pop of an empty log is ignored.
    env.reg_write(hk_reg_model::OFS_DERR_LOG_POP, 32'h1);
    rd(hk_reg_model::OFS_DERR_LOG_STATUS);
    rd(hk_reg_model::OFS_DERR_LOG_INFO);
    // IRQ_STATUS from a decode error; irq with the enable off, then on; W1C.
    decode_error(0, 1'b0);
    rd(hk_reg_model::OFS_IRQ_STATUS);
    env.check_irq();
    env.reg_write(hk_reg_model::OFS_IRQ_ENABLE, 32'h1);
    env.check_irq();
    rd(hk_reg_model::OFS_DERR_LOG_STATUS);
    rd(hk_reg_model::OFS_DERR_LOG_INFO);
    rd(hk_reg_model::OFS_DERR_LOG_ADDR_LO);
    rd(hk_reg_model::OFS_DERR_LOG_ADDR_HI);
    env.reg_write(hk_reg_model::OFS_IRQ_STATUS, 32'h0);  // writing 0 clears nothing
    rd(hk_reg_model::OFS_IRQ_STATUS);
    env.check_irq();
    env.reg_write(hk_reg_model::OFS_IRQ_STATUS, 32'h1);
    rd(hk_reg_model::OFS_IRQ_STATUS);
    env.check_irq();
    env.reg_write(hk_reg_model::OFS_DERR_LOG_POP, 32'h0);
    rd(hk_reg_model::OFS_DERR_LOG_STATUS);
    rd(hk_reg_model::OFS_DERR_LOG_INFO);
    // A decode error from the last manager, a write.
    decode_error(hk_dv_cfg::num_mgr - 1, 1'b1);
    foreach (MAPPED[i]) rd(MAPPED[i]);
    env.check_irq();
    // Random accesses of mapped and unmapped offsets with random data, strobes and PPROT.
    for (int unsigned i = 0; i < n_random; i++) begin
      case ($urandom % 4)
        0: a = UNMAPPED[$urandom%11];
        1: a = 16'($urandom % 'h800);  // hk_regs' own range only
        default: a = MAPPED[$urandom%14] | 16'($urandom % 4);
      endcase
      env.apb.prot = 3'($urandom);
      if (chance(50)) rd(a);
      else env.reg_write(a, $urandom, 4'($urandom));
      if (chance(5)) decode_error($urandom % hk_dv_cfg::num_mgr, chance(50));
      if (chance(10)) env.check_irq();
    end
  endtask
endclass
