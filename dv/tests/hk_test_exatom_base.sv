// Hickory-AXI test base for exclusive accesses and atomics: legal exclusive read/write pairs
// and atomic transactions of every kind (AMBA AXI protocol specification, "Exclusive accesses"
// and "Atomic transactions"), the ID discipline they need, and where each kind may be sent.
// Stimulus only: the reference model (hk_exatom_model) predicts every response and effect.
// - Exclusive pair: a read with ARLOCK = 1 of 1 to 16 beats whose total size is a power of two
//   up to 128 bytes, aligned to that total, INCR; after its last R beat the write with AWLOCK = 1
//   of the same address, size, length and ID.
// - Atomics: AtomicStore and AtomicLoad with each of the eight operations in little- and
//   big-endian, AtomicSwap (1, 2, 4, 8 bytes, one beat, aligned to the size) and AtomicCompare
//   (2 to 32 outbound bytes, INCR from an address aligned to the outbound size, so the compare
//   value is the lower half; as many beats as the manager port needs), with every data byte
//   strobed, AWLOCK = 0.
// - IDs: the upper quarter of each manager's ID space is kept for atomics and no other
//   transaction of these tests uses it; an atomic ID is reused only after its atomic has
//   completed (AXI: an atomic's ID is unique among outstanding transactions).
// - Targets: exclusives go to every subordinate; atomics only where something executes them
//   (a subordinate with native atomics, or any subordinate once the atomic engine is in the
//   top level).
virtual class hk_test_exatom_base extends hk_test_base;
  localparam bit [5:0] ATOP_SWAP = 6'b110000;
  localparam bit [5:0] ATOP_COMPARE = 6'b110001;

  // Atomics in flight per manager and ID.
  hk_axi_txn atom_busy[int unsigned][bit [15:0]];
  longint unsigned n_excl_pairs;
  longint unsigned n_atomics;
  longint unsigned n_atop_kind[bit [5:0]];

  function new(string test_name);
    super.new(test_name);
  endfunction

  // ------------------------------------------------------------------------------------------
  // IDs
  // ------------------------------------------------------------------------------------------
  function int unsigned n_ids();
    return 1 << hk_dv_cfg::mgr_id_w;
  endfunction

  // First ID kept for atomics.
  function int unsigned atom_id_lo();
    return n_ids() - n_ids() / 4;
  endfunction

  // An ID for anything but an atomic: rand_id() folded below the atomic range.
  function bit [15:0] plain_id(int unsigned m);
    return 16'(int'(rand_id(m)) % atom_id_lo());
  endfunction

  // A free atomic ID of manager m, or -1 (every one has an atomic in flight).
  function int free_atom_id(int unsigned m);
    int unsigned start;
    int unsigned n;
    release_done(m);
    n = n_ids() - atom_id_lo();
    start = $urandom % n;
    for (int unsigned i = 0; i < n; i++) begin
      bit [15:0] id;
      id = 16'(atom_id_lo() + (start + i) % n);
      if (!atom_busy.exists(m) || !atom_busy[m].exists(id)) return int'(id);
    end
    return -1;
  endfunction

  function void release_done(int unsigned m);
    bit [15:0] ids[$];
    if (!atom_busy.exists(m)) return;
    foreach (atom_busy[m][id])
    if (atom_busy[m][id].done || atom_busy[m][id].aborted) ids.push_back(id);
    foreach (ids[i]) atom_busy[m].delete(ids[i]);
  endfunction

  // Waits until manager m has a free atomic ID (at most limit cycles); -1 on time-out.
  task wait_atom_id(int unsigned m, output int id, input int unsigned limit = 20000);
    id = free_atom_id(m);
    for (int unsigned n = 0; id < 0 && n < limit; n++) begin
      wait_cycles(1);
      id = free_atom_id(m);
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Targets
  // ------------------------------------------------------------------------------------------
  function bit atomic_ok(int unsigned s);
    return hk_dv_cfg::sub_native_atomic[s] || hk_dv_cfg::fabric_exatom;
  endfunction

  // The fabric ID has the write-table bit (architecture specification, "Fabric channels"): only then do the
  // R beats of an atomic find their way back and is an atomic's ID unique at the subordinate
  // against reads (the README's known issues). Until then these tests send AtomicStore only,
  // and a manager that sends atomics to a subordinate sends it no reads (even managers send
  // atomics, odd managers read there), so that the two fabric IDs never meet.
  function bit fid_has_wbit();
    return hk_dv_cfg::fid_w > hk_dv_cfg::mgr_idx_w + hk_dv_cfg::rid_w;
  endfunction

  function bit mgr_sends_atomics(int unsigned m);
    return fid_has_wbit() || (m % 2) == 0;
  endfunction

  function bit mgr_reads_atomic_sub(int unsigned m);
    return fid_has_wbit() || (m % 2) == 1;
  endfunction

  // A subordinate that takes atomics, or -1.
  function int rand_atomic_sub();
    int unsigned c[$];
    for (int unsigned s = 0; s < hk_dv_cfg::num_sub; s++) if (atomic_ok(s)) c.push_back(s);
    if (c.size() == 0) return -1;
    return int'(c[$urandom%c.size()]);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Exclusives
  // ------------------------------------------------------------------------------------------
  // A legal exclusive read of manager m at address addr (aligned here to the drawn total).
  function hk_axi_txn excl_read_at(int unsigned m, bit [63:0] addr, bit [15:0] id, int size = -1,
                                   int beats = -1);
    bit [2:0] sz;
    int unsigned nb;
    int unsigned total;
    hk_axi_txn t;
    sz = (size >= 0) ? 3'(size) : 3'(urange(0, max_size(m)));
    if (beats >= 0) nb = beats;
    else begin
      // Power-of-two beats, total at most 128 bytes and 16 beats.
      nb = 1 << urange(0, 4);
      while (nb > 1 && (nb << sz) > 128) nb = nb >> 1;
    end
    total = nb << sz;
    addr = addr & ~64'(total - 1);
    t = new_txn(m, 1'b0, addr, 2'b01, 8'(nb - 1), sz, id);
    t.lock = 1'b1;
    // Device or normal non-cacheable memory, so that the access reaches the monitor.
    t.cache = 4'($urandom % 4);
    return t;
  endfunction

  // The exclusive write that completes exclusive read rd.
  function hk_axi_txn excl_write_for(hk_axi_txn rd);
    hk_axi_txn t;
    t = new_txn(rd.port, 1'b1, rd.addr, rd.burst, rd.len, rd.size, rd.id);
    t.lock = 1'b1;
    t.cache = rd.cache;
    t.prot = rd.prot;
    return t;
  endfunction

  // Sends exclusive read rd, waits for it, then sends its exclusive write (or, with no_write,
  // nothing) and returns the write. The write is returned unsent when delay_write is set.
  task excl_pair(hk_axi_txn rd, output hk_axi_txn wr, input bit send_write = 1'b1,
                 input int unsigned limit = 20000);
    bit ok;
    env.send(rd);
    env.mgr[rd.port].wait_done(rd, ok, limit);
    wr = null;
    if (!ok) begin
      error($sformatf("exclusive read not answered within %0d cycles: %s", limit, rd.sprint()));
      return;
    end
    wr = excl_write_for(rd);
    n_excl_pairs++;
    if (send_write) env.send(wr);
  endtask

  // ------------------------------------------------------------------------------------------
  // Atomics
  // ------------------------------------------------------------------------------------------
  function bit [5:0] rand_atop();
    int unsigned r;
    r = $urandom % 36;
    if (!fid_has_wbit()) r = r % 16;  // AtomicStore only (see fid_has_wbit)
    if (r < 16) return {2'b01, 1'(r / 8), 3'(r % 8)};  // AtomicStore, op, endianness
    if (r < 32) return {2'b10, 1'((r - 16) / 8), 3'((r - 16) % 8)};  // AtomicLoad
    if (r < 34) return ATOP_SWAP;
    return ATOP_COMPARE;
  endfunction

  // Outbound data bytes of a random legal atomic of kind atop.
  function int unsigned rand_atomic_bytes(bit [5:0] atop);
    if (atop == ATOP_COMPARE) return 2 << urange(0, 4);  // 2 .. 32
    return 1 << urange(0, 3);  // 1 .. 8
  endfunction

  // A legal atomic of manager m of kind atop with nbytes outbound bytes near addr, ID id. The
  // operand bytes are random except that some operands are chosen to meet the memory's values
  // often enough to matter (equal compare values are made by the test where it needs them).
  function hk_axi_txn atomic_at(int unsigned m, bit [63:0] addr, bit [5:0] atop,
                                int unsigned nbytes, bit [15:0] id);
    int unsigned bus;
    int unsigned sz;
    int unsigned beats;
    hk_axi_txn   t;
    bus = hk_dv_cfg::mgr_bytes(m);
    sz = (nbytes < bus) ? nbytes : bus;
    beats = nbytes / sz;
    addr = addr & ~64'(nbytes - 1);
    t = new_txn(m, 1'b1, addr, 2'b01, 8'(beats - 1), 3'($clog2(sz)), id);
    t.atop = atop;
    t.lock = 1'b0;
    fill_wdata(t, 100);
    n_atomics++;
    n_atop_kind[atop] = n_atop_kind.exists(atop) ? n_atop_kind[atop] + 1 : 1;
    return t;
  endfunction

  // Sets the compare value of AtomicCompare t to the bytes v (address order, half of the
  // outbound data), so that the compare succeeds when memory holds v.
  function void set_compare_value(hk_axi_txn t, bit [7:0] v[$]);
    int unsigned bus;
    bit [63:0] base;
    bus  = hk_dv_cfg::mgr_bytes(t.port);
    base = t.addr & ~64'(bus - 1);
    foreach (v[i]) begin
      bit [63:0] a;
      int unsigned b;
      a = t.addr + 64'(i);
      b = int'((a - base) / 64'(bus));
      if (b < t.data.size()) t.data[b][8*int'(a%64'(bus))+:8] = v[i];
    end
  endfunction

  // Sends a random atomic from manager m to subordinate s (in its hot window); returns null
  // when m has no free atomic ID.
  function hk_axi_txn send_rand_atomic(int unsigned m, int unsigned s);
    int id;
    bit [5:0] atop;
    hk_axi_txn t;
    id = free_atom_id(m);
    if (id < 0) return null;
    atop = rand_atop();
    t = atomic_at(m, rand_addr_in_sub(s), atop, rand_atomic_bytes(atop), 16'(id));
    atom_busy[m][16'(id)] = t;
    env.send(t);
    return t;
  endfunction

  function void report_exatom();
    string s;
    s = "";
    foreach (n_atop_kind[a]) s = {s, $sformatf(" 0x%02h:%0d", a, n_atop_kind[a])};
    $display("HK_INFO %s: %0d exclusive pairs, %0d atomics (AWATOP:count%s)", name, n_excl_pairs,
             n_atomics, s);
    $display("HK_INFO %s: model: %0d exclusive reads, %0d exclusive writes performed, %0d failed,",
             name, env.model.exa.n_excl_rd, env.model.exa.n_excl_wr_ok,
             env.model.exa.n_excl_wr_fail);
    $display("HK_INFO %s: model: %0d atomics routed, %0d atomic R data checks", name,
             env.model.exa.n_atomic, env.model.exa.n_atomic_checked);
    // (A $display whose format is a concatenation prints nothing in Verilator 5.052: the text
    // is made with $sformatf.)
    for (int unsigned i = 0; i < env.model.exa.xref.size(); i++) begin
      hk_excl_ref x;
      string line;
      x = env.model.exa.xref[i];
      if (x == null) continue;
      line = $sformatf(
          {
            "HK_INFO %s: reference monitor of subordinate %0d: %0d arms (%0d by replacement,",
            " %0d not armed), %0d exclusive writes passed and %0d failed at the unit"
          },
          name,
          i,
          x.n_arm,
          x.n_repl,
          x.n_lost,
          x.n_pass,
          x.n_fail
      );
      $display("%s", line);
    end
  endfunction

  // Sends t and waits for it; fails the test after limit cycles.
  task send_wait(hk_axi_txn t, int unsigned limit = 20000);
    bit ok;
    env.send(t);
    env.mgr[t.port].wait_done(t, ok, limit);
    if (!ok) error($sformatf("no response within %0d cycles: %s", limit, t.sprint()));
  endtask

  // A fresh write of the full bus width, one beat, with random data on the lanes of [a, a+n).
  function hk_axi_txn plain_write(int unsigned m, bit [63:0] a, int unsigned beats = 1);
    hk_axi_txn t;
    t = incr_txn(m, 1'b1, a & ~64'(hk_dv_cfg::mgr_bytes(m) - 1), beats, plain_id(m));
    fill_wdata(t, 100);
    return t;
  endfunction

  // The byte at address a as read data of read t (full-width INCR read from an aligned start).
  function bit [7:0] byte_of(hk_axi_txn t, bit [63:0] a);
    int unsigned bb;
    bit [63:0] base;
    int unsigned b;
    bb = hk_dv_cfg::mgr_bytes(t.port);
    base = t.addr & ~64'(bb - 1);
    b = int'((a - base) / 64'(bb));
    if (b >= t.data.size()) return 8'h00;
    return t.data[b][8*int'(a%64'(bb))+:8];
  endfunction

  // The byte at address a as write t wrote it (strobed), or -1.
  function int wbyte_of(hk_axi_txn t, bit [63:0] a);
    int unsigned bb;
    bit [63:0] base;
    int unsigned b;
    int unsigned l;
    bb = hk_dv_cfg::mgr_bytes(t.port);
    base = t.addr & ~64'(bb - 1);
    b = int'((a - base) / 64'(bb));
    l = int'(a % 64'(bb));
    if (b >= t.data.size() || !t.strb[b][l]) return -1;
    return int'(t.data[b][8*l+:8]);
  endfunction

  // The testbench's two atomic implementations, the subordinate agent's native executor and
  // hk_atomic_model, on random operands of every kind and size, and a few values worked out by
  // hand from the AMBA AXI definitions. Needs no DUT; fails the test on a difference.
  function void selfcheck_atomic(int unsigned n = 400);
    hk_axi_sub_cfg c;
    hk_mem_model mem;
    hk_axi_sub_exatom xa;
    int unsigned bb;
    bb = 8;
    c = new(0);
    c.data_w = 64;
    c.native_atomic = 1'b1;
    for (int unsigned i = 0; i < n; i++) begin
      hk_axi_txn t;
      hk_axi_txn rsp;
      hk_atomic_model::bytes_t ob;
      bit [5:0] atop;
      int unsigned nb;
      bit [63:0] a;
      bit [7:0] orig[16];
      bit [7:0] res[16];
      bit ok;
      int unsigned nb_off;
      mem  = new();
      xa   = new("selfcheck", c, mem);
      atop = {2'b01 + 2'($urandom % 3), 4'($urandom)};
      if (atop[5:4] == 2'b11) atop = (($urandom % 2) != 0) ? ATOP_SWAP : ATOP_COMPARE;
      nb = (atop == ATOP_COMPARE) ? (2 << ($urandom % 5)) : (1 << ($urandom % 4));
      nb_off = 32 * ($urandom % 8);
      a = 64'h1000 + 64'(nb_off);
      t = new();
      t.is_write = 1'b1;
      t.addr = a;
      t.atop = atop;
      t.burst = 2'b01;
      t.size = 3'($clog2((nb < bb) ? nb : bb));
      t.len = 8'(nb / ((nb < bb) ? nb : bb) - 1);
      // Memory: random, or (compare) equal to the compare value half of the time.
      for (int unsigned k = 0; k < 32; k++) mem.write_byte(a + 64'(k), 8'($urandom));
      for (int unsigned b = 0; b <= int'(t.len); b++) begin
        bit [511:0] d;
        for (int unsigned w = 0; w < 16; w++) d[32*w+:32] = $urandom;
        t.data.push_back(d);
        t.strb.push_back(t.lane_mask(b, bb));
      end
      if (atop == ATOP_COMPARE && ($urandom % 2) != 0) begin
        for (int unsigned k = 0; k < nb / 2; k++) begin
          bit [511:0] d;
          bit [7:0] v;
          int unsigned bi;
          int unsigned li;
          bi = k / bb;
          li = (k + int'(a % 64'(bb))) % bb;
          v = mem.read_byte(a + 64'(k));
          d = t.data[bi];
          d[8*li+:8] = v;
          t.data[bi] = d;
        end
      end
      for (int unsigned k = 0; k < 16; k++) orig[k] = mem.read_byte(a + 64'(k));
      hk_atomic_model::outbound(t, bb, ob);
      hk_atomic_model::result(t, ob, orig, res, ok);
      void'(xa.aw_accept(t, 2'b00));
      rsp = xa.w_done(t);
      for (int unsigned k = 0; k < hk_atomic_model::inbound_bytes(t); k++) begin
        if (mem.read_byte(a + 64'(k)) != res[k]) begin
          error($sformatf(
                "atomic self-check: %s of %0d bytes, byte %0d: agent 0x%02h, model 0x%02h",
                hk_atomic_model::name(
                    atop
                ),
                nb,
                k,
                mem.read_byte(
                    a + 64'(k)
                ),
                res[k]
                ));
          break;
        end
      end
      if (hk_atomic_model::returns_data(atop)) begin
        if (rsp == null) begin
          error($sformatf("atomic self-check: %s returned no data", hk_atomic_model::name(atop)));
        end else if (rsp.data[0][7:0] != orig[0]) begin
          error($sformatf(
                "atomic self-check: %s returned wrong original data", hk_atomic_model::name(atop)));
        end
      end
    end
    // Values by hand: 4-byte ADD little-endian 0x000000FF + 0x00000001 = 0x00000100; the same
    // bytes big-endian (0xFF000000 + 0x01000000) = 0x00000000 with the carry out dropped;
    // SMAX of 0x80 (-128) and 0x7F (127) on one byte is 0x7F; UMAX is 0x80.
    begin
      bit [7:0] o[16];
      bit [7:0] x[16];
      bit [7:0] r[16];
      foreach (o[k]) begin
        o[k] = 0;
        x[k] = 0;
      end
      o[0] = 8'hFF;
      x[0] = 8'h01;
      hk_atomic_model::operate(3'd0, o, x, 4, 1'b0, r);
      if ({r[3], r[2], r[1], r[0]} != 32'h0000_0100) error("atomic self-check: ADD LE");
      hk_atomic_model::operate(3'd0, o, x, 4, 1'b1, r);
      if ({r[0], r[1], r[2], r[3]} != 32'h0000_0000) error("atomic self-check: ADD BE");
      o[0] = 8'h80;
      x[0] = 8'h7F;
      hk_atomic_model::operate(3'd4, o, x, 1, 1'b0, r);
      if (r[0] != 8'h7F) error("atomic self-check: SMAX");
      hk_atomic_model::operate(3'd6, o, x, 1, 1'b0, r);
      if (r[0] != 8'h80) error("atomic self-check: UMAX");
      if (hk_axi_sub_exatom::op(3'd5, 64'h80, 64'h7F, 1) != 64'h80)
        error("atomic self-check: agent SMIN");
      if (hk_axi_sub_exatom::op(3'd7, 64'h80, 64'h7F, 1) != 64'h7F)
        error("atomic self-check: agent UMIN");
    end
    $display("HK_INFO %s: atomic self-check of the two testbench implementations: %0d cases", name,
             n);
  endfunction

  // Fails the test when the crossbar lacks the exclusive monitor and atomic engine that it
  // needs; returns 1 when they are there.
  function bit need_fabric_units();
    if (hk_dv_cfg::fabric_exatom) return 1'b1;
    error({
          "this test needs the crossbar's exclusive monitor and atomic engine in the top level,",
          " which is not integrated (hk_dv_cfg::fabric_exatom = 0)"
          });
    return 1'b0;
  endfunction
endclass
