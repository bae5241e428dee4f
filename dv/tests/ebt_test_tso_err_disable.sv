// ebt_test_tso_err_disable: a payload read error of a large send is reported to its function
// when the queue is disabled before the send's end (requirements: an error response is
// reported to its owning function; queue manager page: an error report on a draining queue
// records its cause and index and notifies fm; register map: a disable keeps the error, its
// cause and index). Payload reads answered after 300 cycles, other reads after 20. Function
// 1, TX queue 0 (function events on vector 15): a plain packet first, so that the send does
// not start at ring index 0; then a good TCP/IPv4 large send in 4 buffers (Compact MSS 536,
// 20 segments; Dual MSS 100, 150 segments) whose payload read of a middle segment answers
// DECERR; 100 cycles
// after that response, while the segments cut after it are still being read, Q_CTRL is
// written 0 and Q_STATUS polled until drained. Expected: Q_STATUS error set with cause 2
// (TX payload read error) and the send's first descriptor as index, FN_ERR_COUNT one more,
// FN_ERR_CAUSE bit 2 set; the segments before the failing one sent, none after it; the plain
// packet's completion with status 0, then none of the send, or one with status 1.
class ebt_test_tso_err_disable extends ebt_test_base;
  localparam int Lag = 100;  // cycles from the error response to the disable

  function new(ebt_env e);
    super.new(e, "tso_err_disable");
  endfunction

  // A 64-byte line whose buffer bytes all lie at packet offsets [lo, hi), from the 4
  // descriptors of the packet at ring index first.
  function void find_line(ebt_q_state q, int first, int lo, int hi, output bit [63:0] line,
                          output bit found);
    int off;
    found = 0;
    off   = 0;
    for (int i = 0; i < 4 && !found; i++) begin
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

  virtual task run();
    ebt_q_state q;
    byte unsigned pkt[$];
    byte unsigned pay8[$];
    ebt_pkg::ebt_tx_desc_t d0;
    ebt_pkt_build b;
    ebt_axi_err_rule rule;
    bit [63:0] line;
    bit found;
    bit [31:0] st;
    bit [31:0] cnt0;
    bit [31:0] cnt1;
    bit [31:0] cause;
    longint unsigned t0;
    int mss;
    int nseg;
    int pay;
    int first;
    int k;
    int t;
    int n_bad;
    n_bad = 0;
    mss   = (env.cfg.cfg_sel == 1) ? 536 : 100;
    nseg  = (env.cfg.cfg_sel == 1) ? 20 : 150;
    pay   = (nseg - 1) * mss + mss / 2;
    env.axi.set_fixed_latency(20, 200);
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    env.host.msi_setup(1, 0);
    env.host.msi_setup(1, 15);
    env.host.reg_wr(1, R_FN_EVENT_VEC, 32'd15);
    env.host.q_setup(1, 0, 0, 6, 6, 0, 0, 1, 0, q);
    q.enabled = 0;  // the test reads this queue's completions itself
    env.axi.add_rd_latency(env.host.next_free[1], ebt_host_drv::fn_base(1) + 64'h0FF0_0000, 300,
                           300);
    env.host.reg_rd(1, int'(ebt_regmap_pkg::REG_FN_ERR_COUNT), cnt0);
    wait_cycles(100);
    b      = new();
    b.src4 = 32'h0A41_0002;
    for (int i = 0; i < 300; i++) pay8.push_back(8'(env.rng.next32()));
    b.build(pkt, pay8, env.rng);
    d0 = '0;
    env.host.tx_post(q, pkt, d0, 2, "plain_first");
    if (env.sb.last_tx(q.abs_q).status != ebt_pkg::TXS_OK)
      $fatal(1, "%s: the model refuses the plain packet", name);
    env.host.tx_doorbell(q);
    wait_cycles(3000);
    pkt             = {};
    b               = new();
    b.tcp_opt_words = 2;
    b.tcp_flags     = 8'h18;
    b.src4          = 32'h0A41_0001;
    b.sport         = 16'h5100;
    ebt_tso_pkt::make(b, pay, mss, env.rng, pkt, d0);
    first = q.prod;
    env.host.tx_post(q, pkt, d0, 4, "rderr_then_disable");
    if (env.sb.last_tx(q.abs_q).status != ebt_pkg::TXS_OK)
      $fatal(
        1, "%s: the model refuses the good send (status %0d)", name, env.sb.last_tx(q.abs_q).status
      );
    found = 0;
    for (k = nseg / 2; k < nseg - 1 && !found; k++) begin
      find_line(q, first, int'(d0.hdr_len) + k * mss, int'(d0.hdr_len) + (k + 1) * mss, line,
                found);
      if (found) break;
    end
    if (!found) $fatal(1, "%s: no 64-byte line read by one middle segment alone", name);
    rule = new(0, line, line + 64'd64, 2'b11, -1, 1);
    env.axi.add_rule(rule);
    env.host.sends_expect(env.host.last_send_id, $sformatf("prefix:%0d", k));
    $display("%s: DECERR planted at %h, segment %0d of %0d (MSS %0d)", name, line, k, nseg, mss);
    env.host.tx_doorbell(q);
    t0 = g_cycle;
    while (env.axi.n_err_resp == 0) begin
      wait_cycles(1);
      if (g_cycle - t0 > 200000) $fatal(1, "%s: the planted error was never answered", name);
    end
    $display("%s: error response at about cycle %0d; disable %0d cycles later", name, g_cycle, Lag);
    wait_cycles(Lag);
    // From the disable on, the send's frames and completion are judged by the test.
    env.sb.abandon_tx(q.abs_q);
    env.host.reg_wr(1, R_Q_CTRL, 32'h0);
    t = 0;
    do begin
      env.host.reg_rd(1, R_Q_STATUS, st);
      if (++t > 5000) $fatal(1, "%s: queue never drained (%08h)", name, st);
    end while (!st[1]);
    wait_cycles(3000);
    env.host.reg_rd(1, int'(ebt_regmap_pkg::REG_FN_ERR_COUNT), cnt1);
    env.host.reg_rd(1, int'(ebt_regmap_pkg::REG_FN_ERR_CAUSE), cause);
    $display("%s: Q_STATUS %08h, FN_ERR_COUNT %0d -> %0d, FN_ERR_CAUSE %08h", name, st, cnt0, cnt1,
             cause);
    if (!st[2] || st[15:12] != 4'd2 || int'(st[31:16]) != first) begin
      n_bad++;
      $display("%s: ERROR: Q_STATUS %08h: expected error set, cause 2, index %0d", name, st, first);
    end
    if (cnt1 != cnt0 + 1) begin
      n_bad++;
      $display("%s: ERROR: FN_ERR_COUNT %0d -> %0d, expected one more", name, cnt0, cnt1);
    end
    if (!cause[2]) begin
      n_bad++;
      $display("%s: ERROR: FN_ERR_CAUSE %08h without bit 2", name, cause);
    end
    // The plain packet's completion, then the send's if its end reached the offload before
    // the disable.
    for (int i = 0; i < (1 << q.cq_log2); i++) begin
      bit [127:0] e;
      ebt_pkg::ebt_tx_cmpl_t c;
      e = env.mem.rd128(q.cq_base + 64'(16 * i));
      if (e[127] != 1'b1) begin
        if (i == 0) begin
          n_bad++;
          $display("%s: ERROR: no completion of the plain packet", name);
        end
        break;
      end
      c = e;
      $display("%s: completion idx %0d count %0d status %0d", name, c.desc_idx, c.desc_count,
               c.status);
      if ((i == 0 && (int'(c.desc_idx) != 0 || int'(c.status) != ebt_pkg::TXS_OK)) ||
          (i == 1 && (int'(c.desc_idx) != first || int'(c.status) != ebt_pkg::TXS_RD_ERR)) ||
          i > 1) begin
        n_bad++;
        $display("%s: ERROR: expected the plain packet's completion (status 0), then none %s",
                 name, "or one of the send with status 1");
      end
    end
    env.sb.tolerated[q.abs_q]    = {};
    env.sb.tol_deadline[q.abs_q] = longint'(g_cycle);
    if (n_bad > 0) $fatal(1, "%s: %0d checks failed", name, n_bad);
    finish();
  endtask
endclass
