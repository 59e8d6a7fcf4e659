// Hickory-AXI reference model: the model's record of one transaction from its request at a
// manager port to its response there. It links the four observations (manager request,
// subordinate request, subordinate response, manager response), holds the routing decision
// and the expected subordinate-side header that the reference model computed, the fabric ID
// the subordinate saw, the expected read data (the memory image at the subordinate's AR
// handshake) and the latency stamps.
class hk_model_txn;
  // Byte-lane masks of a beat are 64 bits (512-bit bus); data is 512 bits.
  int unsigned uid;  // order of arrival at the scoreboard, for messages
  int unsigned mgr;  // source manager port
  bit is_write;
  bit [15:0] id;  // manager ID, masked to MGR_ID_W
  bit orphan;  // seen at a subordinate only (matches no manager request)

  hk_axi_txn mreq;  // request at the manager port (writes with all W beats)
  hk_axi_txn sreq;  // request at the subordinate port
  hk_axi_txn srsp;  // response at the subordinate port
  hk_axi_txn mrsp;  // response at the manager port

  // Routing decision of the model.
  bit to_err;  // answered by the manager's error responder (DECERR)
  int unsigned sub;  // destination subordinate when !to_err
  bit [3:0] region;  // AxREGION from the matching rule
  int rule;  // matching rule, -1 for a decode error

  // Expected header at the subordinate port (the manager request as the model transforms it).
  bit [63:0] x_addr;
  bit [7:0] x_len;
  bit [2:0] x_size;
  bit [1:0] x_burst;
  bit x_lock;
  bit [3:0] x_cache;
  bit [2:0] x_prot;
  bit [3:0] x_qos;
  // AxQOS values the QoS regulator allows at the subordinate (bit v: value v), and per assumed
  // phase of the regulator's window counter the values of that phase (hk_qos_model).
  bit [15:0] x_qos_ok;
  bit [15:0] x_qos_h[16];
  bit [3:0] x_region;
  bit [15:0] x_user;
  bit [5:0] x_atop;

  // Fabric ID at the subordinate port: {manager index, rid}.
  bit [15:0] fid;
  int unsigned rid;
  bit rid_held;  // counted in the model's rid tables until the subordinate
                 // response retires it
  bit out_counted;  // counted against its manager's outstanding limit (rid_issue)

  // Expected read data: one entry per beat, lanes of the manager port's bus. A lane in
  // exp_care is checked when its byte is known (exp_known); a lane that is neither known nor
  // unknown (exp_unk) has never been written and is learned from the first read of it.
  longint unsigned t_ar_sub;  // AR handshake cycle at the subordinate
  int unsigned lane_bytes;  // bus width of the snapshot lanes
  bit [511:0] exp_d[$];
  bit [63:0] exp_known[$];
  bit [63:0] exp_unk[$];
  bit [63:0] exp_care[$];
  bit [63:0] exp_addr0[$];  // address of lane 0 of each beat
  // A write that was in progress at the subordinate when the AR was taken: some prefix of
  // its beats, between inprog_kmin and inprog_kmax beats, had been applied.
  hk_axi_txn inprog;
  int unsigned inprog_bytes;  // bus width of the in-progress write
  int unsigned inprog_kmin;
  int unsigned inprog_kmax;
  bit inprog_unknown;  // the in-progress write has an effect the model cannot predict
  // On a port clocked faster than aclk two port edges share a cycle stamp, so the in-progress
  // write may have ended in the AR's cycle and the next write begun in it: inprog2 is that next
  // write, of which a prefix of inprog2_kmin..inprog2_kmax beats may be visible with inprog
  // complete.
  hk_axi_txn inprog2;
  int unsigned inprog2_kmin;
  int unsigned inprog2_kmax;
  bit inprog2_unknown;
  bit snapped;  // expected data captured
  bit snap_bad;  // the image could not be reconstructed (see hk_mem_image)
  bit resolved;  // no later write can change the expectation
  bit deferred;  // data seen, mismatch pending resolution
  bit data_checked;  // memory-image check done

  // Exclusive accesses and atomics (hk_exatom_model).
  bit excl;  // AxLOCK = 1 at the manager
  bit fab_excl;  // decided by the crossbar's exclusive monitor (no native exclusives)
  bit atomic;  // AWATOP != 0
  bit fab_atomic;  // executed by the crossbar's atomic engine (no native atomics)
  bit excl_pass;  // exclusive write: performed (model's decision where it is visible)
  bit excl_decided;
  bit excl_act;  // fabric exclusive write: its act at the crossbar's monitor is known
  bit [7:0] a_orig[16];  // atomic: expected original value at AWADDR (address order)
  bit [15:0] a_orig_known;  // bytes of a_orig the model knows
  bit a_orig_set;
  bit a_orig_err;  // fabric atomic: the engine's read had an error beat
  bit [1:0] a_first_err;  // the first error response of that read
  bit [1:0] a_rd_resp[$];  // the engine's read responses
  bit a_cmp_equal;  // AtomicCompare: the original equals the compare value
  bit a_write_due;  // the engine must write (no read error, compare not failed)
  bit a_illegal;  // fabric atomic the engine does not take: answered SLVERR, nothing below
  hk_model_txn rmw_rd;  // fabric atomic: the engine's read and write at the subordinate
  hk_model_txn rmw_wr;
  hk_model_txn rmw_of;  // an engine request: the atomic it belongs to

  // Firewall (hk_sb_fw): the verdict comes from the firewall-input handshakes of the request's
  // fabric pieces (fw_pieces of them; fw_judged so far); fw_open until all are judged.
  bit fw_open;
  int unsigned fw_pieces;
  int unsigned fw_judged;
  bit fw_allow;
  bit [1:0] fw_cause;
  int unsigned fw_region;
  longint unsigned fw_cycle;  // handshake cycle at the firewall input (first piece)
  bit fw_denied;  // denied: answered by the firewall with DECERR

  // Latency in cycles (-1 until known).
  longint lat_addr;  // AR or AW handshake at manager to the same at subordinate
  longint lat_wdata;  // first W beat at manager to first W beat at subordinate
  longint lat_rsp;  // first R beat (last B) at subordinate to the same at manager

  function new();
    rule = -1;
    lat_addr = -1;
    lat_wdata = -1;
    lat_rsp = -1;
  endfunction

  // "manager m, subordinate s, ID 0x.., address 0x.." for messages.
  function string where_str();
    string s;
    bit [63:0] a;
    a = (mreq != null) ? mreq.addr : ((sreq != null) ? sreq.addr : 64'd0);
    if (orphan) s = "manager ?";
    else s = $sformatf("manager %0d", mgr);
    if (to_err) s = {s, ", error responder"};
    else s = {s, $sformatf(", subordinate %0d", sub)};
    s = {s, $sformatf(", %s ID 0x%0h, address 0x%0h", is_write ? "write" : "read", id, a)};
    if (sreq != null) s = {s, $sformatf(", fabric ID 0x%0h", fid)};
    return s;
  endfunction
endclass
