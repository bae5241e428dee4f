// ebt_test_rx_basic: receive end to end with the scapy corpus (dv/tests/cases/rx_corpus.txt)
// on every port. Function 1 owns several RX queues spread by RSS (random key, table over all
// of them); the PF takes broadcasts (replicated to both functions) and filter misses on its
// default queue. Queues alternate 256-byte and 2 KB buffers, so long frames use several
// buffers. Memory: random write-response latency and order, AW/W stalls. Checks buffer bytes,
// every completion field, descriptor index and buffer count, RSS queue choice, ordering of
// completions after their payload, MSI data and AxUSER.
class ebt_test_rx_basic extends ebt_test_base;
  function new(ebt_env e);
    super.new(e, "rx_basic");
  endfunction

  virtual task run();
    ebt_q_state qs[$];
    ebt_q_state q0;
    ebt_frame corpus[$];
    string path;
    string skip;
    int nrx;
    int reps;
    int max_inflight;
    if (!$value$plusargs("corpus=%s", path)) path = "dv/tests/cases/rx_corpus.txt";
    if (!$value$plusargs("reps=%d", reps)) reps = 1;
    max_inflight = (env.cfg.num_ports > 1) ? 64 : 6;
    load_corpus(path, corpus);
    // +corpus_skip=TEXT leaves out frames whose name contains TEXT (to look past a known
    // failure; a run with it is not a passing run of the corpus).
    if ($value$plusargs("corpus_skip=%s", skip)) begin
      ebt_frame kept[$];
      foreach (corpus[i]) begin
        bit hit;
        hit = 0;
        for (int k = 0; k + skip.len() <= corpus[i].name.len(); k++)
        if (corpus[i].name.substr(k, k + skip.len() - 1) == skip) hit = 1;
        if (!hit) kept.push_back(corpus[i]);
      end
      $display("%s: +corpus_skip=%s leaves out %0d frames", name, skip,
               corpus.size() - kept.size());
      corpus = kept;
    end
    foreach (corpus[i]) check_model_vs_corpus(corpus[i]);
    $display("%s: %0d corpus frames; model agrees with the corpus expectations", name,
             corpus.size());
    env.axi.wr_min       = 5;
    env.axi.wr_max       = 400;
    env.axi.aw_stall_pct = 20;
    env.axi.w_stall_pct  = 20;
    nrx                  = (env.cfg.num_rxq >= 16) ? 8 : 4;
    env.host.pf_assign(0, 0, 2, 0, 2, stream_of(0));
    env.host.pf_assign(1, 2, 2, 2, nrx, stream_of(1));
    rx_buffer_split('{0, 1});
    env.host.pf_set_defq(0, 0);
    env.host.pf_set_defq(1, 0);
    env.host.pf_set_rx_miss(1);
    env.host.pf_filter_add(48'h02_00_00_00_00_01, 0, 0, 64'h2);
    env.host.pf_filter_add(48'hFF_FF_FF_FF_FF_FF, 0, 0, 64'h3);
    for (int v = 0; v < 2; v++) env.host.msi_setup(0, v);
    for (int v = 0; v < nrx; v++) env.host.msi_setup(1, v);
    env.host.q_setup(0, 0, 1, 7, 7, 11, 0, 1, 4, q0);
    qs.push_back(q0);
    for (int q = 0; q < nrx; q++) begin
      ebt_q_state s;
      env.host.q_setup(1, q, 1, 7, 7, (q % 2 == 0) ? 8 : 11, q, 1, 4, s);
      qs.push_back(s);
    end
    rss_spread(1, nrx);
    foreach (qs[i]) begin
      env.host.rx_post(qs[i], 1 << qs[i].ring_log2);
      env.host.rx_doorbell(qs[i]);
    end
    fork
      env.host.poll_loop();
    join_none
    for (int r = 0; r < reps; r++) begin
      foreach (corpus[i]) begin
        for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
          ebt_frame f = new();
          f.data = corpus[i].data;
          f.err  = corpus[i].err;
          f.name = $sformatf("%s@p%0d", corpus[i].name, p);
          send_rx(f, p);
        end
        // Keep the MAC queues short so that frames of both ports interleave in time.
        while (!env.mac_rx[0].idle() && env.mac_rx[0].q.size() > 4) wait_cycles(4);
        // Bound the frames in flight so that no buffer-space drop can occur (this test
        // expects every frame; admission under pressure is rx_isolation's and perf_rx's).
        while (env.sb.pending_rx() > max_inflight) wait_cycles(4);
      end
    end
    wait_done();
    finish();
  endtask
endclass
