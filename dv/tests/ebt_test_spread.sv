// ebt_test_spread: traffic on a function of the upper range and on queues far into its
// ranges, and transmit packets without a TCP or UDP header. On Dual the function is 40 with
// 128 TX and 128 RX queues (function-relative TX queues 0, 3, 40 and 100, RX queues 0, 5, 33
// and 90); on Compact it is the last function, owning every queue (TX 0, 3 and 7, RX 0, 5
// and 7). Transmit: TCP and UDP packets, IPv4 packets of protocol ICMP with the header
// checksum inserted, IPv6 packets with no next header, frames of a non-IP type, each alone
// and without L4 checksum offload (sent as the model predicts), and an L4 checksum request
// on a packet without L4 (dropped as MALFORMED). Receive: TCP and UDP frames spread by RSS
// over the function's queues through a table naming only those queues, and non-IP frames to
// its default queue, the last one. Checks every frame, completion, RSS choice and counter
// against the model (scoreboard and end-of-test checks).
class ebt_test_spread extends ebt_test_base;
  function new(ebt_env e);
    super.new(e, "spread");
  endfunction

  // TX packet of kind k: 0 TCP/UDP with offload, 1 IPv4 ICMP, 2 IPv6 with no next header,
  // 3 non-IP type, 4 IPv4 ICMP with an L4 checksum request.
  function void tx_packet(int k, int n, ref byte unsigned pkt[$], output ebt_pkg::ebt_tx_desc_t d0);
    ebt_pkt_build b = new();
    byte unsigned pay[$];
    int plen;
    d0             = '0;
    b.v6           = (k == 2) || (k == 0 && env.rng.chance(50));
    b.udp          = env.rng.chance(50);
    b.src4         = 32'h0A09_0000 | 32'(n);
    b.ip_id        = 16'(env.rng.next32());
    b.sport        = 16'(env.rng.next32());
    d0.ip_csum     = !b.v6 && (k != 3);
    d0.l4_csum     = (k == 0) || (k == 4);
    b.good_ip_csum = !d0.ip_csum;
    b.good_l4_csum = !d0.l4_csum;
    plen           = int'(env.rng.range(1, 700));
    for (int i = 0; i < plen; i++) pay.push_back(8'(env.rng.next32()));
    b.build(pkt, pay, env.rng);
    case (k)
      1, 4: pkt[b.l3_off+9] = 8'd1;  // protocol ICMP: the TCP/UDP bytes are its payload
      2: pkt[b.l3_off+6] = 8'd59;  // IPv6 next header: none
      3: begin
        pkt[b.l3_off-2] = 8'h88;  // EtherType 88B5 (local experimental): no L3
        pkt[b.l3_off-1] = 8'hB5;
      end
      default: ;
    endcase
  endfunction

  function ebt_frame rx_frame(bit [47:0] dmac, int n);
    ebt_pkt_build b = new();
    byte unsigned pay[$];
    ebt_frame fr = new();
    int plen;
    plen    = int'(env.rng.range(10, 900));
    b.dmac  = dmac;
    b.v6    = env.rng.chance(30);
    b.udp   = env.rng.chance(50);
    b.src4  = 32'h0A0A_0000 | 32'(env.rng.next32() & 32'hFFFF);
    b.sport = 16'(env.rng.next32());
    b.dport = 16'(env.rng.next32());
    for (int i = 0; i < plen; i++) pay.push_back(8'(env.rng.next32()));
    b.build(fr.data, pay, env.rng);
    if (n % 5 == 4) begin
      fr.data[b.l3_off-2] = 8'h88;  // non-IP: the default queue
      fr.data[b.l3_off-1] = 8'hB5;
    end
    fr.name = $sformatf("spread_rx%0d", n);
    return fr;
  endfunction

  virtual task run();
    ebt_q_state tq[$];
    ebt_q_state rq[$];
    int txr[$];
    int rxr[$];
    int f;
    int nq;
    int npk;
    int ind[128];
    byte unsigned key[40];
    bit [47:0] mac;
    if (!$value$plusargs("pkts=%d", npk)) npk = 60;
    env.host.pf_assign(0, 0, 0, 0, 0, stream_of(0));
    if (env.cfg.num_func >= 64) begin
      f   = 40;
      nq  = 128;
      txr = '{0, 3, 40, 100};
      rxr = '{0, 5, 33, 90};
      env.host.pf_assign(f, 200, nq, 300, nq, stream_of(f));
    end else begin
      f   = int'(env.cfg.num_func) - 1;
      nq  = int'(env.cfg.num_txq);
      txr = '{0, 3, nq - 1};
      rxr = '{0, 5, nq - 1};
      env.host.pf_assign(f, 0, nq, 0, nq, stream_of(f));
    end
    mac = 48'h02_00_00_00_07_00 | 48'(f);
    rx_buffer_split('{f});
    env.host.pf_set_defq(f, rxr[rxr.size()-1]);
    env.host.pf_filter_add(mac, 0, 0, 64'h1 << f);
    env.host.msi_setup(f, 1);
    foreach (txr[i]) begin
      ebt_q_state q;
      env.host.q_setup(f, txr[i], 0, 6, 6, i % int'(env.cfg.num_ports), 1, 1, 4, q);
      tq.push_back(q);
    end
    foreach (rxr[i]) begin
      ebt_q_state q;
      env.host.q_setup(f, rxr[i], 1, 6, 6, 11, 1, 1, 4, q);
      env.host.rx_post(q, 32);
      env.host.rx_doorbell(q);
      rq.push_back(q);
    end
    random_key(key);
    for (int i = 0; i < 128; i++) ind[i] = rxr[i%rxr.size()];
    env.host.set_rss(f, key, ind, 1);
    fork
      env.host.poll_loop();
    join_none
    for (int n = 0; n < npk; n++) begin
      byte unsigned pkt[$];
      ebt_pkg::ebt_tx_desc_t d0;
      int q;
      q = n % tq.size();
      tx_packet(n % 5, n, pkt, d0);
      env.host.tx_post(tq[q], pkt, d0, int'(env.rng.range(1, 3)), $sformatf("spread_tx%0d", n));
      env.host.tx_doorbell(tq[q]);
      send_rx(rx_frame(mac, n), n % int'(env.cfg.num_ports));
      wait_cycles(int'(env.rng.range(20, 200)));
    end
    wait_done();
    wait_cycles(500);
    finish();
  endtask
endclass
