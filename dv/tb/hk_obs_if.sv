// Hickory-AXI testbench: the fabric-internal observation points of the performance monitor and
// the trace, as their unit pages name them (performance monitor page, "Observation points";
// trace page, "Events and observation points"), at fixed maximum widths. The testbench top
// connects every field to the named signals of hk_xbar (hierarchical references, low bits;
// the rest tied to 0). The unit's own counters, pipelines and state are never connected: the
// testbench counts from these signals itself.
//
// Everything is on aclk. mon_cb samples every signal in the step before the rising edge, like
// the port interfaces' monitors, so a client called on the clocking event sees the values of
// the cycle that ends at that edge; hk_dv_cfg::cycle() is that cycle's number.
// Clients register in the clients queue and are called once per rising edge of aclk from one
// static block (no class process waits on the interface).
interface hk_obs_if (
    input logic aclk,
    input logic aresetn
);
  localparam int unsigned NM = 8;  // most managers
  localparam int unsigned NS = 8;  // most subordinates
  localparam int unsigned NFM = NM + 1;  // most fabric managers: the ports and the debug manager

  // Manager m's fabric-side AXI (hk_xbar g_mgr[m].mgc_*), the fabric width.
  logic [  NM-1:0]          m_awvalid;
  logic [  NM-1:0]          m_awready;
  logic [  NM-1:0][   15:0] m_awid;
  logic [  NM-1:0][   63:0] m_awaddr;
  logic [  NM-1:0][    7:0] m_awlen;
  logic [  NM-1:0][    3:0] m_awqos;
  logic [  NM-1:0][    5:0] m_awatop;
  logic [  NM-1:0]          m_wvalid;
  logic [  NM-1:0]          m_wready;
  logic [  NM-1:0]          m_bvalid;
  logic [  NM-1:0]          m_bready;
  logic [  NM-1:0][   15:0] m_bid;
  logic [  NM-1:0][    1:0] m_bresp;
  logic [  NM-1:0]          m_arvalid;
  logic [  NM-1:0]          m_arready;
  logic [  NM-1:0][   15:0] m_arid;
  logic [  NM-1:0][   63:0] m_araddr;
  logic [  NM-1:0][    7:0] m_arlen;
  logic [  NM-1:0][    3:0] m_arqos;
  logic [  NM-1:0]          m_rvalid;
  logic [  NM-1:0]          m_rready;
  logic [  NM-1:0][   15:0] m_rid;
  logic [  NM-1:0][    1:0] m_rresp;
  logic [  NM-1:0]          m_rlast;

  // Manager node m towards the request crossbar (top_aw_* / top_ar_*): handshake, decoded
  // subordinate and the AX payload fields (architecture, "Fabric channels").
  logic [  NM-1:0]          x_awvalid;
  logic [  NM-1:0]          x_awready;
  logic [  NM-1:0][    3:0] x_awsub;
  logic [  NM-1:0][   63:0] x_awaddr;
  logic [  NM-1:0][    7:0] x_awlen;
  logic [  NM-1:0][    2:0] x_awsize;
  logic [  NM-1:0][    1:0] x_awburst;
  logic [  NM-1:0][   15:0] x_awmid;
  logic [  NM-1:0]          x_arvalid;
  logic [  NM-1:0]          x_arready;
  logic [  NM-1:0][    3:0] x_arsub;
  logic [  NM-1:0][   63:0] x_araddr;
  logic [  NM-1:0][    7:0] x_arlen;
  logic [  NM-1:0][    2:0] x_arsize;
  logic [  NM-1:0][    1:0] x_arburst;
  logic [  NM-1:0][   15:0] x_armid;

  // Manager node m's decode-error events (the error responder takes a request): write and read.
  logic [  NM-1:0]          d_awvalid;
  logic [  NM-1:0][   63:0] d_awaddr;
  logic [  NM-1:0][   15:0] d_awid;
  logic [  NM-1:0]          d_arvalid;
  logic [  NM-1:0][   63:0] d_araddr;
  logic [  NM-1:0][   15:0] d_arid;

  // Manager m's QoS regulator towards its node (hk_xbar g_mgr[m].qsg_*): the request valid
  // that the regulator presents and the node's ready (QoS regulator page, "Handshakes").
  logic [  NM-1:0]          q_awvalid;
  logic [  NM-1:0]          q_awready;
  logic [  NM-1:0]          q_arvalid;
  logic [  NM-1:0]          q_arready;

  // Manager node m's stall outputs.
  logic [  NM-1:0]          rd_stall_full;
  logic [  NM-1:0]          rd_stall_dest;
  logic [  NM-1:0]          rd_stall_space;
  logic [  NM-1:0]          wr_stall_full;

  // Subordinate s's fabric-side streams (top_sub_*), between the crossbars and hk_sub_node.
  logic [  NS-1:0]          s_awvalid;
  logic [  NS-1:0]          s_awready;
  logic [  NS-1:0][   15:0] s_awid;
  logic [  NS-1:0][   63:0] s_awaddr;
  logic [  NS-1:0][    7:0] s_awlen;
  logic [  NS-1:0][    3:0] s_awqos;
  logic [  NS-1:0]          s_wvalid;
  logic [  NS-1:0]          s_wready;
  logic [  NS-1:0]          s_arvalid;
  logic [  NS-1:0]          s_arready;
  logic [  NS-1:0][   15:0] s_arid;
  logic [  NS-1:0][   63:0] s_araddr;
  logic [  NS-1:0][    7:0] s_arlen;
  logic [  NS-1:0][    3:0] s_arqos;
  logic [  NS-1:0]          s_rvalid;
  logic [  NS-1:0]          s_rready;

  // Arbiter exports of hk_xbar_req, index a = 2s (AW of s) or 2s + 1 (AR of s): request and
  // taken vectors over the fabric managers (bit m: fabric manager m, the debug manager last),
  // first-level grant, slot owner (one-hot or zero), reserved; W-order wait, bit m of wow[s].
  logic [2*NS-1:0][NFM-1:0] arb_req;
  logic [2*NS-1:0][NFM-1:0] arb_take;
  logic [2*NS-1:0]          arb_lvl1;
  logic [2*NS-1:0][NFM-1:0] arb_owner;
  logic [2*NS-1:0]          arb_reserved;
  logic [  NS-1:0][NFM-1:0] wow;

  // Every fabric manager's request at the request crossbar's input (top_aw_* / top_ar_*, the
  // debug manager's node last): valid, ready and decoded subordinate. A request of fabric
  // manager k waits at the arbiter of its subordinate while valid, and is taken there in the
  // cycle of its handshake.
  logic [ NFM-1:0]          f_awvalid;
  logic [ NFM-1:0]          f_awready;
  logic [ NFM-1:0][    3:0] f_awsub;
  logic [ NFM-1:0]          f_arvalid;
  logic [ NFM-1:0]          f_arready;
  logic [ NFM-1:0][    3:0] f_arsub;

  // Shared time base (top_time).
  logic [    31:0]          time_base;

  // Register bus (hk_regs to the blocks) and the acknowledges of the two observed blocks.
  logic                     rb_req;
  logic                     rb_write;
  logic [    15:0]          rb_addr;
  logic [    31:0]          rb_wdata;
  logic [     3:0]          rb_strb;
  logic                     rb_ack_perf;
  logic                     rb_err_perf;
  logic                     rb_ack_trace;
  logic                     rb_err_trace;
  // Interrupt event pulses of the two units (irq_evt of hk_regs).
  logic                     irq_perf;
  logic                     irq_trace;
  // The trace's trigger inputs (one-cycle pulses).
  logic                     trig_fault;
  logic                     trig_perf;

  clocking mon_cb @(posedge aclk);
    default input #1step;
    input aresetn;
    input m_awvalid, m_awready, m_awid, m_awaddr, m_awlen, m_awqos, m_awatop;
    input m_wvalid, m_wready, m_bvalid, m_bready, m_bid, m_bresp;
    input m_arvalid, m_arready, m_arid, m_araddr, m_arlen, m_arqos;
    input m_rvalid, m_rready, m_rid, m_rresp, m_rlast;
    input x_awvalid, x_awready, x_awsub, x_awaddr, x_awlen, x_awsize, x_awburst, x_awmid;
    input x_arvalid, x_arready, x_arsub, x_araddr, x_arlen, x_arsize, x_arburst, x_armid;
    input d_awvalid, d_awaddr, d_awid, d_arvalid, d_araddr, d_arid;
    input q_awvalid, q_awready, q_arvalid, q_arready;
    input rd_stall_full, rd_stall_dest, rd_stall_space, wr_stall_full;
    input s_awvalid, s_awready, s_awid, s_awaddr, s_awlen, s_awqos, s_wvalid, s_wready;
    input s_arvalid, s_arready, s_arid, s_araddr, s_arlen, s_arqos, s_rvalid, s_rready;
    input arb_req, arb_take, arb_lvl1, arb_owner, arb_reserved, wow;
    input f_awvalid, f_awready, f_awsub, f_arvalid, f_arready, f_arsub;
    input time_base;
    input rb_req, rb_write, rb_addr, rb_wdata, rb_strb;
    input rb_ack_perf, rb_err_perf, rb_ack_trace, rb_err_trace, irq_perf, irq_trace;
    input trig_fault, trig_perf;
  endclocking

  hk_axi_client_pkg::hk_axi_client clients[$];

  always @(mon_cb) begin : p_clients_edge
    foreach (clients[i]) clients[i].on_edge();
  end

  always @(negedge aresetn) begin : p_clients_reset
    foreach (clients[i]) clients[i].on_reset();
  end
endinterface
