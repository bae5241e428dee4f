// ebt_test_tx_disable_caught: packets caught by a queue disable (host interface, TX
// completion: status 1 means an error response on a payload read; a job flushed by a queue
// disable has no completion). Function 1, one TX queue; descriptor reads answered after 20
// cycles, payload reads after 400. Each round: the queue set up (queue setup sequence) on
// its own vector (round r on vector r + 1, so at most 15 rounds), four packets of 200 to
// 1,400 bytes in two buffers each, doorbell; Q_CTRL written 0 as soon as the first payload
// read of the round is issued (+disable_lag=N waits N cycles more), then Q_STATUS polled
// until drained; four rounds (+rounds=N). The packets' predictions become optional at the
// disable; after the drain the test reads the completion ring itself and checks every
// caught packet: either sent whole and as the model predicts with a completion of status 0,
// or flushed (nothing sent) without a completion. No read is answered with an error, so no
// completion may carry status 1, and FN_ERR_COUNT must not change. Once drained reads one,
// no completion and no MSI of the queue may follow (queue setup sequence, step 5), and no
// read of the round's buffers either (every job of the queue has left the offload pipeline):
// from the cycle after that read to the end of the test (5,000 cycles after the last round),
// no write into the round's completion ring, no write to its vector's MSI address and no
// read of its payload buffers may start on the AXI port (ebt_old_range_watch).
class ebt_test_tx_disable_caught extends ebt_test_base;
  ebt_axi_watch watch;
  ebt_old_range_watch old_w;
  int n_bad = 0;
  int n_sent = 0;
  int n_flushed = 0;

  function new(ebt_env e);
    super.new(e, "tx_disable_caught");
  endfunction

  // A packet of `len` bytes (IPv4 or IPv6, TCP or UDP) with the L4 checksum requested.
  function void make_packet(int id, int len, ref byte unsigned pkt[$],
                            output ebt_pkg::ebt_tx_desc_t d0);
    ebt_pkt_build b = new();
    byte unsigned pay[$];
    int hdr;
    b.v6           = env.rng.chance(40);
    b.udp          = env.rng.chance(50);
    b.src4         = 32'h0A31_0000 | 32'(id);
    b.sport        = 16'h6000 + 16'(id);
    b.good_ip_csum = 0;
    b.good_l4_csum = 0;
    hdr            = 14 + (b.v6 ? 40 : 20) + (b.udp ? 8 : 20);
    for (int i = 0; i < len - hdr; i++) pay.push_back(8'(env.rng.next32()));
    b.build(pkt, pay, env.rng);
    d0         = '0;
    d0.ip_csum = !b.v6;
    d0.l4_csum = 1;
  endfunction

  // Completion entries written to q's ring since its setup, in ring order.
  function void read_cmpl(ebt_q_state q, ref ebt_pkg::ebt_tx_cmpl_t got[$]);
    got = {};
    for (int i = 0; i < (1 << q.cq_log2); i++) begin
      bit [127:0] e;
      ebt_pkg::ebt_tx_cmpl_t c;
      e = env.mem.rd128(q.cq_base + 64'(16 * i));
      if (e[127] != 1'b1) break;
      c = e;
      got.push_back(c);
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

  function bit all_sent(ebt_tx_expect x, int abs_q);
    return unseen(x, abs_q) == 0;
  endfunction

  function bit none_sent(ebt_tx_expect x, int abs_q);
    return unseen(x, abs_q) == x.frames.size();
  endfunction

  task round(int r, int lag);
    ebt_q_state q;
    ebt_tx_expect xs[$];
    ebt_pkg::ebt_tx_cmpl_t got[$];
    bit [63:0] lo;
    bit [63:0] hi;
    bit [31:0] st;
    longint unsigned t0;
    int t;
    bit done[int];
    longint dr;
    env.host.msi_setup(1, r + 1);
    env.host.q_setup(1, 0, 0, 6, 6, 0, r + 1, 1, 0, q);
    q.enabled = 0;  // the test reads this queue's completions itself
    lo        = env.host.next_free[1];
    for (int k = 0; k < 4; k++) begin
      byte unsigned pkt[$];
      ebt_pkg::ebt_tx_desc_t d0;
      make_packet(16 * r + k, int'(env.rng.range(200, 1400)), pkt, d0);
      env.host.tx_post(q, pkt, d0, 2, $sformatf("r%0d_pkt%0d", r, k));
      xs.push_back(env.sb.last_tx(q.abs_q));
      if (xs[k].status != ebt_pkg::TXS_OK)
        $fatal(
          1, "%s: the model refuses packet %0d of round %0d (status %0d)", name, k, r, xs[k].status
        );
    end
    hi = env.host.next_free[1];
    env.axi.add_rd_latency(lo, hi, 400, 400);
    old_w.add_old(q.cq_base, q.cq_base + 64'(16 << q.cq_log2), $sformatf(
                  "round %0d's completion ring", r));
    old_w.add_old(lo, hi, $sformatf("round %0d's payload buffers", r), 1);
    begin
      bit [63:0] a;
      a = ebt_host_drv::msi_addr(1, r + 1);
      old_w.add_old(a, a + 64'd4, $sformatf("round %0d's MSI address (vector %0d)", r, r + 1));
    end
    env.host.tx_doorbell(q);
    t0 = g_cycle;
    while (watch.reads_in(
      lo, hi
    ) == 0) begin
      wait_cycles(1);
      if (g_cycle - t0 > 20000) $fatal(1, "%s: round %0d: no payload read issued", name, r);
    end
    $display("%s: round %0d: first payload read at about cycle %0d (%0d after the doorbell)", name,
             r, g_cycle, g_cycle - t0);
    if (lag > 0) wait_cycles(lag);
    // From the disable on, the packets may be sent or flushed: the test judges them below.
    env.sb.abandon_tx(q.abs_q);
    env.host.reg_wr(1, R_Q_CTRL, 32'h0);
    t = 0;
    do begin
      env.host.reg_rd(1, R_Q_STATUS, st);
      if (++t > 2000) $fatal(1, "%s: round %0d: queue never drained (%08h)", name, r, st);
    end while (!st[1]);
    dr = longint'(g_cycle);
    old_w.close(dr);
    $display("%s: round %0d: drained read at cycle %0d", name, r, dr);
    // Frames of packets past the drain are on their way to the MAC; let them arrive.
    wait_cycles(3000);
    read_cmpl(q, got);
    foreach (got[i]) begin
      int k;
      k = -1;
      foreach (xs[j]) if (xs[j].desc_idx == int'(got[i].desc_idx)) k = j;
      if (k < 0 || done.exists(k)) begin
        n_bad++;
        $display("%s: ERROR: round %0d: completion idx %0d count %0d status %0d %s", name, r,
                 got[i].desc_idx, got[i].desc_count, got[i].status,
                 "matches no packet of the round, or a packet twice");
        continue;
      end
      done[k] = 1;
      if (int'(got[i].status) != ebt_pkg::TXS_OK || int'(got[i].desc_count) != xs[k].desc_count ||
          !all_sent(
          xs[k], q.abs_q
        )) begin
        n_bad++;
        $display("%s: ERROR: round %0d: packet %0d (idx %0d) completed with status %0d count %0d%s",
                 name, r, k, xs[k].desc_idx, got[i].status, got[i].desc_count, all_sent(
                 xs[k], q.abs_q) ? "" : ", not sent whole");
      end else begin
        n_sent++;
      end
    end
    foreach (xs[k]) begin
      if (done.exists(k)) continue;
      if (!none_sent(xs[k], q.abs_q)) begin
        n_bad++;
        $display("%s: ERROR: round %0d: packet %0d (idx %0d) sent without a completion", name, r,
                 k, xs[k].desc_idx);
      end else begin
        n_flushed++;
      end
    end
    begin
      string sts;
      sts = "";
      foreach (got[i]) sts = {sts, $sformatf(" %0d", got[i].status)};
      $display("%s: round %0d: %0d completions (statuses:%s), %0d packets flushed so far", name, r,
               got.size(), sts, n_flushed);
    end
    // A flushed packet must not appear later: its frames are no longer tolerated.
    env.sb.tolerated[q.abs_q]    = {};
    env.sb.tol_deadline[q.abs_q] = longint'(g_cycle);
  endtask

  virtual task run();
    bit [31:0] err0;
    bit [31:0] err1;
    int rounds;
    int lag;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    if (!$value$plusargs("disable_lag=%d", lag)) lag = 0;
    if (rounds > 15) rounds = 15;
    env.axi.set_fixed_latency(20, 200);
    watch = new(env.cfg.beat_bytes);
    env.axi.add_listener(watch);
    old_w = new(name, env.cfg.beat_bytes);
    env.axi.add_listener(old_w);
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    env.host.msi_setup(1, 0);
    env.host.reg_rd(1, int'(ebt_regmap_pkg::REG_FN_ERR_COUNT), err0);
    for (int r = 0; r < rounds; r++) round(r, lag);
    wait_cycles(5000);
    env.host.reg_rd(1, int'(ebt_regmap_pkg::REG_FN_ERR_COUNT), err1);
    $display("%s: %0d packets sent with status 0, %0d flushed; FN_ERR_COUNT %0d -> %0d; %0d %s",
             name, n_sent, n_flushed, err0, err1, env.axi.n_err_resp, "error responses");
    $display("%s: %0d requests started after a drained read checked against the old rounds' %s",
             name, old_w.n_watched, "rings, MSI addresses and buffers");
    if (old_w.n_bad != 0)
      $fatal(
        1,
        "%s: %0d requests into an old round's ring, MSI address or buffers after %s%s",
        name,
        old_w.n_bad,
        "its drained read; first: ",
        old_w.first_bad
      );
    if (old_w.n_watched == 0)
      $fatal(1, "%s: no request after a drained read was checked against the old rounds", name);
    if (env.axi.n_err_resp != 0)
      $fatal(1, "%s: %0d reads answered with an error (none planted)", name, env.axi.n_err_resp);
    if (err1 != err0) $fatal(1, "%s: FN_ERR_COUNT changed from %0d to %0d", name, err0, err1);
    if (n_bad > 0) $fatal(1, "%s: %0d caught packets broke the disable rules", name, n_bad);
    finish();
  endtask
endclass
