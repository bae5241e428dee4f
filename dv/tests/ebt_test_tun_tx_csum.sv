// ebt_test_tun_tx_csum: tunneled checksum offload (test plan, "Tunnel offload"). Every
// packet case of the tunnel corpus that this configuration sends (VXLAN and GENEVE over
// outer IPv4 and IPv6, inner IPv4 and IPv6, TCP and UDP, 0 to 2 outer tags and an inner
// tag, GENEVE options up to the window, odd lengths, every combination of the four
// checksum requests, each request alone, with the checksum fields of chosen layers
// corrupted, UDP results of 0000 at each layer, a tag inserted, no request) is posted in 1
// to 3 buffers on the two ports' queues. Each frame is compared with the model's (a
// requested checksum overwritten whatever software wrote, one not requested left as
// written, the outer UDP checksum zero over outer IPv4 when not requested, 0000 sent as
// FFFF) and rechecked layer by layer in Python; the model's status must equal the corpus'.
class ebt_test_tun_tx_csum extends ebt_tun_test;
  function new(ebt_env e);
    super.new(e, "tun_tx_csum");
  endfunction

  virtual task run();
    int i;
    setup();
    i = 0;
    foreach (cases[k]) begin
      if (cases[k].kind != "pkt" || want(cases[k]) != ebt_pkg::TXS_OK) continue;
      post(cases[k], q[i%2], 1 + (i % 3));
      i++;
      if (i % 8 == 0) begin
        env.host.tx_doorbell(q[0]);
        env.host.tx_doorbell(q[1]);
      end
    end
    env.host.tx_doorbell(q[0]);
    env.host.tx_doorbell(q[1]);
    if (n_posted < 60) $fatal(1, "%s: only %0d corpus cases to send", name, n_posted);
    $display("%s: %0d tunneled packets posted", name, n_posted);
    wait_done(1000000);
    finish();
  endtask
endclass
