// Hickory-AXI testbench: a consumer of the fabric observation (hk_fab_obs). The observer calls
// every listener once per aclk cycle, after it has sampled the cycle and formed its latency
// events, in registration order; on_reset() when the fabric reset falls.
typedef class hk_fab_obs;

virtual class hk_obs_listener;
  pure virtual function void obs_cycle(hk_fab_obs o);
  virtual function void obs_reset();
  endfunction
endclass
