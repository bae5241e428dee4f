// ebt_test_tx_basic: transmit end to end. Function 1 owns four TX queues spread over the
// ports; random TCP and UDP packets over IPv4 (with options) and IPv6 (with extension
// headers), with and without IPv4 header and L4 checksum offload and VLAN insertion, in 1 to
// 16 buffers at any byte alignment, batched doorbells; a UDP and a TCP packet whose sum is
// FFFF, short packets that need padding, odd lengths, a maximum-size packet and one too long.
// Memory: random latency, out-of-order and interleaved read data, ready stalls. MAC: random
// tready stalls on port 0, line-rate pacing on port 1. Checks every frame against the model
// per queue in order, every TX completion, MSI data, ordering and AxUSER.
class ebt_test_tx_basic extends ebt_test_base;
  function new(ebt_env e);
    super.new(e, "tx_basic");
  endfunction

  // A random packet and its offload request.
  task random_packet(ref byte unsigned pkt[$], output ebt_pkg::ebt_tx_desc_t d0, input int k);
    ebt_pkt_build b = new();
    byte unsigned pay[$];
    int plen;
    int excess;
    ebt_rng r;
    r               = env.rng;
    d0              = '0;
    b.v6            = r.chance(40);
    b.udp           = r.chance(50);
    b.ip_opt_words  = (!b.v6 && r.chance(30)) ? int'(r.range(1, 10)) : 0;
    b.v6_ext        = (b.v6 && r.chance(40)) ? int'(r.range(1, 3)) : 0;
    b.tcp_opt_words = (!b.udp && r.chance(30)) ? int'(r.range(1, 10)) : 0;
    b.ip_id         = 16'(r.next32());
    b.sport         = 16'(r.next32());
    b.dport         = 16'(r.next32());
    b.seq           = r.next32();
    b.src4          = 32'h0A00_0000 | 32'(k);
    d0.vlan_ins     = r.chance(25);
    b.nvlan         = (!d0.vlan_ins && r.chance(20)) ? int'(r.range(1, 2)) : 0;
    d0.vlan_tci     = 16'(r.next32());
    d0.ip_csum      = !b.v6 && r.chance(60);
    d0.l4_csum      = r.chance(60);
    b.good_ip_csum  = !d0.ip_csum;
    b.good_l4_csum  = !d0.l4_csum;
    case (r.range(
      0, 9
    ))
      0:       plen = int'(r.range(0, 8));  // short: padded to 60
      1:       plen = 1522 - 18 - 40 - 60;  // near the maximum frame
      default: plen = int'(r.range(1, 1200));  // odd and even lengths
    endcase
    for (int i = 0; i < plen; i++) pay.push_back(8'(r.next32()));
    b.build(pkt, pay, r);
    excess = pkt.size() + (d0.vlan_ins ? 4 : 0) - 1522;
    if (excess > 0) begin
      // Keep random packets legal; the too-long case is sent on purpose in run().
      pay = pay[0:pay.size()-1-excess];
      b.build(pkt, pay, r);
    end
  endtask

  virtual task run();
    ebt_q_state qs[4];
    int nq;
    int npk;
    int nrx;
    env.axi.interleave = 1;
    env.axi.ooo        = 1;
    env.mac_tx[0].pace = ebt_mac_tx_mon::PACE_STALL;
    env.mac_tx[1].pace = ebt_mac_tx_mon::PACE_LINE;
    if (!$value$plusargs("pkts=%d", npk)) npk = 150;
    nrx = (env.cfg.num_rxq >= 16) ? 8 : 2;
    env.host.pf_assign(0, 0, 2, 0, 2, stream_of(0));
    env.host.pf_assign(1, 2, 4, 2, nrx, stream_of(1));
    nq = 4;
    for (int v = 0; v < nq; v++) env.host.msi_setup(1, v);
    for (int q = 0; q < nq; q++)
      env.host.q_setup(1, q, 0, 6, 6, q % int'(env.cfg.num_ports), q, 1, 4, qs[q]);
    fork
      env.host.poll_loop();
    join_none
    // Directed packets first: sum FFFF (UDP, then TCP), a short one, a too-long one.
    for (int k = 0; k < 4; k++) begin
      ebt_pkt_build b = new();
      byte unsigned pkt[$];
      byte unsigned pay[$];
      ebt_pkg::ebt_tx_desc_t d0;
      d0     = '0;
      b.udp  = (k != 1);
      b.src4 = 32'h0A00_0100 | 32'(k);
      case (k)
        0, 1: begin
          d0.l4_csum     = 1;
          d0.ip_csum     = 1;
          b.good_ip_csum = 0;
          b.good_l4_csum = 0;
          b.payload_sum_ffff(pkt, env.rng);
        end
        2: begin
          pay            = '{8'h11, 8'h22, 8'h33};
          d0.l4_csum     = 1;
          b.good_l4_csum = 0;
          b.build(pkt, pay, env.rng);
        end
        default: begin
          for (int i = 0; i < 1500; i++) pay.push_back(8'(i));
          b.build(pkt, pay, env.rng);
        end
      endcase
      env.host.tx_post(qs[k%nq], pkt, d0, (k == 3) ? 3 : 1, $sformatf("directed%0d", k));
      env.host.tx_doorbell(qs[k%nq]);
    end
    for (int k = 0; k < npk; k++) begin
      byte unsigned pkt[$];
      ebt_pkg::ebt_tx_desc_t d0;
      int q;
      int nb;
      q = int'(env.rng.range(0, nq - 1));
      random_packet(pkt, d0, k);
      nb = env.rng.chance(30) ? int'(env.rng.range(2, 16)) : 1;
      env.host.tx_post(qs[q], pkt, d0, nb, $sformatf("pkt%0d", k));
      if (env.rng.chance(50)) env.host.tx_doorbell(qs[q]);
      if (env.rng.chance(10)) wait_cycles(int'(env.rng.range(10, 400)));
    end
    for (int q = 0; q < nq; q++) env.host.tx_doorbell(qs[q]);
    wait_done();
    wait_cycles(500);
    begin
      int m;
      m = 0;
      for (int v = 0; v < nq; v++) m += env.host.msi_total(1, v);
      $display("%s: %0d MSIs for %0d TX completions", name, m, env.sb.n_tx_cmpl);
      if (m == 0) $fatal(1, "%s: no MSI was written", name);
      if (m > int'(env.sb.n_tx_cmpl)) $fatal(1, "%s: more MSIs than completions", name);
    end
    finish();
  endtask
endclass
