// ebt_test_flr_rss_refresh: a function-level reset requested while the function's RSS
// shadow refresh runs (classifier page, "RSS key and table: shadow and active copies", its
// function-level reset paragraph; register map, RSS_*). Function 1 (three RX queues) and
// function 2 (four) steer their frames by RSS; function 2 receives random TCP and UDP frames
// over IPv4 and IPv6 on every port throughout, each predicted with its own key and table and
// checked. Each round: function 1's frames are checked against its current tables; its
// queues are taken from the scoreboard, its frames flow unpredicted, a new key and table are
// written into its shadow, short frames of function 2 are queued on every port, and
// RSS_COMMIT and the reset request (FN_CTRL of the function, or FN_FLR of the PF) are
// written back to back on the register port (the second lag cycles after the first), so
// that flr_active rises while the commit's refresh runs (the words + 1 cycles after the
// commit's acceptance, words = max(rss_table / 2, 10)). Then function 2's RSS_KEY and
// RSS_IND words, read from right after the request, hold its own values; a
// shadow write of function 1 during its reset is ignored; after done every RSS register of
// function 1 reads its reset value (key, table and RSS_CTRL zero, RSS_COMMIT zero: copy 0
// active, not busy) with the rest of the reset state. Function 1's unpredicted frames flow
// on through its reset and after done (two more frames and up to 200 cycles) before its
// queues are set up again; in rounds 0 and 2 its payload, completion and MSI writes are withheld from just
// before the commit until 300 to 1,500 cycles after the shadow writes, so that the drain
// waits and frames are refused between the request and the scrub request. Each of these
// frames is admitted, or refused and counted on RX_DEFQ (queue 0), in the incarnation of the
// side of the scrub request on which it is decided (ebt_test_isol::flr_settle_drops): after
// done, function 1's RX drop counters (function and queues 0 to 2) must count every frame
// decided for certain after the scrub request, none decided for certain before it, and any
// number of those in the window between; the counts read then resolve the window, and every
// later read of them is exact. Set up again, function 1's frames are
// steered by copy 0 as scrubbed (RSS_CTRL set without a commit: hash 0, queue 0), then by
// copy 1 after a partial shadow write and a commit (the image's zeros elsewhere), then by a
// whole new key and table. The testbench taps the commit's acceptance A, the first cycle R
// of flr_active and every header record; a round is in the window when A < R <= A + words
// + 1. The run fails unless a round is (the first, at lag 0, is aimed there), a shadow write
// reached function 1 in its reset, a frame of function 2 was classified and a word of
// function 2 read (its AR accepted) from A to the latest end of the scrub (A + 3 * words +
// 1) of some round, and some frame of function 1 was refused for certain before a scrub
// request and some other decided for certain after one.
// Plusargs: +rounds=N (default 3).
class ebt_test_flr_rss_refresh extends ebt_test_isol;
  localparam bit [47:0] MAC_1 = 48'h02_00_00_00_00_01;
  localparam bit [47:0] MAC_2 = 48'h02_00_00_00_00_02;
  localparam int NQ1 = 3;  // function 1's RX queues
  localparam int NQ2 = 4;  // function 2's RX queues

  ebt_q_state aq[$];
  ebt_q_state bq[$];
  int words;  // the refresh's words, max(rss_table / 2, 10)
  int nt;  // indirection entries
  bit stop_f2 = 0;
  bit f1_flow = 0;  // function 1's frames sent without prediction
  bit stop_f1 = 0;
  int n_tag = 0;
  int n_f2 = 0;
  int n_f1 = 0;
  int n_f1_free = 0;
  int n_in_window = 0;
  int n_ignored = 0;  // rounds whose shadow writes reached the function in reset
  int n_f2_reads = 0;
  int n_f2_reads_in = 0;  // ... of them with their AR before the latest end of the scrub
  int n_f2_window = 0;  // function 2's header records during a refresh and scrub of function 1
  int sent_fn[2][$];  // per port, the function of every frame sent since the taps were on

  function new(ebt_env e);
    super.new(e, "flr_rss_refresh");
  endfunction

  // A random TCP or UDP frame over IPv4 or IPv6 to dmac, tagged, with 18 to pay_max payload
  // bytes.
  function ebt_frame rss_frame(bit [47:0] dmac, int pay_max = 200);
    ebt_pkt_build b = new();
    byte unsigned d[$];
    byte unsigned pay[$];
    ebt_frame fr = new();
    b.dmac  = dmac;
    b.v6    = env.rng.chance(40);
    b.udp   = env.rng.chance(50);
    b.sport = 16'(env.rng.next32());
    b.dport = 16'(env.rng.next32());
    b.src4  = env.rng.next32();
    b.dst4  = env.rng.next32();
    for (int i = 0; i < int'(env.rng.range(18, pay_max)); i++) pay.push_back(8'(env.rng.next32()));
    pay[0] = 8'(dmac[7:0]);
    pay[1] = 8'(n_tag >> 16);
    pay[2] = 8'(n_tag >> 8);
    pay[3] = 8'(n_tag);
    b.build(d, pay, env.rng);
    fr.data = d;
    fr.name = $sformatf("f%0d_%0d", dmac[7:0], n_tag);
    n_tag++;
    return fr;
  endfunction

  // Frame fr of function f through the model and the admission model (f_pred) or not, on
  // port p; its function noted in the port's order (the order of its header records).
  function void send(ebt_frame fr, int f, int p, bit f_pred);
    sent_fn[p].push_back(f);
    if (f == 2) n_f2++;
    else if (f_pred) n_f1++;
    else n_f1_free++;
    if (f_pred) void'(send_rx_adm(fr, p));
    else begin
      fr.port = p;
      env.mac_rx[p].send(fr);
    end
  endfunction

  function int pending(const ref ebt_q_state qs[$]);
    int n;
    n = 0;
    foreach (qs[i])
    if (env.sb.rx_exp.exists(qs[i].abs_q))
      for (int p = 0; p < 2; p++) n += env.sb.rx_exp[qs[i].abs_q][p].size();
    return n;
  endfunction

  // Function 2's frames on every port, predicted and checked, until stop_f2.
  task f2_traffic();
    int k;
    k = 0;
    while (!stop_f2) begin
      int p;
      p = k % int'(env.cfg.num_ports);
      while (pending(bq) >= 4 || env.mac_rx[p].q.size() > 1) wait_cycles(4);
      foreach (bq[i]) rx_sync(bq[i]);
      send(rss_frame(MAC_2), 2, p, 1);
      k++;
      wait_cycles(int'(env.rng.range(40, 100)));
    end
  endtask

  // Function 1's frames, not predicted, while f1_flow is set (around its commit and reset),
  // recorded with the queue a refusal counts on (RX_DEFQ: RSS is held off in the reset and
  // scrubbed by it).
  task f1_free_traffic();
    int k;
    k = 0;
    while (!stop_f1) begin
      if (f1_flow) begin
        int p;
        ebt_frame fr;
        p = k % int'(env.cfg.num_ports);
        while (env.mac_rx[p].q.size() > 1) wait_cycles(4);
        if (!f1_flow) continue;
        fr = rss_frame(MAC_1);
        flr_drops.add(1, fr, env.model.fn[1].rxq_base + env.model.fn[1].def_rxq);
        send(fr, 1, p, 0);
        k++;
        wait_cycles(int'(env.rng.range(60, 150)));
      end else wait_cycles(10);
    end
  endtask

  // n frames of function 1, predicted with its tables as the model holds them, spaced; every
  // one waited for.
  task f1_frames(int n);
    for (int k = 0; k < n; k++) begin
      foreach (aq[i]) rx_sync(aq[i]);
      send(rss_frame(MAC_1), 1, k % int'(env.cfg.num_ports), 1);
      wait_cycles(int'(env.rng.range(80, 160)));
    end
    foreach (aq[i]) wait_q_delivered(aq[i], 200000);
    foreach (aq[i]) rx_sync(aq[i]);
  endtask

  // Function f's key and table in the model, written into its shadow and committed by the
  // driver's sequence, RSS enabled.
  task new_tables(int f, int nq);
    byte unsigned key[40];
    int ind[128];
    random_key(key);
    for (int i = 0; i < 128; i++) ind[i] = (i < nt) ? int'(env.rng.range(0, nq - 1)) : 0;
    for (int i = 0; i < nq && i < nt; i++) ind[i] = i;
    env.host.set_rss(f, key, ind, 1);
  endtask

  // One of function 2's RSS_KEY or RSS_IND words against its committed values; ar is the
  // cycle its AR was accepted.
  task f2_read_check(output longint unsigned ar);
    bit [31:0] v;
    bit [31:0] e;
    ebt_fn_state s;
    s = env.model.fn[2];
    if (env.rng.chance(50)) begin
      int i;
      i = int'(env.rng.range(0, 9));
      env.host.reg_rd(2, R_RSS_KEY + 4 * i, v);
      e = {s.rss_key[4*i], s.rss_key[4*i+1], s.rss_key[4*i+2], s.rss_key[4*i+3]};
      expect_eq($sformatf("RSS_KEY[%0d] of function 2 during function 1's reset", i), v, e);
    end else begin
      int w;
      w = int'(env.rng.range(0, nt / 2 - 1));
      env.host.reg_rd(2, R_RSS_IND + 4 * w, v);
      e = (32'(s.rss_ind[2*w+1]) << 16) | 32'(s.rss_ind[2*w]);
      expect_eq($sformatf("RSS_IND[%0d] of function 2 during function 1's reset", w), v, e);
    end
    ar = env.axil.last_rd_cycle;
    n_f2_reads++;
  endtask

  // Function 1's queues set up again after its reset, with buffers.
  task f1_queues();
    aq.delete();
    env.host.msi_setup(1, 0);
    for (int q = 0; q < NQ1; q++) begin
      ebt_q_state qs;
      env.host.q_setup(1, q, 1, 8, 8, 11, 0, 4, 8, qs);
      env.host.rx_post(qs, 1 << qs.ring_log2);
      env.host.rx_doorbell(qs);
      aq.push_back(qs);
    end
  endtask

  task rss_commit_read(string when, bit [31:0] exp);
    bit [31:0] v;
    int t;
    t = 0;
    // A commit's refresh runs words + 1 cycles: [31] clears by then.
    do begin
      env.host.reg_rd(1, R_RSS_COMMIT, v);
      if (++t > 20) break;
    end while (v[31]);
    expect_eq($sformatf("RSS_COMMIT of function 1 %s", when), v, exp);
  endtask

  task round(int k, int lag, bit by_pf);
    byte unsigned key[40];
    int c0;
    int r0;
    longint a;
    longint r;
    bit [31:0] st;
    bit [31:0] flr;
    bit [31:0] ign_key;
    bit [31:0] ign_ind;
    int ki;
    int wi;
    int nh;
    longint unsigned at;
    longint unsigned f2_ar[4];
    bit hold;
    int t;
    int n0;
    hold = (k % 2 == 0);
    // Function 1's frames with its tables before the round.
    f1_frames(8);
    // Its queues leave the scoreboard and the poller; its frames flow unpredicted.
    foreach (aq[i]) drop_queue(aq[i]);
    f1_flow = 1;
    // A new key and table in the shadow (the copy the commit makes active).
    random_key(key);
    for (int i = 0; i < 10; i++)
      env.host.reg_wr(1, R_RSS_KEY + 4 * i, {key[4*i], key[4*i+1], key[4*i+2], key[4*i+3]});
    for (int w = 0; w < nt / 2; w++)
      env.host.reg_wr(1, R_RSS_IND + 4 * w, (32'(env.rng.range(0, NQ1 - 1
                      )) << 16) | 32'(env.rng.range(0, NQ1 - 1)));
    wait_cycles(int'(env.rng.range(100, 300)));
    if (hold) begin
      // Function 1's writes withheld until one of them is outstanding: its drain then waits.
      env.axi.add_wr_withhold(ebt_host_drv::fn_base(1), ebt_host_drv::fn_base(2));
      t = 0;
      while (env.axi.withheld_writes() == 0) begin
        wait_cycles(4);
        if (++t > 20000) $fatal(1, "%s: round %0d: no write of function 1 withheld", name, k);
      end
    end
    if (by_pf) env.host.reg_wr(0, R_FSEL, 32'd1);
    // Short frames of function 2 on every port just ahead of the commit, so that some are
    // classified during the refresh and the scrub.
    for (int b = 0; b < 3; b++)
      for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
        foreach (bq[i]) rx_sync(bq[i]);
        send(rss_frame(MAC_2, 40), 2, p, 1);
      end
    c0 = g_commit_cyc.size();
    r0 = g_flr_rise_cyc.size();
    if (by_pf) env.host.reg_wr_pair(1, R_RSS_COMMIT, 32'h1, 0, R_FN_FLR, 32'h1 << FLR_REQ, lag);
    else env.host.reg_wr_pair(1, R_RSS_COMMIT, 32'h1, 1, R_FN_CTRL, 32'h1, lag);
    meter.start(1, env.model.fn[1].stream_id, env.axil.last_wr_cycle);
    tx_watch.start(1);
    env.model.fn[1].in_reset = 1;
    rxb.set_off(1, 1);
    // Function 2's words during function 1's refresh and scrub.
    for (int i = 0; i < 4; i++) f2_read_check(f2_ar[i]);
    // Shadow writes of function 1 in its reset: answered and ignored (they wait for its
    // scrub); FN_STATUS read after them tells whether the reset was still under way.
    ki      = int'(env.rng.range(0, 9));
    wi      = int'(env.rng.range(0, nt / 2 - 1));
    ign_key = env.rng.next32() | 32'h1;
    ign_ind = 32'h0001_0001;
    env.host.reg_wr(1, R_RSS_KEY + 4 * ki, ign_key);
    env.host.reg_wr(1, R_RSS_IND + 4 * wi, ign_ind);
    env.host.reg_rd(1, R_FN_STATUS, st);
    if (hold) begin
      wait_cycles(int'(env.rng.range(300, 1500)));
      $display("%s: [%0d] round %0d: %0d withheld writes of function 1 released", name, g_cycle, k,
               env.axi.withheld_writes());
      env.axi.release_writes();
    end
    flr_wait(1, FLR_DRAIN_CYCLES + 40000, flr, at);
    if (flr[FLR_TIMEOUT]) $fatal(1, "%s: FN_FLR.timeout set, the drain should finish", name);
    flr_check_bound(1);
    env.model.fn[1].in_reset = 0;
    rxb.set_off(1, 0);
    flr_model(1);
    foreach (aq[i]) void'(rxb.release_queue(aq[i].abs_q));
    begin
      int qs[$];
      foreach (aq[i]) qs.push_back(aq[i].abs_q);
      rxb.clear_counts(1, qs);
    end
    // Function 1's frames flow on into its new incarnation (its queues disabled), two more
    // and up to 200 cycles, then stop; once every one is decided they are sorted by the side
    // of the scrub request.
    n0 = n_f1_free;
    t  = 0;
    while (n_f1_free < n0 + 2) begin
      wait_cycles(10);
      if (++t > 20000) $fatal(1, "%s: round %0d: function 1's frames stopped", name, k);
    end
    wait_cycles(int'(env.rng.range(0, 200)));
    f1_flow = 0;
    t       = 0;
    while (!flr_drops.decided(
      1, longint'(g_cycle)
    )) begin
      wait_cycles(10);
      if (++t > 20000) $fatal(1, "%s: round %0d: function 1's frames not decided", name, k);
    end
    flr_settle_drops(1);
    // Where the reset landed.
    a = -1;
    r = -1;
    for (int i = c0; i < g_commit_cyc.size(); i++)
      if (g_commit_fn[i] == 1) begin
        a = longint'(g_commit_cyc[i]);
        break;
      end
    for (int i = r0; i < g_flr_rise_cyc.size(); i++)
      if (g_flr_rise_fn[i] == 1) begin
        r = longint'(g_flr_rise_cyc[i]);
        break;
      end
    if (a < 0 || r < 0)
      $fatal(1, "%s: round %0d: commit (%0d) or flr_active rise (%0d) not seen", name, k, a, r);
    // Function 2's header records from A to the latest end of the refresh and of function
    // 1's scrub after it (A + words + 1 + 2 * words).
    nh = 0;
    for (int p = 0; p < int'(env.cfg.num_ports); p++)
      foreach (g_hdr_cyc[p][i]) begin
        if (i >= sent_fn[p].size())
          $fatal(1, "%s: header record %0d on port %0d without a frame sent", name, i, p);
        if (sent_fn[p][i] == 2 && longint'(g_hdr_cyc[p][i]) >= a &&
          longint'(g_hdr_cyc[p][i]) <= a + 3 * words + 1)
          nh++;
      end
    n_f2_window += nh;
    foreach (f2_ar[i]) if (longint'(f2_ar[i]) <= a + 3 * words + 1) n_f2_reads_in++;
    $display("%s: round %0d (%s, lag %0d): commit accepted at %0d, flr_active from %0d (%0d %s",
             name, k, by_pf ? "FN_FLR" : "FN_CTRL", lag, a, r, r - a,
             $sformatf("cycles later, refresh window %0d): %s; %0d %s A..A+%0d", words + 1,
                       (r > a && r <= a + words + 1) ? "inside" : "outside", nh,
                       "header records of function 2 in", 3 * words + 1));
    if (r > a && r <= a + words + 1) n_in_window++;
    // Function 1's RSS registers read their reset values (the shadow writes were ignored
    // when FN_STATUS still showed the reset busy after them).
    if (st[0]) n_ignored++;
    else begin
      $display("%s: round %0d: the reset ended before the shadow writes; written back to 0", name,
               k);
      env.host.reg_wr(1, R_RSS_KEY + 4 * ki, 32'h0);
      env.host.reg_wr(1, R_RSS_IND + 4 * wi, 32'h0);
    end
    flr_check_state(1, 32'd2048, 16'h0);
    check_rx_drops("after its reset", 1, '{0, 1, 2});
    rss_commit_read("after its reset", 32'h0);
    // Set up again. Copy 0, as scrubbed, with RSS enabled and no commit: hash 0, entry 0.
    f1_queues();
    env.host.reg_wr(1, R_RSS_CTRL, 32'h1);
    env.model.fn[1].rss_en = 1;
    f1_frames(6);
    // Copy 1 after a partial shadow write and a commit: the image with those words.
    for (int j = 0; j < 3; j++) begin
      int i;
      bit [31:0] w;
      i = int'(env.rng.range(0, 9));
      w = env.rng.next32();
      env.host.reg_wr(1, R_RSS_KEY + 4 * i, w);
      {env.model.fn[1].rss_key[4*i], env.model.fn[1].rss_key[4*i+1],
       env.model.fn[1].rss_key[4*i+2], env.model.fn[1].rss_key[4*i+3]} = w;
    end
    for (int j = 0; j < 2; j++) begin
      int w;
      w                              = int'(env.rng.range(0, nt / 2 - 1));
      env.model.fn[1].rss_ind[2*w]   = int'(env.rng.range(0, NQ1 - 1));
      env.model.fn[1].rss_ind[2*w+1] = int'(env.rng.range(0, NQ1 - 1));
      env.host.reg_wr(
        1, R_RSS_IND + 4 * w,
        (32'(env.model.fn[1].rss_ind[2*w+1]) << 16) | 32'(env.model.fn[1].rss_ind[2*w]));
    end
    env.host.reg_wr(1, R_RSS_COMMIT, 32'h1);
    rss_commit_read("after the first commit since its reset", 32'h100);
    f1_frames(6);
    // A whole new key and table by the driver's sequence.
    new_tables(1, NQ1);
    rss_commit_read("after the second commit since its reset", 32'h0);
    f1_frames(10);
  endtask

  virtual task run();
    int r;
    int sc;
    int nr;
    r     = rxb.r_cells;
    sc    = (env.cfg.cfg_sel == 1) ? 1 : 2;
    nt    = int'(env.cfg.rss_table);
    words = (nt / 2 > 10) ? nt / 2 : 10;
    if (!$value$plusargs("rounds=%d", nr)) nr = 3;
    env.axi.wr_min = 10;
    env.axi.wr_max = 100;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, NQ1, stream_of(1));
    env.host.pf_assign(2, 2, 1, 1 + NQ1, NQ2, stream_of(2));
    // Function 2 has room for the reservations of back-to-back frames (receive buffer page,
    // "Admission"); function 1's frames are spaced when predicted.
    rxb_program(0, 1, 2 * sc * r, 0);
    rxb_program(0, 2, 7 * sc * r, 0);
    env.host.pf_set_rx_miss(0);
    env.host.pf_set_defq(1, 0);
    env.host.pf_set_defq(2, 0);
    env.host.pf_filter_add(MAC_1, 0, 0, 64'h2);
    env.host.pf_filter_add(MAC_2, 0, 0, 64'h4);
    env.host.msi_setup(0, 15);
    env.host.reg_wr(0, R_FN_EVENT_VEC, 32'd15);
    env.host.msi_setup(2, 0);
    for (int q = 0; q < NQ2; q++) begin
      ebt_q_state qs;
      env.host.q_setup(2, q, 1, 8, 8, 11, 0, 4, 8, qs);
      env.host.rx_post(qs, 1 << qs.ring_log2);
      env.host.rx_doorbell(qs);
      bq.push_back(qs);
    end
    f1_queues();
    new_tables(1, NQ1);
    new_tables(2, NQ2);
    g_hdr_cyc[0].delete();
    g_hdr_cyc[1].delete();
    g_commit_cyc.delete();
    g_commit_fn.delete();
    g_flr_rise_cyc.delete();
    g_flr_rise_fn.delete();
    g_cls_tap_on = 1;
    fork
      env.host.poll_loop();
      f2_traffic();
      f1_free_traffic();
    join_none
    for (int k = 0; k < nr; k++) begin
      int lag;
      lag = (k == 0) ? 0 : int'(env.rng.range(0, words / 2));
      round(k, lag, k % 2 == 1);
    end
    stop_f2 = 1;
    stop_f1 = 1;
    wait_cycles(500);
    wait_done(200000);
    g_cls_tap_on = 0;
    foreach (bq[i]) rx_sync(bq[i]);
    foreach (aq[i]) rx_sync(aq[i]);
    check_rx_drops("at the end", 2, '{0, 1, 2, 3});
    check_rx_drops("at the end", 1, '{0, 1, 2});
    wait_cycles(1000);
    rxb_check("at the end", '{1, 2});
    expect_eq("RXB_FREE at the end (model)", rxb.free_cells(), rxb.cells_total);
    $display("%s: %0d of %0d rounds with the reset inside the refresh, %0d with the shadow %s",
             name, n_in_window, nr, n_ignored, "writes in the reset");
    $display("%s: %0d frames of function 2 classified during the refreshes and scrubs", name,
             n_f2_window);
    $display("%s: function 2: %0d frames, %0d RSS words read (%0d before the latest end of %s",
             name, n_f2, n_f2_reads, n_f2_reads_in, "a scrub)");
    $display("%s: function 1: %0d frames checked, %0d unpredicted; %0d register values checked",
             name, n_f1, n_f1_free, n_checks);
    if (n_in_window == 0) $fatal(1, "%s: no reset landed inside its commit's shadow refresh", name);
    if (n_ignored == 0) $fatal(1, "%s: no shadow write reached function 1 during its reset", name);
    if (n_f2_reads_in == 0)
      $fatal(1, "%s: no RSS word of function 2 read during a refresh and scrub", name);
    if (n_f2_window == 0)
      $fatal(1, "%s: no frame of function 2 classified during a refresh and scrub", name);
    $display(
      "%s: function 1's unpredicted frames: %0d decided before a scrub request (%0d %s), %s", name,
      flr_drops.n_before + flr_drops.n_old, flr_drops.n_old, "of them refused in the reset",
      $sformatf("%0d after one (new incarnation), %0d in a window", flr_drops.n_new,
                flr_drops.n_win));
    if (flr_drops.n_old == 0)
      $fatal(1, "%s: no frame of function 1 refused for certain before a scrub request", name);
    if (flr_drops.n_new == 0)
      $fatal(1, "%s: no frame of function 1 decided for certain after a scrub request", name);
    finish();
  endtask
endclass
