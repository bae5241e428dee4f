// ebt_test_tun_tso: tunneled large sends (host interface page, "Tunnel offload fields", TX
// descriptor: tunnel request; transmit offload page, "Tunnel offload"). Memory answers reads
// after 500 and writes after 200 cycles; the MACs run at line rate. First, on an idle block,
// the corpus' 64 KB VXLAN send over IPv4 with inner IPv4 TCP at MSS 1410 (104-byte header,
// 47 segments): its first beat must leave within 1,200 core cycles of its doorbell and its
// segments at 98% of the line rate or more, measured as perf_tso measures (asserted on
// Dual, printed on Compact). Then every other large send of the corpus on both ports:
// VXLAN and GENEVE over outer IPv4 and IPv6 (an extension header), inner IPv4 and IPv6, outer
// and inner tags, GENEVE options, VLAN insertion, the outer UDP checksum on and off, odd MSS
// and lengths, final segments of 1 to 3 bytes; and refused sends (header length short,
// inner UDP, outer IPv6 without the outer UDP checksum, MSS 63, a header past the Compact
// window), which send nothing and complete with TSO_BAD. Every segment is compared with the
// model's (built from scratch at both layers) and rechecked in Python.
class ebt_test_tun_tso extends ebt_tun_test;
  function new(ebt_env e);
    super.new(e, "tun_tso");
  endfunction

  virtual task run();
    ebt_tun_case big;
    longint db;
    longint first;
    longint lat;
    real frac;
    int nseg;
    int i;
    int pending;
    env.axi.set_fixed_latency(500, 200);
    env.axi.interleave = 0;
    for (int p = 0; p < int'(env.cfg.num_ports); p++)
      env.mac_tx[p].pace = ebt_mac_tx_mon::PACE_LINE;
    setup();
    foreach (cases[k]) if (cases[k].name == "tun_tso_vxlan_v4_v4_64k_mss1410") big = cases[k];
    if (big == null) $fatal(1, "%s: the corpus has no 64 KB send", name);
    post(big, q[0], 3);
    nseg = env.sb.last_tx(q[0].abs_q).frames.size();
    if (nseg != 47) $fatal(1, "%s: the model cuts the 64 KB send into %0d segments", name, nseg);
    env.mac_tx[0].reset_stats();
    env.host.tx_doorbell(q[0]);
    db    = longint'(env.axil.last_wr_cycle);
    first = -1;
    while (first < 0 && longint'(g_cycle) - db < 20000) begin
      if (env.mac_tx[0].cur != null) first = env.mac_tx[0].cur.first_cycle;
      else if (env.mac_tx[0].n_frames > 0) first = longint'(g_cycle);
      else wait_cycles(1);
    end
    // Without a frame the measurement fails at the end, after every other send has been
    // posted and predicted.
    lat = (first < 0) ? -1 : first - db;
    while (first >= 0 && env.mac_tx[0].n_frames < nseg && longint'(g_cycle) - db < 400000)
      wait_cycles(10);
    frac = env.mac_tx[0].line_fraction();
    $display("%s: first beat of the tunneled 64 KB send %0d core cycles after its doorbell %s",
             name, lat, "(target 1200)");
    nseg = env.mac_tx[0].n_frames;
    $display("%s: %0d segments at %0.2f%% of %0d Gb/s (target 98%%)", name, nseg, 100.0 * frac,
             env.cfg.line_gbps);
    wait_quiet(50000, pending);
    i = 0;
    foreach (cases[k]) begin
      if (cases[k].kind != "tso" || cases[k] == big) continue;
      post(cases[k], q[i%2], 1 + (i % 3));
      i++;
    end
    env.host.tx_doorbell(q[0]);
    env.host.tx_doorbell(q[1]);
    $display("%s: %0d more large sends posted", name, i);
    wait_done(2000000);
    if (lat < 0) $fatal(1, "%s: no frame within 20,000 cycles of the doorbell", name);
    // The 1,200-cycle and line-rate targets are the requirements' figures for Dual.
    if (env.cfg.cfg_sel == 0 && lat > 1200)
      $fatal(1, "%s: first beat %0d cycles after the doorbell (> 1,200)", name, lat);
    if (env.cfg.cfg_sel == 0 && frac < 0.98)
      $fatal(1, "%s: segments at %0.2f%% of line rate (< 98%%)", name, 100.0 * frac);
    finish();
  endtask
endclass
