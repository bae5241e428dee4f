// ebt_test_desc_err_enable: a TX queue enabled again the moment Q_STATUS shows a descriptor
// read error (host interface page, "Descriptor errors" and "Completion entry"; inter-unit
// interfaces page, "Error reports"). The setup of tso_desc_err, seed 1, with writes reaching
// host memory at their responses: Compact, a TCP/IPv4 large send of 12 segments (MSS 536) in
// descriptors 0-2 and a 342-byte packet in descriptor 3, producer 4; Dual, the send at MSS
// 256 (40 segments) behind a 142-byte packet in descriptor 0, the 342-byte packet in
// descriptor 4 (it starts a 64-byte beat), producer 5. The beat of the last descriptor is
// answered SLVERR, once. The driver reads Q_STATUS back to back; when it shows the error it
// clears FN_ERR_CAUSE, writes the queue's registers again with Q_CTRL = 1 (enable from the
// error state), then posts a send of 6 segments in descriptors 0-2 and a 242-byte packet in
// descriptor 3, producer 4. +plain: each send is a 1,442-byte plain packet in 3 buffers.
// Checked against the model: every Q_STATUS read before the error reads the queue enabled
// with cause and index zero; at the read that shows the error (cause 1, the failing index)
// every frame of the packets before that index has been on the wire, their completions
// (status 0, their descriptor counts) are in host memory and the queue's MSI was issued;
// the function-event MSI after those completions' responses; FN_STATUS, FN_ERR_CAUSE,
// FN_ERR_COUNT; no read of an old packet's buffers starts after the enable; the new packets
// sent and completed from ring entry 0 (the ordering monitor checks their MSI), nothing more.
class ebt_test_desc_err_enable extends ebt_test_tso_desc_err;
  ebt_err_show chk;

  function new(ebt_env e);
    super.new(e);
    name = "desc_err_enable";
  endfunction

  // The packet in place of a large send, its flow (or plain packet) numbered id: the send of
  // `pay` bytes at `mss` in three buffers (nseg segments), or with plain a 1,442-byte plain
  // packet in three buffers.
  task post_big(bit plain, int id, int pay, int mss, int nseg, string nm, output ebt_tx_expect e);
    if (plain) begin
      post_plain(id, 1400, nm, 3);
      e = env.sb.last_tx(q.abs_q);
    end else begin
      post_send(pay, mss, nm, e, id);
    end
    if (e.status != int'(ebt_pkg::TXS_OK) || e.frames.size() != (plain ? 1 : nseg))
      $fatal(
        1, "%s: the model gives '%s' status %0d and %0d frames", name, nm, e.status, e.frames.size()
      );
  endtask

  // Consume the queue's completions (the scoreboard checks them) until every kept packet's
  // frames and completion are in, for at most `bound` cycles; n_left: the packets short.
  task wait_kept(longint unsigned bound, output int n_left);
    longint unsigned t0;
    int n;
    t0 = g_cycle;
    forever begin
      env.host.poll_queue(q, n);
      n_left = report(0);
      if (n_left == 0 || g_cycle - t0 > bound) return;
      wait_cycles(20);
    end
  endtask

  virtual task run();
    ebt_tx_expect e;
    ebt_q_state q0;
    ebt_axi_err_rule rule;
    bit [31:0] st;
    bit [63:0] bad_lo;
    bit plain;
    bit dual;
    longint t_err;
    longint unsigned t0;
    longint t_en;
    int mss;
    int bad;
    int idx;
    int nk;
    int n;
    int n_left;
    plain = $test$plusargs("plain");
    dual  = (env.cfg.cfg_sel == 0);
    mss   = dual ? 256 : 536;
    if (!$test$plusargs("max_errors=")) env.sb.max_errors = 20;
    env.axi.commit_at_b   = 1;
    env.host.reuse_chunks = 0;
    setup(0);
    q0  = q;
    chk = new(env, name, q, EvVec);
    if (dual) post_plain(0, 100, "plain_before");
    post_big(plain, 10, dual ? 39 * 256 + 100 : 6427, mss, dual ? 40 : 12, "big", e);
    post_plain(1, 300, "failing");
    bad    = q.prod - 1;
    bad_lo = q.ring_base + 64'(16 * bad);
    rule   = new(0, bad_lo, bad_lo + 64'd16, 2'b10, -1, 1);
    env.axi.add_rule(rule);
    idx = env.model.desc_fail_index(q, 0, bad);
    if (idx != bad) $fatal(1, "%s: descriptor %0d does not start its beat", name, bad);
    env.model.tx_desc_error(q, idx, env.sb);
    kept = env.sb.txc_exp[q.abs_q];
    nk   = kept.size();
    env.host.tx_doorbell(q);
    t0 = g_cycle;
    // The error shows: what the packets before the failing index have left.
    chk.wait_error(longint'(Bound), st, t_err);
    if (t_err < 0) begin
      void'(report(1));
      $fatal(1, "%s: %0d checks failed", name, chk.n_bad);
    end
    env.host.poll_queue(q, n);
    n_left = report(1);
    $display(
      "%s: the error read at cycle %0d, %0d after the doorbell: Q_STATUS %08h, %0d of %0d %s",
      name, t_err, t_err - longint'(t0), st, n, nk, "completions in host memory");
    if (n_left > 0)
      chk.bad($sformatf(
              "at the error read, %0d cycles after the doorbell: %0d of %0d %s (%0d of %0d %s)",
              t_err - longint'(t0),
              n_left,
              nk,
              "packets before the failing index not on the wire whole with their completion",
              chk.n_used(),
              q.prod,
              "old buffers read"
              ));
    chk.check_status(st, int'(ebt_pkg::QERR_DESC_RD), idx);
    chk.check_irq(1, t_err);
    // The enable from the error state, at once.
    chk.check_fn_err(200);
    env.host.reg_wr(1, int'(ebt_regmap_pkg::REG_FN_ERR_CAUSE), 32'h0000_FFFF);
    env.model.fn[1].err_cause = 0;
    env.model.fn[1].err       = 0;
    // What the stop kept and never sent is not waited for (reported above).
    if (n_left > 0) env.sb.abandon_tx(q.abs_q);
    chk.old_buffers(q.prod);
    env.host.q_setup(1, 0, 0, 8, 8, 0, 0, 1, 0, q, q0.ring_base, q0.cq_base);
    t_en = longint'(env.axil.last_wr_cycle);
    chk.enabled(t_en);
    env.host.reg_rd(1, R_Q_STATUS, st);
    if (st[2] || !st[0]) chk.bad($sformatf("Q_STATUS %08h after the enable", st));
    // The new packets, from ring index 0.
    post_big(plain, 12, 5 * mss + mss / 2, mss, 6, "big_new", e);
    post_plain(13, 200, "after_new");
    kept = env.sb.txc_exp[q.abs_q];
    env.host.tx_doorbell(q);
    t0 = g_cycle;
    wait_kept(longint'(Bound), n_left);
    if (n_left > 0) begin
      void'(report(1));
      chk.bad(
        $sformatf(
        "%0d of %0d packets posted after the enable not sent and completed", n_left, kept.size()));
    end else begin
      $display("%s: the packets posted after the enable sent and completed in %0d cycles", name,
               g_cycle - t0);
    end
    // Nothing more: a frame is the scoreboard's, a completion is one too many.
    wait_cycles(Quiet);
    env.host.poll_queue(q, n);
    env.host.reg_wr(1, R_QSEL, 32'd0);
    env.host.reg_rd(1, R_Q_STATUS, st);
    if (st[2] || !st[0]) chk.bad($sformatf("Q_STATUS %08h at the end, expected enabled", st));
    chk.check_event(env.model.fn[1].n_events, nk);
    chk.check_fn_err(0);
    chk.check_old();
    $display("%s: %0d function-event MSI(s); %0d request(s) watched against the old buffers", name,
             chk.ev_aw.size(), chk.old.n_watched);
    if (chk.n_bad > 0) $fatal(1, "%s: %0d checks failed", name, chk.n_bad);
    finish();
  endtask
endclass
