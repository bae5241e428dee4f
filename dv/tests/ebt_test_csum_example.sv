// ebt_test_csum_example: reproduces the worked example of the FPGA TCP/IP checksum paper
// (section on checksum incremental update): header checksum 1200, a field changing from 4006
// to 3006, new checksum 2200. The 16-bit word 4006 is the IPv4 TTL/protocol word (TTL 40h,
// protocol 6, TCP). Frame A is an IPv4 TCP packet with that word whose identification field
// is chosen so that its correct header checksum is exactly 1200; frame B is the same packet
// with TTL 30h (word 3006). Both are sent with IPv4 header checksum offload and a garbage
// checksum field: the block must write 1200 into A and 2200 into B. The test checks those two
// numbers on the wire, the model's full recomputation, and equation (4) of the paper.
class ebt_test_csum_example extends ebt_test_base;
  byte unsigned seen[$][$];

  function new(ebt_env e);
    super.new(e, "csum_example");
  endfunction

  // Identification value that makes the header checksum of frame b equal want.
  function bit [15:0] id_for(ebt_pkt_build b, bit [15:0] want, ebt_rng r);
    byte unsigned d[$];
    byte unsigned pay[$];
    bit [15:0] s;
    pay     = '{8'h45, 8'h78, 8'h61, 8'h6d, 8'h70, 8'h6c, 8'h65};
    b.ip_id = 16'h0000;
    b.build(d, pay, r);
    ebt_csum::put16(d, b.l3_off + 10, 16'h0);
    s = ebt_csum::sum(d, b.l3_off, 20);  // sum with id 0, checksum 0
    // Need s + id = ~want (one's complement): id = ~want - s.
    return ebt_csum::add16(~want, ~s);
  endfunction

  virtual task run();
    ebt_q_state q;
    ebt_pkt_build b = new();
    byte unsigned pa[$];
    byte unsigned pb[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    ebt_tx_expect ea;
    bit [15:0] hc_a;
    bit [15:0] hc_b;
    byte unsigned tmp[$];
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    env.host.msi_setup(1, 0);
    env.host.q_setup(1, 0, 0, 4, 4, 0, 0, 1, 0, q);
    fork
      env.host.poll_loop();
    join_none
    pay            = '{8'h45, 8'h78, 8'h61, 8'h6d, 8'h70, 8'h6c, 8'h65};
    b.ttl          = 8'h40;
    b.good_ip_csum = 0;
    b.ip_id        = id_for(b, 16'h1200, env.rng);
    b.build(pa, pay, env.rng);
    b.ttl = 8'h30;
    b.build(pb, pay, env.rng);
    if (ebt_csum::get16(
        pa, b.l3_off + 8
      ) != 16'h4006 || ebt_csum::get16(
        pb, b.l3_off + 8
      ) != 16'h3006)
      $fatal(1, "%s: TTL/protocol words are not 4006 and 3006", name);
    d0         = '0;
    d0.ip_csum = 1;
    ea         = env.model.predict_tx(1, q.abs_q, pa, d0, 1, 0);
    tmp        = ea.frames[0].data;
    hc_a       = ebt_csum::get16(tmp, b.l3_off + 10);
    ea         = env.model.predict_tx(1, q.abs_q, pb, d0, 1, 1);
    tmp        = ea.frames[0].data;
    hc_b       = ebt_csum::get16(tmp, b.l3_off + 10);
    $display("%s: model header checksums %04h (TTL 40h) and %04h (TTL 30h); %s %04h", name, hc_a,
             hc_b, "incremental update gives", ebt_csum::incr_update(hc_a, 16'h4006, 16'h3006));
    if (hc_a != 16'h1200 || hc_b != 16'h2200 || ebt_csum::incr_update(
        hc_a, 16'h4006, 16'h3006
      ) != hc_b)
      $fatal(1, "%s: the model does not reproduce the worked example", name);
    env.mac_tx[0].add_sink(this.sink());
    env.host.tx_post(q, pa, d0, 1, "example_ttl40");
    env.host.tx_post(q, pb, d0, 2, "example_ttl30");
    env.host.tx_doorbell(q);
    wait_done();
    if (seen.size() != 2) $fatal(1, "%s: %0d frames seen, expected 2", name, seen.size());
    tmp  = seen[0];
    hc_a = ebt_csum::get16(tmp, b.l3_off + 10);
    tmp  = seen[1];
    hc_b = ebt_csum::get16(tmp, b.l3_off + 10);
    if (hc_a != 16'h1200 || hc_b != 16'h2200)
      $fatal(1, "%s: wire checksums %04h and %04h, expected 1200 and 2200", name, hc_a, hc_b);
    $display("%s: wire header checksums 1200 and 2200 reproduced", name);
    finish();
  endtask

  function ebt_frame_sink sink();
    ebt_csum_tap t = new(this);
    return t;
  endfunction
endclass
