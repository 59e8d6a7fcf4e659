// Hickory-AXI testbench: the receiver of one report stream of the debug manager's passive
// monitor (hk_dbm_mon): like hk_env_sink it hands each request or response to the environment
// (the scoreboard takes it as fabric manager NUM_MGR's), then to the debug manager's
// register-level model (hk_dbg_model), which checks the header and W beats against the
// registers and applies the completion.
typedef class hk_env;

class hk_dbm_sink extends hk_env_sink;
  hk_dbg_model dbg;

  function new(hk_env owner, int unsigned stream, int unsigned port_index, hk_dbg_model model);
    super.new(owner, stream, port_index);
    dbg = model;
  endfunction

  virtual function void put_now(hk_axi_txn t);
    super.put_now(t);
    if (dbg == null) return;
    if (kind == MGR_REQ) dbg.request(t);
    else dbg.response(t);
  endfunction
endclass
