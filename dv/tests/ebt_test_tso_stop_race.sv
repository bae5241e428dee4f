// ebt_test_tso_stop_race: a stop raised by another unit's report (a completion-write error)
// that meets a packet's or probe's descriptor request at dfetch (inter-unit interfaces page,
// "Queue configuration push", QOP_STOP; descriptor fetcher page, "Engine" and "Descriptor
// errors"). A packet granted before the stop whose descriptors dfetch gives out runs to its
// end with its completion, a large send with every segment; one whose request reaches dfetch
// after the stop gets a stale answer and is flushed (a meta with flush, no frame, no
// completion). dfetch takes a configuration push the cycle after it arrives, ahead of every
// request, so the order is fixed to the cycle: a request dfetch takes in the push's cycle or
// earlier is answered with its descriptors, a later one is stale.
// Reads are answered after 20 cycles, writes after 200. Each try sets function 1's TX queue
// 0 up afresh on port (try mod ports): a plain packet P0 (200 payload bytes, one buffer)
// whose completion write (ring entry 0) answers SLVERR W cycles after its data, so cmpl's
// report stops the queue; then X (a plain packet in two buffers, or a TCP large send of 2 to
// 4 segments in two) and a plain packet Y in one, rung D cycles after P0. A calibration try
// per kind and port measures P0's doorbell to the stop and X's doorbell to its request; the
// sweep then moves W one cycle at a time so that X's request falls from 10 cycles before the
// stop to 6 after it (+race_lo, +race_hi), correcting W from each try's observed distance
// (P0's size and the descriptor counts are fixed so that both times repeat). Every try
// checks: which of X and Y dfetch answered is read from the queue-stop tap (observation
// only); those are sent whole (scoreboard, scapy recheck) with one completion each in ring
// entries 1 and on, nothing else appears on the wire or in the ring (entry 0 stays empty),
// every later request produced a flush meta, no packet grant after the stop, Q_STATUS cause
// 4 (completion write error) index 0, FN_ERR_COUNT one more with FN_ERR_CAUSE bit 4 and the
// function-event MSI. Then the queue is enabled straight from its error state on the same
// rings and must send a plain packet, a large send and a plain packet with their
// completions from ring entry 0, and is disabled (drained, no error). The run prints how
// many requests fell 0 to 8 cycles before the stop and 1 to 8 after it, for plain packets
// and for probes, and fails when one of the four is zero.
class ebt_test_tso_stop_race extends ebt_test_tso_stop_mid;
  localparam int Wc = 100;  // completion-error latency at which the sweep's centre falls
  localparam int Near = 8;  // the window counted on either side of the stop

  int n_before[2] = '{0, 0};  // requests 0..Near cycles before the stop (plain, probe)
  int n_after[2] = '{0, 0};  // ... 1..Near cycles after it
  int n_tries = 0;
  int n_given = 0;  // packets after P0 answered with their descriptors
  int n_stale = 0;  // ... answered stale
  int n_ungranted = 0;  // ... never granted
  longint c_est[int];  // per kind and port: X's distance to the stop at W = 0
  int dly[int];  // per kind and port: P0's doorbell to X's

  function new(ebt_env e);
    super.new(e);
    name = "tso_stop_race";
  endfunction

  // A plain UDP packet of `pay` payload bytes in nbuf buffers, the L4 checksum requested.
  task plain_n(ebt_q_state q, string nm, int pay, int nbuf);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned data[$];
    ebt_pkg::ebt_tx_desc_t d0;
    b.udp          = 1;
    b.good_l4_csum = 0;
    b.src4         = 32'h0A34_0000 | 32'(n_flow);
    b.sport        = 16'h7800 + 16'(n_flow);
    n_flow++;
    for (int i = 0; i < pay; i++) data.push_back(8'(env.rng.next32()));
    b.build(pkt, data, env.rng);
    d0         = '0;
    d0.l4_csum = 1;
    env.host.tx_post(q, pkt, d0, nbuf, nm);
    if (env.sb.last_tx(q.abs_q).status != ebt_pkg::TXS_OK)
      $fatal(1, "%s: the model refuses plain packet %s", name, nm);
  endtask

  // Queue 0 of function 1, enabled from its error state on the same rings: a plain packet, a
  // large send and a plain packet, each with its completion from ring entry 0; then disabled.
  task reenable(string tag, ebt_q_state q);
    ebt_q_state q2;
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    bit [31:0] st;
    int nfr;
    int ncq;
    int mss;
    int t;
    env.host.q_setup(1, q.rel, 0, q.ring_log2, q.cq_log2, q.port, 0, 1, 0, q2, q.ring_base,
                     q.cq_base);
    q_status(q.rel, st);
    if (st[2] || !st[0])
      bad($sformatf("%s: Q_STATUS %08h after the enable from the error state", tag, st));
    plain(q2, $sformatf("%s_a", tag));
    mss = int'(env.rng.range(64, 400));
    make_send(mss + int'(env.rng.range(1, 2 * mss)), mss, env.rng.chance(40), MacA, pkt, d0);
    env.host.tx_post(q2, pkt, d0, int'(env.rng.range(1, 4)), $sformatf("%s_b", tag));
    if (env.sb.last_tx(q2.abs_q).status != ebt_pkg::TXS_OK)
      $fatal(1, "%s: %s: the model refuses the send after the enable", name, tag);
    plain(q2, $sformatf("%s_c", tag));
    env.host.tx_doorbell(q2);
    wait_q(q2.abs_q, 1, nfr, ncq);
    if (nfr + ncq > 0) begin
      bad($sformatf("%s: after the enable: %0d frames, %0d completions missing", tag, nfr, ncq));
      give_up(q2.abs_q);
    end
    q2.enabled = 0;
    env.host.reg_wr(1, R_QSEL, 32'(q.rel));
    env.host.reg_wr(1, R_Q_CTRL, 32'h0);
    t = 0;
    do begin
      env.host.reg_rd(1, R_Q_STATUS, st);
      if (++t > 2000) $fatal(1, "%s: %s: queue never drained (Q_STATUS %08h)", name, tag, st);
    end while (!st[1]);
    if (st[2]) bad($sformatf("%s: Q_STATUS %08h after the drain, expected no error", tag, st));
  endtask

  // One try: kind 0, X is a plain packet; kind 1, X is a large send (its grant a probe).
  // Returns the stop's cycle after P0's doorbell (t_rel), X's request after its doorbell
  // (lx) and after the stop (dx), each -1 or a huge value when it did not happen.
  task race_try(string tag, int kind, int p, int wlat, int delay, output longint t_rel,
                output longint lx, output longint dx);
    ebt_q_state q;
    ebt_axi_err_rule rule;
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    bit [31:0] cnt0;
    bit [31:0] st;
    int ev0;
    int send_id;
    int keep;
    int nfr;
    int ncq;
    int n_fl;
    int ng;
    int src;
    int cause;
    int idx;
    longint unsigned t0;
    longint unsigned t_x;
    longint t_stop;
    longint rq[$];
    string what;
    n_tries++;
    n_rounds++;
    t_rel = -1;
    lx    = -1;
    dx    = 64'h7FFF_FFFF;
    err_before(cnt0, ev0);
    new_q(0, p, 0, q);
    rule = new(1, q.cq_base, q.cq_base + 64'd16, 2'b10, -1, 1);
    env.axi.add_rule(rule);
    env.axi.add_wr_latency(q.cq_base, q.cq_base + 64'd64, wlat, wlat);
    // P0 of one size and one buffer, so that the stop follows its doorbell by a fixed time
    // plus W; X and Y of fixed descriptor counts, so that X's request follows its doorbell
    // by a fixed time (the fetcher's read of their descriptors ends with its last one).
    plain_n(q, $sformatf("%s_p0", tag), 200, 1);
    // P0 is sent and counted; its completion never reaches host memory.
    void'(ebt_tx_stop::cmpl_lost(env.sb, q.abs_q));
    t0 = g_cycle;
    env.host.tx_doorbell(q);
    send_id = -1;
    if (kind == 0) begin
      plain_n(q, $sformatf("%s_x", tag), int'(env.rng.range(40, 700)), 2);
    end else begin
      int mss;
      int ns;
      mss = int'(env.rng.range(64, 400));
      ns  = int'(env.rng.range(2, 4));
      make_send((ns - 1) * mss + int'(env.rng.range(1, mss)), mss, env.rng.chance(40), MacA, pkt,
                d0);
      env.host.tx_post(q, pkt, d0, 2, $sformatf("%s_x", tag));
      if (env.sb.last_tx(q.abs_q).status != ebt_pkg::TXS_OK)
        $fatal(1, "%s: %s: the model refuses the send", name, tag);
      send_id = env.host.last_send_id;
    end
    plain_n(q, $sformatf("%s_y", tag), int'(env.rng.range(40, 700)), 1);
    while (g_cycle < t0 + longint'(delay)) wait_cycles(1);
    t_x = g_cycle;
    env.host.tx_doorbell(q);
    wait_stop(40000, t_stop);
    if (t_stop < 0) begin
      bad($sformatf("%s: no stop of the queue after its completion write error", tag));
      give_up(q.abs_q);
      disable_q(tag, q, int'(ebt_pkg::QERR_CMPL_WR), 0);
      env.axi.rules.delete();
      return;
    end
    t_rel = t_stop - longint'(t0);
    // Every job granted before the stop has asked dfetch for its descriptors well within
    // this time (the grant, txdma's request register and dfetch's arbitration).
    wait_cycles(100);
    // Which of X and Y dfetch answered: requests are taken in ring order, P0's first.
    ebt_stop_log::desc_req_times(rq);
    if (rq.size() < 1 || rq.size() > 3)
      bad($sformatf("%s: %0d descriptor requests, expected 1 to 3 (P0, X, Y)", tag, rq.size()));
    if (rq.size() > 0 && rq[0] > t_stop)
      bad($sformatf("%s: P0's descriptor request after the stop", tag));
    keep = 0;
    for (int i = 1; i < 3; i++) begin
      int pk;
      longint d;
      pk = (i == 1) ? kind : 0;
      if (i >= rq.size()) begin
        n_ungranted++;
        continue;
      end
      d = rq[i] - t_stop;
      if (i == 1) begin
        dx = d;
        lx = rq[i] - longint'(t_x);
      end
      if (d <= 0) begin
        keep++;
        n_given++;
        if (d >= -Near) n_before[pk]++;
      end else begin
        n_stale++;
        if (d <= Near) n_after[pk]++;
      end
    end
    begin
      string s;
      s = "";
      for (int i = 1; i < 3; i++)
      if (i < rq.size()) s = {s, $sformatf(" %s at %0d", (i == 1) ? "X" : "Y", rq[i] - t_stop)};
      else s = {s, $sformatf(" %s not granted", (i == 1) ? "X" : "Y")};
      $display("%s: %s: %s, port %0d, W %0d, X rung at +%0d, stop at +%0d; requests after it:%s",
               name, tag, (kind == 0) ? "plain X" : "large-send X", p, wlat, t_x - t0, t_rel, s);
    end
    ebt_tx_stop::keep_first(env.sb, q.abs_q, keep);
    if (kind == 1 && keep == 0) env.host.sends_expect(send_id, "none");
    // The packets dfetch answered: every frame, then one completion each from ring entry 1.
    wait_q(q.abs_q, 0, nfr, ncq);
    if (nfr > 0) begin
      bad($sformatf("%s: %0d frames of the %0d packets answered never sent", tag, nfr, keep));
      ebt_stop_log::dump(tag);
    end
    for (int i = 1; i <= keep; i++) begin
      bit [127:0] e;
      int t;
      t = 0;
      e = env.mem.rd128(q.cq_base + 64'(16 * i));
      while (!e[127] && t < Quiet / 20) begin
        wait_cycles(20);
        e = env.mem.rd128(q.cq_base + 64'(16 * i));
        t++;
      end
      if (!e[127]) begin
        bad($sformatf("%s: no completion in ring entry %0d", tag, i));
        break;
      end
      env.sb.tx_cmpl(q.abs_q, e);
    end
    wait_cycles(Settle);
    if (env.mem.rd128(q.cq_base) != 128'h0)
      bad($sformatf("%s: ring entry 0 written (its write was answered SLVERR)", tag));
    for (int i = keep + 1; i < 4; i++)
      if (env.mem.rd128(q.cq_base + 64'(16 * i)) != 128'h0)
        bad($sformatf("%s: completion in ring entry %0d, expected %0d", tag, i, keep));
    if (env.sb.txc_exp[q.abs_q].size() > 0 || env.sb.tx_exp[q.abs_q].size() > 0) begin
      bad($sformatf("%s: predictions left after the stop", tag));
      give_up(q.abs_q);
    end
    check_no_grant_after(tag, t_stop);
    // One request per packet or probe grant; each request answered stale ends in a flush meta.
    ng = ebt_stop_log::packet_grants(-1, longint'(g_cycle));
    if (ng != rq.size()) bad($sformatf("%s: %0d packet grants, %0d requests", tag, ng, rq.size()));
    n_fl = ebt_stop_log::count(TAP_META, 8'h10, 8'h10, -1, longint'(g_cycle));
    what = $sformatf("%0d (requests after the stop)", rq.size() - 1 - keep);
    if (n_fl != rq.size() - 1 - keep)
      bad($sformatf("%s: %0d flush metas, expected %s", tag, n_fl, what));
    void'(ebt_stop_log::first_qerr(src, cause, idx));
    what = ebt_stop_log::src_name(src);
    if (src != TAP_SRC_CMPL)
      bad($sformatf("%s: the first error report qm took is %s's, expected cmpl's", tag, what));
    q_status(q.rel, st);
    if (!ebt_tx_stop::q_status_ok(st, int'(ebt_pkg::QERR_CMPL_WR), 0))
      bad($sformatf(
          "%s: Q_STATUS %08h, expected error, cause %0d, index 0", tag, st, ebt_pkg::QERR_CMPL_WR));
    err_after(tag, int'(ebt_pkg::QERR_CMPL_WR), cnt0, ev0);
    env.axi.rules.delete();
    reenable(tag, q);
    ebt_stop_log::stop();
  endtask

  virtual task run();
    int lo;
    int hi;
    if (!$value$plusargs("race_lo=%d", lo)) lo = -10;
    if (!$value$plusargs("race_hi=%d", hi)) hi = 6;
    if (hi < lo || lo < -Wc || hi > Wc) $fatal(1, "%s: +race_lo=%0d +race_hi=%0d", name, lo, hi);
    if (!$test$plusargs("max_errors=")) env.sb.max_errors = 20;
    env.axi.set_fixed_latency(20, 200);
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 3, 1, 1, stream_of(1));
    env.host.msi_setup(1, 0);
    env.host.msi_setup(1, 15);
    env.host.reg_wr(1, R_FN_EVENT_VEC, 32'd15);
    for (int i = 0; i < 2 * (hi - lo + 1) + 2 * int'(env.cfg.num_ports); i++) begin
      ring_pool.push_back(env.host.alloc(1, 1024, 64));
      cq_pool.push_back(env.host.alloc(1, 1024, 64));
    end
    fork
      env.host.poll_loop();
    join_none
    wait_cycles(200);
    // Calibration per kind and port: the stop late (W 600), X rung 120 cycles after P0.
    for (int kind = 0; kind < 2; kind++) begin
      for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
        longint t_rel;
        longint lx;
        longint dx;
        longint ls;
        int k;
        string what;
        k = 2 * kind + p;
        race_try($sformatf("cal%0d_%0d", kind, p), kind, p, 600, 120, t_rel, lx, dx);
        what = $sformatf("stop +%0d, X's request +%0d (%0d)", t_rel, lx, dx);
        if (t_rel < 0 || lx < 0 || dx > 0)
          $fatal(1, "%s: calibration of kind %0d port %0d: %s", name, kind, p, what);
        ls     = t_rel - 600;
        dly[k] = int'(ls + Wc - lx);
        if (dly[k] < 0) dly[k] = 0;
        c_est[k] = longint'(dly[k]) + lx - ls;
        what     = $sformatf("X's doorbell to its request %0d; X rung at +%0d", lx, dly[k]);
        $display("%s: calibration kind %0d port %0d: P0's doorbell to the stop %0d + W, %s", name,
                 kind, p, ls, what);
      end
    end
    // The sweep: X's request from lo to hi cycles after the stop, corrected from each try.
    for (int j = 0; j <= hi - lo; j++) begin
      for (int kind = 0; kind < 2; kind++) begin
        longint t_rel;
        longint lx;
        longint dx;
        int p;
        int k;
        int w;
        p = j % int'(env.cfg.num_ports);
        k = 2 * kind + p;
        w = int'(c_est[k]) - (lo + j);
        if (w < 0) w = 0;
        race_try($sformatf("try%0d_%0d", j, kind), kind, p, w, dly[k], t_rel, lx, dx);
        // X not granted: the stop came at least a grant's distance before its request.
        if (lx >= 0) c_est[k] = dx + longint'(w);
        else if (c_est[k] < longint'(w) + 3) c_est[k] = longint'(w) + 3;
      end
    end
    wait_done();
    $display("%s: %0d tries; requests after P0: %0d answered, %0d stale, %0d never granted", name,
             n_tries, n_given, n_stale, n_ungranted);
    $display("%s: plain packets: %0d requests 0-%0d cycles before the stop, %0d 1-%0d after", name,
             n_before[0], Near, n_after[0], Near);
    $display("%s: probes: %0d requests 0-%0d cycles before the stop, %0d 1-%0d after", name,
             n_before[1], Near, n_after[1], Near);
    for (int k = 0; k < 2; k++) begin
      string kn;
      kn = (k == 0) ? "plain packet" : "probe";
      if (n_before[k] == 0) bad($sformatf("no %s request 0-%0d cycles before the stop", kn, Near));
      if (n_after[k] == 0) bad($sformatf("no %s request 1-%0d cycles after the stop", kn, Near));
    end
    if (n_bad > 0) $fatal(1, "%s: %0d checks failed", name, n_bad);
    finish();
  endtask
endclass
