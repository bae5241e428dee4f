// ebt_test_flr_txorder: function-level reset while the transmit credits of one port come
// back out of job order. The transmit offload page (sections "Input and jobs", "Completions
// and credits") returns a flushed job's credit at its meta, at txoff's intake, and a dropped
// job's credit at its drop, while earlier jobs of the port are still in txoff's pipeline or
// leaving on the port; the transmit DMA reader page (section "Function-level reset") keeps a
// job sent to txoff in its function's reset-drain work count until that job's own credit
// has come back. Functions 1 and 2 send full-size packets on port 0 (memory faster than the
// line, so the port's buffers hold frames of both): function 2 throughout, function 1 in
// episodes on two queues, the second of which ends with a packet whose second buffer
// answers DECERR (a dropped job, and its queue stops). In each episode, a swept number of
// cycles after that read error was answered, the PF resets function 1: its jobs not yet
// handed to txoff are flushed at txoff's intake (its queues' epochs changed), behind its own
// earlier jobs and function 2's in txoff and on the wire. Checked each time: done within the
// function manager page's bound, timeout clear; no frame of the old incarnation ends on the
// wire after done plus the port's margin (ebt_flr_tx_watch, as in every reset test); then
// the queues are set up again, new packets are sent and checked exactly, and function 1's
// function and queue counters must equal the model's count of the new incarnation (an event
// of an old job counted after the statistics scrub shows there). Function 2's packets and
// every counter are checked at the end; the run fails unless in some episode an old frame of
// function 1 left between the request and done. +episodes=N (default 12).
class ebt_test_flr_txorder extends ebt_test_isol;
  localparam int FnA = 1;  // the function reset
  localparam int FnB = 2;  // the other function on the port
  localparam int Len = 1400;  // payload bytes of the full-size packets
  ebt_q_state qa0;
  ebt_q_state qa1;
  ebt_q_state qb;
  bit stopped = 0;
  int n_b = 0;  // function 2's packets posted
  int n_new = 0;  // function 1's new-incarnation packets checked
  int n_cnt = 0;  // function 1's counters compared after its resets
  int n_met = 0;  // episodes with an old frame of function 1 leaving between request and done

  function new(ebt_env e);
    super.new(e, "flr_txorder");
  endfunction

  task post(ebt_q_state q, int n, int len, int f, int base);
    for (int k = 0; k < n; k++)
      tx_one(q, len, (32'(f) << 24) | 32'(base + k), 2, $sformatf("f%0d_%0d", f, base + k));
  endtask

  // Function 2 keeps its ring fed: a few packets more whenever fewer than 8 are expected.
  task bystander();
    while (!stopped) begin
      if (!env.sb.tx_exp.exists(qb.abs_q) || env.sb.tx_exp[qb.abs_q].size() < 8) begin
        post(qb, 4, Len, FnB, n_b);
        n_b += 4;
        env.host.tx_doorbell(qb);
      end
      wait_cycles(40);
    end
  endtask

  // Function 1's queues use vector 0 and its function events (the read error's) vector 15,
  // so that the ordering monitor's count of a queue vector's MSIs sees queue interrupts only
  // (the reset scrubs FN_EVENT_VEC: written again with every setup).
  task setup_a();
    env.host.msi_setup(FnA, 0);
    env.host.msi_setup(FnA, 15);
    env.host.reg_wr(FnA, R_FN_EVENT_VEC, 32'd15);
    env.host.q_setup(FnA, 0, 0, 8, 8, 0, 0, 1, 0, qa0);
    env.host.q_setup(FnA, 1, 0, 8, 8, 0, 0, 1, 0, qa1);
  endtask

  // Function 1's queue qa is done when every frame and completion predicted for it was seen.
  task wait_queue(ebt_q_state q, longint unsigned limit);
    longint unsigned t0;
    t0 = g_cycle;
    while ((env.sb.tx_exp.exists(
      q.abs_q
    ) && env.sb.tx_exp[q.abs_q].size() != 0) || (env.sb.txc_exp.exists(
      q.abs_q
    ) && env.sb.txc_exp[q.abs_q].size() != 0)) begin
      wait_cycles(20);
      if (g_cycle - t0 > limit)
        $fatal(
          1, "%s: queue %0d of function %0d not done within %0d cycles", name, q.rel, q.func, limit
        );
    end
  endtask

  // Function f's function counters and the TX counters of its two TX queues against the
  // model (the new incarnation's events only, counted from the reset's done).
  task check_counters(int f, string when);
    longint unsigned v;
    for (int i = 0; i < ebt_cnt_model::NCNT; i++) begin
      if (!env.sb.cnt.fn_exact(f, i) || i == ebt_cnt_model::C_RX_DROPS) continue;
      rd64(f, R_STATS_FN_TX_PKTS + 8 * i, v);
      expect_eq($sformatf("function %0d %s %s", f, ebt_cnt_model::cnt_name(i), when), v,
                env.sb.cnt.fn_get(f, i));
      n_cnt++;
    end
    for (int rel = 0; rel < 2; rel++) begin
      int q;
      q = env.model.fn[f].txq_base + rel;
      env.host.reg_wr(f, R_STATS_QSEL, 32'(rel));
      for (int i = ebt_cnt_model::C_TX_PKTS; i <= ebt_cnt_model::C_TX_ERRORS; i++) begin
        if (!env.sb.cnt.q_exact(q, i)) continue;
        rd64(f, R_STATS_Q_TX_PKTS_LO + 8 * i, v);
        expect_eq($sformatf("function %0d queue %0d %s %s", f, rel, ebt_cnt_model::cnt_name(i), when
                  ), v, env.sb.cnt.q_get(q, i));
        n_cnt++;
      end
    end
  endtask

  virtual task run();
    int episodes;
    int step;
    int n_err;
    int n0;
    bit [31:0] flr;
    longint unsigned at;
    if (!$value$plusargs("episodes=%d", episodes)) episodes = 12;
    // Sweep of the request after the read error's answer: about a frame's line time per
    // step (Dual 1,424 wire bytes at 25 bytes per cycle, Compact at 6.25).
    step               = (env.cfg.cfg_sel == 0) ? 30 : 120;
    n0                 = (env.cfg.cfg_sel == 0) ? 12 : 6;
    env.axi.rd_min     = 100;
    env.axi.rd_max     = 300;
    env.axi.interleave = 1;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(FnA, 1, 2, 1, 1, stream_of(FnA));
    env.host.pf_assign(FnB, 3, 1, 2, 1, stream_of(FnB));
    env.host.msi_setup(0, 15);
    env.host.reg_wr(0, R_FN_EVENT_VEC, 32'd15);
    env.host.msi_setup(FnB, 0);
    env.host.q_setup(FnB, 0, 0, 8, 8, 0, 0, 1, 0, qb);
    setup_a();
    fork
      env.host.poll_loop();
      bystander();
    join_none
    wait_cycles(2000);
    n_err = 0;
    for (int e = 0; e < episodes; e++) begin
      ebt_axi_err_rule rule;
      ebt_tx_expect ex;
      ebt_chunk_list cl;
      longint unsigned t0;
      int d;
      // Queue 0: n0 packets; queue 1: two packets, then one whose second buffer answers
      // DECERR (completed with the read-error status, never sent; the queue stops).
      post(qa0, n0, Len, FnA, 1000 * e);
      post(qa1, 3, Len, FnA, 1000 * e + 500);
      ex        = env.sb.last_tx(qa1.abs_q);
      ex.status = ebt_pkg::TXS_RD_ERR;
      env.sb.withdraw_tx(qa1.abs_q, 1, 0);
      cl   = env.host.tx_chunks[qa1.abs_q][$];
      rule = new(0, cl.a[1], cl.a[1] + 64'd2048, 2'b11);
      env.axi.add_rule(rule);
      env.host.tx_doorbell(qa0);
      env.host.tx_doorbell(qa1);
      t0 = g_cycle;
      while (rule.hits == 0) begin
        wait_cycles(1);
        if (g_cycle - t0 > 200000) $fatal(1, "%s: the read error was never answered", name);
      end
      n_err++;
      d = e * step + int'(env.rng.range(0, step - 1));
      wait_cycles(d);
      $display("%s: [%0d] episode %0d: reset of function %0d %0d cycles after its read error",
               name, g_cycle, e, FnA, d);
      $display("%s: %0d and %0d of its frames expected, %0d of its reads in flight", name,
               env.sb.tx_exp[qa0.abs_q].size(), env.sb.tx_exp[qa1.abs_q].size(), env.axi.reads_of(
               stream_of(FnA)));
      drop_queue(qa0);
      drop_queue(qa1);
      flr_request(FnA, 0);
      flr_wait(FnA, FLR_DRAIN_CYCLES + 40000, flr, at);
      if (flr[FLR_TIMEOUT]) $fatal(1, "%s: FN_FLR.timeout set, the drain should finish", name);
      flr_check_bound(FnA);
      env.sb.tol_deadline[qa0.abs_q] = longint'(at) + tx_watch.margin_of();
      env.sb.tol_deadline[qa1.abs_q] = longint'(at) + tx_watch.margin_of();
      flr_model(FnA);
      env.axi.rules.delete();
      // The port's buffers drain meanwhile: an old frame still in them ends on the wire now.
      wait_cycles(int'(bound_of(FnA)));
      $display("%s: episode %0d: %0d old frames kept at the request, %0d left before done", name,
               e, tx_watch.n_kept[FnA], tx_watch.n_before_done[FnA]);
      if (tx_watch.n_before_done[FnA] != 0) n_met++;
      // The new incarnation: the same queues with new rings, packets checked exactly, and
      // the counters hold its events only.
      setup_a();
      post(qa0, 3, 900, FnA, 1000 * e + 700);
      post(qa1, 2, 600, FnA, 1000 * e + 800);
      env.host.tx_doorbell(qa0);
      env.host.tx_doorbell(qa1);
      wait_queue(qa0, 400000);
      wait_queue(qa1, 400000);
      n_new += 5;
      wait_cycles(500);
      check_counters(FnA, $sformatf("after reset %0d", e));
    end
    stopped = 1;
    wait_cycles(100);
    wait_done(2000000);
    $display("%s: %0d resets, %0d read errors answered before them; %0d packets of function %0d %s",
             name, episodes, n_err, n_b, FnB, "sent");
    $display("%s: %0d new packets of function %0d checked, %0d of its counters compared; %s %0d",
             name, n_new, FnA, n_cnt, "old frames tolerated", env.sb.n_tolerated);
    // The case: jobs of function 1 in txoff or on the wire at the request, in some episode.
    $display("%s: %0d of %0d episodes with old frames leaving between the request and done", name,
             n_met, episodes);
    if (n_met == 0)
      $fatal(
        1,
        "%s: no old frame of function 1 left between a request and its done: %s",
        name,
        "none was in txoff or on the wire, the case was not met"
      );
    finish();
  endtask
endclass
