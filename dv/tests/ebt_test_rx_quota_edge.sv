// ebt_test_rx_quota_edge: quota accounting when both ports deliver frames to the same
// function in the same cycle (the requirements' corner case). Function 1 has a quota of three
// maximum-frame reservations and no pool (the quota bucket's edge); function 2 has no quota
// and a pool limit of three in a pool of four (the pool bucket's edge). For each, two
// 1,518-byte frames (R cells each) held on its bufferless queue 1 leave room for exactly one
// more. Each attempt sends one identical 1,518-byte frame on each port with their starts
// lined up (the MAC drivers start them at the same port clock count, with a swept offset of
// -2 to +2 port cycles), so the two
// classifications reach the receive buffer in the same or nearly the same core cycle; exactly
// one may be admitted. The testbench top observes the classification channels only to record
// whether both were taken in one cycle for the function (cover point cg_adm_edge); the test
// fails if that never happened. Per attempt, the function's drop counter (through the
// registers) must rise by exactly the model's one drop; one buffer is then posted and the
// admitted frame must be delivered exactly (a second admitted frame would be an unexpected
// delivery). At the end the per-function and per-queue drop and packet counters and RXB_FREE
// match the model. On Compact (one port) the pair goes back to back on its single port and
// the same-cycle case cannot occur. +attempts=N per function (default 40 Dual, 8 Compact).
// Where RXB_FREE is checked, RXB_USED and RXB_POOL_USED are compared with the model too.
class ebt_test_rx_quota_edge extends ebt_test_isol;
  ebt_cov_adm cov;
  ebt_rxb_use use_chk;
  int         np;
  int         n_att;

  function new(ebt_env e);
    super.new(e, "rx_quota_edge");
    cov     = new();
    use_chk = new(e, "rx_quota_edge");
  endfunction

  function bit [47:0] mac_of(int f);
    return 48'h02_00_00_00_00_00 | 48'(f);
  endfunction

  // Function f at its edge: two frames held on q1, then n_att pairs to q0; returns the
  // attempts whose classifications met in one cycle.
  task edge_attempts(int f, ebt_q_state q0, ebt_q_state q1, string what, output int hits);
    longint unsigned d0;
    longint unsigned d1;
    longint unsigned v;
    int na;
    env.host.pf_set_defq(f, 1);
    for (int k = 0; k < 2; k++) void'(send_rx_adm(mk(mac_of(f), 1518, (32'(f) << 24) | 32'(k)), 0));
    rx_settle();
    env.host.pf_set_defq(f, 0);
    rxb_check($sformatf("with function %0d at the %s edge", f, what), '{f});
    use_chk.expect_model($sformatf("with function %0d at the %s edge", f, what), rxb, '{1, 2});
    hits = 0;
    rd64(f, R_STATS_FN_RX_DROPS, d0);
    for (int a = 0; a < n_att; a++) begin
      ebt_frame f0;
      ebt_frame f1;
      longint unsigned base;
      longint unsigned same0;
      int off;
      int adm;
      f0      = mk(mac_of(f), 1518, (32'(f) << 24) | 32'h0010_0000 | 32'(a));
      f1      = new();
      f1.data = f0.data;
      f1.name = {f0.name, "_twin"};
      same0   = g_cls_same_fn;
      off     = 0;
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
      rd64(f, R_STATS_FN_RX_DROPS, d1);
      adm = 2 - int'(d1 - d0);
      d0  = d1;
      cov.sample(g_cls_same_fn != same0, adm);
      if (g_cls_same_fn != same0) begin
        hits++;
        if (g_cls_same_fn_func != f)
          $fatal(
            1,
            "%s: same-cycle classifications for function %0d, expected %0d",
            name,
            g_cls_same_fn_func,
            f
          );
      end
      if (adm != 1)
        $fatal(
          1,
          "%s: %s edge, attempt %0d (offset %0d, %s): %0d of the pair admitted, %s",
          name,
          what,
          a,
          off,
          (g_cls_same_fn != same0) ? "same cycle" : "apart",
          adm,
          "expected 1"
        );
      // Deliver the admitted frame: one buffer.
      env.host.rx_post(q0, 1);
      env.host.rx_doorbell(q0);
      wait_q_delivered(q0, 50000);
      rxb.release_one(q0.abs_q);
      wait_cycles(100);
    end
    $display("%s: %s edge of function %0d: %0d attempts, %0d with both classifications %s", name,
             what, f, n_att, hits, "in the same cycle");
    check_rx_drops($sformatf("after the %s attempts", what), f, '{0, 1});
    rd64(f, R_STATS_FN_RX_PKTS, v);
    expect_eq($sformatf("STATS_FN_RX_PKTS of function %0d", f), v, n_att);
    env.host.reg_wr(f, R_STATS_QSEL, 32'd0);
    rd64(f, R_STATS_Q_RX_PKTS, v);
    expect_eq($sformatf("STATS_Q_RX_PKTS of function %0d queue 0", f), v, n_att);
    rxb_check($sformatf("after the %s attempts", what), '{f});
    use_chk.expect_model($sformatf("after the %s attempts", what), rxb, '{1, 2});
    // Deliver the two held frames; their cells return.
    env.host.rx_post(q1, 4);
    env.host.rx_doorbell(q1);
    wait_q_delivered(q1, 50000);
    void'(rxb.release_queue(q1.abs_q));
    wait_cycles(500);
  endtask

  virtual task run();
    ebt_q_state q[2][2];
    int r;
    int h1;
    int h2;
    np = int'(env.cfg.num_ports);
    r  = rxb.r_cells;
    if (!$value$plusargs("attempts=%d", n_att)) n_att = (np > 1) ? 40 : 8;
    env.host.auto_repost = 0;  // one buffer per attempt, posted by the test
    env.axi.wr_min       = 20;
    env.axi.wr_max       = 100;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 2, stream_of(1));
    env.host.pf_assign(2, 2, 1, 3, 2, stream_of(2));
    rxb_program(4 * r, 1, 3 * r, 0);
    rxb_program(4 * r, 2, 0, 3 * r);
    env.host.pf_set_rx_miss(0);
    for (int f = 1; f <= 2; f++) begin
      env.host.pf_filter_add(mac_of(f), 0, 0, 64'h1 << f);
      env.host.msi_setup(f, 0);
      for (int i = 0; i < 2; i++) env.host.q_setup(f, i, 1, 6, 6, 11, 0, 1, 0, q[f-1][i]);
    end
    fork
      env.host.poll_loop();
    join_none
    edge_attempts(1, q[0][0], q[0][1], "quota", h1);
    edge_attempts(2, q[1][0], q[1][1], "pool", h2);
    if (np > 1 && (h1 == 0 || h2 == 0))
      $fatal(
        1, "%s: the two ports' classifications never met in one cycle (%0d, %0d)", name, h1, h2
      );
    rxb_check("at the end", '{1, 2});
    expect_eq("RXB_FREE is every cell at the end", rxb.free_cells(), rxb.cells_total);
    use_chk.expect_model("at the end", rxb, '{0, 1, 2});
    finish();
    use_chk.report();
  endtask
endclass
