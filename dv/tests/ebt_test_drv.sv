// ebt_test_drv: the C driver (sw/ebt_drv.c) against the block through DPI-C. The driver
// reads NUM_FUNC (checked against the configuration), assigns the PF's and function 1's
// queues, sets up MSI vectors and event vectors, and runs the queue setup sequence for
// function 1's TX queues (one per port) and an RX queue. Mailboxes: function 1 sends 16 words
// to the PF (PF event MSI, MBOX_PF_PEND shows function 1, the PF receives the same words and
// acknowledges), then the PF sends to function 1 (function event MSI, same words, a second
// receive finds nothing). Traffic on the queues the driver set up: TX packets posted and rung
// by the driver, RX buffers posted by the driver; the driver polls both completion rings and
// re-arms; every frame and completion is checked against the model. With +drv_flr=1 the PF
// then resets function 1 through the driver and waits for done.
class ebt_test_drv extends ebt_test_base;
  ebt_drv_port drv;
  ebt_q_state  qs   [$];  // driver handle h is qs[h]
  int          rx_h;

  function new(ebt_env e, string n = "drv");
    super.new(e, n);
  endfunction

  // Mirror of a queue the driver set up, for the model, scoreboard and ordering monitor.
  function ebt_q_state mirror(int f, int rel, bit rx, int ring_log2, int cq_log2, int pb, int vec,
                              int mc, int mt);
    ebt_q_state q = new();
    q.rx        = rx;
    q.func      = f;
    q.rel       = rel;
    q.abs_q     = (rx ? env.model.fn[f].rxq_base : env.model.fn[f].txq_base) + rel;
    q.ring_log2 = ring_log2;
    q.cq_log2   = cq_log2;
    q.ring_base = env.host.alloc(f, (1 << ring_log2) * (rx ? 8 : 16), 64);
    q.cq_base   = env.host.alloc(f, (1 << cq_log2) * 16, 64);
    if (rx) q.buf_log2 = pb;
    else q.port = pb;
    q.vector    = vec;
    q.mod_count = mc;
    q.mod_timer = mt;
    q.enabled   = 1;
    return q;
  endfunction

  task drv_q_setup(ebt_q_state q);
    int h;
    h = qs.size();
    drv.run_ok(ebt_drv_port::OP_Q_SETUP,
               '{
                 h,
                 q.func,
                 q.rel,
                 q.rx,
                 q.ring_base,
                 q.ring_log2,
                 q.cq_base,
                 q.cq_log2,
                 q.vector,
                 q.mod_count,
                 q.mod_timer,
                 q.rx ? 0 : q.port,
                 q.rx ? q.buf_log2 : 0
               },
               "q_setup");
    qs.push_back(q);
    if (q.rx) env.model.rxq[q.abs_q] = q;
    else env.model.txq[q.abs_q] = q;
    env.omon.add_queue(q);
  endtask

  task drv_fn_setup(int f, int tb, int tc, int rb, int rc);
    ebt_fn_state s;
    drv.run_ok(ebt_drv_port::OP_FN_SETUP, '{f, tb, tc, rb, rc, stream_of(f), 0}, "fn_setup");
    s                     = env.model.fn[f];
    s.enable              = 1;
    s.txq_base            = tb;
    s.txq_count           = tc;
    s.rxq_base            = rb;
    s.rxq_count           = rc;
    s.stream_id           = stream_of(f);
    env.omon.stream_id[f] = stream_of(f);
  endtask

  task drv_msi(int f, int v);
    bit [63:0] a;
    a = ebt_host_drv::msi_addr(f, v);
    drv.run_ok(ebt_drv_port::OP_MSI_SETUP, '{f, v, a, ebt_host_drv::msi_data(f, v), 0},
               "msi_setup");
    env.omon.msi_vec[a] = (f << 4) | v;
  endtask

  task wait_msi(int f, int v, int n0, string what);
    int t;
    t = 0;
    while (env.host.msi_total(
      f, v
    ) <= n0) begin
      wait_cycles(10);
      if (++t > 500) $fatal(1, "%s: no event MSI of function %0d vector %0d %s", name, f, v, what);
    end
  endtask

  task mbox_round(int from_f, bit pf_sends);
    longint w[$];
    longint args[$];
    int ret;
    int dst_f;
    int dst_v;
    int m0;
    bit [31:0] pend;
    for (int i = 0; i < 16; i++) w.push_back(longint'(env.rng.next32()));
    dst_f = pf_sends ? from_f : 0;
    dst_v = pf_sends ? 1 : 2;
    m0    = env.host.msi_total(dst_f, dst_v);
    args  = {from_f, pf_sends};
    foreach (w[i]) args.push_back(w[i]);
    drv.run_ok(ebt_drv_port::OP_MBOX_SEND, args, "mbox_send");
    wait_msi(dst_f, dst_v, m0, "after a mailbox send");
    if (!pf_sends) begin
      env.host.reg_rd(0, 'h858, pend);
      if (!pend[from_f])
        $fatal(1, "%s: MBOX_PF_PEND_LO %08h without function %0d", name, pend, from_f);
    end
    drv.run_op(ebt_drv_port::OP_MBOX_RECV, '{from_f, !pf_sends}, ret);
    if (ret != 0) $fatal(1, "%s: mailbox receive returned %0d", name, ret);
    for (int i = 0; i < 16; i++)
      if (32'(drv.result(i)) != 32'(w[i]))
        $fatal(
          1,
          "%s: mailbox word %0d %s: got %08h sent %08h",
          name,
          i,
          pf_sends ? "to the function" : "to the PF",
          32'(drv.result(
            i
          )),
          32'(w[i])
        );
    if (!pf_sends) begin
      env.host.reg_rd(0, 'h858, pend);
      if (pend[from_f])
        $fatal(1, "%s: MBOX_PF_PEND_LO %08h still set after the acknowledge", name, pend);
    end
    drv.run_op(ebt_drv_port::OP_MBOX_RECV, '{from_f, !pf_sends}, ret);
    if (ret != ebt_drv_port::E_EMPTY)
      $fatal(1, "%s: a second mailbox receive returned %0d, expected empty", name, ret);
  endtask

  // One TX packet: UDP or TCP over IPv4 or IPv6 with both checksums requested (IPv4 header
  // checksum on IPv4), one or two buffers.
  task tx_packet(int h, int k);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    b.udp          = env.rng.chance(50);
    b.v6           = env.rng.chance(30);
    b.src4         = 32'h0A01_0000 | 32'(k);
    b.good_l4_csum = 0;
    b.good_ip_csum = b.v6;
    for (int i = 0; i < int'(env.rng.range(1, 900)); i++) pay.push_back(8'(env.rng.next32()));
    b.build(pkt, pay, env.rng);
    d0         = '0;
    d0.l4_csum = 1;
    d0.ip_csum = !b.v6;
    drv_tx_post(h, pkt, d0, env.rng.chance(40) ? 2 : 1, $sformatf("drv_pkt%0d", k));
  endtask

  // Post one packet through the driver: the application writes it into nb buffers (cut at
  // random, each at a random byte offset), the host's prediction is made at the queue's
  // producer index, and the driver writes the descriptors with d0's offload request (IPv4
  // and L4 checksums, TSO with MSS and header length, VLAN insertion). A full ring answers
  // busy: completions are consumed and the post is tried again.
  task drv_tx_post(int h, const ref byte unsigned pkt[$], input ebt_pkg::ebt_tx_desc_t d0, int nb,
                   string nm);
    longint args[$];
    int cut[$];
    int step;
    step = pkt.size() / nb;
    if (nb < 1 || nb > 16 || step < 2)
      $fatal(1, "%s: %0d buffers for %0d bytes", name, nb, pkt.size());
    void'(env.host.tx_expect(qs[h], pkt, d0, nb, nm));
    cut.push_back(0);
    for (int i = 1; i < nb; i++) cut.push_back(i * step + int'(env.rng.range(0, step / 2)));
    cut.push_back(pkt.size());
    args = {h, nb, d0.ip_csum, d0.l4_csum, d0.tso, d0.vlan_ins, d0.hdr_len, d0.mss, d0.vlan_tci};
    for (int i = 0; i < nb; i++) begin
      bit [63:0] a;
      byte unsigned piece[$];
      int n;
      n     = cut[i+1] - cut[i];
      a     = env.host.get_chunk(qs[h].func, (n > 1984) ? 17 : 11) + 64'(env.rng.range(0, 63));
      piece = pkt[cut[i]:cut[i+1]-1];
      env.mem.wr_bytes(a, piece);
      args.push_back(longint'(a));
      args.push_back(n);
    end
    forever begin
      int ret;
      int n;
      drv.run_op(ebt_drv_port::OP_TX_POST, args, ret);
      if (ret == 0) break;
      if (ret != ebt_drv_port::E_BUSY) $fatal(1, "%s: tx_post returned %0d", name, ret);
      drv.run_ok(ebt_drv_port::OP_TX_DOORBELL, '{h}, "tx_doorbell");
      for (int h2 = 0; h2 < qs.size(); h2++) poll(h2, n);
      wait_cycles(50);
    end
    if (int'(drv.result(0)) != qs[h].prod)
      $fatal(1, "%s: driver posted at %0d, expected %0d", name, drv.result(0), qs[h].prod);
    qs[h].prod = (qs[h].prod + nb) & 16'hFFFF;
  endtask

  task rx_post(int h, int n);
    longint args[$];
    args = {h, n};
    for (int i = 0; i < n; i++)
      args.push_back(longint'(env.host.get_chunk(qs[h].func, qs[h].buf_log2)));
    drv.run_ok(ebt_drv_port::OP_RX_POST, args, "rx_post");
    qs[h].prod = (qs[h].prod + n) & 16'hFFFF;
    drv.run_ok(ebt_drv_port::OP_RX_DOORBELL, '{h}, "rx_doorbell");
  endtask

  // Poll one queue through the driver; hand every completion to the scoreboard.
  task poll(int h, output int n);
    int ret;
    ebt_q_state q;
    q = qs[h];
    n = 0;
    forever begin
      bit [127:0] e;
      drv.run_op(ebt_drv_port::OP_CQ_POLL, '{h}, ret);
      if (ret == 0) break;
      if (ret != 1) $fatal(1, "%s: cq_poll returned %0d", name, ret);
      if (int'(drv.result(2)) != q.cq_cons)
        $fatal(1, "%s: driver consumed index %0d, expected %0d", name, drv.result(2), q.cq_cons);
      e = {64'(drv.result(1)), 64'(drv.result(0))};
      if (q.rx) rx_consume(q, e);
      else begin
        ebt_pkg::ebt_tx_cmpl_t c;
        c = e;
        env.sb.tx_cmpl(q.abs_q, e);
        q.desc_cons = (q.desc_cons + int'(c.desc_count)) & 16'hFFFF;
      end
      q.cq_cons = (q.cq_cons + 1) & 16'hFFFF;
      n++;
    end
    if (n > 0) begin
      if (q.rx) rx_post(h, n);
      drv.run_ok(ebt_drv_port::OP_CQ_DOORBELL, '{h, 1}, "cq_doorbell");
    end
  endtask

  task rx_consume(ebt_q_state q, bit [127:0] e);
    ebt_pkg::ebt_rx_cmpl_t c;
    byte unsigned data[$];
    bit [63:0] cq_addr;
    int left;
    c       = e;
    cq_addr = q.cq_base + 64'(16 * (q.cq_cons & ((1 << q.cq_log2) - 1)));
    left    = int'(c.length);
    for (int i = 0; i < int'(c.buf_count); i++) begin
      bit [63:0] b;
      int n;
      byte unsigned part[$];
      b = env.mem.rd_le(q.ring_base + 64'(8 * ((int'(c.desc_idx) + i) & ((1 << q.ring_log2) - 1))),
                        8);
      b[5:0] = 0;
      n = (left > (1 << q.buf_log2)) ? (1 << q.buf_log2) : left;
      if (n > 0) begin
        env.mem.rd_bytes(b, n, part);
        foreach (part[k]) data.push_back(part[k]);
      end
      left -= n;
    end
    env.sb.rx_cmpl(q.abs_q, e, data, env.omon.cq_aw_cycle(cq_addr), env.omon.pay_wait(cq_addr), q);
    q.desc_cons = (q.desc_cons + int'(c.buf_count)) & 16'hFFFF;
  endtask

  virtual task run();
    int ret;
    int npk;
    int ntxq;
    int n;
    longint unsigned t0;
    drv = new(env.axil, env.mem);
    if (!$value$plusargs("pkts=%d", npk)) npk = 40;
    // Device.
    drv.run_ok(ebt_drv_port::OP_INIT, '{}, "init");
    if (drv.result(
        0
      ) != longint'(env.cfg.num_func) || drv.result(
        1
      ) != longint'(env.cfg.num_ports) || drv.result(
        2
      ) != longint'(env.cfg.num_txq))
      $fatal(
        1,
        "%s: driver found %0d functions, %0d ports, %0d queues",
        name,
        drv.result(
          0
        ),
        drv.result(
          1
        ),
        drv.result(
          2
        )
      );
    // Functions, vectors, event vectors.
    ntxq = int'(env.cfg.num_ports);
    drv_fn_setup(0, 0, 1, 0, 1);
    drv_fn_setup(1, 1, ntxq, 1, 1);
    drv_msi(0, 2);
    drv_msi(1, 0);
    drv_msi(1, 1);
    drv.run_ok(ebt_drv_port::OP_EVENT_VEC, '{0, 2}, "event_vec");
    drv.run_ok(ebt_drv_port::OP_EVENT_VEC, '{1, 1}, "event_vec");
    env.model.fn[0].event_vec = 2;
    env.model.fn[1].event_vec = 1;
    // Queues of function 1.
    for (int p = 0; p < ntxq; p++) drv_q_setup(mirror(1, p, 0, 5, 5, p, 0, 2, 2));
    rx_h = qs.size();
    drv_q_setup(mirror(1, 0, 1, 5, 5, 11, 0, 1, 0));
    // Mailboxes both ways.
    mbox_round(1, 0);
    mbox_round(1, 1);
    $display("%s: mailboxes both ways passed", name);
    // Receive set-up the driver does not cover: buffer quotas, filter entry, default queue.
    rx_buffer_split('{0, 1});
    env.host.pf_set_defq(1, 0);
    env.host.pf_filter_add(48'h02_00_00_00_00_01, 0, 0, 64'h2);
    rx_post(rx_h, 32);
    // Traffic.
    for (int k = 0; k < npk; k++) begin
      int h;
      h = int'(env.rng.range(0, ntxq - 1));
      tx_packet(h, k);
      if (env.rng.chance(50)) drv.run_ok(ebt_drv_port::OP_TX_DOORBELL, '{h}, "tx_doorbell");
      if (env.rng.chance(50)) begin
        ebt_pkt_build b = new();
        byte unsigned fr_d[$];
        byte unsigned pay[$];
        ebt_frame fr = new();
        b.udp  = env.rng.chance(50);
        b.src4 = 32'h0A02_0000 | 32'(k);
        for (int i = 0; i < int'(env.rng.range(10, 1400)); i++) pay.push_back(8'(env.rng.next32()));
        b.build(fr_d, pay, env.rng);
        fr.data = fr_d;
        fr.name = $sformatf("drv_rx%0d", k);
        send_rx(fr, int'(env.rng.range(0, env.cfg.num_ports - 1)));
      end
      for (int h2 = 0; h2 < qs.size(); h2++) poll(h2, n);
    end
    for (int h = 0; h < ntxq; h++) drv.run_ok(ebt_drv_port::OP_TX_DOORBELL, '{h}, "tx_doorbell");
    t0 = g_cycle;
    while (env.sb.pending_tx_frames() + env.sb.pending_tx_cmpl() + env.sb.pending_rx() > 0) begin
      for (int h = 0; h < qs.size(); h++) poll(h, n);
      wait_cycles(20);
      if (g_cycle - t0 > 200000) begin
        env.sb.final_check();
        $fatal(1, "%s: traffic did not finish", name);
      end
    end
    $display("%s: %0d driver operations, %0d register and %0d memory accesses", name, drv.n_ops,
             drv.n_reg, drv.n_mem);
    if (env.host.msi_total(1, 0) == 0) $fatal(1, "%s: no queue MSI", name);
    if ($test$plusargs("drv_flr=1")) begin
      int m0;
      m0 = env.host.msi_total(0, 2);
      drv.run_op(ebt_drv_port::OP_FLR, '{1, 1}, ret);
      if (ret != 0)
        $fatal(1, "%s: function-level reset through the driver returned %0d", name, ret);
      wait_msi(0, 2, m0, "after the function-level reset");
      $display("%s: function-level reset of function 1 done", name);
      // Function 1's counters were scrubbed.
      env.sb.cnt.clear_func(1, env.model.fn[1]);
    end
    finish();
  endtask
endclass
