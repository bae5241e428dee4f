// ebt_test_core_reset_base: steps shared by the tests of core resets alone under traffic
// (integration page, "Resets", "Core reset alone"), on top of reset_traffic's setup and
// traffic. core_reset_now asserts core_rst_n alone at the current falling core clock edge
// (every port_rst_n high, the MACs running), stops the host's processes, takes the RX frame
// a MAC is delivering out of the deliveries allowed (it is dropped whole), and releases the
// reset after the hold. From MARGIN core cycles after the assertion on, no TX frame of
// before the reset may end on a port and no frame may be aborted: a frame of before the
// reset can only end whole if its last beat was offered before the port domain saw the
// reset (3 to 4 port cycles), and the closing beat of a cut frame is offered then, both
// held until tready, which the MAC models give within a few port cycles. check_regs reads
// registers of function f (and the PF page's views of it) against their reset values in
// the register map: before a reset each must differ, so that the reset value read after
// the release is the reset's doing.
class ebt_test_core_reset_base extends ebt_test_reset_traffic;
  localparam int MARGIN = 50;  // core cycles: about 31 port cycles at the reference clocks
  bit tx_mid_at_reset[2];  // the port's MAC was inside a TX frame at the assertion
  int bytes_at_reset[2];  // bytes of that frame taken by then
  int aborted_at_reset[2];  // frames the last reset ended with tuser, per port
  longint unsigned old_tx_at_reset;  // whole TX frames of before the reset seen after it
  int n_core_resets = 0;
  int n_regs_checked = 0;
  bit margin_over = 0;

  function new(ebt_env e, string n);
    super.new(e);
    name = n;
  endfunction

  // A frame the MAC is delivering at the reset is dropped whole (integration page): it may
  // not be delivered, whole or in part, so it leaves the deliveries allowed.
  function void forget_cut_rx();
    for (int p = 0; p < int'(env.cfg.num_ports); p++)
    if (env.mac_rx[p].cur != null && env.mac_rx[p].pos > 0) begin
      for (int i = env.sb.rx_old.size() - 1; i >= 0; i--)
      if (ebt_scoreboard::same(env.sb.rx_old[i].data, env.mac_rx[p].cur.data))
        env.sb.rx_old.delete(i);
      $display("%s: RX frame '%s' of port %0d cut by the reset after %0d of %0d bytes", name,
               env.mac_rx[p].cur.name, p, env.mac_rx[p].pos, env.mac_rx[p].cur.data.size());
    end
  endfunction

  // Core reset alone at this falling core clock edge, held for hold cycles; returns once
  // the margin after the assertion is over (the release is then behind).
  task core_reset_now(int hold);
    longint unsigned ab0[2];
    longint unsigned old0;
    ebt_frame cut[2];
    string on;
    for (int p = 0; p < 2; p++) begin
      tx_mid_at_reset[p] = (p < int'(env.cfg.num_ports)) && env.mac_tx[p].in_frame();
      bytes_at_reset[p]  = tx_mid_at_reset[p] ? env.mac_tx[p].cur.data.size() : 0;
      cut[p]             = env.mac_tx[p].cur;
      ab0[p]             = env.mac_tx[p].n_aborted;
    end
    old0        = env.sb.n_old_tx;
    margin_over = 0;
    $display("%s: core reset %0d at cycle %0d: %0d TX frames, %0d TX and %0d RX %s", name,
             n_core_resets + 1, g_cycle, env.sb.n_tx_frames, env.sb.n_tx_cmpl, env.sb.n_rx_cmpl,
             "completions checked so far");
    on = tx_mid_at_reset[0] ? $sformatf("port 0 (%0d bytes in)", bytes_at_reset[0]) : "no port";
    $display("%s: at the reset %0d predictions pending, %0d AXI requests open; TX frame on %s",
             name, env.sb.pending_tx_frames() + env.sb.pending_tx_cmpl() + env.sb.pending_rx(),
             env.axi.outstanding(), on);
    env.core_reset_assert();
    foreach (procs[i]) procs[i].kill();
    forget_cut_rx();
    fork
      begin
        repeat (MARGIN) @(negedge env.rst.clk);
        env.sb.old_deadline = longint'(g_cycle);
        for (int p = 0; p < 2; p++) env.mac_tx[p].abort_budget = 0;
        margin_over = 1;
      end
    join_none
    env.core_reset_release(hold);
    while (!margin_over) @(negedge env.rst.clk);
    for (int p = 0; p < 2; p++) aborted_at_reset[p] = int'(env.mac_tx[p].n_aborted - ab0[p]);
    old_tx_at_reset = env.sb.n_old_tx - old0;
    n_core_resets++;
    $display("%s: core reset %0d: frames aborted with tuser: port 0 %0d, port 1 %0d; %0d %s", name,
             n_core_resets, aborted_at_reset[0], aborted_at_reset[1], old_tx_at_reset,
             "frames of before it ended whole after it");
    // A frame the MAC was inside at the assertion has ended by now: by the closing beat or,
    // if its last beat was offered in time, whole (the MAC model ends a frame no other way).
    for (int p = 0; p < int'(env.cfg.num_ports); p++)
      if (tx_mid_at_reset[p] && env.mac_tx[p].cur == cut[p])
        $fatal(
          1,
          "%s: port %0d's TX frame of %0d bytes still open %0d cycles after core reset %0d",
          name,
          p,
          env.mac_tx[p].cur.data.size(),
          MARGIN,
          n_core_resets
        );
  endtask

  // One register against its reset value (register map): equal after a reset, different
  // before it.
  task reg_vs_reset(int page, int off, bit [31:0] rst_val, bit after, string what);
    bit [31:0] d;
    env.host.reg_rd(page, off, d);
    n_regs_checked++;
    if (after && d != rst_val)
      $fatal(
        1,
        "%s: after core reset %0d %s of page %0d reads %08h, reset value %08h",
        name,
        n_core_resets,
        what,
        page,
        d,
        rst_val
      );
    if (!after && d == rst_val)
      $fatal(
        1,
        "%s: before core reset %0d %s of page %0d reads its reset value %08h %s",
        name,
        n_core_resets + 1,
        what,
        page,
        d,
        "(the check after the reset would prove nothing)"
      );
  endtask

  // Registers of function f (f > 0, set up with queues, MSI vector 0, RSS and TX traffic)
  // and the PF page's registers of it. Before the reset FSEL and f's QSEL are left at
  // values other than their reset values; after it they are read first.
  task check_regs(int f, bit after);
    int n0;
    string how;
    n0 = n_regs_checked;
    if (!after) env.host.reg_wr(0, R_FSEL, 32'(f));
    reg_vs_reset(0, R_FSEL, ebt_regmap_pkg::REG_FSEL_RESET, after, "FSEL");
    if (after) env.host.reg_wr(0, R_FSEL, 32'(f));
    reg_vs_reset(0, R_FN_TXQ, ebt_regmap_pkg::REG_FN_TXQ_RESET, after, "FN_TXQ");
    reg_vs_reset(0, R_FN_RXQ, ebt_regmap_pkg::REG_FN_RXQ_RESET, after, "FN_RXQ");
    reg_vs_reset(0, R_FN_STREAM, ebt_regmap_pkg::REG_FN_STREAM_RESET, after, "FN_STREAM");
    reg_vs_reset(0, R_FN_CFG, ebt_regmap_pkg::REG_FN_CFG_RESET, after, "FN_CFG");
    reg_vs_reset(f, int'(ebt_regmap_pkg::REG_FN_TXQ_INFO), ebt_regmap_pkg::REG_FN_TXQ_INFO_RESET,
                 after, "FN_TXQ_INFO");
    reg_vs_reset(f, R_MSI_ADDR_LO, ebt_regmap_pkg::REG_MSI_ADDR_LO_RESET, after, "MSI_ADDR_LO[0]");
    reg_vs_reset(f, R_MSI_CTRL, ebt_regmap_pkg::REG_MSI_CTRL_RESET, after, "MSI_CTRL[0]");
    reg_vs_reset(f, R_RSS_CTRL, ebt_regmap_pkg::REG_RSS_CTRL_RESET, after, "RSS_CTRL");
    reg_vs_reset(f, int'(ebt_regmap_pkg::REG_STATS_FN_TX_PKTS_LO),
                 ebt_regmap_pkg::REG_STATS_FN_TX_PKTS_LO_RESET, after, "STATS_FN_TX_PKTS_LO");
    if (after) reg_vs_reset(f, R_QSEL, ebt_regmap_pkg::REG_QSEL_RESET, after, "QSEL");
    env.host.reg_wr(f, R_QSEL, 32'h0);  // TX queue 0
    reg_vs_reset(f, R_Q_STATUS, ebt_regmap_pkg::REG_Q_STATUS_RESET, after,
                 "Q_STATUS of TX queue 0");
    reg_vs_reset(f, R_Q_RING_LO, ebt_regmap_pkg::REG_Q_RING_LO_RESET, after,
                 "Q_RING_LO of TX queue 0");
    if (!after) begin
      env.host.reg_wr(f, R_QSEL, 32'h0001_0001);  // RX queue 1
      reg_vs_reset(f, R_QSEL, ebt_regmap_pkg::REG_QSEL_RESET, after, "QSEL");
    end
    how = after ? "at their reset values after" : "away from their reset values before";
    $display("%s: %0d registers of function %0d %s the core reset", name, n_regs_checked - n0, f,
             how);
  endtask
endclass
