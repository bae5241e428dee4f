// ebt_test_em_steer: exact-match steering at the top level (classifier page, "Exact-match
// five-tuple table" and "Run-time changes"; host interface page, "Exact-match steering" and
// RX completion). Function 1 (RSS over its queues) and function 2 (no RSS) receive IPv4 and
// IPv6 TCP and UDP frames on every port. Entries through the EM_* registers: queue, mark,
// drop, queue and mark (added by the PF for function 1), an IPv4 fragment key (L4 type 0,
// ports 0: first and later fragments match it, an unfragmented frame of the same addresses
// does not), a queue out of the function's range (RX_DEFQ), the same five-tuple for function
// 2 with another action; function 1's quota full, function 2's quota full, a duplicate with
// the present entry's slot, a counter read of another function's slot not owned, a query by
// the PF naming the owner. Every frame is predicted by the model (dv/model: its exact-match
// table consulted after the filter and before RSS) and checked by the scoreboard: queue,
// bytes, flag 12, hash or mark with hash type 7; drops as port no-destination drops in the
// counter check. Counter reads exact at the end of each static phase; EM_USED. Then deletes
// and re-adds with other actions: a deleted key falls through to RSS, a re-added one counts
// from zero. Last, a key deleted and added again under traffic on every port: each frame is
// predicted once its header record's cycle H is known; a frame with H before the EM_CMD
// write is issued must see the table before the command, one with H after the read that
// shows busy low the table after it, exactly; a frame in between may have either result
// (both alternatives allowed, exactly one must arrive), and its counter counts within bounds.
class ebt_test_em_steer extends ebt_test_isol;
  localparam int MinWindowFrames = 2;  // frames in a command's window the run must meet
  localparam int MaxRtCmds = 400;  // run-time commands at most (even: the last is a re-add)
  localparam int R_EM_KEY_SRC = 'h240;
  localparam int R_EM_KEY_DST = 'h250;
  localparam int R_EM_KEY_PORT = 'h260;
  localparam int R_EM_KEY_TYPE = 'h264;
  localparam int R_EM_ACT = 'h26C;
  localparam int R_EM_MARK = 'h270;
  localparam int R_EM_CMD = 'h274;
  localparam int R_EM_COUNT = 'h278;
  localparam int R_EM_QUOTA = 'h928;
  localparam int R_EM_USED = 'h92C;
  localparam int OP_ADD = 1;
  localparam int OP_DEL = 2;
  localparam int OP_QUERY = 3;
  localparam int OP_COUNT = 4;
  localparam int ST_DONE = 0;
  localparam int ST_FULL = 1;
  localparam int ST_DUP = 2;
  localparam int ST_NOENT = 3;
  localparam int ST_NOTOWN = 4;

  int nq1;  // RX queues of function 1
  ebt_q_state rq[$];
  // Flows: function, IPv6, UDP, fragment kind (0 none, 1 IPv4 fragments), addresses, ports.
  int fl_func[$];
  bit fl_v6[$];
  bit fl_udp[$];
  int fl_frag[$];
  bit [127:0] fl_sa[$];
  bit [127:0] fl_da[$];
  bit [15:0] fl_sp[$];
  bit [15:0] fl_dp[$];
  int n_tag = 0;
  int n_frames = 0;
  // Run-time phase.
  ebt_frame pend[2][$];
  bit traffic_on = 0;
  int n_port_done = 0;
  int n_sent = 0;
  ebt_em_entry rt_e;  // the command in flight: its entry
  bit rt_add;  // add (1) or delete (0)
  bit rt_busy = 0;  // written, not yet applied to the model
  longint unsigned rt_a;  // a cycle before the EM_CMD write is issued
  longint unsigned rt_b;  // the read showing busy low returned (0: not yet)
  ebt_rx_expect amb_o[$];  // alternatives of the frames in a command's window
  ebt_rx_expect amb_n[$];
  ebt_em_entry mh_e[$];  // entries with hits that may or may not have been counted
  int mh_n[$];  // ... how many
  longint unsigned rt_cmpl0;  // RX completions before the run-time phase
  int n_exact_rt = 0;
  bit trace = 0;  // +em_trace: every run-time frame's header cycle and command window

  function new(ebt_env e);
    super.new(e, "em_steer");
  endfunction

  function bit [47:0] mac_of(int f);
    return 48'h02_00_00_00_00_00 | 48'(f);
  endfunction

  function int add_flow(int f, bit v6, bit udp, int frag, bit [127:0] sa, bit [127:0] da,
                        bit [15:0] sp, bit [15:0] dp);
    fl_func.push_back(f);
    fl_v6.push_back(v6);
    fl_udp.push_back(udp);
    fl_frag.push_back(frag);
    fl_sa.push_back(v6 ? sa : {96'h0, sa[31:0]});
    fl_da.push_back(v6 ? da : {96'h0, da[31:0]});
    fl_sp.push_back(sp);
    fl_dp.push_back(dp);
    return fl_func.size() - 1;
  endfunction

  function bit [127:0] rnd128();
    return {env.rng.next32(), env.rng.next32(), env.rng.next32(), env.rng.next32()};
  endfunction

  // Frame k of flow i: a unique tag at the payload's start; IPv6 addresses written in, the
  // checksums recomputed; fragments alternate first (MF, offset 0) and later (offset 185).
  function ebt_frame flow_frame(int i, int k);
    ebt_pkt_build b = new();
    byte unsigned d[$];
    byte unsigned pay[$];
    ebt_frame fr = new();
    int len;
    bit [31:0] tag;
    tag = 32'hE000_0000 | 32'(n_tag);
    n_tag++;
    b.dmac  = mac_of(fl_func[i]);
    b.v6    = fl_v6[i];
    b.udp   = fl_udp[i];
    b.sport = fl_sp[i];
    b.dport = fl_dp[i];
    b.src4  = fl_sa[i][31:0];
    b.dst4  = fl_da[i][31:0];
    len     = int'(env.rng.range(24, 300));
    for (int j = 0; j < len; j++) pay.push_back(8'(env.rng.next32()));
    for (int j = 0; j < 4; j++) pay[j] = tag[31-8*j-:8];
    b.build(d, pay, env.rng);
    if (fl_v6[i]) begin
      for (int j = 0; j < 16; j++) d[b.l3_off+8+j] = fl_sa[i][127-8*j-:8];
      for (int j = 0; j < 16; j++) d[b.l3_off+24+j] = fl_da[i][127-8*j-:8];
      ebt_nic_model::put_l4_csum(d, b.l3_off, 1, b.l4_off, d.size() - b.l4_off, fl_udp[i]);
    end
    if (fl_frag[i] != 0) begin
      d[b.l3_off+6] = 8'h20;
      d[b.l3_off+7] = (k % 2 == 0) ? 8'h00 : 8'hB9;
      ebt_nic_model::put_ip_csum(d, b.l3_off);
    end
    fr.data = d;
    fr.name = $sformatf("em_flow%0d_%0d_t%08h", i, k, tag);
    return fr;
  endfunction

  // The exact-match key of flow i's frames, from the specification's key rule (model).
  function ebt_em_entry flow_key(int i);
    ebt_frame fr;
    fr = flow_frame(i, 0);
    return ebt_em_entry::key_of(ebt_pkt_info::parse(fr.data), fl_func[i]);
  endfunction

  // Function-relative queue the model gives flow i's frames without an entry.
  function int plain_queue(int i);
    ebt_rx_expect xs[$];
    ebt_frame fr;
    fr      = flow_frame(i, 0);
    fr.port = 0;
    env.model.predict_rx(fr, xs);
    if (xs.size() != 1) $fatal(1, "%s: test error, flow %0d not delivered without entry", name, i);
    return xs[0].abs_q - env.model.fn[fl_func[i]].rxq_base;
  endfunction

  function ebt_em_entry entry(int i, int act, int q, bit [31:0] mark);
    ebt_em_entry e;
    e       = flow_key(i);
    e.act   = act;
    e.queue = q;
    e.mark  = mark;
    e.hits  = 0;
    return e;
  endfunction

  // Operands of entry e on page pg.
  task operands(int pg, ebt_em_entry e);
    for (int j = 0; j < 4; j++) env.host.reg_wr(pg, R_EM_KEY_SRC + 4 * j, e.src_ip[32*j+:32]);
    for (int j = 0; j < 4; j++) env.host.reg_wr(pg, R_EM_KEY_DST + 4 * j, e.dst_ip[32*j+:32]);
    env.host.reg_wr(pg, R_EM_KEY_PORT, {e.sport, e.dport});
    env.host.reg_wr(pg, R_EM_KEY_TYPE, (32'(e.l4_type) << 4) | 32'(e.l3_type));
    env.host.reg_wr(pg, R_EM_ACT, (32'(e.queue) << 16) | 32'(e.act));
    env.host.reg_wr(pg, R_EM_MARK, e.mark);
  endtask

  // EM_CMD on page pg (owner used on the PF's page); polls busy; checks the status. a: a
  // cycle before the write's acceptance; b: the cycle the read showing busy low returned.
  task cmd(int pg, int op, int owner, int slot_in, int exp_status, output int slot,
           output longint unsigned a, output longint unsigned b);
    bit [31:0] v;
    int t;
    // a is taken before the write is issued: the register driver's last write cycle may be
    // a later access of the poller, and an earlier a only widens the window.
    a = g_cycle;
    env.host.reg_wr(pg, R_EM_CMD, (32'(op) << 28) | (32'(owner) << 20) | 32'(slot_in));
    t = 0;
    do begin
      env.host.reg_rd(pg, R_EM_CMD, v);
      if (++t > 3000) $fatal(1, "%s: EM_CMD of page %0d stays busy", name, pg);
    end while (v[31]);
    b    = g_cycle;
    slot = int'(v[11:0]);
    expect_eq($sformatf("EM_CMD status (page %0d, op %0d, owner %0d)", pg, op, owner), v[18:16],
              exp_status);
  endtask

  // Add of e on page pg (owner e.func); the model takes it when answered done.
  task em_add(int pg, ebt_em_entry e, int exp_status, output int slot);
    longint unsigned a;
    longint unsigned b;
    operands(pg, e);
    cmd(pg, OP_ADD, e.func, 0, exp_status, slot, a, b);
    if (exp_status == ST_DONE) env.model.em_add(e);
  endtask

  task em_del(int pg, ebt_em_entry e, int exp_status);
    longint unsigned a;
    longint unsigned b;
    int slot;
    operands(pg, e);
    cmd(pg, OP_DEL, e.func, 0, exp_status, slot, a, b);
    if (exp_status == ST_DONE) env.model.em_del(e);
  endtask

  // Counter read of slot on page pg: status, and EM_COUNT against the model's hits of e.
  task em_count(int pg, int slot, ebt_em_entry e, int exp_status);
    longint unsigned a;
    longint unsigned b;
    int s;
    bit [31:0] v;
    cmd(pg, OP_COUNT, 0, slot, exp_status, s, a, b);
    if (exp_status != ST_DONE) return;
    env.host.reg_rd(pg, R_EM_COUNT, v);
    expect_eq($sformatf("EM_COUNT of slot %0d (page %0d)", slot, pg), v, e.hits);
  endtask

  task em_used(int f, int exp);
    bit [31:0] v;
    env.host.reg_wr(0, R_FSEL, 32'(f));
    env.host.reg_rd(0, R_EM_USED, v);
    expect_eq($sformatf("EM_USED of function %0d", f), v[11:0], exp);
  endtask

  // Static traffic: reps frames of every listed flow on every port, admitted by the model.
  task static_traffic(int flows[$], int reps);
    for (int r = 0; r < reps; r++)
      foreach (flows[j])
        for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
          ebt_frame fr;
          fr = flow_frame(flows[j], r);
          foreach (rq[k]) rx_sync(rq[k]);
          void'(send_rx_adm(fr, p));
          n_frames++;
          wait_cycles(int'(env.rng.range(20, 120)));
        end
    wait_done(200000);
  endtask

  // ---------------------------------------------------------------------------------------
  // Run-time phase
  // ---------------------------------------------------------------------------------------
  // The command in flight applied to (on) or taken back from (!on) the model's table. The
  // entry object keeps its count, so hits of frames in the window stay with it.
  function void rt_apply(bit on);
    int i;
    if (rt_add == on) env.model.em.push_back(rt_e);
    else begin
      i = env.model.em_find(rt_e);
      if (i < 0) $fatal(1, "%s: test error, entry of the command not in the model", name);
      env.model.em.delete(i);
    end
  endfunction

  static function bit same_result(ebt_rx_expect a[$], ebt_rx_expect b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i])
    if (a[i].abs_q != b[i].abs_q || a[i].rss_hash != b[i].rss_hash ||
        a[i].hash_type != b[i].hash_type || a[i].flags != b[i].flags)
      return 0;
    return 1;
  endfunction

  // Hits of e that may or may not have been counted (frames in a command's window).
  function void maybe_add(ebt_em_entry e, int n);
    foreach (mh_e[i])
    if (mh_e[i] == e) begin
      mh_n[i] += n;
      return;
    end
    mh_e.push_back(e);
    mh_n.push_back(n);
  endfunction

  function int maybe_of(ebt_em_entry e);
    foreach (mh_e[i]) if (mh_e[i] == e) return mh_n[i];
    return 0;
  endfunction

  // Predict with the model's table as it stands; the entries hit are returned (their counts
  // taken back when undo is set).
  function void predict_counted(ebt_frame f, bit undo, ref ebt_rx_expect x[$],
                                ref ebt_em_entry hit[$]);
    int unsigned h0[$];
    ebt_em_entry es[$];
    foreach (env.model.em[i]) begin
      es.push_back(env.model.em[i]);
      h0.push_back(env.model.em[i].hits);
    end
    env.model.predict_rx(f, x);
    hit = {};
    foreach (es[i])
    if (es[i].hits != h0[i]) begin
      hit.push_back(es[i]);
      if (undo) es[i].hits = h0[i];
    end
  endfunction

  // Delivery x allowed, not required.
  function void tolerate(ebt_rx_expect x);
    ebt_rx_expect tl[$];
    int q;
    q = x.abs_q;
    if (env.sb.rx_tolerated.exists(q)) tl = env.sb.rx_tolerated[q];
    tl.push_back(x);
    env.sb.rx_tolerated[q] = tl;
  endfunction

  // Predict frame f with header cycle h: exactly before or after the command in flight, or,
  // inside its window with results that differ, both alternatives allowed.
  function void rt_predict(ebt_frame f, longint unsigned h);
    ebt_rx_expect xo[$];
    ebt_rx_expect xn[$];
    ebt_em_entry  ho[$];
    ebt_em_entry  hn[$];
    if (rt_busy && rt_b != 0 && h > rt_b) begin
      rt_apply(1);
      rt_busy = 0;
    end
    if (trace)
      $display(
        "[%0d] %s: '%s' port %0d H %0d, command %s (a %0d, b %0d)",
        g_cycle,
        name,
        f.name,
        f.port,
        h,
        rt_busy ? (rt_add ? "add" : "delete") : "none",
        rt_a,
        rt_b
      );
    if (!rt_busy || h < rt_a) begin
      env.model.predict_rx(f, xo);
      foreach (xo[i]) env.sb.add_rx(xo[i]);
      n_exact_rt++;
      return;
    end
    // In the window: the result before the command, then after it, counts taken back.
    predict_counted(f, 1, xo, ho);
    rt_apply(1);
    predict_counted(f, 1, xn, hn);
    rt_apply(0);
    if (same_result(xo, xn)) begin
      // Either way the same: exact, counted once.
      foreach (ho[i]) ho[i].hits++;
      foreach (xo[i]) env.sb.add_rx(xo[i]);
      n_exact_rt++;
      return;
    end
    foreach (ho[i]) maybe_add(ho[i], 1);
    foreach (hn[i]) maybe_add(hn[i], 1);
    if (xo.size() != 1 || xn.size() != 1)
      $fatal(1, "%s: test error, frame '%s' in a window is dropped in one result", name, f.name);
    tolerate(xo[0]);
    tolerate(xn[0]);
    amb_o.push_back(xo[0]);
    amb_n.push_back(xn[0]);
  endfunction

  task predictor();
    forever begin
      wait_cycles(1);
      for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
        while (g_hdr_cyc[p].size() > 0 && g_hdr_cyc[p][0] + 3 <= g_cycle) begin
          longint unsigned h;
          ebt_frame f;
          h = g_hdr_cyc[p].pop_front();
          if (pend[p].size() == 0)
            $fatal(1, "%s: header record at cycle %0d on port %0d without a frame", name, h, p);
          f = pend[p].pop_front();
          rt_predict(f, h);
        end
      end
      // Every frame up to the read showing busy low is predicted: the command takes effect.
      if (rt_busy && rt_b != 0 && g_cycle > rt_b + 3) begin
        rt_apply(1);
        rt_busy = 0;
      end
    end
  endtask

  task rt_traffic(int p, int flows[$]);
    int max_inflight;
    max_inflight = (env.cfg.num_ports > 1) ? 48 : 6;
    while (traffic_on) begin
      ebt_frame f;
      f      = flow_frame(flows[env.rng.range(0, flows.size()-1)], n_sent);
      f.port = p;
      pend[p].push_back(f);
      env.mac_rx[p].send(f);
      n_sent++;
      while (env.mac_rx[p].q.size() > 2) wait_cycles(2);
      while (longint'(n_sent) - longint'(env.sb.n_rx_cmpl - rt_cmpl0) > max_inflight)
      wait_cycles(4);
    end
    n_port_done++;
  endtask

  // One command of the run-time phase on function 1's page: the model is told before the
  // write (the predictor may see frames of its window before the status returns).
  task rt_cmd(ebt_em_entry e, bit add);
    longint unsigned a;
    longint unsigned b;
    int slot;
    while (rt_busy) wait_cycles(1);
    operands(1, e);
    rt_e    = e;
    rt_add  = add;
    // The window opens before the EM_CMD write is issued (cmd takes its own a later).
    rt_a    = g_cycle;
    rt_b    = 0;
    rt_busy = 1;
    cmd(1, add ? OP_ADD : OP_DEL, 1, 0, ST_DONE, slot, a, b);
    rt_b = b;
    if (trace)
      $display(
        "[%0d] %s: %s queue %0d type %0d: issued %0d, busy low seen %0d, slot %0d",
        g_cycle,
        name,
        add ? "add" : "delete",
        e.queue,
        e.act,
        a,
        b,
        slot
      );
    while (rt_busy) wait_cycles(1);
  endtask

  virtual task run();
    int f_q4;  // flows
    int f_m6;
    int f_d4;
    int f_qm6;
    int f_fr;
    int f_oor;
    int f_two;
    int m_port;
    int m_frag;
    int m_two;
    int m_full;
    ebt_em_entry e_q4;
    ebt_em_entry e_m6;
    ebt_em_entry e_d4;
    ebt_em_entry e_qm6;
    ebt_em_entry e_fr;
    ebt_em_entry e_oor;
    ebt_em_entry e_two;
    ebt_em_entry e;
    int s_q4;
    int s_m6;
    int s_d4;
    int s_qm6;
    int s_fr;
    int s_oor;
    int s_two;
    int s;
    int pq;
    int pq_q4;
    int nrt;
    int n_amb_cmd;
    longint unsigned a;
    longint unsigned b;
    bit [31:0] v;
    bit [127:0] sa;
    bit [127:0] da;
    trace             = $test$plusargs("em_trace");
    nq1               = (env.cfg.num_ports > 1) ? 8 : 4;
    env.host.poll_gap = 16;
    // Functions 0 (PF), 1 (RSS over nq1 queues), 2 (two queues, RX_DEFQ 0).
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, nq1, stream_of(1));
    env.host.pf_assign(2, 2, 1, 1 + nq1, 2, stream_of(2));
    rx_buffer_split('{0, 1, 2});
    begin
      int cells;
      cells         = rxb.cells_total;
      rxb.pool_size = cells / 2;
      for (int f = 0; f < 3; f++) rxb.set_func(f, cells / 2 / 3, cells / 2);
    end
    env.host.pf_set_defq(0, 0);
    env.host.pf_set_defq(1, 0);
    env.host.pf_set_defq(2, 0);
    env.host.pf_filter_add(mac_of(1), 0, 0, 64'h2);
    env.host.pf_filter_add(mac_of(2), 0, 0, 64'h4);
    for (int f = 1; f < 3; f++) begin
      env.host.msi_setup(f, 0, 1);
      for (int q = 0; q < ((f == 1) ? nq1 : 2); q++) begin
        ebt_q_state qs;
        env.host.q_setup(f, q, 1, 8, 8, 11, 0, 4, 8, qs);
        env.host.rx_post(qs, 1 << qs.ring_log2);
        env.host.rx_doorbell(qs);
        rq.push_back(qs);
      end
    end
    rss_spread(1, nq1);
    fork
      env.host.poll_loop();
    join_none
    // Flows.
    sa = rnd128();
    da = rnd128();
    f_q4 = add_flow(1, 0, 0, 0, sa, da, 16'd40000, 16'd80);
    f_m6 = add_flow(1, 1, 1, 0, rnd128(), rnd128(), 16'd5353, 16'd4789);
    f_d4 = add_flow(1, 0, 1, 0, rnd128(), rnd128(), 16'd53, 16'd1053);
    f_qm6 = add_flow(1, 1, 0, 0, rnd128(), rnd128(), 16'd443, 16'd50001);
    f_fr = add_flow(1, 0, 0, 1, {96'h0, 32'hC0A8_0101}, {96'h0, 32'hC0A8_0202}, 16'd7000, 16'd7001);
    f_oor = add_flow(1, 0, 0, 0, rnd128(), rnd128(), 16'd1234, 16'd4321);
    f_two = add_flow(2, 0, 0, 0, sa, da, 16'd40000, 16'd80);
    m_port = add_flow(1, 0, 0, 0, sa, da, 16'd40000, 16'd81);
    m_frag =
      add_flow(1, 0, 0, 0, {96'h0, 32'hC0A8_0101}, {96'h0, 32'hC0A8_0202}, 16'd7000, 16'd7001);
    m_two = add_flow(2, 1, 1, 0, fl_sa[f_m6], fl_da[f_m6], 16'd5353, 16'd4789);
    m_full = add_flow(1, 1, 1, 0, rnd128(), rnd128(), 16'd9, 16'd9);
    // Quotas: six entries for function 1, one for function 2.
    env.host.reg_wr(0, R_FSEL, 32'd1);
    env.host.reg_wr(0, R_EM_QUOTA, 32'd6);
    env.host.reg_wr(0, R_FSEL, 32'd2);
    env.host.reg_wr(0, R_EM_QUOTA, 32'd1);
    // (1) Entries.
    pq_q4 = plain_queue(f_q4);
    pq    = pq_q4;
    e_q4  = entry(f_q4, ebt_em_entry::ACT_QUEUE, (pq + 1) % nq1, 32'h0);
    e_m6  = entry(f_m6, ebt_em_entry::ACT_MARK, 0, 32'h1111_0001);
    e_d4  = entry(f_d4, ebt_em_entry::ACT_DROP, 0, 32'h0);
    pq    = plain_queue(f_qm6);
    e_qm6 = entry(f_qm6, ebt_em_entry::ACT_QUEUE_MARK, (pq + 1) % nq1, 32'h3333_0003);
    pq    = plain_queue(f_fr);
    e_fr  = entry(f_fr, ebt_em_entry::ACT_QUEUE, (pq + 2) % nq1, 32'h0);
    e_oor = entry(f_oor, ebt_em_entry::ACT_QUEUE, nq1 + 3, 32'h0);
    e_two = entry(f_two, ebt_em_entry::ACT_QUEUE_MARK, 1, 32'h6666_0006);
    if (e_fr.l4_type != 0 || e_fr.sport != 0 || e_fr.dport != 0)
      $fatal(1, "%s: test error, the fragment key has L4 fields", name);
    em_add(1, e_q4, ST_DONE, s_q4);
    em_add(1, e_m6, ST_DONE, s_m6);
    em_add(1, e_d4, ST_DONE, s_d4);
    em_add(0, e_qm6, ST_DONE, s_qm6);  // the PF for function 1
    em_add(1, e_fr, ST_DONE, s_fr);
    em_add(1, e_oor, ST_DONE, s_oor);
    e = entry(m_full, ebt_em_entry::ACT_QUEUE, 0, 32'h0);
    em_add(1, e, ST_FULL, s);  // quota of six held
    em_add(2, e_two, ST_DONE, s_two);  // the same five-tuple for function 2
    e = entry(m_two, ebt_em_entry::ACT_QUEUE, 0, 32'h0);
    em_add(2, e, ST_FULL, s);
    e = entry(f_q4, ebt_em_entry::ACT_MARK, 0, 32'h5);
    operands(1, e);
    cmd(1, OP_ADD, 0, 0, ST_DUP, s, a, b);
    expect_eq("slot of the duplicate", s, s_q4);
    em_used(1, 6);
    em_used(2, 1);
    // Query by the PF naming function 1.
    e = entry(f_m6, ebt_em_entry::ACT_QUEUE, 7, 32'h0);
    operands(0, e);
    cmd(0, OP_QUERY, 1, 0, ST_DONE, s, a, b);
    expect_eq("slot of the PF's query", s, s_m6);
    env.host.reg_rd(0, R_EM_ACT, v);
    expect_eq("EM_ACT after the PF's query", v, 32'(ebt_em_entry::ACT_MARK));
    env.host.reg_rd(0, R_EM_MARK, v);
    expect_eq("EM_MARK after the PF's query", v, 32'h1111_0001);
    // (2) Frames of every flow on every port; counter reads exact.
    static_traffic('{f_q4, f_m6, f_d4, f_qm6, f_fr, f_oor, f_two, m_port, m_frag, m_two, m_full},
                   (env.cfg.num_ports > 1) ? 4 : 3);
    em_count(1, s_q4, e_q4, ST_DONE);
    em_count(1, s_m6, e_m6, ST_DONE);
    em_count(1, s_d4, e_d4, ST_DONE);
    em_count(0, s_qm6, e_qm6, ST_DONE);
    em_count(1, s_fr, e_fr, ST_DONE);
    em_count(1, s_oor, e_oor, ST_DONE);
    em_count(2, s_two, e_two, ST_DONE);
    em_count(2, s_q4, e_q4, ST_NOTOWN);
    em_count(0, s_q4, e_q4, ST_DONE);
    if (e_q4.hits == 0 || e_fr.hits == 0 || e_d4.hits == 0 || e_two.hits == 0)
      $fatal(1, "%s: test error, an entry without hits", name);
    $display("%s: static phase: %0d frames; hits %0d %0d %0d %0d %0d %0d %0d", name, n_frames,
             e_q4.hits, e_m6.hits, e_d4.hits, e_qm6.hits, e_fr.hits, e_oor.hits, e_two.hits);
    // (3) Deletes and re-adds: the queue entry deleted (then not found), the drop entry
    // deleted by the PF, the queue key added again with a mark, counting from zero.
    em_del(1, e_q4, ST_DONE);
    em_del(1, e_q4, ST_NOENT);
    em_del(0, e_d4, ST_DONE);
    static_traffic('{f_q4, f_d4}, 2);
    e_q4 = entry(f_q4, ebt_em_entry::ACT_MARK, 0, 32'h4444_0004);
    em_add(1, e_q4, ST_DONE, s_q4);
    em_used(1, 5);
    static_traffic('{f_q4, f_d4, f_two}, 2);
    em_count(1, s_q4, e_q4, ST_DONE);
    em_count(2, s_two, e_two, ST_DONE);
    // (4) Under traffic on every port: the key of f_q4 deleted and added again with other
    // actions while frames of it, of another entry and of a miss arrive.
    g_hdr_cyc[0].delete();
    g_hdr_cyc[1].delete();
    rt_cmpl0     = env.sb.n_rx_cmpl;
    g_cls_tap_on = 1;
    traffic_on   = 1;
    fork
      predictor();
    join_none
    for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
      fork
        automatic int pa = p;
        rt_traffic(pa, '{f_q4, f_q4, f_m6, m_port});
      join_none
    end
    // At least the configuration's command count, and more (up to MaxRtCmds) until
    // MinWindowFrames frames have fallen in a command's window, so that the window case is
    // met on every seed; always ending on a re-add (odd k), which the checks below expect.
    nrt = (env.cfg.num_ports > 1) ? 16 : 40;
    pq  = pq_q4;
    for (
      int k = 0; k < nrt || k % 2 == 1 || (amb_o.size() < MinWindowFrames && k < MaxRtCmds); k++
    ) begin
      if (k >= nrt) nrt = k + 1;
      wait_cycles(int'(env.rng.range(100, 400)));
      if (k % 2 == 0) rt_cmd(e_q4, 0);
      else begin
        if (k % 4 == 1) e_q4 = entry(f_q4, ebt_em_entry::ACT_QUEUE, (pq + 1) % nq1, 32'h0);
        else e_q4 = entry(f_q4, ebt_em_entry::ACT_QUEUE_MARK, (pq + 2) % nq1, 32'h7700_0000 | k);
        rt_cmd(e_q4, 1);
      end
    end
    wait_cycles(300);
    traffic_on = 0;
    while (n_port_done < int'(env.cfg.num_ports)) wait_cycles(10);
    begin
      int t;
      t = 0;
      while (pend[0].size() + pend[1].size() > 0 && t < 2000) begin
        wait_cycles(10);
        t++;
      end
    end
    if (pend[0].size() + pend[1].size() != 0)
      $fatal(1, "%s: %0d frames never classified", name, pend[0].size() + pend[1].size());
    wait_done();
    wait_cycles(3000);
    g_cls_tap_on = 0;
    // Each frame in a window arrived in exactly one of its two results.
    n_amb_cmd    = 0;
    foreach (amb_o[i]) begin
      int left;
      left = 0;
      foreach (env.sb.rx_tolerated[q])
      foreach (env.sb.rx_tolerated[q][j])
      if (env.sb.rx_tolerated[q][j] == amb_o[i] || env.sb.rx_tolerated[q][j] == amb_n[i]) left++;
      if (left != 1)
        $fatal(
          1,
          "%s: frame '%s' in a command's window delivered %0d times",
          name,
          amb_o[i].name,
          2 - left
        );
      n_amb_cmd++;
    end
    // Counters: exact outside the windows, within the frames in them.
    begin
      longint unsigned a2;
      longint unsigned b2;
      int mh;
      // The slot of the last add, by a query.
      operands(1, e_q4);
      cmd(1, OP_QUERY, 0, 0, ST_DONE, s, a2, b2);
      cmd(1, OP_COUNT, 0, s, ST_DONE, s, a2, b2);
      env.host.reg_rd(1, R_EM_COUNT, v);
      mh = maybe_of(e_q4);
      n_checks++;
      if (v < e_q4.hits || v > e_q4.hits + mh)
        $fatal(
          1,
          "%s: EM_COUNT of the re-added key %0d, expected %0d to %0d",
          name,
          v,
          e_q4.hits,
          e_q4.hits + mh
        );
      em_count(1, s_m6, e_m6, ST_DONE);
    end
    em_used(1, 5);
    $display("%s: run-time phase: %0d frames, %0d commands, %0d frames exact, %0d in a %s", name,
             n_sent, nrt, n_exact_rt, n_amb_cmd, "command's window with two results");
    if (n_amb_cmd == 0) $fatal(1, "%s: no frame fell in a command's window", name);
    $display("%s: %0d values checked", name, n_checks);
    finish();
  endtask
endclass
