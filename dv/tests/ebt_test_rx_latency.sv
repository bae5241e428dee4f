// ebt_test_rx_latency: receive latency on an idle block. Eight 60-byte frames (64 bytes on
// the wire with FCS), each after the previous one has completed and the block has been idle
// for 1,000 cycles. Measures the core cycles from the frame's last beat at the MAC to the
// AW-valid of its completion write, minus the wait for the payload's write response; prints
// the maximum and fails above 150.
class ebt_test_rx_latency extends ebt_test_base;
  function new(ebt_env e);
    super.new(e, "rx_latency");
  endfunction

  virtual task run();
    ebt_q_state q;
    env.axi.set_fixed_latency(500, 200);
    env.host.poll_gap = 1;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    rx_buffer_split('{0, 1});
    env.host.pf_set_defq(1, 0);
    env.host.pf_filter_add(48'h02_00_00_00_00_01, 0, 0, 64'h2);
    env.host.msi_setup(1, 0);
    env.host.q_setup(1, 0, 1, 6, 6, 11, 0, 1, 0, q);
    env.host.rx_post(q, 1 << q.ring_log2);
    env.host.rx_doorbell(q);
    fork
      env.host.poll_loop();
    join_none
    for (int k = 0; k < 8; k++) begin
      ebt_pkt_build b = new();
      byte unsigned d[$];
      byte unsigned pay[$];
      ebt_frame f = new();
      b.udp   = 1;
      b.sport = 16'(1000 + k);
      for (int i = 0; i < 18; i++) pay.push_back(8'(i + k));
      b.build(d, pay, env.rng);
      if (d.size() != 60) $fatal(1, "%s: frame is %0d bytes", name, d.size());
      f.data = d;
      f.name = $sformatf("lat%0d", k);
      wait_cycles(1000);
      send_rx(f, k % int'(env.cfg.num_ports));
      wait_done(20000);
    end
    $display("%s: last beat to completion AW: max %0d cycles %s %0d, mean %0d", name,
             env.sb.rx_lat_max, "without the payload write-response wait; with it",
             env.sb.rx_lat_raw_max, env.sb.rx_lat_n ? env.sb.rx_lat_sum / env.sb.rx_lat_n : 0);
    if (env.sb.rx_lat_n != 8) $fatal(1, "%s: %0d latencies measured", name, env.sb.rx_lat_n);
    if (env.sb.rx_lat_max > 150) $fatal(1, "%s: latency %0d > 150 cycles", name, env.sb.rx_lat_max);
    finish();
  endtask
endclass
