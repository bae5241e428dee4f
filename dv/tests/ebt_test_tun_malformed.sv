// ebt_test_tun_malformed: tunnel requests on packets that do not parse as the requested
// tunnel (host interface page, "Tunnel offload fields", Status). Every packet case of the
// tunnel corpus that this configuration drops (VXLAN I flag clear, GENEVE version 1 and
// Protocol Type 0800, the other tunnel type, tunnel type 3, headers past the tunnel window,
// outer TCP, an outer fragment, three outer tags after insertion, an outer UDP length or
// inner IP length that disagrees, an IPv4 checksum asked over IPv6, an inner IPv6 extension
// header with the inner L4 request, inner requests over outer IPv6 without the outer UDP
// checksum; and a packet over the maximum frame) is posted, each followed by a case that
// is sent, on alternating ports. The completion of each carries its status (MALFORMED or
// TOO_LONG), nothing of it is sent, the queue goes on with the next packet, and the model's
// status must equal the corpus'.
class ebt_test_tun_malformed extends ebt_tun_test;
  function new(ebt_env e);
    super.new(e, "tun_malformed");
  endfunction

  virtual task run();
    ebt_tun_case good[$];
    int n_bad;
    int g;
    setup();
    foreach (cases[k])
      if (cases[k].kind == "pkt" && want(cases[k]) == ebt_pkg::TXS_OK) good.push_back(cases[k]);
    n_bad = 0;
    g     = 0;
    foreach (cases[k]) begin
      if (cases[k].kind != "pkt" || want(cases[k]) == ebt_pkg::TXS_OK) continue;
      post(cases[k], q[n_bad%2], 1 + (n_bad % 2));
      // The same queue's next packet is sent: a dropped packet does not stop its queue.
      post(good[g], q[n_bad%2], 1);
      g = (g + 1) % good.size();
      n_bad++;
    end
    env.host.tx_doorbell(q[0]);
    env.host.tx_doorbell(q[1]);
    if (n_bad < 15) $fatal(1, "%s: only %0d dropped cases in the corpus", name, n_bad);
    $display("%s: %0d dropped and %0d sent tunneled packets posted", name, n_bad, n_bad);
    wait_done(1000000);
    finish();
  endtask
endclass
