// ebt_test_port_reset_async: a port reset alone under traffic at arbitrary times. port_reset's
// setup and traffic (a TX queue and an RX queue per port, every 10 to 80 cycles a packet and a
// frame on each port), then +tries=N resets (default 24), port 0 and port 1 in turn on Dual
// (Compact: its one port). Each try queues two frames of 1,000 to 1,400 bytes on the port's
// MAC and posts two packets, pauses the port's traffic, waits until the MAC is inside a frame
// (at most 2,000 cycles), and asserts port_rst_n alone at a rising core_clk edge plus an
// offset swept over the core period (never zero: try i of N in the i-th of N slices, a random
// picosecond in it), holds it 2 to 40 cycles and releases it at another random offset. What
// the port had in flight may be lost (optional, as in port_reset) or, for an RX frame rxparse
// had begun, delivered cut at a beat boundary with the closing beat, whose completion must
// carry what the model predicts for the cut bytes with the FCS-error flag (and a whole
// optional frame what was predicted for it), field by field, and at least one cut delivery
// must come in the run (else that check has not run); every frame on its wire
// is whole or ended with tuser (one such per reset); the other port is checked strictly
// throughout; 2,000 cycles after the release no optional frame may appear and the port's
// traffic resumes, checked against the model, counters at the end included.
// The port units' core-side outputs (TX ready toward txoff; valid, last, err, data and keep
// toward rxparse) must change only at rising core_clk edges (integration page, "Resets":
// what running core logic sees of a port reset is synchronous to core_clk); ebt_port_edge_mon
// times every change, and any change off an edge fails the test after the other checks.
class ebt_test_port_reset_async extends ebt_test_port_reset;
  localparam int PeriodPs = 2000;  // core clock period
  ebt_rx_expect cut_exp[$];  // every cut delivery made optional
  int n_cut_pred = 0;

  function new(ebt_env e);
    super.new(e, "port_reset_async");
  endfunction

  // Frames and packets of port p queued right before its reset, so that the reset finds
  // frames on the way in both directions.
  task burst(int p, int k);
    for (int j = 0; j < 2; j++) begin
      ebt_pkt_build b = new();
      byte unsigned pkt[$];
      byte unsigned pay[$];
      ebt_pkg::ebt_tx_desc_t d0;
      ebt_frame fr = new();
      d0     = '0;
      b.udp  = env.rng.chance(50);
      b.src4 = 32'h0A0C_0000 | (32'(p) << 12) | 32'(2 * k + j);
      b.dmac = 48'h02_00_00_00_00_01 + 48'((np > 1) ? p : 0);
      for (int i = 0; i < int'(env.rng.range(1000, 1400)); i++) pay.push_back(8'(env.rng.next32()));
      b.build(pkt, pay, env.rng);
      env.host.tx_post(tq[p], pkt, d0, 2, $sformatf("p%0d_try%0d_tx%0d", p, k, j));
      b.build(fr.data, pay, env.rng);
      fr.name = $sformatf("p%0d_try%0d_rx%0d", p, k, j);
      send_rx(fr, p);
    end
    env.host.tx_doorbell(tq[p]);
  endtask

  // Port p's RX deliveries still expected become optional, and so does each one's cut by the
  // link reset: the full beats received before it and the closing beat (one byte, zero) that
  // ends it for rxparse with the error flag (port unit page, "Resets"), which the completion
  // reports as an FCS error (host programming model, "Completion entry"). Each is checked
  // field by field if it comes: a whole frame as predicted before, a cut one as the model
  // predicts the cut bytes with the MAC error flag.
  function void rx_optional(int p);
    ebt_rx_expect mv  [$];
    ebt_rx_expect cuts[int][$];
    foreach (env.sb.rx_exp[q])
    foreach (env.sb.rx_exp[q][p][i]) mv.push_back(env.sb.rx_exp[q][p][i]);
    env.sb.port_optional(p);
    foreach (mv[i]) begin
      bit again;
      mv[i].exact = 1;
      // Replicas of one frame share its cuts: predicted once, for every destination.
      again       = 0;
      for (int j = 0; j < i; j++) if (mv[j].frm == mv[i].frm) again = 1;
      if (again) continue;
      for (
        int k = int'(env.cfg.beat_bytes); k < mv[i].data.size(); k += int'(env.cfg.beat_bytes)
      ) begin
        ebt_frame fr = new(p);
        ebt_rx_expect ys[$];
        fr.data = mv[i].frm.data[0:k-1];
        fr.data.push_back(8'h00);
        fr.err  = 1'b1;
        fr.name = $sformatf("%s_cut%0d", mv[i].name, k);
        env.model.predict_rx(fr, ys);
        foreach (ys[j]) begin
          ys[j].exact = 1;
          cuts[ys[j].abs_q].push_back(ys[j]);
          n_cut_pred++;
        end
      end
    end
    foreach (cuts[q]) begin
      ebt_rx_expect tl[$];
      if (env.sb.rx_tolerated.exists(q)) tl = env.sb.rx_tolerated[q];
      foreach (cuts[q][i]) begin
        tl.push_back(cuts[q][i]);
        cut_exp.push_back(cuts[q][i]);
      end
      env.sb.rx_tolerated[q] = tl;
    end
  endfunction

  // Cut deliveries that came (each checked by the scoreboard as it came).
  function int cuts_seen();
    int n;
    n = 0;
    foreach (cut_exp[i]) begin
      bit left;
      left = 0;
      if (env.sb.rx_tolerated.exists(cut_exp[i].abs_q))
        foreach (env.sb.rx_tolerated[cut_exp[i].abs_q][j])
        if (env.sb.rx_tolerated[cut_exp[i].abs_q][j] == cut_exp[i]) left = 1;
      if (!left) n++;
    end
    return n;
  endfunction

  // Wait for the next rising core_clk edge, then off_ps picoseconds.
  task at_offset(int off_ps);
    @(posedge env.rst.clk);
    #(real'(off_ps) / 1000.0);
  endtask

  virtual task run();
    int tries;
    int hold;
    int off_ps;
    int rel_ps;
    int n_in_frame;
    int n_after[2];
    int n_resets[2];
    longint unsigned t_wait;
    if (!$value$plusargs("tries=%d", tries)) tries = 24;
    gap_lo = 10;
    gap_hi = 80;
    ebt_edge_log::clear();
    setup();
    wait_cycles(3000);
    if (env.sb.n_tx_frames == 0 || env.sb.n_rx_cmpl == 0)
      $fatal(1, "%s: no traffic checked before the first reset", name);
    n_in_frame = 0;
    n_after    = '{0, 0};
    n_resets   = '{0, 0};
    for (int i = 0; i < tries; i++) begin
      int p;
      int n_prev;
      p = i % np;
      off_ps = 1 + (i * (PeriodPs - 1)) / tries +
        int'(env.rng.range(0, (PeriodPs - 1) / tries - 1));
      rel_ps = int'(env.rng.range(1, PeriodPs - 1));
      hold = int'(env.rng.range(2, 40));
      // Stop the port's own traffic (nothing predicted for it from here to the resume), then
      // queue the try's frames and packets.
      paused[p] = 1;
      while (!at_pause[p]) wait_cycles(1);
      burst(p, i);
      t_wait = g_cycle;
      while (env.mac_rx[p].cur == null && g_cycle - t_wait < 2000) wait_cycles(1);
      if (env.mac_rx[p].cur != null) n_in_frame++;
      wait_cycles(int'(env.rng.range(0, 6)));
      rx_optional(p);
      env.sb.cnt.drops_unknown   = 1;
      env.mac_tx[p].abort_budget = 1;
      at_offset(off_ps);
      env.rst.port_rst_n[p] = 1'b0;
      n_resets[p]++;
      $display("[%0d] %s: try %0d: port %0d reset %0d ps after a core_clk edge for %0d cycles, %s",
               g_cycle, name, i, p, off_ps, hold,
               $sformatf("MAC RX %s, TX %s", env.mac_rx[p].cur != null ? "in a frame" : "idle",
                         env.mac_tx[p].in_frame() ? "in a frame" : "idle"));
      repeat (hold - 1) @(posedge env.rst.clk);
      at_offset(rel_ps);
      env.rst.port_rst_n[p] = 1'b1;
      wait_cycles(2000);
      foreach (env.sb.tol_deadline[q]) env.sb.tol_deadline[q] = longint'(g_cycle);
      env.mac_tx[p].abort_budget = 0;
      n_prev                     = n_sent[p];
      at_pause[p]                = 0;
      paused[p]                  = 0;
      wait_cycles(int'(env.rng.range(800, 1600)));
      n_after[p] += n_sent[p] - n_prev;
    end
    wait_cycles(2000);
    for (int p = 0; p < np; p++) run_on[p] = 0;
    wait_cycles(400);
    wait_done();
    $display("%s: %0d resets (%0d on port 0, %0d on port 1), %0d of them inside an RX frame %s",
             name, tries, n_resets[0], n_resets[1], n_in_frame, "at the MAC");
    $display("%s: %0d optional frames seen, %0d frames aborted with tuser; %0d/%0d packets %s",
             name, env.sb.n_tolerated, env.mac_tx[0].n_aborted + env.mac_tx[1].n_aborted,
             n_sent[0], n_sent[np-1], "sent per port");
    $display("%s: %0d RX deliveries cut by a reset (of %0d cuts predicted), %0d optional %s", name,
             cuts_seen(), n_cut_pred, env.sb.n_rx_exact, "RX deliveries checked field by field");
    // The cut frames' check must have run.
    if (cuts_seen() == 0)
      $fatal(
        1,
        "%s: no RX frame cut by a reset was delivered in %0d resets (%0d inside a frame)",
        name,
        tries,
        n_in_frame
      );
    for (int p = 0; p < np; p++) begin
      if (n_after[p] < 5 * n_resets[p])
        $fatal(
          1,
          "%s: only %0d packets on port %0d after its %0d resets",
          name,
          n_after[p],
          p,
          n_resets[p]
        );
      for (int g = 0; g < 3; g++)
      $display(
        "%s: port %0d: %s: %0d changes at core_clk edges, %0d at other times",
        name,
        p,
        ebt_edge_log::group_name(
          g
        ),
        ebt_edge_log::n_at_edge[p][g],
        ebt_edge_log::n_off_edge[p][g]
      );
      // The monitor must have seen the traffic (else it checked nothing).
      if (ebt_edge_log::n_at_edge[p][0] == 0 || ebt_edge_log::n_at_edge[p][1] == 0)
        $fatal(1, "%s: the port edge monitor saw no change of port %0d's outputs", name, p);
    end
    finish();
    if (ebt_edge_log::total_off_edge() != 0) begin
      for (int p = 0; p < np; p++)
      for (int g = 0; g < 3; g++)
      if (ebt_edge_log::n_off_edge[p][g] != 0)
        $display(
          "%s: port %0d: %s first changed at %0t, %0.3f ns after the core_clk edge",
          name,
          p,
          ebt_edge_log::group_name(
            g
          ),
          ebt_edge_log::first_t[p][g],
          ebt_edge_log::first_t[p][g] - ebt_edge_log::first_edge[p][g]
        );
      $fatal(1, "%s: %0d changes of the port units' core-side outputs off core_clk edges", name,
             ebt_edge_log::total_off_edge());
    end
  endtask
endclass
