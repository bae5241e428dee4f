// ebt_test_tso_stop_mid: an error stop (QOP_STOP) that meets a large send in flight
// (inter-unit interfaces page, "Queue configuration push": a stop stops new work only; every
// packet whose descriptors dfetch has given out and every large send whose probe has them
// runs to its end with its completion; a failed send ends through its last job with its one
// completion, the failing segment's status). Function 1 owns three TX queues, each used by one part;
// function 2 sends plain packets on every port throughout. Payload reads of function 1 are
// answered after 300 cycles, other reads after 20, writes after 200. Each round sets its
// queue up afresh, and ends by disabling it (Q_STATUS keeps the error through the drain).
// 1. Queue 0: a plain packet, a TCP large send (Compact MSS 536, 40 segments; Dual MSS 100,
//    250 segments), two plain packets; the plain packet's completion write answers SLVERR
//    after W cycles (W 0 and two larger values), so cmpl's report stops the queue while the
//    send is cut. Expected: every segment of the send and its completion (status 0, ring
//    entry 1), nothing of the later packets, Q_STATUS cause 4 index 0.
// 2. Queue 1: a large send that fails (its first segment refused by the source check, or a
//    payload read error in a middle segment), then two plain packets whose descriptor read
//    answers SLVERR. A calibration round per failure measures when txdma cuts the failed
//    send's end and when txoff takes it; then a third of the rounds (+sweep=N per failure,
//    default 6) ring the plain packets at times before the calibrated cut, the others at
//    offsets after the observed cut up to past the take, so that stops fall before the
//    cut, between the cut and the take, and after it. Expected: the failed send's one
//    completion with its segment's status (4, or 1 with the segments before the failing one
//    sent), nothing of the later packets, Q_STATUS the first error qm took (the descriptor
//    error at the first failing descriptor; a payload error only from the send's end on).
// 3. Queue 2: rounds of either kind with random MSS, payload, buffers, IP version, port,
//    failure and timing (+rand_rounds=N, default 6).
// Expected frames, completions and Q_STATUS come from the model (ebt_tx_stop, ebt_nic_model);
// the testbench top's queue-stop tap (ebt_stop_log) tells where each stop fell and times the
// rounds rung after a send's end is cut, never what is expected. Every round's faults are
// reported before the test fails; at least one stop per failure kind must fall between the
// end's cut and its take, and one completion-error stop between a send's segments.
class ebt_test_tso_stop_mid extends ebt_test_base;
  localparam bit [47:0] MacA = 48'h02_00_00_00_10_01;  // function 1's allowed source
  localparam bit [47:0] MacD = 48'h02_00_00_00_10_0D;  // a source function 1 may not use
  localparam int Gap = 8;  // QCFG_GAP: a unit stores a push within 8 cycles
  localparam int Settle = 1500;  // cycles a round waits for a completion it must not see
  localparam int Quiet = 8000;  // cycles without progress before a round's wait gives up
  localparam int PayLat = 300;  // payload read latency of function 1

  ebt_axi_watch watch;
  ebt_q_state by_q[$];
  bit by_on = 0;
  bit by_running = 0;
  int n_flow = 0;
  int n_bad = 0;
  int n_rounds = 0;
  int n_win[2] = '{0, 0};  // failed-send rounds whose stop fell between cut and take
  int n_mid = 0;  // completion-error rounds whose stop fell between segments
  bit [63:0] ring_pool[$];
  bit [63:0] cq_pool[$];
  longint cal_cut[2] = '{-1, -1};  // calibration: S's doorbell to its end's cut
  longint cal_take[2] = '{-1, -1};  // ... to txoff's take of its end
  longint cal_lat = -1;  // F's doorbell to the stop of its descriptor error
  int k_want = -1;  // failing segment of the read-error sends (-1: random per round)

  function new(ebt_env e);
    super.new(e, "tso_stop_mid");
  endfunction

  function void bad(string s);
    n_bad++;
    $display("%s: ERROR: %s", name, s);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Packets
  // ---------------------------------------------------------------------------------------
  // A TCP large send with a flow of its own: `pay` payload bytes at `mss`.
  function void make_send(int pay, int mss, bit v6, bit [47:0] smac, ref byte unsigned pkt[$],
                          output ebt_pkg::ebt_tx_desc_t d0);
    ebt_pkt_build b = new();
    b.v6            = v6;
    b.tcp_opt_words = int'(env.rng.range(0, 3));
    b.tcp_flags     = 8'h19;
    b.smac          = smac;
    b.src4          = 32'h0A31_0000 | 32'(n_flow);
    b.sport         = 16'h6000 + 16'(n_flow);
    b.dport         = 16'h0050;
    b.seq           = env.rng.next32();
    b.ip_id         = 16'(env.rng.next32());
    n_flow++;
    pkt = {};
    ebt_tso_pkt::make(b, pay, mss, env.rng, pkt, d0);
  endfunction

  // A plain UDP packet with the L4 checksum requested.
  task plain(ebt_q_state q, string nm);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    int n;
    b.udp          = 1;
    b.good_l4_csum = 0;
    b.src4         = 32'h0A32_0000 | 32'(n_flow);
    b.sport        = 16'h7000 + 16'(n_flow);
    n_flow++;
    n = int'(env.rng.range(40, 700));
    for (int i = 0; i < n; i++) pay.push_back(8'(env.rng.next32()));
    b.build(pkt, pay, env.rng);
    d0         = '0;
    d0.l4_csum = 1;
    env.host.tx_post(q, pkt, d0, int'(env.rng.range(1, 2)), nm);
    if (env.sb.last_tx(q.abs_q).status != ebt_pkg::TXS_OK)
      $fatal(1, "%s: the model refuses plain packet %s", name, nm);
  endtask

  // Function 2's traffic on every port while the rounds run.
  task bystander();
    int k;
    int gap;
    k   = 0;
    gap = (env.cfg.cfg_sel == 1) ? 400 : 100;
    while (by_on) begin
      foreach (by_q[i]) begin
        ebt_pkt_build b = new();
        byte unsigned pkt[$];
        byte unsigned pay[$];
        ebt_pkg::ebt_tx_desc_t d0;
        int n;
        b.udp          = 1;
        b.good_l4_csum = 0;
        b.smac         = 48'h02_00_00_00_20_01;
        b.src4         = 32'h0A33_0000 | 32'(k);
        n              = int'(env.rng.range(200, 1400));
        for (int i = 0; i < n; i++) pay.push_back(8'(env.rng.next32()));
        b.build(pkt, pay, env.rng);
        d0         = '0;
        d0.l4_csum = 1;
        env.host.tx_post(by_q[i], pkt, d0, int'(env.rng.range(1, 3)), $sformatf("by%0d", k));
        env.host.tx_doorbell(by_q[i]);
        k++;
      end
      wait_cycles(gap);
    end
    by_running = 0;
  endtask

  // A 64-byte line whose buffer bytes all lie at packet offsets [lo, hi), from the nbuf
  // descriptors of the packet at ring index first.
  function void find_line(ebt_q_state q, int first, int nbuf, int lo, int hi,
                          output bit [63:0] line, output bit found);
    int off;
    found = 0;
    off   = 0;
    for (int i = 0; i < nbuf && !found; i++) begin
      ebt_pkg::ebt_tx_desc_t d;
      bit [63:0] l;
      d = env.mem.rd128(q.ring_base + 64'(16 * ((first + i) & ((1 << q.ring_log2) - 1))));
      for (l = {d.addr[63:6], 6'h0}; l < d.addr + 64'(d.len) && !found; l += 64) begin
        bit [63:0] s;
        bit [63:0] e;
        s = (l > d.addr) ? l : d.addr;
        e = (l + 64 < d.addr + 64'(d.len)) ? l + 64 : d.addr + 64'(d.len);
        if (off + int'(s - d.addr) >= lo && off + int'(e - d.addr) <= hi) begin
          line  = l;
          found = 1;
        end
      end
      off += int'(d.len);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Queue, status and error bookkeeping
  // ---------------------------------------------------------------------------------------
  // Function 1's TX queue rel set up afresh on port p, its rings from the pools (allocated
  // before the payload region, so descriptor reads keep the short latency), its channels
  // logged by the queue-stop tap. poll: the host poller consumes its completions.
  task new_q(int rel, int p, bit poll, output ebt_q_state q);
    if (ring_pool.size() == 0) $fatal(1, "%s: more rounds than rings allocated", name);
    env.host.q_setup(1, rel, 0, 6, 6, p, 0, 1, 0, q, ring_pool.pop_front(), cq_pool.pop_front());
    q.enabled = poll;
    ebt_stop_log::start(q.abs_q);
  endtask

  task q_status(int rel, output bit [31:0] st);
    env.host.reg_wr(1, R_QSEL, 32'(rel));
    env.host.reg_rd(1, R_Q_STATUS, st);
  endtask

  task err_before(output bit [31:0] cnt0, output int ev0);
    env.host.reg_rd(1, int'(ebt_regmap_pkg::REG_FN_ERR_COUNT), cnt0);
    env.host.reg_wr(1, int'(ebt_regmap_pkg::REG_FN_ERR_CAUSE), 32'h0000_FFFF);
    ev0 = env.host.msi_total(1, 15);
  endtask

  // One queue error more for function 1 (FN_ERR_COUNT), its cause alone in FN_ERR_CAUSE,
  // and a function-event MSI on vector 15.
  task err_after(string tag, int cause, bit [31:0] cnt0, int ev0);
    bit [31:0] cnt1;
    bit [31:0] cs;
    int t;
    t = 0;
    while (env.host.msi_total(
      1, 15
    ) == ev0 && t < 200) begin
      wait_cycles(20);
      t++;
    end
    if (env.host.msi_total(1, 15) == ev0) bad($sformatf("%s: no function-event MSI", tag));
    env.host.reg_rd(1, int'(ebt_regmap_pkg::REG_FN_ERR_COUNT), cnt1);
    env.host.reg_rd(1, int'(ebt_regmap_pkg::REG_FN_ERR_CAUSE), cs);
    if (cnt1 != cnt0 + 1)
      bad($sformatf("%s: FN_ERR_COUNT %0d -> %0d, expected one more", tag, cnt0, cnt1));
    if (cs != (32'h1 << cause))
      bad($sformatf("%s: FN_ERR_CAUSE %08h, expected bit %0d alone", tag, cs, cause));
  endtask

  // Disable and drain; Q_STATUS must keep the error (register map: a disable keeps error,
  // cause and index).
  task disable_q(string tag, ebt_q_state q, int cause, int idx);
    bit [31:0] st;
    string what;
    int t;
    q.enabled = 0;
    env.host.reg_wr(1, R_QSEL, 32'(q.rel));
    env.host.reg_wr(1, R_Q_CTRL, 32'h0);
    t = 0;
    do begin
      env.host.reg_rd(1, R_Q_STATUS, st);
      if (++t > 2000) $fatal(1, "%s: %s: queue never drained (Q_STATUS %08h)", name, tag, st);
    end while (!st[1]);
    what = $sformatf("error, cause %0d index %0d", cause, idx);
    if (!ebt_tx_stop::q_status_ok(st, cause, idx))
      bad($sformatf("%s: Q_STATUS %08h after the drain, expected %s", tag, st, what));
    ebt_stop_log::stop();
  endtask

  // Wait for the queue's first QOP_STOP push (-1 after `limit` cycles without it).
  task wait_stop(longint unsigned limit, output longint t);
    longint unsigned t0;
    t0 = g_cycle;
    forever begin
      t = ebt_stop_log::stop_push();
      if (t >= 0 || g_cycle - t0 > limit) return;
      wait_cycles(4);
    end
  endtask

  // Wait until every predicted frame (and, with cmpl, completion) of queue q is seen, or
  // nothing has progressed for Quiet cycles; returns what is still pending.
  task wait_q(int q, bit cmpl, output int nfr, output int ncq);
    int last;
    longint unsigned t;
    last = -1;
    t    = g_cycle;
    forever begin
      nfr = env.sb.tx_exp.exists(q) ? env.sb.tx_exp[q].size() : 0;
      ncq = (cmpl && env.sb.txc_exp.exists(q)) ? env.sb.txc_exp[q].size() : 0;
      if (nfr + ncq == 0) return;
      if (nfr + ncq != last) begin
        last = nfr + ncq;
        t    = g_cycle;
      end
      if (g_cycle - t > Quiet) return;
      wait_cycles(20);
    end
  endtask

  // Reads of queue q's descriptor ring not yet answered by the memory.
  function int ring_reads(ebt_q_state q);
    int n = 0;
    foreach (env.axi.rd_q[i])
    if (env.axi.rd_q[i].addr >= q.ring_base &&
        env.axi.rd_q[i].addr < q.ring_base + 64'(16 << q.ring_log2))
      n++;
    return n;
  endfunction

  // What a failing round left pending becomes optional, and no frame of it may appear later.
  function void give_up(int q);
    env.sb.abandon_tx(q);
    env.sb.tol_deadline[q] = longint'(g_cycle);
  endfunction

  // No packet or probe grant of the queue later than the stop's storing time.
  function void check_no_grant_after(string tag, longint t_stop);
    int n;
    n = ebt_stop_log::packet_grants(t_stop + Gap, longint'(g_cycle));
    if (n > 0)
      bad($sformatf("%s: %0d packet grants more than %0d cycles after the stop", tag, n, Gap));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Round: a completion write error of the plain packet before a large send
  // ---------------------------------------------------------------------------------------
  task round_cmpl(string tag, int rel, int p, int mss, int pay, bit v6, int nbuf, int wlat,
                  int n_after, bit directed);
    ebt_q_state q;
    ebt_axi_err_rule rule;
    ebt_tx_expect es;
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    bit [31:0] cnt0;
    bit [31:0] st;
    int ev0;
    int nseg;
    int keep;
    int nfr;
    int ncq;
    int n_cont;
    longint t_stop;
    longint t_probe;
    longint t_end;
    bit mid;
    string where;
    int n;
    int n_amb;
    int n_opt;
    string what;
    ebt_tx_expect opt[$];
    n_rounds++;
    err_before(cnt0, ev0);
    new_q(rel, p, 0, q);
    // The first burst that writes completion entry 0 answers SLVERR, W cycles after its data.
    rule = new(1, q.cq_base, q.cq_base + 64'd16, 2'b10, -1, 1);
    env.axi.add_rule(rule);
    env.axi.add_wr_latency(q.cq_base, q.cq_base + 64'd64, wlat, wlat);
    plain(q, $sformatf("%s_p0", tag));
    make_send(pay, mss, v6, MacA, pkt, d0);
    env.host.tx_post(q, pkt, d0, nbuf, $sformatf("%s_send", tag));
    es = env.sb.last_tx(q.abs_q);
    if (es.status != ebt_pkg::TXS_OK)
      $fatal(1, "%s: %s: the model refuses the send (status %0d)", name, tag, es.status);
    nseg = es.frames.size();
    for (int i = 0; i < n_after; i++) plain(q, $sformatf("%s_after%0d", tag, i));
    // The plain packet is sent and counted; its completion never reaches host memory.
    void'(ebt_tx_stop::cmpl_lost(env.sb, q.abs_q));
    env.host.tx_doorbell(q);
    $display("%s: %s: queue %0d port %0d: plain packet, send of %0d segments (MSS %0d, %s), %0d %s",
             name, tag, q.abs_q, p, nseg, mss, v6 ? "IPv6" : "IPv4", n_after,
             $sformatf("plain after; completion write error answered after %0d cycles", wlat));
    wait_stop(40000, t_stop);
    if (t_stop < 0) begin
      bad($sformatf("%s: no stop of the queue after its completion write error", tag));
      give_up(q.abs_q);
      disable_q(tag, q, int'(ebt_pkg::QERR_CMPL_WR), 0);
      env.axi.rules.delete();
      return;
    end
    wait_cycles(Gap + 2);
    // Where the stop fell: before the send's last charge, only the send's continuations can
    // have been granted since its probe. The packets whose descriptors dfetch gave out before
    // the stop go on, those asked for while dfetch stored it (Gap cycles) may, later ones are
    // flushed. The plain packet's own request is the first; its completion is not predicted.
    t_probe = ebt_stop_log::probe_grant();
    t_end   = (t_probe >= 0) ? ebt_stop_log::send_end_charge(t_probe) : -1;
    mid     = t_probe >= 0 && t_probe < t_stop && (t_end < 0 || t_end > t_stop + Gap);
    n       = ebt_stop_log::desc_reqs(-1, t_stop);
    keep    = (n > 0) ? n - 1 : 0;
    n_amb   = ebt_stop_log::desc_reqs(t_stop, t_stop + Gap);
    if (mid && (n != 2 || n_amb != 0))
      bad($sformatf(
          "%s: %0d descriptor requests by the stop, expected 2 (packet, probe)", tag, n + n_amb));
    n_cont = ebt_stop_log::cont_grants(-1, t_stop);
    where  = "between the send's segments";
    if (!mid) where = "not inside the send";
    $display("%s: %s: stop at cycle %0d, %s; %0d continuations granted before it; %0d %s", name,
             tag, t_stop, where, n_cont, keep,
             "packets after the failed completion go on (the send included)");
    if (mid) n_mid++;
    else if (directed)
      bad($sformatf("%s: arrangement: the stop (cycle %0d) is not inside the send", tag, t_stop));
    ebt_tx_stop::keep_optional(env.sb, q.abs_q, keep, n_amb, opt);
    wait_q(q.abs_q, 0, nfr, ncq);
    if (nfr > 0) begin
      bad($sformatf("%s: %0d frames never sent (the send has %0d segments)", tag, nfr, nseg));
      ebt_stop_log::dump(tag);
    end
    // Completions from ring entry 1 (entry 0's write failed), then nothing.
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
        string what;
        what = "the send's";
        if (i > 1) what = "of a packet granted before the stop";
        bad($sformatf("%s: no completion in ring entry %0d (%s)", tag, i, what));
        break;
      end
      env.sb.tx_cmpl(q.abs_q, e);
    end
    wait_cycles(Settle);
    // A packet asked for while dfetch stored the stop: sent with its completion, or flushed
    // without either; its completions follow in ring order.
    n_opt = 0;
    foreach (opt[j]) begin
      bit [127:0] e;
      ebt_pkg::ebt_tx_cmpl_t c;
      string want;
      e = env.mem.rd128(q.cq_base + 64'(16 * (keep + 1 + j)));
      c = e;
      if (!e[127]) break;
      n_opt++;
      want = $sformatf("index %0d count %0d status %0d", opt[j].desc_idx, opt[j].desc_count,
                       opt[j].status);
      if (int'(c.desc_idx) != opt[j].desc_idx || int'(c.desc_count) != opt[j].desc_count ||
          int'(c.status) != opt[j].status)
        bad($sformatf("%s: completion %h after the stop, expected %s", tag, e, want));
      if (ebt_tx_stop::frames_pending(env.sb, q.abs_q, opt[j]))
        bad($sformatf(
            "%s: completion of the packet at %0d, its frame never sent", tag, opt[j].desc_idx));
      env.sb.cnt.tx_done(opt[j]);
    end
    for (int j = n_opt; j < opt.size(); j++)
      if (!ebt_tx_stop::frames_pending(env.sb, q.abs_q, opt[j]))
        bad($sformatf("%s: packet at %0d sent without a completion", tag, opt[j].desc_idx));
    if (opt.size() > 0) begin
      what = $sformatf("%0d of %0d packets asked for as the stop came", n_opt, opt.size());
      $display("%s: %s: %s were sent", name, tag, what);
    end
    env.sb.tol_deadline[q.abs_q] = longint'(g_cycle);
    for (int i = keep + n_opt + 1; i < keep + n_opt + 4; i++)
      if (env.mem.rd128(q.cq_base + 64'(16 * i)) != 128'h0)
        bad($sformatf("%s: completion in ring entry %0d, expected none after the stop", tag, i));
    if (env.sb.txc_exp[q.abs_q].size() > 0 || env.sb.tx_exp[q.abs_q].size() > 0) give_up(q.abs_q);
    check_no_grant_after(tag, t_stop);
    $display("%s: %s: %0d continuations granted after the stop", name, tag,
             ebt_stop_log::cont_grants(t_stop, longint'(g_cycle)));
    begin
      int src;
      int cause;
      int idx;
      string what;
      void'(ebt_stop_log::first_qerr(src, cause, idx));
      what = ebt_stop_log::src_name(src);
      if (src != TAP_SRC_CMPL)
        bad($sformatf("%s: the first error report qm took is %s's, expected cmpl's", tag, what));
    end
    q_status(q.rel, st);
    if (!ebt_tx_stop::q_status_ok(st, int'(ebt_pkg::QERR_CMPL_WR), 0))
      bad($sformatf(
          "%s: Q_STATUS %08h, expected error, cause %0d, index 0", tag, st, ebt_pkg::QERR_CMPL_WR));
    err_after(tag, int'(ebt_pkg::QERR_CMPL_WR), cnt0, ev0);
    disable_q(tag, q, int'(ebt_pkg::QERR_CMPL_WR), 0);
    env.axi.rules.delete();
  endtask

  // ---------------------------------------------------------------------------------------
  // Round: a failed large send, then a descriptor read error
  // ---------------------------------------------------------------------------------------
  // fk 0: the send's first segment is refused by the source check (status 4); fk 1: a
  // payload read of a middle segment answers DECERR (status 1). The two plain packets after
  // the send, whose descriptor read answers SLVERR, are rung `delay` cycles after the send,
  // or `after_cut` cycles after its end's cut (>= 0), or in calibration once txoff has taken
  // the send's end.
  task round_fail(string tag, int rel, int p, int fk, int mss, int pay, bit v6, int nbuf, int delay,
                  int after_cut, bit calib);
    ebt_q_state q;
    ebt_axi_err_rule rule;
    ebt_tx_expect es;
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    bit [31:0] cnt0;
    bit [31:0] st;
    bit [63:0] fa;
    int ev0;
    int nseg;
    int k;
    int nfr;
    int ncq;
    int stop_idx;
    int read_first;
    int src;
    int cause;
    int idx;
    int cls;
    int exp_cause;
    int exp_idx;
    longint unsigned t_db;
    longint unsigned t_pre;
    longint unsigned t_dbf;
    longint t_stop;
    longint t_probe;
    longint t_cut;
    longint t_take;
    string cls_s;
    string what;
    int nkeep;
    n_rounds++;
    err_before(cnt0, ev0);
    new_q(rel, p, 1, q);
    make_send(pay, mss, v6, (fk == 0) ? MacD : MacA, pkt, d0);
    env.host.tx_post(q, pkt, d0, nbuf, $sformatf("%s_send", tag));
    es = env.sb.last_tx(q.abs_q);
    if (es.status != ((fk == 0) ? ebt_pkg::TXS_SRC_DENIED : ebt_pkg::TXS_OK))
      $fatal(1, "%s: %s: the model gives the send status %0d", name, tag, es.status);
    nseg = ebt_tx_seg::nseg(pay, mss);
    k    = -1;
    if (fk == 1) begin
      bit [63:0] line;
      bit found;
      found = 0;
      // The failing segment: k_want or the nearest one with a line of its own (the sweep
      // keeps the calibration's end time), else a random one.
      for (int t = 0; t < 2 * nseg && !found; t++) begin
        if (k_want > 0) k = k_want + (((t % 2) == 0) ? t / 2 : -(t + 1) / 2);
        else k = int'(env.rng.range(1, nseg - 2));
        if (k < 1 || k > nseg - 2) continue;
        find_line(q, 0, nbuf, int'(d0.hdr_len) + k * mss, int'(d0.hdr_len) + (k + 1) * mss, line,
                  found);
      end
      if (!found) $fatal(1, "%s: %s: no 64-byte line read by one middle segment alone", name, tag);
      rule = new(0, line, line + 64'd64, 2'b11, -1, 1);
      env.axi.add_rule(rule);
      ebt_tx_stop::pay_error(env.sb, env.model.tx_cnt, q.abs_q, k);
      env.host.sends_expect(env.host.last_send_id, $sformatf("prefix:%0d", k));
    end
    fa = q.ring_base + 64'(16 * nbuf);
    env.host.tx_doorbell(q);
    t_db = g_cycle;
    what = "refused by the source check";
    if (fk == 1) what = $sformatf("with a read error in segment %0d", k);
    $display("%s: %s: queue %0d port %0d: send of %0d segments (MSS %0d, %s, %0d buffers) %s",
             name, tag, q.abs_q, p, nseg, mss, v6 ? "IPv6" : "IPv4", nbuf, what);
    // The plain packets: never before the send's descriptors were read (so that their read
    // is one of its own), then `delay` cycles after the send's doorbell, or `after_cut`
    // cycles after the tap shows the failed send's end cut, or in calibration once txoff has
    // taken the send's end.
    begin
      longint unsigned t0;
      t0 = g_cycle;
      while (watch.reads_in(fa - 64'd16, fa) == 0 && g_cycle - t0 < 20000) wait_cycles(2);
      if (calib) begin
        while (ebt_stop_log::send_end_take(-1) < 0 && g_cycle - t0 < 60000) wait_cycles(4);
        if (ebt_stop_log::send_end_take(-1) < 0)
          bad($sformatf("%s: calibration: txoff never took the failed send's end", tag));
        wait_cycles(100);
      end else if (after_cut >= 0) begin
        longint tc;
        tc = -1;
        while (tc < 0 && g_cycle - t0 < 60000) begin
          tc = ebt_stop_log::send_end_charge(-1);
          if (tc < 0) wait_cycles(1);
        end
        if (tc < 0) bad($sformatf("%s: the failed send's end was never cut", tag));
        while (g_cycle < tc + longint'(after_cut)) wait_cycles(1);
      end else begin
        while (g_cycle < t_db + longint'(delay)) wait_cycles(1);
      end
    end
    // The descriptors after the send answer SLVERR: the rule is planted once the send's own
    // descriptor read is answered, since on Dual a beat of that read may also span them.
    begin
      longint unsigned t0;
      t0 = g_cycle;
      while (ring_reads(q) > 0 && g_cycle - t0 < 20000) wait_cycles(1);
    end
    rule = new(0, fa, fa + 64'd16, 2'b10);
    env.axi.add_rule(rule);
    plain(q, $sformatf("%s_f", tag));
    plain(q, $sformatf("%s_g", tag));
    t_pre = g_cycle;
    env.host.tx_doorbell(q);
    t_dbf = g_cycle;
    wait_stop(40000, t_stop);
    if (t_stop < 0) bad($sformatf("%s: the queue never stopped", tag));
    // The model: the queue stops at the first descriptor of the failing beat; the send's
    // descriptors were read before the plain packets were rung, so the failing read is one
    // issued after that doorbell, and starts at the first plain packet.
    read_first = nbuf;
    foreach (watch.ar_addr[i])
      if (watch.ar_cycle[i] > longint'(t_pre) && watch.ar_addr[i] >= q.ring_base &&
        watch.ar_addr[i] <= fa && watch.ar_addr[i] + 64'(watch.ar_bytes[i]) > fa)
        read_first = int'((watch.ar_addr[i] - q.ring_base) >> 4);
    stop_idx = env.model.desc_fail_index(q, read_first, nbuf);
    nkeep    = ebt_tx_stop::packets_before(env.sb, q.abs_q, stop_idx);
    ebt_tx_stop::keep_first(env.sb, q.abs_q, nkeep);
    wait_q(q.abs_q, 1, nfr, ncq);
    // Where the stop fell relative to the failed send's end.
    t_probe = ebt_stop_log::probe_grant();
    t_cut   = ebt_stop_log::send_end_charge(t_probe);
    t_take  = ebt_stop_log::send_end_take(t_probe);
    if (t_stop < 0 || t_cut < 0 || t_take < 0) begin
      cls   = 3;
      cls_s = "not placed (no stop, or the send's end never cut or taken)";
    end else if (t_stop < t_cut) begin
      cls   = 0;
      cls_s = "before the send's end was cut";
    end else if (t_stop < t_take) begin
      cls   = 1;
      cls_s = "between the end's cut and txoff's take";
    end else begin
      cls   = 2;
      cls_s = "after txoff took the end";
    end
    $display("%s: %s: doorbell %0d, plain packets rung at +%0d, end cut at +%0d, taken at +%0d, %s",
             name, tag, t_db, t_dbf - t_db, (t_cut < 0) ? -1 : t_cut - longint'(t_db),
             (t_take < 0) ? -1 : t_take - longint'(t_db),
             $sformatf("stop at +%0d: %s", (t_stop < 0) ? -1 : t_stop - longint'(t_db), cls_s));
    if (nfr + ncq > 0) begin
      bad($sformatf("%s: stop %s: %0d frames, %0d completions missing", tag, cls_s, nfr, ncq));
      ebt_stop_log::dump(tag);
      give_up(q.abs_q);
    end
    wait_cycles(Settle);
    for (int i = 1; i < 4; i++)
      if (env.mem.rd128(q.cq_base + 64'(16 * i)) != 128'h0)
        bad($sformatf("%s: completion in ring entry %0d after the send's", tag, i));
    if (t_stop >= 0) check_no_grant_after(tag, t_stop);
    // Q_STATUS: the first error qm took. A failed send's payload error is reported with the
    // send's last job, never before its end is cut; else the descriptor error is first.
    void'(ebt_stop_log::first_qerr(src, cause, idx));
    exp_cause = int'(ebt_pkg::QERR_DESC_RD);
    exp_idx   = stop_idx;
    if (src == TAP_SRC_TXDMA && fk == 1 && (cls == 1 || cls == 2)) begin
      exp_cause = int'(ebt_pkg::QERR_PAY_RD);
      exp_idx   = 0;
    end else if (src != TAP_SRC_DFETCH) begin
      what = ebt_stop_log::src_name(src);
      bad($sformatf("%s: the first error report qm took is %s's, expected dfetch's", tag, what));
    end
    if (cls == 1 && src == TAP_SRC_DFETCH) n_win[fk]++;
    if (src >= 0 && (cause != exp_cause || idx != exp_idx)) begin
      what = $sformatf("cause %0d index %0d", exp_cause, exp_idx);
      bad($sformatf("%s: reported cause %0d index %0d, expected %s", tag, cause, idx, what));
    end
    q_status(q.rel, st);
    if (!ebt_tx_stop::q_status_ok(st, exp_cause, exp_idx))
      bad($sformatf(
          "%s: Q_STATUS %08h, expected error, cause %0d, index %0d", tag, st, exp_cause, exp_idx));
    err_after(tag, exp_cause, cnt0, ev0);
    disable_q(tag, q, exp_cause, exp_idx);
    env.axi.rules.delete();
    if (calib) begin
      cal_cut[fk]  = (t_cut < 0) ? -1 : t_cut - longint'(t_db);
      cal_take[fk] = (t_take < 0) ? -1 : t_take - longint'(t_db);
      if (fk == 0 && t_stop >= 0) cal_lat = t_stop - longint'(t_dbf);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Random rounds
  // ---------------------------------------------------------------------------------------
  task round_rand(int r);
    int kind;
    int p;
    int mss;
    int ns;
    int pay;
    int nbuf;
    int hdr;
    bit v6;
    string tag;
    kind = int'(env.rng.range(0, 2));
    p    = int'(env.rng.range(0, env.cfg.num_ports - 1));
    v6   = env.rng.chance(40);
    hdr  = v6 ? 86 : 66;  // with up to three words of TCP options
    mss  = int'(env.rng.range(64, int'(env.cfg.max_frame) - hdr));
    ns   = int'(env.rng.range(3, 24));
    pay  = (ns - 1) * mss + int'(env.rng.range(1, mss));
    nbuf = int'(env.rng.range(1, 8));
    tag  = $sformatf("rand%0d", r);
    if (kind == 0) begin
      round_cmpl(tag, 2, p, mss, pay, v6, nbuf, int'(env.rng.range(0, 600)), int'(env.rng.range(0, 2
                 )), 0);
    end else begin
      longint hi;
      hi = (cal_take[kind-1] > 0 && cal_lat > 0) ? cal_take[kind-1] - cal_lat + 300 : 2000;
      if (hi < 100) hi = 100;
      // The plain packets rung at a random time after the send, or soon after its end's cut.
      if (env.rng.chance(50))
        round_fail(tag, 2, p, kind - 1, mss, pay, v6, nbuf, int'(env.rng.range(20, int'(hi))), -1,
                   0);
      else round_fail(tag, 2, p, kind - 1, mss, pay, v6, nbuf, 0, int'(env.rng.range(0, 300)), 0);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  virtual task run();
    int nsweep;
    int nrand;
    int mss1;
    int ns1;
    int mss2;
    int ns2;
    int wl[3];
    if (!$value$plusargs("sweep=%d", nsweep)) nsweep = 6;
    if (!$value$plusargs("rand_rounds=%d", nrand)) nrand = 6;
    if (nsweep < 2) $fatal(1, "%s: +sweep=%0d: at least 2 rounds per failure", name, nsweep);
    mss1 = (env.cfg.cfg_sel == 1) ? 536 : 100;
    ns1  = (env.cfg.cfg_sel == 1) ? 40 : 250;
    mss2 = (env.cfg.cfg_sel == 1) ? 536 : 100;
    ns2  = (env.cfg.cfg_sel == 1) ? 20 : 150;
    if (env.cfg.cfg_sel == 1) wl = '{0, 600, 1200};
    else wl = '{0, 200, 400};
    env.axi.set_fixed_latency(20, 200);
    watch = new(env.cfg.beat_bytes);
    env.axi.add_listener(watch);
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 3, 1, 1, stream_of(1));
    env.host.pf_assign(2, 4, int'(env.cfg.num_ports), 2, 1, stream_of(2));
    begin
      bit [48:0] macs[$];
      bit [12:0] vids[$];
      macs = '{{1'b1, MacA}};
      vids = '{};
      env.host.pf_sav(1, 1, 1, macs, vids);
    end
    env.host.msi_setup(1, 0);
    env.host.msi_setup(1, 15);
    env.host.reg_wr(1, R_FN_EVENT_VEC, 32'd15);
    env.host.msi_setup(2, 0);
    for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
      ebt_q_state bq;
      env.host.q_setup(2, p, 0, 6, 6, p, 0, 1, 0, bq);
      by_q.push_back(bq);
    end
    for (int i = 0; i < 3 + 2 + 2 * nsweep + nrand; i++) begin
      ring_pool.push_back(env.host.alloc(1, 1024, 64));
      cq_pool.push_back(env.host.alloc(1, 1024, 64));
    end
    // Every buffer of function 1 lies above the rings: payload reads answered after 300.
    env.axi.add_rd_latency(env.host.next_free[1], ebt_host_drv::fn_base(1) + 64'h0FF0_0000, PayLat,
                           PayLat);
    by_on      = 1;
    by_running = 1;
    fork
      env.host.poll_loop();
      bystander();
    join_none
    wait_cycles(200);
    // 1. Completion write error of the plain packet before a send, stop between segments.
    for (int i = 0; i < 3; i++)
      round_cmpl($sformatf("cmpl%0d", i), 0, 0, mss1, (ns1 - 1) * mss1 + mss1 / 2, i == 2, 4, wl[i],
                 2, 1);
    // 2. A failed send, then a descriptor read error: calibration, then a sweep of the
    // plain packets' doorbell over the failed send's end.
    round_fail("cal_denied", 1, 0, 0, mss2, (ns2 - 1) * mss2 + mss2 / 3, 0, 4, 0, -1, 1);
    k_want = int'(env.rng.range(ns2 / 4, ns2 / 2));
    round_fail("cal_rderr", 1, 0, 1, mss2, (ns2 - 1) * mss2 + mss2 / 3, 0, 4, 0, -1, 1);
    if (cal_lat < 0 || cal_cut[0] < 0 || cal_take[0] < 0 || cal_cut[1] < 0 || cal_take[1] < 0)
      bad($sformatf(
          "calibration incomplete: cut %0d/%0d, take %0d/%0d, latency %0d",
          cal_cut[0],
          cal_cut[1],
          cal_take[0],
          cal_take[1],
          cal_lat
          ));
    $display("%s: calibration: end cut at +%0d/+%0d, taken at +%0d/+%0d (%s), %s +%0d", name,
             cal_cut[0], cal_cut[1], cal_take[0], cal_take[1], "source denied/read error",
             "stop after the plain packets' doorbell", cal_lat);
    // Per failure: a third of the rounds rung at times before the calibrated cut, the others
    // at offsets after the observed cut from 0 to past the calibrated take.
    for (int fk = 0; fk < 2; fk++) begin
      int nb;
      longint w;
      string kn;
      nb = (nsweep + 2) / 3;
      w  = (cal_take[fk] > 0 && cal_cut[fk] > 0) ? cal_take[fk] - cal_cut[fk] - cal_lat : 300;
      if (w < 0) w = 0;
      kn = "denied";
      if (fk == 1) kn = "rderr";
      for (int j = 0; j < nsweep; j++) begin
        longint d;
        longint off;
        d   = -1;
        off = -1;
        if (j < nb) begin
          d = (cal_cut[fk] > 0) ? cal_cut[fk] - cal_lat - 60 - 90 * longint'(j) : 200;
          if (d < 20) d = 20;
        end else if (nsweep - nb > 1) begin
          off = (w + 60) * longint'(j - nb) / longint'(nsweep - nb - 1);
        end else begin
          off = 0;
        end
        round_fail($sformatf("%s%0d", kn, j), 1, 0, fk, mss2, (ns2 - 1) * mss2 + mss2 / 3,
                   j % 2 == 1, 4, int'(d), int'(off), 0);
      end
    end
    // 3. Random rounds.
    k_want = -1;
    for (int r = 0; r < nrand; r++) round_rand(r);
    by_on = 0;
    while (by_running) wait_cycles(10);
    wait_done();
    $display("%s: %0d rounds; %0d completion-error stops between segments; %0d and %0d %s", name,
             n_rounds, n_mid, n_win[0], n_win[1],
             "failed-send stops between the end's cut and its take (source denied, read error)");
    if (n_mid == 0) bad("no completion-error stop fell between a send's segments");
    if (n_win[0] == 0 || n_win[1] == 0)
      bad($sformatf(
          "no stop between a failed send's end cut and take (%0d, %0d rounds)", n_win[0], n_win[1]
          ));
    if (n_bad > 0) $fatal(1, "%s: %0d checks failed", name, n_bad);
    finish();
  endtask
endclass
