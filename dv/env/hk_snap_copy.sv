// Hickory-AXI testbench: one copy of the outstanding-transaction snapshot as software reads it
// (registers chapter, "Snapshot registers"; the snapshot's unit page, "Reading the copy"):
// SNAP_STATUS, SNAP_TIME and per fabric manager m (the manager ports, then the debug manager)
// SNAP_OUT, SNAP_ROB, SNAP_AGE_RD, SNAP_AGE_WR and every read and write remapper entry, each
// field unpacked, with the bits above a field's width (they read 0) and the fields of an entry
// with VALID = 0 (it reads 0) collected in bad_bits.
// capture() writes SNAP_CMD.CAPTURE and notes the cycles of that APB access; read() first reads
// SNAP_STATUS until SCAN = 0 (the unit page's "The age scan and SNAP_STATUS.SCAN": the ages are
// ready then), at most MAX_POLLS times, then every register of the copy over APB (the accesses
// are the test's own: the register model does not see them) and notes any PSLVERR. SNAP_TIME,
// SNAP_OUT, SNAP_ROB and the ages are the capture's; the entries are live, each of the cycle
// after its read's request, which lies within the cycles noted per entry read. The class
// predicts nothing.
class hk_snap_copy;
  localparam bit [15:0] SNAP_CMD = 16'h4000;
  localparam bit [15:0] SNAP_STATUS = 16'h4004;
  localparam bit [15:0] SNAP_TIME = 16'h4008;
  localparam bit [15:0] SNAP_MGR = 16'h4100;
  localparam bit [15:0] MGR_STRIDE = 16'h0100;
  localparam bit [15:0] OFS_OUT = 16'h00;
  localparam bit [15:0] OFS_ROB = 16'h04;
  localparam bit [15:0] OFS_AGE_RD = 16'h08;
  localparam bit [15:0] OFS_AGE_WR = 16'h0C;
  localparam bit [15:0] OFS_RD_ENTRY = 16'h40;
  localparam bit [15:0] OFS_WR_ENTRY = 16'h80;
  localparam int unsigned MAX_FMGR = hk_dv_cfg::MAX_PORTS;
  localparam int unsigned MAX_ENTRIES = 16;
  localparam int unsigned MAX_POLLS = 8;

  typedef struct {
    bit valid;
    bit [7:0] count;
    bit [7:0] mid;
    bit [3:0] dest;
    bit dest_err;
  } entry_t;

  int unsigned n_fmgr;
  int unsigned n_entries;
  bit status_valid;
  bit status_scan;  // SCAN of the last SNAP_STATUS read
  int unsigned n_polls;  // SNAP_STATUS reads until SCAN = 0 (MAX_POLLS + 1: never)
  bit [31:0] time_v;
  bit [7:0] out_rd[MAX_FMGR];
  bit [7:0] out_wr[MAX_FMGR];
  bit [15:0] rd_beats[MAX_FMGR];
  bit [7:0] wr_held[MAX_FMGR];
  bit [31:0] age_rd[MAX_FMGR];
  bit [31:0] age_wr[MAX_FMGR];
  entry_t rd_e[MAX_FMGR][MAX_ENTRIES];
  entry_t wr_e[MAX_FMGR][MAX_ENTRIES];
  // Cycles of each entry's read access ([m][0 read, 1 write][e]): start and end.
  longint unsigned ent_c0[MAX_FMGR][2][MAX_ENTRIES];
  longint unsigned ent_c1[MAX_FMGR][2][MAX_ENTRIES];
  // Cycles of the capture's APB write (the capture cycle lies in between), and its PSLVERR.
  longint unsigned cap_c0;
  longint unsigned cap_c1;
  bit cap_err;
  // Reads answered with PSLVERR, and reserved bits read as 1 (what, for messages).
  int unsigned n_slverr;
  string bad_bits;

  function new();
    n_fmgr = hk_dv_cfg::num_fmgr;
    n_entries = 1 << hk_dv_cfg::rid_w;
    bad_bits = "";
  endfunction

  static function bit [15:0] mgr_addr(int unsigned m, bit [15:0] ofs);
    return SNAP_MGR + 16'(m) * MGR_STRIDE + ofs;
  endfunction

  task capture(hk_env env);
    cap_c0 = hk_dv_cfg::cycle();
    env.apb.write(SNAP_CMD, 32'h1, 4'hF);
    cap_c1  = hk_dv_cfg::cycle();
    cap_err = env.apb.last_slverr;
  endtask

  task rd(hk_env env, bit [15:0] a, output bit [31:0] d);
    bit e;
    env.apb.read(a, d, e);
    if (e) begin
      n_slverr++;
      bad_bits = {bad_bits, $sformatf(" PSLVERR at 0x%04h;", a)};
    end
  endtask

  function void reserved(string what, bit [31:0] d, bit [31:0] used);
    if ((d & ~used) != 0)
      bad_bits = {bad_bits, $sformatf(" %s 0x%08h has bits outside 0x%08h;", what, d, used)};
  endfunction

  function entry_t unpack(string what, bit [31:0] d);
    entry_t e;
    bit [31:0] used;
    e.count = d[7:0];
    e.mid = d[15:8];
    e.dest = d[19:16];
    e.dest_err = d[20];
    e.valid = d[31];
    used = 32'h8010_00FF | (((32'd1 << hk_dv_cfg::mgr_id_w) - 32'd1) << 8) |
        (((32'd1 << hk_dv_cfg::sub_idx_w) - 32'd1) << 16);
    reserved(what, d, used);
    if (!e.valid && d != 0)
      bad_bits = {bad_bits, $sformatf(" %s 0x%08h with VALID = 0 (reads 0);", what, d)};
    return e;
  endfunction

  task read(hk_env env);
    bit [31:0] d;
    n_polls = 0;
    do begin
      rd(env, SNAP_STATUS, d);
      n_polls++;
      status_valid = d[0];
      status_scan  = d[1];
      reserved("SNAP_STATUS", d, 32'h3);
    end while (status_scan && n_polls <= MAX_POLLS);
    if (status_scan)
      bad_bits = {bad_bits, $sformatf(" SNAP_STATUS.SCAN still 1 after %0d reads;", n_polls)};
    rd(env, SNAP_TIME, time_v);
    for (int unsigned m = 0; m < n_fmgr; m++) begin
      rd(env, mgr_addr(m, OFS_OUT), d);
      out_rd[m] = d[7:0];
      out_wr[m] = d[23:16];
      reserved($sformatf("SNAP_OUT_%0d", m), d, 32'h00FF_00FF);
      rd(env, mgr_addr(m, OFS_ROB), d);
      rd_beats[m] = d[15:0];
      wr_held[m]  = d[23:16];
      reserved($sformatf("SNAP_ROB_%0d", m), d, 32'h00FF_FFFF);
      rd(env, mgr_addr(m, OFS_AGE_RD), age_rd[m]);
      rd(env, mgr_addr(m, OFS_AGE_WR), age_wr[m]);
      for (int unsigned e = 0; e < n_entries; e++) begin
        ent_c0[m][0][e] = hk_dv_cfg::cycle();
        rd(env, mgr_addr(m, OFS_RD_ENTRY + 16'(4 * e)), d);
        ent_c1[m][0][e] = hk_dv_cfg::cycle();
        rd_e[m][e] = unpack($sformatf("SNAP_RD_ENTRY_%0d_%0d", m, e), d);
        ent_c0[m][1][e] = hk_dv_cfg::cycle();
        rd(env, mgr_addr(m, OFS_WR_ENTRY + 16'(4 * e)), d);
        ent_c1[m][1][e] = hk_dv_cfg::cycle();
        wr_e[m][e] = unpack($sformatf("SNAP_WR_ENTRY_%0d_%0d", m, e), d);
      end
    end
  endtask

  // The valid entries of manager m and direction as "MID/DEST/COUNT" strings, sorted (the
  // entry index is the implementation's choice: tests compare sets).
  function void entry_set(int unsigned m, bit is_write, ref string q[$]);
    entry_t e;
    q.delete();
    for (int unsigned i = 0; i < n_entries; i++) begin
      e = is_write ? wr_e[m][i] : rd_e[m][i];
      if (!e.valid) continue;
      q.push_back(e.dest_err ? $sformatf("mid %0d dest ERR count %0d", e.mid, e.count) : $sformatf(
                  "mid %0d dest %0d count %0d", e.mid, e.dest, e.count));
    end
    q.sort();
  endfunction

  // Any field that is not zero (after the traffic has drained everything reads 0), or "".
  function string nonzero();
    string s;
    s = "";
    for (int unsigned m = 0; m < n_fmgr; m++) begin
      if (out_rd[m] != 0 || out_wr[m] != 0)
        s = {s, $sformatf(" SNAP_OUT_%0d RD %0d WR %0d;", m, out_rd[m], out_wr[m])};
      if (rd_beats[m] != 0 || wr_held[m] != 0)
        s = {s, $sformatf(" SNAP_ROB_%0d RD_BEATS %0d WR_HELD %0d;", m, rd_beats[m], wr_held[m])};
      if (age_rd[m] != 0 || age_wr[m] != 0)
        s = {s, $sformatf(" ages of manager %0d: %0d, %0d;", m, age_rd[m], age_wr[m])};
      for (int unsigned i = 0; i < n_entries; i++) begin
        if (rd_e[m][i].valid || rd_e[m][i].count != 0)
          s = {s, $sformatf(" read entry %0d of manager %0d in use;", i, m)};
        if (wr_e[m][i].valid || wr_e[m][i].count != 0)
          s = {s, $sformatf(" write entry %0d of manager %0d in use;", i, m)};
      end
    end
    return s;
  endfunction
endclass
