// ebt_test_flr_timeout: a function-level reset whose drain never finishes. Every read of
// function 1 is withheld by the memory (never answered), so its outstanding read count
// cannot reach zero. Function 2 sends and receives throughout on every port, checked
// exactly. The PF resets function 1: while it runs, FN_FLR and FN_STATUS show busy and
// function 1's doorbells are ignored and counted in DB_DROPPED; the reset must end with
// FN_FLR done and timeout within the specification's drain limit (65,536 cycles) plus the
// short scrub steps (4,096 cycles allowed), with the PF's event MSI. Then function 1's queue
// is set up again with new rings and new data, and only then does the memory answer the
// withheld reads (with the data of when they were issued): nothing of it may reach the
// reused queue; function 1's new packets arrive exactly, and function 2 keeps running.
// Frames to function 1 during its reset, and after done before its queue is set up again,
// are refused; after done its RX drop counters (function and queue) must count those decided
// after the scrub request, which follows the drain's time-out (ebt_test_isol::
// flr_settle_drops): none of the first, all of the second; at the end they must equal the
// model's count again.
class ebt_test_flr_timeout extends ebt_test_isol;
  int n_f2_tx = 0;
  int n_f2_rx = 0;
  bit stop_f2 = 0;

  function new(ebt_env e);
    super.new(e, "flr_timeout");
  endfunction

  // Function 2's traffic: a TX packet and an RX frame every few hundred cycles.
  task f2_traffic(ebt_q_state tq[$], ebt_q_state rq);
    int k;
    k = 0;
    while (!stop_f2) begin
      ebt_q_state q;
      q = tq[k%tq.size()];
      tx_one(q, int'(env.rng.range(60, 1200)), 32'h0200_0000 | 32'(k), int'(env.rng.range(1, 4)),
             $sformatf("f2_%0d", k));
      env.host.tx_doorbell(q);
      n_f2_tx++;
      void'(send_rx_adm(
        mk(
          48'h02_00_00_00_00_02, int'(env.rng.range(64, 1000)), 32'h0201_0000 | 32'(k)
        ),
        k % int'(env.cfg.num_ports)
      ));
      n_f2_rx++;
      k++;
      wait_cycles(int'(env.rng.range(200, 600)));
    end
  endtask

  virtual task run();
    ebt_q_state q1;
    ebt_q_state r1;
    ebt_q_state r2;
    ebt_q_state tq2[$];
    bit [31:0] st;
    bit [31:0] flr;
    bit [31:0] dbd0;
    bit [31:0] dbd1;
    int pf_msi0;
    int t;
    longint unsigned req_cycle;
    longint unsigned done_cycle;
    env.axi.rd_min = 100;
    env.axi.rd_max = 400;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    env.host.pf_assign(2, 2, 2, 2, 1, stream_of(2));
    rx_buffer_split('{0, 1, 2});
    for (int f = 0; f < 3; f++) rxb.set_func(f, 1 << 20, 1 << 20);  // never short of space
    env.host.pf_set_defq(1, 0);
    env.host.pf_set_defq(2, 0);
    env.host.pf_set_rx_miss(0);
    env.host.pf_filter_add(48'h02_00_00_00_00_01, 0, 0, 64'h2);
    env.host.pf_filter_add(48'h02_00_00_00_00_02, 0, 0, 64'h4);
    env.host.msi_setup(0, 15);
    env.host.reg_wr(0, R_FN_EVENT_VEC, 32'd15);
    env.host.msi_setup(1, 0);
    env.host.msi_setup(2, 0);
    env.host.q_setup(1, 0, 0, 6, 6, 0, 0, 1, 0, q1);
    env.host.q_setup(1, 0, 1, 6, 6, 11, 0, 1, 0, r1);
    for (int i = 0; i < 2; i++) begin
      ebt_q_state q;
      env.host.q_setup(2, i, 0, 6, 6, i % int'(env.cfg.num_ports), 0, 4, 20, q);
      tq2.push_back(q);
    end
    env.host.q_setup(2, 0, 1, 6, 6, 11, 0, 4, 20, r2);
    env.host.rx_post(r2, 64);
    env.host.rx_doorbell(r2);
    fork
      env.host.poll_loop();
      f2_traffic(tq2, r2);
    join_none
    // Function 1: packets whose reads are never answered.
    env.axi.rd_withhold[stream_of(1)] = 1;
    for (int k = 0; k < 6; k++) tx_one(q1, 500, 32'h0100_0000 | 32'(k), 2, $sformatf("old%0d", k));
    env.host.tx_doorbell(q1);
    env.host.rx_post(r1, 16);
    env.host.rx_doorbell(r1);
    t = 0;
    while (env.axi.reads_of(
      stream_of(1)
    ) == 0 || n_f2_tx < 4) begin
      wait_cycles(10);
      if (++t > 20000) $fatal(1, "%s: function 1 never issued a read", name);
    end
    wait_cycles(500);
    $display("%s: FLR of function 1 at %0d with %0d reads withheld", name, g_cycle,
             env.axi.reads_of(stream_of(1)));
    pf_msi0 = env.host.msi_total(0, 15);
    env.host.reg_rd(1, R_DB_DROPPED, dbd0);
    drop_queue(q1);
    drop_queue(r1);
    req_cycle = g_cycle;
    flr_request(1, 0);
    // While it runs: busy, doorbells ignored and counted, nothing of function 1 delivered.
    wait_cycles(2000);
    env.host.reg_rd(1, R_FN_STATUS, st);
    if (!st[0] || st[1]) $fatal(1, "%s: FN_STATUS %08h during the reset, expected busy", name, st);
    env.host.reg_wr(0, R_FSEL, 32'd1);
    env.host.reg_rd(0, R_FN_FLR, flr);
    if (!flr[FLR_BUSY] || flr[FLR_DONE] || flr[FLR_TIMEOUT])
      $fatal(1, "%s: FN_FLR %08h during the reset, expected busy only", name, flr);
    env.host.reg_wr(1, R_TXDB, 32'h0000_0003);
    env.host.reg_wr(1, R_RXDB, 32'h0000_0020);
    env.host.reg_wr(1, R_TXDB, 32'h0000_0004);
    env.host.reg_rd(1, R_DB_DROPPED, dbd1);
    expect_eq("DB_DROPPED after three doorbells in reset", dbd1 - dbd0, 3);
    // Frames to function 1 while it is in reset are refused (not predicted; recorded).
    for (int k = 0; k < 4; k++) begin
      ebt_frame fr;
      fr = mk(48'h02_00_00_00_00_01, 300, 32'h0102_0000 | 32'(k));
      flr_drops.add(1, fr, r1.abs_q);
      env.mac_rx[k%int'(env.cfg.num_ports)].send(fr);
    end
    flr_wait(1, FLR_DRAIN_CYCLES + 4096 + 8000, flr, done_cycle);
    $display("%s: FLR done at %0d, %0d cycles after the request, FN_FLR %08h", name, done_cycle,
             done_cycle - req_cycle, flr);
    if (!flr[FLR_TIMEOUT]) $fatal(1, "%s: FN_FLR.timeout not set: %08h", name, flr);
    flr_check_bound(1);  // the function manager page's reset length bound
    // The reset may end no later than the drain limit plus the scrub steps (and the poll).
    if (done_cycle - req_cycle > FLR_DRAIN_CYCLES + 4096 + 200)
      $fatal(
        1,
        "%s: done %0d cycles after the request, limit %0d",
        name,
        done_cycle - req_cycle,
        FLR_DRAIN_CYCLES + 4096 + 200
      );
    if (done_cycle - req_cycle < FLR_DRAIN_CYCLES)
      $fatal(
        1,
        "%s: done after %0d cycles, before the drain limit with reads outstanding",
        name,
        done_cycle - req_cycle
      );
    env.sb.tol_deadline[q1.abs_q] = longint'(done_cycle) + 200;
    // Two frames to function 1 after done, its queue not yet set up again: refused, drops of
    // its new incarnation. Then its RX drops against the frames' sides of the scrub request.
    for (int k = 0; k < 2; k++) begin
      ebt_frame fr;
      fr = mk(48'h02_00_00_00_00_01, 200, 32'h0103_0000 | 32'(k));
      flr_drops.add(1, fr, r1.abs_q);
      env.mac_rx[k%int'(env.cfg.num_ports)].send(fr);
    end
    t = 0;
    while (!flr_drops.decided(
      1, longint'(g_cycle)
    )) begin
      wait_cycles(10);
      if (++t > 20000) $fatal(1, "%s: function 1's frames not decided", name);
    end
    rxb.clear_counts(1, '{r1.abs_q});
    flr_settle_drops(1);
    if (flr_drops.n_old != 4 || flr_drops.n_new != 2)
      $fatal(
        1,
        "%s: test error: %0d of 4 frames refused in the reset, %0d of 2 after it",
        name,
        flr_drops.n_old,
        flr_drops.n_new
      );
    check_rx_drops("after its reset", 1, '{0});
    wait_cycles(300);
    if (env.host.msi_total(0, 15) <= pf_msi0) $fatal(1, "%s: no FLR-done MSI to the PF", name);
    // Function 1 again: new rings and new data, then the memory answers the old reads.
    env.host.msi_setup(1, 0);
    env.host.q_setup(1, 0, 0, 6, 6, 0, 0, 1, 0, q1);
    env.host.q_setup(1, 0, 1, 6, 6, 11, 0, 1, 0, r1);
    env.host.rx_post(r1, 32);
    env.host.rx_doorbell(r1);
    for (int k = 0; k < 8; k++) tx_one(q1, 700, 32'h0110_0000 | 32'(k), 2, $sformatf("new%0d", k));
    env.axi.rd_withhold.delete(stream_of(1));
    env.host.tx_doorbell(q1);
    wait_cycles(200);
    $display("%s: releasing %0d withheld reads of function 1 at %0d", name, env.axi.reads_of(
             stream_of(1)), g_cycle);
    env.axi.release_reads(stream_of(1));
    for (int k = 0; k < 6; k++)
      void'(send_rx_adm(
        mk(48'h02_00_00_00_00_01, 400, 32'h0111_0000 | 32'(k)), k % int'(env.cfg.num_ports)
      ));
    wait_cycles(20000);
    stop_f2 = 1;
    wait_done(1000000);
    rx_sync(r1);
    check_rx_drops("at the end", 1, '{0});
    $display("%s: function 2 sent %0d packets and received %0d frames throughout", name, n_f2_tx,
             n_f2_rx);
    finish();
  endtask
endclass
