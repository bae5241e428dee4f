// ebt_test_db_foreign: doorbells and queue accesses of one function to queues it does not
// own, and reassignment of queue ranges by the PF. Function 1 owns TX and RX queues 1-2,
// function 2 owns 3-4 and has a TX and an RX queue enabled with descriptors written but no
// doorbell. Function 1 rings TXDB, RXDB and CQDB for relative queues 2 and 5 (beyond its
// count: absolute queue 3 would be function 2's) and reads and writes the queue window with
// QSEL beyond its count: each is ignored (no AXI request of either function, function 2's
// producer index and configuration unchanged, the window read returns zero) and counted in
// DB_DROPPED. Both functions then send and receive, checked exactly. The PF then moves the
// ranges: with the queues disabled and drained, function 1 gets queue 5 only and function 2
// gets 1-2 (function 1's former queues; its relative queue 0 is function 1's former queue
// 0); both set their queues up again and traffic must go
// through the new translation (AxUSER of every request is the new owner's stream ID, checked
// by the ordering monitor), while function 1's doorbell for its former relative queue 1 is
// now foreign and counted.
class ebt_test_db_foreign extends ebt_test_isol;
  function new(ebt_env e);
    super.new(e, "db_foreign");
  endfunction

  task disable_q(ebt_q_state q);
    bit [31:0] st;
    int t;
    env.host.reg_wr(q.func, R_QSEL, (32'(q.rx) << 16) | 32'(q.rel));
    env.host.reg_wr(q.func, R_Q_CTRL, 32'h0);
    t = 0;
    do begin
      env.host.reg_rd(q.func, R_Q_STATUS, st);
      if (++t > 2000) $fatal(1, "%s: queue %0d never drained (%08h)", name, q.abs_q, st);
    end while (!st[1]);
    q.enabled = 0;
  endtask

  // A few TX packets on q and RX frames to function f's MAC.
  task traffic(ebt_q_state tq, int f, int n, bit [31:0] tag0);
    for (int k = 0; k < n; k++)
      tx_one(tq, int'(env.rng.range(60, 900)), tag0 | 32'(k), int'(env.rng.range(1, 3)), $sformatf(
             "f%0d_%0d", f, k));
    env.host.tx_doorbell(tq);
    for (int k = 0; k < n; k++)
      void'(send_rx_adm(
        mk(
          48'h02_00_00_00_00_00 | 48'(f), int'(env.rng.range(60, 900)), tag0 | 32'h8000 | 32'(k)
        ),
        k % int'(env.cfg.num_ports)
      ));
  endtask

  virtual task run();
    ebt_q_state t1;
    ebt_q_state r1;
    ebt_q_state t2;
    ebt_q_state r2;
    ebt_req_watch w1;
    ebt_req_watch w2;
    bit [31:0] v;
    bit [31:0] prod2;
    int exp1;
    w1 = new(stream_of(1));
    w2 = new(stream_of(2));
    env.axi.add_listener(w1);
    env.axi.add_listener(w2);
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 2, 1, 2, stream_of(1));
    env.host.pf_assign(2, 3, 2, 3, 2, stream_of(2));
    rx_buffer_split('{0, 1, 2});
    for (int f = 0; f < 3; f++) rxb.set_func(f, 1 << 20, 1 << 20);  // space is ample
    env.host.pf_set_rx_miss(0);
    env.host.pf_set_defq(1, 0);
    env.host.pf_set_defq(2, 0);
    env.host.pf_filter_add(48'h02_00_00_00_00_01, 0, 0, 64'h2);
    env.host.pf_filter_add(48'h02_00_00_00_00_02, 0, 0, 64'h4);
    env.host.msi_setup(1, 0);
    env.host.msi_setup(2, 0);
    env.host.q_setup(1, 0, 0, 6, 6, 0, 0, 1, 0, t1);
    env.host.q_setup(1, 0, 1, 6, 6, 11, 0, 1, 0, r1);
    env.host.q_setup(2, 0, 0, 6, 6, 0, 0, 1, 0, t2);
    env.host.q_setup(2, 0, 1, 6, 6, 11, 0, 1, 0, r2);
    // Function 2: descriptors in its rings, no doorbell yet (a leaked doorbell would fetch).
    tx_one(t2, 300, 32'h0200_0000, 1, "f2_wait");
    env.host.rx_post(r2, 8);
    env.host.reg_rd(1, R_DB_DROPPED, v);
    expect_eq("DB_DROPPED of function 1 at the start", v, 0);
    wait_cycles(200);
    w1.armed = 1;
    w2.armed = 1;
    exp1     = 0;
    for (int i = 0; i < 2; i++) begin
      int rel;
      rel = (i == 0) ? 2 : 5;
      env.host.reg_wr(1, R_TXDB, (32'(rel) << 16) | 32'd1);
      env.host.reg_wr(1, R_RXDB, (32'(rel) << 16) | 32'd8);
      env.host.reg_wr(1, R_CQDB, (32'h1 << 31) | (32'(rel) << 16) | 32'd0);
      env.host.reg_wr(1, R_CQDB, (32'h1 << 31) | (32'h1 << 30) | (32'(rel) << 16) | 32'd0);
      exp1 += 4;
    end
    // Queue window beyond the count: a write and a read, each ignored and counted.
    env.host.reg_wr(1, R_QSEL, 32'd2);
    env.host.reg_wr(1, R_Q_RING_LO, 32'hDEAD_0000);
    env.host.reg_rd(1, R_Q_RING_LO, v);
    expect_eq("foreign queue window read", v, 0);
    env.host.reg_rd(1, R_Q_CTRL, v);
    expect_eq("foreign queue window read of Q_CTRL", v, 0);
    exp1 += 3;
    env.host.reg_rd(1, R_DB_DROPPED, v);
    expect_eq("DB_DROPPED of function 1 after foreign accesses", v, exp1);
    env.host.reg_rd(2, R_DB_DROPPED, v);
    expect_eq("DB_DROPPED of function 2", v, 0);
    wait_cycles(2000);
    w1.armed = 0;
    w2.armed = 0;
    if (w1.n_seen + w2.n_seen != 0)
      $fatal(1, "%s: %0d AXI requests after foreign doorbells only", name, w1.n_seen + w2.n_seen);
    // Function 2's queue is untouched: producer index and ring base as it wrote them.
    env.host.reg_wr(2, R_QSEL, 32'd0);
    env.host.reg_rd(2, R_Q_PROD, prod2);
    expect_eq("Q_PROD of function 2's TX queue", prod2[15:0], 0);
    env.host.reg_rd(2, R_Q_RING_LO, v);
    expect_eq("Q_RING_LO of function 2's TX queue", v, t2.ring_base[31:0]);
    // Normal traffic of both.
    fork
      env.host.poll_loop();
    join_none
    env.host.tx_doorbell(t2);
    env.host.rx_doorbell(r2);
    env.host.rx_post(r1, 32);
    env.host.rx_doorbell(r1);
    env.host.rx_post(r2, 24);
    env.host.rx_doorbell(r2);
    traffic(t1, 1, 8, 32'h0110_0000);
    traffic(t2, 2, 8, 32'h0210_0000);
    wait_done(400000);
    // Reassignment: queues disabled and drained, then new ranges.
    disable_q(t1);
    disable_q(r1);
    disable_q(t2);
    disable_q(r2);
    env.host.pf_assign(1, 5, 1, 5, 1, stream_of(1));
    env.host.pf_assign(2, 1, 2, 1, 2, stream_of(2));
    env.host.reg_rd(1, R_FN_TXQ_INFO, v);
    expect_eq("FN_TXQ_INFO of function 1 after reassignment", v[10:0], 1);
    env.host.q_setup(1, 0, 0, 6, 6, int'(env.cfg.num_ports) - 1, 0, 1, 0, t1);
    env.host.q_setup(1, 0, 1, 6, 6, 11, 0, 1, 0, r1);
    env.host.q_setup(2, 0, 0, 6, 6, 0, 0, 1, 0, t2);
    env.host.q_setup(2, 0, 1, 6, 6, 11, 0, 1, 0, r2);
    expect_eq("function 1's TX queue after reassignment", t1.abs_q, 5);
    expect_eq("function 2's TX queue after reassignment", t2.abs_q, 1);
    env.host.reg_rd(1, R_DB_DROPPED, v);
    exp1 = int'(v);
    env.host.reg_wr(1, R_TXDB, (32'd1 << 16) | 32'd1);  // former relative queue 1: foreign now
    exp1++;
    env.host.reg_rd(1, R_DB_DROPPED, v);
    expect_eq("DB_DROPPED of function 1 after reassignment", v, exp1);
    env.host.rx_post(r1, 32);
    env.host.rx_doorbell(r1);
    env.host.rx_post(r2, 32);
    env.host.rx_doorbell(r2);
    traffic(t1, 1, 8, 32'h0120_0000);
    traffic(t2, 2, 8, 32'h0220_0000);
    wait_done(400000);
    $display("%s: %0d register values checked", name, n_checks);
    finish();
  endtask
endclass
