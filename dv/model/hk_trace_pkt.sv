// Hickory-AXI testbench: one trace packet (trace page, "Packet format"): the fields of a
// 128-bit ring entry, packed and unpacked by the specification's word layout, and the cycle
// and source of the event it stands for (expected packets of hk_trace_model).
class hk_trace_pkt;
  // Fields.
  bit [31:0] time_v;  // TIME
  bit [2:0] typ;  // TYPE
  bit derr;  // DERR
  bit [2:0] mgr;  // MGR
  bit lat_valid;  // LAT_VALID
  bit [2:0] sub;  // SUB
  bit [1:0] resp;  // RESP
  bit [1:0] burst;  // BURST
  bit [7:0] id;  // ID
  bit [7:0] len;  // LEN
  bit [39:0] addr;  // ADDR (LOST: the count in [31:0])
  bit [2:0] size;  // SIZE
  bit [15:0] latency;  // LATENCY
  // Bits of the entry that the format defines as 0 and were not (decoded packets).
  bit [127:0] bad_zero;
  // Expected packets: the event's cycle (testbench counter) and source, 4m + {0 WR_REQ,
  // 1 RD_REQ, 2 WR_RSP, 3 RD_RSP}.
  longint unsigned cyc;
  int unsigned src;
  int unsigned seq;  // position among the admitted events of its source
  int unsigned ev_idx;  // position among all events of its source since reset
  bit matched;

  function bit is_marker();
    return typ == hk_perf_map::PKT_LOST;
  endfunction

  function bit is_req();
    return typ == hk_perf_map::PKT_WR_REQ || typ == hk_perf_map::PKT_RD_REQ;
  endfunction

  function int unsigned src_of();
    return 4 * int'(mgr) + int'(typ) - 1;
  endfunction

  function bit [127:0] pack();
    bit [127:0] e;
    e = '0;
    e[31:0] = time_v;
    e[34:32] = typ;
    e[35] = derr;
    e[38:36] = mgr;
    e[39] = lat_valid;
    e[42:40] = sub;
    e[45:44] = resp;
    e[47:46] = burst;
    e[55:48] = id;
    e[63:56] = len;
    e[95:64] = addr[31:0];
    e[103:96] = addr[39:32];
    e[106:104] = size;
    e[127:112] = latency;
    return e;
  endfunction

  // Fields from an entry; bits that the packet type leaves unused must be 0.
  function void unpack(bit [127:0] e);
    bit [127:0] used;
    time_v = e[31:0];
    typ = e[34:32];
    derr = e[35];
    mgr = e[38:36];
    lat_valid = e[39];
    sub = e[42:40];
    resp = e[45:44];
    burst = e[47:46];
    id = e[55:48];
    len = e[63:56];
    addr = {e[103:96], e[95:64]};
    size = e[106:104];
    latency = e[127:112];
    used = 128'h0;
    used[34:0] = '1;  // TIME, TYPE
    case (typ)
      hk_perf_map::PKT_WR_REQ, hk_perf_map::PKT_RD_REQ: begin
        used[38:35]  = '1;  // DERR, MGR
        used[42:40]  = '1;  // SUB
        used[63:46]  = '1;  // BURST, ID, LEN
        used[106:64] = '1;  // ADDR, SIZE
      end
      hk_perf_map::PKT_WR_RSP, hk_perf_map::PKT_RD_RSP: begin
        used[39:36]   = '1;  // MGR, LAT_VALID
        used[45:44]   = '1;  // RESP
        used[55:48]   = '1;  // ID
        used[127:112] = '1;  // LATENCY
      end
      hk_perf_map::PKT_LOST: used[95:64] = '1;  // count
      default: used = '1;  // an undefined type: reported by the decoder
    endcase
    bad_zero = e & ~used;
  endfunction

  function bit same_fields(hk_trace_pkt o);
    return pack() == o.pack();
  endfunction

  static function string type_name(bit [2:0] t);
    case (t)
      hk_perf_map::PKT_WR_REQ: return "WR_REQ";
      hk_perf_map::PKT_RD_REQ: return "RD_REQ";
      hk_perf_map::PKT_WR_RSP: return "WR_RSP";
      hk_perf_map::PKT_RD_RSP: return "RD_RSP";
      hk_perf_map::PKT_LOST: return "LOST";
      default: return $sformatf("type %0d", t);
    endcase
  endfunction

  function string sprint();
    if (is_marker()) return $sformatf("LOST time %0d count %0d", time_v, addr[31:0]);
    if (is_req())
      return $sformatf(
          "%s time %0d mgr %0d %s id 0x%0h addr 0x%0h len %0d size %0d burst %0d",
          type_name(
              typ
          ),
          time_v,
          mgr,
          derr ? "DERR" : $sformatf(
              "sub %0d", sub
          ),
          id,
          addr,
          len,
          size,
          burst
      );
    return $sformatf(
        "%s time %0d mgr %0d id 0x%0h resp %0d latency %s",
        type_name(
            typ
        ),
        time_v,
        mgr,
        id,
        resp,
        lat_valid ? $sformatf(
            "%0d", latency
        ) : "none"
    );
  endfunction
endclass
