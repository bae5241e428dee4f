// ebt_test_tx_error: transmit error handling. Function 1 queue 0: SLVERR on the 64-byte line
// of descriptors 8..11 while 24 one-descriptor packets are fetched in batches (an error in
// the middle of a descriptor batch): packets 0..7 complete and are sent, nothing from index
// 8 on; Q_STATUS reports error, cause descriptor read, index 8. Function 1 queue 1: DECERR on
// the buffer of its last packet (gathered over three buffers): the earlier packets are sent,
// the errored one completes with status 1 (payload read error) and is never sent in part;
// Q_STATUS reports cause payload read. Function 2 queue 0 sends throughout and must be
// untouched. Then FN_STATUS.error, FN_ERR_CAUSE and the function-event MSI are checked, both
// queues are disabled (Q_STATUS.drained), set up again and send cleanly.
class ebt_test_tx_error extends ebt_test_base;
  function new(ebt_env e);
    super.new(e, "tx_error");
  endfunction

  task send_n(ebt_q_state q, int n, int nbuf, string tag, bit expect_ok = 1);
    for (int k = 0; k < n; k++) begin
      ebt_pkt_build b = new();
      byte unsigned pkt[$];
      byte unsigned pay[$];
      ebt_pkg::ebt_tx_desc_t d0;
      b.udp  = 1;
      b.src4 = 32'h0A02_0000 | (32'(q.abs_q) << 8) | 32'(k);
      for (int i = 0; i < 100 + k; i++) pay.push_back(8'(i * 3 + k));
      b.good_l4_csum = 0;
      b.build(pkt, pay, env.rng);
      d0         = '0;
      d0.l4_csum = 1;
      env.host.tx_post(q, pkt, d0, nbuf, $sformatf("%s%0d", tag, k));
    end
  endtask

  // Q_STATUS of function f's TX queue rel.
  task q_status(int f, int rel, output bit [31:0] st);
    env.host.reg_wr(f, R_QSEL, 32'(rel));
    env.host.reg_rd(f, R_Q_STATUS, st);
  endtask

  virtual task run();
    ebt_q_state qa;
    ebt_q_state qb;
    ebt_q_state qc;
    ebt_tx_expect ex;
    bit [31:0] st;
    int t;
    ebt_axi_err_rule rule;
    env.axi.interleave = 1;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 2, 1, 1, stream_of(1));
    env.host.pf_assign(2, 3, 1, 2, 1, stream_of(2));
    env.host.msi_setup(1, 0);
    env.host.msi_setup(1, 15);
    env.host.msi_setup(2, 0);
    env.host.reg_wr(1, R_FN_EVENT_VEC, 32'd15);
    env.host.q_setup(1, 0, 0, 6, 6, 0, 0, 1, 0, qa);
    env.host.q_setup(1, 1, 0, 6, 6, 0, 0, 1, 0, qb);
    env.host.q_setup(2, 0, 0, 6, 6, int'(env.cfg.num_ports) - 1, 0, 1, 0, qc);
    fork
      env.host.poll_loop();
    join_none
    // Queue A: descriptor line 8..11 answers SLVERR.
    rule = new(0, qa.ring_base + 64'd128, qa.ring_base + 64'd192, 2'b10);
    env.axi.add_rule(rule);
    send_n(qa, 24, 1, "descerr");
    // Only packets 0..7 can appear.
    env.sb.withdraw_tx(qa.abs_q, 16, 16);
    // Queue B: four good packets, then one whose buffers answer DECERR.
    send_n(qb, 4, 2, "ok");
    send_n(qb, 1, 3, "payerr");
    ex        = env.sb.last_tx(qb.abs_q);
    ex.status = ebt_pkg::TXS_RD_ERR;
    env.sb.withdraw_tx(qb.abs_q, 1, 0);
    begin
      ebt_chunk_list cl;
      cl   = env.host.tx_chunks[qb.abs_q][$];
      rule = new(0, cl.a[1], cl.a[1] + 64'd2048, 2'b11);
      env.axi.add_rule(rule);
    end
    // Function 2: traffic throughout.
    send_n(qc, 20, 1, "bystander");
    env.host.tx_doorbell(qa);
    env.host.tx_doorbell(qb);
    env.host.tx_doorbell(qc);
    wait_done();
    wait_cycles(2000);
    // Error state of both queues.
    q_status(1, 0, st);
    if (!st[2] || st[15:12] != 4'(ebt_pkg::QERR_DESC_RD) || st[31:16] != 16'd8)
      $fatal(
        1,
        "%s: queue A Q_STATUS %08h, expected error, cause %0d, index 8",
        name,
        st,
        ebt_pkg::QERR_DESC_RD
      );
    q_status(1, 1, st);
    if (!st[2] || st[15:12] != 4'(ebt_pkg::QERR_PAY_RD))
      $fatal(
        1, "%s: queue B Q_STATUS %08h, expected error, cause %0d", name, st, ebt_pkg::QERR_PAY_RD
      );
    $display("%s: queue B stopped at index %0d (its last packet starts at 8)", name, st[31:16]);
    env.host.reg_wr(2, R_QSEL, 32'd0);
    env.host.reg_rd(2, R_Q_STATUS, st);
    if (st[2]) $fatal(1, "%s: function 2's queue is in error (%08h)", name, st);
    env.host.reg_rd(1, R_FN_STATUS, st);
    if (!st[2]) $fatal(1, "%s: FN_STATUS %08h without the error bit", name, st);
    env.host.reg_rd(1, 12'h04C, st);
    if (!st[ebt_pkg::QERR_DESC_RD] || !st[ebt_pkg::QERR_PAY_RD])
      $fatal(
        1,
        "%s: FN_ERR_CAUSE %08h, expected bits %0d and %0d",
        name,
        st,
        ebt_pkg::QERR_DESC_RD,
        ebt_pkg::QERR_PAY_RD
      );
    env.host.reg_rd(2, R_FN_STATUS, st);
    if (st[2]) $fatal(1, "%s: function 2 reports an error", name);
    if (env.host.msi_total(1, 15) == 0) $fatal(1, "%s: no function-event MSI", name);
    // Disable, drain, set up again and send.
    env.axi.rules.delete();
    for (int rel = 0; rel < 2; rel++) begin
      env.host.reg_wr(1, R_QSEL, 32'(rel));
      env.host.reg_wr(1, R_Q_CTRL, 32'h0);
      t = 0;
      do begin
        env.host.reg_rd(1, R_Q_STATUS, st);
        if (++t > 500) $fatal(1, "%s: queue %0d never drained", name, rel);
      end while (!st[1]);
    end
    env.host.poll_on = 0;
    env.host.active.delete();
    env.host.active.push_back(qc);
    env.host.q_setup(1, 0, 0, 6, 6, 0, 0, 1, 0, qa);
    env.host.q_setup(1, 1, 0, 6, 6, 0, 0, 1, 0, qb);
    env.host.poll_on = 1;
    send_n(qa, 6, 2, "again_a");
    send_n(qb, 6, 1, "again_b");
    env.host.tx_doorbell(qa);
    env.host.tx_doorbell(qb);
    wait_done();
    finish();
  endtask
endclass
