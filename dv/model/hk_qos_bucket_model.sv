// Hickory-AXI reference model: one token bucket of a QoS regulator, written from the QoS
// regulator page, "Token buckets": the level L (signed), the fraction F and the registered
// integer refill K, replayed cycle by cycle from the admissions and the programmed rate and
// depth. A bucket is active when it is enabled and its rate is not 0; an inactive bucket does
// not limit and loads L = D, F = 0, K = 0 in every cycle (it starts full when it becomes
// active). Per cycle of an active bucket:
//   {c, F_next} = F + RATE_FRAC;  K_next = RATE_INT + c;  L_next = min(L + K - debit, D)
// and the cover of a request of cost C is L >= C or L >= D.
class hk_qos_bucket_model;
  localparam int unsigned FRAC_W = 16;

  bit enable;
  bit [23:0] rate;  // [23:16] integer, [15:0] fraction in 1/65,536 tokens per cycle
  longint depth;

  longint level;
  int unsigned frac;
  longint refill;
  // Statistics: cycles, admitted cost and admissions since the last clear.
  longint unsigned n_cycles;
  longint unsigned adm_cost;
  longint unsigned n_adm;

  function new();
    reset();
  endfunction

  function void reset();
    enable = 1'b0;
    rate   = '0;
    depth  = 0;
    level  = 0;
    frac   = 0;
    refill = 0;
  endfunction

  function bit active();
    return enable && rate != 0;
  endfunction

  // The bucket's permission for a request of the given cost in the current cycle.
  function bit covers(longint cost);
    return !active() || level >= cost || level >= depth;
  endfunction

  // End of a cycle: adm = a request of this bucket's channel was admitted in it, with cost.
  function void step(bit adm, longint cost);
    longint l;
    int unsigned sum;
    n_cycles++;
    if (adm) begin
      adm_cost += 64'(cost);
      n_adm++;
    end
    if (!active()) begin
      level  = depth;
      frac   = 0;
      refill = 0;
      return;
    end
    l = level + refill - (adm ? cost : 0);
    if (l > depth) l = depth;
    sum = frac + int'(rate[15:0]);
    refill = longint'(rate[23:16]) + longint'(64'(sum) >> FRAC_W);
    frac = sum & 32'hFFFF;
    level = l;
  endfunction

  // Rate in tokens per cycle.
  function real rate_real();
    return real'(rate[23:16]) + real'(rate[15:0]) / 65536.0;
  endfunction
endclass
