// Hickory-AXI test drv_dbg: the C driver's debug-manager functions (hk_dbg_write, hk_dbg_read)
// against the RTL through the DPI-C bridge (debug manager unit page, "Transfer"; registers
// chapter, "Debug manager registers"). Three transfers, each written and then read back by the
// program's DBG step with the same attributes:
// - an INCR burst of 4 full-width beats to subordinate 0: both return HK_OK with RESP OKAY,
//   RBEATS = 4, and the read-back words equal the reference model's memory image of those
//   bytes after the write (which the scoreboard updated from the debug manager's write at the
//   subordinate), and the words written;
// - the same to an address that no rule maps: both return HK_E_RESP with RESP DECERR (the
//   transfer ends without hanging);
// - a WRAP burst of 3 beats (illegal length): both return HK_E_BAD_PROG, nothing is issued.
class hk_test_drv_dbg extends hk_test_drv_smoke;
  localparam int unsigned STEP_DBG = 3;
  localparam int unsigned P_DBG_ADDR_LO = 0;
  localparam int unsigned P_DBG_ADDR_HI = 1;
  localparam int unsigned P_DBG_LEN = 2;
  localparam int unsigned P_DBG_SIZE = 3;
  localparam int unsigned P_DBG_BURST = 4;
  localparam int unsigned P_DBG_PROT = 5;
  localparam int unsigned P_DBG_WDATA = 8;
  localparam int HK_E_BAD_PROG = -8;
  localparam int HK_E_RESP = -9;

  function new();
    super.new("drv_dbg");
    max_cycles = 1_000_000;
    // Its traffic is the debug manager's (checked by the debug-manager model), none at the
    // manager ports.
    min_rd = 0;
    min_wr = 0;
    min_beats = 0;
  endfunction

  // One DBG step; returns the write's and the read's codes and RESP, and the read words.
  task dbg_step(bit [63:0] addr, int unsigned len, int unsigned burst, bit [31:0] wdata[$],
                output int rc_w, output int rc_r, output bit [31:0] resp_w,
                output bit [31:0] resp_r, output bit [31:0] rbeats, output bit [31:0] rdata[$]);
    int rc;
    drv.set_param(P_DBG_ADDR_LO, addr[31:0]);
    drv.set_param(P_DBG_ADDR_HI, addr[63:32]);
    drv.set_param(P_DBG_LEN, len);
    drv.set_param(P_DBG_SIZE, $clog2(hk_dv_cfg::data_w / 8));
    drv.set_param(P_DBG_BURST, burst);
    drv.set_param(P_DBG_PROT, 32'b010);
    foreach (wdata[i]) drv.set_param(P_DBG_WDATA + i, wdata[i]);
    drv.run_step(STEP_DBG, rc);
    rc_w = int'(drv.take());
    void'(drv.take());  // DBG_STATUS
    resp_w = drv.take();
    rc_r   = int'(drv.take());
    void'(drv.take());
    resp_r = drv.take();
    rbeats = drv.take();
    rdata.delete();
    foreach (wdata[i]) rdata.push_back(drv.take());
  endtask

  virtual task body();
    int rc;
    int rc_w;
    int rc_r;
    bit [31:0] resp_w;
    bit [31:0] resp_r;
    bit [31:0] rbeats;
    bit [31:0] wdata[$];
    bit [31:0] rdata[$];
    bit [63:0] addr;
    int unsigned wpb;
    int unsigned len;
    drv = new(env, pe);
    drv.raw_err_ok = 1'b0;
    do_init();
    wpb  = hk_dv_cfg::data_w / 32;
    len  = 3;
    addr = page_addr0(5) + 64'h100;
    for (int unsigned i = 0; i < (len + 1) * wpb; i++) wdata.push_back($urandom);
    dbg_step(addr, len, 1, wdata, rc_w, rc_r, resp_w, resp_r, rbeats, rdata);
    expect_rc(rc_w, "hk_dbg_write");
    expect_rc(rc_r, "hk_dbg_read");
    if (resp_w != 0 || resp_r != 0 || rbeats != len + 1)
      error(
          $sformatf(
          "RESP %0d / %0d, RBEATS %0d, expected OKAY and %0d beats", resp_w, resp_r, rbeats, len + 1
          ));
    for (int unsigned i = 0; i < (len + 1) * wpb; i++) begin
      hk_mem_image::word_t w;
      bit [63:0] a;
      bit [31:0] x;
      a = addr + 64'(4 * i);
      w = env.model.mem[0].get_cur(a >> 3);
      x = w.d[32*a[2]+:32];
      if (w.known[4*a[2]+:4] != 4'hF)
        error($sformatf("the model's image does not know the bytes at 0x%0h after the write", a));
      else if (rdata[i] != x)
        error($sformatf(
              "read-back word %0d at 0x%0h: 0x%08h, the model's image 0x%08h", i, a, rdata[i], x));
      if (rdata[i] != wdata[i])
        error($sformatf(
              "read-back word %0d at 0x%0h: 0x%08h, written 0x%08h", i, a, rdata[i], wdata[i]));
    end
    // Decode error: reported, no hang.
    dbg_step(rand_unmapped_addr() & ~64'hFFF, 0, 1, wdata[0:wpb-1], rc_w, rc_r, resp_w, resp_r,
             rbeats, rdata);
    if (rc_w != HK_E_RESP || rc_r != HK_E_RESP || resp_w != 3 || resp_r != 3)
      error($sformatf(
            "unmapped address: codes %0d / %0d, RESP %0d / %0d, expected %0d, DECERR",
            rc_w,
            rc_r,
            resp_w,
            resp_r,
            HK_E_RESP
            ));
    // Illegal attributes: refused before anything is issued.
    dbg_step(addr, 2, 2, wdata[0:3*wpb-1], rc_w, rc_r, resp_w, resp_r, rbeats, rdata);
    if (rc_w != HK_E_BAD_PROG || rc_r != HK_E_BAD_PROG)
      error($sformatf("WRAP of 3 beats: codes %0d / %0d, expected %0d", rc_w, rc_r, HK_E_BAD_PROG));
  endtask

  function bit [63:0] page_addr0(int unsigned k);
    int r;
    r = hk_dv_cfg::rule_of_sub(0);
    return hk_dv_cfg::rule_base[r] + 64'(k) * 64'(PAGE_BYTES);
  endfunction
endclass
