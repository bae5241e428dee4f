// ebt_test_drain_stale: an RX queue disable whose drain overlaps another function's reset
// and re-enable (host interface, "Queue setup sequence", step 5: disable, then poll
// Q_STATUS.drained; inter-unit interfaces page, QOP_DISABLE: rxdma acknowledges once every
// frame selected before the disable has retired; architecture, "Isolation": late data never
// reaches a reused queue). Each try: function 1's RX queue gets frames of 1,518 bytes into
// 256-byte buffers (six writes each), as many as fill the configuration's RX payload writes
// outstanding but for a few (Dual 20 or 21, Compact none or one), then one more of 1,300 to
// 1,518 bytes, whose writes find too few free: its later writes wait for earlier responses,
// which the memory holds back for a random 800 to 4,000 cycles (Dual 2,500 to 9,000) on
// function 1's stream. Once that frame has begun to write, the test disables the queue
// (Q_CTRL 0) and sends a frame to function 2's queue, in either order and a random 0 to 300
// cycles apart; 0 to 600 cycles later the PF resets function 2, which then sets its queue up
// again with new rings and receives one new frame. Meanwhile the test polls function 1's
// Q_STATUS. The memory commits a write at its response, and the test logs every write into
// the old round's buffers and completion ring: no such write may be accepted or answered
// after the read that returned drained. Function 2's new queue must get exactly its new
// frame (length and bytes). The tries meet the race when function 2's frame is selected
// after the disable and dropped as stale (its queue enabled again with a new epoch) while
// the drain still counts function 1's frames; a probe of the testbench top counts those
// tries. The test fails if no try met it. +tries=N (default 12).
class ebt_test_drain_stale extends ebt_test_isol;
  localparam int FA = 1;  // the function whose queue is disabled
  localparam int FB = 2;  // the function reset while the drain runs
  localparam int DRAIN_BOUND = 200000;
  localparam int BUF_LOG2 = 8;
  localparam int PIECES = 6;  // writes of a frame of 1,281 to 1,536 bytes in 256-byte buffers
  ebt_drain_wr_log wlog;
  ebt_q_state qb;  // function 2's RX queue (set up again after each reset)
  int n_met = 0;  // tries that met the race
  int n_bad = 0;  // tries with a write of the old round after drained
  int n_b_bad = 0;  // tries in which function 2's new queue got other than its new frame
  int n_tag = 0;

  function new(ebt_env e);
    super.new(e, "drain_stale");
    wlog = new();
    env.axi.add_listener(wlog);
  endfunction

  function bit [47:0] mac_of(int f);
    return 48'h02_00_00_00_00_00 | 48'(f);
  endfunction

  // Function 2's queue with new rings and 16 buffers posted; its new ring and buffers are
  // logged by the test (window "b_new") when asked.
  task setup_b(bit log_new);
    bit [63:0] lo;
    env.host.q_setup(FB, 0, 1, 6, 6, BUF_LOG2, 0, 255, 0, qb);
    qb.enabled = 0;  // the test reads this queue's completions itself
    lo         = env.host.next_free[FB];
    env.host.rx_post(qb, 16);
    env.host.rx_doorbell(qb);
    if (log_new) begin
      wlog.add_window(lo, env.host.next_free[FB], "b_new");
      wlog.add_window(qb.cq_base, qb.cq_base + 64'(16 << qb.cq_log2), "b_new");
    end
  endtask

  function void send(int f, int len, int port, ref ebt_frame fr);
    fr      = mk(mac_of(f), len, 32'h5A00_0000 | 32'(n_tag++));
    fr.port = port;
    env.mac_rx[port].send(fr);
  endfunction

  task wait_aw(string what, int n, longint unsigned limit, string why);
    longint unsigned t0;
    int got;
    t0 = g_cycle;
    forever begin
      got = wlog.n_aw(what);
      if (got >= n) break;
      if (g_cycle - t0 > limit)
        $fatal(1, "%s: %s: %0d of %0d writes seen after %0d cycles", name, why, got, n, limit);
      wait_cycles(4);
    end
  endtask

  task poll_drained(ebt_q_state q, longint unsigned t0, output longint unsigned t_seen);
    bit [31:0] st;
    env.host.reg_wr(q.func, R_QSEL, (32'(1) << 16) | 32'(q.rel));
    forever begin
      env.host.reg_rd(q.func, R_Q_STATUS, st);
      if (st[1]) break;
      if (g_cycle - t0 > DRAIN_BOUND)
        $fatal(1, "%s: RX queue of function %0d never drained (Q_STATUS %08h)", name, q.func, st);
      wait_cycles(16);
    end
    t_seen = g_cycle;
  endtask

  // Function 2: reset by the PF, then its queue set up again and one new frame sent to it.
  task reset_b(int lag, output ebt_frame fr_new);
    bit [31:0] flr[$];
    longint unsigned at[$];
    wait_cycles(lag);
    flr_request(FB, 0);
    flr_watch('{FB}, 100000, flr, at);
    if (flr[0][FLR_TIMEOUT]) $fatal(1, "%s: reset of function %0d timed out", name, FB);
    cnt_inexact(FB);
    flr_model(FB);
    setup_b(1);
    send(FB, int'(env.rng.range(64, 250)), 0, fr_new);
  endtask

  // Function 2's new ring must hold exactly one completion, of its new frame.
  task check_b_new(int r, ebt_frame fr_new);
    bit [127:0] e;
    ebt_pkg::ebt_rx_cmpl_t c;
    byte unsigned data[$];
    bit [63:0] b;
    bit same;
    longint unsigned t0;
    t0 = g_cycle;
    forever begin
      e = env.mem.rd128(qb.cq_base);
      if (e[127]) break;
      if (g_cycle - t0 > 20000) break;
      wait_cycles(20);
    end
    c = e;
    if (!e[127]) begin
      n_b_bad++;
      $display("%s: ERROR: try %0d: function 2's new frame has no completion", name, r);
      return;
    end
    b      = env.mem.rd_le(qb.ring_base + 64'(8 * int'(c.desc_idx)), 8);
    b[5:0] = 0;
    env.mem.rd_bytes(b, int'(c.length), data);
    e    = env.mem.rd128(qb.cq_base + 64'd16);
    same = ebt_scoreboard::same(data, fr_new.data);
    if (c.desc_idx != 0 || int'(c.length) != fr_new.data.size() || c.buf_count != 1 || !same ||
        e[127]) begin
      n_b_bad++;
      $display("%s: ERROR: try %0d: function 2's new ring: length %0d (sent %0d), %0d buffers, %s",
               name, r, c.length, fr_new.data.size(), c.buf_count,
               e[127] ? "a second completion" : "bytes differ or not at index 0");
    end
  endtask

  task try_one(int r);
    ebt_q_state qa;
    ebt_frame fr;
    ebt_frame fr_new;
    bit [63:0] lo;
    int outst;
    int k;
    int lat;
    int la;
    int d_b;
    int d_f;
    bit b_first;
    longint unsigned skip0;
    longint unsigned t_dis;
    longint unsigned t_seen;
    longint unsigned t0;
    int quiet;
    int late_aw;
    int late_b;
    longint margin;  // the old round's last response, in cycles after the drained read
    bit met;
    outst = int'(ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(env.cfg.cfg_sel)).rx_wr_outst);
    // Frames that fill the writes outstanding but for a few: Dual 21 (2 left, fewer than the
    // last frame's six) or 20 (8 left: the last frame has all its slots); Compact none (4
    // left) or one (the first frame itself waits for its own responses).
    if (outst >= 2 * PIECES) k = outst / PIECES - (env.rng.chance(25) ? 1 : 0);
    else k = env.rng.chance(25) ? 1 : 0;
    lat = (outst >= 2 * PIECES) ? int'(env.rng.range(2500, 9000)) : int'(env.rng.range(800, 4000));
    la = int'(env.rng.range(1300, 1518));
    b_first = env.rng.chance(25);
    d_b = int'(env.rng.range(0, 300));
    d_f = int'(env.rng.range(0, 600));
    wlog.clear();
    env.host.q_setup(FA, 0, 1, 8, 6, BUF_LOG2, 0, 255, 0, qa);
    qa.enabled = 0;  // the test reads this queue's memory itself
    lo         = env.host.next_free[FA];
    env.host.rx_post(qa, PIECES * (k + 1) + 8);
    env.host.rx_doorbell(qa);
    wlog.add_window(lo, env.host.next_free[FA], "a_old");
    wlog.add_window(qa.cq_base, qa.cq_base + 64'(16 << qa.cq_log2), "a_old");
    env.axi.wr_hold[stream_of(FA)] = lat;
    skip0                          = g_skip_late;
    for (int i = 0; i < k; i++) send(FA, 1518, i % int'(env.cfg.num_ports), fr);
    wait_aw("a_old", PIECES * k, 40000, "function 1's first frames");
    send(FA, la, 0, fr);
    wait_aw("a_old", PIECES * k + 1, 40000, "function 1's last frame");
    $display("%s: [%0d] try %0d: %0d + 1 frames of function 1, writes held %0d cycles, %0d %s",
             name, g_cycle, r, k, lat, wlog.n_aw("a_old") - PIECES * k,
             "writes of the last frame so far");
    if (b_first) begin
      send(FB, int'(env.rng.range(64, 250)), 0, fr);
      wait_cycles(d_b);
    end
    env.host.reg_wr(FA, R_QSEL, (32'(1) << 16) | 32'(qa.rel));
    env.host.reg_wr(FA, R_Q_CTRL, 32'h0);
    t_dis = g_cycle;
    fork
      poll_drained(qa, t_dis, t_seen);
      begin
        if (!b_first) begin
          wait_cycles(d_b);
          send(FB, int'(env.rng.range(64, 250)), 0, fr);
        end
        reset_b(d_f, fr_new);
      end
    join
    // Every write of the old round answered, and none for 300 cycles.
    t0    = g_cycle;
    quiet = 0;
    while (quiet < 300) begin
      wait_cycles(10);
      if (env.axi.writes_of(stream_of(FA)) == 0 && wlog.n_b("a_old") == wlog.n_aw("a_old"))
        quiet += 10;
      else quiet = 0;
      if (g_cycle - t0 > 4 * lat + 40000)
        $fatal(
          1,
          "%s: function 1's old writes still unanswered %0d cycles after drained",
          name,
          g_cycle - t0
        );
    end
    check_b_new(r, fr_new);
    late_aw = wlog.aw_after("a_old", t_seen);
    late_b  = wlog.b_after("a_old", t_seen);
    margin  = wlog.last_b("a_old") - longint'(t_seen);
    met     = (g_skip_late != skip0);
    if (met) n_met++;
    $display("%s: [%0d] try %0d: %s, function 2's frame %s the disable (%0d cycles), reset %0d %s",
             name, g_cycle, r, met ? "race met" : "race not met", b_first ? "before" : "after",
             d_b, d_f, "cycles later");
    $display("%s: try %0d: drained read %0d cycles after the disable; %0d writes of the old %s %0d",
             name, r, t_seen - t_dis, wlog.n_aw("a_old"), "round, last answered at", margin);
    if (late_aw > 0 || late_b > 0) begin
      n_bad++;
      $display("%s: ERROR: try %0d: %0d writes of the old round accepted and %0d answered %s",
               name, r, late_aw, late_b, "(reaching memory) after Q_STATUS read drained");
    end
    $display("%s: try %0d: %0d writes into function 2's new ring and buffers", name, r, wlog.n_aw(
             "b_new"));
  endtask

  virtual task run();
    int tries;
    if (!$value$plusargs("tries=%d", tries)) tries = 12;
    g_skip_tap_on = 1;
    env.axi.set_fixed_latency(20, 20);
    env.axi.commit_at_b = 1;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(FA, 1, 1, 1, 1, stream_of(FA));
    env.host.pf_assign(FB, 2, 1, 2, 1, stream_of(FB));
    rx_buffer_split('{FA, FB});
    env.host.pf_set_defq(FA, 0);
    env.host.pf_set_defq(FB, 0);
    env.host.pf_filter_add(mac_of(FA), 0, 0, 64'(1) << FA);
    env.host.pf_filter_add(mac_of(FB), 0, 0, 64'(1) << FB);
    env.host.msi_setup(FA, 0, 1);
    env.host.msi_setup(FB, 0, 1);
    // Frames of both functions are judged by the test, not predicted: their counters are
    // only printed.
    cnt_inexact(FA);
    cnt_inexact(FB);
    setup_b(0);
    for (int r = 0; r < tries; r++) begin
      try_one(r);
      rx_settle(400);
    end
    $display("%s: %0d tries, %0d met the race; %0d with a write of the old round after %s %0d",
             name, tries, n_met, n_bad, "drained; function 2's new ring wrong in", n_b_bad);
    if (n_bad > 0 || n_b_bad > 0)
      $fatal(1, "%s: %0d tries broke the drain rule, %0d the reset's", name, n_bad, n_b_bad);
    if (n_met == 0) $fatal(1, "%s: race not met in %0d tries", name, tries);
    finish();
  endtask
endclass
