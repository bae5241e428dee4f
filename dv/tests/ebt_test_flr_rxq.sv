// ebt_test_flr_rxq: function-level reset of a function whose received frames wait in the
// receive DMA writer behind another function's held writes (the receive DMA writer page,
// section "Known limits: function-level reset"; the function manager page, section "Reset
// length bound"). Every write response of function 2 (stream ID 2) is held by the memory for
// longer than the drain time-out; functions 1 and 2 receive small frames on port 0 in turn,
// more of function 2's than the writer has write slots and frame credits, so that frames of
// function 1 are selected and issued after function 2's held writes. Once the writer has
// issued nothing for 1,000 cycles, with deliveries of both functions still due, the PF resets
// function 1. Its done must come within the page's bound of its own work after max(R, L)
// (ebt_test_isol::flr_check_bound: 45,000 cycles Dual, 4,000 Compact) with its timeout bit
// clear. Writes issued after done are answered as usual (those in flight stay held).
// Function 1's queue is then set up again and receives new frames; after the hold ends
// every frame of function 2 and every new frame of function 1 must be delivered
// exactly, and every counter is compared with the model (no frame of function 2 is dropped,
// drop counters predicted).
class ebt_test_flr_rxq extends ebt_test_isol;
  localparam int R_RXB_USED = 'h950;
  localparam int HoldCycles = FLR_DRAIN_CYCLES + 8000;

  function new(ebt_env e);
    super.new(e, "flr_rxq");
  endfunction

  function int pending_of(ebt_q_state q);
    int n;
    n = 0;
    if (env.sb.rx_exp.exists(q.abs_q))
      for (int p = 0; p < 2; p++) n += env.sb.rx_exp[q.abs_q][p].size();
    return n;
  endfunction

  // Function f's cells in use (RXB_USED through FSEL: guaranteed quota and pool parts).
  task used_cells(int f, output int cells);
    bit [31:0] v;
    env.host.reg_wr(0, R_FSEL, 32'(f));
    env.host.reg_rd(0, R_RXB_USED, v);
    cells = int'(v[15:0]) + int'(v[31:16]);
  endtask

  virtual task run();
    ebt_q_state a0;
    ebt_q_state b0;
    bit [31:0] flr;
    longint unsigned at;
    longint unsigned last_aw;
    longint unsigned n_aw;
    int nb;
    int t;
    int used_req;
    int used_done;
    ebt_cfg_pkg::ebt_cfg_t c;
    c                        = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(env.cfg.cfg_sel));
    // Frames of function 2: more than the write slots plus the frame credits (8).
    nb                       = int'(c.rx_wr_outst) + 24;
    env.sb.cnt.drops_unknown = 0;
    env.axi.wr_min           = 20;
    env.axi.wr_max           = 200;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    env.host.pf_assign(2, 2, 1, 2, 1, stream_of(2));
    rxb_program(0, 0, 0, 0);
    rxb_program(0, 1, (rxb.cells_total - rxb.r_cells) / 2, 0);
    rxb_program(0, 2, (rxb.cells_total - rxb.r_cells) / 2, 0);
    env.host.pf_set_rx_miss(0);
    env.host.pf_filter_add(48'h02_00_00_00_00_01, 0, 0, 64'h2);
    env.host.pf_filter_add(48'h02_00_00_00_00_02, 0, 0, 64'h4);
    env.host.msi_setup(0, 15);
    env.host.reg_wr(0, R_FN_EVENT_VEC, 32'd15);
    env.host.msi_setup(1, 0);
    env.host.msi_setup(2, 0);
    env.host.pf_set_defq(1, 0);
    env.host.pf_set_defq(2, 0);
    env.host.q_setup(1, 0, 1, 9, 9, 8, 0, 4, 20, a0);
    env.host.q_setup(2, 0, 1, 9, 9, 8, 0, 4, 20, b0);
    env.host.rx_post(b0, nb + 8);
    env.host.rx_doorbell(b0);
    env.host.rx_post(a0, nb + 8);
    env.host.rx_doorbell(a0);
    fork
      env.host.poll_loop();
    join_none
    env.axi.wr_hold[stream_of(2)] = HoldCycles;
    // Both functions' frames in turn on port 0: the writer serves them in that order.
    for (int k = 0; k < nb; k++) begin
      void'(send_rx_adm(
        mk(48'h02_00_00_00_00_02, int'(env.rng.range(60, 128)), 32'h0200_0000 | 32'(k)), 0
      ));
      void'(send_rx_adm(
        mk(48'h02_00_00_00_00_01, int'(env.rng.range(60, 128)), 32'h0100_0000 | 32'(k)), 0
      ));
    end
    rx_settle(500);
    check_rx_drops("before the reset", 2, '{0});
    check_rx_drops("before the reset", 1, '{0});
    // The writer has issued nothing for 1,000 cycles.
    t       = 0;
    n_aw    = env.axi.n_wr;
    last_aw = g_cycle;
    while (g_cycle - last_aw < 1000) begin
      wait_cycles(20);
      if (env.axi.n_wr != n_aw) begin
        n_aw    = env.axi.n_wr;
        last_aw = g_cycle;
      end
      if (++t > HoldCycles / 40) $fatal(1, "%s: the writer never stopped", name);
    end
    if (env.axi.writes_of(stream_of(2)) == 0 || pending_of(a0) == 0 || pending_of(b0) == 0)
      $fatal(
        1,
        "%s: the case was not met: %0d writes of function 2 open, %0d and %0d deliveries due",
        name,
        env.axi.writes_of(
          stream_of(2)
        ),
        pending_of(
          a0
        ),
        pending_of(
          b0
        )
      );
    used_cells(1, used_req);
    $display("%s: [%0d] reset of function 1: %0d writes of function 2 unanswered, %s %0d, %s %0d",
             name, g_cycle, env.axi.writes_of(stream_of(2)), "function 1's deliveries due",
             pending_of(a0), "its cells in use", used_req);
    drop_queue(a0);
    flr_request(1, 0);
    flr_wait(1, FLR_DRAIN_CYCLES + 40000, flr, at);
    used_cells(1, used_done);
    $display("%s: [%0d] function 1 done (FN_FLR %08h), function 2's writes %s %0d", name, at, flr,
             "still unanswered:", env.axi.writes_of(stream_of(2)));
    if (flr[FLR_TIMEOUT])
      $fatal(
        1,
        "%s: FN_FLR.timeout set after %0d cycles: function 1's drain did not end within %s",
        name,
        meter.len_hi(
          1
        ),
        "the reset length bound while function 2's writes were held"
      );
    flr_check_bound(1);
    if (env.axi.writes_of(stream_of(2)) == 0)
      $fatal(1, "%s: function 2's writes were answered before function 1's done", name);
    // Writes issued from now on are answered as usual; those in flight stay held.
    env.axi.wr_hold.delete(stream_of(2));
    void'(rxb.release_queue(a0.abs_q));
    rxb.clear_counts(1, '{a0.abs_q});
    flr_model(1);
    // The queue again, with new buffers and new frames.
    env.host.msi_setup(1, 0);
    env.host.pf_set_defq(1, 0);
    env.host.q_setup(1, 0, 1, 9, 9, 8, 0, 4, 20, a0);
    env.host.rx_post(a0, 16);
    env.host.rx_doorbell(a0);
    for (int k = 0; k < 8; k++)
      void'(send_rx_adm(
        mk(48'h02_00_00_00_00_01, int'(env.rng.range(60, 300)), 32'h0110_0000 | 32'(k)), 0
      ));
    // After the hold: every frame of function 2 and the new ones of function 1, exactly.
    wait_q_delivered(b0, 2 * HoldCycles);
    wait_q_delivered(a0, 100000);
    wait_done(200000);
    rx_sync(a0);
    rx_sync(b0);
    wait_cycles(1000);
    check_rx_drops("at the end", 2, '{0});
    rxb_check("at the end", '{0, 1, 2});
    expect_eq("RXB_FREE at the end (model)", rxb.free_cells(), rxb.cells_total);
    $display("%s: %0d frames of function 2; function 1's cells in use %0d at the request, %0d %s",
             name, nb, used_req, used_done, "at done");
    finish();
  endtask
endclass
