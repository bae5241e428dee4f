// ebt_tun_test: common steps of the tunnel transmit tests (tun_tx_csum, tun_malformed,
// tun_tso): the corpus, function 1 with a TX queue on each port, and the post of one corpus
// case whose model status must equal the corpus' independent one.
class ebt_tun_test extends ebt_test_base;
  ebt_tun_case cases   [$];
  ebt_q_state  q       [2];
  int          n_posted     = 0;

  function new(ebt_env e, string n);
    super.new(e, n);
  endfunction

  task setup();
    string path;
    if (!$value$plusargs("tun_corpus=%s", path)) path = "dv/tests/cases/tun_tx_corpus.txt";
    ebt_tun_case::load(path, cases);
    ebt_cov_tun::enable();
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 2, 1, 1, stream_of(1));
    env.host.msi_setup(1, 0);
    env.host.q_setup(1, 0, 0, 7, 7, 0, 0, 1, 0, q[0]);
    env.host.q_setup(1, 1, 0, 7, 7, int'(env.cfg.num_ports) - 1, 0, 1, 0, q[1]);
    fork
      env.host.poll_loop();
    join_none
    wait_cycles(200);
  endtask

  function int want(ebt_tun_case c);
    return c.status[env.cfg.cfg_sel];
  endfunction

  // Post case c on queue qs in nbuf buffers; the model's prediction must have the corpus'
  // status for this configuration.
  task post(ebt_tun_case c, ebt_q_state qs, int nbuf);
    byte unsigned pkt[$];
    ebt_tx_expect e;
    int w;
    w = want(c);
    c.packet(env.rng, pkt);
    env.host.tx_post(qs, pkt, ebt_pkg::ebt_tx_desc_t'(c.desc), nbuf, c.name);
    e = env.sb.last_tx(qs.abs_q);
    if (e.status != w)
      $fatal(1, "%s: model status %0d, corpus status %0d on '%s'", name, e.status, w, c.name);
    n_posted++;
  endtask
endclass
