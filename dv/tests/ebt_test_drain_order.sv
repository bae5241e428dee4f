// ebt_test_drain_order: queue disables while the completion engine's writes are held by
// another function's late write responses (host interface, "Queue setup sequence", step 5:
// disable, then poll Q_STATUS.drained; TX completion: a job flushed by a queue disable has no
// completion; RX completion: no frame is dropped with a completion other than the no-buffer
// one, every other RX drop is counted; completion engine page, "Drain"). Once Q_STATUS reads
// drained, every packet of the queue that went out on the wire has its completion in the
// ring and every packet without a completion sent nothing; every frame delivered to the RX
// queue has its completion (its bytes in the buffers it names) or is counted in the queue's
// RX drops, and the queue's RX packet count equals the completions written.
// Function 2 holds the completion engine: the write responses of its completion rings are
// withheld, and its traffic (RX frames to its own queue in TX rounds, TX packets of its own
// queues in RX rounds, from its own source of the engine) goes on until the engine's
// outstanding writes, combining lines and input stage are full. Then function 1 sends four
// packets on its TX queue (TX rounds) or one frame to its RX queue (RX rounds), their data
// written and answered at once; the test waits until they have left the wire or been written,
// writes Q_CTRL 0, waits 2,000 cycles, releases function 2's responses and polls Q_STATUS.
// The completion rings are read by the test itself after drained (and 3,000 cycles for
// frames still on their way to the MAC). The case is the round in which, at the disable,
// some sent packet or written frame had no completion yet; the test fails if no round of
// each kind met it. Reset rounds: see flr_round. +rounds=N (default 6: TX, RX and reset
// rounds in turn).
class ebt_test_drain_order extends ebt_test_isol;
  localparam int FA = 1;  // the function whose queues are disabled
  localparam int FB = 2;  // the function whose completion writes are held
  localparam int DRAIN_BOUND = 40000;
  int n_bad = 0;
  int n_tx_sent = 0;
  int n_tx_flushed = 0;
  int n_rx_done = 0;
  int n_rx_dropped = 0;
  int n_tx_met = 0;  // TX rounds with a sent packet not yet completed at the disable
  int n_rx_met = 0;  // RX rounds with a delivered frame not yet completed at the disable
  int n_flr_met = 0;  // reset rounds with the function's completion unwritten at the request
  int n_hold = 0;  // holder traffic sent
  bit released = 0;  // function 2's responses released in a reset round
  ebt_q_state qb_rx;  // function 2's RX queue
  ebt_q_state qb_tx[$];  // function 2's TX queues

  function new(ebt_env e);
    super.new(e, "drain_order");
  endfunction

  function bit [47:0] mac_of(int f);
    return 48'h02_00_00_00_00_00 | 48'(f);
  endfunction

  // Completion entries written to q's ring since its setup, in ring order.
  function void read_cmpl(ebt_q_state q, ref bit [127:0] got[$]);
    got = {};
    for (int i = 0; i < (1 << q.cq_log2); i++) begin
      bit [127:0] e;
      e = env.mem.rd128(q.cq_base + 64'(16 * i));
      if (e[127] != 1'b1) break;
      got.push_back(e);
    end
  endfunction

  // Frames of x not yet seen on the wire (still among the tolerated frames of its queue).
  function int unseen(ebt_tx_expect x, int abs_q);
    ebt_frame tl[$];
    int left;
    left = 0;
    if (env.sb.tolerated.exists(abs_q)) tl = env.sb.tolerated[abs_q];
    for (int k = 0; k < x.frames.size(); k++)
    for (int i = 0; i < tl.size(); i++) if (tl[i] == x.frames[k]) left++;
    return left;
  endfunction

  // The bytes an RX completion names: its buffers, from desc_idx on, up to its length.
  function void rx_bytes(ebt_q_state q, ebt_pkg::ebt_rx_cmpl_t c, ref byte unsigned data[$]);
    int left;
    int bsz;
    bsz  = 1 << q.buf_log2;
    left = int'(c.length);
    data = {};
    for (int i = 0; i < int'(c.buf_count); i++) begin
      bit [63:0] b;
      int n;
      byte unsigned part[$];
      b = env.mem.rd_le(q.ring_base + 64'(8 * ((int'(c.desc_idx) + i) & ((1 << q.ring_log2) - 1))),
                        8);
      b[5:0] = 0;
      n = (left > bsz) ? bsz : left;
      if (n > 0) begin
        env.mem.rd_bytes(b, n, part);
        foreach (part[k]) data.push_back(part[k]);
      end
      left -= n;
    end
  endfunction

  task q_counts(ebt_q_state q, output longint unsigned pkts, output longint unsigned drops);
    env.host.reg_wr(q.func, R_STATS_QSEL, 32'(q.rel));
    rd64(q.func, R_STATS_Q_RX_PKTS, pkts);
    rd64(q.func, R_STATS_Q_RX_DROPS, drops);
  endtask

  // Withhold the write responses of function 2's completion rings.
  function void hold_on();
    if (qb_rx != null)
      env.axi.add_wr_withhold(qb_rx.cq_base, qb_rx.cq_base + 64'(16 << qb_rx.cq_log2));
    foreach (qb_tx[i])
    env.axi.add_wr_withhold(qb_tx[i].cq_base, qb_tx[i].cq_base + 64'(16 << qb_tx[i].cq_log2));
  endfunction

  // Function 2's traffic: n RX frames of 64 bytes (rx) or n TX packets of 60 bytes, from
  // its own source of the completion engine, its completion writes withheld. The RX queue is
  // set up again with new rings each time (its completions are not read, so the consumed
  // part of the old ring is not known); the TX queues are reused once every earlier packet
  // of them has left the wire.
  task hold_traffic(bit rx, int n);
    if (rx) begin
      if (qb_rx != null) begin
        env.host.reg_wr(FB, R_QSEL, (32'(1) << 16) | 32'(qb_rx.rel));
        env.host.reg_wr(FB, R_Q_CTRL, 32'h0);
        disable_and_drain(qb_rx, "function 2's RX queue");
      end
      env.host.q_setup(FB, 0, 1, 10, 12, 8, 0, 255, 0, qb_rx);
      qb_rx.enabled = 0;
      env.host.rx_post(qb_rx, env.host.rx_space(qb_rx) - 1);
      env.host.rx_doorbell(qb_rx);
      hold_on();
      for (int k = 0; k < n; k++) begin
        ebt_frame fr;
        fr      = mk(mac_of(FB), 64, 32'h0B00_0000 | 32'(n_hold++));
        fr.port = k % int'(env.cfg.num_ports);
        env.mac_rx[k%int'(env.cfg.num_ports)].send(fr);
      end
    end else begin
      longint unsigned t0;
      t0 = g_cycle;
      foreach (qb_tx[i])
      while (env.sb.tolerated.exists(
        qb_tx[i].abs_q
      ) && env.sb.tolerated[qb_tx[i].abs_q].size() > 0) begin
        wait_cycles(50);
        if (g_cycle - t0 > 100000) $fatal(1, "%s: function 2's packets never left", name);
      end
      foreach (qb_tx[i]) qb_tx[i].desc_cons = qb_tx[i].prod;
      hold_on();
      for (int k = 0; k < n; k++) begin
        ebt_q_state q;
        q = qb_tx[k%qb_tx.size()];
        tx_one(q, 18, 32'h0C00_0000 | 32'(n_hold++), 1, $sformatf("hold%0d", n_hold));
      end
      foreach (qb_tx[i]) begin
        // Their frames may go out or not: nothing of function 2 is judged here.
        env.sb.abandon_tx(qb_tx[i].abs_q);
        env.host.tx_doorbell(qb_tx[i]);
      end
    end
  endtask

  // Wait until function 2's completion writes have stopped (the engine's outstanding writes
  // are full), then a while longer for its lines and input stage to fill.
  task wait_held(int settle);
    int last;
    int t;
    longint unsigned t0;
    last = -1;
    t    = 0;
    t0   = g_cycle;
    forever begin
      int n;
      n = int'(env.axi.withheld_writes());
      if (n > 0 && n == last) t++;
      else t = 0;
      last = n;
      if (t >= 30) break;
      wait_cycles(20);
      if (g_cycle - t0 > 40000) $fatal(1, "%s: function 2's completion writes never started", name);
    end
    wait_cycles(settle);
    $display("%s: [%0d] %0d completion writes of function 2 withheld", name, g_cycle,
             env.axi.withheld_writes());
  endtask

  task disable_and_drain(ebt_q_state q, string what);
    bit [31:0] st;
    longint unsigned t0;
    t0 = g_cycle;
    forever begin
      env.host.reg_wr(q.func, R_QSEL, (32'(q.rx) << 16) | 32'(q.rel));
      env.host.reg_rd(q.func, R_Q_STATUS, st);
      if (st[1]) break;
      if (g_cycle - t0 > DRAIN_BOUND)
        $fatal(1, "%s: %s never drained (Q_STATUS %08h)", name, what, st);
      wait_cycles(16);
    end
    $display("%s: [%0d] %s drained", name, g_cycle, what);
  endtask

  task tx_round(int r);
    ebt_q_state q;
    ebt_tx_expect xs[$];
    bit [127:0] got[$];
    bit done[int];
    int sent0;
    int cmpl0;
    longint unsigned t0;
    env.host.q_setup(FA, 0, 0, 6, 6, 0, 0, 255, 0, q);
    q.enabled = 0;  // the test reads this queue's completions itself
    hold_traffic(1, hold_frames());
    wait_held(hold_settle());
    for (int k = 0; k < 4; k++) begin
      tx_one(q, int'(env.rng.range(100, 700)), 32'h0A00_0000 | 32'(16 * r + k), 1, $sformatf(
             "r%0d_pkt%0d", r, k));
      xs.push_back(env.sb.last_tx(q.abs_q));
    end
    // From here on the packets may be sent or flushed: the test judges them below.
    env.sb.abandon_tx(q.abs_q);
    env.host.tx_doorbell(q);
    // Until every packet has left the wire, or nothing has moved for 2,000 cycles.
    t0 = g_cycle;
    forever begin
      int left;
      left = 0;
      foreach (xs[k]) left += unseen(xs[k], q.abs_q);
      if (left == 0 || g_cycle - t0 > 2000) break;
      wait_cycles(20);
    end
    sent0 = 0;
    foreach (xs[k]) if (unseen(xs[k], q.abs_q) == 0) sent0++;
    read_cmpl(q, got);
    cmpl0 = got.size();
    $display("%s: [%0d] TX round %0d: %0d of 4 packets sent, %0d completions, at the disable",
             name, g_cycle, r, sent0, cmpl0);
    if (sent0 > cmpl0) n_tx_met++;
    env.host.reg_wr(FA, R_QSEL, 32'(q.rel));
    env.host.reg_wr(FA, R_Q_CTRL, 32'h0);
    wait_cycles(2000);
    env.axi.release_writes();
    disable_and_drain(q, $sformatf("TX queue %0d of function %0d", q.rel, FA));
    wait_cycles(3000);
    read_cmpl(q, got);
    foreach (got[i]) begin
      ebt_pkg::ebt_tx_cmpl_t c;
      int k;
      c = got[i];
      k = -1;
      foreach (xs[j]) if (xs[j].desc_idx == int'(c.desc_idx)) k = j;
      if (k < 0 || done.exists(k)) begin
        n_bad++;
        $display("%s: ERROR: TX round %0d: completion idx %0d count %0d status %0d %s", name, r,
                 c.desc_idx, c.desc_count, c.status, "matches no packet of the round, or twice");
        continue;
      end
      done[k] = 1;
      if (int'(c.status) != xs[k].status || int'(c.desc_count) != xs[k].desc_count || unseen(
          xs[k], q.abs_q
        ) != 0) begin
        n_bad++;
        $display("%s: ERROR: TX round %0d: packet %0d completed with status %0d count %0d%s", name,
                 r, k, c.status, c.desc_count, (unseen(xs[k], q.abs_q
                 ) == 0) ? "" : ", not sent whole");
      end else begin
        n_tx_sent++;
      end
    end
    foreach (xs[k]) begin
      if (done.exists(k)) continue;
      if (unseen(xs[k], q.abs_q) != xs[k].frames.size()) begin
        n_bad++;
        $display("%s: ERROR: TX round %0d: packet %0d (idx %0d) sent without a completion", name,
                 r, k, xs[k].desc_idx);
      end else begin
        n_tx_flushed++;
      end
    end
    $display("%s: [%0d] TX round %0d: %0d completions after drained", name, g_cycle, r, got.size());
    // A flushed packet must not appear later: its frames are no longer tolerated.
    env.sb.tolerated[q.abs_q]    = {};
    env.sb.tol_deadline[q.abs_q] = longint'(g_cycle);
  endtask

  task rx_round(int r);
    ebt_q_state q;
    ebt_rx_expect xs[$];
    bit [127:0] got[$];
    longint unsigned pk0;
    longint unsigned dr0;
    longint unsigned pk1;
    longint unsigned dr1;
    int done0;
    ebt_frame fr;
    env.host.q_setup(FA, 0, 1, 6, 6, 11, 0, 255, 0, q);
    q.enabled = 0;  // the test reads this queue's completions itself
    env.host.rx_post(q, 32);
    env.host.rx_doorbell(q);
    q_counts(q, pk0, dr0);
    hold_traffic(0, hold_frames());
    wait_held(hold_settle());
    // One frame: a frame behind it in the writer would hold the disable's acknowledgement.
    fr      = mk(mac_of(FA), int'(env.rng.range(80, 1400)), 32'h0D00_0000 | 32'(r));
    fr.port = 0;
    env.model.predict_rx(fr, xs);
    if (xs.size() != 1 || xs[0].abs_q != q.abs_q)
      $fatal(
        1, "%s: the model delivers the frame %0d times, not once to the queue", name, xs.size()
      );
    env.mac_rx[0].send(fr);
    while (!env.mac_rx[0].idle()) wait_cycles(10);
    wait_cycles(1500);
    read_cmpl(q, got);
    done0 = got.size();
    $display("%s: [%0d] RX round %0d: %0d completions of 1 frame at the disable", name, g_cycle, r,
             done0);
    if (done0 == 0) n_rx_met++;
    env.host.reg_wr(FA, R_QSEL, (32'(1) << 16) | 32'(q.rel));
    env.host.reg_wr(FA, R_Q_CTRL, 32'h0);
    wait_cycles(2000);
    env.axi.release_writes();
    disable_and_drain(q, $sformatf("RX queue %0d of function %0d", q.rel, FA));
    wait_cycles(1000);
    read_cmpl(q, got);
    q_counts(q, pk1, dr1);
    $display("%s: [%0d] RX round %0d: %0d completions, RX packets +%0d, RX drops +%0d", name,
             g_cycle, r, got.size(), pk1 - pk0, dr1 - dr0);
    if (got.size() > 1) begin
      n_bad++;
      $display("%s: ERROR: RX round %0d: %0d completions for one frame", name, r, got.size());
    end
    if (got.size() == 1) begin
      ebt_pkg::ebt_rx_cmpl_t c;
      byte unsigned data[$];
      c = got[0];
      rx_bytes(q, c, data);
      if (int'(c.length) != xs[0].length || !ebt_scoreboard::same(data, xs[0].data)) begin
        n_bad++;
        $display("%s: ERROR: RX round %0d: completion length %0d (expected %0d)%s", name, r,
                 c.length, xs[0].length, ebt_scoreboard::same(data, xs[0].data
                 ) ? "" : ", buffer bytes differ");
      end else begin
        n_rx_done++;
      end
    end
    if (longint'(got.size()) + (dr1 - dr0) != 1) begin
      n_bad++;
      $display("%s: ERROR: RX round %0d: %0d completions and %0d counted drops for one frame",
               name, r, got.size(), dr1 - dr0);
    end else if (got.size() == 0) begin
      n_rx_dropped++;
    end
    if (pk1 - pk0 != longint'(got.size())) begin
      n_bad++;
      $display("%s: ERROR: RX round %0d: RX packets counted +%0d, completions written %0d", name,
               r, pk1 - pk0, got.size());
    end
  endtask

  // A reset of function 1 with a completion request of its own waiting in the port's
  // completion FIFO behind one of function 2's: function 2's RX frames fill the engine, then
  // function 2 sends one packet on port 0 and function 1 one whose payload read is answered
  // with DECERR (status 1, a TX error counted when the engine takes its request). The PF
  // resets function 1 1,500 cycles later; function 2's responses are released 2,000 cycles
  // after the request. After done no completion of the old incarnation may be written and
  // no event of it counted: the function's TX error count reads 0 (host interface,
  // "Function-level reset": its completions are discarded, its counters cleared).
  task flr_round(int r);
    ebt_q_state q;
    bit [127:0] got[$];
    bit [63:0] lo;
    bit [63:0] hi;
    bit [31:0] flr[$];
    longint unsigned at[$];
    longint unsigned errs;
    int n_done;
    ebt_axi_err_rule rule;
    env.host.q_setup(FA, 0, 0, 6, 6, 0, 0, 255, 0, q);
    q.enabled = 0;
    hold_traffic(1, hold_frames());
    wait_held(hold_settle());
    tx_one(qb_tx[0], 18, 32'h0E00_0000 | 32'(n_hold++), 1, $sformatf("hold%0d", n_hold));
    env.sb.abandon_tx(qb_tx[0].abs_q);
    env.host.tx_doorbell(qb_tx[0]);
    wait_cycles(300);
    lo = env.host.next_free[FA];
    tx_one(q, int'(env.rng.range(100, 700)), 32'h0F00_0000 | 32'(r), 1, $sformatf("r%0d_err", r));
    hi   = env.host.next_free[FA];
    rule = new(0, lo, hi, 2'b11, -1, 1);
    env.axi.add_rule(rule);
    env.sb.abandon_tx(q.abs_q);
    env.host.tx_doorbell(q);
    wait_cycles(1500);
    read_cmpl(q, got);
    $display("%s: [%0d] reset round %0d: %0d completions of function 1 at the request, %0d %s",
             name, g_cycle, r, got.size(), rule.hits, "payload reads answered with DECERR");
    if (got.size() == 0 && rule.hits == 1) n_flr_met++;
    flr_request(FA, 0);
    released = 0;
    fork
      begin
        wait_cycles(2000);
        env.axi.release_writes();
        released = 1;
      end
    join_none
    flr_watch('{FA}, 200000, flr, at);
    read_cmpl(q, got);
    n_done = got.size();
    wait (released);
    wait_cycles(3000);
    read_cmpl(q, got);
    rd64(FA, int'(ebt_regmap_pkg::REG_STATS_FN_TX_ERRORS_LO), errs);
    $display("%s: [%0d] reset round %0d: done at %0d (FN_FLR %08h), %0d completions %s %0d", name,
             g_cycle, r, at[0], flr[0], n_done, "then, now", got.size());
    $display("%s: reset round %0d: TX errors counted since done: %0d", name, r, errs);
    if (got.size() != n_done) begin
      n_bad++;
      $display("%s: ERROR: reset round %0d: %0d completions written to the old ring after done",
               name, r, got.size() - n_done);
    end
    if (errs != 0) begin
      n_bad++;
      $display("%s: ERROR: reset round %0d: %0d TX errors of the old incarnation counted %s", name,
               r, errs, "after done");
    end
    env.sb.tolerated[q.abs_q]    = {};
    env.sb.tol_deadline[q.abs_q] = longint'(g_cycle);
  endtask

  // Holder traffic per round: enough completions to fill the engine's outstanding writes,
  // its combining lines and its input stage (Dual: 128 writes and 64 lines; Compact: 4 and
  // 4), the rest waiting at function 2's own source.
  function int hold_frames();
    return (env.cfg.num_ports > 1) ? 1000 : 64;
  endfunction

  function int hold_settle();
    return (env.cfg.num_ports > 1) ? 2500 : 1000;
  endfunction

  virtual task run();
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
    env.axi.set_fixed_latency(20, 40);
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(FA, 1, 1, 1, 1, stream_of(FA));
    env.host.pf_assign(FB, 2, 2, 2, 1, stream_of(FB));
    rx_buffer_split('{FA, FB});
    env.host.pf_set_defq(FA, 0);
    env.host.pf_set_defq(FB, 0);
    env.host.pf_filter_add(mac_of(FA), 0, 0, 64'(1) << FA);
    env.host.pf_filter_add(mac_of(FB), 0, 0, 64'(1) << FB);
    env.host.msi_setup(FA, 0, 1);
    env.host.msi_setup(FB, 0, 1);
    // Function 2's queues: large rings, never read by the test (their completions are
    // written once released and not judged); no interrupts. Its RX queue is set up by its
    // first use.
    for (int i = 0; i < 2; i++) begin
      ebt_q_state q;
      env.host.q_setup(FB, i, 0, 10, 12, 0, 0, 255, 0, q);
      q.enabled = 0;
      qb_tx.push_back(q);
    end
    cnt_inexact(FA);
    cnt_inexact(FB);
    for (int r = 0; r < rounds; r++) begin
      if (r % 3 == 0) tx_round(r);
      else if (r % 3 == 1) rx_round(r);
      else flr_round(r);
      // Function 2's traffic ends before the next round.
      while (!env.mac_rx[0].idle() || (env.cfg.num_ports > 1 && !env.mac_rx[1].idle()))
      wait_cycles(20);
      wait_cycles(4000);
    end
    $display("%s: TX: %0d packets sent and completed, %0d flushed; RX: %0d frames %s %0d %s", name,
             n_tx_sent, n_tx_flushed, n_rx_done, "completed,", n_rx_dropped, "counted as dropped");
    $display("%s: case met in %0d TX, %0d RX and %0d reset rounds", name, n_tx_met, n_rx_met,
             n_flr_met);
    if (n_bad > 0) $fatal(1, "%s: %0d packets or frames broke the drain rules", name, n_bad);
    if (n_tx_met == 0 || n_rx_met == 0 || n_flr_met == 0)
      $fatal(
        1,
        "%s: case not met (TX %0d, RX %0d, reset %0d rounds)",
        name,
        n_tx_met,
        n_rx_met,
        n_flr_met
      );
    finish();
  endtask
endclass
