// ebt_test_rx_dma_err: RX payload write errors. Function 1's RX queue answers SLVERR on the
// buffer of its descriptor k1, function 3's (on Compact also) DECERR on the buffer of its
// descriptor k3. By the architecture (errors) and the host programming model: the frames
// before it are delivered exactly; the frame written into the failing buffer completes with
// the DMA error flag (length, buffer count and the other flags as the model predicts; its
// buffer bytes are not compared); the queue stops (Q_STATUS error, cause RX payload write),
// later frames to it are not delivered; the function gets FN_STATUS.error, its FN_ERR_CAUSE
// bit and an event MSI. Function 2 receives and sends throughout, never reports an error and
// gets no event MSI. The ordering monitor accepts a DMA-error completion whose payload lines
// were never written.
class ebt_test_rx_dma_err extends ebt_test_base;
  function new(ebt_env e);
    super.new(e, "rx_dma_err");
  endfunction

  function ebt_frame mk(bit [47:0] dmac, int k, string tag);
    ebt_pkt_build b = new();
    byte unsigned d[$];
    byte unsigned pay[$];
    ebt_frame f = new();
    b.dmac  = dmac;
    b.udp   = k % 2;
    b.src4  = 32'h0A07_0000 | 32'(k);
    b.sport = 16'(1000 + k);
    for (int i = 0; i < 30 + (k * 53) % 1200; i++) pay.push_back(8'(env.rng.next32()));
    b.build(d, pay, env.rng);
    f.data = d;
    f.name = $sformatf("%s%0d", tag, k);
    return f;
  endfunction

  // Send frame k to function f's queue, predicting a DMA error when bad.
  function void send_pred(ebt_frame fr, int p, bit bad);
    ebt_rx_expect xs[$];
    fr.port = p;
    env.model.predict_rx(fr, xs);
    foreach (xs[i]) begin
      if (bad) begin
        xs[i].dma_err  = 1;
        xs[i].flags[9] = 1;
      end
      env.sb.add_rx(xs[i]);
    end
    env.mac_rx[p].send(fr);
  endfunction

  task check_stopped(int f, ebt_q_state q, int ev_before);
    bit [31:0] st;
    int t;
    t = 0;
    do begin
      env.host.reg_wr(f, R_QSEL, 32'h1_0000);
      env.host.reg_rd(f, R_Q_STATUS, st);
      if (++t > 200) break;
      if (!st[2]) wait_cycles(20);
    end while (!st[2]);
    if (!st[2] || st[15:12] != 4'(ebt_pkg::QERR_PAY_WR))
      $fatal(
        1,
        "%s: function %0d RX queue Q_STATUS %08h, expected error, cause %0d",
        name,
        f,
        st,
        ebt_pkg::QERR_PAY_WR
      );
    $display("%s: function %0d's RX queue stopped, Q_STATUS %08h", name, f, st);
    env.host.reg_rd(f, R_FN_STATUS, st);
    if (!st[2]) $fatal(1, "%s: function %0d FN_STATUS %08h without the error bit", name, f, st);
    env.host.reg_rd(f, 12'h04C, st);
    if (!st[ebt_pkg::QERR_PAY_WR])
      $fatal(
        1, "%s: function %0d FN_ERR_CAUSE %08h without bit %0d", name, f, st, ebt_pkg::QERR_PAY_WR
      );
    t = 0;
    while (env.host.msi_total(
      f, 15
    ) <= ev_before) begin
      wait_cycles(20);
      if (++t > 200) $fatal(1, "%s: no function-event MSI for function %0d", name, f);
    end
  endtask

  virtual task run();
    ebt_q_state rq[4];
    ebt_q_state tq;
    int kbad[4];
    int nfr;
    int ev[4];
    bit [31:0] st;
    int funcs[$];
    bit [63:0] macs[4];
    if (!$value$plusargs("frames=%d", nfr)) nfr = 12;
    env.axi.wr_min = 10;
    env.axi.wr_max = 300;
    funcs          = '{1, 2, 3};
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    for (int i = 0; i < 3; i++) begin
      int f;
      f = funcs[i];
      env.host.pf_assign(f, f, 1, f, 1, stream_of(f));
      env.host.pf_set_defq(f, 0);
      macs[f] = 64'h02_00_00_00_00_00 | 64'(f);
      env.host.pf_filter_add(48'(macs[f]), 0, 0, 64'h1 << f);
      env.host.msi_setup(f, 0);
      env.host.msi_setup(f, 15);
      env.host.reg_wr(f, R_FN_EVENT_VEC, 32'd15);
      env.host.q_setup(f, 0, 1, 5, 5, 11, 0, 1, 0, rq[f]);
      env.host.rx_post(rq[f], 32);
      ev[f] = 0;
    end
    rx_buffer_split(funcs);
    env.host.q_setup(2, 0, 0, 5, 5, 0, 0, 1, 0, tq);
    // The failing buffers: descriptor k1 of function 1 (SLVERR), k3 of function 3 (DECERR).
    kbad[1] = int'(env.rng.range(0, 5));
    kbad[3] = int'(env.rng.range(0, 5));
    kbad[2] = -1;
    for (int i = 0; i < 3; i += 2) begin
      ebt_axi_err_rule rule;
      bit [63:0] b;
      int f;
      f    = funcs[i];
      b    = env.mem.rd_le(rq[f].ring_base + 64'(8 * kbad[f]), 8);
      rule = new(1, b, b + 64'd2048, (f == 1) ? 2'b10 : 2'b11);
      env.axi.add_rule(rule);
    end
    // No automatic repost: the descriptor indices of the failing buffers stay fixed.
    env.host.auto_repost = 0;
    foreach (funcs[i]) env.host.rx_doorbell(rq[funcs[i]]);
    fork
      env.host.poll_loop();
    join_none
    for (int k = 0; k < nfr; k++) begin
      foreach (funcs[i]) begin
        int f;
        ebt_frame fr;
        f  = funcs[i];
        fr = mk(48'(macs[f]), k, $sformatf("f%0d_", f));
        if (kbad[f] < 0 || k <= kbad[f])
          send_pred(fr, (f == 2) ? k % int'(env.cfg.num_ports) : 0, k == kbad[f]);
        else if (k == kbad[f] + 1) env.mac_rx[0].send(fr);  // to a stopped queue: not delivered
      end
      if (k % 3 == 0) begin
        ebt_pkt_build b = new();
        byte unsigned pkt[$];
        byte unsigned pay[$];
        ebt_pkg::ebt_tx_desc_t d0;
        d0     = '0;
        b.src4 = 32'h0A08_0000 | 32'(k);
        for (int i = 0; i < 100; i++) pay.push_back(8'(i));
        b.build(pkt, pay, env.rng);
        env.host.tx_post(tq, pkt, d0, 1, $sformatf("by_tx%0d", k));
        env.host.tx_doorbell(tq);
      end
      wait_cycles(100);
    end
    wait_done();
    wait_cycles(2000);
    check_stopped(1, rq[1], 0);
    check_stopped(3, rq[3], 0);
    env.host.reg_rd(2, R_FN_STATUS, st);
    if (st[2]) $fatal(1, "%s: function 2 reports an error (%08h)", name, st);
    env.host.reg_wr(2, R_QSEL, 32'h1_0000);
    env.host.reg_rd(2, R_Q_STATUS, st);
    if (st[2] || !st[0]) $fatal(1, "%s: function 2's RX queue Q_STATUS %08h", name, st);
    if (env.host.msi_total(2, 15) != 0) $fatal(1, "%s: function 2 got an event MSI", name);
    // The frames sent to the stopped queues may be dropped or wait: not predicted.
    env.sb.cnt.mark_inexact(1, rq[1].abs_q, ebt_cnt_model::C_RX_DROPS);
    env.sb.cnt.mark_inexact(3, rq[3].abs_q, ebt_cnt_model::C_RX_DROPS);
    finish();
  endtask
endclass
