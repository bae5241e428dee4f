// ebt_rxb_win: receive-buffer admission under limits changed while frames arrive, after the
// receive buffer page ("Admission", "Changing a limit under traffic"). Every frame of a round
// goes to a queue without posted buffers, so nothing is released while the round is
// evaluated; each admitted frame holds R cells from its decision until its end trims the
// charge to its own cells. The model does not see the decision or trim cycles, so it keeps
// lower and upper bounds of every count at each decision:
//   decision of frame i: in [first beat + DEC_MIN, min(last beat, first beat + HDR_SPAN) +
//   DEC_LAT]: the header window (Dual 3, Compact 10 beats), then the port FIFO (up to 8),
//   the parser's header record (8 + 3), classification (8, at most 16) and the admission
//   round (2 to 4), about 21 to 39 cycles, taken with margin; frames of one port are decided
//   in order;
//   trim of frame j: in [last beat, last beat + TRIM_LAT] (port FIFO 8, parse final 12,
//   enqueue 8 on an idle block, taken with margin);
//   a limit: every value that may be in effect in the decision's window (ebt_rxb_lim).
// Frames whose windows overlap are evaluated twice: the second pass uses the possible
// outcomes found for the others in the first (each pass is sound given sound inputs).
// After delivery every frame's outcome is known (recheck): each frame of the window is
// evaluated again against the resolved outcomes of the others, and where the bounds then
// fix its outcome, what happened must be that outcome; only the frames still open count as
// the final window.
// A frame is admitted in the quota bucket when the uncommitted cells hold R and
// used_quota + R <= RXB_QUOTA, else in the pool bucket when used_pool + R <= RXB_POOL and
// pool_used + R <= RXB_POOL_SIZE, else refused. Where the bounds decide one outcome the
// prediction is exact; otherwise every outcome the bounds allow is accepted (the window),
// and the frame is resolved later by whether it was delivered. phys_extra is the most other
// traffic (a function with its buffers posted) can hold at any time.
class ebt_rxb_win;
  localparam longint DEC_MIN = 12;
  localparam longint HDR_SPAN = 48;
  localparam longint DEC_LAT = 80;
  localparam longint TRIM_LAT = 100;

  int         cells_total;
  int         r_cells;
  int         phys_extra         = 0;
  ebt_rxb_lim quota[int];
  ebt_rxb_lim pool_lim[int];
  ebt_rxb_lim pool_size;
  ebt_rxb_frm frms          [$];
  int         n_seq         [2];
  // Totals over every round.
  int         n_sure_q           = 0;
  int         n_sure_p           = 0;
  int         n_sure_drop        = 0;
  int         n_window           = 0;
  int         n_open             = 0;  // still open after the recheck
  int         n_fixed            = 0;  // fixed by the recheck and found as predicted

  function new(int total, int r);
    cells_total = total;
    r_cells     = r;
    pool_size   = new(0);
  endfunction

  function void set_func(int f, int q, int p);
    quota[f]    = new(q);
    pool_lim[f] = new(p);
  endfunction

  function void add(ebt_rxb_frm m);
    m.seq       = n_seq[m.port]++;
    m.evaluated = 0;
    frms.push_back(m);
  endfunction

  function longint dec_lo(ebt_rxb_frm m);
    return m.fr.first_cycle + DEC_MIN;
  endfunction

  function longint dec_hi(ebt_rxb_frm m);
    longint h;
    h = m.fr.first_cycle + HDR_SPAN;
    if (m.fr.last_cycle < h) h = m.fr.last_cycle;
    return h + DEC_LAT;
  endfunction

  // j is decided before i for certain / possibly.
  function bit sure_before(ebt_rxb_frm j, ebt_rxb_frm i);
    if (j.port == i.port) return j.seq < i.seq;
    return dec_hi(j) < dec_lo(i);
  endfunction

  function bit may_before(ebt_rxb_frm j, ebt_rxb_frm i);
    if (j.port == i.port) return j.seq < i.seq;
    return dec_lo(j) <= dec_hi(i);
  endfunction

  // Evaluate every frame of the round not yet evaluated (all sent: their beat cycles are
  // known), in order of their earliest decision. A frame not yet evaluated that may be
  // decided before i counts as possibly holding R in both its function's buckets.
  function void evaluate();
    ebt_rxb_frm ord [$];
    ebt_rxb_frm todo[$];
    ord = frms;
    ord.sort(m) with (dec_lo(m) * 4 + longint'(m.port));
    foreach (ord[n]) if (!ord[n].evaluated) todo.push_back(ord[n]);
    foreach (todo[n]) eval_one(todo[n]);
    foreach (todo[n]) eval_one(todo[n]);
    foreach (todo[n]) begin
      todo[n].in_window = !todo[n].sure();
      if (!todo[n].sure()) n_window++;
      else if (todo[n].can_q) n_sure_q++;
      else if (todo[n].can_p) n_sure_p++;
      else n_sure_drop++;
    end
  endfunction

  local function void eval_one(ebt_rxb_frm i);
    int lo_q;
    int hi_q;
    int lo_p;
    int hi_p;
    int lo_pool;
    int hi_pool;
    int lo_phys;
    int hi_phys;
    int qmin;
    int qmax;
    int pmin;
    int pmax;
    int smin;
    int smax;
    longint a;
    longint b;
    bit phys_sure;
    bit phys_poss;
    bit q_sure;
    bit q_poss;
    bit p_sure;
    bit p_poss;
    a       = dec_lo(i);
    b       = dec_hi(i);
    lo_q    = 0;
    hi_q    = 0;
    lo_p    = 0;
    hi_p    = 0;
    lo_pool = 0;
    hi_pool = 0;
    lo_phys = 0;
    hi_phys = phys_extra;
    foreach (frms[k]) begin
      ebt_rxb_frm j;
      int c_lo;
      int c_hi;
      bit sb;
      bit mb;
      bit jq;
      bit jp;
      j = frms[k];
      if (j == i) continue;
      sb = sure_before(j, i);
      mb = may_before(j, i);
      if (!mb) continue;
      // Trim state at i's decision: surely trimmed once past its latest trim cycle.
      c_lo = (j.fr.last_cycle > b) ? r_cells : j.cells;
      c_hi = (j.fr.last_cycle + TRIM_LAT < a) ? j.cells : r_cells;
      if (!j.evaluated) begin
        jq   = 1;
        jp   = 1;
        c_lo = 0;
        sb   = 0;
      end else begin
        jq = j.can_q;
        jp = j.can_p;
      end
      if (!jq && !jp) continue;
      hi_phys += c_hi;
      if (sb && j.evaluated && !j.can_drop) lo_phys += c_lo;
      if (j.func == i.func) begin
        if (jq) hi_q += c_hi;
        if (jp) hi_p += c_hi;
        if (sb && j.evaluated && j.sure() && j.can_q) lo_q += c_lo;
        if (sb && j.evaluated && j.sure() && j.can_p) lo_p += c_lo;
      end
      if (jp) hi_pool += c_hi;
      if (sb && j.evaluated && j.sure() && j.can_p) lo_pool += c_lo;
    end
    quota[i.func].range(a, b, qmin, qmax);
    pool_lim[i.func].range(a, b, pmin, pmax);
    pool_size.range(a, b, smin, smax);
    phys_sure  = hi_phys + r_cells <= cells_total;
    phys_poss  = lo_phys + r_cells <= cells_total;
    q_sure     = hi_q + r_cells <= qmin;
    q_poss     = lo_q + r_cells <= qmax;
    p_sure     = (hi_p + r_cells <= pmin) && (hi_pool + r_cells <= smin);
    p_poss     = (lo_p + r_cells <= pmax) && (lo_pool + r_cells <= smax);
    i.can_q    = phys_poss && q_poss;
    i.can_p    = phys_poss && p_poss && !q_sure;
    i.can_drop = !phys_sure || (!q_sure && !p_sure);
    if (!i.can_q && !i.can_p && !i.can_drop)
      $fatal(1, "rxb_win: no outcome possible for frame '%s'", i.fr.name);
    i.evaluated = 1;
  endfunction

  // Bounds of what the registers must show once every frame of the round has been decided
  // and trimmed and none released: cells in function f's quota and pool buckets, in the pool
  // of all functions and in all buckets. Outcomes resolved by delivery count exactly.
  function void held_bounds(int f, output int q_lo, output int q_hi, output int p_lo,
                            output int p_hi);
    q_lo = 0;
    q_hi = 0;
    p_lo = 0;
    p_hi = 0;
    foreach (frms[k]) begin
      ebt_rxb_frm j;
      j = frms[k];
      if (f >= 0 && j.func != f) continue;
      if (j.can_q && !j.can_p && !j.can_drop) q_lo += j.cells;
      if (j.can_p && !j.can_q && !j.can_drop) p_lo += j.cells;
      if (j.can_q) q_hi += j.cells;
      if (j.can_p) p_hi += j.cells;
    end
  endfunction

  // After delivery: a frame in the window was admitted exactly when it was delivered.
  function void resolve();
    foreach (frms[k]) begin
      ebt_rxb_frm j;
      j = frms[k];
      if (j.sure()) continue;
      if (j.delivered) j.can_drop = 0;
      else begin
        j.can_q = 0;
        j.can_p = 0;
      end
    end
  endfunction

  // After resolve(): every frame of the window evaluated again (twice, in decision order)
  // against the others' resolved outcomes; returns the frames whose outcome contradicts
  // what the bounds now fix, each described in bad.
  function int recheck(ref string bad[$]);
    ebt_rxb_frm ord[$];
    int n_bad;
    bit dl;
    n_bad = 0;
    ord   = frms;
    ord.sort(m) with (dec_lo(m) * 4 + longint'(m.port));
    for (int pass = 0; pass < 2; pass++)
    foreach (ord[n]) begin
      ebt_rxb_frm i;
      i = ord[n];
      if (!i.in_window) continue;
      dl = i.delivered;
      eval_one(i);
      if (pass == 1) begin
        if (i.sure()) begin
          if (dl != i.may_admit()) begin
            n_bad++;
            bad.push_back($sformatf(
                          "frame '%s' of function %0d %s, but the bounds give %s",
                          i.fr.name,
                          i.func,
                          dl ? "was delivered" : "was refused",
                          i.may_admit() ? "admitted" : "refused"
                          ));
          end else n_fixed++;
        end else n_open++;
      end
      // Keep only what happened.
      if (dl) i.can_drop = 0;
      else begin
        i.can_q = 0;
        i.can_p = 0;
      end
      if (!i.can_q && !i.can_p && !i.can_drop) begin
        // A contradiction (reported in the second pass): keep the actual outcome, with both
        // buckets possible, so that the bounds stay sound.
        i.can_q    = dl;
        i.can_p    = dl;
        i.can_drop = !dl;
      end
    end
    return n_bad;
  endfunction

  // The next round starts from an empty buffer.
  function void next_round();
    frms.delete();
    n_seq = '{0, 0};
    pool_size.compact();
    foreach (quota[f]) quota[f].compact();
    foreach (pool_lim[f]) pool_lim[f].compact();
  endfunction
endclass
