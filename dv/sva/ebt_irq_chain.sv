// ebt_irq_chain: the interrupt firings that the host programming model ("Interrupts", re-arm
// rule) allows one enable of one queue, bounded from outside the completion engine, for the
// ordering monitor's firing rule. The queue is armed at its enable; an armed queue fires
// once and is disarmed; a CQDB with the arm bit arms it again only when it reaches the
// engine after a firing (to an armed queue it does nothing). A firing needs, from its
// arming with consumer index c: by count, completion c + n - 1 placed (n = max(mod_count,
// 1); at the re-arm itself when w >= n); by timer (mod_timer != 0), completion c or a later
// one placed and mod_timer - 1 whole ticks from the later of the arming and completion c's
// placement. Its MSI follows the write response of the last completion it reports, one at
// index c + n - 1 or later (count) or c or later (timer). Bounds from the port: an RX
// completion is placed after the write responses of its payload (a TX one has no bound
// here); a CQDB's arrival is the cycle the testbench top saw cmpl take it from qm (tap), or,
// without the tap, any time after the previous arming (no bound). fires() takes each
// firing as early as those bounds let it and each arming as the first CQDB after it (the
// earliest chain fires the most by any cycle): its firings up to a cycle bound the MSIs of
// the queue that the cycle can have seen.
class ebt_irq_chain;
  localparam longint TickCycles = 256;
  localparam longint TapSlack = 2;  // tap cycles against port cycles (sampling edges)
  int vk;  // {function, vector}
  int n;  // max(mod_count, 1)
  int tmr;  // mod_timer, ticks
  longint a0;  // the enable's register write
  bit tap;  // CQDB arrivals are tapped
  longint db_h[$];  // armings after the enable, in arrival order: cycle,
  int db_c[$];  // consumer index (unwrapped, 0 at the enable),
  bit db_forced[$];  // an enable written while the queue was on (arms whatever the state)
  longint lbm[$];  // per completion index: lower bound of its placement (non-decreasing)
  int ans_max = -1;  // highest completion index with its write response
  bit dirty = 1;
  longint fire[$];  // the earliest chain's firings, non-decreasing

  function new(int vector_key, int q_irq, longint enable_cycle, bit tapped);
    vk  = vector_key;
    n   = (q_irq[15:8] == 0) ? 1 : int'(q_irq[15:8]);
    tmr = int'(q_irq[31:16]);
    a0  = enable_cycle;
    tap = tapped;
  endfunction

  // A CQDB with the arm bit (cons unwrapped) arriving at cycle h, or a forced arming.
  function void add_arming(longint h, int cons, bit forced);
    db_h.push_back(h);
    db_c.push_back(cons);
    db_forced.push_back(forced);
    dirty = 1;
  endfunction

  // Completion idx written (its AW), placed no earlier than cycle lb (0: no bound).
  function void add_cmpl(int idx, longint lb);
    longint prev;
    if (idx < 0) return;
    while (lbm.size() < idx) lbm.push_back((lbm.size() > 0) ? lbm[$] : 0);
    prev = (idx > 0 && lbm.size() >= idx) ? lbm[idx-1] : 0;
    if (lbm.size() == idx) lbm.push_back((lb > prev) ? lb : prev);
    dirty = 1;
  endfunction

  function void add_answer(int idx);
    if (idx > ans_max) begin
      ans_max = idx;
      dirty   = 1;
    end
  endfunction

  local function longint lb_of(int idx);
    if (idx < 0 || lbm.size() == 0) return 0;
    return (idx < lbm.size()) ? lbm[idx] : lbm[$];
  endfunction

  local function longint max2(longint x, longint y);
    return (x > y) ? x : y;
  endfunction

  // The earliest chain. An arming's consumer index is taken as the lowest of its own and
  // every later one (a driver that sends an index lower than an earlier one gets no less).
  local function void build();
    int cmin[$];
    int nxt[$];  // first forced arming at or after each arming (-1: none)
    longint a;
    int c;
    int p;
    fire.delete();
    cmin = db_c;
    for (int i = cmin.size() - 2; i >= 0; i--) if (cmin[i+1] < cmin[i]) cmin[i] = cmin[i+1];
    nxt = {};
    foreach (db_h[i]) nxt.push_back(-1);
    for (int i = db_h.size() - 1; i >= 0; i--)
    nxt[i] = db_forced[i] ? i : ((i + 1 < db_h.size()) ? nxt[i+1] : -1);
    a = a0;
    c = 0;
    p = 0;
    forever begin
      longint f;
      int nf;
      f = -1;
      if (ans_max >= c + n - 1) f = max2(a, lb_of(c + n - 1));
      if (tmr != 0 && ans_max >= c) begin
        longint t;
        t = max2(a, lb_of(c)) + longint'(tmr - 1) * TickCycles;
        if (f < 0 || t < f) f = t;
      end
      // A forced arming before the firing re-arms the queue without it.
      nf = (p < db_h.size()) ? nxt[p] : -1;
      if (nf >= 0 && (f < 0 || f > db_h[nf])) begin
        a = db_h[nf];
        c = cmin[nf];
        p = nf + 1;
        continue;
      end
      if (f < 0) break;
      fire.push_back(f);
      // The next arming: the first CQDB that reaches the engine at or after the firing.
      if (tap) while (p < db_h.size() && db_h[p] + TapSlack < f) p++;
      if (p >= db_h.size()) break;
      a = tap ? db_h[p] : max2(db_h[p], f);
      c = cmin[p];
      p++;
    end
    dirty = 0;
  endfunction

  // Firings of the earliest chain at or before cycle t.
  function int fires(longint t);
    int k;
    if (dirty) build();
    if (fire.size() == 0 || fire[$] <= t) return fire.size();
    k = 0;
    foreach (fire[i]) if (fire[i] <= t) k++;
    return k;
  endfunction
endclass
