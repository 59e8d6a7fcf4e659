// Hickory-AXI testbench: a listener of the environment's monitor reports (manager and
// subordinate requests and responses, as hk_env_sink kinds), called by hk_env after the
// scoreboard has taken each report. The trace link (hk_trace_link) uses it to pair trace
// events with the transactions the scoreboard recorded.
virtual class hk_env_tap;
  pure virtual function void observed(int unsigned kind, int unsigned port, hk_axi_txn t);
endclass
