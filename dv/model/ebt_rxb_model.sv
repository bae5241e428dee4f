// ebt_rxb_model: the receive buffer's admission and space accounting as the receive buffer
// page of the specification states it (admission at frame start; quota plus common pool).
// Function: per destination function, a frame of up to the maximum frame is admitted when the
//           uncommitted cells hold a maximum frame (R cells) and either used_quota + R fits
//           RXB_QUOTA (quota bucket) or used_pool + R fits RXB_POOL and the pool's use + R
//           fits RXB_POOL_SIZE (pool bucket); else it is dropped (NO_SPACE). An admitted
//           frame holds its cells (its length in cells) in its bucket until released.
//           Drops are counted per function and per absolute queue, as the statistics unit
//           counts them; a delivery to a function in reset (set_off) is a FUNC_OFF drop,
//           refused before any space check (receive buffer page, "Admission": NO_DEST,
//           FUNC_OFF, QUEUE_OFF, NO_SPACE in that order). Drops that may or may not count
//           (frames in the window around a function-level reset's scrub request, see
//           ebt_flr_drops) are kept apart (maybe_f, maybe_q) until a counter read resolves
//           them (resolve).
// Use:      exact while every earlier frame's reservation has been trimmed to its cells
//           before the next decision (frames spaced) or when frames are a whole number of
//           R cells (a 1,518-byte frame is R cells in both configurations).
class ebt_rxb_model;
  int cells_total;
  int cell_bytes;
  int r_cells;  // reservation of a maximum frame (1,536 bytes)
  int pool_size = 0;
  int quota[int];
  int pool_lim[int];
  int used_q[int];
  int used_p[int];
  int pool_used = 0;
  int stored = 0;  // cells holding admitted frames
  longint unsigned drops_f[int];
  longint unsigned drops_q[int];
  longint unsigned admits_f[int];
  longint unsigned maybe_f[int];  // drops that may count or not, per function
  longint unsigned maybe_q[int];  // ... per absolute queue
  bit off[int];  // functions whose frames are refused (FUNC_OFF)
  // Admitted frames still in the buffer per absolute queue: bucket (0 quota, 1 pool) and
  // cells, in arrival order.
  int held_bucket[int][$];
  int held_cells[int][$];
  int held_func[int][$];

  function new(ebt_tb_cfg c);
    ebt_cfg_pkg::ebt_cfg_t k;
    k           = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(c.cfg_sel));
    cell_bytes  = int'(k.rx_cell_bytes);
    cells_total = int'(k.rxbuf_bytes / k.rx_cell_bytes);
    r_cells     = (1536 + cell_bytes - 1) / cell_bytes;
  endfunction

  function int cells_of(int len);
    int n;
    n = (len + cell_bytes - 1) / cell_bytes;
    return (n > r_cells) ? r_cells : n;
  endfunction

  function void set_func(int f, int q_cells, int p_cells);
    quota[f]    = q_cells;
    pool_lim[f] = p_cells;
    if (!used_q.exists(f)) used_q[f] = 0;
    if (!used_p.exists(f)) used_p[f] = 0;
  endfunction

  function int get(const ref int a[int], input int f);
    return a.exists(f) ? a[f] : 0;
  endfunction

  function longint unsigned cnt(const ref longint unsigned a[int], input int k);
    return a.exists(k) ? a[k] : 0;
  endfunction

  // Free cells as RXB_FREE counts them (cells not holding a frame).
  function int free_cells();
    return cells_total - stored;
  endfunction

  function void count_drop(int f, int abs_q);
    drops_f[f]     = cnt(drops_f, f) + 1;
    drops_q[abs_q] = cnt(drops_q, abs_q) + 1;
  endfunction

  // A drop of function f on abs_q that the counters may show or not.
  function void count_maybe(int f, int abs_q);
    maybe_f[f]     = cnt(maybe_f, f) + 1;
    maybe_q[abs_q] = cnt(maybe_q, abs_q) + 1;
  endfunction

  // The counters read v_f for function f and v_q[q] for its queues q (every queue with drops
  // that may count among them) settle those drops: the reads become the exact counts.
  function void resolve(int f, longint unsigned v_f, longint unsigned v_q[int]);
    drops_f[f] = v_f;
    maybe_f.delete(f);
    foreach (v_q[q]) begin
      drops_q[q] = v_q[q];
      maybe_q.delete(q);
    end
  endfunction

  // Function f's frames are refused (FUNC_OFF) from now on (v set: its reset has begun) or
  // admitted by space again (v clear: its reset is done).
  function void set_off(int f, bit v);
    off[f] = v;
  endfunction

  // Admission of one delivery of len bytes to function f's absolute queue abs_q; returns 1
  // when admitted (its cells are then held), 0 when dropped (counted).
  function bit admit(int f, int abs_q, int len);
    int b;
    int n;
    b = -1;
    if (off.exists(f) && off[f]) b = -1;
    else if (cells_total - stored < r_cells) b = -1;
    else if (get(used_q, f) + r_cells <= get(quota, f)) b = 0;
    else if (get(used_p, f) + r_cells <= get(pool_lim, f) && pool_used + r_cells <= pool_size)
      b = 1;
    if (b < 0) begin
      count_drop(f, abs_q);
      return 0;
    end
    n = cells_of(len);
    if (b == 0) used_q[f] = get(used_q, f) + n;
    else begin
      used_p[f] = get(used_p, f) + n;
      pool_used += n;
    end
    stored += n;
    admits_f[f] = cnt(admits_f, f) + 1;
    held_bucket[abs_q].push_back(b);
    held_cells[abs_q].push_back(n);
    held_func[abs_q].push_back(f);
    return 1;
  endfunction

  // The oldest held frame of abs_q has left the buffer (delivered, flushed or scrubbed).
  function void release_one(int abs_q);
    int b;
    int n;
    int f;
    if (!held_bucket.exists(abs_q) || held_bucket[abs_q].size() == 0)
      $fatal(1, "rxb_model: release of queue %0d, which holds no frame", abs_q);
    b = held_bucket[abs_q].pop_front();
    n = held_cells[abs_q].pop_front();
    f = held_func[abs_q].pop_front();
    if (b == 0) used_q[f] -= n;
    else begin
      used_p[f] -= n;
      pool_used -= n;
    end
    stored -= n;
  endfunction

  // Every frame held by abs_q leaves the buffer; returns how many did.
  function int release_queue(int abs_q);
    int k;
    k = 0;
    while (held_bucket.exists(
      abs_q
    ) && held_bucket[abs_q].size() > 0) begin
      release_one(abs_q);
      k++;
    end
    return k;
  endfunction

  function int held(int abs_q);
    return held_bucket.exists(abs_q) ? held_bucket[abs_q].size() : 0;
  endfunction

  // A function-level reset: its counters return to zero (its held frames are released by
  // the caller through release_queue, as the scrub frees them).
  function void clear_counts(int f, int qs[$]);
    drops_f.delete(f);
    admits_f.delete(f);
    maybe_f.delete(f);
    foreach (qs[i]) begin
      drops_q.delete(qs[i]);
      maybe_q.delete(qs[i]);
    end
  endfunction
endclass
