// ebt_test_perf_tso: large-send performance on Dual. Memory answers reads after 500 and
// writes after 200 core cycles; the MAC paces at 100 Gb/s. One 64 KB send (65,536 bytes:
// the 54-byte IPv4 TCP header and 65,482 payload bytes) at MSS 1460 on an idle block: the
// first beat at the MAC must come within 1,200 core cycles of the doorbell (the cycle its
// AXI4-Lite write had address and data accepted), and its 45 segments must leave at 98% of
// the line rate or more, measured by the MAC monitor from the first segment's first beat to
// the last segment's last beat with preamble, FCS and gap counted. Both figures are printed.
class ebt_test_perf_tso extends ebt_test_base;
  function new(ebt_env e);
    super.new(e, "perf_tso");
  endfunction

  virtual task run();
    ebt_q_state q;
    ebt_test_tx_tso t;
    longint db;
    longint first;
    longint lat;
    real frac;
    int nseg;
    if (env.cfg.cfg_sel != 0) $fatal(1, "%s: the large-send target is stated for Dual", name);
    env.axi.set_fixed_latency(500, 200);
    env.axi.interleave = 0;
    for (int p = 0; p < 2; p++) env.mac_tx[p].pace = ebt_mac_tx_mon::PACE_LINE;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    env.host.msi_setup(1, 0);
    env.host.q_setup(1, 0, 0, 6, 6, 0, 0, 1, 0, q);
    fork
      env.host.poll_loop();
    join_none
    wait_cycles(200);
    t = new(env);
    t.tso_packet(q, 0, 65536 - 54, 1460, 0, 0, 3, "perf64k");
    nseg = env.sb.last_tx(q.abs_q).frames.size();
    if (nseg != 45) $fatal(1, "%s: the model cuts the send into %0d segments, not 45", name, nseg);
    env.mac_tx[0].reset_stats();
    env.host.tx_doorbell(q);
    db    = longint'(env.axil.last_wr_cycle);
    first = -1;
    while (first < 0 && longint'(g_cycle) - db < 20000) begin
      if (env.mac_tx[0].cur != null) first = env.mac_tx[0].cur.first_cycle;
      else if (env.mac_tx[0].n_frames > 0) first = longint'(g_cycle);
      else wait_cycles(1);
    end
    if (first < 0) $fatal(1, "%s: no frame within 20,000 cycles of the doorbell", name);
    lat = first - db;
    while (env.mac_tx[0].n_frames < 45 && longint'(g_cycle) - db < 200000) wait_cycles(10);
    frac = env.mac_tx[0].line_fraction();
    $display("%s: first beat of the 64 KB send %0d core cycles after its doorbell (target 1200)",
             name, lat);
    $display("%s: %0d segments at %0.2f%% of %0d Gb/s (target 98%%)", name, env.mac_tx[0].n_frames,
             100.0 * frac, env.cfg.line_gbps);
    wait_done(400000);
    if (lat > 1200) $fatal(1, "%s: first beat %0d cycles after the doorbell (> 1,200)", name, lat);
    if (frac < 0.98) $fatal(1, "%s: segments at %0.2f%% of line rate (< 98%%)", name, 100.0 * frac);
    finish();
  endtask
endclass
