// ebt_test_flr_ring: a function-level reset is not held by a full reorder ring of another
// function. Functions 1 and 2 transmit on port 0. The memory withholds every payload read of
// function 1 (its descriptor reads are answered), and function 1 posts enough packets that
// its withheld reads fill port 0's reorder ring: its next buffer then waits for ring space.
// Function 2 then queues packets behind function 1's on the same port; their descriptors are
// answered, so their buffers wait in the transmit DMA reader behind function 1's. The PF
// resets function 2: its done must come within the function manager page's reset length
// bound of its own work (ebt_test_isol::flr_check_bound), with its timeout bit clear, while
// function 1's reads are still withheld (else the test proved nothing, and says so).
// Function 2's queues are then set up again and it queues new packets (behind function 1's
// again). Then the memory answers function 1's withheld reads: every frame of function 1
// and function 2's new frames are checked exactly, no old frame of function 2 leaves after
// its done, no frame is dropped. On Compact the 8 payload read tags run out before the ring
// fills (transmit DMA reader page, section "Function-level reset"): there function 1's
// withheld reads hold every tag, its next read waits at the walker's issue stage, and
// function 2's buffers wait behind it in the same way.
class ebt_test_flr_ring extends ebt_test_isol;
  localparam int PayLen = 1400;  // payload bytes of each packet: about 23 beats of 64 bytes

  function new(ebt_env e);
    super.new(e, "flr_ring");
  endfunction

  // Beats of stream u's reads withheld now.
  function int unsigned withheld_beats(bit [15:0] u);
    int unsigned n = 0;
    foreach (env.axi.rd_q[i])
    if (env.axi.rd_q[i].user == u && env.axi.rd_q[i].ready_cycle == 64'h7FFF_FFFF_FFFF_FFFF)
      n += int'(env.axi.rd_q[i].len) + 1;
    return n;
  endfunction

  virtual task run();
    ebt_fn_traffic tr[int];
    bit [31:0] flr[$];
    longint unsigned at[$];
    int quota;
    int t;
    int stable;
    int unsigned beats;
    int unsigned ring_beats;
    int unsigned min_beats;
    int num_a;
    int num_b;  // function 2's packets queued behind function 1's
    int unsigned tags;
    longint unsigned n_port0;
    ebt_cfg_pkg::ebt_cfg_t c;
    c          = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(env.cfg.cfg_sel));
    ring_beats = c.txrob_bytes / env.cfg.beat_bytes;
    // The walker stops a port whose ring has fewer free beats than three largest reads.
    min_beats  = ring_beats - 3 * (1024 / env.cfg.beat_bytes);
    tags       = c.tx_rd_outst;
    // Every packet makes two reads at least (it passes a 1 KB boundary). Dual: enough to
    // fill the ring; Compact: enough to hold every tag, and more behind them; within the
    // port's jobs in flight with function 2's.
    if (env.cfg.cfg_sel == 0) begin
      num_a = int'(ring_beats) / ((PayLen + 42) / int'(env.cfg.beat_bytes)) + 3;
      num_b = 3;
    end else begin
      num_a = int'(tags) / 2 + 2;
      num_b = 2;
    end
    if (num_a + num_b > int'(c.tx_jobs_port))
      $fatal(1, "%s: %0d jobs exceed the port's %0d", name, num_a + num_b, c.tx_jobs_port);
    env.sb.cnt.drops_unknown = 0;  // no frame is dropped here: drop counters predicted zero
    env.axi.rd_min           = 100;
    env.axi.rd_max           = 400;
    env.axi.wr_min           = 20;
    env.axi.wr_max           = 200;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.msi_setup(0, 15);
    env.host.reg_wr(0, R_FN_EVENT_VEC, 32'd15);
    quota = (rxb.cells_total - rxb.r_cells) / 2;
    rxb_program(0, 0, 0, 0);
    env.host.pf_set_rx_miss(0);
    for (int f = 1; f <= 2; f++) begin
      env.host.pf_assign(f, f, 1, f, 1, stream_of(f));
      rxb_program(0, f, quota, 0);
      env.host.pf_set_defq(f, 0);
      env.host.pf_filter_add(48'h02_00_00_00_00_00 | 48'(f), 0, 0, 64'h1 << f);
      tr[f]      = new(this, f, 48'h02_00_00_00_00_00 | 48'(f), quota);
      tr[f].port = 0;
      tr[f].setup();
    end
    fork
      env.host.poll_loop();
    join_none
    // Function 1: payload reads withheld (its buffers are allocated above its rings).
    env.axi.rd_withhold_lo[stream_of(1)] = env.host.next_free[1];
    env.axi.rd_withhold_hi[stream_of(1)] = ebt_host_drv::fn_base(1) + 64'h1000_0000;
    for (int k = 0; k < num_a; k++)
      tx_one(tr[1].tq, PayLen, 32'h0171_0000 | 32'(k), 1, $sformatf("f1_ring%0d", k));
    env.host.tx_doorbell(tr[1].tq);
    // Wait until the withheld beats fill the ring and stop growing.
    t      = 0;
    stable = 0;
    beats  = 0;
    while (stable < 1000) begin
      wait_cycles(10);
      if (withheld_beats(stream_of(1)) != beats) begin
        beats  = withheld_beats(stream_of(1));
        stable = 0;
      end else stable += 10;
      if (++t > 20000) $fatal(1, "%s: function 1's withheld reads never settled", name);
    end
    $display("%s: [%0d] %0d beats of %0d reads of function 1 withheld (ring %0d beats)", name,
             g_cycle, beats, env.axi.withheld_reads_of(stream_of(1)), ring_beats);
    if (env.cfg.cfg_sel != 0 && env.axi.withheld_reads_of(stream_of(1)) != tags)
      $fatal(
        1,
        "%s: %0d reads withheld, not every one of the %0d tags",
        name,
        env.axi.withheld_reads_of(
          stream_of(1)
        ),
        tags
      );
    if (env.cfg.cfg_sel == 0 && beats <= min_beats)
      $fatal(
        1, "%s: %0d beats withheld, the ring (%0d beats) is not full", name, beats, ring_beats
      );
    // Function 2's packets behind function 1's on port 0; its descriptors are answered.
    n_port0 = env.mac_tx[0].n_frames;
    for (int k = 0; k < num_b; k++)
      tx_one(tr[2].tq, PayLen, 32'h0172_0000 | 32'(k), 1, $sformatf("f2_old%0d", k));
    env.host.tx_doorbell(tr[2].tq);
    wait_cycles(3000);
    if (env.axi.reads_of(stream_of(2)) != 0)
      $fatal(
        1,
        "%s: function 2 has %0d reads outstanding, expected none",
        name,
        env.axi.reads_of(
          stream_of(2)
        )
      );
    if (env.mac_tx[0].n_frames != n_port0)
      $fatal(
        1, "%s: port 0 sent %0d frames, expected none", name, env.mac_tx[0].n_frames - n_port0
      );
    if (!env.sb.tx_exp.exists(tr[2].tq.abs_q) || env.sb.tx_exp[tr[2].tq.abs_q].size() != num_b)
      $fatal(1, "%s: function 2's %0d packets are not all waiting", name, num_b);
    tr[2].quiesce();
    $display("%s: [%0d] reset of function 2 with %0d reads of function 1 withheld", name, g_cycle,
             env.axi.withheld_reads_of(stream_of(1)));
    flr_request(2, 0);
    flr_watch('{2}, FLR_DRAIN_CYCLES + 40000, flr, at);
    if (flr[0][FLR_TIMEOUT])
      $fatal(1, "%s: function 2's reset timed out: %08h (held by the ring)", name, flr[0]);
    flr_check_bound(2);
    if (withheld_beats(stream_of(1)) != beats)
      $fatal(
        1,
        "%s: function 1's withheld reads changed before function 2's done: %s",
        name,
        "the reset was not measured against a full ring"
      );
    $display("%s: function 2's reset ended with %0d beats of function 1 still withheld", name,
             beats);
    // Function 2 again, with new packets behind function 1's; then function 1's reads.
    flr_model(2);
    tr[2].setup();
    for (int k = 0; k < 2; k++)
      tx_one(tr[2].tq, 200 + 300 * k, 32'h0272_0000 | 32'(k), 1, $sformatf("f2_new%0d", k));
    env.host.tx_doorbell(tr[2].tq);
    wait_cycles(1000);
    $display("%s: [%0d] releasing %0d withheld reads of function 1", name, g_cycle,
             env.axi.withheld_reads_of(stream_of(1)));
    env.axi.release_reads(stream_of(1));
    wait_done(1000000);
    wait_cycles(500);
    for (int f = 1; f <= 2; f++) begin
      rx_sync(tr[f].rq);
      if (env.sb.tx_exp.exists(tr[f].tq.abs_q) && env.sb.tx_exp[tr[f].tq.abs_q].size() != 0)
        $fatal(
          1,
          "%s: %0d frames of function %0d never left",
          name,
          env.sb.tx_exp[tr[f].tq.abs_q].size(),
          f
        );
    end
    expect_eq("port 0 frames after the release", env.mac_tx[0].n_frames - n_port0, num_a + 2);
    rxb_check("at the end", '{0, 1, 2});
    expect_eq("RXB_FREE at the end (model)", rxb.free_cells(), rxb.cells_total);
    finish();
  endtask
endclass
