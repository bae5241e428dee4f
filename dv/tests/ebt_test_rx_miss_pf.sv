// ebt_test_rx_miss_pf: filter misses and the PF's enable (classifier page, "Decision";
// receive buffer page, "Admission"; statistics page, "What is counted"). The PF has two RX
// queues with RX_DEFQ 1, function 1 one queue; filter entries: unicast to function 1, unicast
// to the PF alone, broadcast to both. Phases, each with misses on every port, frames to
// function 1, to the PF's entry and broadcast frames: (1) PF enabled, RX_MISS = 1: misses
// delivered on the PF's queue 1; (2) PF disabled (FN_CFG.enable clear), RX_MISS = 1: a miss
// still goes to function 0, which the receive buffer refuses (FUNC_OFF), so it counts as an
// RX drop of function 0 and of its queue 1, not as a port no-destination drop, while a hit on
// the PF's entry (no enabled function) is one, and broadcast reaches function 1 alone;
// (3) PF enabled again: misses delivered again; (4) RX_MISS = 0 with the PF enabled, then
// disabled: every miss a no-destination drop of its port; (5) RX_MISS = 1, PF enabled,
// RX_DEFQ 2 (outside its range of two), misses and frames to function 1 only: every miss
// without a destination; RX_DEFQ 1 again: delivered. After each phase, read and compared
// with the model: STATS_PORT_NODEST of every port, function 0's RX drops and RX packets with
// those of its queues 0 and 1, function 1's RX drops, and FILT_MISSES against the misses
// sent; every counter, drops included, again at the end.
class ebt_test_rx_miss_pf extends ebt_test_isol;
  localparam bit [47:0] MAC_0 = 48'h02_00_00_00_00_10;  // the PF alone
  localparam bit [47:0] MAC_1 = 48'h02_00_00_00_00_11;  // function 1 alone
  localparam bit [47:0] BC = 48'hFF_FF_FF_FF_FF_FF;  // the PF and function 1
  localparam int R_PORT_NODEST = 'hA00;  // STATS_PORT_NODEST[p] at + 8 p (PF region)

  ebt_q_state p0;
  ebt_q_state p1;
  ebt_q_state a0;
  int n_tag = 0;
  int n_sent = 0;
  longint unsigned n_miss = 0;

  function new(ebt_env e);
    super.new(e, "rx_miss_pf");
  endfunction

  // One tagged UDP frame to dmac on the next port, through the model and the admission
  // model; a miss MAC is made unique per frame.
  function void frame_to(bit [47:0] dmac, bit miss);
    ebt_frame fr;
    if (miss) begin
      dmac = 48'h02_00_00_BB_00_00 | 48'(n_tag);
      n_miss++;
    end
    fr = mk(dmac, int'(env.rng.range(64, 300)), 32'h0E00_0000 | 32'(n_tag));
    n_tag++;
    void'(send_rx_adm(fr, n_sent % int'(env.cfg.num_ports)));
    n_sent++;
  endfunction

  // reps rounds of a miss per port, a frame to function 1 and, unless misses_only, one to
  // the PF's entry and a broadcast frame, spaced so that each is decided before the next
  // arrives; then every delivery waited for.
  task round(int reps, bit misses_only = 0);
    for (int r = 0; r < reps; r++) begin
      for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
        frame_to(0, 1);
        wait_cycles(60);
      end
      frame_to(MAC_1, 0);
      wait_cycles(60);
      if (misses_only) continue;
      frame_to(MAC_0, 0);
      wait_cycles(60);
      frame_to(BC, 0);
      wait_cycles(60);
    end
    rx_settle();
    wait_done(200000);
    rx_sync(p0);
    rx_sync(p1);
    rx_sync(a0);
  endtask

  task set_pf_enable(bit en);
    env.host.reg_wr(0, R_FSEL, 32'd0);
    env.host.reg_wr(0, R_FN_CFG, 32'(en));
    env.model.fn[0].enable = en;
    wait_cycles(20);
  endtask

  // The port no-destination counters, function 0's RX drops and packets with those of its
  // queues and function 1's RX drops against the counter model; FILT_MISSES against the
  // misses sent.
  task check_counts(string when);
    longint unsigned v;
    bit [31:0] w;
    for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
      rd64(0, R_PORT_NODEST + 8 * p, v);
      expect_eq($sformatf("STATS_PORT_NODEST[%0d] %s", p, when), v, env.sb.cnt.port_nodest[p]);
    end
    rd64(0, R_STATS_FN_RX_DROPS, v);
    expect_eq($sformatf("STATS_FN_RX_DROPS of function 0 %s", when), v, env.sb.cnt.fn_get(
              0, ebt_cnt_model::C_RX_DROPS));
    rd64(0, R_STATS_FN_RX_PKTS, v);
    expect_eq($sformatf("STATS_FN_RX_PKTS of function 0 %s", when), v, env.sb.cnt.fn_get(
              0, ebt_cnt_model::C_RX_PKTS));
    for (int rel = 0; rel < 2; rel++) begin
      env.host.reg_wr(0, R_STATS_QSEL, 32'(rel));
      rd64(0, R_STATS_Q_RX_DROPS, v);
      expect_eq($sformatf("STATS_Q_RX_DROPS of function 0 queue %0d %s", rel, when), v,
                env.sb.cnt.q_get(env.model.fn[0].rxq_base + rel, ebt_cnt_model::C_RX_DROPS));
      rd64(0, R_STATS_Q_RX_PKTS, v);
      expect_eq($sformatf("STATS_Q_RX_PKTS of function 0 queue %0d %s", rel, when), v,
                env.sb.cnt.q_get(env.model.fn[0].rxq_base + rel, ebt_cnt_model::C_RX_PKTS));
    end
    rd64(1, R_STATS_FN_RX_DROPS, v);
    expect_eq($sformatf("STATS_FN_RX_DROPS of function 1 %s", when), v, env.sb.cnt.fn_get(
              1, ebt_cnt_model::C_RX_DROPS));
    env.host.reg_rd(0, R_FILT_MISSES, w);
    expect_eq($sformatf("FILT_MISSES %s", when), w, n_miss);
  endtask

  function longint unsigned nodest_sum();
    return env.sb.cnt.port_nodest[0] + env.sb.cnt.port_nodest[1];
  endfunction

  virtual task run();
    int r;
    int np;
    longint unsigned d0;
    longint unsigned nd0;
    r                        = rxb.r_cells;
    np                       = int'(env.cfg.num_ports);
    env.axi.wr_min           = 10;
    env.axi.wr_max           = 100;
    // Every drop here is predicted by the model (no space is ever short): the end-of-test
    // check compares the drop counters too.
    env.sb.cnt.drops_unknown = 0;
    env.host.pf_assign(0, 0, 1, 0, 2, stream_of(0));
    env.host.pf_assign(1, 1, 1, 2, 1, stream_of(1));
    rxb_program(0, 0, 4 * r, 0);
    rxb_program(0, 1, 4 * r, 0);
    env.host.pf_set_rx_miss(1);
    env.host.pf_set_defq(0, 1);
    env.host.pf_set_defq(1, 0);
    env.host.pf_filter_add(MAC_0, 0, 0, 64'h1);
    env.host.pf_filter_add(MAC_1, 0, 0, 64'h2);
    env.host.pf_filter_add(BC, 0, 0, 64'h3);
    env.host.msi_setup(0, 0);
    env.host.msi_setup(1, 0);
    env.host.q_setup(0, 0, 1, 6, 6, 11, 0, 1, 0, p0);
    env.host.q_setup(0, 1, 1, 6, 6, 11, 0, 1, 0, p1);
    env.host.q_setup(1, 0, 1, 6, 6, 11, 0, 1, 0, a0);
    env.host.rx_post(p0, 32);
    env.host.rx_doorbell(p0);
    env.host.rx_post(p1, 32);
    env.host.rx_doorbell(p1);
    env.host.rx_post(a0, 32);
    env.host.rx_doorbell(a0);
    fork
      env.host.poll_loop();
    join_none
    // (1) PF enabled, misses to its RX_DEFQ.
    round(2);
    check_counts("with the PF enabled");
    // (2) PF disabled: misses to function 0, refused as FUNC_OFF. The poller has taken every
    // completion and rung its doorbells before the disable.
    wait_cycles(2000);
    set_pf_enable(0);
    d0  = env.sb.cnt.fn_get(0, ebt_cnt_model::C_RX_DROPS);
    nd0 = nodest_sum();
    round(2);
    check_counts("with the PF disabled");
    if (env.sb.cnt.fn_get(0, ebt_cnt_model::C_RX_DROPS) - d0 != longint'(2 * np))
      $fatal(
        1,
        "%s: test error: %0d misses to the disabled PF predicted as its drops, %0d sent",
        name,
        env.sb.cnt.fn_get(
          0, ebt_cnt_model::C_RX_DROPS
        ) - d0,
        2 * np
      );
    if (nodest_sum() - nd0 != 2)
      $fatal(
        1,
        "%s: test error: %0d no-destination frames predicted, 2 hits on the PF's entry",
        name,
        nodest_sum() - nd0
      );
    // (3) PF enabled again.
    set_pf_enable(1);
    round(1);
    check_counts("with the PF enabled again");
    // (4) RX_MISS = 0, PF enabled, then disabled: misses without a destination.
    env.host.pf_set_rx_miss(0);
    nd0 = nodest_sum();
    round(1);
    check_counts("with RX_MISS = 0");
    wait_cycles(2000);
    set_pf_enable(0);
    round(1);
    check_counts("with RX_MISS = 0 and the PF disabled");
    if (nodest_sum() - nd0 != longint'(2 * np + 1))
      $fatal(
        1,
        "%s: test error: %0d no-destination frames predicted with RX_MISS = 0",
        name,
        nodest_sum() - nd0
      );
    set_pf_enable(1);
    // (5) RX_MISS = 1 with the PF's RX_DEFQ outside its range, then inside again.
    env.host.pf_set_rx_miss(1);
    env.host.pf_set_defq(0, 2);
    nd0 = nodest_sum();
    round(1, 1);
    check_counts("with the PF's RX_DEFQ outside its range");
    if (nodest_sum() - nd0 != longint'(np))
      $fatal(
        1,
        "%s: test error: %0d no-destination frames predicted, %0d misses sent",
        name,
        nodest_sum() - nd0,
        np
      );
    env.host.pf_set_defq(0, 1);
    round(1);
    check_counts("at the end");
    foreach (rxb.drops_f[f])
      if (rxb.drops_f[f] != 0) $fatal(1, "%s: test error: function %0d short of space", name, f);
    wait_cycles(1000);
    rxb_check("at the end", '{0, 1});
    expect_eq("RXB_FREE at the end (model)", rxb.free_cells(), rxb.cells_total);
    $display("%s: %0d frames sent, %0d misses, %0d drops of function 0, %0d without %s; %0d %s",
             name, n_sent, n_miss, env.sb.cnt.fn_get(0, ebt_cnt_model::C_RX_DROPS), nodest_sum(),
             "destination", n_checks, "register values checked");
    finish();
  endtask
endclass
