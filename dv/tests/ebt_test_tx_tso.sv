// ebt_test_tx_tso: large sends. A 64 KB IPv4 TCP send at MSS 1460 (54-byte header; template
// with CWR, PSH and FIN set, so the per-segment flag rules are visible), an IPv6 TCP send
// with an extension header whose last segment is one byte (short final segment), a send
// with VLAN insertion on the other port, and one whose header length disagrees with the
// headers (status 5). Memory answers reads after 500 and writes after 200 cycles; the MACs
// run at line rate. Every segment is compared with the model (length, identification + k,
// sequence + k * MSS, flags, both checksums) and rechecked in Python from the capture and
// the send file. The first beat of the 64 KB send must leave within 1,200 core cycles of
// its doorbell (Dual).
class ebt_test_tx_tso extends ebt_test_base;
  longint first_beat = -1;

  function new(ebt_env e);
    super.new(e, "tx_tso");
  endfunction

  task tso_packet(ebt_q_state q, bit v6, int total_payload, int mss, bit vlan, bit bad_hlen,
                  int nbuf, string nm);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    b.v6            = v6;
    b.v6_ext        = v6 ? 1 : 0;
    b.tcp_flags     = 8'h80 | 8'h10 | 8'h08 | 8'h01;  // CWR, ACK, PSH, FIN
    // Twelve bytes of TCP options, unless header and MSS would pass the maximum frame
    // (the 64 KB send at MSS 1460 has the 54-byte header of Ethernet, IPv4 and TCP).
    b.tcp_opt_words = (14 + (v6 ? 48 : 20) + 32 + mss + (vlan ? 4 : 0) > 1522) ? 0 : 3;
    b.good_ip_csum  = 0;
    b.good_l4_csum  = 0;
    b.src4          = 32'h0A03_0000 | 32'(total_payload);
    for (int i = 0; i < total_payload; i++) pay.push_back(8'(i ^ (i >> 8)));
    b.build(pkt, pay, env.rng);
    d0          = '0;
    d0.tso      = 1;
    d0.ip_csum  = !v6;
    d0.l4_csum  = 1;
    d0.mss      = 16'(mss);
    d0.hdr_len  = 8'(b.l4_off + 20 + 4 * b.tcp_opt_words + (bad_hlen ? 4 : 0));
    d0.vlan_ins = vlan;
    d0.vlan_tci = 16'h2123;
    env.host.tx_post(q, pkt, d0, nbuf, nm);
  endtask

  virtual task run();
    ebt_q_state q0;
    ebt_q_state q1;
    longint unsigned db;
    env.axi.set_fixed_latency(500, 200);
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 2, 1, 1, stream_of(1));
    env.host.msi_setup(1, 0);
    env.host.q_setup(1, 0, 0, 6, 6, 0, 0, 1, 0, q0);
    env.host.q_setup(1, 1, 0, 6, 6, int'(env.cfg.num_ports) - 1, 0, 1, 0, q1);
    fork
      env.host.poll_loop();
    join_none
    wait_cycles(200);
    // 64 KB send: 65,536 bytes of packet in three buffers (45 segments).
    tso_packet(q0, 0, 65536 - 54, 1460, 0, 0, 3, "tso64k");
    env.host.tx_doorbell(q0);
    db = env.axil.last_wr_cycle;
    while (env.mac_tx[0].n_frames == 0 && env.mac_tx[0].cur == null && g_cycle - db < 20000)
      wait_cycles(1);
    first_beat = longint'(g_cycle);
    $display("%s: doorbell at %0d, first beat of the 64 KB send at about %0d: %0d cycles", name,
             db, first_beat, first_beat - longint'(db));
    tso_packet(q0, 1, 10001, 1000, 0, 0, 2, "tso_v6_short_last");
    tso_packet(q1, 0, 5000, 1448, 1, 0, 1, "tso_vlan");
    tso_packet(q1, 0, 3000, 1000, 0, 1, 1, "tso_bad_hlen");
    env.host.tx_doorbell(q0);
    env.host.tx_doorbell(q1);
    wait_done(2000000);
    // The 1,200-cycle target is the requirements' figure for Dual; Compact prints it only.
    if (env.cfg.cfg_sel == 0 && first_beat - longint'(db) > 1200)
      $fatal(
        1, "%s: first beat %0d cycles after the doorbell (> 1,200)", name, first_beat - longint'(db)
      );
    finish();
  endtask
endclass
