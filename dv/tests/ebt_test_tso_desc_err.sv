// ebt_test_tso_desc_err: a large send before a failing descriptor is sent whole and completed
// (host programming model, "Descriptor errors": the whole TX packets before the failing index
// are sent; inter-unit interfaces, QOP_STOP: every large send whose probe was granted before
// the stop runs to its end). Function 1, one TX queue of 256 descriptors, enabled and idle;
// descriptor reads answered after 40 cycles, payload reads after 300. Compact: a TCP/IPv4
// large send (62-byte header with 8 bytes of TCP options, MSS 536, 6,427 payload bytes, 12
// segments) in descriptors 0-2, a 342-byte plain packet in descriptor 3, TXDB producer 4.
// Dual: a plain packet in descriptor 0, the send at MSS 256 with 40 segments (short last) in
// descriptors 1-3, the 342-byte packet in descriptor 4 (which starts a 64-byte beat),
// producer 5. The memory answers the beat of the last descriptor with SLVERR, once; the
// fetcher reads the whole batch in one burst, so the error is that burst's last beat. Seeds
// above 1 draw the MSS, the payload (2 to 40 segments) and SLVERR or DECERR. Expected from
// the model (tx_desc_error): every segment of the send and the packet before it on the wire
// with their completions, nothing of the failing descriptor's packet, Q_STATUS error, cause
// and index, FN_STATUS.error, FN_ERR_CAUSE, FN_ERR_COUNT and one function-event MSI. The
// frames and completions must arrive within 30,000 cycles of the doorbell (more for long
// random sends); a timeout names what is missing.
class ebt_test_tso_desc_err extends ebt_test_base;
  localparam int Bound = 30000;  // cycles from the doorbell to the last frame and completion
  localparam int Quiet = 3000;  // cycles watched after everything expected has arrived
  localparam int EvVec = 15;  // function-event vector

  ebt_axi_watch watch;
  ebt_q_state   q;
  ebt_tx_expect kept  [$];  // the model's predictions left after the error, in ring order

  function new(ebt_env e);
    super.new(e, "tso_desc_err");
  endfunction

  // A plain UDP/IPv4 packet of 42 + pay bytes with the L4 checksum offloaded, in nbuf buffers.
  task post_plain(int id, int pay, string nm, int nbuf = 1);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned p[$];
    ebt_pkg::ebt_tx_desc_t d0;
    b.udp          = 1;
    b.src4         = 32'h0A51_0000 | 32'(id);
    b.good_l4_csum = 0;
    for (int i = 0; i < pay; i++) p.push_back(8'(env.rng.next32()));
    b.build(pkt, p, env.rng);
    d0         = '0;
    d0.l4_csum = 1;
    env.host.tx_post(q, pkt, d0, nbuf, nm);
  endtask

  // The large send: TCP/IPv4 with two words of TCP options (header length 62), `pay`
  // payload bytes at `mss`, in three buffers, of flow `flow` (source address and port);
  // e is the model's prediction.
  task post_send(int pay, int mss, string nm, output ebt_tx_expect e, input int flow = 0);
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    ebt_pkt_build b = new();
    b.tcp_opt_words = 2;
    b.tcp_flags     = 8'h18;
    b.src4          = 32'h0A51_1000 | 32'(flow);
    b.sport         = 16'h5200 + 16'(flow);
    ebt_tso_pkt::make(b, pay, mss, env.rng, pkt, d0);
    if (int'(d0.hdr_len) != 62) $fatal(1, "%s: header ends at %0d, not 62", name, d0.hdr_len);
    env.host.tx_post(q, pkt, d0, 3, nm);
    e = env.sb.last_tx(q.abs_q);
  endtask

  // Function 1 and its TX queue q of 256 descriptors on port 0, enabled and idle, events on
  // vector EvVec; descriptor reads answered after 40 cycles, payload reads (every buffer
  // lies above the rings) after 300, writes after 200; every read and write logged (watch).
  // With poll, the host's poller consumes the completions.
  task setup(bit poll);
    env.axi.set_fixed_latency(40, 200);
    watch = new(env.cfg.beat_bytes);
    env.axi.add_listener(watch);
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    env.host.msi_setup(1, 0);
    env.host.msi_setup(1, EvVec);
    env.host.reg_wr(1, R_FN_EVENT_VEC, 32'(EvVec));
    env.model.fn[1].event_vec = EvVec;
    env.host.q_setup(1, 0, 0, 8, 8, 0, 0, 1, 0, q);
    env.axi.add_rd_latency(env.host.next_free[1], ebt_host_drv::fn_base(1) + 64'h0FF0_0000, 300,
                           300);
    if (poll)
      fork
        env.host.poll_loop();
      join_none
    wait_cycles(200);
  endtask

  // Frames of prediction e not yet seen on the wire.
  function int frames_left(ebt_tx_expect e);
    int n;
    n = 0;
    if (!env.sb.tx_exp.exists(q.abs_q)) return 0;
    foreach (e.frames[k])
    foreach (env.sb.tx_exp[q.abs_q][i]) if (env.sb.tx_exp[q.abs_q][i] == e.frames[k]) n++;
    return n;
  endfunction

  function bit cmpl_left(ebt_tx_expect e);
    if (!env.sb.txc_exp.exists(q.abs_q)) return 0;
    foreach (env.sb.txc_exp[q.abs_q][i]) if (env.sb.txc_exp[q.abs_q][i] == e) return 1;
    return 0;
  endfunction

  // What each kept packet has shown so far; returns the number of packets still short of
  // a frame or their completion.
  function int report(bit show);
    int n_bad;
    n_bad = 0;
    foreach (kept[i]) begin
      int left;
      bit c;
      string kind;
      string done;
      left = frames_left(kept[i]);
      c    = cmpl_left(kept[i]);
      if (left > 0 || c) n_bad++;
      kind = kept[i].tso ? "large send" : "packet";
      done = c ? "its completion MISSING" : "completed";
      if (show)
        $display(
          "%s: %s '%s' (descriptors %0d-%0d): %0d of %0d frame(s) on the wire, %s",
          name,
          kind,
          kept[i].name,
          kept[i].desc_idx,
          kept[i].desc_idx + kept[i].desc_count - 1,
          kept[i].frames.size() - left,
          kept[i].frames.size(),
          done
        );
    end
    return n_bad;
  endfunction

  virtual task run();
    ebt_tx_expect snd;
    ebt_axi_err_rule rule;
    bit [31:0] st;
    bit [31:0] cause;
    bit [31:0] cnt;
    bit [1:0] resp;
    longint unsigned t0;
    longint unsigned bound;
    int seed;
    int mss;
    int nseg;
    int pay;
    int first;
    int bad;
    int idx;
    int n_rd;
    int n_left;
    string what;
    bit [63:0] bad_lo;
    bit dual;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    dual = (env.cfg.cfg_sel == 0);
    if (seed == 1) begin
      mss  = dual ? 256 : 536;
      nseg = dual ? 40 : 12;
      pay  = dual ? 39 * 256 + 100 : 6427;
      resp = 2'b10;
    end else begin
      mss  = int'(env.rng.range(64, env.cfg.max_frame - 62));
      nseg = int'(env.rng.range(2, 40));
      pay  = (nseg - 1) * mss + int'(env.rng.range(1, mss));
      resp = env.rng.chance(50) ? 2'b10 : 2'b11;
    end
    bound = longint'(Bound) + ((seed == 1) ? 0 : longint'(nseg) * 600);
    setup(1);
    if (dual) post_plain(0, 200, "plain_before");
    first = q.prod;
    post_send(pay, mss, "tso", snd);
    if (snd.status != int'(ebt_pkg::TXS_OK) || snd.frames.size() != nseg)
      $fatal(
        1,
        "%s: the model gives the send status %0d and %0d segments, the test wants 0 and %0d",
        name,
        snd.status,
        snd.frames.size(),
        nseg
      );
    post_plain(1, 300, "failing");
    bad    = q.prod - 1;
    bad_lo = q.ring_base + 64'(16 * bad);
    // SLVERR or DECERR on the beat of the failing descriptor, once.
    rule   = new(0, bad_lo, bad_lo + 64'd16, resp, -1, 1);
    env.axi.add_rule(rule);
    // The model: where the queue stops (the batch is read from index 0), what it keeps.
    idx = env.model.desc_fail_index(q, 0, bad);
    env.model.tx_desc_error(q, idx, env.sb);
    kept = env.sb.txc_exp[q.abs_q];
    if (kept.size() == 0 || kept[kept.size()-1] != snd)
      $fatal(1, "%s: the model does not keep the large send before index %0d", name, idx);
    $display("%s: send of %0d payload bytes at MSS %0d (%0d segments) in descriptors %0d-%0d",
             name, pay, mss, nseg, first, first + 2);
    $display("%s: %s on descriptor %0d; the model stops the queue at %0d and keeps %0d packet(s)",
             name, (resp == 2'b10) ? "SLVERR" : "DECERR", bad, idx, kept.size());
    env.host.tx_doorbell(q);
    t0     = g_cycle;
    // Every frame and completion the model keeps, within the bound.
    n_left = report(0);
    while (n_left > 0) begin
      if (g_cycle - t0 > bound) begin
        void'(report(1));
        env.host.reg_wr(1, R_QSEL, 32'd0);
        env.host.reg_rd(1, R_Q_STATUS, st);
        $display("%s: Q_STATUS %08h, %0d function-event MSI(s), %0d error response(s) given", name,
                 st, env.host.msi_total(1, EvVec), rule.hits);
        what = $sformatf(
          "large send '%s' before the failing index %0d has %0d of %0d segments",
          snd.name,
          idx,
          nseg - frames_left(
            snd
          ),
          nseg
        );
        if (cmpl_left(snd)) what = {what, " on the wire and no completion"};
        else what = {what, " on the wire and its completion"};
        $fatal(1, "%s: %0d cycles after the doorbell: %s; %0d packet(s) short", name, bound, what,
               n_left);
      end
      wait_cycles(20);
      n_left = report(0);
    end
    $display("%s: every kept frame and completion in %0d cycles", name, g_cycle - t0);
    void'(report(1));
    // Q_STATUS: error, cause and index as the model has them.
    env.host.reg_wr(1, R_QSEL, 32'd0);
    do begin
      env.host.reg_rd(1, R_Q_STATUS, st);
      if (st[2]) break;
      if (g_cycle - t0 > bound)
        $fatal(
          1,
          "%s: Q_STATUS %08h: the queue never shows the error (cause %0d, index %0d)",
          name,
          st,
          q.err_cause,
          q.err_idx
        );
      wait_cycles(20);
    end while (1);
    if (int'(st[15:12]) != q.err_cause || int'(st[31:16]) != q.err_idx)
      $fatal(
        1,
        "%s: Q_STATUS %08h: cause %0d index %0d, the model has cause %0d index %0d",
        name,
        st,
        st[15:12],
        st[31:16],
        q.err_cause,
        q.err_idx
      );
    // The function event.
    while (env.host.msi_total(
      1, EvVec
    ) < env.model.fn[1].n_events) begin
      if (g_cycle - t0 > bound)
        $fatal(
          1,
          "%s: %0d function-event MSI(s) on vector %0d, the model has %0d",
          name,
          env.host.msi_total(
            1, EvVec
          ),
          EvVec,
          env.model.fn[1].n_events
        );
      wait_cycles(20);
    end
    env.host.reg_rd(1, R_FN_STATUS, st);
    env.host.reg_rd(1, int'(ebt_regmap_pkg::REG_FN_ERR_CAUSE), cause);
    env.host.reg_rd(1, int'(ebt_regmap_pkg::REG_FN_ERR_COUNT), cnt);
    $display("%s: Q_STATUS cause %0d index %0d; FN_STATUS %08h, FN_ERR_CAUSE %08h, %s %0d", name,
             q.err_cause, q.err_idx, st, cause, "FN_ERR_COUNT", cnt);
    if (st[2] != env.model.fn[1].err || cause[15:0] != env.model.fn[1].err_cause ||
        int'(cnt) != env.model.fn[1].err_count)
      $fatal(
        1,
        "%s: FN_STATUS.error %0d, FN_ERR_CAUSE %04h, FN_ERR_COUNT %0d; model %0d %04h %0d",
        name,
        st[2],
        cause[15:0],
        cnt,
        env.model.fn[1].err,
        env.model.fn[1].err_cause,
        env.model.fn[1].err_count
      );
    // Nothing more may come: a frame or completion of the failing descriptor's packet is an
    // error of the scoreboard, a second event one of the count.
    wait_cycles(Quiet);
    if (env.host.msi_total(1, EvVec) != env.model.fn[1].n_events)
      $fatal(
        1,
        "%s: %0d function-event MSIs on vector %0d, the model has %0d",
        name,
        env.host.msi_total(
          1, EvVec
        ),
        EvVec,
        env.model.fn[1].n_events
      );
    // The case itself: the error answered on one beat of the one burst that also carried
    // the send's descriptors (an error in the middle of a descriptor batch).
    n_rd = 0;
    foreach (watch.ar_addr[i])
      if (watch.ar_addr[i] < bad_lo + 64'd16 &&
        watch.ar_addr[i] + 64'(watch.ar_bytes[i]) > bad_lo) begin
        n_rd++;
        if (watch.ar_addr[i] > q.ring_base + 64'(16 * first))
          $fatal(
            1,
            "%s: the read of descriptor %0d starts at %h, after the send's descriptors",
            name,
            bad,
            watch.ar_addr[i]
          );
      end
    if (n_rd != 1 || rule.hits != 1)
      $fatal(
        1,
        "%s: %0d read(s) of descriptor %0d, %0d error beat(s): the case is one of each",
        name,
        n_rd,
        bad,
        rule.hits
      );
    finish();
  endtask
endclass
