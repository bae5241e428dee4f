// ebt_test_tx_rate: transmit rate limits and weights (TXS_RATE, TXS_BURST, TXS_WEIGHT,
// TXS_PERIOD), measured by bytes at the MAC monitors. Functions 1, 2 and 3 share port 0 with
// DWRR quanta 1,024, 2,048 and 4,096 bytes (1:2:4) and frames of different sizes (1,000 to
// 1,518, 500 to 1,518, 256 to 1,000 bytes), every queue kept backlogged. Phase 1: the byte
// shares must be within 2% of 1/7, 2/7, 4/7. Phase 2: function 3 goes idle; functions 1 and
// 2 must share 1:2 within 2% and take its share (port rate within 2% of phase 1's).
// Phase 3: function 1 limited (Dual 2,560 bytes per 1,024-cycle period, Compact 1,024),
// function 2 unlimited: function 1's rate within 2% of TXS_RATE / TXS_PERIOD. On Dual, port 1
// runs through all phases: function 4 limited to 3,840 and function 5 to 1,280 bytes per
// 512 cycles, function 6 unlimited; both limited rates within 2% in every phase. Memory
// answers after 500 (reads) and 200 (writes) cycles; MACs at line rate; every queue (four per
// function on Dual, two on Compact) kept 24 packets deep. Expected figures come
// from the model (ebt_txs_model) and the programmed values; every figure is printed.
class ebt_test_tx_rate extends ebt_test_base;
  ebt_rate_meter meter;
  ebt_q_state    qs                                        [$];
  bit            feed[int];
  int            lo[int];  // frame size range per function
  int            hi[int];
  int            depth                                          = 24;
  int            n_post                                         = 0;
  int            n_fail                                         = 0;

  function new(ebt_env e);
    super.new(e, "tx_rate");
  endfunction

  task post_one(ebt_q_state q);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    int len;
    len     = int'(env.rng.range(lo[q.func], hi[q.func]));
    b.udp   = 1;
    b.src4  = 32'h0A0D_0000 | (32'(q.func) << 8) | 32'(q.rel);
    b.sport = 16'(n_post);
    for (int i = 0; i < len - 42; i++) pay.push_back(8'(i + n_post));
    b.build(pkt, pay, env.rng);
    d0 = '0;
    env.host.tx_post(q, pkt, d0, 1 + n_post % 2, "rate");
    n_post++;
  endtask

  // Keeps every queue of a fed function at `depth` packets in flight.
  task feed_loop();
    forever begin
      foreach (qs[i]) begin
        int n;
        n = 0;
        if (!feed[qs[i].func]) continue;
        while (((qs[i].prod - qs[i].desc_cons) & 16'hFFFF) < depth) begin
          post_one(qs[i]);
          n++;
        end
        if (n > 0) env.host.tx_doorbell(qs[i]);
      end
      wait_cycles(8);
    end
  endtask

  function int inflight(int f);
    int n;
    n = 0;
    foreach (qs[i]) if (qs[i].func == f) n += (qs[i].prod - qs[i].desc_cons) & 16'hFFFF;
    return n;
  endfunction

  // |got - want| within 2% of want.
  function void check2(string what, real got, real want);
    real err;
    err = (got - want) / want;
    $display("%s: %s %0.4f, expected %0.4f (%0.2f%%)", name, what, got, want, 100.0 * err);
    if (err > 0.02 || err < -0.02) begin
      $display("%s: FAIL: %s off by more than 2%%", name, what);
      n_fail++;
    end
  endfunction

  task window(longint unsigned warm, longint unsigned len);
    wait_cycles(int'(warm));
    meter.start();
    wait_cycles(int'(len));
    meter.stop();
  endtask

  function real port_rate(int p, int fs[$]);
    real r;
    r = 0.0;
    foreach (fs[i]) r += meter.rate(p, fs[i]);
    return r;
  endfunction

  // Shares of the functions fs on port p against their quanta.
  function void check_shares(string phase, int p, int fs[$]);
    real tot;
    tot = port_rate(p, fs);
    $display("%s: %s: port %0d carries %0.3f frame bytes per core cycle (%0.2f%% of %0d Gb/s %s)",
             name, phase, p, tot, 100.0 * tot / (real'(env.cfg.line_gbps) / 4.0),
             env.cfg.line_gbps, "without preamble, FCS and gap");
    foreach (fs[i])
    check2($sformatf("%s: port %0d function %0d share", phase, p, fs[i]), meter.rate(p, fs[i]
           ) / tot, env.model.txs.weight_share(p, fs[i], fs));
  endfunction

  function void check_limits(string phase, int p, int fs[$]);
    foreach (fs[i])
    check2($sformatf("%s: port %0d function %0d bytes per cycle", phase, p, fs[i]), meter.rate(
           p, fs[i]), env.model.txs.limit_rate(p, fs[i]));
  endfunction

  virtual task run();
    int nf;
    int nq;
    longint unsigned warm;
    longint unsigned len;
    real full;
    bit dual;
    dual = (env.cfg.num_ports > 1);
    env.axi.set_fixed_latency(500, 200);
    env.axi.interleave = 0;
    for (int p = 0; p < 2; p++) env.mac_tx[p].pace = ebt_mac_tx_mon::PACE_LINE;
    env.host.poll_gap = 16;
    env.host.cq_arm   = 0;
    meter             = new();
    for (int p = 0; p < int'(env.cfg.num_ports); p++) env.mac_tx[p].add_sink(meter);
    if (!$value$plusargs("window=%d", len)) len = dual ? 100000 : 200000;
    warm = len / 5;
    nf   = dual ? 6 : 3;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    // Enough packets in flight per function to keep it backlogged at the scheduler across
    // the descriptor read, the payload read and the completion (about 1,100 cycles).
    nq = dual ? 4 : 2;
    for (int f = 1; f <= nf; f++) begin
      env.host.pf_assign(f, nq * (f - 1) + 1, nq, f, 1, stream_of(f));
      env.host.msi_setup(f, 0, 1);
    end
    // Port 0: quanta 1:2:4; port 1 (Dual): two limited functions and an unlimited one.
    env.host.pf_txs(1, 0, 1, 0, 0, 1024);
    env.host.pf_txs(2, 0, 1, 0, 0, 2048);
    env.host.pf_txs(3, 0, 1, 0, 0, 4096);
    if (dual) begin
      env.host.pf_txs_period(1, 512);
      env.host.pf_txs(4, 1, 0, 3840, 8192, 2048);
      env.host.pf_txs(5, 1, 0, 1280, 8192, 2048);
      env.host.pf_txs(6, 1, 1, 0, 0, 2048);
    end
    lo = '{1: 1000, 2: 500, 3: 256, 4: 300, 5: 800, 6: 600};
    hi = '{1: 1518, 2: 1518, 3: 1000, 4: 1518, 5: 1518, 6: 1518};
    for (int f = 1; f <= nf; f++) begin
      for (int r = 0; r < nq; r++) begin
        ebt_q_state s;
        env.host.q_setup(f, r, 0, 7, 7, (f <= 3) ? 0 : 1, 0, 16, 100, s);
        qs.push_back(s);
      end
      feed[f] = 1;
    end
    fork
      env.host.poll_loop();
      feed_loop();
    join_none
    // Phase 1: all backlogged.
    window(warm, len);
    check_shares("phase 1", 0, '{1, 2, 3});
    full = port_rate(0, '{1, 2, 3});
    if (dual) check_limits("phase 1", 1, '{4, 5});
    // Phase 2: function 3 idle.
    feed[3] = 0;
    while (inflight(3) > 0) wait_cycles(50);
    window(warm, len);
    check_shares("phase 2", 0, '{1, 2});
    check2("phase 2: port 0 rate against phase 1", port_rate(0, '{1, 2}), full);
    if (dual) check_limits("phase 2", 1, '{4, 5});
    // Phase 3: function 1 limited on port 0.
    env.host.pf_txs(1, 0, 0, dual ? 2560 : 1024, 8192, 1024);
    window(warm, len);
    check_limits("phase 3", 0, '{1});
    $display("%s: phase 3: port 0 function 2 takes %0.3f bytes per core cycle", name, meter.rate(
             0, 2));
    if (dual) check_limits("phase 3", 1, '{4, 5});
    foreach (feed[f]) feed[f] = 0;
    wait_done(2000000);
    if (n_fail > 0) $fatal(1, "%s: %0d figure(s) outside 2%%", name, n_fail);
    finish();
  endtask
endclass
