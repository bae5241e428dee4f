// ebt_test_rx_quota: receive-buffer admission with quotas and the common pool, against the
// admission model. Three functions with different settings (in maximum-frame reservations R,
// times sc: Compact 1, Dual 2): function 1 quota 1 and pool limit 4 (two RX queues),
// function 2 quota 2 and no pool, function 3 quota 1 and pool limit 2 (two RX queues); the
// pool holds 4.
// No queue has buffers, so every admitted frame stays in the buffer. Function 1 floods
// 1,518-byte frames (each exactly R cells) until it has taken its quota and the whole pool
// and further frames are dropped; then functions 2 and 3 still get their guaranteed quota
// with no drop, and function 3's pool frame and function 2's frame beyond its quota are
// dropped. RXB_FREE, the per-function and per-queue drop counters and the RXB settings are
// read back against the model after each phase. Then buffers are posted: every admitted
// frame must be delivered exactly, RX packet counters per function and queue must match,
// and RXB_FREE must return to every cell. Finally function 3, the pool now free, takes its
// quota and its pool limit again on its second queue, and one more frame is dropped.
// Wherever RXB_FREE is checked, RXB_USED of each function (quota and pool cells) and
// RXB_POOL_USED are compared with the model too (reported at the end).
class ebt_test_rx_quota extends ebt_test_isol;
  ebt_rxb_use use_chk;

  function new(ebt_env e);
    super.new(e, "rx_quota");
    use_chk = new(e, "rx_quota");
  endfunction

  function bit [47:0] mac_of(int f);
    return 48'h02_00_00_00_00_00 | 48'(f);
  endfunction

  // n frames of 1,518 bytes to function f's default queue rel on port p.
  task burst(int f, int rel, int n, int p, bit [31:0] tag0);
    env.host.pf_set_defq(f, rel);
    for (int k = 0; k < n; k++) void'(send_rx_adm(mk(mac_of(f), 1518, tag0 + 32'(k)), p));
    rx_settle();  // classified before the default queue changes again
  endtask

  task check_all(string when, ebt_q_state qs[$]);
    rxb_check(when, '{1, 2, 3});
    use_chk.expect_model(when, rxb, '{1, 2, 3});
    check_rx_drops(when, 1, '{0, 1});
    check_rx_drops(when, 2, '{0});
    check_rx_drops(when, 3, '{0, 1});
  endtask

  virtual task run();
    ebt_q_state qs[$];
    ebt_q_state q3b;
    int r;
    int sc;
    int p1;
    longint unsigned v;
    r  = rxb.r_cells;
    sc = (env.cfg.cfg_sel == 1) ? 1 : 2;
    p1 = int'(env.cfg.num_ports) - 1;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 2, stream_of(1));
    env.host.pf_assign(2, 2, 1, 3, 1, stream_of(2));
    env.host.pf_assign(3, 3, 1, 4, 2, stream_of(3));
    rxb_program(4 * sc * r, 1, 1 * sc * r, 4 * sc * r);
    rxb_program(4 * sc * r, 2, 2 * sc * r, 0);
    rxb_program(4 * sc * r, 3, 1 * sc * r, 2 * sc * r);
    env.host.pf_set_rx_miss(0);
    for (int f = 1; f <= 3; f++) begin
      env.host.pf_filter_add(mac_of(f), 0, 0, 64'h1 << f);
      env.host.msi_setup(f, 0);
    end
    for (int f = 1; f <= 3; f++)
      for (int q = 0; q < ((f == 1) ? 2 : 1); q++) begin
        ebt_q_state s;
        env.host.q_setup(f, q, 1, 6, 6, 11, 0, 4, 20, s);
        qs.push_back(s);
      end
    env.host.q_setup(3, 1, 1, 6, 6, 11, 0, 4, 20, q3b);
    fork
      env.host.poll_loop();
    join_none
    check_all("at the start", qs);
    // Function 1 floods: quota, then the whole pool, then drops (split over its queues).
    burst(1, 0, 3 * sc, 0, 32'h0100_0000);
    burst(1, 1, 4 * sc, 0, 32'h0110_0000);
    rx_settle();
    check_all("after function 1's flood", qs);
    // Function 2 (quota only) and function 3 (quota, then the exhausted pool): the quota
    // frames are admitted; one frame beyond function 2's quota is dropped.
    burst(2, 0, 2 * sc + 1, p1, 32'h0200_0000);
    burst(3, 0, 2 * sc, 0, 32'h0300_0000);
    rx_settle();
    check_all("with the pool exhausted", qs);
    expect_eq("admitted frames of function 2", rxb.cnt(rxb.admits_f, 2), 2 * sc);
    expect_eq("admitted frames of function 3", rxb.cnt(rxb.admits_f, 3), 1 * sc);
    // Deliver everything.
    foreach (qs[i]) begin
      env.host.rx_post(qs[i], 64);
      env.host.rx_doorbell(qs[i]);
    end
    wait_done(400000);
    foreach (qs[i]) void'(rxb.release_queue(qs[i].abs_q));
    wait_cycles(1000);
    check_all("after delivery", qs);
    expect_eq("RXB_FREE is every cell", rxb.free_cells(), rxb.cells_total);
    for (int f = 1; f <= 3; f++) begin
      rd64(f, R_STATS_FN_RX_PKTS, v);
      expect_eq($sformatf("STATS_FN_RX_PKTS of function %0d", f), v, rxb.cnt(rxb.admits_f, f));
    end
    // Function 3 again with the pool free, on its second queue (no buffers yet): quota and
    // pool limit are admitted, one more frame is dropped.
    begin
      int adm0;
      adm0 = int'(rxb.cnt(rxb.admits_f, 3));
      burst(3, 1, 3 * sc + 1, 0, 32'h0310_0000);
      rx_settle();
      expect_eq("admitted frames of function 3 with the pool free", rxb.cnt(rxb.admits_f, 3
                ) - longint'(adm0), 3 * sc);
      check_all("function 3 at quota plus pool", qs);
      env.host.rx_post(q3b, 64);
      env.host.rx_doorbell(q3b);
      wait_done(400000);
      void'(rxb.release_queue(q3b.abs_q));
    end
    wait_cycles(1000);
    rxb_check("at the end", '{1, 2, 3});
    use_chk.expect_model("at the end", rxb, '{0, 1, 2, 3});
    $display("%s: %0d register values checked against the model", name, n_checks);
    finish();
    use_chk.report();
  endtask
endclass
