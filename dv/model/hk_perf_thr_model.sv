// Hickory-AXI reference model: the counter threshold trigger of the performance monitor
// (performance monitor page, "Counter threshold trigger"; "Registers": PERF_THR_SEL,
// PERF_THR_STATUS). The threshold is set by preloading the selected counter: the trigger
// pulses for every overflow of that counter. hk_perf_model applies the register writes at their
// register-bus cycle T and calls overflow() once per cycle with whether the selected counter
// overflowed by an event of that cycle. Pulse timing (the page): high in cycle t + PULSE_LAG
// for an overflow by an event of cycle t, exactly; every pulse must be due then and every due
// pulse must come. HIT is set with the pulse (a set wins over a W1C of the same cycle) and is
// not cleared by PERF_CMD.CLEAR. A PERF_THR_SEL write in cycle T applies to the overflows
// registered from T + 2 on, that is of events from T - 1 on; the model applies it to the events
// from T on, and the tests write PERF_THR_SEL while the selected counter cannot overflow.
class hk_perf_thr_model;
  localparam int unsigned PULSE_LAG = 4;
  localparam bit [31:0] SEL_MASK = 32'h8000_1F0F;  // EN [31], CNT [12:8], GRP [3:0]
  bit [31:0] sel;
  bit hit;
  // Due pulses: cycle.
  longint unsigned due_at[$];
  bit check_pulses;  // 0 while a test drives the trace's trigger input itself
  longint unsigned n_due;
  longint unsigned last_due;  // cycle of the last overflow of the selected counter
  longint unsigned n_pulses;
  longint unsigned last_pulse;
  int unsigned n_errors;
  bit debug;

  function new();
    check_pulses = 1'b1;
    debug = $test$plusargs("HK_MON_DEBUG");
    reset();
  endfunction

  function void error(string msg);
    n_errors++;
    $error("hk_perf_thr_model: %s", msg);
  endfunction

  function void reset();
    sel = '0;
    hit = 1'b0;
    due_at.delete();
  endfunction

  function bit en();
    return sel[31];
  endfunction
  function int unsigned grp();
    return int'(sel[3:0]);
  endfunction
  function int unsigned cnt();
    return int'(sel[12:8]);
  endfunction

  // The selection names a counter that can overflow: CNT 1 .. 17 and 20 .. 29 of a group
  // below the group count (0 is the derived CYC_IDLE, 18 and 19 the sum's upper half and the
  // minimum and maximum).
  function bit valid(int unsigned n_grp);
    return en() && grp() < n_grp && cnt() >= 1 && cnt() <= 29 && cnt() != 18 && cnt() != 19;
  endfunction

  // A write of the global block at offset addr (PERF_THR_*), register-bus cycle t.
  function void write(bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb, longint unsigned t);
    case (addr)
      hk_perf_map::PERF_THR_SEL: sel = hk_perf_grp_model::merge(sel, wdata, strb) & SEL_MASK;
      hk_perf_map::PERF_THR_STATUS: begin
        if (strb[0] && wdata[0]) hit = 1'b0;
      end
      default: ;
    endcase
    if (debug) $display("HK_DEBUG perf_thr %0d: SEL 0x%08h HIT %0d", t, sel, hit);
  endfunction

  // Cycle c: ovf = the selected counter overflowed by an event of c (the caller checks valid()).
  function void overflow(longint unsigned c, bit ovf);
    if (!ovf) return;
    n_due++;
    last_due = c;
    if (check_pulses) due_at.push_back(c + 64'(PULSE_LAG));
    else hit = 1'b1;
    if (debug) $display("HK_DEBUG perf_thr %0d: overflow of the selected counter", c);
  endfunction

  // The trace's trig_perf input in cycle c: exactly the due pulses.
  function void observe(longint unsigned c, bit pulse);
    bit due;
    if (!check_pulses) begin
      due_at.delete();
      return;
    end
    due = due_at.size() != 0 && due_at[0] == c;
    if (pulse) begin
      n_pulses++;
      last_pulse = c;
      hit = 1'b1;
    end
    if (pulse && !due)
      error($sformatf(
            "threshold pulse in cycle %0d without an overflow of the selected counter 4 cycles before (SEL 0x%08h)",
            c,
            sel
            ));
    if (due) begin
      void'(due_at.pop_front());
      if (!pulse)
        error($sformatf(
              "no threshold pulse in cycle %0d for the overflow of the selected counter in cycle %0d (SEL 0x%08h)",
              c,
              c - 64'(PULSE_LAG),
              sel
              ));
    end
  endfunction

  // HIT may be moving at a read requested in cycle t (sampled in t + 2): a pulse due or seen
  // within a few cycles of the sampling.
  function bit hit_unsure(longint unsigned t);
    if (due_at.size() != 0 && due_at[0] <= t + 4) return 1'b1;
    if (n_pulses != 0 && last_pulse + 3 >= t) return 1'b1;
    return 1'b0;
  endfunction

  // Expected read of PERF_THR_SEL or PERF_THR_STATUS.
  function void read(bit [15:0] addr, output bit [31:0] data, output bit [31:0] care);
    care = '1;
    data = '0;
    case (addr)
      hk_perf_map::PERF_THR_SEL: data = sel;
      hk_perf_map::PERF_THR_STATUS: data = {31'd0, hit};
      default: ;
    endcase
  endfunction

  // Due pulses left at the end of a test.
  function void end_check();
    if (due_at.size() != 0)
      error($sformatf("%0d threshold pulse(s) due and not seen at the end", due_at.size()));
  endfunction
endclass
