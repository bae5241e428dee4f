// ebt_test_flr_cmpl_late: a function-level reset while the completion engine's combining
// stage is stalled by other functions' writes (requirements: late data must never reach a
// reused queue; architecture, "Isolation"; receive DMA writer page, "Function-level reset":
// such a frame's completion is dropped). Functions 1 to 3 send and receive at random gaps
// with random latencies (ebt_fn_traffic). Each try: function 2's traffic pauses and its
// frames are delivered; the completion-ring writes of functions 1 and 3 are answered H (500
// to 900) cycles late, and a burst of 6 small packets on each of their TX queues takes the
// completion engine's write slots and lines, so that its combining stage stalls; d1 cycles
// later (swept over the tries) two packets of function 2 are rung and one to three of its
// frames arrive, and d2 cycles (swept) after the payload write response of the last frame
// (the answer to a write of function 2 into each RX buffer that frame takes, by address)
// the PF resets function 2, so that its completions are inside the engine, behind the
// stalled combining stage, when the reset begins. From the cycle the test sees the reset done
// (FN_STATUS), no write may go to an old completion ring or an old MSI address of function
// 2, no request of its stream ID may start before its queues are set up again, and none may
// address outside its memory (ebt_flr_late_watch). The holds then end; once every late
// response has come, function 2 is set up again with new rings and a new vector, and its
// traffic resumes and is checked exactly, as every other function's throughout; counters at
// the end. +tries=N (default 14, at most 15).
class ebt_test_flr_cmpl_late extends ebt_test_isol;
  ebt_fn_traffic tr[int];
  ebt_flr_late_watch watch;
  int n_tries;
  int n_hit = 0;  // tries with no completion write to function 2's RX ring from its frame to
                  // the done

  function new(ebt_env e);
    super.new(e, "flr_cmpl_late");
  endfunction

  function bit [47:0] mac_of(int f);
    return 48'h02_00_00_00_00_00 | 48'(f);
  endfunction

  // Completion-ring writes of function f answered h cycles after their last W beat.
  function void hold_cq(int f, int h);
    ebt_q_state qs[2];
    qs[0] = tr[f].tq;
    qs[1] = tr[f].rq;
    foreach (qs[i])
    env.axi.add_wr_latency(qs[i].cq_base, qs[i].cq_base + 64'(16 << qs[i].cq_log2), h, h);
  endfunction

  function void release_cq();
    env.axi.wlat_lo.delete();
    env.axi.wlat_hi.delete();
    env.axi.wlat_min.delete();
    env.axi.wlat_max.delete();
  endfunction

  task one_try(int k);
    int h;
    int d1;
    int d2;
    int nfr;
    ebt_frame frs[$];
    bit [31:0] flr;
    longint unsigned at;
    ebt_q_state old_rq;
    h            = int'(env.rng.range(500, 900));
    d1           = 40 * (k % 16) + int'(env.rng.range(0, 39));
    d2           = 6 * (k % 10) + int'(env.rng.range(0, 5));
    nfr          = int'(env.rng.range(1, 3));
    // Function 2 pauses; its frames on the wire get in and are delivered, so that the try's
    // frames take its RX ring's descriptors from the first one not yet consumed, in order.
    tr[2].paused = 1;
    while (tr[2].wire_busy()) wait_cycles(10);
    wait_cycles(300);
    begin
      int t;
      t = 0;
      while (tr[2].rx_pending() != 0) begin
        wait_cycles(10);
        if (++t > 5000) $fatal(1, "%s: try %0d: function 2's frames not delivered", name, k);
      end
    end
    // The other functions' completion writes are held, and their packets fill the engine.
    hold_cq(1, h);
    hold_cq(3, h);
    for (int i = 0; i < 6; i++) begin
      tx_one(tr[1].tq, int'(env.rng.range(20, 80)), 32'h01C0_0000 | (32'(k) << 8) | 32'(i), 1,
             $sformatf("burst1_%0d_%0d", k, i));
      tx_one(tr[3].tq, int'(env.rng.range(20, 80)), 32'h03C0_0000 | (32'(k) << 8) | 32'(i), 1,
             $sformatf("burst3_%0d_%0d", k, i));
    end
    env.host.tx_doorbell(tr[1].tq);
    env.host.tx_doorbell(tr[3].tq);
    wait_cycles(d1);
    // Frames of function 2 (as many of nfr as its quota certainly holds) and two packets.
    old_rq         = tr[2].rq;
    watch.probe_lo = old_rq.cq_base;
    watch.probe_hi = old_rq.cq_base + 64'(16 << old_rq.cq_log2);
    watch.probe_n  = 0;
    for (int i = 0; i < 2; i++)
      tx_one(tr[2].tq, int'(env.rng.range(20, 200)), 32'h02D0_0000 | (32'(k) << 8) | 32'(i), 1,
             $sformatf("late2_%0d_%0d", k, i));
    env.host.tx_doorbell(tr[2].tq);
    for (int i = 0; i < nfr && tr[2].rx_room(); i++) begin
      ebt_frame fr;
      fr = mk(mac_of(2), int'(env.rng.range(64, 144)), 32'h02E0_0000 | (32'(k) << 8) | 32'(i));
      fr.last_cycle = 0;
      tr[2].on_wire.push_back(fr);
      frs.push_back(fr);
      rx_sync(old_rq);
      if (send_rx_adm(fr, 0) != 1)
        $fatal(1, "%s: try %0d: function 2's frame not admitted", name, k);
    end
    if (frs.size() == 0) $fatal(1, "%s: try %0d: function 2's quota holds no frame", name, k);
    // The last frame's own buffers: its descriptors follow those of the frames before it.
    begin
      bit [63:0] lo[$];
      bit [63:0] hi[$];
      int idx;
      int bsz;
      bsz = 1 << old_rq.buf_log2;
      idx = old_rq.desc_cons;
      foreach (frs[i]) begin
        int nb;
        nb = (frs[i].data.size() + bsz - 1) / bsz;
        for (int b = 0; b < nb && i == frs.size() - 1; b++) begin
          bit [63:0] a;
          int ahead;
          int slot;
          ahead = (old_rq.prod - (idx + b)) & 16'hFFFF;
          if (ahead == 0 || ahead > (1 << old_rq.ring_log2))
            $fatal(1, "%s: try %0d: descriptor %0d of function 2 not posted", name, k, idx + b);
          slot   = (idx + b) & ((1 << old_rq.ring_log2) - 1);
          a      = env.mem.rd_le(old_rq.ring_base + 64'(8 * slot), 8);
          a[5:0] = 0;
          lo.push_back(a);
          hi.push_back(a + 64'(bsz));
        end
        idx += nb;
      end
      watch.follow(lo, hi);
    end
    while (frs[$].last_cycle == 0) wait_cycles(2);
    begin
      int t;
      t = 0;
      while (!watch.followed_written()) begin
        wait_cycles(1);
        if (++t > 3000)
          $fatal(1, "%s: try %0d: no payload write response of function 2's last frame", name, k);
      end
    end
    wait_cycles(d2);
    // The reset: function 2's predictions go; its old rings and vector are watched.
    tr[2].on_wire.delete();
    drop_queue(tr[2].tq);
    drop_queue(tr[2].rq);
    void'(rxb.release_queue(tr[2].rq.abs_q));
    rxb.clear_counts(2, '{tr[2].rq.abs_q});
    watch.add_old(tr[2].tq.cq_base, tr[2].tq.cq_base + 64'(16 << tr[2].tq.cq_log2),
                  "old TX completion ring");
    watch.add_old(old_rq.cq_base, old_rq.cq_base + 64'(16 << old_rq.cq_log2),
                  "old RX completion ring");
    begin
      bit [63:0] a;
      a = ebt_host_drv::msi_addr(2, tr[2].vec);
      watch.add_old(a, a + 64'd4, $sformatf("old MSI address (vector %0d)", tr[2].vec));
    end
    $display("%s: [%0d] try %0d: reset of function 2, %0d cycles after the payload write %s %0d%s",
             name, g_cycle, k, d2, "response of its last of", frs.size(),
             $sformatf(" frames (sent %0d cycles into a hold of %0d cycles)", d1, h));
    flr_request(2, 0);
    flr_wait(2, FLR_DRAIN_CYCLES + 40000, flr, at);
    if (flr[FLR_TIMEOUT]) $fatal(1, "%s: try %0d: the reset of function 2 timed out", name, k);
    watch.done(longint'(at));
    if (watch.probe_n == 0) n_hit++;
    $display("%s: try %0d: %0d completion write(s) to function 2's RX ring from its frames %s",
             name, k, watch.probe_n, "to the done");
    // The holds end; every late response comes, then function 2 is set up again.
    release_cq();
    wait_cycles(h + 1500);
    flr_model(2);
    watch.quiet = 0;
    tr[2].vec   = k + 1;
    tr[2].setup();
    $display("%s: [%0d] try %0d: function 2 set up again (vector %0d)", name, g_cycle, k,
             tr[2].vec);
  endtask

  virtual task run();
    int quota;
    if (!$value$plusargs("tries=%d", n_tries)) n_tries = 14;
    if (n_tries > 15) n_tries = 15;
    env.axi.rd_min = 20;
    env.axi.rd_max = 300;
    env.axi.wr_min = 10;
    env.axi.wr_max = 200;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.msi_setup(0, 15);
    env.host.reg_wr(0, R_FN_EVENT_VEC, 32'd15);
    quota = (rxb.cells_total - rxb.r_cells) / 3;
    rxb_program(0, 0, 0, 0);
    env.host.pf_set_rx_miss(0);
    watch = new(2, stream_of(2), env.cfg.beat_bytes);
    env.axi.add_listener(watch);
    for (int f = 1; f <= 3; f++) begin
      env.host.pf_assign(f, f, 1, f, 1, stream_of(f));
      rxb_program(0, f, quota, 0);
      env.host.pf_set_defq(f, 0);
      env.host.pf_filter_add(mac_of(f), 0, 0, 64'h1 << f);
      tr[f]         = new(this, f, mac_of(f), quota);
      tr[f].gap_min = 150;
      tr[f].gap_max = 500;
      tr[f].port    = 0;
      tr[f].setup();
    end
    fork
      env.host.poll_loop();
    join_none
    foreach (tr[f]) begin
      automatic int ff = f;
      fork
        tr[ff].run();
      join_none
    end
    for (int k = 0; k < n_tries; k++) begin
      wait_cycles(int'(env.rng.range(1000, 2500)));
      one_try(k);
    end
    wait_cycles(3000);
    foreach (tr[f]) tr[f].stopped = 1;
    wait_cycles(800);
    wait_done(400000);
    for (int f = 1; f <= 3; f++) begin
      rx_sync(tr[f].rq);
      $display("%s: function %0d: %0d TX packets, %0d RX frames", name, f, tr[f].n_tx, tr[f].n_rx);
    end
    $display("%s: %0d resets; %0d with function 2's frame not completed before the done; %0d %s",
             name, n_tries, n_hit, watch.n_seen, "requests of function 2 checked after a done");
    if (watch.n_bad != 0)
      $fatal(
        1,
        "%s: %0d requests of function 2's old incarnation after its reset; first: %s",
        name,
        watch.n_bad,
        watch.first_bad
      );
    wait_cycles(500);
    rxb_check("at the end", '{0, 1, 2, 3});
    expect_eq("RXB_FREE at the end (model)", rxb.free_cells(), rxb.cells_total);
    finish();
  endtask
endclass
