// ebt_test_reset_traffic: reset of the whole block under traffic. Function 1 sends random
// packets from four TX queues spread over every port and receives random TCP/UDP frames on
// every port into four RSS queues; at a random cycle of that traffic core_rst_n and every
// port_rst_n go low together for a random number of cycles. Before the reset every normal
// check applies; what was in flight then (frames, completions, MSIs, AXI requests) is
// forgotten by the agents, and across the reset only the AXI, AXI4-Lite and stream protocol
// checkers and the ordering monitor's per-request rules stay on. The host then programs the
// block from scratch and a second burst of TX and RX traffic must pass every normal check:
// frames and completions against the model, RX buffer bytes, MSIs, ordering and AxUSER.
// Plusargs: +pkts=N TX packets and RX frames of the second burst (default 150).
class ebt_test_reset_traffic extends ebt_test_base;
  localparam int NQ = 4;  // TX queues and RX queues of function 1
  ebt_q_state txqs[NQ];
  ebt_q_state rxqs[NQ];
  std::process procs[$];
  ebt_test_tx_basic gen;  // random TX packets as tx_basic builds them
  int n_rx_sent = 0;
  int n_done = 0;  // traffic processes of the current burst that have finished

  function new(ebt_env e);
    super.new(e, "reset_traffic");
    gen = new(e);
  endfunction

  // Program the block from its reset state: PF and function 1, RX buffer split, filter entry,
  // MSI vectors, TX queues (queue q on port q mod ports), RX queues (256-byte and 2 KB
  // buffers) spread by RSS, RX buffers posted.
  task setup();
    env.host.pf_assign(0, 0, 2, 0, 2, stream_of(0));
    env.host.pf_assign(1, 2, NQ, 2, NQ, stream_of(1));
    rx_buffer_split('{0, 1});
    env.host.pf_set_defq(0, 0);
    env.host.pf_set_defq(1, 0);
    env.host.pf_set_rx_miss(1);
    env.host.pf_filter_add(48'h02_00_00_00_00_01, 0, 0, 64'h2);
    for (int v = 0; v < 2 * NQ; v++) env.host.msi_setup(1, v);
    for (int q = 0; q < NQ; q++)
      env.host.q_setup(1, q, 0, 6, 6, q % int'(env.cfg.num_ports), q, 1, 4, txqs[q]);
    for (int q = 0; q < NQ; q++)
      env.host.q_setup(1, q, 1, 7, 7, (q % 2 == 0) ? 8 : 11, NQ + q, 1, 4, rxqs[q]);
    rss_spread(1, NQ);
    foreach (rxqs[i]) begin
      env.host.rx_post(rxqs[i], 1 << rxqs[i].ring_log2);
      env.host.rx_doorbell(rxqs[i]);
    end
  endtask

  // n random packets over the TX queues, doorbells batched.
  task tx_traffic(int n, int base);
    for (int k = 0; k < n; k++) begin
      byte unsigned pkt[$];
      ebt_pkg::ebt_tx_desc_t d0;
      int q;
      int nb;
      q = int'(env.rng.range(0, NQ - 1));
      gen.random_packet(pkt, d0, base + k);
      nb = env.rng.chance(30) ? int'(env.rng.range(2, 16)) : 1;
      env.host.tx_post(txqs[q], pkt, d0, nb, $sformatf("pkt%0d", base + k));
      if (env.rng.chance(50)) env.host.tx_doorbell(txqs[q]);
      if (env.rng.chance(10)) wait_cycles(int'(env.rng.range(10, 300)));
    end
    for (int q = 0; q < NQ; q++) env.host.tx_doorbell(txqs[q]);
  endtask

  // n random TCP/UDP frames over IPv4 or IPv6 to function 1, port by port in turn, with a
  // sequence number in the payload; the frames in flight are bounded so that no buffer-space
  // drop can occur.
  task rx_traffic(int n);
    int max_inflight;
    max_inflight = (env.cfg.num_ports > 1) ? 48 : 6;
    for (int k = 0; k < n; k++) begin
      ebt_pkt_build b = new();
      byte unsigned d[$];
      byte unsigned pay[$];
      ebt_frame f = new();
      int p;
      int plen;
      p       = k % int'(env.cfg.num_ports);
      b.v6    = env.rng.chance(40);
      b.udp   = env.rng.chance(50);
      b.nvlan = env.rng.chance(20) ? 1 : 0;
      b.sport = 16'(env.rng.next32());
      b.dport = 16'(env.rng.next32());
      b.src4  = env.rng.next32();
      plen    = int'(env.rng.range(4, 900));
      for (int i = 0; i < plen; i++) pay.push_back(8'(env.rng.next32()));
      pay[0] = 8'(n_rx_sent >> 16);
      pay[1] = 8'(n_rx_sent >> 8);
      pay[2] = 8'(n_rx_sent);
      b.build(d, pay, env.rng);
      f.data = d;
      f.name = $sformatf("rx%0d", n_rx_sent);
      n_rx_sent++;
      send_rx(f, p);
      while (env.mac_rx[p].q.size() > 4) wait_cycles(4);
      while (env.sb.pending_rx() > max_inflight) wait_cycles(4);
    end
  endtask

  // Start the poller and both traffic processes, keeping their handles.
  task start_traffic(int n_tx, int n_rx, int base);
    procs.delete();
    n_done = 0;
    fork
      begin
        procs.push_back(std::process::self());
        env.host.poll_loop();
      end
      begin
        procs.push_back(std::process::self());
        tx_traffic(n_tx, base);
        n_done++;
      end
      begin
        procs.push_back(std::process::self());
        rx_traffic(n_rx);
        n_done++;
      end
    join_none
    wait_cycles(1);
  endtask

  virtual task run();
    int at;
    int hold;
    int npk;
    int pend;
    int outst;
    int m;
    if (!$value$plusargs("pkts=%d", npk)) npk = 150;
    env.axi.interleave = 1;
    env.axi.ooo        = 1;
    env.axi.wr_max     = 300;
    env.mac_tx[0].pace = ebt_mac_tx_mon::PACE_STALL;
    env.mac_tx[1].pace = ebt_mac_tx_mon::PACE_LINE;
    // First burst: more work than fits before the reset.
    setup();
    start_traffic(1000, 1000, 0);
    at = int'(env.rng.range(2500, 8000));
    wait_cycles(at);
    pend  = env.sb.pending_tx_frames() + env.sb.pending_tx_cmpl() + env.sb.pending_rx();
    outst = int'(env.axi.outstanding());
    $display("%s: reset %0d cycles into the traffic: %0d TX frames, %0d TX and %0d RX %s", name,
             at, env.sb.n_tx_frames, env.sb.n_tx_cmpl, env.sb.n_rx_cmpl,
             "completions checked before it");
    $display("%s: in flight at the reset: %0d predictions pending, %0d AXI requests open", name,
             pend, outst);
    if (env.sb.n_tx_frames == 0 || env.sb.n_rx_cmpl == 0)
      $fatal(1, "%s: no TX frame or no RX completion before the reset", name);
    if (pend == 0 || outst == 0)
      $fatal(1, "%s: nothing in flight at the reset (the test does not test a reset)", name);
    if (env.sb.n_errors != 0) $fatal(1, "%s: %0d scoreboard errors", name, env.sb.n_errors);
    // Reset at this falling edge; the host's processes stop in the same instant.
    env.reset_assert();
    foreach (procs[i]) procs[i].kill();
    hold = int'(env.rng.range(2, 40));
    env.reset_release(hold);
    wait_cycles(int'(env.rng.range(1, 20)));
    // Second burst from scratch: every check applies.
    begin
      longint unsigned tx0;
      longint unsigned rx0;
      tx0 = env.sb.n_tx_cmpl;
      rx0 = env.sb.n_rx_cmpl;
      setup();
      start_traffic(npk, npk, 100000);
      while (n_done < 2) wait_cycles(50);
      wait_done();
      wait_cycles(500);
      m = 0;
      for (int v = 0; v < 2 * NQ; v++) m += env.host.msi_total(1, v);
      $display("%s: after the reset %0d TX and %0d RX completions checked, %0d MSIs", name,
               env.sb.n_tx_cmpl - tx0, env.sb.n_rx_cmpl - rx0, m);
      if (env.sb.n_tx_cmpl - tx0 != longint'(npk) || env.sb.n_rx_cmpl - rx0 != longint'(npk))
        $fatal(1, "%s: expected %0d TX and %0d RX completions after the reset", name, npk, npk);
      if (m == 0) $fatal(1, "%s: no MSI after the reset", name);
      if (m > int'(env.sb.n_tx_cmpl - tx0 + env.sb.n_rx_cmpl - rx0))
        $fatal(1, "%s: more MSIs than completions after the reset", name);
    end
    finish();
  endtask
endclass
