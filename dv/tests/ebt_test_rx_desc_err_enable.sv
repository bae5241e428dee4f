// ebt_test_rx_desc_err_enable: an RX queue enabled again the moment Q_STATUS shows a
// descriptor read error (host interface page, "Descriptor errors" and "Completion entry";
// inter-unit interfaces page, "Error reports": when the error shows, every frame placed in
// the buffers before the failing index has been written and its completion written and
// answered). Function 1's RX queue of 32 descriptors of 2 KB buffers, all posted (RXDB
// producer 32); descriptor reads answered after 40 cycles, writes 400 cycles after their last
// beat (their data reaching host memory with the response). Every beat of descriptors 24-31
// is answered DECERR, so the queue stops at 24 (the failing beat's first descriptor on both
// configurations). 24 UDP/IPv4 frames of 1,000 bytes arrive for the queue on port 0 at line
// rate. The driver reads Q_STATUS back to back; when it shows the error it writes QSEL and
// Q_CTRL = 1 (enable from the error state) and posts a new ring: 8 buffers from descriptor 0,
// RXDB producer 8, for 8 more frames. Checked: every Q_STATUS read before the error reads the
// queue enabled with cause and index zero; at the read that shows the error (cause 1, index
// 24) all 24 completions are in host memory (each frame's bytes and completion fields exact,
// against the model) and the queue's MSI was issued; the function-event MSI after those
// completions' responses; FN_STATUS, FN_ERR_CAUSE, FN_ERR_COUNT; no payload write into an old
// buffer starts after the enable; the 8 new frames completed in the new ring from its entry
// 0 (the ordering monitor checks their MSI), nothing more.
class ebt_test_rx_desc_err_enable extends ebt_test_desc_err;
  localparam int EvVec = 15;  // function-event vector
  localparam int NOld = 24;  // frames before the failing index
  localparam int NNew = 8;  // frames after the enable
  localparam int FrameLen = 1000;
  localparam int Bound = 60000;  // cycles to the error, and to the new frames' completions
  localparam int Quiet = 3000;  // cycles watched after everything expected has arrived
  localparam bit [47:0] Mac = 48'h02_00_00_00_00_01;

  function new(ebt_env e);
    super.new(e);
    name = "rx_desc_err_enable";
  endfunction

  virtual task run();
    ebt_err_show chk;
    ebt_q_state q;
    ebt_axi_err_rule rule;
    bit [31:0] st;
    longint t_err;
    longint unsigned t0;
    longint t_en;
    int idx;
    int n;
    int t;
    if (!$test$plusargs("max_errors=")) env.sb.max_errors = 20;
    env.axi.set_fixed_latency(40, 400);
    env.axi.commit_at_b   = 1;
    env.host.reuse_chunks = 0;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    rx_buffer_split('{1});
    env.host.pf_set_defq(1, 0);
    env.host.pf_filter_add(Mac, 0, 0, 64'h2);
    env.host.msi_setup(1, 0);
    env.host.msi_setup(1, EvVec);
    env.host.reg_wr(1, R_FN_EVENT_VEC, 32'(EvVec));
    env.model.fn[1].event_vec = EvVec;
    env.host.q_setup(1, 0, 1, 5, 5, 11, 0, 1, 0, q);
    chk  = new(env, name, q, EvVec);
    rule = new(0, q.ring_base + 64'(8 * NOld), q.ring_base + 64'(8 << q.ring_log2), 2'b11);
    env.axi.add_rule(rule);
    env.host.rx_post(q, 1 << q.ring_log2);
    chk.old_buffers(1 << q.ring_log2);
    idx = env.model.desc_fail_index(q, 0, NOld);
    if (idx != NOld) $fatal(1, "%s: descriptor %0d does not start its beat", name, NOld);
    env.model.desc_error(q, idx);
    env.host.rx_doorbell(q);
    wait_cycles(200);
    for (int k = 0; k < NOld; k++) send_rx(rx_frame(Mac, k, "old", FrameLen - 42), 0);
    t0 = g_cycle;
    // The error shows: what the frames before the failing index have left.
    chk.wait_error(longint'(Bound), st, t_err);
    if (t_err < 0) $fatal(1, "%s: %0d checks failed", name, chk.n_bad);
    env.host.poll_queue(q, n);
    $display("%s: the error read at cycle %0d, %0d after the frames were queued: %s %08h, %s",
             name, t_err, t_err - longint'(t0), "Q_STATUS", st,
             $sformatf("%0d of %0d completions in host memory, %0d buffers written", n, NOld,
                       chk.n_used()));
    if (n != NOld)
      chk.bad($sformatf(
              "at the error read, %0d cycles after the frames were queued: %0d of %0d %s %0d %s",
              t_err - longint'(t0),
              n,
              NOld,
              "completions in host memory, payload writes started into",
              chk.n_used(),
              "buffers"
              ));
    chk.check_status(st, int'(ebt_pkg::QERR_DESC_RD), idx);
    chk.check_irq(1, t_err);
    // The enable from the error state, at once; the frames without completion are not
    // waited for (reported above).
    void'(env.sb.withdraw_rx(q.abs_q));
    env.host.q_restart(q);
    env.host.reg_wr(1, R_QSEL, 32'h1 << 16);
    env.host.reg_wr(1, R_Q_CTRL, 32'h1);
    t_en = longint'(env.axil.last_wr_cycle);
    chk.enabled(t_en);
    env.axi.rules.delete();
    t = 0;
    do begin
      env.host.reg_rd(1, R_Q_STATUS, st);
    end while (!st[0] &&
    ++t
    < 500);
    if (st[2] || !st[0]) chk.bad($sformatf("Q_STATUS %08h after the enable", st));
    // The new ring.
    env.host.rx_post(q, NNew);
    env.host.rx_doorbell(q);
    for (int k = 0; k < NNew; k++) send_rx(rx_frame(Mac, NOld + k, "new", FrameLen - 42), 0);
    t0 = g_cycle;
    while (env.sb.pending_rx() > 0 && g_cycle - t0 < longint'(Bound)) begin
      env.host.poll_queue(q, n);
      wait_cycles(20);
    end
    env.host.poll_queue(q, n);
    if (env.sb.pending_rx() > 0)
      chk.bad($sformatf(
              "%0d of %0d frames after the enable not completed in the new ring",
              env.sb.pending_rx(),
              NNew
              ));
    else
      $display(
        "%s: the frames after the enable completed in the new ring in %0d cycles",
        name,
        g_cycle - t0
      );
    // Nothing more: a completion is one too many.
    wait_cycles(Quiet);
    env.host.poll_queue(q, n);
    env.host.reg_wr(1, R_QSEL, 32'h1 << 16);
    env.host.reg_rd(1, R_Q_STATUS, st);
    if (st[2] || !st[0]) chk.bad($sformatf("Q_STATUS %08h at the end, expected enabled", st));
    chk.check_event(env.model.fn[1].n_events, NOld);
    chk.check_fn_err(0);
    chk.check_old();
    $display("%s: %0d function-event MSI(s); %0d request(s) watched against the old buffers", name,
             chk.ev_aw.size(), chk.old.n_watched);
    if (chk.n_bad > 0) $fatal(1, "%s: %0d checks failed", name, chk.n_bad);
    finish();
  endtask
endclass
