// ebt_test_desc_err: an error response in the middle of a descriptor batch, on TX and on RX,
// at each position of an 8-descriptor batch: the TX rounds p = 0 to 7, then the RX rounds.
// A round sets up function 1's TX (or RX) queue afresh and answers the descriptor at ring
// index 8 + p with SLVERR (even p) or DECERR (odd p); 24 one-descriptor packets are posted
// and rung at once (RX: 24 buffers posted). By the host programming model ("Descriptor
// errors") and the architecture (errors: descriptors from beats before the error are kept
// and used), the queue stops at the first descriptor of the failing beat: TX sends exactly
// the packets before it; RX delivers frames into the buffers before it, then shows the
// error. Checked per round: frames and completions against the model, Q_STATUS error, cause
// descriptor read and index, FN_STATUS error, FN_ERR_CAUSE, a new function-event MSI;
// function 2's TX and RX queues carry traffic throughout and never report an error. The
// queue is then disabled (drained) for the next round.
class ebt_test_desc_err extends ebt_test_base;
  int n_by = 0;

  function new(ebt_env e);
    super.new(e, "desc_err");
  endfunction

  // A UDP/IPv4 frame to dmac, the k-th of its tag, of 42 + n payload bytes (n < 0: 40 +
  // (37 k mod 900)).
  function ebt_frame rx_frame(bit [47:0] dmac, int k, string tag, int n = -1);
    ebt_pkt_build b = new();
    byte unsigned d[$];
    byte unsigned pay[$];
    ebt_frame f = new();
    b.dmac = dmac;
    b.udp  = 1;
    b.src4 = 32'h0A05_0000 | 32'(k);
    if (n < 0) n = 40 + (k * 37) % 900;
    for (int i = 0; i < n; i++) pay.push_back(8'(env.rng.next32()));
    b.build(d, pay, env.rng);
    f.data = d;
    f.name = $sformatf("%s%0d", tag, k);
    return f;
  endfunction

  task tx_packets(ebt_q_state q, int n, string tag);
    for (int k = 0; k < n; k++) begin
      ebt_pkt_build b = new();
      byte unsigned pkt[$];
      byte unsigned pay[$];
      ebt_pkg::ebt_tx_desc_t d0;
      b.udp  = 1;
      b.src4 = 32'h0A06_0000 | (32'(q.abs_q) << 8) | 32'(k);
      for (int i = 0; i < 60 + k; i++) pay.push_back(8'(i + k));
      b.build(pkt, pay, env.rng);
      d0 = '0;
      env.host.tx_post(q, pkt, d0, 1, $sformatf("%s%0d", tag, k));
    end
  endtask

  task q_status(int f, bit rx, int rel, output bit [31:0] st);
    env.host.reg_wr(f, R_QSEL, (32'(rx) << 16) | 32'(rel));
    env.host.reg_rd(f, R_Q_STATUS, st);
  endtask

  task disable_q(int f, bit rx, int rel);
    bit [31:0] st;
    int t;
    env.host.reg_wr(f, R_QSEL, (32'(rx) << 16) | 32'(rel));
    env.host.reg_wr(f, R_Q_CTRL, 32'h0);
    t = 0;
    do begin
      env.host.reg_rd(f, R_Q_STATUS, st);
      if (++t > 500) $fatal(1, "%s: queue %0d/%0d of function %0d never drained", name, rx, rel, f);
    end while (!st[1]);
  endtask

  // Q_STATUS of a stopped queue: error, cause descriptor read, index idx (polled: RX shows it
  // once the buffers before the failing index are used).
  task expect_stop(int f, bit rx, int idx, int p);
    bit [31:0] st;
    int t;
    t = 0;
    do begin
      q_status(f, rx, 0, st);
      if (++t > 300) break;
      if (!st[2]) wait_cycles(20);
    end while (!st[2]);
    if (!st[2] || st[15:12] != 4'(ebt_pkg::QERR_DESC_RD) || st[31:16] != 16'(idx))
      $fatal(
        1,
        "%s: round %0d %s queue Q_STATUS %08h, expected error, cause %0d, index %0d",
        name,
        p,
        rx ? "RX" : "TX",
        st,
        ebt_pkg::QERR_DESC_RD,
        idx
      );
  endtask

  // One round: function 1's queue of direction rx, error at descriptor 8 + p.
  task round(bit rx, int p, ebt_q_state bt, ebt_q_state br);
    ebt_q_state q;
    ebt_axi_err_rule rule;
    bit [1:0] resp;
    bit [31:0] st;
    int idx;
    int m_ev;
    int dsz;
    int bb;
    bb   = int'(env.cfg.beat_bytes);
    dsz  = rx ? 8 : 16;
    resp = (p % 2 == 0) ? 2'b10 : 2'b11;
    // First descriptor of the beat that holds descriptor 8 + p.
    idx  = ((8 + p) * dsz / bb) * bb / dsz;
    if (rx) env.host.q_setup(1, 0, 1, 5, 5, 11, 0, 1, 0, q);
    else env.host.q_setup(1, 0, 0, 5, 5, p % int'(env.cfg.num_ports), 0, 1, 0, q);
    rule = new(0, q.ring_base + 64'(dsz * (8 + p)), q.ring_base + 64'(dsz * (9 + p)), resp);
    env.axi.add_rule(rule);
    m_ev = env.host.msi_total(1, 15);
    if (!rx) begin
      // 24 packets; only those before index idx can leave.
      tx_packets(q, 24, $sformatf("r%0d_tx", p));
      env.sb.withdraw_tx(q.abs_q, 24 - idx, 24 - idx);
      env.host.tx_doorbell(q);
    end else begin
      // 24 buffers; idx frames fill the buffers before the failing index.
      env.host.rx_post(q, 24);
      env.host.rx_doorbell(q);
      for (int k = 0; k < idx; k++)
      send_rx(rx_frame(48'h02_00_00_00_00_01, k, $sformatf("r%0d_rx", p)),
              k % 2 % int'(env.cfg.num_ports));
    end
    // Bystander traffic.
    tx_packets(bt, 4, $sformatf("r%0d_%0d_by", rx, p));
    env.host.tx_doorbell(bt);
    for (int k = 0; k < 4; k++) send_rx(rx_frame(48'h02_00_00_00_00_02, n_by++, "by_rx"), 0);
    wait_done(50000);
    expect_stop(1, rx, idx, p);
    begin
      int t;
      t = 0;
      while (env.host.msi_total(
        1, 15
      ) == m_ev) begin
        wait_cycles(20);
        if (++t > 200) $fatal(1, "%s: round %0d: no function-event MSI", name, p);
      end
    end
    env.host.reg_rd(1, R_FN_STATUS, st);
    if (!st[2]) $fatal(1, "%s: round %0d: FN_STATUS %08h without the error bit", name, p, st);
    env.host.reg_rd(1, 12'h04C, st);
    if (!st[ebt_pkg::QERR_DESC_RD])
      $fatal(
        1, "%s: round %0d: FN_ERR_CAUSE %08h without bit %0d", name, p, st, ebt_pkg::QERR_DESC_RD
      );
    env.host.reg_rd(2, R_FN_STATUS, st);
    if (st[2]) $fatal(1, "%s: round %0d: function 2 reports an error (%08h)", name, p, st);
    q_status(2, 0, 0, st);
    if (st[2] || !st[0]) $fatal(1, "%s: function 2's TX queue Q_STATUS %08h", name, st);
    q_status(2, 1, 0, st);
    if (st[2] || !st[0]) $fatal(1, "%s: function 2's RX queue Q_STATUS %08h", name, st);
    $display("%s: %s round %0d (%s at descriptor %0d): stopped at %0d", name, rx ? "RX" : "TX", p,
             (resp == 2'b10) ? "SLVERR" : "DECERR", 8 + p, idx);
    // Next round: the queue disabled and drained; its state leaves the poller.
    env.host.poll_on = 0;
    disable_q(1, rx, 0);
    env.axi.rules.delete();
    env.host.active.delete();
    env.host.active.push_back(bt);
    env.host.active.push_back(br);
    env.host.poll_on = 1;
  endtask

  virtual task run();
    ebt_q_state bt;
    ebt_q_state br;
    int nrounds;
    if (!$value$plusargs("rounds=%d", nrounds)) nrounds = 8;
    // Round p fails descriptor 8 + p of the 24 posted: positions beyond 23 are never fetched.
    if (nrounds < 1 || nrounds > 16)
      $fatal(1, "%s: +rounds=%0d outside 1..16 (error at descriptors 8..23)", name, nrounds);
    env.axi.interleave = 1;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    env.host.pf_assign(2, 2, 1, 2, 1, stream_of(2));
    rx_buffer_split('{1, 2});
    env.host.pf_set_defq(1, 0);
    env.host.pf_set_defq(2, 0);
    env.host.pf_filter_add(48'h02_00_00_00_00_01, 0, 0, 64'h2);
    env.host.pf_filter_add(48'h02_00_00_00_00_02, 0, 0, 64'h4);
    env.host.msi_setup(1, 0);
    env.host.msi_setup(1, 15);
    env.host.msi_setup(2, 0);
    env.host.reg_wr(1, R_FN_EVENT_VEC, 32'd15);
    env.host.q_setup(2, 0, 0, 6, 6, int'(env.cfg.num_ports) - 1, 0, 1, 0, bt);
    env.host.q_setup(2, 0, 1, 6, 6, 11, 0, 1, 0, br);
    env.host.rx_post(br, 1 << br.ring_log2);
    env.host.rx_doorbell(br);
    fork
      env.host.poll_loop();
    join_none
    // Every TX position first, then every RX position.
    for (int rx = 0; rx < 2; rx++) for (int p = 0; p < nrounds; p++) round(rx, p, bt, br);
    finish();
  endtask
endclass
