// ebt_test_rx_flr_dest: frames addressed to a function while its function-level reset is
// under way (interface specification, "Function-level reset", step 1; receive buffer page,
// "Admission"; statistics page, "What is counted" and "Function-level reset scrub").
// Function 1 (two RX queues, RSS onto queue 1, RX_DEFQ 0) and function 2 (one queue) have
// filter entries: unicast to 1 alone, to 2 alone, to 1 and 2, to 1 and the disabled
// function 3, to 3 alone; multicast to 1 alone and to 1 and 2; broadcast to 1, 2 and 3.
// Every kind is received first with no reset. Then every write into function 1's memory is
// withheld, a frame of function 1 has its payload write issued, and the PF resets function 1:
// its drain waits for that write, so the reset stays before its scrub for as long as the test
// needs. Meanwhile frames of every kind and frames to nobody (misses with RX_MISS 0, the
// disabled function alone) arrive. Expected from the model (function 1 stays a destination,
// alone on its RX_DEFQ with RSS held off) and the admission model (its part refused,
// FUNC_OFF): read during the reset, function 1's RX drops count each of its frames once per
// destination on the function and on queue 0, none on queue 1, its RX packets are its old
// incarnation's, function 2 drops nothing, and STATS_PORT_NODEST counts only the frames to
// nobody. After the release and done: function 1's counters read zero (every drop was an
// event of the old incarnation, before the scrub request), the port counters are unchanged,
// function 2 has received every replica; function 1 is set up again and receives every kind,
// RSS included. Every counter at the end against the model.
class ebt_test_rx_flr_dest extends ebt_test_isol;
  localparam bit [47:0] MAC_1 = 48'h02_00_00_00_00_01;  // function 1 alone
  localparam bit [47:0] MAC_2 = 48'h02_00_00_00_00_02;  // function 2 alone
  localparam bit [47:0] MAC_3 = 48'h02_00_00_00_00_03;  // the disabled function 3 alone
  localparam bit [47:0] MAC_12 = 48'h02_00_00_00_00_12;  // unicast, functions 1 and 2
  localparam bit [47:0] MAC_13 = 48'h02_00_00_00_00_13;  // unicast, functions 1 and 3
  localparam bit [47:0] MC_1 = 48'h01_00_5E_00_00_01;  // multicast, function 1 alone
  localparam bit [47:0] MC_12 = 48'h01_00_5E_00_00_12;  // multicast, functions 1 and 2
  localparam bit [47:0] BC = 48'hFF_FF_FF_FF_FF_FF;  // broadcast, functions 1, 2 and 3
  localparam int R_PORT_NODEST = 'hA00;  // STATS_PORT_NODEST[p] at + 8 p (PF region)

  ebt_q_state a0;
  ebt_q_state a1;
  ebt_q_state b0;
  int n_tag = 0;
  int n_sent = 0;

  function new(ebt_env e);
    super.new(e, "rx_flr_dest");
  endfunction

  // One tagged UDP frame to dmac on the next port, through the model and the admission
  // model (ebt_test_isol::send_rx_adm); a miss MAC is made unique per frame.
  function void frame_to(bit [47:0] dmac);
    ebt_frame fr;
    fr = mk(dmac, int'(env.rng.range(64, 256)), 32'h0D00_0000 | 32'(n_tag));
    n_tag++;
    void'(send_rx_adm(fr, n_sent % int'(env.cfg.num_ports)));
    n_sent++;
  endfunction

  // reps frames of every kind, spaced so that each is decided before the next arrives.
  task round(int reps);
    bit [47:0] ms[9];
    ms = '{MAC_1, MAC_12, MAC_13, MC_1, MC_12, BC, MAC_2, MAC_3, 48'h02_00_00_BB_00_00};
    for (int r = 0; r < reps; r++) begin
      foreach (ms[i]) begin
        frame_to((i == 8) ? (ms[i] | 48'(n_tag)) : ms[i]);
        wait_cycles(60);
      end
    end
  endtask

  // STATS_PORT_NODEST of every port against the counter model.
  task check_nodest(string when);
    longint unsigned v;
    for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
      rd64(0, R_PORT_NODEST + 8 * p, v);
      expect_eq($sformatf("STATS_PORT_NODEST[%0d] %s", p, when), v, env.sb.cnt.port_nodest[p]);
    end
  endtask

  // FN_FLR of function 1 shows its reset under way (busy, not done).
  task check_in_reset(string when);
    bit [31:0] v;
    env.host.reg_wr(0, R_FSEL, 32'd1);
    env.host.reg_rd(0, R_FN_FLR, v);
    if (!v[FLR_BUSY] || v[FLR_DONE])
      $fatal(
        1, "%s: FN_FLR of function 1 reads %08h %s: the reset is not under way", name, v, when
      );
  endtask

  virtual task run();
    byte unsigned key[40];
    int ind[128];
    bit [31:0] flr;
    longint unsigned at;
    longint unsigned v;
    longint unsigned drops_1;
    int t;
    int r;
    r              = rxb.r_cells;
    env.axi.wr_min = 10;
    env.axi.wr_max = 100;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 2, stream_of(1));
    env.host.pf_assign(2, 2, 1, 3, 1, stream_of(2));
    rxb_program(0, 1, 4 * r, 0);
    rxb_program(0, 2, 6 * r, 0);
    env.host.pf_set_rx_miss(0);
    env.host.pf_filter_add(MAC_1, 0, 0, 64'h2);
    env.host.pf_filter_add(MAC_2, 0, 0, 64'h4);
    env.host.pf_filter_add(MAC_3, 0, 0, 64'h8);
    env.host.pf_filter_add(MAC_12, 0, 0, 64'h6);
    env.host.pf_filter_add(MAC_13, 0, 0, 64'hA);
    env.host.pf_filter_add(MC_1, 0, 0, 64'h2);
    env.host.pf_filter_add(MC_12, 0, 0, 64'h6);
    env.host.pf_filter_add(BC, 0, 0, 64'hE);
    env.host.msi_setup(0, 15);
    env.host.reg_wr(0, R_FN_EVENT_VEC, 32'd15);
    env.host.msi_setup(1, 0);
    env.host.msi_setup(2, 0);
    env.host.pf_set_defq(1, 0);
    env.host.pf_set_defq(2, 0);
    random_key(key);
    foreach (ind[i]) ind[i] = 1;
    env.host.set_rss(1, key, ind, 1);
    env.host.q_setup(1, 0, 1, 6, 6, 11, 0, 1, 0, a0);
    env.host.q_setup(1, 1, 1, 6, 6, 11, 0, 1, 0, a1);
    env.host.q_setup(2, 0, 1, 6, 6, 11, 0, 1, 0, b0);
    env.host.rx_post(a0, 32);
    env.host.rx_doorbell(a0);
    env.host.rx_post(a1, 32);
    env.host.rx_doorbell(a1);
    env.host.rx_post(b0, 32);
    env.host.rx_doorbell(b0);
    fork
      env.host.poll_loop();
    join_none
    // Every kind with no reset.
    round(1);
    rx_settle();
    wait_done(200000);
    rx_sync(a0);
    rx_sync(a1);
    rx_sync(b0);
    check_rx_drops("before the reset", 1, '{0, 1});
    check_rx_drops("before the reset", 2, '{0});
    check_nodest("before the reset");
    // Function 1's writes are withheld; one of its frames has its payload write issued.
    env.axi.add_wr_withhold(ebt_host_drv::fn_base(1), ebt_host_drv::fn_base(2));
    frame_to(MAC_1);
    t = 0;
    while (env.axi.writes_of(
      stream_of(1)
    ) == 0) begin
      wait_cycles(5);
      if (++t > 20000) $fatal(1, "%s: function 1's payload write never issued", name);
    end
    // The reset. The model: function 1 stays a destination, its RSS held off, its frames
    // refused at admission.
    drop_queue(a0);
    drop_queue(a1);
    flr_request(1, 0);
    env.model.fn[1].in_reset = 1;
    rxb.set_off(1, 1);
    check_in_reset("after the request");
    $display("%s: [%0d] reset of function 1 with %0d of its writes withheld", name, g_cycle,
             env.axi.writes_of(stream_of(1)));
    round(2);
    rx_settle();
    // Read during the reset: the counters as they stand (no scrub before the drain ends).
    drops_1 = rxb.cnt(rxb.drops_f, 1);
    if (drops_1 == 0) $fatal(1, "%s: test error: no frame of function 1 refused", name);
    check_rx_drops("during its reset", 1, '{0, 1});
    rd64(1, R_STATS_FN_RX_PKTS, v);
    expect_eq("STATS_FN_RX_PKTS of function 1 during its reset", v, env.sb.cnt.fn_get(
              1, ebt_cnt_model::C_RX_PKTS));
    check_rx_drops("during function 1's reset", 2, '{0});
    check_nodest("during function 1's reset");
    check_in_reset("after the counter reads");
    if (env.axi.writes_of(stream_of(1)) == 0)
      $fatal(1, "%s: function 1's withheld write was answered during the window", name);
    $display("%s: [%0d] during the reset: %0d drops of function 1, %0d frames without %s", name,
             g_cycle, drops_1, env.sb.cnt.port_nodest[0] + env.sb.cnt.port_nodest[1],
             "destination in all");
    // The release; the drain ends, the counters are scrubbed, done.
    env.axi.release_writes();
    flr_wait(1, FLR_DRAIN_CYCLES + 40000, flr, at);
    if (flr[FLR_TIMEOUT]) $fatal(1, "%s: FN_FLR.timeout set, the drain should finish", name);
    flr_check_bound(1);
    env.model.fn[1].in_reset = 0;
    flr_model(1);
    void'(rxb.release_queue(a0.abs_q));
    void'(rxb.release_queue(a1.abs_q));
    rxb.clear_counts(1, '{a0.abs_q, a1.abs_q});
    rxb.set_off(1, 0);
    wait_q_delivered(b0, 200000);
    rx_sync(b0);
    check_rx_drops("after its reset", 1, '{0, 1});
    flr_check_state(1, 32'd2048);
    check_rx_drops("after function 1's reset", 2, '{0});
    check_nodest("after function 1's reset");
    // Function 1 again: every kind (RX_DEFQ, RSS off after the scrub), then RSS onto queue 1.
    env.host.msi_setup(1, 0);
    env.host.q_setup(1, 0, 1, 6, 6, 11, 0, 1, 0, a0);
    env.host.q_setup(1, 1, 1, 6, 6, 11, 0, 1, 0, a1);
    env.host.rx_post(a0, 32);
    env.host.rx_doorbell(a0);
    env.host.rx_post(a1, 32);
    env.host.rx_doorbell(a1);
    round(1);
    rx_settle();
    wait_done(200000);
    random_key(key);
    env.host.set_rss(1, key, ind, 1);
    for (int i = 0; i < 3; i++) begin
      frame_to(MAC_1);
      wait_cycles(60);
      frame_to(MAC_13);
      wait_cycles(60);
    end
    rx_settle();
    wait_done(200000);
    rx_sync(a0);
    rx_sync(a1);
    rx_sync(b0);
    check_rx_drops("at the end", 1, '{0, 1});
    check_rx_drops("at the end", 2, '{0});
    check_nodest("at the end");
    wait_cycles(1000);
    rxb_check("at the end", '{1, 2});
    expect_eq("RXB_FREE at the end (model)", rxb.free_cells(), rxb.cells_total);
    $display("%s: %0d frames sent, %0d register values checked", name, n_sent, n_checks);
    finish();
  endtask
endclass
