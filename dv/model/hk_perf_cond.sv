// Hickory-AXI reference model: the conditions of one performance-monitor source (one port and
// direction) in one cycle, as the performance monitor page's table "Observation points" defines
// them, formed by hk_perf_model from the testbench's observation (hk_fab_obs).
class hk_perf_cond;
  bit beat;  // BEAT: a data beat at the observation point
  bit req;  // REQ: a request at an arbiter
  bit addr_v;  // ADDR_V
  bit data_v;  // DATA_V
  bit lost;  // LOST
  bit worder;  // WORDER
  bit remap;  // REMAP
  bit rob;  // ROB
  bit qos;  // QOS: not formed (hk_perf_env checks the design's count against the QoS model)
  bit fw;  // FW: not formed (hk_perf_env checks the design's count against the denials)
  bit own_used;  // OWN_USED
  bit own_unu;  // OWN_UNU
  bit other;  // OTHER
  bit txn;  // TXN: an address handshake, with its fields
  bit [15:0] txn_id;
  bit [3:0] txn_qos;
  bit [63:0] txn_addr;
  int unsigned txn_beats;  // AxLEN + 1
  bit lat;  // LAT: a latency event, with its cycles and the completing beat's ID
  int unsigned lat_cycles;
  bit [15:0] lat_id;

  function void clear();
    beat = 0;
    req = 0;
    addr_v = 0;
    data_v = 0;
    lost = 0;
    worder = 0;
    remap = 0;
    rob = 0;
    qos = 0;
    fw = 0;
    own_used = 0;
    own_unu = 0;
    other = 0;
    txn = 0;
    txn_id = 0;
    txn_qos = 0;
    txn_addr = 0;
    txn_beats = 0;
    lat = 0;
    lat_cycles = 0;
    lat_id = 0;
  endfunction
endclass
