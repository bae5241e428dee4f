// ebt_test_core_reset_twice: two core resets alone in one run (integration page, "Resets",
// "Core reset alone"), on reset_traffic's setup and traffic (function 1 sends random packets
// from four TX queues over every port and receives random TCP/UDP frames on every port into
// four RSS queues). Burst 1 runs; while port 0's MAC is inside a TX frame core_rst_n goes
// low for 2 to 40 cycles with every port_rst_n high. After the release function 1's
// registers read their reset values (before the reset they read otherwise), the block is
// set up again and burst 2 runs under every check; once at least MIN_DONE TX and RX
// completions of it have been checked, and while it is still in flight (predictions
// pending, AXI requests open) and port 0's MAC is inside a TX frame, the second core reset
// comes. After its release the registers read their reset values again, the block is set
// up a third time and burst 3 must pass whole: frames and completions against the model,
// the Python recheck, MSIs, counters. At each reset a frame of before it appears only
// whole (on TX ending no later than 50 cycles after the assertion), at most one TX frame
// per port is aborted with tuser and only then, and the RX frame a MAC is delivering is
// never delivered, so no frame is joined across a reset.
// Plusargs: +pkts=N TX packets and RX frames of burst 3 (default 150).
class ebt_test_core_reset_twice extends ebt_test_core_reset_base;
  localparam int MIN_DONE = 60;  // completions each way of burst 2 before the second reset

  function new(ebt_env e);
    super.new(e, "core_reset_twice");
  endfunction

  // At a random beat of a TX frame on port 0: returns at a falling core clock edge.
  task wait_tx_frame();
    int t;
    repeat (int'(env.rng.range(0, 3))) @(negedge env.rst.clk);
    t = 0;
    while (!env.mac_tx[0].in_frame()) begin
      @(negedge env.rst.clk);
      if (++t > 20000)
        $fatal(
          1,
          "%s: port 0 never inside a TX frame (%0d TX frames seen, %0d pending)",
          name,
          env.sb.n_tx_frames,
          env.sb.pending_tx_frames()
        );
    end
  endtask

  // Traffic must be in flight at a reset, or the reset tests nothing.
  function void check_in_flight();
    int pend;
    pend = env.sb.pending_tx_frames() + env.sb.pending_tx_cmpl() + env.sb.pending_rx();
    if (pend == 0 || env.axi.outstanding() == 0)
      $fatal(
        1,
        "%s: %0d predictions pending and %0d AXI requests open at core reset %0d",
        name,
        pend,
        env.axi.outstanding(),
        n_core_resets + 1
      );
    if (!env.mac_tx[0].in_frame())
      $fatal(1, "%s: port 0 not inside a TX frame at core reset %0d", name, n_core_resets + 1);
    if (env.sb.n_errors != 0) $fatal(1, "%s: %0d scoreboard errors", name, env.sb.n_errors);
  endfunction

  // After a release: registers at their reset values, the block set up again.
  task set_up_again();
    check_regs(1, 1);
    setup();
    // Frames in flight at the reset (old ones dropped before the setup, say) are not
    // predicted by the drop counters.
    env.sb.cnt.drops_unknown  = 1;
    env.sb.cnt.nodest_unknown = 1;
  endtask

  virtual task run();
    int npk;
    int t;
    int m;
    longint unsigned tx1;
    longint unsigned rx1;
    longint unsigned fr1;
    longint unsigned old_rx1;
    longint unsigned tx2;
    longint unsigned rx2;
    longint unsigned old_rx2;
    if (!$value$plusargs("pkts=%d", npk)) npk = 150;
    env.axi.interleave = 1;
    env.axi.ooo        = 1;
    env.axi.wr_max     = 300;
    env.mac_tx[0].pace = ebt_mac_tx_mon::PACE_LINE;
    env.mac_tx[1].pace = ebt_mac_tx_mon::PACE_STALL;
    // Burst 1: more work than fits before the first reset.
    setup();
    start_traffic(1000, 1000, 0);
    wait_cycles(int'(env.rng.range(2500, 8000)));
    t = 0;
    while (env.sb.n_tx_cmpl < 8 || env.sb.n_rx_cmpl < 8) begin
      wait_cycles(10);
      if (++t > 100000) $fatal(1, "%s: burst 1 has fewer than 8 completions each way", name);
    end
    check_regs(1, 0);
    wait_tx_frame();
    check_in_flight();
    core_reset_now(int'(env.rng.range(2, 40)));
    // Burst 2 from the second setup, cut by the second reset.
    tx1     = env.sb.n_tx_cmpl;
    rx1     = env.sb.n_rx_cmpl;
    fr1     = env.sb.n_tx_frames;
    old_rx1 = env.sb.n_old_rx;
    set_up_again();
    start_traffic(1000, 1000, 100000);
    t = 0;
    while (env.sb.n_tx_cmpl - tx1 < MIN_DONE ||
           env.sb.n_rx_cmpl - rx1 - (env.sb.n_old_rx - old_rx1) < MIN_DONE) begin
      wait_cycles(10);
      if (++t > 100000)
        $fatal(
          1,
          "%s: burst 2 has %0d TX and %0d RX completions after 1,000,000 cycles",
          name,
          env.sb.n_tx_cmpl - tx1,
          env.sb.n_rx_cmpl - rx1
        );
    end
    wait_cycles(int'(env.rng.range(0, 1000)));
    check_regs(1, 0);
    wait_tx_frame();
    check_in_flight();
    $display("%s: between the resets %0d TX frames, %0d TX and %0d RX completions checked, %0d %s",
             name, env.sb.n_tx_frames - fr1, env.sb.n_tx_cmpl - tx1, env.sb.n_rx_cmpl - rx1,
             env.sb.n_old_rx - old_rx1, "RX deliveries of before the first reset");
    core_reset_now(int'(env.rng.range(2, 40)));
    // Burst 3 from the third setup, every check.
    tx2     = env.sb.n_tx_cmpl;
    rx2     = env.sb.n_rx_cmpl;
    old_rx2 = env.sb.n_old_rx;
    set_up_again();
    start_traffic(npk, npk, 200000);
    while (n_done < 2) wait_cycles(50);
    wait_done();
    wait_cycles(500);
    m = 0;
    for (int v = 0; v < 2 * NQ; v++) m += env.host.msi_total(1, v);
    $display("%s: after the second reset %0d TX and %0d RX completions checked, %0d MSIs", name,
             env.sb.n_tx_cmpl - tx2, env.sb.n_rx_cmpl - rx2, m);
    $display("%s: predicted before a reset and seen whole after it: %0d TX frames, %0d %s", name,
             env.sb.n_old_tx, env.sb.n_old_rx, "RX deliveries");
    if (env.sb.n_tx_cmpl - tx2 != longint'(npk) ||
        env.sb.n_rx_cmpl - rx2 - (env.sb.n_old_rx - old_rx2) != longint'(npk))
      $fatal(
        1, "%s: expected %0d TX and %0d RX completions after the second reset", name, npk, npk
      );
    if (m == 0) $fatal(1, "%s: no MSI after the second reset", name);
    for (int p = 0; p < int'(env.cfg.num_ports); p++)
      if (env.mac_tx[p].in_frame())
        $fatal(
          1,
          "%s: port %0d's MAC is left inside a frame of %0d bytes",
          name,
          p,
          env.mac_tx[p].cur.data.size()
        );
    finish();
  endtask
endclass
