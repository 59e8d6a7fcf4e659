// Hickory-AXI testbench: passive monitor of the debug manager's AXI wires towards its manager
// node (the dbm_* wires of hk_xbar, fabric manager NUM_MGR; the architecture specification,
// "Fabric managers"). A client of the observing interface (hk_dv_cfg::dbm_vif): the interface
// calls it at every rising edge of aclk, so it has no process of its own. Each edge out of
// reset it
// - notes the first cycle of AWVALID, ARVALID and WVALID of the transaction in progress for the
//   debug manager's model (start latency, W not before AW),
// - checks that BREADY and RREADY are high (the debug manager never back-pressures responses:
//   the unit page, "Transfer"),
// - steps an hk_axi_mgr_monitor on the wires, whose requests and responses go through
//   hk_dbm_sink to the scoreboard as manager NUM_MGR's and to the debug manager's model.
typedef class hk_env;

class hk_dbm_mon extends hk_axi_client_pkg::hk_axi_client;
  virtual hk_axi_if vif;
  hk_axi_mgr_monitor mon;
  hk_dbg_model dbg;
  int unsigned port;
  int unsigned n_ready_low;  // cycles with BREADY or RREADY low out of reset
  protected bit ready_low_q;

  function new(hk_env owner, virtual hk_axi_if port_vif, hk_dbg_model model);
    hk_dbm_sink req;
    hk_dbm_sink rsp;
    vif = port_vif;
    dbg = model;
    port = hk_dv_cfg::dbg_idx;
    mon = new(
        "dbm.mon",
        vif,
        port,
        hk_dv_cfg::data_w,
        hk_dv_cfg::mgr_id_w,
        hk_dv_cfg::addr_w,
        hk_dv_cfg::user_w
    );
    req = new(owner, hk_env_sink::MGR_REQ, port, model);
    rsp = new(owner, hk_env_sink::MGR_RSP, port, model);
    mon.req_mbx = req;
    mon.rsp_mbx = rsp;
  endfunction

  // Registers the monitor with the interface; returns at once.
  function void start();
    vif.clients.push_back(this);
  endfunction

  virtual function void on_edge();
    longint unsigned c;
    bit low;
    if (!vif.mon_cb.aresetn) begin
      ready_low_q = 1'b0;
      return;
    end
    c = hk_dv_cfg::cycle();
    if (vif.mon_cb.awvalid) dbg.note_valid(0, c);
    if (vif.mon_cb.arvalid) dbg.note_valid(1, c);
    if (vif.mon_cb.wvalid) dbg.note_valid(2, c);
    low = !vif.mon_cb.bready || !vif.mon_cb.rready;
    if (low) n_ready_low++;
    if (low && !ready_low_q)
      dbg.wire_fault($sformatf(
                     "cycle %0d: BREADY %0d RREADY %0d at the debug manager (always 1 by its page)",
                     c,
                     vif.mon_cb.bready,
                     vif.mon_cb.rready
                     ));
    ready_low_q = low;
    mon.step();
  endfunction

  virtual function void on_reset();
    mon.flush();
  endfunction
endclass
