// Hickory-AXI reference model of the debug AXI manager at register level, written from its unit
// page (sections "Transfer", "Register rules") and the registers chapter ("Debug manager
// registers", "Interrupts"):
// - the registers DBG_ADDR_LO/HI, DBG_CFG, DBG_CMD, DBG_STATUS, DBG_WBUF_w and DBG_RBUF_w with
//   byte strobes, reset values, PSLVERR on the range's other offsets and on the writes refused
//   while BUSY;
// - START: refused while BUSY (REFUSED, DBG_ERR event), refused with illegal attributes
//   (BAD_PROG, DBG_ERR event, nothing issued), otherwise one transaction whose header the model
//   states and, for a write, every W beat: WDATA the DBG_WBUF beat, WSTRB the byte lanes of the
//   beat by the AMBA AXI rules (beat address from hk_burst_addr, lanes computed here);
// - completion at B or RLAST: BUSY, DONE, RESP, RESP_ERR, RBEATS, DBG_RBUF, the DBG_DONE and
//   DBG_ERR events into the register model's IRQ_STATUS (bits 7 and 8);
// - ABORT (unit page, "Abort"): ignored while idle; while BUSY the transfer completes as usual
//   with ABORTED instead of DONE and DBG_ERR instead of DBG_DONE;
// - the time-out (unit page, "Time-out"): DBG_TIMEOUT.LIMIT sampled at START; with no
//   completion by T + LIMIT (T the START's start_o cycle, inside the START access's window)
//   BUSY falls, TIMEOUT (and ABORTED after an ABORT) is set, RESP and RBEATS keep their values,
//   DBG_ERR pulses, and DRAIN is 1 until the abandoned transaction's last handshake; its
//   responses change nothing; START and the held registers are refused while DRAIN;
// - the secure bit (unit page, "Security"): the transfer's AxPROT[1] is DBG_CFG.PROT[1] OR the
//   PPROT[1] of the START write; NONSEC shows that PPROT[1].
// Its inputs: the APB accesses of the range (the scoreboard routes them here, with the cycles
// c0..c1 of the APB transfer) and the debug manager's transactions as the passive monitor of
// the dbm_* wires reports them (request with all W beats; response). An event is visible in
// IRQ_STATUS from some cycle after its cause: from the START access (a refusal) or the
// completion (DONE, an error) to 6 cycles later. An access takes effect at
// some cycle inside its window; where a completion falls into that window the bits it changes
// are not checked by that access. The scoreboard checks the data against the memory image, as
// for every manager.
class hk_dbg_model;
  localparam bit [15:0] OFS_FIRST = 16'h3400;
  localparam bit [15:0] OFS_LAST = 16'h3FFC;
  localparam bit [15:0] OFS_ADDR_LO = 16'h3400;
  localparam bit [15:0] OFS_ADDR_HI = 16'h3404;
  localparam bit [15:0] OFS_CFG = 16'h3408;
  localparam bit [15:0] OFS_CMD = 16'h340C;
  localparam bit [15:0] OFS_STATUS = 16'h3410;
  localparam bit [15:0] OFS_TIMEOUT = 16'h3414;
  localparam bit [15:0] OFS_WBUF = 16'h3800;
  localparam bit [15:0] OFS_RBUF = 16'h3C00;
  // DBG_CFG fields: [3:0] LEN, [6:4] SIZE, [9:8] BURST, [12] WRITE, [18:16] PROT, [23:20] QOS,
  // [27:24] CACHE; reset BURST = 1 (INCR).
  localparam bit [31:0] CFG_MASK = 32'h0FF7_137F;
  localparam bit [31:0] CFG_RESET = 32'h0000_0100;
  // DBG_STATUS bits.
  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_DONE = 1;
  localparam int unsigned ST_REFUSED = 2;
  localparam int unsigned ST_BAD_PROG = 3;
  localparam int unsigned ST_RESP_LSB = 4;
  localparam int unsigned ST_RESP_ERR = 6;
  localparam int unsigned ST_ABORTED = 7;
  localparam int unsigned ST_RBEATS_LSB = 8;
  localparam int unsigned ST_TIMEOUT = 13;
  localparam int unsigned ST_DRAIN = 14;
  localparam int unsigned ST_NONSEC = 15;
  // W1C bits: DONE, REFUSED, BAD_PROG, RESP_ERR, ABORTED in byte lane 0, TIMEOUT in lane 1.
  localparam bit [31:0] ST_W1C = 32'h0000_20CE;
  // Bits that a completion or a time-out changes.
  localparam bit [31:0] ST_DONE_BITS = 32'h0000_7FF3;
  // A completion in cycle t is visible to an access effective from t + DONE_LAT on.
  localparam int unsigned DONE_LAT = 1;
  // AR or AW is presented no more than 3 cycles after the START write's acknowledge (unit page,
  // "Microarchitecture").
  localparam int unsigned START_LAT = 3;
  // IRQ_STATUS bits (registers chapter, "Interrupts").
  localparam int unsigned IRQ_DONE = 7;
  localparam int unsigned IRQ_ERR = 8;
  localparam int unsigned PAGE_BYTES = 4096;

  // Configuration.
  int unsigned data_w;
  int unsigned addr_w;
  int unsigned nw;  // buffer words: 16 x DATA_W / 32
  int unsigned wpb;  // words per beat
  int unsigned hi_w;  // stored bits of DBG_ADDR_HI
  bit [63:0] addr_mask;
  hk_reg_model regs;

  // Registers.
  bit [31:0] addr_lo;
  bit [31:0] addr_hi;
  bit [31:0] cfg;
  bit [31:0] wbuf[];
  bit [31:0] rbuf[];
  bit busy;
  bit done;
  bit refused;
  bit bad_prog;
  bit resp_err;
  bit [1:0] resp;
  bit [4:0] rbeats;
  bit aborted;
  bit timeout_st;
  bit nonsec;
  bit [31:0] tmo_limit;  // DBG_TIMEOUT
  // The transfer in progress: ABORT written, its LIMIT; abandoned after a time-out (drain),
  // with the cycle of its time-out.
  bit x_abort;
  bit [31:0] x_limit;
  bit drain;
  longint unsigned t_tmo;
  longint unsigned t_drain_end;  // last handshake of an abandoned transaction (0: none yet)
  // DBG_STATUS bits the model does not know (a W1C clear in the window of a completion); the
  // next read learns them.
  bit [31:0] st_x;

  // The transfer in progress (or the last one).
  bit [63:0] x_addr;
  bit [3:0] x_len;
  bit [2:0] x_size;
  bit [1:0] x_burst;
  bit x_write;
  bit [2:0] x_prot;
  bit [3:0] x_qos;
  bit [3:0] x_cache;
  bit [511:0] x_wdata[16];
  longint unsigned x_lo;  // window of the START access
  longint unsigned x_hi;
  bit x_req_seen;
  bit have_done;
  longint unsigned t_done;  // cycle of the last completion
  // First cycle of AWVALID / ARVALID / WVALID of the transaction not reported yet (the passive
  // monitor notes them); valid_seen bit 0 AW, 1 AR, 2 W.
  longint unsigned valid_c[3];
  bit [2:0] valid_seen;
  // Transactions and responses reported before the START access that explains them has
  // returned (the transfer may begin inside that access's window); kind 0 request, 1 response.
  hk_axi_txn early_q[$];
  bit early_kind[$];

  // Counts.
  int unsigned n_chk;
  bit [31:0] last_care;  // the bits the last read compared
  int unsigned n_err;
  int unsigned n_start;
  int unsigned n_refused;
  int unsigned n_bad_prog;
  int unsigned n_rd;
  int unsigned n_wr;
  int unsigned n_rsp_err;
  int unsigned n_tmo;
  int unsigned n_aborted;

  function new(hk_reg_model regs);
    this.regs = regs;
    data_w = hk_dv_cfg::data_w;
    addr_w = hk_dv_cfg::addr_w;
    wpb = data_w / 32;
    nw = 16 * wpb;
    hi_w = (addr_w > 32) ? addr_w - 32 : 1;
    addr_mask = (addr_w >= 64) ? '1 : ((64'd1 << addr_w) - 64'd1);
    reset();
  endfunction

  function void reset();
    addr_lo = '0;
    addr_hi = '0;
    cfg = CFG_RESET;
    wbuf = new[nw];
    rbuf = new[nw];
    foreach (wbuf[i]) wbuf[i] = '0;
    foreach (rbuf[i]) rbuf[i] = '0;
    busy = 1'b0;
    done = 1'b0;
    refused = 1'b0;
    bad_prog = 1'b0;
    resp_err = 1'b0;
    resp = '0;
    rbeats = '0;
    aborted = 1'b0;
    timeout_st = 1'b0;
    nonsec = 1'b0;
    tmo_limit = '0;
    x_abort = 1'b0;
    x_limit = '0;
    drain = 1'b0;
    t_tmo = 0;
    t_drain_end = 0;
    st_x = '0;
    x_req_seen = 1'b0;
    have_done = 1'b0;
    valid_seen = '0;
    early_q.delete();
    early_kind.delete();
  endfunction

  // Items reported while no START was known: explained by a START access that began at or
  // before them (start()), else each is an error at the next access.
  function void flush_early();
    foreach (early_q[i]) begin
      n_chk++;
      err($sformatf(
          "the debug manager %s that no START explains: %s",
          early_kind[i] ? "answered a transaction" : "issued a transaction",
          early_q[i].sprint()
          ));
    end
    early_q.delete();
    early_kind.delete();
  endfunction

  function void err(string msg);
    n_err++;
    $error("hk_dbg_model: %s", msg);
  endfunction

  static function bit in_range(bit [15:0] addr);
    return addr >= OFS_FIRST && addr <= 16'h3FFF;
  endfunction

  function bit [31:0] hi_mask();
    return (hi_w >= 32) ? '1 : ((32'd1 << hi_w) - 32'd1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Attributes and the AXI rules
  // ---------------------------------------------------------------------------------------------
  function bit [63:0] cfg_addr();
    return {addr_hi & hi_mask(), addr_lo} & addr_mask;
  endfunction

  // "" when the attributes in DBG_CFG and the address may start, else why not (unit page,
  // "Transfer": the illegal attributes).
  function string illegal(bit [63:0] a, bit [3:0] len, bit [2:0] size, bit [1:0] burst);
    bit [63:0] first;
    bit [63:0] last;
    if ((32'd1 << size) > data_w / 8) return $sformatf("SIZE %0d above the bus width", size);
    if (burst == 2'b11) return "BURST = 3";
    if (burst == hk_burst_addr::BURST_WRAP) begin
      if (!(len == 4'd1 || len == 4'd3 || len == 4'd7 || len == 4'd15))
        return $sformatf("WRAP with LEN %0d", len);
      if ((a & ((64'd1 << size) - 64'd1)) != 0) return "WRAP with an unaligned address";
    end
    if (burst == hk_burst_addr::BURST_INCR) begin
      first = a & ~((64'd1 << size) - 64'd1);
      last  = first + ((64'(len) + 64'd1) << size) - 64'd1;
      if ((first / 64'(PAGE_BYTES)) != (last / 64'(PAGE_BYTES)))
        return "INCR across a 4 KB boundary";
    end
    return "";
  endfunction

  // Byte lanes of beat n of the transfer in progress on the DATA_W bus: from the beat's address
  // up to its next 2**SIZE boundary (AMBA AXI, "Narrow transfers", "Unaligned transfers").
  function bit [63:0] beat_strb(int unsigned n);
    bit [63:0] a;
    bit [63:0] nb;
    int unsigned bus;
    int unsigned lo;
    int unsigned hi;
    bit [63:0] m;
    bus = data_w / 8;
    nb  = 64'd1 << x_size;
    a   = hk_burst_addr::beat_addr(x_addr, 8'(x_len), x_size, x_burst, n);
    lo  = int'(a % 64'(bus));
    hi  = int'(((a / nb) * nb + nb - 64'd1) % 64'(bus));
    m   = '0;
    for (int unsigned i = lo; i <= hi; i++) m[i] = 1'b1;
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register accesses
  // ---------------------------------------------------------------------------------------------
  // BUSY as an access in cycles c0..c1 sees it: 0 idle, 1 busy, 2 either (a completion in the
  // window). A START leaves BUSY at 1 for every later access until a completion is reported.
  function int unsigned busy_in(longint unsigned c0, longint unsigned c1);
    time_out(c0);
    if (busy && x_limit != 0 && c1 + 2 >= x_lo + longint'(x_limit)) return 2;  // may time out
    if (busy) return 1;
    if (have_done && t_done + longint'(DONE_LAT) > c0) return 2;
    if (drain) return 1;  // held like BUSY (START and the held registers refused)
    if (t_drain_end != 0 && t_drain_end + longint'(DONE_LAT) > c0) return 2;
    return 0;
  endfunction

  // The time-out of the transfer in progress, once an access at cycle c0 is surely after it:
  // T (start_o) is inside the START access's window x_lo..x_hi, the time-out in T + LIMIT, its
  // status two cycles later.
  function void time_out(longint unsigned c0);
    if (!busy || x_limit == 0) return;
    if (c0 < x_hi + longint'(x_limit) + 2) return;
    busy = 1'b0;
    timeout_st = 1'b1;
    if (x_abort) aborted = 1'b1;
    drain = 1'b1;
    t_tmo = x_hi + longint'(x_limit);
    t_drain_end = 0;
    n_tmo++;
    regs.ext_pulse(IRQ_ERR, x_lo + longint'(x_limit) + 1, x_hi + longint'(x_limit) + 6);
  endfunction

  function bit [31:0] status_word();
    bit [31:0] d;
    d = '0;
    d[ST_BUSY] = busy;
    d[ST_DONE] = done;
    d[ST_REFUSED] = refused;
    d[ST_BAD_PROG] = bad_prog;
    d[ST_RESP_LSB+:2] = resp;
    d[ST_RESP_ERR] = resp_err;
    d[ST_RBEATS_LSB+:5] = rbeats;
    d[ST_ABORTED] = aborted;
    d[ST_TIMEOUT] = timeout_st;
    d[ST_DRAIN] = drain;
    d[ST_NONSEC] = nonsec;
    return d;
  endfunction

  function void set_status_word(bit [31:0] d, bit [31:0] which);
    if (which[ST_DONE]) done = d[ST_DONE];
    if (which[ST_REFUSED]) refused = d[ST_REFUSED];
    if (which[ST_BAD_PROG]) bad_prog = d[ST_BAD_PROG];
    if (which[ST_RESP_ERR]) resp_err = d[ST_RESP_ERR];
    if (which[ST_ABORTED]) aborted = d[ST_ABORTED];
    if (which[ST_TIMEOUT]) timeout_st = d[ST_TIMEOUT];
  endfunction

  // Which buffer word an offset names: 0 none, 1 DBG_WBUF, 2 DBG_RBUF; w the word.
  function int unsigned buf_of(bit [15:0] a, output int unsigned w);
    w = 0;
    if (a >= OFS_WBUF && a < OFS_WBUF + 16'(4 * nw)) begin
      w = int'(16'(a - OFS_WBUF)) / 4;
      return 1;
    end
    if (a >= OFS_RBUF && a < OFS_RBUF + 16'(4 * nw)) begin
      w = int'(16'(a - OFS_RBUF)) / 4;
      return 2;
    end
    return 0;
  endfunction

  static function bit [31:0] strb_merge(bit [31:0] old, bit [31:0] d, bit [3:0] strb);
    bit [31:0] r;
    for (int unsigned b = 0; b < 4; b++) r[8*b+:8] = strb[b] ? d[8*b+:8] : old[8*b+:8];
    return r;
  endfunction

  // An APB read in cycles c0..c1 that returned obs and obs_err: returns "" or what differs.
  function string read(bit [15:0] addr, bit [31:0] obs, bit obs_err, longint unsigned c0,
                       longint unsigned c1);
    bit [15:0] a;
    bit [31:0] x;
    bit [31:0] care;
    bit xe;
    int unsigned w;
    int unsigned kind;
    int unsigned bz;
    flush_early();
    a = {addr[15:2], 2'b00};
    x = '0;
    care = '1;
    xe = 1'b0;
    bz = busy_in(c0, c1);
    kind = buf_of(a, w);
    if (kind == 1) x = wbuf[w];
    else if (kind == 2) begin
      x = rbuf[w];
      // While a read is running, the beats received so far are not known to the monitor.
      if (bz != 0 && !x_write && w / wpb <= x_len) care = '0;
    end else begin
      case (a)
        OFS_ADDR_LO: x = addr_lo;
        OFS_ADDR_HI: x = addr_hi & hi_mask();
        OFS_CFG: x = cfg;
        OFS_TIMEOUT: x = tmo_limit;
        OFS_CMD: x = '0;
        OFS_STATUS: begin
          x = status_word();
          care = ~st_x;
          if (bz == 2) care = care & ~ST_DONE_BITS;
          // While busy the result fields may already move (RBEATS counting, RESP of a beat).
          if (bz == 1) care = care & ~(32'h0000_1F30);
        end
        default: begin
          xe   = 1'b1;
          care = '0;
        end
      endcase
    end
    n_chk++;
    last_care = care;
    if (a == OFS_STATUS) begin
      // Learn the bits the model did not know.
      if (st_x != '0 && bz != 2) begin
        set_status_word(obs, st_x);
        st_x = '0;
      end
    end
    if (obs_err != xe || ((obs ^ x) & care) != '0) begin
      return $sformatf(
          {
            "APB read of 0x%04h in cycles %0d..%0d: 0x%08h pslverr %0d, expected 0x%08h",
            " (bits 0x%08h) pslverr %0d"
          },
          a,
          c0,
          c1,
          obs,
          obs_err,
          x,
          care,
          xe
      );
    end
    return "";
  endfunction

  // An APB write in cycles c0..c1 answered with obs_err: applies it and returns "" or what
  // differs.
  function string write(bit [15:0] addr, bit [31:0] d, bit [3:0] strb, bit obs_err,
                        longint unsigned c0, longint unsigned c1, bit [2:0] prot = 3'b001);
    bit [15:0] a;
    int unsigned w;
    int unsigned kind;
    int unsigned bz;
    bit xe;
    bit xe_known;
    bit apply;
    a = {addr[15:2], 2'b00};
    bz = busy_in(c0, c1);
    kind = buf_of(a, w);
    xe = 1'b0;
    if (!(a == OFS_CMD && strb[0] && d[0] && bz == 0)) flush_early();
    xe_known = 1'b1;
    n_chk++;
    if (kind == 2) begin
      xe_known = 1'b0;  // a read-only word: the page does not state the answer; no effect
    end else if (kind == 1 || a == OFS_ADDR_LO || a == OFS_ADDR_HI || a == OFS_CFG ||
                 a == OFS_TIMEOUT) begin
      // Refused while BUSY (unit page, "Register rules").
      if (bz == 2) begin
        xe_known = 1'b0;
        apply = !obs_err;
      end else begin
        xe = (bz == 1);
        apply = (bz == 0);
      end
      if (apply) begin
        if (kind == 1) wbuf[w] = strb_merge(wbuf[w], d, strb);
        else if (a == OFS_ADDR_LO) addr_lo = strb_merge(addr_lo, d, strb);
        else if (a == OFS_ADDR_HI) addr_hi = strb_merge(addr_hi, d, strb) & hi_mask();
        else if (a == OFS_TIMEOUT) tmo_limit = strb_merge(tmo_limit, d, strb);
        else cfg = strb_merge(cfg, d, strb) & CFG_MASK;
      end
    end else if (a == OFS_STATUS) begin
      bit [31:0] clr;
      // Each W1C bit by the strobe of its byte lane.
      clr = d & ST_W1C & {{16{1'b0}}, {8{strb[1]}}, {8{strb[0]}}};
      // A completion or time-out in the window may set its bits before or after the clear.
      if (bz == 2) st_x = st_x | (clr & 32'h0000_20C2);
      set_status_word('0, clr);
    end else if (a == OFS_CMD) begin
      // START first, then ABORT on the transfer in progress at the decision.
      if (strb[0] && d[0]) start(c0, c1, bz, prot);
      if (strb[0] && d[1] && busy && !(d[0] && bz == 0)) x_abort = 1'b1;
    end else begin
      xe = 1'b1;
    end
    if (xe_known && obs_err != xe)
      return $sformatf(
          {
            "APB write of 0x%08h (strobes 0x%0h) to 0x%04h in cycles %0d..%0d: pslverr %0d,",
            " expected %0d"
          },
          d,
          strb,
          a,
          c0,
          c1,
          obs_err,
          xe
      );
    return "";
  endfunction

  // DBG_CMD.START in cycles c0..c1.
  function void start(longint unsigned c0, longint unsigned c1, int unsigned bz,
                      bit [2:0] pprot = 3'b001);
    string why;
    bit [63:0] a;
    if (bz == 2) begin
      err($sformatf(
          {
            "START in cycles %0d..%0d while the transfer completed in cycle %0d: the ",
            "model cannot tell whether it is refused (a test must wait for BUSY = 0)"
          },
          c0,
          c1,
          t_done
          ));
      return;
    end
    if (bz == 1) begin
      refused = 1'b1;
      n_refused++;
      regs.ext_pulse(IRQ_ERR, c0 + 1, c1 + 6);
      return;
    end
    a   = cfg_addr();
    why = illegal(a, cfg[3:0], cfg[6:4], cfg[9:8]);
    if (why != "") begin
      bad_prog = 1'b1;
      n_bad_prog++;
      regs.ext_pulse(IRQ_ERR, c0 + 1, c1 + 6);
      return;
    end
    busy = 1'b1;
    n_start++;
    x_addr  = a;
    x_len   = cfg[3:0];
    x_size  = cfg[6:4];
    x_burst = cfg[9:8];
    x_write = cfg[12];
    // The secure bit follows the requester that started the transfer.
    x_prot  = cfg[18:16] | {1'b0, pprot[1], 1'b0};
    nonsec  = pprot[1];
    x_abort = 1'b0;
    x_limit = tmo_limit;
    x_qos   = cfg[23:20];
    x_cache = cfg[27:24];
    for (int unsigned b = 0; b < 16; b++) begin
      x_wdata[b] = '0;
      for (int unsigned k = 0; k < wpb; k++) x_wdata[b][32*k+:32] = wbuf[b*wpb+k];
    end
    x_lo = c0;
    x_hi = c1;
    x_req_seen = 1'b0;
    // What the manager did inside this access's window.
    while (early_q.size() > 0) begin
      hk_axi_txn t;
      bit k;
      t = early_q.pop_front();
      k = early_kind.pop_front();
      if (t.t_req < c0) begin
        n_chk++;
        err($sformatf(
            "the debug manager issued a transaction before the START access: %s", t.sprint()));
      end else if (k) response(t);
      else request(t);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // The debug manager's transactions (passive monitor of the dbm_* wires)
  // ---------------------------------------------------------------------------------------------
  // First cycle in which a valid rose (0 AW, 1 AR, 2 W) for the transaction not reported yet.
  function void note_valid(int unsigned ch, longint unsigned c);
    if (valid_seen[ch]) return;
    valid_seen[ch] = 1'b1;
    valid_c[ch] = c;
  endfunction

  // A protocol fault the monitor saw on the wires (BREADY or RREADY low, W before AW).
  function void wire_fault(string msg);
    n_chk++;
    err(msg);
  endfunction

  function void request(hk_axi_txn t);
    string d;
    int unsigned ch;
    if (!busy) begin
      early_q.push_back(t);
      early_kind.push_back(1'b0);
      return;
    end
    n_chk++;
    if (x_req_seen) begin
      err($sformatf("the debug manager issued a second transaction for one START: %s", t.sprint()));
      valid_seen = '0;
      return;
    end
    x_req_seen = 1'b1;
    d = "";
    if (t.is_write != x_write)
      d = {d, $sformatf(" %s (expected the other)", t.is_write ? "write" : "read")};
    if ((t.addr & addr_mask) != x_addr)
      d = {d, $sformatf(" addr 0x%0h (expected 0x%0h)", t.addr, x_addr)};
    if (t.len != 8'(x_len)) d = {d, $sformatf(" len %0d (expected %0d)", t.len, x_len)};
    if (t.size != x_size) d = {d, $sformatf(" size %0d (expected %0d)", t.size, x_size)};
    if (t.burst != x_burst) d = {d, $sformatf(" burst %0d (expected %0d)", t.burst, x_burst)};
    if (t.prot != x_prot) d = {d, $sformatf(" prot %0d (expected %0d)", t.prot, x_prot)};
    if (t.qos != x_qos) d = {d, $sformatf(" qos %0d (expected %0d)", t.qos, x_qos)};
    if (t.cache != x_cache) d = {d, $sformatf(" cache 0x%0h (expected 0x%0h)", t.cache, x_cache)};
    if (t.id != 0) d = {d, $sformatf(" id 0x%0h (expected 0)", t.id)};
    if (t.lock != 0) d = {d, " lock 1 (expected 0)"};
    if (t.user != 0) d = {d, $sformatf(" user 0x%0h (expected 0)", t.user)};
    if (t.is_write && t.atop != 0) d = {d, $sformatf(" atop 0x%0h (expected 0)", t.atop)};
    if (t.t_req < x_lo)
      d = {d, $sformatf(" handshake in cycle %0d, before the START (%0d)", t.t_req, x_lo)};
    ch = t.is_write ? 0 : 1;
    if (!valid_seen[ch]) d = {d, " no valid seen before the handshake"};
    else if (valid_c[ch] > x_hi + longint'(START_LAT))
      d = {
        d,
        $sformatf(
            {
              " %s presented in cycle %0d, later than %0d cycles after the START access",
              " (cycles %0d..%0d)"
            },
            t.is_write ? "AW" : "AR",
            valid_c[ch],
            START_LAT,
            x_lo,
            x_hi
        )
      };
    if (t.is_write && valid_seen[2] && valid_seen[0] && valid_c[2] < valid_c[0])
      d = {d, $sformatf(" WVALID in cycle %0d before AWVALID (%0d)", valid_c[2], valid_c[0])};
    if (t.is_write) begin
      if (t.data.size() != int'(x_len) + 1 || t.strb.size() != int'(x_len) + 1) begin
        d = {
          d, $sformatf(" %0d W beats up to WLAST (expected %0d)", t.data.size(), int'(x_len) + 1)
        };
      end else begin
        bit [511:0] dm;
        dm = (data_w >= 512) ? '1 : ((512'd1 << data_w) - 512'd1);
        for (int unsigned b = 0; b <= x_len; b++) begin
          if (((t.data[b] ^ x_wdata[b]) & dm) != '0) begin
            d = {
              d,
              $sformatf(
                  " WDATA of beat %0d 0x%0h (expected 0x%0h)", b, t.data[b] & dm, x_wdata[b] & dm
              )
            };
            break;
          end
        end
        for (int unsigned b = 0; b <= x_len; b++) begin
          if (t.strb[b] != beat_strb(b)) begin
            d = {
              d, $sformatf(" WSTRB of beat %0d 0x%0h (expected 0x%0h)", b, t.strb[b], beat_strb(b))
            };
            break;
          end
        end
      end
    end
    valid_seen = '0;
    if (d != "") err($sformatf("debug manager transaction %s:%s", t.sprint(), d));
  endfunction

  function void response(hk_axi_txn t);
    if (!busy && early_q.size() > 0) begin
      early_q.push_back(t);
      early_kind.push_back(1'b1);
      return;
    end
    n_chk++;
    time_out(t.t_rsp);
    if (drain && !busy) begin
      // The abandoned transaction's response: taken and dropped; DRAIN falls.
      drain = 1'b0;
      t_drain_end = t.t_rsp;
      return;
    end
    if (!busy || !x_req_seen) begin
      err($sformatf("a response of the debug manager with no transfer in progress: %s", t.sprint()
          ));
      return;
    end
    if (t.is_write) begin
      resp = t.bresp;
      n_wr++;
    end else begin
      resp = 2'b00;
      foreach (t.rresp[b]) begin
        if (t.rresp[b] != 2'b00) begin
          resp = t.rresp[b];
          break;
        end
      end
      rbeats = 5'(t.data.size());
      for (int unsigned b = 0; b < t.data.size() && b < 16; b++) begin
        for (int unsigned k = 0; k < wpb; k++) rbuf[b*wpb+k] = t.data[b][32*k+:32];
      end
      n_rd++;
    end
    busy = 1'b0;
    have_done = 1'b1;
    t_done = t.t_rsp;
    if (x_abort) begin
      // An aborted transfer completes with ABORTED and DBG_ERR instead of DONE and DBG_DONE.
      aborted = 1'b1;
      n_aborted++;
      regs.ext_pulse(IRQ_ERR, t_done + 1, t_done + 6);
    end else begin
      done = 1'b1;
      regs.ext_pulse(IRQ_DONE, t_done + 1, t_done + 6);
    end
    if (resp[1]) begin
      resp_err = 1'b1;
      n_rsp_err++;
      regs.ext_pulse(IRQ_ERR, t_done + 1, t_done + 6);
    end
  endfunction

  // The transfer in progress, for messages.
  function string xfer_str();
    return $sformatf(
        "%s addr 0x%0h len %0d size %0d burst %0d",
        x_write ? "write" : "read",
        x_addr,
        x_len,
        x_size,
        x_burst
    );
  endfunction

  function void report();
    flush_early();
    $display(
        "%s",
        $sformatf(
            {"hk_dbg_model: %0d starts, %0d refused busy, %0d refused for attributes; %0d reads,",
             " %0d writes completed (%0d with SLVERR or DECERR); %0d checks, %0d errors"}, n_start,
              n_refused, n_bad_prog, n_rd, n_wr, n_rsp_err, n_chk, n_err));
  endfunction
endclass
