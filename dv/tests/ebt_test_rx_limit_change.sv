// ebt_test_rx_limit_change: RXB_QUOTA, RXB_POOL and RXB_POOL_SIZE changed by the PF while
// frames arrive and while they are read (receive buffer page, "Changing a limit under
// traffic"). Held functions (Dual 1-4, Compact 1-2) receive frames of random lengths on every
// port into a queue without posted buffers; a flowing function (Dual 5, Compact 3) receives
// on every port into a queue with buffers, at most K frames in flight, its quota never below
// K maximum frames (its frames are always admitted, in its quota bucket). Each round:
//   1. idle: random base limits; the held queues set up again (no buffer left posted);
//   2. first half of the frames, with random limit writes at random times;
//   3. once decided, the model knows the held cells, and the second half is sent while the
//      PF lowers limits below the cells in use and writes other random values;
//   4. held state: RXB_USED of every function, RXB_POOL_USED and RXB_FREE read;
//   5. buffers posted for every frame that may have been admitted; while the frames are read
//      the PF writes random limits again (zero, below the use, raised, unchanged);
//   6. everything delivered: RXB_USED 0/0 for every receiving function and the PF,
//      RXB_POOL_USED 0, RXB_FREE every cell, drop counters per function and queue exact.
// Admission is predicted by ebt_rxb_win, which bounds every count over the window in which a
// decision, a trim or a limit write may fall (its header gives the windows). A frame whose
// outcome the bounds fix is checked exactly: delivered byte for byte with every completion
// field, or never delivered and counted as dropped. A frame in the window may be delivered
// (bytes checked) or dropped; it is resolved by whether it was delivered, and then the
// held-state reads are checked: per function quota + pool cells equal to the cells of its
// admitted frames exactly, each bucket within the bounds (exact when no frame of the
// function was in the window), RXB_FREE the whole buffer less the held cells. Each frame of
// the window is then evaluated again against the others' actual outcomes, and must match
// where the bounds fix its outcome. The test fails when more than 40% of the frames stay in
// the window, or when no frame was refused, admitted in the quota bucket or admitted
// in the pool bucket for certain. +rounds=N (default 5 Dual, 7 Compact).
class ebt_test_rx_limit_change extends ebt_test_isol;
  ebt_rxb_win win;
  ebt_rxb_use use_chk;
  int np;
  int r;
  int held_f[$];
  int flow_f;
  ebt_q_state hq[int];  // held function -> its RX queue (relative 0)
  ebt_q_state fq;
  int k_flow;  // flowing frames in flight at most
  int flow_quota;
  int max_q;  // largest quota, pool limit and pool size written
  int max_p;
  int max_s;
  int base_q;  // largest round base values
  int base_p;
  int base_s;
  int n_frames = 0;
  int n_writes = 0;
  int n_below = 0;  // writes below the cells the model knows in use
  int n_back = 0;  // writes of such a limit back to its value before
  int n_same = 0;
  int n_flow = 0;
  bit traffic_on;
  int tag_round;
  int tag_k;

  function new(ebt_env e);
    super.new(e, "rx_limit_change");
    use_chk = new(e, "rx_limit_change");
  endfunction

  function bit [47:0] mac_of(int f);
    return 48'h02_00_00_00_01_00 | 48'(f);
  endfunction

  function ebt_rxb_lim lim_of(int kind, int f);
    if (kind == 0) return win.quota[f];
    if (kind == 1) return win.pool_lim[f];
    return win.pool_size;
  endfunction

  // Write one limit (0 quota, 1 pool limit of f, 2 pool size) and record when it applies.
  task lim_write(int kind, int f, int v);
    longint t0;
    int old;
    if (kind != 2) env.host.reg_wr(0, R_FSEL, 32'(f));
    old = (f == flow_f && kind == 0) ? flow_quota : lim_of(kind, f).cur();
    t0  = longint'(g_cycle);
    env.host.reg_wr(0, (kind == 0) ? R_RXB_QUOTA : (kind == 1) ? R_RXB_POOL : R_RXB_POOL_SIZE,
                    32'(v));
    if (f == flow_f && kind == 0) flow_quota = v;
    else lim_of(kind, f).write(v, t0, longint'(g_cycle));
    n_writes++;
    if (v == old) n_same++;
  endtask

  // A random write: a held function's quota or pool limit, the pool size, or the flowing
  // function's quota (never below K frames). Values: zero, the current one (no change),
  // raised, lowered, anything up to the maximum.
  task random_write();
    int kind;
    int f;
    int cur;
    int mx;
    int v;
    int c;
    kind = int'(env.rng.range(0, 6));
    f    = held_f[env.rng.range(0, held_f.size()-1)];
    if (kind == 6) begin
      lim_write(0, flow_f, int'(env.rng.range(k_flow * r, k_flow * r + 3 * r)));
      return;
    end
    kind = kind % 3;
    cur  = lim_of(kind, f).cur();
    mx   = (kind == 0) ? max_q : (kind == 1) ? max_p : max_s;
    c    = int'(env.rng.range(0, 4));
    case (c)
      0: v = 0;
      1: v = cur;
      2: v = cur + int'(env.rng.range(1, 2 * r));
      3: v = cur - int'(env.rng.range(1, 2 * r));
      default: v = int'(env.rng.range(0, mx));
    endcase
    if (v < 0) v = 0;
    if (v > mx) v = mx;
    lim_write(kind, f, v);
  endtask

  // n random writes spread over about span cycles.
  task random_writes(int n, int span);
    for (int i = 0; i < n; i++) begin
      wait_cycles(int'(env.rng.range(1, span / n)));
      random_write();
    end
  endtask

  function int frame_len();
    int cb;
    cb = rxb.cell_bytes;
    if (env.rng.chance(40)) return int'(env.rng.range((r - 1) * cb + 1, 1518));
    return int'(env.rng.range(60, 1518));
  endfunction

  // n frames to the held functions on random ports with random gaps; then the flowing
  // sender stops.
  task held_sender(int n);
    for (int k = 0; k < n; k++) begin
      ebt_frame fr;
      ebt_rx_expect xs[$];
      ebt_rxb_frm m;
      int f;
      int p;
      int len;
      f       = held_f[env.rng.range(0, held_f.size()-1)];
      p       = int'(env.rng.range(0, np - 1));
      len     = frame_len();
      fr      = mk(mac_of(f), len, (32'(tag_round) << 24) | (32'(f) << 16) | 32'(tag_k++));
      fr.port = p;
      env.model.predict_rx(fr, xs);
      if (xs.size() != 1 || xs[0].func != f)
        $fatal(
          1, "%s: the model gives %0d deliveries for a frame of function %0d", name, xs.size(), f
        );
      m       = new();
      m.func  = f;
      m.abs_q = xs[0].abs_q;
      m.port  = p;
      m.cells = rxb.cells_of(len);
      m.fr    = fr;
      m.x     = xs[0];
      win.add(m);
      env.mac_rx[p].send(fr);
      n_frames++;
      wait_cycles(int'(env.rng.range(0, 160)));
    end
    while (!env.mac_rx[0].idle() || !env.mac_rx[1].idle()) wait_cycles(10);
    traffic_on = 0;
  endtask

  function int flow_pending();
    int n;
    n = 0;
    if (env.sb.rx_exp.exists(fq.abs_q))
      for (int p = 0; p < 2; p++) n += env.sb.rx_exp[fq.abs_q][p].size();
    return n;
  endfunction

  // Frames to the flowing function while the held sender runs, never more than K predicted
  // and not yet delivered: at a decision its quota bucket holds at most K - 1 other frames.
  task flow_sender();
    while (traffic_on) begin
      if (flow_pending() < k_flow) begin
        ebt_frame fr;
        int p;
        p  = int'(env.rng.range(0, np - 1));
        fr = mk(mac_of(flow_f), int'(env.rng.range(60, 1518)), 32'hF000_0000 | 32'(tag_k++));
        send_rx(fr, p);
        n_flow++;
      end
      wait_cycles(int'(env.rng.range(20, 200)));
    end
  endtask

  // A planned write: kind 0-2 below the use, kind 4-6 the same limit back to its value
  // before that.
  task forced_write(int kind, int f, int v);
    lim_write(kind % 4, f, v);
    if (kind < 4) n_below++;
    else n_back++;
  endtask

  // One burst of held frames with writes meanwhile, then settled and evaluated.
  task traffic(int n, int forced_kind[$], int forced_f[$], int forced_v[$]);
    traffic_on = 1;
    fork
      held_sender(n);
      flow_sender();
      begin
        int nw;
        nw = int'(env.rng.range(1, 3)) + forced_kind.size();
        for (int i = 0; i < nw; i++) begin
          wait_cycles(int'(env.rng.range(1, n * 80 / nw + 1)));
          if (forced_kind.size() > 0 && env.rng.chance(60))
            forced_write(forced_kind.pop_front(), forced_f.pop_front(), forced_v.pop_front());
          else random_write();
        end
        while (forced_kind.size() > 0)
        forced_write(forced_kind.pop_front(), forced_f.pop_front(), forced_v.pop_front());
      end
    join
    rx_settle(600);
    wait_q_delivered(fq, 100000);
    win.evaluate();
  endtask

  // Writes that put limits below the cells the model knows in use (certain lower bounds),
  // some followed later in the burst by a write of the value back.
  task plan(int kind, int f, int lo, ref int kinds[$], ref int fs[$], ref int vs[$]);
    kinds.push_back(kind);
    fs.push_back(f);
    vs.push_back(lo - int'(env.rng.range(1, (lo < r) ? lo : r)));
    if (env.rng.chance(50)) begin
      kinds.push_back(kind + 4);
      fs.push_back(f);
      vs.push_back(lim_of(kind, f).cur());
    end
  endtask

  task below_use_plan(output int kinds[$], output int fs[$], output int vs[$]);
    int q_lo;
    int q_hi;
    int p_lo;
    int p_hi;
    int s_lo;
    int dummy;
    kinds = {};
    fs    = {};
    vs    = {};
    foreach (held_f[i]) begin
      win.held_bounds(held_f[i], q_lo, q_hi, p_lo, p_hi);
      if (q_lo > 0 && env.rng.chance(70)) plan(0, held_f[i], q_lo, kinds, fs, vs);
      if (p_lo > 0 && env.rng.chance(50)) plan(1, held_f[i], p_lo, kinds, fs, vs);
    end
    win.held_bounds(-1, dummy, dummy, s_lo, dummy);
    if (s_lo > 0 && (kinds.size() == 0 || env.rng.chance(50))) plan(2, 0, s_lo, kinds, fs, vs);
  endtask

  task disable_q(ebt_q_state q);
    bit [31:0] st;
    int t;
    env.host.reg_wr(q.func, R_QSEL, 32'h1_0000 | 32'(q.rel));
    env.host.reg_wr(q.func, R_Q_CTRL, 32'h0);
    t = 0;
    do begin
      env.host.reg_rd(q.func, R_Q_STATUS, st);
      if (++t > 500) $fatal(1, "%s: RX queue %0d never drained", name, q.abs_q);
    end while (!st[1]);
    q.enabled = 0;
  endtask

  // Limits and queues of a round, written while the buffer is idle.
  task round_setup(int rd);
    bit [31:0] v;
    foreach (held_f[i]) begin
      int f;
      f = held_f[i];
      lim_write(0, f, int'(env.rng.range(r, base_q)));
      lim_write(1, f, int'(env.rng.range(0, base_p)));
      if (rd > 0) disable_q(hq[f]);
      env.host.q_setup(f, 0, 1, 6, 6, 11, 0, 4, 20, hq[f]);
    end
    lim_write(2, 0, int'(env.rng.range(r, base_s)));
    lim_write(0, flow_f, int'(env.rng.range(k_flow * r, k_flow * r + 3 * r)));
    env.host.rx_post(fq, env.host.rx_space(fq));
    env.host.rx_doorbell(fq);
    wait_cycles(50);
    win.next_round();
    // The values read back as written.
    env.host.reg_rd(0, R_RXB_POOL_SIZE, v);
    expect_eq("RXB_POOL_SIZE", v[15:0], 16'(win.pool_size.cur()));
    foreach (held_f[i]) begin
      env.host.reg_wr(0, R_FSEL, 32'(held_f[i]));
      env.host.reg_rd(0, R_RXB_QUOTA, v);
      expect_eq($sformatf("RXB_QUOTA of function %0d", held_f[i]), v[15:0],
                16'(win.quota[held_f[i]].cur()));
      env.host.reg_rd(0, R_RXB_POOL, v);
      expect_eq($sformatf("RXB_POOL of function %0d", held_f[i]), v[15:0],
                16'(win.pool_lim[held_f[i]].cur()));
    end
  endtask

  // Predictions of the evaluated round for the scoreboard; certain drops counted.
  function void predict_round();
    foreach (win.frms[k]) begin
      ebt_rxb_frm m;
      m = win.frms[k];
      if (!m.may_admit()) rxb.count_drop(m.func, m.abs_q);
      else if (!m.can_drop) env.sb.add_rx(m.x);
      else begin
        ebt_rx_expect tl[$];
        if (env.sb.rx_tolerated.exists(m.abs_q)) tl = env.sb.rx_tolerated[m.abs_q];
        tl.push_back(m.x);
        env.sb.rx_tolerated[m.abs_q] = tl;
      end
    end
  endfunction

  // A frame in the window was delivered when the scoreboard took it off the tolerated list.
  function void resolve_round();
    foreach (win.frms[k]) begin
      ebt_rxb_frm m;
      bit left;
      m = win.frms[k];
      if (m.sure()) begin
        m.delivered = m.may_admit();
        continue;
      end
      left = 0;
      if (env.sb.rx_tolerated.exists(m.abs_q))
        foreach (env.sb.rx_tolerated[m.abs_q][i])
        if (env.sb.rx_tolerated[m.abs_q][i] == m.x) left = 1;
      m.delivered = !left;
      if (left) rxb.count_drop(m.func, m.abs_q);
      $display("%s: frame '%s' (function %0d, port %0d, %0d cells) in the window (%s%s%s): %s",
               name, m.fr.name, m.func, m.port, m.cells, m.can_q ? "quota " : "",
               m.can_p ? "pool " : "", m.can_drop ? "refused" : "", left ? "refused" : "delivered");
    end
    foreach (hq[f]) env.sb.rx_tolerated.delete(hq[f].abs_q);
    win.resolve();
    begin
      string bad[$];
      if (win.recheck(bad) != 0) begin
        foreach (bad[i]) $display("%s: ADMISSION MISMATCH %s", name, bad[i]);
        $fatal(1, "%s: %0d frames of the window contradict the model once the others are %s", name,
               bad.size(), "resolved");
      end
    end
  endfunction

  // Wait until every cell is free again and the last completions have been taken.
  task wait_empty(string when);
    bit [31:0] v;
    longint unsigned t0;
    t0 = g_cycle;
    forever begin
      env.host.reg_rd(0, R_RXB_FREE, v);
      if (int'(v[15:0]) == rxb.cells_total) break;
      if (g_cycle - t0 > 60000)
        $fatal(
          1,
          "%s: RXB_FREE %0d of %0d cells %s after 60,000 cycles (%s)",
          name,
          v[15:0],
          rxb.cells_total,
          when,
          "frames held beyond the buffers posted for the prediction"
        );
      wait_cycles(200);
    end
    wait_done(100000);
    wait_cycles(2000);
  endtask

  task round(int rd);
    int kinds[$];
    int fs[$];
    int vs[$];
    int q_rd[int];
    int p_rd[int];
    int pool_rd;
    int free_rd;
    int n_half;
    int held_cells;
    bit [31:0] v;
    tag_round = rd;
    round_setup(rd);
    n_half = (np > 1) ? 16 : 6;
    traffic(n_half, kinds, fs, vs);
    below_use_plan(kinds, fs, vs);
    traffic(n_half, kinds, fs, vs);
    predict_round();
    // Held state: nothing released, every frame decided and trimmed.
    foreach (held_f[i]) use_chk.read_fn(held_f[i], q_rd[held_f[i]], p_rd[held_f[i]]);
    use_chk.expect_fn($sformatf("round %0d with the flowing function idle", rd), flow_f, 0, 0);
    use_chk.read_pool(pool_rd);
    env.host.reg_rd(0, R_RXB_FREE, v);
    free_rd = int'(v[15:0]);
    // Delivery, with limits written while the frames are read.
    fork
      foreach (held_f[i]) begin
        int n;
        n = 0;
        foreach (win.frms[k]) if (win.frms[k].func == held_f[i] && win.frms[k].may_admit()) n++;
        // Four more than predicted: a frame admitted against the prediction is delivered
        // and reported by the scoreboard (the queue is set up again next round).
        env.host.rx_post(hq[held_f[i]], n + 4);
        env.host.rx_doorbell(hq[held_f[i]]);
      end
      random_writes(int'(env.rng.range(1, 3)), 600);
    join
    wait_empty($sformatf("after round %0d", rd));
    resolve_round();
    // The held-state reads against the resolved outcomes.
    held_cells = 0;
    foreach (held_f[i]) begin
      int f;
      int q_lo;
      int q_hi;
      int p_lo;
      int p_hi;
      int adm;
      f = held_f[i];
      win.held_bounds(f, q_lo, q_hi, p_lo, p_hi);
      adm = 0;
      foreach (win.frms[k])
      if (win.frms[k].func == f && win.frms[k].delivered) adm += win.frms[k].cells;
      held_cells += adm;
      use_chk.in_range($sformatf("round %0d: RXB_USED quota cells of function %0d while held", rd, f
                       ), q_rd[f], q_lo, q_hi);
      use_chk.in_range($sformatf("round %0d: RXB_USED pool cells of function %0d while held", rd, f
                       ), p_rd[f], p_lo, p_hi);
      use_chk.in_range($sformatf(
                       "round %0d: RXB_USED quota + pool cells of function %0d while held", rd, f),
                       q_rd[f] + p_rd[f], adm, adm);
    end
    begin
      int q_lo;
      int q_hi;
      int p_lo;
      int p_hi;
      win.held_bounds(-1, q_lo, q_hi, p_lo, p_hi);
      use_chk.in_range($sformatf("round %0d: RXB_POOL_USED while held", rd), pool_rd, p_lo, p_hi);
    end
    expect_eq($sformatf("round %0d: RXB_FREE while held", rd), free_rd,
              rxb.cells_total - held_cells);
    // Everything delivered: every count back to zero, drops exact.
    foreach (held_f[i]) begin
      use_chk.expect_fn($sformatf("after round %0d", rd), held_f[i], 0, 0);
      check_rx_drops($sformatf("after round %0d", rd), held_f[i], '{0});
    end
    use_chk.expect_fn($sformatf("after round %0d", rd), flow_f, 0, 0);
    use_chk.expect_fn($sformatf("after round %0d", rd), 0, 0, 0);
    use_chk.expect_pool($sformatf("after round %0d", rd), 0);
    env.host.reg_rd(0, R_RXB_FREE, v);
    expect_eq($sformatf("RXB_FREE after round %0d", rd), v[15:0], rxb.cells_total);
    $display("%s: round %0d: %0d held frames, %0d held cells, window so far %0d of %0d", name, rd,
             win.frms.size(), held_cells, win.n_window, n_frames);
  endtask

  virtual task run();
    int nrounds;
    int nf;
    if (!$value$plusargs("rounds=%d", nrounds)) nrounds = (env.cfg.num_ports > 1) ? 5 : 7;
    np  = int'(env.cfg.num_ports);
    r   = rxb.r_cells;
    win = new(rxb.cells_total, r);
    if (np > 1) begin
      held_f = '{1, 2, 3, 4};
      flow_f = 5;
      k_flow = 4;
      max_q  = 6 * r;
      max_p  = 6 * r;
      max_s  = 10 * r;
      base_q = 4 * r;
      base_p = 4 * r;
      base_s = 8 * r;
    end else begin
      // 256 cells: two quotas of 2 R, a pool of 3 R and 2 flowing frames leave R.
      held_f = '{1, 2};
      flow_f = 3;
      k_flow = 2;
      max_q  = 2 * r;
      max_p  = 3 * r;
      max_s  = 3 * r;
      base_q = 2 * r;
      base_p = 2 * r;
      base_s = 3 * r;
    end
    win.phys_extra       = k_flow * r;
    nf                   = int'(env.cfg.num_func);
    env.host.auto_repost = 0;  // held queues get exactly the buffers the test posts
    env.axi.wr_min       = 10;
    env.axi.wr_max       = 150;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_set_rx_miss(0);
    foreach (held_f[i]) begin
      env.host.pf_assign(held_f[i], held_f[i], 1, held_f[i], 1, stream_of(held_f[i]));
      win.set_func(held_f[i], 0, 0);
    end
    env.host.pf_assign(flow_f, flow_f, 1, flow_f, 1, stream_of(flow_f));
    foreach (held_f[i]) begin
      env.host.pf_filter_add(mac_of(held_f[i]), 0, 0, 64'h1 << held_f[i]);
      env.host.msi_setup(held_f[i], 0);
    end
    env.host.pf_filter_add(mac_of(flow_f), 0, 0, 64'h1 << flow_f);
    env.host.msi_setup(flow_f, 0);
    env.host.reg_wr(0, R_FSEL, 32'(flow_f));
    env.host.reg_wr(0, R_RXB_POOL, 32'd0);
    env.host.q_setup(flow_f, 0, 1, 8, 8, 11, 0, 4, 20, fq);
    fork
      env.host.poll_loop();
    join_none
    for (int rd = 0; rd < nrounds; rd++) round(rd);
    // The end: every function's use reads zero, the whole buffer is free.
    for (int f = 0; f < nf; f++) use_chk.expect_fn("at the end", f, 0, 0);
    use_chk.expect_pool("at the end", 0);
    begin
      bit [31:0] v;
      env.host.reg_rd(0, R_RXB_FREE, v);
      expect_eq("RXB_FREE at the end", v[15:0], rxb.cells_total);
    end
    check_rx_drops("at the end", flow_f, '{0});
    check_rx_drops("at the end", 0, '{0});
    $display(
      "%s: %0d held frames: %0d admitted in the quota bucket, %0d in the pool bucket, %0d %s",
      name, n_frames, win.n_sure_q, win.n_sure_p, win.n_sure_drop, "refused, for certain");
    $display("%s: %0d in the window (either outcome accepted); %0d flowing frames", name,
             win.n_window, n_flow);
    $display("%s: %0d limit writes, %0d below the cells in use, %0d unchanged", name, n_writes,
             n_below, n_same);
    $display("%s: %0d limits written back after being lowered below the use", name, n_back);
    $display("%s: of the window, %0d fixed once the others were resolved (as predicted), %0d %s",
             name, win.n_fixed, win.n_open, "still open");
    if (win.n_open * 5 > n_frames * 2)
      $fatal(
        1,
        "%s: %0d of %0d frames stay in the window: the check is too loose",
        name,
        win.n_open,
        n_frames
      );
    if (win.n_sure_q == 0 || win.n_sure_p == 0 || win.n_sure_drop == 0)
      $fatal(
        1,
        "%s: an outcome never occurred for certain (quota %0d, pool %0d, refused %0d)",
        name,
        win.n_sure_q,
        win.n_sure_p,
        win.n_sure_drop
      );
    if (n_below == 0) $fatal(1, "%s: no limit was written below the cells in use", name);
    finish();
    use_chk.report();
  endtask
endclass
