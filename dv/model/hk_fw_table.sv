// Hickory-AXI reference model: one subordinate's firewall table (firewall and fault log page,
// sections "Regions", "Verdict", "Bad input", "Configuration check"; register map, "Firewall
// registers"). The same class holds the shadow table as software wrote it (register words,
// 32-bit BASE and LIMIT) and, after load(), the table in force (the loaded form: a region past
// the address space disabled, a LIMIT past it cut to the last page).
// Verdict: allow = !(|deny) && ((|hit) || DEFAULT_ALLOW), the most restrictive region wins;
// the cause of a denial is the lowest denying region, else "no region" (default deny).
class hk_fw_table;
  localparam int unsigned MAX_REGIONS = 16;
  // Admission bits (REGION_CTRL bits [6:1]).
  localparam int unsigned ADM_SECURE = 0;
  localparam int unsigned ADM_NONSECURE = 1;
  localparam int unsigned ADM_PRIV = 2;
  localparam int unsigned ADM_UNPRIV = 3;
  localparam int unsigned ADM_DATA = 4;
  localparam int unsigned ADM_INSTR = 5;
  // Fault causes (record INFO[3:2]).
  localparam bit [1:0] CAUSE_DECERR = 2'd0;
  localparam bit [1:0] CAUSE_REGION = 2'd1;
  localparam bit [1:0] CAUSE_NONE = 2'd2;
  localparam bit [1:0] CAUSE_PROTO = 2'd3;  // protocol fault, the PROTO field says which
  // The failed permission of the lowest denying region (record PERM, cause 1): the first of
  // these checks that fails, in this order.
  localparam bit [2:0] PERM_NONE = 3'd0;
  localparam bit [2:0] PERM_MASK = 3'd1;  // the manager's read or write mask bit
  localparam bit [2:0] PERM_SECURE = 3'd2;  // AxPROT[1] admission
  localparam bit [2:0] PERM_PRIV = 3'd3;  // AxPROT[0] admission
  localparam bit [2:0] PERM_INSTR = 3'd4;  // AxPROT[2] admission
  // Protocol faults (record PROTO, cause 3).
  localparam bit [2:0] PROTO_NONE = 3'd0;
  localparam bit [2:0] PROTO_MGR_4K = 3'd1;  // a burst crosses 4 KB, at a manager port
  localparam bit [2:0] PROTO_WLAST = 3'd2;  // W beats not AWLEN + 1, at a manager port
  localparam bit [2:0] PROTO_FW_4K = 3'd3;  // a burst crosses 4 KB, at a firewall

  int unsigned n_regions;
  int unsigned num_mgr;  // fabric managers (NUM_FMGR): the manager ports and the debug manager
  int unsigned addr_w;

  bit default_allow;
  bit en[MAX_REGIONS];
  bit [31:0] base[MAX_REGIONS];  // first page
  bit [31:0] limit[MAX_REGIONS];  // last page, inclusive
  bit [15:0] rd_mask[MAX_REGIONS];  // bit m: fabric manager m may read
  bit [15:0] wr_mask[MAX_REGIONS];  // bit m: fabric manager m may write
  bit [5:0] adm[MAX_REGIONS];

  // Configuration check of the table (valid after load()).
  bit [15:0] overlap_map;
  bit [15:0] bad_map;

  function new(int unsigned n_regions, int unsigned num_mgr, int unsigned addr_w);
    this.n_regions = n_regions;
    this.num_mgr = num_mgr;
    this.addr_w = addr_w;
    reset();
  endfunction

  // The reset table's default action: the firewall's RESET_ALLOW parameter (the node's
  // FW_RESET_ALLOW, HK_FW_RESET_ALLOW of the configuration).
  bit reset_allow = 1'b1;

  // Reset table: every region disabled with every field 0, DEFAULT_ALLOW = RESET_ALLOW.
  function void reset();
    default_allow = reset_allow;
    for (int unsigned r = 0; r < MAX_REGIONS; r++) begin
      en[r] = 1'b0;
      base[r] = '0;
      limit[r] = '0;
      rd_mask[r] = '0;
      wr_mask[r] = '0;
      adm[r] = '0;
    end
    overlap_map = '0;
    bad_map = '0;
  endfunction

  function hk_fw_table copy();
    hk_fw_table t = new(n_regions, num_mgr, addr_w);
    t.default_allow = default_allow;
    t.reset_allow = reset_allow;
    t.en = en;
    t.base = base;
    t.limit = limit;
    t.rd_mask = rd_mask;
    t.wr_mask = wr_mask;
    t.adm = adm;
    t.overlap_map = overlap_map;
    t.bad_map = bad_map;
    return t;
  endfunction

  // Page bits of the fabric (ADDR_W - 12) and the mask of a valid page number.
  function int unsigned page_w();
    return addr_w - 12;
  endfunction

  function bit [31:0] page_mask();
    return (page_w() >= 32) ? '1 : ((32'd1 << page_w()) - 32'd1);
  endfunction

  function bit past_space(bit [31:0] page);
    return (page & ~page_mask()) != '0;
  endfunction

  // The shadow table as loaded (bad-input rules), with the configuration check of it.
  function hk_fw_table load();
    hk_fw_table t;
    t = copy();
    for (int unsigned r = 0; r < n_regions; r++) begin
      bit bad;
      bad = en[r] && (limit[r] < base[r] || past_space(base[r]) || past_space(limit[r]));
      t.bad_map[r] = bad;
      if (en[r] && past_space(base[r])) t.en[r] = 1'b0;
      if (t.en[r] && past_space(limit[r])) t.limit[r] = page_mask();
    end
    for (int unsigned i = 0; i < n_regions; i++) begin
      for (int unsigned j = 0; j < n_regions; j++) begin
        if (i == j) continue;
        if (!t.usable(i) || !t.usable(j)) continue;
        if (t.base[i] <= t.limit[j] && t.base[j] <= t.limit[i]) t.overlap_map[i] = 1'b1;
      end
    end
    return t;
  endfunction

  // Effectively enabled and not empty (a loaded region).
  function bit usable(int unsigned r);
    return en[r] && base[r] <= limit[r];
  endfunction

  // Permissions a request needs (section "Verdict").
  static function void needs(bit is_write, bit [5:0] atop, output bit need_rd, output bit need_wr);
    need_rd = !is_write || atop[5];
    need_wr = is_write;
  endfunction

  function bit prot_ok(int unsigned r, bit [2:0] prot);
    return (prot[1] ? adm[r][ADM_NONSECURE] : adm[r][ADM_SECURE]) &&
        (prot[0] ? adm[r][ADM_PRIV] : adm[r][ADM_UNPRIV]) &&
        (prot[2] ? adm[r][ADM_INSTR] : adm[r][ADM_DATA]);
  endfunction

  // An INCR burst that crosses a 4 KB boundary (section "Regions"): its start aligned down to
  // AxSIZE plus its bytes passes the end of its page. WRAP and FIXED bursts never cross.
  static function bit crosses_4k(bit [63:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst);
    int unsigned ofs;
    if (burst != 2'b01) return 1'b0;
    ofs = int'(addr[11:0]) & ~((32'd1 << size) - 1);
    return ofs + ((int'(len) + 1) << size) > 4096;
  endfunction

  // The first admission check of region r that fails for AxPROT prot (PERM code), or PERM_NONE.
  function bit [2:0] prot_fail(int unsigned r, bit [2:0] prot);
    if (!(prot[1] ? adm[r][ADM_NONSECURE] : adm[r][ADM_SECURE])) return PERM_SECURE;
    if (!(prot[0] ? adm[r][ADM_PRIV] : adm[r][ADM_UNPRIV])) return PERM_PRIV;
    if (!(prot[2] ? adm[r][ADM_INSTR] : adm[r][ADM_DATA])) return PERM_INSTR;
    return PERM_NONE;
  endfunction

  // Verdict with the 4 KB check and the record's PERM and PROTO fields (section "Verdict"): a
  // crossing burst is denied with cause 3, PROTO 3 whatever the table; a region denial names
  // its first failing check (mask, then the AxPROT[1], AxPROT[0], AxPROT[2] admissions).
  function bit verdict_full(bit [63:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                            int unsigned mgr, bit [2:0] prot, bit is_write, bit [5:0] atop,
                            output bit [1:0] cause, output int unsigned region,
                            output bit [2:0] perm, output bit [2:0] proto);
    bit ok;
    bit need_rd;
    bit need_wr;
    perm  = PERM_NONE;
    proto = PROTO_NONE;
    if (crosses_4k(addr, len, size, burst)) begin
      cause  = CAUSE_PROTO;
      region = 0;
      proto  = PROTO_FW_4K;
      return 1'b0;
    end
    ok = verdict(addr, mgr, prot, is_write, atop, cause, region);
    if (ok || cause != CAUSE_REGION) return ok;
    needs(is_write, atop, need_rd, need_wr);
    if ((need_rd && !rd_mask[region][mgr]) || (need_wr && !wr_mask[region][mgr])) perm = PERM_MASK;
    else perm = prot_fail(region, prot);
    return 1'b0;
  endfunction

  // Verdict of a request of manager mgr at page address addr (of a loaded table): 1 = allowed;
  // cause and region of a denial. Without the 4 KB check (verdict_full has it).
  function bit verdict(bit [63:0] addr, int unsigned mgr, bit [2:0] prot, bit is_write,
                       bit [5:0] atop, output bit [1:0] cause, output int unsigned region);
    bit [31:0] p;
    bit any_hit;
    bit need_rd;
    bit need_wr;
    int first_deny;
    p = 32'((addr & ((addr_w >= 64) ? '1 : ((64'd1 << addr_w) - 1))) >> 12);
    needs(is_write, atop, need_rd, need_wr);
    any_hit = 1'b0;
    first_deny = -1;
    for (int unsigned r = 0; r < n_regions; r++) begin
      bit hit;
      bit perm;
      hit = en[r] && base[r] <= p && p <= limit[r];
      if (!hit) continue;
      any_hit = 1'b1;
      perm = prot_ok(r, prot) && (!need_rd || rd_mask[r][mgr]) && (!need_wr || wr_mask[r][mgr]);
      if (!perm && first_deny < 0) first_deny = int'(r);
    end
    region = 0;
    cause  = CAUSE_REGION;
    if (first_deny >= 0) begin
      region = first_deny;
      return 1'b0;
    end
    if (any_hit || default_allow) return 1'b1;
    cause = CAUSE_NONE;
    return 1'b0;
  endfunction

  function string sprint();
    string s;
    s = $sformatf("default %s", default_allow ? "allow" : "deny");
    for (int unsigned r = 0; r < n_regions; r++) begin
      if (!en[r]) continue;
      s = {
        s,
        $sformatf(
            "; r%0d pages 0x%0h..0x%0h rd 0x%0h wr 0x%0h adm 0x%0h",
            r,
            base[r],
            limit[r],
            rd_mask[r],
            wr_mask[r],
            adm[r]
        )
      };
    end
    return s;
  endfunction
endclass
