// ebt_test_rx_qrange: the receive queue-range check (classifier page, "Lookup pipeline" and
// "Decision"; receive buffer page, "Admission" and "Replication"; statistics page, "What is
// counted"). Four functions of two RX queues each: the PF (queues 0 and 1), function 1 with
// RSS over a table of which about half the entries lie outside its two queues, function 2
// with RSS off, function 3 at the top of the queue space (Dual 1,022 and 1,023, Compact 6
// and 7). Filter entries: unicast to each function alone and to functions 1 and 2, broadcast
// to all four, multicast to 1 and 3, to 2 and 3, and to 3 alone; misses go to the PF.
// Phases, each a random mix of frames of every kind (IPv4 and IPv6, TCP and UDP, non-IP),
// spaced so that each is decided before the next: (1) every RX_DEFQ in range: an entry
// outside function 1's range falls back to its RX_DEFQ with the hash reported; (2) function
// 1's RX_DEFQ 2 (base + RX_DEFQ is function 2's first queue): its unicast frames whose
// entry is in range are delivered, the others and its non-IP frames are port
// no-destination drops, its replicas RX drops of function 1 on no queue; (3) function 1
// back in range, function 2's RX_DEFQ 3 (base + RX_DEFQ is queue 7: function 3's second on
// Compact, no function's on Dual) and function 3's 2 (base + RX_DEFQ is the block's queue
// count): their unicast frames (RSS off) no-destination drops, their replicas drops of each
// function (multicast to 3 alone and to 2 and 3 included), the other replicas of each
// frame delivered; (4) every RX_DEFQ in range again. Every completion is compared by the
// scoreboard (queue, bytes, hash and type, fields); after each phase every RX packet and
// RX drop counter of every function and of every owned queue, STATS_PORT_NODEST of every
// port and FILT_MISSES are read and compared with the counter model; mismatches are listed
// and the test fails at the end. Each phase sends at least its share of random frames and
// goes on (at most 600 more) until each of its cases has occurred MinCase times (a
// multicast frame to function 3 alone refused: twice).
class ebt_test_rx_qrange extends ebt_test_isol;
  localparam int MinCase = 4;
  localparam int R_PORT_NODEST = 'hA00;  // STATS_PORT_NODEST[p] at + 8 p (PF region)
  localparam bit [47:0] BC = 48'hFF_FF_FF_FF_FF_FF;  // functions 0 to 3
  localparam bit [47:0] UC_12 = 48'h02_00_00_00_00_12;  // unicast, functions 1 and 2
  localparam bit [47:0] MC_13 = 48'h01_00_5E_00_00_13;  // multicast, functions 1 and 3
  localparam bit [47:0] MC_23 = 48'h01_00_5E_00_00_23;  // multicast, functions 2 and 3
  localparam bit [47:0] MC_3 = 48'h01_00_5E_00_00_03;  // multicast, function 3 alone
  // Frame kinds of a round.
  localparam int K_UC_IP = 0;  // unicast IP frame to one function
  localparam int K_UC_RAW = 1;  // unicast non-IP frame to one function
  localparam int K_GROUP = 2;  // a frame to one of the replicated entries
  localparam int K_MISS = 3;  // a filter miss (the PF's RX_DEFQ)

  ebt_q_state rq[int];  // absolute RX queue -> queue
  int n_tag = 0;
  int n_sent = 0;
  int n_bad = 0;  // counters that disagreed with the model
  longint unsigned n_miss = 0;
  // Cases of the current phase: function 1's IP frames whose entry is in range (delivered
  // by RSS), out of range (fallen back to RX_DEFQ), each delivered or without destination;
  // replicas refused per function, of which multicast frames to function 3 alone; unicast
  // frames without destination per function.
  int c_rss_in;
  int c_rss_fallback;
  int c_rss_nodest;
  int c_uc_nodest[4];
  int c_rep_drop[4];
  int c_rep_ok;
  int c_solo_drop;

  function new(ebt_env e);
    super.new(e, "rx_qrange");
  endfunction

  function bit [47:0] mac_of(int f);
    return 48'h02_00_00_00_00_00 | 48'(f);
  endfunction

  // A unicast IP frame: IPv4 or IPv6, TCP or UDP, random addresses and ports, whose payload
  // starts with a unique tag.
  function ebt_frame mk_ip(bit [47:0] dmac, int len);
    ebt_pkt_build b = new();
    byte unsigned d[$];
    byte unsigned pay[$];
    bit [31:0] tag;
    ebt_frame fr = new();
    tag     = 32'h0F00_0000 | 32'(n_tag++);
    b.dmac  = dmac;
    b.v6    = env.rng.chance(40);
    b.udp   = env.rng.chance(50);
    b.sport = 16'(env.rng.next32());
    b.dport = 16'(env.rng.next32());
    b.src4  = env.rng.next32();
    b.dst4  = env.rng.next32();
    for (int i = 0; i < len; i++) pay.push_back(8'(i + int'(tag)));
    for (int i = 0; i < 4; i++) pay[i] = tag[31-8*i-:8];
    b.build(d, pay, env.rng);
    fr.data = d;
    fr.name = $sformatf("t%08h", tag);
    return fr;
  endfunction

  // A non-IP frame (EtherType 88B5, local experimental) of len bytes.
  function ebt_frame mk_raw(bit [47:0] dmac, int len);
    bit [31:0] tag;
    ebt_frame fr = new();
    tag = 32'h0F00_0000 | 32'(n_tag++);
    for (int i = 5; i >= 0; i--) fr.data.push_back(dmac[8*i+:8]);
    for (int i = 5; i >= 0; i--) fr.data.push_back(8'(8'h10 + i));
    fr.data.push_back(8'h88);
    fr.data.push_back(8'hB5);
    for (int i = 0; i < 4; i++) fr.data.push_back(tag[31-8*i-:8]);
    while (fr.data.size() < len) fr.data.push_back(8'(fr.data.size() + int'(tag)));
    fr.name = $sformatf("t%08h", tag);
    return fr;
  endfunction

  // Function 1's indirection entry for frame fr under its key and table (the test's own
  // account of the case, not a prediction): -1 when RSS does not apply.
  function int f1_entry(ebt_frame fr);
    ebt_pkt_info p;
    byte unsigned in[$];
    int ht;
    bit [31:0] h;
    p = ebt_pkt_info::parse(fr.data);
    ebt_nic_model::rss_input(p, in, ht);
    if (ht == ebt_pkg::HASH_NONE || !env.model.fn[1].rss_en) return -1;
    h = ebt_toeplitz::hash(env.model.fn[1].rss_key, in);
    return env.model.fn[1].rss_ind[h&32'(env.cfg.rss_table-1)];
  endfunction

  // Predict fr, pass every delivery through the admission model, send it on the next port,
  // and count the cases it makes.
  function void send_case(ebt_frame fr, int kind, int f);
    ebt_rx_expect xs[$];
    longint unsigned nd0;
    longint unsigned dr0[4];
    int p;
    int e;
    p   = n_sent % int'(env.cfg.num_ports);
    nd0 = env.sb.cnt.port_nodest[p];
    for (int g = 0; g < 4; g++) dr0[g] = env.sb.cnt.fn_get(g, ebt_cnt_model::C_RX_DROPS);
    e       = (kind == K_UC_IP && f == 1) ? f1_entry(fr) : -1;
    fr.port = p;
    env.model.predict_rx(fr, xs);
    foreach (xs[i]) if (env.model.rxq.exists(xs[i].abs_q)) rx_sync(env.model.rxq[xs[i].abs_q]);
    foreach (xs[i]) if (rxb.admit(xs[i].func, xs[i].abs_q, xs[i].length)) env.sb.add_rx(xs[i]);
    env.mac_rx[p].send(fr);
    n_sent++;
    if (env.sb.cnt.port_nodest[p] != nd0 && kind != K_MISS && kind != K_GROUP) c_uc_nodest[f]++;
    if (e >= 0) begin
      if (env.sb.cnt.port_nodest[p] != nd0) c_rss_nodest++;
      else if (e < env.model.fn[1].rxq_count) c_rss_in++;
      else c_rss_fallback++;
    end
    if (kind == K_GROUP) begin
      for (int g = 0; g < 4; g++)
      if (env.sb.cnt.fn_get(g, ebt_cnt_model::C_RX_DROPS) != dr0[g]) c_rep_drop[g]++;
      c_rep_ok += xs.size();
    end
  endfunction

  // One frame of a random kind.
  function void one_frame();
    int k;
    int f;
    int len;
    bit [47:0] grp[5];
    int d3;
    d3  = c_rep_drop[3];
    grp = '{BC, UC_12, MC_13, MC_23, MC_3};
    k   = int'(env.rng.range(0, 9));
    f   = int'(env.rng.range(0, 3));
    len = int'(env.rng.range(20, 246));
    if (k < 5) send_case(mk_ip(mac_of(f), len), K_UC_IP, f);
    else if (k < 6) send_case(mk_raw(mac_of(f), len + 54), K_UC_RAW, f);
    else if (k < 9) begin
      int g;
      g = int'(env.rng.range(0, 4));
      send_case(mk_ip(grp[g], len), K_GROUP, -1);
      // Multicast to function 3 alone: a replica, refused as one (never a no-destination
      // drop) while function 3's RX_DEFQ is outside its range.
      if (g == 4 && c_rep_drop[3] != d3) c_solo_drop++;
    end else begin
      n_miss++;
      send_case(mk_ip(48'h02_00_00_CC_00_00 | 48'(n_tag), len), K_MISS, 0);
    end
  endfunction

  // Whether phase ph has produced each of its cases MinCase times.
  function bit met(int ph);
    bit ok;
    ok = (c_rss_in >= MinCase);
    case (ph)
      2:
      ok &= (c_rss_nodest >= MinCase) && (c_uc_nodest[1] >= MinCase) && (c_rep_drop[1] >= MinCase);
      3:
      ok &= (c_rss_fallback >= MinCase) && (c_uc_nodest[2] >= MinCase) &&
          (c_uc_nodest[3] >= MinCase) && (c_rep_drop[2] >= MinCase) &&
          (c_rep_drop[3] >= MinCase) && (c_solo_drop >= 2);
      default: ok &= (c_rss_fallback >= MinCase);
    endcase
    return ok;
  endfunction

  // Phase ph: n random frames, then more (every other one an IP frame of function 1) until
  // its cases are met; every delivery waited for and the counters compared.
  task phase(int ph, string when, int n);
    int t;
    c_rss_in       = 0;
    c_rss_fallback = 0;
    c_rss_nodest   = 0;
    c_rep_ok       = 0;
    c_solo_drop    = 0;
    foreach (c_uc_nodest[i]) c_uc_nodest[i] = 0;
    foreach (c_rep_drop[i]) c_rep_drop[i] = 0;
    for (int i = 0; i < n; i++) begin
      one_frame();
      wait_cycles(60);
    end
    t = 0;
    while (!met(
      ph
    ) && t < 600) begin
      if (t % 2 == 0) send_case(mk_ip(mac_of(1), int'(env.rng.range(20, 246))), K_UC_IP, 1);
      else one_frame();
      wait_cycles(60);
      t++;
    end
    rx_settle();
    wait_done(200000);
    foreach (rq[q]) rx_sync(rq[q]);
    wait_cycles(200);
    $display("%s: phase %0d, %s: %0d frames; function 1's entries in range %0d, %s %0d, %s %0d",
             name, ph, when, n + t, c_rss_in, "fallen back", c_rss_fallback, "without destination",
             c_rss_nodest);
    $display("%s: phase %0d: unicast without destination %0d/%0d/%0d/%0d, %s %0d/%0d/%0d/%0d",
             name, ph, c_uc_nodest[0], c_uc_nodest[1], c_uc_nodest[2], c_uc_nodest[3],
             "replicas refused", c_rep_drop[0], c_rep_drop[1], c_rep_drop[2], c_rep_drop[3]);
    $display("%s: phase %0d: %0d multicast frames to function 3 alone refused", name, ph,
             c_solo_drop);
    if (!met(ph)) $fatal(1, "%s: test error: phase %0d did not produce its cases", name, ph);
    check_counts(when);
  endtask

  function void compare(string what, longint unsigned got, longint unsigned exp);
    n_checks++;
    if (got == exp) return;
    n_bad++;
    $display("%s: COUNTER MISMATCH %s: read %0d, model %0d", name, what, got, exp);
  endfunction

  // Every RX packet and RX drop counter of every function and of every queue it owns, and
  // the port no-destination counters, against the counter model; FILT_MISSES against the
  // misses sent.
  task check_counts(string when);
    longint unsigned v;
    bit [31:0] w;
    for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
      rd64(0, R_PORT_NODEST + 8 * p, v);
      compare($sformatf("STATS_PORT_NODEST[%0d] %s", p, when), v, env.sb.cnt.port_nodest[p]);
    end
    for (int f = 0; f < 4; f++) begin
      rd64(f, R_STATS_FN_RX_PKTS, v);
      compare($sformatf("function %0d RX packets %s", f, when), v, env.sb.cnt.fn_get(
              f, ebt_cnt_model::C_RX_PKTS));
      rd64(f, R_STATS_FN_RX_DROPS, v);
      compare($sformatf("function %0d RX drops %s", f, when), v, env.sb.cnt.fn_get(
              f, ebt_cnt_model::C_RX_DROPS));
      for (int rel = 0; rel < env.model.fn[f].rxq_count; rel++) begin
        int q;
        q = env.model.fn[f].rxq_base + rel;
        env.host.reg_wr(f, R_STATS_QSEL, 32'(rel));
        rd64(f, R_STATS_Q_RX_PKTS, v);
        compare($sformatf("function %0d queue %0d RX packets %s", f, rel, when), v,
                env.sb.cnt.q_get(q, ebt_cnt_model::C_RX_PKTS));
        rd64(f, R_STATS_Q_RX_DROPS, v);
        compare($sformatf("function %0d queue %0d RX drops %s", f, rel, when), v, env.sb.cnt.q_get(
                q, ebt_cnt_model::C_RX_DROPS));
      end
    end
    env.host.reg_rd(0, R_FILT_MISSES, w);
    compare($sformatf("FILT_MISSES %s", when), w, n_miss);
    foreach (rxb.drops_f[f])
      if (rxb.drops_f[f] != 0)
        $fatal(1, "%s: test error: function %0d short of receive space %s", name, f, when);
  endtask

  virtual task run();
    byte unsigned key[40];
    int ind[128];
    int cells;
    int nrx;
    int n;
    ebt_q_state q;
    nrx                      = int'(env.cfg.num_rxq);
    n                        = (env.cfg.cfg_sel == 0) ? 48 : 32;
    env.axi.wr_min           = 10;
    env.axi.wr_max           = 100;
    // Every drop is predicted by the model (no function is ever short of space): the
    // end-of-test counter check compares the drop counters too.
    env.sb.cnt.drops_unknown = 0;
    cells                    = rxb.cells_total;
    env.host.pf_assign(0, 0, 1, 0, 2, stream_of(0));
    env.host.pf_assign(1, 1, 1, 2, 2, stream_of(1));
    env.host.pf_assign(2, 2, 1, 4, 2, stream_of(2));
    env.host.pf_assign(3, 3, 1, nrx - 2, 2, stream_of(3));
    for (int f = 0; f < 4; f++) rxb_program(cells / 2, f, cells / 8, cells / 2);
    env.host.pf_set_rx_miss(1);
    for (int f = 0; f < 4; f++) env.host.pf_set_defq(f, f % 2);
    for (int f = 0; f < 4; f++) env.host.pf_filter_add(mac_of(f), 0, 0, 64'h1 << f);
    env.host.pf_filter_add(UC_12, 0, 0, 64'h6);
    env.host.pf_filter_add(BC, 0, 0, 64'hF);
    env.host.pf_filter_add(MC_13, 0, 0, 64'hA);
    env.host.pf_filter_add(MC_23, 0, 0, 64'hC);
    env.host.pf_filter_add(MC_3, 0, 0, 64'h8);
    // Function 1: entries 0 and 1 (its queues), 2 (its RX queue count) and random ones up to
    // 1,023, in turn.
    random_key(key);
    foreach (ind[i]) begin
      case (i % 4)
        0: ind[i] = 0;
        1: ind[i] = 1;
        2: ind[i] = 2;
        default: ind[i] = int'(env.rng.range(3, 1023));
      endcase
    end
    env.host.set_rss(1, key, ind, 1);
    for (int f = 0; f < 4; f++) begin
      env.host.msi_setup(f, 0);
      for (int rel = 0; rel < 2; rel++) begin
        env.host.q_setup(f, rel, 1, 6, 6, 11, 0, 1, 0, q);
        rq[q.abs_q] = q;
        env.host.rx_post(q, 32);
        env.host.rx_doorbell(q);
      end
    end
    fork
      env.host.poll_loop();
    join_none
    // (1) Every RX_DEFQ in range.
    phase(1, "with every RX_DEFQ in range", n);
    // (2) Function 1's RX_DEFQ outside its range, base + RX_DEFQ on function 2's first queue.
    env.host.pf_set_defq(1, 2);
    phase(2, "with function 1's RX_DEFQ 2", n);
    // (3) Function 1 back; functions 2 and 3 outside their ranges.
    env.host.pf_set_defq(1, 1);
    env.host.pf_set_defq(2, 3);
    env.host.pf_set_defq(3, 2);
    phase(3, "with function 2's RX_DEFQ 3 and function 3's 2", n);
    // (4) Every RX_DEFQ in range again.
    env.host.pf_set_defq(2, 0);
    env.host.pf_set_defq(3, 1);
    phase(4, "with every RX_DEFQ in range again", n);
    wait_cycles(1000);
    rxb_check("at the end", '{0, 1, 2, 3});
    expect_eq("RXB_FREE at the end (model)", rxb.free_cells(), rxb.cells_total);
    $display("%s: %0d frames sent, %0d misses, %0d drops predicted, %0d values compared, %0d %s",
             name, n_sent, n_miss, env.model.n_rx_drop_pred, n_checks, n_bad, "wrong");
    if (n_bad != 0) $fatal(1, "%s: %0d counter values disagree with the model", name, n_bad);
    finish();
  endtask
endclass
