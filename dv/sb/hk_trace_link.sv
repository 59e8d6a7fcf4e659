// Hickory-AXI testbench: the link between trace events and the transactions the scoreboard
// recorded at the manager ports. It keeps, per manager and direction, every request (in
// address-handshake order) and every response (in completion order) that the manager monitors
// reported. On a manager port at the fabric width and the fabric clock the fabric-side AXI is
// the port itself and the remapper issues requests into the crossbar in the manager's order
// (architecture, "Ordering rules" 1), so the k-th request event of a manager and direction at
// the crossbar (or its error responder) is the k-th request at the port, and the k-th
// response event the k-th response there; on other ports a converter splits or delays them
// and the link is not used.
class hk_trace_link extends hk_env_tap;
  localparam int unsigned NM = 8;
  hk_axi_txn req[NM][2][$];  // [m][is_write]
  hk_axi_txn rsp[NM][2][$];

  virtual function void observed(int unsigned kind, int unsigned port, hk_axi_txn t);
    int unsigned d;
    d = t.is_write ? 1 : 0;
    if (kind == hk_env_sink::MGR_REQ) begin
      int i;
      // Writes are reported with their last W beat: keep address-handshake order.
      i = req[port][d].size();
      while (i > 0 && req[port][d][i-1].t_req > t.t_req) i--;
      req[port][d].insert(i, t);
    end else if (kind == hk_env_sink::MGR_RSP) begin
      rsp[port][d].push_back(t);
    end
  endfunction

  // Manager m's port is at the fabric width on the fabric clock (no converter).
  static function bit direct(int unsigned m);
    return hk_dv_cfg::mgr_port_data_w[m] == hk_dv_cfg::data_w && !hk_dv_cfg::mgr_port_async[m];
  endfunction
endclass
