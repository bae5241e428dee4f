// ebt_rxb_lim: the history of one receive-buffer limit (RXB_QUOTA or RXB_POOL of a function,
// or RXB_POOL_SIZE) as the PF wrote it under traffic, for the limit-change admission model.
// By the receive buffer page ("Changing a limit under traffic") a written value is used by
// every admission decision from the second cycle after the write is answered; before the
// write was issued the old value is used; in between either may be. Each write is recorded
// with the cycle its register access started (t_from: the new value may be used from then)
// and the cycle its answer was seen plus three (t_sure: used from then on).
class ebt_rxb_lim;
  int     vals  [$];
  longint t_from[$];
  longint t_sure[$];

  function new(int v0);
    vals   = '{v0};
    t_from = '{-1};
    t_sure = '{-1};
  endfunction

  function void write(int v, longint t_call, longint t_answer);
    vals.push_back(v);
    t_from.push_back(t_call);
    t_sure.push_back(t_answer + 3);
  endfunction

  // The value in effect now (the last written).
  function int cur();
    return vals[vals.size()-1];
  endfunction

  // Smallest and largest value that may be in effect for a decision in cycles [a, b]:
  // value k may be in effect from t_from[k] until t_sure[k+1] - 1.
  function void range(longint a, longint b, output int vmin, output int vmax);
    longint t_end;
    vmin = 32'h7FFF_FFFF;
    vmax = -1;
    foreach (vals[k]) begin
      t_end = (k + 1 < vals.size()) ? t_sure[k+1] - 1 : 64'h7FFF_FFFF_FFFF_FFFF;
      if (t_from[k] <= b && t_end >= a) begin
        if (vals[k] < vmin) vmin = vals[k];
        if (vals[k] > vmax) vmax = vals[k];
      end
    end
    if (vmax < 0) $fatal(1, "rxb_lim: no value in effect in cycles %0d..%0d", a, b);
  endfunction

  // Forget the history before now, keeping the value in effect (between rounds, when no
  // decision of an earlier round is left to evaluate).
  function void compact();
    int v;
    v      = cur();
    vals   = '{v};
    t_from = '{-1};
    t_sure = '{-1};
  endfunction
endclass
