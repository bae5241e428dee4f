// ebt_test_rx_quota_edge: quota accounting when both ports deliver frames to the same
// function in the same cycle (the requirements' corner case). Function 1 has a quota of three
// maximum-frame reservations and no pool; two 1,518-byte frames (R cells each) held on its
// bufferless queue 1 leave room for exactly one more. Each attempt sends one identical
// 1,518-byte frame on each port with their starts lined up (the MAC drivers start them at the
// same port clock count, with a swept offset of -2 to +2 port cycles), so the two
// classifications reach the receive buffer in the same or nearly the same core cycle; exactly
// one may be admitted. The testbench top observes the classification channels only to record
// whether both were taken in one cycle for the function (cover point cg_adm_edge); the test
// fails if that never happened. Per attempt, the function's drop counter (through the
// registers) must rise by exactly the model's one drop; one buffer is then posted and the
// admitted frame must be delivered exactly (a second admitted frame would be an unexpected
// delivery). At the end the per-function and per-queue drop and packet counters and RXB_FREE
// match the model. On Compact (one port) the pair goes back to back on its single port and
// the same-cycle case cannot occur. +attempts=N (default 40 Dual, 8 Compact).
class ebt_test_rx_quota_edge extends ebt_test_isol;
  ebt_cov_adm cov;

  function new(ebt_env e);
    super.new(e, "rx_quota_edge");
    cov = new();
  endfunction

  virtual task run();
    ebt_q_state q0;
    ebt_q_state q1;
    int r;
    int na;
    int hits;
    int n_att;
    int np;
    longint unsigned d0;
    longint unsigned d1;
    longint unsigned v;
    bit [47:0] mac1;
    np   = int'(env.cfg.num_ports);
    mac1 = 48'h02_00_00_00_00_01;
    r    = rxb.r_cells;
    if (!$value$plusargs("attempts=%d", n_att)) n_att = (np > 1) ? 40 : 8;
    env.host.auto_repost = 0;  // one buffer per attempt, posted by the test
    env.axi.wr_min       = 20;
    env.axi.wr_max       = 100;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 2, stream_of(1));
    rxb_program(0, 1, 3 * r, 0);
    env.host.pf_set_rx_miss(0);
    env.host.pf_filter_add(mac1, 0, 0, 64'h2);
    env.host.msi_setup(1, 0);
    env.host.q_setup(1, 0, 1, 6, 6, 11, 0, 1, 0, q0);
    env.host.q_setup(1, 1, 1, 6, 6, 11, 0, 1, 0, q1);
    fork
      env.host.poll_loop();
    join_none
    // Two frames held on queue 1: one reservation of the quota is left.
    env.host.pf_set_defq(1, 1);
    for (int k = 0; k < 2; k++) void'(send_rx_adm(mk(mac1, 1518, 32'h0100_0000 + 32'(k)), 0));
    rx_settle();
    env.host.pf_set_defq(1, 0);
    rxb_check("at the quota edge", '{1});
    hits = 0;
    rd64(1, R_STATS_FN_RX_DROPS, d0);
    for (int a = 0; a < n_att; a++) begin
      ebt_frame f0;
      ebt_frame f1;
      longint unsigned base;
      longint unsigned same0;
      int off;
      int adm;
      f0      = mk(mac1, 1518, 32'h0110_0000 | 32'(a));
      f1      = new();
      f1.data = f0.data;
      f1.name = {f0.name, "_twin"};
      same0   = g_cls_same_fn;
      if (np > 1) begin
        // Start both frames at one port clock count (+ the offset) a little ahead.
        off = (a % 5) - 2;
        base = (env.mac_rx[0].n_pclk > env.mac_rx[1].n_pclk) ? env.mac_rx[0].n_pclk :
            env.mac_rx[1].n_pclk;
        base += 40 + longint'(a % 3);
        env.mac_rx[0].hold_until = base + longint'((off < 0) ? -off : 0);
        env.mac_rx[1].hold_until = base + longint'((off > 0) ? off : 0);
        na                       = send_rx_adm(f0, 0) + send_rx_adm(f1, 1);
      end else begin
        na = send_rx_adm(f0, 0) + send_rx_adm(f1, 0);
      end
      if (na != 1) $fatal(1, "%s: the model admits %0d of the pair, expected 1", name, na);
      rx_settle(300);
      rd64(1, R_STATS_FN_RX_DROPS, d1);
      adm = 2 - int'(d1 - d0);
      d0  = d1;
      cov.sample(g_cls_same_fn != same0, adm);
      if (g_cls_same_fn != same0) begin
        hits++;
        if (g_cls_same_fn_func != 1)
          $fatal(
            1,
            "%s: same-cycle classifications for function %0d, expected 1",
            name,
            g_cls_same_fn_func
          );
      end
      if (adm != 1)
        $fatal(
          1,
          "%s: attempt %0d (offset %0d, %s): %0d of the pair admitted, expected 1",
          name,
          a,
          (np > 1) ? off : 0,
          (g_cls_same_fn != same0) ? "same cycle" : "apart",
          adm
        );
      // Deliver the admitted frame: one buffer.
      env.host.rx_post(q0, 1);
      env.host.rx_doorbell(q0);
      wait_q_delivered(q0, 50000);
      rxb.release_one(q0.abs_q);
      wait_cycles(100);
    end
    $display("%s: %0d attempts, %0d with both classifications in the same cycle", name, n_att,
             hits);
    if (np > 1 && hits == 0)
      $fatal(1, "%s: the two ports' classifications never met in one cycle", name);
    check_rx_drops("after the attempts", 1, '{0, 1});
    rd64(1, R_STATS_FN_RX_PKTS, v);
    expect_eq("STATS_FN_RX_PKTS of function 1", v, n_att);
    env.host.reg_wr(1, R_STATS_QSEL, 32'd0);
    rd64(1, R_STATS_Q_RX_PKTS, v);
    expect_eq("STATS_Q_RX_PKTS of queue 0", v, n_att);
    rxb_check("after the attempts", '{1});
    // Deliver the two held frames; every cell returns.
    env.host.rx_post(q1, 4);
    env.host.rx_doorbell(q1);
    wait_done(50000);
    void'(rxb.release_queue(q1.abs_q));
    wait_cycles(500);
    rxb_check("at the end", '{1});
    finish();
  endtask
endclass
