// ebt_test_flr_random: constrained-random function-level resets under traffic. Functions 1
// to N (Dual 6, Compact 3) each send TX packets on a queue of their own (ports alternate)
// and receive frames on an RX queue with buffers, all at random gaps, random read and write
// latencies. At random times one or two random functions are reset, by the PF (FN_FLR) or by
// the function itself (FN_CTRL): their traffic pauses, their frames already on the wire are
// let in, then their outstanding predictions become optional (TX frames tolerated until done
// plus 200 cycles, RX completions land in the old rings, which are no longer read) and the
// reset is requested; two requests at once exercise the pending bitmap. After done (no
// timeout expected) each reset function's queues are set up again with new rings and its
// traffic resumes, checked exactly. Every other function's traffic is checked exactly
// throughout. +resets=N sets the number of reset rounds (default Dual 6, Compact 4);
// +by_disable disables and drains the queues instead of resetting the function (the same
// traffic and tolerance rules, without the reset).
// No frame may be dropped for space, or its queue's later deliveries could not be predicted:
// the RX buffer is shared out as guaranteed quotas among functions 1 to N (no common pool),
// and a function's next frame waits until its quota certainly holds it, every frame it has
// outstanding counted as a maximum-frame reservation (a frame's cells are released no later
// than its completion). At the end RXB_FREE must be back to every cell.
class ebt_test_flr_random extends ebt_test_isol;
  int nf;
  ebt_q_state tq[int];
  ebt_q_state rq[int];
  bit paused[int];
  bit stopped = 0;
  ebt_frame on_wire[int][$];
  int n_tx[int];
  int n_rx[int];
  int n_resets = 0;
  bit by_disable = 0;  // +by_disable: queue disable and drain in place of the reset
  int quota_cells;  // RXB_QUOTA of each traffic function

  function new(ebt_env e);
    super.new(e, "flr_random");
  endfunction

  function bit [47:0] mac_of(int f);
    return 48'h02_00_00_00_00_00 | 48'(f);
  endfunction

  task setup_queues(int f);
    ebt_q_state t;
    ebt_q_state r;
    env.host.msi_setup(f, 0);
    env.host.q_setup(f, 0, 0, 7, 7, f % int'(env.cfg.num_ports), 0, 4, 20, t);
    env.host.q_setup(f, 0, 1, 7, 7, (f % 2 == 1) ? 8 : 11, 0, 4, 20, r);
    env.host.rx_post(r, 128);
    env.host.rx_doorbell(r);
    tq[f] = t;
    rq[f] = r;
  endtask

  // Deliveries predicted for queue q and not yet seen.
  function int rx_pending(ebt_q_state q);
    int n;
    n = 0;
    if (env.sb.rx_exp.exists(q.abs_q))
      for (int p = 0; p < 2; p++) n += env.sb.rx_exp[q.abs_q][p].size();
    return n;
  endfunction

  // Function f's quota certainly holds one more frame, each outstanding one counted as a
  // maximum-frame reservation.
  function bit rx_room(int f);
    return (rx_pending(rq[f]) + 1) * rxb.r_cells <= quota_cells;
  endfunction

  function bit wire_busy(int f);
    foreach (on_wire[f][i]) if (on_wire[f][i].last_cycle == 0) return 1;
    return 0;
  endfunction

  task traffic(int f);
    int k;
    k = 0;
    while (!stopped) begin
      wait_cycles(int'(env.rng.range(100, 700)));
      if (paused[f] || stopped) continue;
      if (env.rng.chance(60)) begin
        tx_one(tq[f], int'(env.rng.range(40, 1400)), (32'(f) << 24) | 32'(k), int'(env.rng.range(
               1, 5)), $sformatf("f%0d_%0d", f, k));
        if (paused[f]) continue;  // the reset began while the ring was full: not rung
        env.host.tx_doorbell(tq[f]);
        n_tx[f]++;
      end
      if (env.rng.chance(60)) begin
        ebt_frame fr;
        int p;
        while (!paused[f] && !stopped && !rx_room(f)) wait_cycles(20);
        if (paused[f] || stopped) continue;
        fr = mk(mac_of(f), int'(env.rng.range(60, 1500)), (32'(f) << 24) | 32'h0080_0000 | 32'(k));
        fr.last_cycle = 0;
        p = int'(env.rng.range(0, env.cfg.num_ports - 1));
        on_wire[f].push_back(fr);
        rx_sync(rq[f]);
        void'(send_rx_adm(fr, p));
        n_rx[f]++;
      end
      k++;
    end
  endtask

  // Disable queue q (Q_CTRL.enable = 0) and wait for Q_STATUS.drained.
  task disable_q(ebt_q_state q);
    bit [31:0] st;
    int t;
    env.host.reg_wr(q.func, R_QSEL, (32'(q.rx) << 16) | 32'(q.rel));
    env.host.reg_wr(q.func, R_Q_CTRL, 32'h0);
    t = 0;
    do begin
      env.host.reg_rd(q.func, R_Q_STATUS, st);
      if (++t > 5000) $fatal(1, "%s: queue %0d never drained (%08h)", name, q.abs_q, st);
    end while (!st[1]);
  endtask

  // One reset round over the functions in fs.
  task reset_round(int fs[$]);
    bit [31:0] flr;
    longint unsigned at;
    bit self[int];
    foreach (fs[i]) paused[fs[i]] = 1;
    // Frames already given to the MACs get in before the reset starts.
    foreach (fs[i]) while (wire_busy(fs[i])) wait_cycles(10);
    wait_cycles(300);
    foreach (fs[i]) begin
      int f;
      f = fs[i];
      on_wire[f].delete();
      drop_queue(tq[f]);
      drop_queue(rq[f]);
      void'(rxb.release_queue(rq[f].abs_q));
      rxb.clear_counts(f, '{rq[f].abs_q});
      self[f] = env.rng.chance(50);
    end
    if (by_disable) begin
      // The variant without the reset: the queues are disabled and drained instead.
      foreach (fs[i]) begin
        cnt_inexact(fs[i]);
        disable_q(tq[fs[i]]);
        disable_q(rq[fs[i]]);
        env.sb.tol_deadline[tq[fs[i]].abs_q] = longint'(g_cycle) + 200;
        n_resets++;
      end
      foreach (fs[i]) begin
        setup_queues(fs[i]);
        paused[fs[i]] = 0;
      end
      return;
    end
    foreach (fs[i]) begin
      $display("%s: [%0d] reset of function %0d requested %s", name, g_cycle, fs[i],
               self[fs[i]] ? "by itself" : "by the PF");
      flr_request(fs[i], self[fs[i]]);
    end
    foreach (fs[i]) begin
      int f;
      f = fs[i];
      flr_wait(f, FLR_DRAIN_CYCLES + 40000, flr, at);
      if (flr[FLR_TIMEOUT]) $fatal(1, "%s: reset of function %0d timed out", name, f);
      env.sb.tol_deadline[tq[f].abs_q] = longint'(at) + 200;
      flr_model(f);
      $display("%s: [%0d] function %0d done", name, at, f);
      n_resets++;
    end
    foreach (fs[i]) begin
      setup_queues(fs[i]);
      paused[fs[i]] = 0;
    end
  endtask

  virtual task run();
    int nres;
    int pend;
    nf = (env.cfg.num_func >= 8) ? 6 : 3;
    if (!$value$plusargs("resets=%d", nres)) nres = (nf == 6) ? 6 : 4;
    by_disable     = $test$plusargs("by_disable");
    env.axi.rd_min = 50;
    env.axi.rd_max = 800;
    env.axi.wr_min = 20;
    env.axi.wr_max = 400;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.msi_setup(0, 15);
    env.host.reg_wr(0, R_FN_EVENT_VEC, 32'd15);
    for (int f = 1; f <= nf; f++) env.host.pf_assign(f, f, 1, f, 1, stream_of(f));
    // Guaranteed quotas of functions 1 to N that leave the physical room for one more
    // maximum frame; the PF receives nothing here.
    quota_cells = (rxb.cells_total - rxb.r_cells) / nf;
    rxb_program(0, 0, 0, 0);
    for (int f = 1; f <= nf; f++) rxb_program(0, f, quota_cells, 0);
    env.host.pf_set_rx_miss(0);
    for (int f = 1; f <= nf; f++) begin
      env.host.pf_set_defq(f, 0);
      env.host.pf_filter_add(mac_of(f), 0, 0, 64'h1 << f);
      setup_queues(f);
      paused[f] = 0;
      n_tx[f]   = 0;
      n_rx[f]   = 0;
    end
    fork
      env.host.poll_loop();
    join_none
    for (int f = 1; f <= nf; f++) begin
      automatic int ff = f;
      fork
        traffic(ff);
      join_none
    end
    for (int r = 0; r < nres; r++) begin
      int fs[$];
      int a;
      wait_cycles(int'(env.rng.range(3000, 10000)));
      a = int'(env.rng.range(1, nf));
      fs.push_back(a);
      if (env.rng.chance(35)) begin
        int b;
        b = int'(env.rng.range(1, nf));
        if (b != a) fs.push_back(b);
      end
      reset_round(fs);
    end
    wait_cycles(5000);
    stopped = 1;
    wait_cycles(800);
    wait_done(1000000);
    // Every cell is back: nothing of a reset or disabled queue stays in the buffer.
    for (int f = 1; f <= nf; f++) rx_sync(rq[f]);
    wait_cycles(500);
    begin
      int fl[$];
      for (int f = 0; f <= nf; f++) fl.push_back(f);
      rxb_check("at the end", fl);
    end
    expect_eq("RXB_FREE at the end (model)", rxb.free_cells(), rxb.cells_total);
    for (int f = 1; f <= nf; f++)
      $display("%s: function %0d: %0d TX packets, %0d RX frames", name, f, n_tx[f], n_rx[f]);
    $display("%s: %0d resets; %0d old frames tolerated", name, n_resets, env.sb.n_tolerated);
    if (n_resets < nres) $fatal(1, "%s: only %0d resets ran", name, n_resets);
    finish();
  endtask
endclass
