// ebt_tso_pkt: builds the packet of a large send for the tests: the headers an
// ebt_pkt_build describes (the caller sets addresses, ports, tags, options, flags; TCP unless
// it asks for UDP) followed by `payload` bytes from the run's random source, and its first
// descriptor's offload request (TSO with the MSS and the header length of the TCP header's
// end).
class ebt_tso_pkt;
  static function void make(ebt_pkt_build b, int payload, int mss, ebt_rng rng,
                            ref byte unsigned pkt[$], output ebt_pkg::ebt_tx_desc_t d0);
    byte unsigned pay[$];
    b.good_ip_csum = 0;
    b.good_l4_csum = 0;
    for (int i = 0; i < payload; i++) pay.push_back(8'(rng.next32()));
    b.build(pkt, pay, rng);
    d0         = '0;
    d0.tso     = 1;
    d0.ip_csum = !b.v6;
    d0.l4_csum = 1;
    d0.mss     = 16'(mss);
    d0.hdr_len = 8'(b.l4_off + 20 + 4 * b.tcp_opt_words);
  endfunction
endclass
