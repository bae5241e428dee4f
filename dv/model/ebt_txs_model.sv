// ebt_txs_model: the model's copy of the transmit scheduler settings the PF programs
// (TXS_RATE, TXS_BURST, TXS_WEIGHT per function and port, TXS_PERIOD per port), and what
// the transmit scheduler page makes of them: a backlogged limited function's long-run rate
// is TXS_RATE / TXS_PERIOD bytes per core cycle (a period below the function count stretches
// to it); backlogged functions share what the limits leave of a port in proportion to their
// DWRR quanta (TXS_WEIGHT, in bytes).
class ebt_txs_model;
  int unsigned num_func;
  bit          unlimited[int][int];  // port, function
  int unsigned rate[int][int];
  int unsigned burst[int][int];
  int unsigned weight[int][int];
  int unsigned period[int];

  function new(int unsigned nf);
    num_func = nf;
  endfunction

  // Register reset values: unlimited, quantum 2048 bytes, period 1024 cycles.
  function bit is_unlimited(int p, int f);
    return (unlimited.exists(p) && unlimited[p].exists(f)) ? unlimited[p][f] : 1;
  endfunction

  function int unsigned quantum(int p, int f);
    return (weight.exists(p) && weight[p].exists(f)) ? weight[p][f] : 2048;
  endfunction

  function int unsigned period_cycles(int p);
    int unsigned t;
    t = period.exists(p) ? period[p] : 1024;
    return (t < num_func) ? num_func : t;
  endfunction

  // Long-run bytes per core cycle of a backlogged function limited by its token bucket.
  function real limit_rate(int p, int f);
    return real'(rate[p][f]) / real'(period_cycles(p));
  endfunction

  // Expected share of function f among the backlogged unlimited functions `fs` of port p.
  function real weight_share(int p, int f, int fs[$]);
    real tot;
    tot = 0.0;
    foreach (fs[i]) tot += real'(quantum(p, fs[i]));
    return real'(quantum(p, f)) / tot;
  endfunction
endclass
