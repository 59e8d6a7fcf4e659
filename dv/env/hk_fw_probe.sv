// Hickory-AXI testbench: the points in time of the firewall and the fault log, as they happen.
// The firewall and fault log page names a cycle for every verdict, commit point and log event
// ("Points in time", "Pipeline and timing"), so that a model which sees the firewall's input
// handshakes, its commit pulse and the events at the log's inputs predicts every verdict and
// every log record exactly. The taps bound to hk_fw and hk_fault_log (dv/tb/hk_fw_tap.sv,
// dv/tb/hk_flog_tap.sv) push one record per observation into this queue, stamped with the
// aclk cycle (hk_dv_cfg::cycle()); the scoreboard's firewall part takes them in cycle order.
// The records carry what happened at those inputs only (a handshake and its payload, a flag,
// an event and its record, a register-bus request); what the design should have done with
// them comes from the models.
class hk_fw_probe;
  typedef enum int {
    K_WAIT   = 0,  // a checker input's waiting flags changed (s_x_valid && !s_x_ready)
    K_REQ    = 1,  // a request handshake at a firewall input
    K_ACK    = 2,  // commit_ack of a firewall (the commit point)
    K_EVT    = 3,  // a fault event at the log's inputs (one record per source)
    K_RB_REQ = 4,  // a register-bus request (every block sees the shared bus)
    K_RB_ACK = 5,  // a register-bus acknowledge of the fault log's or a firewall's block
    K_RESET  = 6,  // the fabric reset was asserted
    K_FWD    = 7,  // a request handshake at a firewall output (m_aw / m_ar: allowed, forwarded)
    K_B      = 8,  // a B handshake at a firewall input (s_b: downstream or DECERR)
    K_RLAST  = 9,  // an R handshake with RLAST at a firewall input (s_r)
    K_WLAST  = 10  // a W handshake with WLAST at a firewall input (s_w)
  } kind_e;

  typedef struct {
    kind_e kind;
    longint unsigned c;
    int unsigned sub;  // firewall (K_WAIT, K_REQ, K_ACK)
    bit is_write;  // K_REQ, K_FWD: AW; K_RB_REQ: a write
    bit ar_wait;  // K_WAIT
    bit aw_wait;
    // K_REQ, K_FWD: fabric ID and the AX payload's fields (K_FWD: fid and atop only); K_B,
    // K_RLAST: the response's fabric ID.
    bit [15:0] fid;
    bit [63:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit lock;
    bit [2:0] prot;
    bit [5:0] atop;
    bit [15:0] mid;
    // K_EVT: one valid source of the cycle (one record per source): its index and record
    // (hk_fw.vh source record fields; addr, len, size, lock, prot, atop and mid above).
    int unsigned e_idx;
    bit [3:0] e_mgr;
    bit [1:0] e_cause;
    bit [3:0] e_region;
    bit [2:0] e_perm;  // the failed permission (cause 1)
    bit [2:0] e_proto;  // the protocol fault (cause 3)
    // K_RB_REQ / K_RB_ACK.
    bit [15:0] rb_addr;
    bit [31:0] rb_wdata;
    bit [3:0] rb_strb;
    bit [2:0] rb_prot;
    bit [31:0] rb_rdata;
    bit rb_err;
    int unsigned blk;  // K_RB_ACK: 0 fault log, 1 firewall registers
  } rec_t;

  static rec_t q[$];
  static int unsigned n_fw_taps;  // hk_fw instances that announced themselves
  static int unsigned n_flog_taps;
  static longint unsigned n_records;

  // A record with every field 0 (2-state fields of a fresh variable), of kind k in cycle c.
  static function rec_t blank(kind_e k, longint unsigned c);
    rec_t r;
    r.kind = k;
    r.c = c;
    return r;
  endfunction

  static function void push(rec_t r);
    q.push_back(r);
    n_records++;
  endfunction

  // Subordinate index of a firewall instance from its hierarchical name: the index of the
  // top level's per-subordinate generate block ("g_sub[<s>]"). Returns -1 when absent.
  static function int sub_of_path(string path);
    for (int i = 0; i + 6 < path.len(); i++) begin
      if (path.substr(i, i + 5) == "g_sub[") begin
        int v;
        int j;
        v = 0;
        j = i + 6;
        while (j < path.len() && path[j] >= "0" && path[j] <= "9") begin
          v = v * 10 + int'(path[j]) - 48;
          j++;
        end
        return (j > i + 6) ? v : -1;
      end
    end
    return -1;
  endfunction
endclass
