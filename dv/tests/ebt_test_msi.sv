// ebt_test_msi: MSI vectors and interrupt moderation of one TX queue, step by step, with the
// completion ring consumed by the test (no background poller).
// Vectors: address and data of all 16 vectors of function 1 written and read back (address
//   bits [1:0] read zero), mask reads one and pending zero after reset.
// Masked vector: a queue on a masked vector fires twice (re-armed between); no MSI, pending
//   reads one; unmasking sends exactly one MSI and clears pending.
// Moderation (mod_count 4, mod_timer T = 16 ticks of 256 cycles) and the re-arm rule: with w
//   completions written and not covered by the consumer index at a CQDB with arm, w >= 4
//   fires at once; 0 < w < 4 starts the timer at the re-arm (it fires T ticks later, or when
//   w reaches 4); w = 0 waits armed and count and timer start from the next completion. Steps:
//   three completions and no MSI for 600 cycles, the fourth fires (count); four more while
//   disarmed give none; a CQDB without arm changes nothing; re-arm with w = 8 fires at once;
//   re-arm with w = 2 fires by the timer; re-arm with w = 2 and two more completions fires by
//   count; re-arm with w = 0 stays silent, then one completion fires by the timer counted from
//   it; re-arm with w = 0 and four completions fires by count. Timer windows: not before T - 1
//   ticks, not after T + 10 ticks plus the scan sweep (the completion engine's resolution).
class ebt_test_msi extends ebt_test_base;
  localparam int MC = 4;
  localparam int MT = 16;
  ebt_q_state qa;
  ebt_q_state qb;
  int n_pkt = 0;

  function new(ebt_env e);
    super.new(e, "msi");
  endfunction

  task post(ebt_q_state q, int n);
    for (int k = 0; k < n; k++) begin
      ebt_pkt_build b = new();
      byte unsigned pkt[$];
      byte unsigned pay[$];
      ebt_pkg::ebt_tx_desc_t d0;
      d0     = '0;
      b.udp  = 1;
      b.src4 = 32'h0A09_0000 | 32'(n_pkt);
      for (int i = 0; i < 64 + n_pkt % 200; i++) pay.push_back(8'(i ^ n_pkt));
      b.build(pkt, pay, env.rng);
      env.host.tx_post(q, pkt, d0, 1, $sformatf("msi_pkt%0d", n_pkt));
      n_pkt++;
    end
    env.host.tx_doorbell(q);
  endtask

  // Cycle at which completion entry idx of q was written (waits for it).
  task wait_entry(ebt_q_state q, int idx, output longint c);
    bit [63:0] a;
    bit [127:0] e;
    int t;
    a = q.cq_base + 64'(16 * (idx & ((1 << q.cq_log2) - 1)));
    t = 0;
    forever begin
      e = env.mem.rd128(a);
      if (e[127] == (((idx >> q.cq_log2) & 1) == 0)) break;
      wait_cycles(4);
      if (++t > 20000)
        $fatal(1, "%s: completion %0d of queue %0d never written", name, idx, q.abs_q);
    end
    c = env.omon.cq_aw_cycle(a);
  endtask

  // Consume n completions of q (they must be there).
  task consume(ebt_q_state q, int n);
    for (int k = 0; k < n; k++) begin
      bit [127:0] e;
      longint c;
      ebt_pkg::ebt_tx_cmpl_t tc;
      wait_entry(q, q.cq_cons, c);
      e  = env.mem.rd128(q.cq_base + 64'(16 * (q.cq_cons & ((1 << q.cq_log2) - 1))));
      tc = e;
      env.sb.tx_cmpl(q.abs_q, e);
      q.desc_cons = (q.desc_cons + int'(tc.desc_count)) & 16'hFFFF;
      q.cq_cons   = (q.cq_cons + 1) & 16'hFFFF;
    end
  endtask

  task cqdb(ebt_q_state q, bit arm, output longint c);
    env.host.reg_wr(q.func, R_CQDB, (32'(arm) << 31) | (32'(q.rel) << 16) | 32'(q.cq_cons));
    c = longint'(env.axil.last_wr_cycle);
  endtask

  function int nmsi(int v);
    return env.host.msi_total(1, v);
  endfunction

  function longint last_msi(int v);
    for (int i = env.host.msis.size() - 1; i >= 0; i--)
    if (env.host.msis[i].func == 1 && env.host.msis[i].vector == v) return env.host.msis[i].cycle;
    return -1;
  endfunction

  task expect_msis(int v, int n, string step);
    if (nmsi(v) != n)
      $fatal(1, "%s: %s: %0d MSIs of vector %0d, expected %0d", name, step, nmsi(v), v, n);
  endtask

  // Wait for MSI number n of vector v at most lim cycles; returns its cycle.
  task wait_msi(int v, int n, int lim, string step, output longint c);
    int t;
    t = 0;
    while (nmsi(
      v
    ) < n) begin
      wait_cycles(4);
      t += 4;
      if (t > lim)
        $fatal(1, "%s: %s: MSI %0d of vector %0d not within %0d cycles", name, step, n, v, lim);
    end
    expect_msis(v, n, step);
    c = last_msi(v);
  endtask

  // A timer firing: not before T - 1 ticks from t0, not after T + 10 ticks plus a sweep.
  function void timer_window(longint t0, longint c, string step);
    longint lo;
    longint hi;
    lo = longint'(MT - 1) * 256;
    hi = longint'(MT + 10) * 256 + 2 * longint'(env.cfg.num_txq) + 300;
    if (c - t0 < lo || c - t0 > hi)
      $fatal(
        1,
        "%s: %s: MSI %0d cycles after its start, outside the timer window %0d..%0d",
        name,
        step,
        c - t0,
        lo,
        hi
      );
    $display("%s: %s: MSI by the timer %0d cycles after its start", name, step, c - t0);
  endfunction

  task vectors();
    bit [31:0] v;
    for (int i = 0; i < 16; i++) begin
      env.host.reg_rd(1, R_MSI_CTRL + 16 * i, v);
      if (v[1:0] != 2'b01) $fatal(1, "%s: vector %0d MSI_CTRL %08h after reset", name, i, v);
    end
    for (int i = 0; i < 16; i++) begin
      bit [31:0] lo;
      bit [31:0] hi;
      bit [31:0] d;
      lo = env.rng.next32();
      hi = env.rng.next32();
      d  = env.rng.next32();
      env.host.reg_wr(1, R_MSI_ADDR_LO + 16 * i, lo);
      env.host.reg_wr(1, R_MSI_ADDR_HI + 16 * i, hi);
      env.host.reg_wr(1, R_MSI_DATA + 16 * i, d);
      env.host.reg_rd(1, R_MSI_ADDR_LO + 16 * i, v);
      if (v != (lo & 32'hFFFF_FFFC))
        $fatal(1, "%s: MSI_ADDR_LO[%0d] %08h written %08h", name, i, v, lo);
      env.host.reg_rd(1, R_MSI_ADDR_HI + 16 * i, v);
      if (v != hi) $fatal(1, "%s: MSI_ADDR_HI[%0d] %08h written %08h", name, i, v, hi);
      env.host.reg_rd(1, R_MSI_DATA + 16 * i, v);
      if (v != d) $fatal(1, "%s: MSI_DATA[%0d] %08h written %08h", name, i, v, d);
    end
    $display("%s: 16 vectors read back", name);
  endtask

  task masked();
    bit [31:0] v;
    longint c;
    longint t;
    env.host.msi_setup(1, 1, 1);
    post(qb, 1);
    wait_entry(qb, 0, c);
    wait_cycles(800);
    expect_msis(1, 0, "masked vector, first firing");
    env.host.reg_rd(1, R_MSI_CTRL + 16, v);
    if (v[1:0] != 2'b11) $fatal(1, "%s: masked vector MSI_CTRL %08h, expected pending", name, v);
    consume(qb, 1);
    cqdb(qb, 1, t);
    post(qb, 1);
    wait_entry(qb, 1, c);
    wait_cycles(800);
    expect_msis(1, 0, "masked vector, second firing");
    env.host.reg_wr(1, R_MSI_CTRL + 16, 32'h0);
    t = longint'(env.axil.last_wr_cycle);
    wait_msi(1, 1, 400, "unmask", c);
    env.host.reg_rd(1, R_MSI_CTRL + 16, v);
    if (v[1:0] != 2'b00) $fatal(1, "%s: unmasked vector MSI_CTRL %08h", name, v);
    wait_cycles(2000);
    expect_msis(1, 1, "after unmask (fires once)");
    consume(qb, 1);
    $display("%s: masked vector: pending set, one MSI %0d cycles after the unmask", name, c - t);
  endtask

  task moderation();
    longint c;
    longint c1;
    longint t;
    longint tlim;
    tlim = longint'(MT - 1) * 256;
    // Three completions: below the count; the fourth fires.
    post(qa, 3);
    wait_entry(qa, 0, c1);
    wait_entry(qa, 2, c);
    wait_cycles(600);
    expect_msis(0, 0, "three completions");
    post(qa, 1);
    wait_entry(qa, 3, c);
    wait_msi(0, 1, 600, "count of four", c);
    if (c - c1 >= tlim) $fatal(1, "%s: count firing came %0d cycles after the first", name, c - c1);
    // Disarmed: four more give nothing, nor does a CQDB without arm.
    post(qa, 4);
    wait_entry(qa, 7, c);
    wait_cycles((MT + 12) * 256);
    expect_msis(0, 1, "disarmed");
    cqdb(qa, 0, t);
    wait_cycles((MT + 12) * 256);
    expect_msis(0, 1, "CQDB without arm");
    // Re-arm with w = 8 >= 4: at once.
    cqdb(qa, 1, t);
    wait_msi(0, 2, 600, "re-arm with 8 waiting", c);
    $display("%s: re-arm with 8 waiting: MSI %0d cycles after the CQDB", name, c - t);
    // Re-arm with w = 2: the timer starts at the re-arm.
    consume(qa, 6);
    cqdb(qa, 1, t);
    wait_msi(0, 3, (MT + 14) * 256, "re-arm with 2 waiting", c);
    timer_window(t, c, "re-arm with 2 waiting");
    // Re-arm with w = 2 and two more completions: the count of four waiting fires first.
    cqdb(qa, 1, t);
    post(qa, 2);
    wait_entry(qa, 9, c1);
    wait_msi(0, 4, 800, "re-arm with 2 waiting, two more", c);
    if (c - t >= tlim) $fatal(1, "%s: count after a re-arm came %0d cycles late", name, c - t);
    // Re-arm with w = 0: silent; one completion then starts the timer.
    consume(qa, 4);
    cqdb(qa, 1, t);
    wait_cycles((MT + 12) * 256);
    expect_msis(0, 4, "re-arm with nothing waiting");
    post(qa, 1);
    wait_entry(qa, 10, c1);
    wait_msi(0, 5, (MT + 14) * 256, "timer from the next completion", c);
    timer_window(c1, c, "timer from the next completion");
    // Re-arm with w = 0 and four completions: by count.
    consume(qa, 1);
    cqdb(qa, 1, t);
    post(qa, 4);
    wait_entry(qa, 11, c1);
    wait_entry(qa, 14, c);
    wait_msi(0, 6, 800, "re-arm with nothing waiting, four completions", c);
    if (c - c1 >= tlim) $fatal(1, "%s: count firing came %0d cycles after the first", name, c - c1);
    consume(qa, 4);
    wait_cycles((MT + 12) * 256);
    expect_msis(0, 6, "end");
  endtask

  virtual task run();
    env.axi.rd_max = 150;
    env.axi.wr_max = 100;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 2, 1, 1, stream_of(1));
    vectors();
    env.host.msi_setup(1, 0);
    env.host.q_setup(1, 0, 0, 5, 5, 0, 0, MC, MT, qa);
    env.host.q_setup(1, 1, 0, 5, 5, int'(env.cfg.num_ports) - 1, 1, 1, 0, qb);
    masked();
    moderation();
    wait_done();
    finish();
  endtask
endclass
