// ebt_test_isol: common steps of the function-level reset and receive isolation tests:
// the receive buffer's admission model, FLR request and completion (FN_FLR, FN_CTRL,
// FN_STATUS) with their cycles measured (ebt_flr_meter) and, for every reset, the check
// that no frame of the function's old incarnation ends on a TX wire after its done
// (ebt_flr_tx_watch, a sink of every MAC TX monitor), counter reads (STATS_* 64-bit
// pairs), receive-buffer register reads, filter commands with their status, and test frames
// that carry a unique tag. A reset's counters follow the statistics page: at its done the
// model drops every count of the function and of its queues (the events of the old
// incarnation, all generated before the scrub request when the drain completed) and predicts
// the new incarnation's exactly; after a drain time-out only the RX drops are predicted (the
// others are printed). Frames a test sends to a function around its reset without a
// prediction are recorded (flr_drops) and sorted by the side of the scrub request on which
// they are decided (flr_settle_drops): their drops count exactly, or within a window.
class ebt_test_isol extends ebt_test_base;
  localparam int R_FN_ERR_CAUSE = 'h04C;
  localparam int R_FN_ERR_COUNT = 'h050;
  localparam int R_FN_TXQ_INFO = 'h054;
  localparam int R_MBOX_CTRL = 'h05C;
  localparam int R_MBOX_OUT = 'h080;
  localparam int R_MBOX_IN = 'h0C0;
  localparam int R_STATS_QSEL = 'h400;
  localparam int R_STATS_Q_RX_PKTS = 'h428;
  localparam int R_STATS_Q_RX_DROPS = 'h438;
  localparam int R_STATS_FN_TX_PKTS = 'h450;
  localparam int R_STATS_FN_RX_PKTS = 'h468;
  localparam int R_STATS_FN_RX_DROPS = 'h478;
  localparam int R_MBOX_PF_CTRL = 'h854;
  localparam int R_TXS_WEIGHT = 'h888;
  localparam int R_FILT_MISSES = 'h924;
  localparam int R_MBOX_PF_IN = 'h9C0;
  // FN_FLR bits (PF region, FSEL).
  localparam int FLR_REQ = 0;
  localparam int FLR_DONE = 1;
  localparam int FLR_BUSY = 2;
  localparam int FLR_TIMEOUT = 3;
  // The specification's drain limit of a function-level reset, in core cycles.
  localparam int FLR_DRAIN_CYCLES = 65536;

  ebt_rxb_model rxb;
  ebt_flr_meter meter;
  ebt_flr_tx_watch tx_watch;  // no old frame of a reset function on the wire after its done
  ebt_flr_drops flr_drops;  // unpredicted frames to functions around their resets
  int n_checks = 0;  // register values compared with the model
  int flr_poll_gap = 8;  // cycles between FN_STATUS polls (the poller gets the bus)

  function new(ebt_env e, string n);
    super.new(e, n);
    rxb       = new(e.cfg);
    meter     = new();
    flr_drops = new();
    env.axi.add_listener(meter);
    // Ahead of the scoreboard, which takes each frame off its predictions.
    tx_watch = new(env.sb, env.model, env.cfg);
    for (int p = 0; p < int'(env.cfg.num_ports); p++) env.mac_tx[p].sinks.push_front(tx_watch);
    // These tests predict RX drops with their admission model and compare the drop counters
    // with it themselves (check_rx_drops); the end-of-test counter model does not see them.
    env.sb.cnt.drops_unknown = 1;
  endfunction

  // Counters of function f and of its queues that the end-of-test check cannot predict
  // exactly: traffic around a reset or a disable is tolerated, not predicted, and the
  // statistics scrub races the function's counter events still in flight. The frames to f
  // around the reset are not predicted, so neither are the port no-destination counters.
  // With keep_drops set the RX drop counters stay predicted.
  function void cnt_inexact(int f, bit keep_drops = 0);
    ebt_fn_state s;
    s                         = env.model.fn[f];
    env.sb.cnt.nodest_unknown = 1;
    for (int i = 0; i < ebt_cnt_model::NCNT; i++) begin
      if (keep_drops && i == ebt_cnt_model::C_RX_DROPS) continue;
      env.sb.cnt.mark_inexact(f, -1, i);
      for (int k = 0; k < s.txq_count; k++) env.sb.cnt.mark_inexact(f, s.txq_base + k, i);
      for (int k = 0; k < s.rxq_count; k++) env.sb.cnt.mark_inexact(f, s.rxq_base + k, i);
    end
  endfunction

  function void expect_eq(string what, longint unsigned got, longint unsigned exp);
    n_checks++;
    if (got != exp) $fatal(1, "%s: %s is %0d, expected %0d", name, what, got, exp);
  endfunction

  // A drop counter read got against the admission model: exp drops for certain and up to
  // maybe more from a reset's window (exact when maybe is zero).
  function void expect_drops(string what, longint unsigned got, longint unsigned exp,
                             longint unsigned maybe);
    if (maybe == 0) begin
      expect_eq(what, got, exp);
      return;
    end
    n_checks++;
    if (got < exp || got > exp + maybe)
      $fatal(
        1,
        "%s: %s is %0d, expected %0d to %0d (%0d in a reset's window)",
        name,
        what,
        got,
        exp,
        exp + maybe,
        maybe
      );
  endfunction

  // ---------------------------------------------------------------------------------------
  // Receive buffer
  // ---------------------------------------------------------------------------------------
  task rxb_program(int pool_cells, int f, int quota_cells, int pool_limit);
    env.host.reg_wr(0, R_RXB_POOL_SIZE, 32'(pool_cells));
    env.host.reg_wr(0, R_FSEL, 32'(f));
    env.host.reg_wr(0, R_RXB_QUOTA, 32'(quota_cells));
    env.host.reg_wr(0, R_RXB_POOL, 32'(pool_limit));
    rxb.pool_size = pool_cells;
    rxb.set_func(f, quota_cells, pool_limit);
  endtask

  // RXB_FREE, RXB_QUOTA and RXB_POOL of the listed functions against the model.
  task rxb_check(string when, int funcs[$]);
    bit [31:0] v;
    env.host.reg_rd(0, R_RXB_FREE, v);
    expect_eq($sformatf("RXB_FREE %s", when), v[15:0], rxb.free_cells());
    env.host.reg_rd(0, R_RXB_POOL_SIZE, v);
    expect_eq($sformatf("RXB_POOL_SIZE %s", when), v[15:0], rxb.pool_size);
    foreach (funcs[i]) begin
      env.host.reg_wr(0, R_FSEL, 32'(funcs[i]));
      env.host.reg_rd(0, R_RXB_QUOTA, v);
      expect_eq($sformatf("RXB_QUOTA of function %0d %s", funcs[i], when), v[15:0], rxb.get(
                rxb.quota, funcs[i]));
      env.host.reg_rd(0, R_RXB_POOL, v);
      expect_eq($sformatf("RXB_POOL of function %0d %s", funcs[i], when), v[15:0], rxb.get(
                rxb.pool_lim, funcs[i]));
    end
  endtask

  // Predict a received frame, pass each delivery through the admission model, queue the
  // frame on port p; returns the deliveries admitted.
  function int send_rx_adm(ebt_frame fr, int p);
    ebt_rx_expect xs[$];
    int n;
    fr.port = p;
    env.model.predict_rx(fr, xs);
    n = 0;
    foreach (xs[i]) begin
      // Frames of the queue already delivered have left the buffer.
      if (env.model.rxq.exists(xs[i].abs_q)) rx_sync(env.model.rxq[xs[i].abs_q]);
    end
    foreach (xs[i])
    if (rxb.admit(xs[i].func, xs[i].abs_q, xs[i].length)) begin
      env.sb.add_rx(xs[i]);
      n++;
    end
    env.mac_rx[p].send(fr);
    return n;
  endfunction

  // Frames of queue q that the scoreboard has seen delivered leave the admission model
  // (oldest first; the block frees them earlier, when their data has left on W).
  function void rx_sync(ebt_q_state q);
    int pend;
    pend = 0;
    if (env.sb.rx_exp.exists(q.abs_q))
      for (int p = 0; p < 2; p++) pend += env.sb.rx_exp[q.abs_q][p].size();
    while (rxb.held(q.abs_q) > pend) rxb.release_one(q.abs_q);
  endfunction

  // Wait until every predicted delivery to queue q has been seen.
  task wait_q_delivered(ebt_q_state q, longint unsigned limit);
    longint unsigned t0;
    int pend;
    t0 = g_cycle;
    forever begin
      pend = 0;
      if (env.sb.rx_exp.exists(q.abs_q))
        for (int p = 0; p < 2; p++) pend += env.sb.rx_exp[q.abs_q][p].size();
      if (pend == 0) return;
      if (g_cycle - t0 > limit)
        $fatal(
          1,
          "%s: %0d deliveries to RX queue %0d missing after %0d cycles",
          name,
          pend,
          q.abs_q,
          limit
        );
      wait_cycles(20);
    end
  endtask

  // Wait until both MAC drivers are idle and the last frame has had time to be decided.
  task rx_settle(int extra = 400);
    while (!env.mac_rx[0].idle() || !env.mac_rx[1].idle()) wait_cycles(10);
    wait_cycles(extra);
  endtask

  // ---------------------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------------------
  task rd64(int f, int off_lo, output longint unsigned v);
    bit [31:0] lo;
    bit [31:0] hi;
    env.host.reg_rd(f, off_lo, lo);
    env.host.reg_rd(f, off_lo + 4, hi);
    v = {hi, lo};
  endtask

  // Function f's RX drop counter and the RX drop counters of its queues rels against the
  // model. Drops in a reset's window (rxb.maybe_f) are accepted counted or not; when every
  // queue of f with such drops is among rels, the drops the reads show beyond the certain
  // ones must be as many on the function as on its queues, and the reads then become the
  // model's counts.
  task check_rx_drops(string when, int f, int rels[$]);
    longint unsigned v;
    longint unsigned vq[int];
    longint unsigned v_one;
    longint unsigned e;
    longint unsigned k_q;
    bit all_q;
    ebt_fn_state s;
    s = env.model.fn[f];
    rd64(f, R_STATS_FN_RX_DROPS, v);
    e = rxb.cnt(rxb.drops_f, f);
    expect_drops($sformatf("STATS_FN_RX_DROPS of function %0d %s", f, when), v, e, rxb.cnt(
                 rxb.maybe_f, f));
    k_q = 0;
    foreach (rels[i]) begin
      int q;
      q = s.rxq_base + rels[i];
      env.host.reg_wr(f, R_STATS_QSEL, 32'(rels[i]));
      rd64(f, R_STATS_Q_RX_DROPS, v_one);
      vq[q] = v_one;
      expect_drops($sformatf("STATS_Q_RX_DROPS of function %0d queue %0d %s", f, rels[i], when),
                   vq[q], rxb.cnt(rxb.drops_q, q), rxb.cnt(rxb.maybe_q, q));
      k_q += vq[q] - rxb.cnt(rxb.drops_q, q);
    end
    if (rxb.cnt(rxb.maybe_f, f) == 0) return;
    all_q = 1;
    for (int q = s.rxq_base; q < s.rxq_base + s.rxq_count; q++)
      if (rxb.cnt(rxb.maybe_q, q) > 0 && !vq.exists(q)) all_q = 0;
    if (!all_q) return;
    expect_eq($sformatf("drops of function %0d's reset window on its queues %s", f, when), k_q,
              v - e);
    $display("%s: function %0d %s: %0d of the %0d drops in its reset's window counted", name, f,
             when, v - e, rxb.cnt(rxb.maybe_f, f));
    rxb.resolve(f, v, vq);
  endtask

  // ---------------------------------------------------------------------------------------
  // Function-level reset
  // ---------------------------------------------------------------------------------------
  // Request the reset of f: by the PF through FN_FLR, or by f itself through FN_CTRL. The
  // request's cycle (AW and W of the write taken) goes to the meter.
  task flr_request(int f, bit self);
    if (self) env.host.reg_wr(f, R_FN_CTRL, 32'h1);
    else begin
      env.host.reg_wr(0, R_FSEL, 32'(f));
      env.host.reg_wr(0, R_FN_FLR, 32'h1 << FLR_REQ);
    end
    meter.start(f, env.model.fn[f].stream_id, env.axil.last_wr_cycle);
    tx_watch.start(f);
  endtask

  // Counters of f after its reset ended: scrubbed (the model restarts them from zero and
  // compares them exactly), or, after a drain time-out, only printed (an event of the old
  // incarnation generated after the scrub request counts in the new one), all but the RX
  // drops. Those stay predicted: an RX drop event generated after the scrub request is the
  // refusal of a frame decided after it, which the statistics page counts in the new
  // incarnation (frames the test sends around the reset are sorted by flr_settle_drops), or
  // rxdma's drop of a frame it took before the request, which carries the old generation and
  // is discarded; the rxbuf flush of the function's queues comes with qm's walk, before the
  // drain starts.
  function void flr_counters(int f, bit timed_out);
    env.sb.cnt.clear_func(f, env.model.fn[f]);
    if (timed_out) cnt_inexact(f, 1);
  endfunction

  // The frames recorded for f (flr_drops) sorted against the scrub request of its reset just
  // measured: later than the request and than the function's last AXI response before done
  // (the drain waits for its outstanding transactions), or, after a drain time-out, than the
  // request plus FLR_DRAIN_CYCLES; earlier than the return of the read that showed done. The
  // caller waits until they are decided (flr_drops.decided).
  function void flr_settle_drops(int f);
    longint r;
    longint s_lo;
    longint s_hi;
    if (!meter.measured(f)) $fatal(1, "%s: reset of function %0d was not measured", name, f);
    r    = longint'(meter.req_cycle[f]);
    s_hi = longint'(meter.done_hi[f]);
    if (meter.timeout[f]) s_lo = r + FLR_DRAIN_CYCLES;
    else s_lo = (longint'(meter.own_last[f]) > r) ? longint'(meter.own_last[f]) : r;
    $display("%s: function %0d: scrub request in (%0d, %0d): %s", name, f, s_lo, s_hi,
             flr_drops.settle(f, r, s_lo, s_hi, rxb));
  endfunction

  // Poll FN_STATUS of every function of fs (each on its own page, no FSEL) in turn until each
  // shows done, limit cycles at most; then FN_FLR of each through FSEL (done, not busy). For
  // each function the meter gets its done bracket, at[i] the cycle done was seen, flr[i]
  // FN_FLR; its counters follow flr_counters.
  task flr_watch(int fs[$], longint unsigned limit, output bit [31:0] flr[$],
                 output longint unsigned at[$]);
    bit [31:0] st;
    bit done[$];
    longint unsigned lo[$];
    longint unsigned t0;
    longint unsigned ts;
    int left;
    t0   = g_cycle;
    left = fs.size();
    flr  = {};
    at   = {};
    foreach (fs[i]) begin
      done.push_back(0);
      lo.push_back(g_cycle);
      at.push_back(0);
      flr.push_back(0);
    end
    while (left > 0) begin
      foreach (fs[i]) begin
        if (done[i]) continue;
        ts = g_cycle;
        env.host.reg_rd(fs[i], R_FN_STATUS, st);
        if (!st[1]) begin
          lo[i] = ts;
          if (g_cycle - t0 > limit)
            $fatal(
              1,
              "%s: FLR of function %0d not done within %0d cycles (FN_STATUS %08h)",
              name,
              fs[i],
              limit,
              st
            );
          continue;
        end
        if (st[0])
          $fatal(1, "%s: FN_STATUS of function %0d shows done and busy: %08h", name, fs[i], st);
        done[i] = 1;
        at[i]   = g_cycle;
        left--;
        meter.ended(fs[i], lo[i], at[i]);
      end
      if (left > 0) wait_cycles(flr_poll_gap);
    end
    foreach (fs[i]) begin
      bit [31:0] v;
      env.host.reg_wr(0, R_FSEL, 32'(fs[i]));
      env.host.reg_rd(0, R_FN_FLR, v);
      if (!v[FLR_DONE] || v[FLR_BUSY])
        $fatal(1, "%s: FN_FLR of function %0d reads %08h after FN_STATUS done", name, fs[i], v);
      flr[i]               = v;
      meter.timeout[fs[i]] = v[FLR_TIMEOUT];
      tx_watch.ended(fs[i], at[i], v[FLR_TIMEOUT]);
      flr_counters(fs[i], v[FLR_TIMEOUT]);
      $display("%s: reset of %s", name, meter.report(fs[i]));
    end
  endtask

  // The function manager page's reset length bound (section "Reset length bound"), in core
  // cycles. cfg_bound is the page's figure for the whole configuration (every function in
  // reset at once): 45,000 on Dual, 4,000 on Compact. bound_of(f) is the page's formula
  // B = 16 + Q + P + S + C + NumFunc with its sums over functions taken over the resets
  // that overlap f's (f's own included) and their queue ranges, instead of every function
  // and queue: Q = sum of 10 * queues + 24, at least those resets' rxclass walks (the
  // larger of rss_table / 2 and 10 words each), plus QCFG_GAP (8) for each queue of every
  // enabled function (a queue control write qm may take meanwhile); P for the whole
  // configuration (a port's TX buffer, reorder buffer and one largest frame at line rate);
  // S = sum of 4 * queues + 44; C = (wc_lines + 30) per reset.
  function longint unsigned cfg_bound();
    return (env.cfg.cfg_sel == 0) ? 45000 : 4000;
  endfunction

  function longint unsigned bound_of(int f);
    ebt_cfg_pkg::ebt_cfg_t c;
    longint unsigned q;
    longint unsigned p;
    longint unsigned sc;
    longint unsigned cm;
    longint unsigned rxc;
    longint unsigned gap;
    longint unsigned n;
    c   = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(env.cfg.cfg_sel));
    q   = 0;
    sc  = 0;
    n   = 0;
    gap = 0;
    foreach (meter.req_cycle[g]) begin
      longint unsigned nq;
      // g's reset overlaps f's: requested before f's done was seen, not ended before f's
      // request.
      if (meter.req_cycle[g] > meter.done_hi[f]) continue;
      if (meter.done_hi.exists(g) && meter.done_hi[g] < meter.req_cycle[f]) continue;
      nq = longint'(env.model.fn[g].txq_count + env.model.fn[g].rxq_count);
      q += 10 * nq + 24;
      sc += 4 * nq + 44;
      n++;
    end
    rxc = n * longint'((c.rss_table / 2 > 10) ? c.rss_table / 2 : 10);
    if (rxc > q) q = rxc;
    for (int g = 0; g < int'(c.num_func); g++)
    if (env.model.fn[g].enable)
      gap += 8 * longint'(env.model.fn[g].txq_count + env.model.fn[g].rxq_count);
    // Port bytes per core cycle: 25 at 100 Gb/s (Dual), 6.25 at 25 Gb/s (Compact).
    if (env.cfg.cfg_sel == 0) p = (c.txbuf_bytes + c.txrob_bytes + c.max_frame_bytes + 24) / 25;
    else p = ((c.txbuf_bytes + c.txrob_bytes + c.max_frame_bytes) * 4 + 24) / 25;
    cm = n * longint'(c.wc_lines + 30);
    return 16 + q + gap + p + sc + cm + longint'(c.num_func);
  endfunction

  // f's measured reset against the bound: without a time-out, D - max(R, L) <= bound_of(f)
  // (and so the page's figure for the configuration); after a drain time-out, D - R <=
  // FLR_DRAIN_CYCLES + bound_of(f). D is taken as the cycle the read showing done returned
  // (no earlier than D), so a pass proves the bound; L is the function's last response on
  // the AXI4 port since its request.
  function void flr_check_bound(int f);
    longint unsigned r;
    longint unsigned b;
    longint unsigned len;
    if (!meter.measured(f)) $fatal(1, "%s: reset of function %0d was not measured", name, f);
    b = bound_of(f);
    if (b > cfg_bound())
      $fatal(1, "%s: bound %0d for function %0d above the page's %0d", name, b, f, cfg_bound());
    n_checks++;
    if (meter.timeout[f]) begin
      len = meter.len_hi(f);
      $display("%s: function %0d timed out: done %0d cycles after the request, bound %0d + %0d",
               name, f, len, FLR_DRAIN_CYCLES, b);
      if (len > FLR_DRAIN_CYCLES + b)
        $fatal(
          1,
          "%s: reset of function %0d with its drain timed out took %0d cycles, %s %0d",
          name,
          f,
          len,
          "above the drain time-out plus the reset length bound",
          b
        );
      return;
    end
    r   = (meter.own_last[f] > meter.req_cycle[f]) ? meter.own_last[f] : meter.req_cycle[f];
    len = meter.done_hi[f] - r;
    $display("%s: function %0d: done %0d cycles after max(request %0d, last own response %0d);%s",
             name, f, len, meter.req_cycle[f], meter.own_last[f],
             $sformatf(" bound %0d (page: %0d)", b, cfg_bound()));
    if (len > b)
      $fatal(
        1,
        "%s: reset of function %0d ended %0d cycles after %s, bound %0d (page: %0d)",
        name,
        f,
        len,
        "max(request, its last own AXI response)",
        b,
        cfg_bound()
      );
  endfunction

  // One function: poll its FN_STATUS until done, then FN_FLR through FSEL.
  task flr_wait(int f, longint unsigned limit, output bit [31:0] flr, output longint unsigned at);
    bit [31:0] fl[$];
    longint unsigned a[$];
    flr_watch('{f}, limit, fl, a);
    flr = fl[0];
    at  = a[0];
  endtask

  // What a reset clears of function f, read back: vectors (address, data, pending), RSS key,
  // table and enable, event vector, error cause and count, function counters; and what
  // survives: the PF-written assignment as the model holds it, RXB settings, weight.
  // Vectors in skip_vec (a bit per vector) were programmed again since the reset. The
  // function's RX drops are those of its new incarnation in the admission model (within the
  // window of frames around the scrub request).
  task flr_check_state(int f, bit [31:0] weight_exp, bit [15:0] skip_vec = 16'h0);
    bit [31:0] v;
    longint unsigned c;
    ebt_fn_state s;
    s = env.model.fn[f];
    for (int vec = 0; vec < 16; vec++) begin
      if (skip_vec[vec]) continue;
      env.host.reg_rd(f, R_MSI_ADDR_LO + 16 * vec, v);
      expect_eq($sformatf("MSI_ADDR_LO[%0d] of function %0d after reset", vec, f), v, 0);
      env.host.reg_rd(f, R_MSI_ADDR_HI + 16 * vec, v);
      expect_eq($sformatf("MSI_ADDR_HI[%0d] of function %0d after reset", vec, f), v, 0);
      env.host.reg_rd(f, R_MSI_DATA + 16 * vec, v);
      expect_eq($sformatf("MSI_DATA[%0d] of function %0d after reset", vec, f), v, 0);
      env.host.reg_rd(f, R_MSI_CTRL + 16 * vec, v);
      expect_eq($sformatf("MSI_CTRL[%0d].pending of function %0d after reset", vec, f), v[1], 0);
    end
    for (int i = 0; i < 10; i++) begin
      env.host.reg_rd(f, R_RSS_KEY + 4 * i, v);
      expect_eq($sformatf("RSS_KEY[%0d] of function %0d after reset", i, f), v, 0);
    end
    for (int w = 0; w < int'(env.cfg.rss_table) / 2; w++) begin
      env.host.reg_rd(f, R_RSS_IND + 4 * w, v);
      expect_eq($sformatf("RSS_IND[%0d] of function %0d after reset", w, f), v, 0);
    end
    env.host.reg_rd(f, R_RSS_CTRL, v);
    expect_eq($sformatf("RSS_CTRL of function %0d after reset", f), v, 0);
    env.host.reg_rd(f, R_FN_EVENT_VEC, v);
    expect_eq($sformatf("FN_EVENT_VEC of function %0d after reset", f), v, 0);
    env.host.reg_rd(f, R_FN_ERR_CAUSE, v);
    expect_eq($sformatf("FN_ERR_CAUSE of function %0d after reset", f), v, 0);
    env.host.reg_rd(f, R_FN_ERR_COUNT, v);
    expect_eq($sformatf("FN_ERR_COUNT of function %0d after reset", f), v, 0);
    for (int i = 0; i < 16; i++) begin
      env.host.reg_rd(f, R_MBOX_IN + 4 * i, v);
      expect_eq($sformatf("MBOX_IN[%0d] of function %0d after reset", i, f), v, 0);
    end
    env.host.reg_rd(f, R_MBOX_CTRL, v);
    expect_eq($sformatf("MBOX_CTRL busy and valid of function %0d after reset", f), {v[8], v[1]},
              0);
    rd64(f, R_STATS_FN_TX_PKTS, c);
    expect_eq($sformatf("STATS_FN_TX_PKTS of function %0d after reset", f), c, 0);
    rd64(f, R_STATS_FN_RX_PKTS, c);
    expect_eq($sformatf("STATS_FN_RX_PKTS of function %0d after reset", f), c, 0);
    rd64(f, R_STATS_FN_RX_DROPS, c);
    expect_drops($sformatf("STATS_FN_RX_DROPS of function %0d after reset", f), c, rxb.cnt(
                 rxb.drops_f, f), rxb.cnt(rxb.maybe_f, f));
    env.host.reg_wr(0, R_FSEL, 32'(f));
    for (int i = 0; i < 16; i++) begin
      env.host.reg_rd(0, R_MBOX_PF_IN + 4 * i, v);
      expect_eq($sformatf("MBOX_PF_IN[%0d] of function %0d after reset", i, f), v, 0);
    end
    env.host.reg_rd(0, R_FN_TXQ, v);
    expect_eq($sformatf("FN_TXQ of function %0d after reset", f), v,
              (32'(s.txq_count) << 16) | 32'(s.txq_base));
    env.host.reg_rd(0, R_FN_RXQ, v);
    expect_eq($sformatf("FN_RXQ of function %0d after reset", f), v,
              (32'(s.rxq_count) << 16) | 32'(s.rxq_base));
    env.host.reg_rd(0, R_FN_STREAM, v);
    expect_eq($sformatf("FN_STREAM of function %0d after reset", f), v[15:0], s.stream_id);
    env.host.reg_rd(0, R_FN_CFG, v);
    expect_eq($sformatf("FN_CFG.enable of function %0d after reset", f), v[0], s.enable);
    env.host.reg_rd(0, R_TXS_WEIGHT, v);
    expect_eq($sformatf("TXS_WEIGHT of function %0d after reset", f), v[15:0], weight_exp[15:0]);
    if (rxb.quota.exists(f)) begin
      env.host.reg_rd(0, R_RXB_QUOTA, v);
      expect_eq($sformatf("RXB_QUOTA of function %0d after reset", f), v[15:0], rxb.quota[f]);
      env.host.reg_rd(0, R_RXB_POOL, v);
      expect_eq($sformatf("RXB_POOL of function %0d after reset", f), v[15:0], rxb.pool_lim[f]);
    end
  endtask

  // Before a reset: give f's registers that the reset must clear non-zero values (vectors
  // are set up by the test; here the RSS key, table and enable, the event vector, and a
  // mailbox message each way).
  task flr_dirty(int f);
    env.host.msi_setup(f, 3);
    for (int i = 0; i < 10; i++) env.host.reg_wr(f, R_RSS_KEY + 4 * i, 32'hA5A5_0000 | 32'(i));
    for (int w = 0; w < int'(env.cfg.rss_table) / 2; w++) env.host.reg_wr(f, R_RSS_IND + 4 * w, 0);
    env.host.reg_wr(f, R_FN_EVENT_VEC, 32'd3);
    for (int i = 0; i < 16; i++) env.host.reg_wr(f, R_MBOX_OUT + 4 * i, 32'h5A00_0000 | 32'(i));
    env.host.reg_wr(f, R_MBOX_CTRL, 32'h1);
    env.host.reg_wr(0, R_FSEL, 32'(f));
    for (int i = 0; i < 16; i++)
      env.host.reg_wr(0, 'h980 + 4 * i, 32'h6B00_0000 | 32'(i));  // MBOX_PF_OUT
    env.host.reg_wr(0, R_MBOX_PF_CTRL, 32'h1);
  endtask

  // The model's view after a reset of f: RSS state cleared (the PF assignment stays).
  function void flr_model(int f);
    env.model.fn[f].rss_en = 0;
    foreach (env.model.fn[f].rss_key[i]) env.model.fn[f].rss_key[i] = 0;
    foreach (env.model.fn[f].rss_ind[i]) env.model.fn[f].rss_ind[i] = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Filter commands
  // ---------------------------------------------------------------------------------------
  // Add (cmd 1) or delete (cmd 2) an entry; returns FILT_CMD's status and slot. The model's
  // entry list follows only when the command succeeded.
  task filt_cmd(int cmd, bit [47:0] mac, bit match_vlan, bit [11:0] vid, bit [63:0] map,
                output int status, output int slot);
    bit [31:0] st;
    int t;
    env.host.reg_wr(0, R_FILT_MAC_LO, mac[31:0]);
    env.host.reg_wr(0, R_FILT_MAC_HI, (32'(match_vlan) << 28) | (32'(vid) << 16) | 32'(mac[47:32]));
    env.host.reg_wr(0, R_FILT_MAP_LO, map[31:0]);
    env.host.reg_wr(0, R_FILT_MAP_HI, map[63:32]);
    env.host.reg_wr(0, R_FILT_CMD, 32'(cmd));
    t = 0;
    do begin
      env.host.reg_rd(0, R_FILT_CMD, st);
      if (++t > 200) $fatal(1, "%s: filter command stays busy", name);
    end while (st[31]);
    status = int'(st[17:16]);
    slot   = int'(st[11:0]);
    if (status != 0) return;
    if (cmd == 1) env.model.filt_add(mac, match_vlan, vid, map);
    else env.model.filt_del(mac, match_vlan, vid);
  endtask

  // ---------------------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------------------
  // A UDP/IPv4 frame of len bytes to dmac whose payload starts with a 32-bit tag.
  function ebt_frame mk(bit [47:0] dmac, int len, bit [31:0] tag);
    ebt_pkt_build b = new();
    byte unsigned d[$];
    byte unsigned pay[$];
    ebt_frame fr = new();
    b.dmac  = dmac;
    b.udp   = 1;
    b.sport = 16'(env.rng.next32());
    b.src4  = env.rng.next32();
    for (int i = 0; i < len - 42; i++) pay.push_back(8'(i + int'(tag)));
    for (int i = 0; i < 4 && i < pay.size(); i++) pay[i] = tag[31-8*i-:8];
    b.build(d, pay, env.rng);
    fr.data = d;
    fr.name = $sformatf("t%08h", tag);
    return fr;
  endfunction

  // A UDP packet of len payload bytes for TX queue q, tagged so that no two are alike.
  task tx_one(ebt_q_state q, int len, bit [31:0] tag, int nbuf, string nm);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    b.udp  = 1;
    b.src4 = tag;
    for (int i = 0; i < len; i++) pay.push_back(8'(i * 7 + int'(tag)));
    for (int i = 0; i < 4 && i < len; i++) pay[i] = tag[31-8*i-:8];
    b.build(pkt, pay, env.rng);
    d0         = '0;
    d0.ip_csum = 1;
    d0.l4_csum = 1;
    env.host.tx_post(q, pkt, d0, nbuf, nm);
  endtask

  // Take a queue away from the poller and the scoreboard (its function is being reset).
  function void drop_queue(ebt_q_state q);
    q.enabled = 0;
    if (q.rx) env.sb.rx_exp.delete(q.abs_q);
    else begin
      env.sb.abandon_tx(q.abs_q);
      env.host.tx_chunks.delete(q.abs_q);  // its buffers are never reused
    end
  endfunction
endclass
