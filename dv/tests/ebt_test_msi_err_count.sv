// ebt_test_msi_err_count: every MSI write error is counted (register map FN_ERR_COUNT;
// function manager page, "Errors and event MSIs"; completion engine page on MSI write
// errors). Function A (1) has TX queues on vectors 0..n-1 (Dual n = 6, Compact 3), the memory
// agent answering SLVERR on its vectors 0..n-2 and OKAY on n-1; function B (2) the same with
// DECERR on all its vectors; function C (3) has a queue whose completion-ring writes are
// answered 1,500 cycles late and a second queue (Dual), all answered OKAY. Each round: one
// packet on C's first queue, whose completion write is held, then one packet on every queue
// of A and B, interleaved; every queue fires its vector at its first completion (count 1),
// and since bursts retire in issue order, every MSI waits behind C's held completion; the
// MSI writes of A and B are issued close together and their write responses are withheld
// until they stop coming, then released at once: errors of A and B answered on consecutive
// cycles, interleaved. +spaced instead sends one packet at a time, 400 cycles apart, with
// nothing held (the errors arrive one by one).
// Checks after each round, once every completion and MSI has been answered: FN_ERR_COUNT of
// A and B equal exactly the MSI write errors the agent answered for each (counted at their
// write response by ebt_msi_err_mon), FN_ERR_CAUSE of A and B has the completion-write bit
// (QERR_CMPL_WR) and FN_STATUS the error bit, and the bit clears when written back (W1C); C
// reads FN_ERR_COUNT 0, no cause, no error. At the end: no event MSI for any of them (an MSI
// write error raises none); every MSI the host captured on an error vector was answered with
// an error and every other one OKAY; A's errors came back to back at least once and A's and
// B's interleaved on consecutive cycles (not with +spaced). Count mismatches are reported at
// the end so that every round runs. +rounds=N (default 4).
class ebt_test_msi_err_count extends ebt_test_base;
  localparam int R_FN_ERR_CAUSE = 'h04C;
  localparam int R_FN_ERR_COUNT = 'h050;
  localparam int FA = 1;
  localparam int FB = 2;
  localparam int FC = 3;
  localparam int EV = 15;  // function event vector (must stay silent)

  ebt_msi_err_mon mon;
  ebt_q_state     qa       [$];
  ebt_q_state     qb       [$];
  ebt_q_state     qc       [$];
  int             nq;
  int             n_pkt         = 0;
  bit             spaced;
  int             n_bad         = 0;
  string          first_bad     = "";
  int             n_checks      = 0;

  function new(ebt_env e);
    super.new(e, "msi_err_count");
  endfunction

  function void expect_v(string what, longint got, longint exp);
    n_checks++;
    if (got == exp) return;
    n_bad++;
    if (first_bad == "") first_bad = $sformatf("%s is %0d, expected %0d", what, got, exp);
    $display("%s: MISMATCH %s is %0d, expected %0d", name, what, got, exp);
  endfunction

  task post_one(ebt_q_state q);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    d0     = '0;
    b.udp  = 1;
    b.src4 = 32'h0A0B_0000 | 32'(n_pkt);
    for (int i = 0; i < 40 + n_pkt % 90; i++) pay.push_back(8'(i * 3 + n_pkt));
    b.build(pkt, pay, env.rng);
    env.host.tx_post(q, pkt, d0, 1, $sformatf("me_pkt%0d", n_pkt));
    env.host.tx_doorbell(q);
    n_pkt++;
  endtask

  // Error state of function f against the errors answered for it (new: since the last round).
  task check_fn(int f, int rd, int n_new);
    bit [31:0] v;
    int exp;
    exp = mon.get(mon.n_err, f);
    env.host.reg_rd(f, R_FN_ERR_COUNT, v);
    expect_v($sformatf("round %0d: FN_ERR_COUNT of function %0d", rd, f), v, exp);
    env.host.reg_rd(f, R_FN_ERR_CAUSE, v);
    expect_v($sformatf("round %0d: FN_ERR_CAUSE of function %0d", rd, f), v,
             (n_new > 0) ? (32'h1 << ebt_pkg::QERR_CMPL_WR) : 32'h0);
    env.host.reg_rd(f, R_FN_STATUS, v);
    expect_v($sformatf("round %0d: FN_STATUS.error of function %0d", rd, f), v[2], n_new > 0);
    if (n_new > 0) begin
      env.host.reg_wr(f, R_FN_ERR_CAUSE, 32'h1 << ebt_pkg::QERR_CMPL_WR);
      env.host.reg_rd(f, R_FN_ERR_CAUSE, v);
      expect_v($sformatf("round %0d: FN_ERR_CAUSE of function %0d after W1C", rd, f), v, 0);
      env.host.reg_rd(f, R_FN_STATUS, v);
      expect_v($sformatf("round %0d: FN_STATUS.error of function %0d after W1C", rd, f), v[2], 0);
    end
  endtask

  task round(int rd);
    int e0a;
    int e0b;
    e0a = mon.get(mon.n_err, FA);
    e0b = mon.get(mon.n_err, FB);
    if (spaced) begin
      for (int i = 0; i < nq; i++) begin
        post_one(qa[i]);
        wait_cycles(400);
        post_one(qb[i]);
        wait_cycles(400);
      end
      foreach (qc[i]) post_one(qc[i]);
    end else begin
      longint unsigned t0;
      int unsigned n_held;
      longint unsigned t_chg;
      env.axi.add_wr_withhold(ebt_host_drv::msi_addr(FA, 0), ebt_host_drv::msi_addr(FA, 16));
      env.axi.add_wr_withhold(ebt_host_drv::msi_addr(FB, 0), ebt_host_drv::msi_addr(FB, 16));
      mon.watch_aw = -1;
      post_one(qc[0]);
      t0 = g_cycle;
      while (mon.watch_aw < 0) begin
        if (g_cycle - t0 > 20000) $fatal(1, "%s: the blocking completion was never written", name);
        wait_cycles(10);
      end
      for (int i = 0; i < nq; i++) begin
        post_one(qa[i]);
        post_one(qb[i]);
      end
      for (int i = 1; i < qc.size(); i++) post_one(qc[i]);
      // Release once the MSI writes have stopped coming (all of them, or as many as the
      // outstanding writes allow), after the blocking completion has been answered.
      n_held = 0;
      t_chg  = g_cycle;
      forever begin
        wait_cycles(20);
        if (env.axi.withheld_writes() != n_held) begin
          n_held = env.axi.withheld_writes();
          t_chg  = g_cycle;
        end
        if (n_held >= unsigned'(2 * nq)) break;
        if (longint'(g_cycle) > mon.watch_aw + 1600 && g_cycle - t_chg > 600) break;
        if (g_cycle - t0 > 40000) $fatal(1, "%s: MSI writes never came", name);
      end
      $display("%s: round %0d: %0d MSI write responses withheld, released at cycle %0d", name, rd,
               n_held, g_cycle);
      env.axi.release_writes();
    end
    wait_done(200000);
    wait_cycles(2000);
    $display("%s: round %0d: %0d MSI write errors of function %0d, %0d of function %0d", name, rd,
             mon.get(mon.n_err, FA) - e0a, FA, mon.get(mon.n_err, FB) - e0b, FB);
    check_fn(FA, rd, mon.get(mon.n_err, FA) - e0a);
    check_fn(FB, rd, mon.get(mon.n_err, FB) - e0b);
    check_fn(FC, rd, 0);
  endtask

  virtual task run();
    int nrounds;
    int np;
    int nc;
    int sa;
    int sb_;
    int sc;
    ebt_axi_err_rule ra;
    ebt_axi_err_rule rb;
    if (!$value$plusargs("rounds=%d", nrounds)) nrounds = 4;
    spaced = $test$plusargs("spaced");
    np     = int'(env.cfg.num_ports);
    nq     = (np > 1) ? 6 : 3;
    nc     = (np > 1) ? 2 : 1;
    mon    = new(int'(env.cfg.num_func));
    env.axi.add_listener(mon);
    env.axi.wr_min       = 1;
    env.axi.wr_max       = 4;
    env.axi.rd_min       = 20;
    env.axi.rd_max       = 80;
    env.axi.aw_stall_pct = 0;
    env.axi.w_stall_pct  = 0;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    if (np > 1) begin
      env.host.pf_assign(FA, 8, 8, 1, 1, stream_of(FA));
      env.host.pf_assign(FB, 16, 8, 2, 1, stream_of(FB));
      env.host.pf_assign(FC, 24, 8, 3, 1, stream_of(FC));
    end else begin
      env.host.pf_assign(FA, 1, 3, 1, 1, stream_of(FA));
      env.host.pf_assign(FB, 4, 3, 2, 1, stream_of(FB));
      env.host.pf_assign(FC, 7, 1, 3, 1, stream_of(FC));
    end
    for (int f = FA; f <= FC; f++) begin
      for (int v = 0; v < nq; v++) env.host.msi_setup(f, v);
      env.host.msi_setup(f, EV);
      env.host.reg_wr(f, R_FN_EVENT_VEC, 32'(EV));
    end
    for (int i = 0; i < nq; i++) begin
      ebt_q_state q;
      env.host.q_setup(FA, i, 0, 5, 5, i % np, i, 1, 0, q);
      qa.push_back(q);
      env.host.q_setup(FB, i, 0, 5, 5, (i + 1) % np, i, 1, 0, q);
      qb.push_back(q);
    end
    for (int i = 0; i < nc; i++) begin
      ebt_q_state q;
      env.host.q_setup(FC, i, 0, 5, 5, i % np, i, 1, 0, q);
      qc.push_back(q);
    end
    // SLVERR on A's vectors but the last, DECERR on all of B's; C's first completion ring
    // answered 1,500 cycles late (it holds back every later MSI: bursts retire in order).
    ra = new(1, ebt_host_drv::msi_addr(FA, 0), ebt_host_drv::msi_addr(FA, nq - 1), 2'b10);
    rb = new(1, ebt_host_drv::msi_addr(FB, 0), ebt_host_drv::msi_addr(FB, 16), 2'b11);
    env.axi.add_rule(ra);
    env.axi.add_rule(rb);
    if (!spaced) begin
      env.axi.add_wr_latency(qc[0].cq_base, qc[0].cq_base + 64'(16 << qc[0].cq_log2), 1500, 1500);
      mon.watch_lo = qc[0].cq_base;
      mon.watch_hi = qc[0].cq_base + 64'(16 << qc[0].cq_log2);
    end
    fork
      env.host.poll_loop();
    join_none
    for (int rd = 0; rd < nrounds; rd++) round(rd);
    // What the host captured against what the agent answered.
    sa  = 0;
    sb_ = 0;
    sc  = 0;
    for (int v = 0; v < nq - 1; v++) sa += env.host.msi_total(FA, v);
    for (int v = 0; v < nq; v++) sb_ += env.host.msi_total(FB, v);
    for (int v = 0; v < nc; v++) sc += env.host.msi_total(FC, v);
    expect_v("MSI write errors of function A against its MSIs on error vectors", mon.get(
             mon.n_err, FA), sa);
    expect_v("MSI writes of function A answered OKAY", mon.get(mon.n_ok, FA), env.host.msi_total(
             FA, nq - 1));
    expect_v("MSI write errors of function B against its MSIs", mon.get(mon.n_err, FB), sb_);
    expect_v("MSI writes of function B answered OKAY", mon.get(mon.n_ok, FB), 0);
    expect_v("MSI write errors of function C", mon.get(mon.n_err, FC), 0);
    expect_v("MSI writes of function C answered OKAY", mon.get(mon.n_ok, FC), sc);
    for (int f = FA; f <= FC; f++)
      expect_v($sformatf("function event MSIs of function %0d", f), env.host.msi_total(f, EV), 0);
    $display("%s: MSI write errors: %0d of function %0d (%0d back to back), %s", name, mon.get(
             mon.n_err, FA), FA, mon.back_to_back(FA),
             $sformatf(
               "%0d of function %0d (%0d back to back), %0d pairs of the two on consecutive cycles",
               mon.get(mon.n_err, FB), FB, mon.back_to_back(FB), mon.interleaved(FA, FB)));
    if (sa < nrounds * (nq - 1) / 2 || sb_ < nrounds * nq / 2 || sc == 0)
      $fatal(1, "%s: too few MSIs fired (%0d, %0d, %0d)", name, sa, sb_, sc);
    if (!spaced && (mon.back_to_back(FA) == 0 || mon.interleaved(FA, FB) == 0))
      $fatal(
        1,
        "%s: the errors never came back to back (%0d) or interleaved (%0d)",
        name,
        mon.back_to_back(
          FA
        ),
        mon.interleaved(
          FA, FB
        )
      );
    finish();
    $display("%s: %0d values checked, %0d wrong", name, n_checks, n_bad);
    if (n_bad != 0) $fatal(1, "%s: %0d values wrong, first: %s", name, n_bad, first_bad);
  endtask
endclass
