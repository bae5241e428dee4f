// ebt_test_cmpl_race: a completion racing its own payload writes. The memory answers writes
// to the completion rings and MSI addresses at once (0 to 2 cycles) while it holds the
// responses of payload writes 300 to 1,500 cycles and answers them out of order; write data
// reaches the memory only with its response (commit at B), so a host that saw a completion
// before its payload was written would read stale buffer bytes. Function 1 receives frames of
// 60 to 1,514 bytes on every port into three RX queues (256-byte and 2 KB buffers, so some
// frames use several buffers) and sends TX packets meanwhile. Checked: the ordering monitor
// (no completion AW before the write response of every payload write it names, no MSI before
// its completion's response), buffer bytes and every completion field against the model, and
// that every RX completion was checked for ordering.
class ebt_test_cmpl_race extends ebt_test_base;
  function new(ebt_env e);
    super.new(e, "cmpl_race");
  endfunction

  task fast_ring(ebt_q_state q);
    env.axi.add_wr_latency(q.cq_base, q.cq_base + 64'(16 << q.cq_log2), 0, 2);
  endtask

  virtual task run();
    ebt_q_state rq[$];
    ebt_q_state tq;
    int nfr;
    int max_inflight;
    if (!$value$plusargs("frames=%d", nfr)) nfr = 120;
    max_inflight         = (env.cfg.num_ports > 1) ? 48 : 6;
    env.axi.wr_min       = 300;
    env.axi.wr_max       = 1500;
    env.axi.ooo          = 1;
    env.axi.commit_at_b  = 1;
    env.axi.aw_stall_pct = 5;
    env.axi.w_stall_pct  = 5;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 3, stream_of(1));
    rx_buffer_split('{0, 1});
    env.host.pf_set_defq(1, 0);
    env.host.pf_filter_add(48'h02_00_00_00_00_01, 0, 0, 64'h2);
    // MSI writes of function 1 answered at once too.
    env.axi.add_wr_latency(ebt_host_drv::msi_addr(1, 0), ebt_host_drv::msi_addr(1, 15) + 64'd16, 0,
                           2);
    for (int v = 0; v < 4; v++) env.host.msi_setup(1, v);
    for (int q = 0; q < 3; q++) begin
      ebt_q_state s;
      env.host.q_setup(1, q, 1, 6, 6, (q == 1) ? 8 : 11, q, (q == 2) ? 4 : 1, 2, s);
      fast_ring(s);
      rq.push_back(s);
    end
    env.host.q_setup(1, 0, 0, 6, 6, 0, 3, 1, 0, tq);
    fast_ring(tq);
    rss_spread(1, 3);
    foreach (rq[i]) begin
      env.host.rx_post(rq[i], 1 << rq[i].ring_log2);
      env.host.rx_doorbell(rq[i]);
    end
    fork
      env.host.poll_loop();
    join_none
    for (int k = 0; k < nfr; k++) begin
      ebt_pkt_build b = new();
      byte unsigned d[$];
      byte unsigned pay[$];
      ebt_frame f = new();
      int len;
      b.udp   = env.rng.chance(50);
      b.v6    = env.rng.chance(30);
      b.src4  = 32'h0A03_0000 | 32'(k);
      b.sport = 16'(env.rng.next32());
      b.dport = 16'(env.rng.next32());
      len     = env.rng.chance(30) ? int'(env.rng.range(0, 20)) : int'(env.rng.range(21, 1400));
      for (int i = 0; i < len; i++) pay.push_back(8'(env.rng.next32()));
      b.build(d, pay, env.rng);
      f.data = d;
      f.name = $sformatf("race%0d", k);
      send_rx(f, k % int'(env.cfg.num_ports));
      if (k % 4 == 0) begin
        byte unsigned pkt[$];
        ebt_pkg::ebt_tx_desc_t d0;
        d0     = '0;
        b.src4 = 32'h0A04_0000 | 32'(k);
        b.build(pkt, pay, env.rng);
        env.host.tx_post(tq, pkt, d0, 1, $sformatf("race_tx%0d", k));
        env.host.tx_doorbell(tq);
      end
      while (env.sb.pending_rx() > max_inflight) wait_cycles(8);
    end
    wait_done();
    wait_cycles(500);
    $display("%s: %0d RX completions, %0d checked for ordering, %0d MSIs checked", name,
             env.sb.n_rx_cmpl, env.omon.n_cq_checked, env.omon.n_msi_checked);
    if (env.sb.n_rx_cmpl != longint'(nfr))
      $fatal(1, "%s: %0d RX completions for %0d frames", name, env.sb.n_rx_cmpl, nfr);
    if (env.omon.n_cq_checked < env.sb.n_rx_cmpl)
      $fatal(
        1,
        "%s: only %0d of %0d RX completions were checked for ordering",
        name,
        env.omon.n_cq_checked,
        env.sb.n_rx_cmpl
      );
    if (env.omon.n_msi_checked == 0) $fatal(1, "%s: no MSI was written", name);
    finish();
  endtask
endclass
