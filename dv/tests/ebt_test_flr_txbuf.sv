// ebt_test_flr_txbuf: function-level reset while the function's frames wait in the port's transmit
// buffer. Functions 1 and 2 each post full-size packets on one TX queue of port 0, more than the
// port carries at the line rate while the memory answers reads fast, so the port's transmit
// buffer fills with frames of both and the frames leave at the line rate. Function 1's doorbell
// comes first. The request comes when frames of function 1 wait in the TX buffer and none of
// its reads is in flight: on Dual once every packet of function 1 has completed (txoff asks for
// a packet's completion when its frame is committed to the TX buffer, transmit offload page,
// "Completions and credits", so a frame completed and not yet on the wire waits there, and
// none of its jobs is left to read or flush), on Compact once two of its frames have left (its
// buffer, about five frames, is full behind them). The PF resets function 1. Its done must come
// within the function manager page's reset length bound of its own work, timeout bit clear, and
// no frame of function 1's old incarnation may end on the wire after done (ebt_flr_tx_watch, as
// in every reset test): the drain waits for the frames already handed to txoff (the transmit DMA
// reader page, section "Function-level reset"). After the time the port's buffers take to drain,
// at least one old frame of function 1 must have left between the request and done, else the
// test did not meet the case and says so. Function 2's packets are checked exactly; function 1's
// queue is set up again with a new ring and new packets, which must arrive exactly.
class ebt_test_flr_txbuf extends ebt_test_isol;
  function new(ebt_env e);
    super.new(e, "flr_txbuf");
  endfunction

  task post(ebt_q_state q, int n, int len, int f, int base);
    for (int k = 0; k < n; k++)
      tx_one(q, len, (32'(f) << 24) | 32'(base + k), 2, $sformatf("f%0d_%0d", f, base + k));
  endtask

  // The request's condition (above) not yet met.
  function bit before_request(ebt_q_state q1, int n1);
    if (env.axi.reads_of(stream_of(1)) != 0) return 1;
    if (env.cfg.cfg_sel == 0) return env.sb.txc_exp[q1.abs_q].size() != 0;
    return env.sb.tx_exp[q1.abs_q].size() > n1 - 2;
  endfunction

  virtual task run();
    ebt_q_state q1;
    ebt_q_state q2;
    bit [31:0] flr;
    longint unsigned at;
    int n1;
    int n2;
    int t;
    // Dual: about 5,000 cycles of line time on port 0; Compact about 11,000.
    n1                 = (env.cfg.cfg_sel == 0) ? 40 : 20;
    n2                 = (env.cfg.cfg_sel == 0) ? 60 : 30;
    env.axi.rd_min     = 100;
    env.axi.rd_max     = 300;
    env.axi.interleave = 1;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    env.host.pf_assign(2, 2, 1, 2, 1, stream_of(2));
    env.host.msi_setup(0, 15);
    env.host.reg_wr(0, R_FN_EVENT_VEC, 32'd15);
    env.host.msi_setup(1, 0);
    env.host.msi_setup(2, 0);
    env.host.q_setup(1, 0, 0, 8, 8, 0, 0, 1, 0, q1);
    env.host.q_setup(2, 0, 0, 8, 8, 0, 0, 1, 0, q2);
    fork
      env.host.poll_loop();
    join_none
    post(q1, n1, 1400, 1, 0);
    post(q2, n2, 1400, 2, 0);
    env.host.tx_doorbell(q1);
    env.host.tx_doorbell(q2);
    // Function 1's frames wait in the TX buffer behind function 2's, none of its reads in
    // flight. Dual: every completion of function 1 in (its jobs are then all in the TX buffer
    // or gone, none is left to read or to flush; on Dual a reset once two of its frames have
    // left meets its jobs before the TX buffer and flushes them). Compact: two of its frames
    // left (the buffer holds about five frames, full behind them).
    t = 0;
    while (before_request(
      q1, n1
    )) begin
      wait_cycles(1);
      if (++t > 200000) $fatal(1, "%s: port 0 sent only %0d frames", name, env.mac_tx[0].n_frames);
    end
    if (env.sb.tx_exp[q1.abs_q].size() == 0)
      $fatal(
        1,
        "%s: no frame of function 1 is still to leave at the request: %s",
        name,
        "none waits in the TX buffer, the case was not met"
      );
    $display("%s: [%0d] reset of function 1 with %0d of its frames still expected, %0d of its %s",
             name, g_cycle, env.sb.tx_exp[q1.abs_q].size(), env.axi.reads_of(stream_of(1)),
             "reads in flight");
    drop_queue(q1);
    flr_request(1, 0);
    flr_wait(1, FLR_DRAIN_CYCLES + 40000, flr, at);
    if (flr[FLR_TIMEOUT]) $fatal(1, "%s: FN_FLR.timeout set, the drain should finish", name);
    flr_check_bound(1);
    env.sb.tol_deadline[q1.abs_q] = longint'(at) + tx_watch.margin_of();
    // The port's buffers drain meanwhile: an old frame still in them ends on the wire now.
    wait_cycles(int'(bound_of(1)));
    $display("%s: %0d old frames of function 1 kept at the request, %0d left before done %s %0d",
             name, tx_watch.n_kept[1], tx_watch.n_before_done[1], "(margin after done, cycles:",
             tx_watch.margin_of());
    if (tx_watch.n_before_done[1] == 0)
      $fatal(
        1,
        "%s: no old frame of function 1 left between the request and done: %s",
        name,
        "its frames were not in the port's buffers, the case was not met"
      );
    flr_model(1);
    // The same queue again, with a new ring and new packets.
    env.host.msi_setup(1, 0);
    env.host.q_setup(1, 0, 0, 8, 8, 0, 0, 1, 0, q1);
    post(q1, 6, 900, 1, 1000);
    env.host.tx_doorbell(q1);
    wait_done(2000000);
    $display("%s: %0d frames of function 2 sent; %0d old frames of function 1 tolerated", name, n2,
             env.sb.n_tolerated);
    finish();
  endtask
endclass
