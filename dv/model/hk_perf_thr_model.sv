// Hickory-AXI reference model: the counter threshold trigger of the performance monitor
// (performance monitor page, "Counter threshold trigger"; registers chapter, "Performance
// monitor registers": PERF_THR_SEL, PERF_THR_VAL, PERF_THR_STATUS). hk_perf_model applies the
// register writes at their register-bus cycle T and then calls compare() once per cycle with the
// selected counter's value in the model (the events of the cycle included), whether or not the
// monitor counts. A comparison with the value >= T that follows one below T (or the first one
// after a write of PERF_THR_SEL or PERF_THR_VAL) is a crossing: one pulse is due.
// Pulse timing (the page): the pulse is high 3 cycles after the selected live counter first
// holds a value >= T, so in cycle e + CROSS_LAG for an event of cycle e (the model's cycle of
// the crossing): exactly then. After a write in cycle T the first comparison is of the value
// shown in cycle T + 1: a re-arm pulse is due at the earliest in cycle T + REARM_LAG; the model
// accepts it up to REARM_LAG + REARM_SLACK (events just before the write can move it). HIT is
// set with the pulse (a set wins over a W1C of the same cycle); while a pulse is due HIT is not
// predicted. Pulses and due crossings pair one to one in order.
class hk_perf_thr_model;
  localparam int unsigned CROSS_LAG = 7;
  localparam int unsigned REARM_LAG = 4;
  localparam int unsigned REARM_SLACK = 4;
  localparam int unsigned WINDOW = REARM_LAG + REARM_SLACK;
  localparam bit [31:0] SEL_MASK = 32'h8000_1F0F;  // EN [31], CNT [12:8], GRP [3:0]

  bit [31:0] sel;
  bit [31:0] val;
  bit hit;
  bit below;  // the previous comparison was below the threshold (or a write re-armed it)
  bit rearm_pending;  // set by a write: the next comparison is the write's re-arm
  // Due pulses: cycle and kind (1: a crossing of the counter, 0: the re-arm by a write).
  longint unsigned due_at[$];
  bit due_cross[$];
  longint unsigned n_cross_ok;  // crossing pulses seen at their cycle
  bit check_pulses;  // 0 while a test drives the trace's trigger input itself
  longint unsigned n_due;
  longint unsigned last_due;  // cycle of the last crossing or re-arm comparison
  longint unsigned n_pulses;
  longint unsigned last_pulse;
  int unsigned last_lag;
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
    val = '0;
    hit = 1'b0;
    below = 1'b1;
    rearm_pending = 1'b0;
    due_at.delete();
    due_cross.delete();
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

  // The selection names a live counter: CNT 0 .. 29 but 18 and 19, GRP below the group count.
  function bit valid(int unsigned n_grp);
    return grp() < n_grp && cnt() <= 29 && cnt() != 18 && cnt() != 19;
  endfunction

  // A write of the global block at offset addr (PERF_THR_*), register-bus cycle t.
  function void write(bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb, longint unsigned t);
    case (addr)
      hk_perf_map::PERF_THR_SEL: begin
        sel = hk_perf_grp_model::merge(sel, wdata, strb) & SEL_MASK;
        below = 1'b1;
        rearm_pending = 1'b1;
      end
      hk_perf_map::PERF_THR_VAL: begin
        val = hk_perf_grp_model::merge(val, wdata, strb);
        below = 1'b1;
        rearm_pending = 1'b1;
      end
      hk_perf_map::PERF_THR_STATUS: begin
        if (strb[0] && wdata[0]) hit = 1'b0;
      end
      default: ;
    endcase
    if (debug) $display("HK_DEBUG perf_thr %0d: SEL 0x%08h VAL 0x%08h HIT %0d", t, sel, val, hit);
  endfunction

  // One comparison in cycle c: ok = the selection names a counter, v its value after the events
  // of c. The first comparison after a write is its re-arm (its pulse's lag is not the crossings').
  function void compare(longint unsigned c, bit ok, bit [31:0] v);
    if (!en() || !ok) begin
      below = 1'b1;
      rearm_pending = 1'b0;
      return;
    end
    if (v >= val) begin
      if (below) begin
        if (check_pulses) begin
          due_at.push_back(c);
          due_cross.push_back(!rearm_pending);
        end else hit = 1'b1;
        n_due++;
        last_due = c;
        if (debug)
          $display(
              "HK_DEBUG perf_thr %0d: crossing, counter %0d >= %0d (%s)",
              c,
              v,
              val,
              rearm_pending ? "re-arm" : "count"
          );
      end
      below = 1'b0;
    end else begin
      below = 1'b1;
    end
    rearm_pending = 1'b0;
  endfunction

  // Earliest and latest cycle of the oldest due pulse.
  function longint unsigned first_at();
    return due_at[0] + 64'(due_cross[0] ? CROSS_LAG : REARM_LAG);
  endfunction
  function longint unsigned last_at();
    return due_at[0] + 64'(due_cross[0] ? CROSS_LAG : WINDOW);
  endfunction

  // The trace's trig_perf input in cycle c: pairs with the oldest due pulse.
  function void observe(longint unsigned c, bit pulse);
    if (!check_pulses) begin
      due_at.delete();
      due_cross.delete();
      return;
    end
    if (pulse) begin
      n_pulses++;
      last_pulse = c;
      if (due_at.size() == 0 || c < first_at())
        error($sformatf(
              "threshold pulse in cycle %0d without a crossing due (SEL 0x%08h, T %0d)", c, sel, val
              ));
      else begin
        last_lag = int'(c - due_at[0]);
        if (due_cross[0]) n_cross_ok++;
        hit = 1'b1;
        void'(due_at.pop_front());
        void'(due_cross.pop_front());
      end
    end
    if (due_at.size() != 0 && c >= last_at() && !(pulse && c == last_at())) begin
      error($sformatf(
            "no threshold pulse in cycle %0d for the %s in cycle %0d (SEL 0x%08h, T %0d)",
            last_at(),
            due_cross[0] ? "crossing" : "re-arm",
            due_at[0],
            sel,
            val
            ));
      hit = 1'b1;
      void'(due_at.pop_front());
      void'(due_cross.pop_front());
    end
  endfunction

  function bit pending();
    return due_at.size() != 0;
  endfunction

  // Expected read of PERF_THR_SEL, PERF_THR_VAL or PERF_THR_STATUS: data and defined bits. HIT is
  // undefined while a pulse is due and not yet seen.
  function void read(bit [15:0] addr, output bit [31:0] data, output bit [31:0] care);
    data = '0;
    care = '1;
    case (addr)
      hk_perf_map::PERF_THR_SEL: begin
        data = sel;
        care = SEL_MASK;
      end
      hk_perf_map::PERF_THR_VAL: data = val;
      default: begin
        data = {31'd0, hit};
        care = pending() ? 32'hFFFF_FFFE : 32'hFFFF_FFFF;
      end
    endcase
  endfunction

  function void end_check();
    if (due_at.size() != 0)
      error($sformatf("%0d threshold crossing(s) without their pulse", due_at.size()));
  endfunction
endclass
