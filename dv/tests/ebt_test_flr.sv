// ebt_test_flr: function-level reset under traffic. Function 2 runs a 64 KB large send on
// port 0; function 1 has twenty packets on the same port, with read latencies of 200 to 600
// cycles. Once function 2 is mid-send and function 1 has reads in flight, the PF requests
// the reset of function 1 and polls FN_FLR.done; the PF's event vector must fire. From done
// until function 1's queue is enabled again no request may carry function 1's stream ID.
// Function 1's old packets may still be sent only until done; then its queue is set up again
// on the same queue number and sends new packets, which must arrive exactly (late data never
// reaches the reused queue). Function 2's send must complete intact.
class ebt_test_flr extends ebt_test_base;
  function new(ebt_env e);
    super.new(e, "flr");
  endfunction

  task post(ebt_q_state q, int n, int len, string tag);
    for (int k = 0; k < n; k++) begin
      ebt_pkt_build b = new();
      byte unsigned pkt[$];
      byte unsigned pay[$];
      ebt_pkg::ebt_tx_desc_t d0;
      b.udp   = 1;
      b.src4  = 32'h0A04_0000 | (32'(q.abs_q) << 8) | 32'(k);
      b.ip_id = 16'(tag.len() * 97 + k);
      for (int i = 0; i < len; i++) pay.push_back(8'(i + k + tag.len()));
      b.build(pkt, pay, env.rng);
      d0 = '0;
      env.host.tx_post(q, pkt, d0, 3, $sformatf("%s%0d", tag, k));
    end
  endtask

  virtual task run();
    ebt_q_state q1;
    ebt_q_state q2;
    ebt_req_watch w;
    bit [31:0] st;
    int t;
    longint done_cycle;
    env.axi.rd_min     = 200;
    env.axi.rd_max     = 600;
    env.axi.interleave = 1;
    w                  = new(stream_of(1));
    env.axi.add_listener(w);
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    env.host.pf_assign(2, 2, 1, 2, 1, stream_of(2));
    env.host.msi_setup(0, 15);
    env.host.reg_wr(0, R_FN_EVENT_VEC, 32'd15);
    env.host.msi_setup(1, 0);
    env.host.msi_setup(2, 0);
    env.host.q_setup(1, 0, 0, 6, 6, 0, 0, 1, 0, q1);
    env.host.q_setup(2, 0, 0, 6, 6, 0, 0, 1, 0, q2);
    fork
      env.host.poll_loop();
    join_none
    if ($test$plusargs("flr_plain")) begin
      // Without a large send (to look past a segmentation failure): 20 full-size packets.
      post(q2, 20, 1400, "f2_plain");
    end else begin
      ebt_test_tx_tso tso = new(env);
      tso.tso_packet(q2, 0, 65536 - 86, 1460, 0, 0, 4, "f2_tso");
    end
    post(q1, 20, 1000, "old");
    env.host.tx_doorbell(q2);
    env.host.tx_doorbell(q1);
    // Function 2 mid-send and function 1 with reads in flight.
    t = 0;
    while (!(env.sb.n_tx_frames >= 3 && env.axi.rd_q.size() > 0 &&
             env.axi.rd_q[env.axi.rd_q.size()-1].user == stream_of(
      1
    ))) begin
      wait_cycles(1);
      if (++t > 200000) $fatal(1, "%s: never reached the mid-send point", name);
    end
    $display("%s: FLR of function 1 requested at %0d with %0d reads outstanding, %0d frames sent",
             name, g_cycle, env.axi.rd_q.size(), env.sb.n_tx_frames);
    env.host.active.delete(0);  // stop polling function 1's old completion ring
    env.sb.abandon_tx(q1.abs_q);
    env.host.reg_wr(0, R_FSEL, 32'd1);
    env.host.reg_wr(0, R_FN_FLR, 32'h1);
    t = 0;
    do begin
      env.host.reg_rd(0, R_FN_FLR, st);
      if (++t > 20000) $fatal(1, "%s: FN_FLR.done never set", name);
    end while (!st[1]);
    done_cycle                    = longint'(g_cycle);
    env.sb.tol_deadline[q1.abs_q] = done_cycle + 200;
    w.armed                       = 1;
    $display("%s: FLR done at %0d", name, done_cycle);
    env.host.reg_rd(1, R_FN_STATUS, st);
    if (!st[1] || st[0])
      $fatal(1, "%s: FN_STATUS %08h after the reset, expected done, not busy", name, st);
    wait_cycles(300);
    if (env.host.msi_total(0, 15) == 0) $fatal(1, "%s: no FLR-done MSI to the PF", name);
    // Set up the same queue again (the PF assignment survives) and send new packets.
    env.host.msi_setup(1, 0);
    env.host.q_setup(1, 0, 0, 6, 6, 0, 0, 1, 0, q1);
    w.armed = 0;
    if (w.n_seen != 0)
      $fatal(1, "%s: %0d requests of function 1 between FLR done and re-enable", name, w.n_seen);
    post(q1, 10, 700, "new");
    env.host.tx_doorbell(q1);
    wait_done(2000000);
    $display("%s: %0d old frames of function 1 were sent before done", name, env.sb.n_tolerated);
    finish();
  endtask
endclass
