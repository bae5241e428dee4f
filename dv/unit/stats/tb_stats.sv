// tb_stats: unit test of ebt_stats (packet, byte, drop and error counters).
// Function: drives every event source of the unit (txdma meta and txoff completions per port,
//           rxdma completions (some with no_buf, which are not packets), rxbuf drop events
//           (NO_DEST only at admission: counted per port, for no function), rxdma drop
//           events, port drop pulses) at high rates with random ready, with a hot key that
//           makes several sources hit one counter in one cycle, and keeps a model of every
//           counter written from the unit's specification. Phases: events during the reset
//           sweep; random traffic with register reads in flight (monotonic, bounded by the
//           model); a same-counter flood above the pipelines' rate (accumulation, forwarding,
//           carry into bit 32); exact readout of every counter of every function and queue
//           (foreign queues zero, per-function high-half latches); reset under traffic (zero
//           after the sweep); overload with random keys (lost events counted: every counter at
//           most the model, the shortfall summed over all functions equals STATS_LOST);
//           function-level reset scrubs (exactly the function's counters and its queues' rows
//           read zero, every other counter unchanged); scrubs under traffic, under a flood of
//           the scrubbed function, and with its event in an accumulator whose FIFO stays full
//           of other functions' events, checked exactly (events up to the scrub request's
//           cycle discarded, later ones counted). A meta with flush or tso_bad is no packet.
//           Some drop events name a queue outside their function's RX range (counted for the
//           function only); a last exact readout with every function owning its whole region
//           shows the rows no function owned.
// Latency: not measured. Handshakes: register bus as in the interface specification.
// Configurations: CfgSel 0 Dual-100G Server, 1 Single-25G Compact.
module tb_stats;
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
  import ebt_regmap_pkg::*;

  parameter int unsigned CfgSel = 0;

  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(
    CfgSel == 0 ? ebt_cfg_pkg::CFG_SEL_DUAL : ebt_cfg_pkg::CFG_SEL_COMPACT
  );
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumFunc = Cfg.num_func;
  localparam int unsigned FIdxW = ebt_cfg_pkg::idx_w(NumFunc);
  localparam int unsigned NumTxq = Cfg.num_txq;
  localparam int unsigned NumRxq = Cfg.num_rxq;
  localparam int unsigned NumDrop = NumPorts + 2;
  localparam int unsigned Region = NumTxq / NumFunc;  // queues reserved per function
  localparam int unsigned NumWin = 7;
  localparam int unsigned NumPipes = ebt_stats_pkg::num_pipes(NumPorts);

  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  always #1 core_clk = !core_clk;

  // ---------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------
  logic                         regs_stats_req_valid;
  logic                         regs_stats_req_ready;
  ebt_reg_req_t                 regs_stats_req;
  logic                         stats_regs_rsp_valid;
  ebt_reg_rsp_t                 stats_regs_rsp;
  ebt_func_cfg_t                fm_all_func_cfg               [ NumFunc];
  logic                         txdma_txoff_meta_valid        [NumPorts];
  logic                         txdma_txoff_meta_ready        [NumPorts];
  ebt_tx_meta_t                 txdma_txoff_meta              [NumPorts];
  logic                         txoff_cmpl_req_valid          [NumPorts];
  logic                         txoff_cmpl_req_ready          [NumPorts];
  ebt_cmpl_req_t                txoff_cmpl_req                [NumPorts];
  logic                         rxdma_cmpl_req_valid;
  logic                         rxdma_cmpl_req_ready;
  ebt_cmpl_req_t                rxdma_cmpl_req;
  logic                         rxbuf_stats_drop_valid        [ NumDrop];
  ebt_rxbuf_drop_t              rxbuf_stats_drop              [ NumDrop];
  logic                         rxdma_stats_drop_valid;
  ebt_rxbuf_drop_t              rxdma_stats_drop;
  logic                         rxdma_stats_drop_gen;
  logic                         stats_rxdma_func_gen          [ NumFunc];
  logic                         port_stats_rx_drop            [NumPorts];
  logic                         fm_all_flr_scrub_valid = 1'b0;
  logic            [FUNC_W-1:0] fm_all_flr_scrub_func = '0;
  logic                         stats_fm_scrub_done;

  // The random rxdma drops here are of the function's current incarnation: each carries
  // the generation of its own cycle.
  assign rxdma_stats_drop_gen = stats_rxdma_func_gen[rxdma_stats_drop.func[FIdxW-1:0]];

  ebt_stats #(
    .Cfg(Cfg)
  ) u_dut (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n),
    .regs_stats_req_valid  (regs_stats_req_valid),
    .regs_stats_req_ready  (regs_stats_req_ready),
    .regs_stats_req        (regs_stats_req),
    .stats_regs_rsp_valid  (stats_regs_rsp_valid),
    .stats_regs_rsp        (stats_regs_rsp),
    .fm_all_func_cfg       (fm_all_func_cfg),
    .fm_all_flr_scrub_valid(fm_all_flr_scrub_valid),
    .fm_all_flr_scrub_func (fm_all_flr_scrub_func),
    .stats_fm_scrub_done   (stats_fm_scrub_done),
    .txdma_txoff_meta_valid(txdma_txoff_meta_valid),
    .txdma_txoff_meta_ready(txdma_txoff_meta_ready),
    .txdma_txoff_meta      (txdma_txoff_meta),
    .txoff_cmpl_req_valid  (txoff_cmpl_req_valid),
    .txoff_cmpl_req_ready  (txoff_cmpl_req_ready),
    .txoff_cmpl_req        (txoff_cmpl_req),
    .rxdma_cmpl_req_valid  (rxdma_cmpl_req_valid),
    .rxdma_cmpl_req_ready  (rxdma_cmpl_req_ready),
    .rxdma_cmpl_req        (rxdma_cmpl_req),
    .rxbuf_stats_drop_valid(rxbuf_stats_drop_valid),
    .rxbuf_stats_drop      (rxbuf_stats_drop),
    .rxdma_stats_drop_valid(rxdma_stats_drop_valid),
    .rxdma_stats_drop      (rxdma_stats_drop),
    .rxdma_stats_drop_gen  (rxdma_stats_drop_gen),
    .stats_rxdma_func_gen  (stats_rxdma_func_gen),
    .port_stats_rx_drop    (port_stats_rx_drop)
  );

  // ---------------------------------------------------------------------------------------
  // Model: counters as the specification defines them
  // ---------------------------------------------------------------------------------------
  // Window order: 0 TX packets, 1 TX bytes, 2 TX errors, 3 RX packets, 4 RX bytes, 5 RX drops,
  // 6 RX errors. Queue counters 0..2 belong to the TX queue, 3..6 to the RX queue.
  longint unsigned m_txq[NumTxq][3];
  longint unsigned m_rxq[NumRxq][4];
  longint unsigned m_fn[NumFunc][NumWin];
  longint unsigned m_port[NumPorts];
  longint unsigned m_nodest[NumPorts];  // frames with no destination, per port
  // Events per counter pipeline: TX packets, TX errors, RX completions, RX drops.
  longint unsigned m_ev[4];

  task automatic model_clear();
    foreach (m_txq[q, c]) m_txq[q][c] = 0;
    foreach (m_rxq[q, c]) m_rxq[q][c] = 0;
    foreach (m_fn[f, c]) m_fn[f][c] = 0;
    foreach (m_port[p]) m_port[p] = 0;
    foreach (m_nodest[p]) m_nodest[p] = 0;
    foreach (m_ev[i]) m_ev[i] = 0;
  endtask

  function automatic longint unsigned model_q(int unsigned qabs_tx, int unsigned qabs_rx,
                                              int unsigned k);
    return (k < 3) ? m_txq[qabs_tx][k] : m_rxq[qabs_rx][k-3];
  endfunction

  // ---------------------------------------------------------------------------------------
  // Function table: function f owns queues f * Region .. + count - 1 in each direction
  // ---------------------------------------------------------------------------------------
  int unsigned txq_cnt[NumFunc];
  int unsigned rxq_cnt[NumFunc];

  task automatic setup_funcs();
    for (int f = 0; f < NumFunc; f++) begin
      // Some functions own the whole region, one owns no TX queue, the rest a random part.
      txq_cnt[f] = (f % 4 == 0) ? Region : (f == 1) ? 0 : 1 + $urandom_range(Region - 1);
      rxq_cnt[f] = (f % 4 == 0) ? Region : (f == 2) ? 0 : 1 + $urandom_range(Region - 1);
      fm_all_func_cfg[f] = '0;
      fm_all_func_cfg[f].enable = 1'b1;
      fm_all_func_cfg[f].txq_base = QID_W'(f * Region);
      fm_all_func_cfg[f].txq_count = (QID_W + 1)'(txq_cnt[f]);
      fm_all_func_cfg[f].rxq_base = QID_W'(f * Region);
      fm_all_func_cfg[f].rxq_count = (QID_W + 1)'(rxq_cnt[f]);
      fm_all_func_cfg[f].stream_id = 16'(f + 100);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------------------
  bit          traffic_on;
  bit          flood;  // one key for every source, every cycle
  int unsigned pct_meta;
  int unsigned pct_txc;
  int unsigned pct_rxc;
  int unsigned pct_adm;
  int unsigned pct_enq;
  int unsigned pct_port;
  int unsigned pct_ready;
  int unsigned pct_hot;
  int unsigned hot_tf;  // hot TX function and absolute queue
  int unsigned hot_tq;
  int unsigned hot_rf;  // hot RX function and absolute queue
  int unsigned hot_rq;
  longint      cyc;
  int unsigned burst_left;  // events still to send in the reset-sweep phase, per source

  // A function owning at least one queue of a direction, and one of its queues.
  task automatic pick_key(input bit rx, output int unsigned f, output int unsigned qabs);
    if (flood || ($urandom_range(99) < pct_hot)) begin
      f    = rx ? hot_rf : hot_tf;
      qabs = rx ? hot_rq : hot_tq;
      return;
    end
    do f = $urandom_range(NumFunc - 1); while ((rx ? rxq_cnt[f] : txq_cnt[f]) == 0);
    qabs = f * Region + $urandom_range((rx ? rxq_cnt[f] : txq_cnt[f]) - 1);
  endtask

  function automatic bit fire(int unsigned pct);
    return flood || ($urandom_range(99) < pct);
  endfunction

  task automatic new_meta(output ebt_tx_meta_t m);
    int unsigned f;
    int unsigned q;
    pick_key(1'b0, f, q);
    m         = ebt_tx_meta_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    m.qid     = QID_W'(q);
    m.func    = FUNC_W'(f);
    m.len     = flood ? PKT_LEN_W'(32'h3_0000 | $urandom()) : PKT_LEN_W'(60 + $urandom_range(9000));
    m.flush   = !flood && ($urandom_range(9) == 0);
    // A refused large send carries no data: not a transmitted packet.
    m.tso_bad = !flood && !m.flush && ($urandom_range(9) == 0);
  endtask

  task automatic new_txc(output ebt_cmpl_req_t c);
    int unsigned  f;
    int unsigned  q;
    ebt_tx_cmpl_t e;
    pick_key(1'b0, f, q);
    c        = ebt_cmpl_req_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    c.rx     = 1'b0;
    c.qid    = QID_W'(q);
    c.func   = FUNC_W'(f);
    e        = ebt_tx_cmpl_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    e.phase  = 1'b0;
    e.status = ebt_tx_status_e'(($urandom_range(1) == 0) ? 0 : $urandom_range(6));
    c.entry  = 128'(e);
  endtask

  task automatic new_rxc(output ebt_cmpl_req_t c);
    int unsigned  f;
    int unsigned  q;
    ebt_rx_cmpl_t e;
    pick_key(1'b1, f, q);
    c = ebt_cmpl_req_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    c.rx = 1'b1;
    c.qid = QID_W'(q);
    c.func = FUNC_W'(f);
    e = ebt_rx_cmpl_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    e.phase = 1'b0;
    // Mostly clean frames: each error flag alone, fragments and good flags are no error.
    e.flags.ip_bad = ($urandom_range(19) == 0);
    e.flags.l4_bad = ($urandom_range(19) == 0);
    e.flags.runt = ($urandom_range(29) == 0);
    e.flags.fcs_err = ($urandom_range(29) == 0);
    e.flags.bad_len = ($urandom_range(29) == 0);
    e.flags.oversize = ($urandom_range(29) == 0);
    e.flags.dma_err = ($urandom_range(49) == 0);
    // A no-buffer completion reports a dropped frame: not an RX packet.
    e.flags.no_buf = !flood && ($urandom_range(19) == 0);
    c.entry = 128'(e);
  endtask

  // Whether absolute RX queue q lies in function f's RX range as the function table holds it
  // (the unit page, "What is counted"): a queue the configuration has, whose distance above
  // rxq_base, modulo the queue numbers, is below rxq_count.
  function automatic bit rx_in_range(int unsigned f, int unsigned q);
    int unsigned rel;
    rel = (q - int'(fm_all_func_cfg[f].rxq_base)) & ((1 << QID_W) - 1);
    return (q < NumRxq) && (rel < int'(fm_all_func_cfg[f].rxq_count));
  endfunction

  // Drop events outside the flood carry a queue outside their function's RX range this often
  // (a replica whose RX_DEFQ is outside the range, refused at admission or at enqueue; a
  // frame whose queue moved to another function): half the time a queue of another
  // function's range, else any queue number outside the range (on Single-25G Compact mostly
  // beyond the configuration's queues, whose low bits name another function's row).
  // These draws come from a generator of their own (xorshift, seeded from the test's seed),
  // so the other stimulus is the same as without them.
  int unsigned pct_oor = 12;
  int unsigned n_oor;  // drop events sent with a queue outside the range
  int unsigned oor_state;

  function automatic int unsigned oor_rand(int unsigned n);
    oor_state ^= oor_state << 13;
    oor_state ^= oor_state >> 17;
    oor_state ^= oor_state << 5;
    return oor_state % n;
  endfunction

  task automatic out_of_range(input int unsigned f, inout ebt_rxbuf_drop_t d);
    int unsigned g;
    int unsigned q;
    if (flood || oor_rand(100) >= pct_oor) return;
    g = oor_rand(NumFunc);
    if (oor_rand(2) == 0 && g != f && rxq_cnt[g] != 0) begin
      q = g * Region + oor_rand(rxq_cnt[g]);
    end else begin
      do q = oor_rand(1 << QID_W); while (rx_in_range(f, q));
    end
    d.qid = QID_W'(q);
  endtask

  // An rxbuf drop event of source src (below NumPorts: admission at that port). NO_DEST only
  // comes from admission, with the function rxclass gives a miss (0) and no queue. A REPLICA
  // event carries a queue number here (rxbuf's enqueue engine sends the replica's), which
  // must not be counted.
  task automatic new_drop(input int unsigned src, output ebt_rxbuf_drop_t d);
    int unsigned f;
    int unsigned q;
    pick_key(1'b1, f, q);
    d      = ebt_rxbuf_drop_t'({$urandom(), $urandom()});
    d.func = FUNC_W'(f);
    d.qid  = QID_W'(q);
    if (flood) begin
      d.cause = ebt_rxbuf_drop_cause_e'($urandom_range(4) == 1 ? 0 : $urandom_range(4));
      if (d.cause == RXB_DROP_NO_DEST) d.cause = RXB_DROP_NO_SPACE;
    end else begin
      d.cause = ebt_rxbuf_drop_cause_e'($urandom_range(5));
      if (d.cause == RXB_DROP_NO_DEST && src >= NumPorts) d.cause = RXB_DROP_QUEUE_OFF;
      if (d.cause == RXB_DROP_NO_DEST) begin
        d.qid  = '0;
        d.func = '0;
      end else if (d.cause == RXB_DROP_REPLICA) begin
        d.func = FUNC_W'($urandom_range(NumFunc - 1));
      end else begin
        out_of_range(f, d);
      end
    end
  endtask

  // An rxdma drop event: a frame of a queue, DESC_ERR or QUEUE_OFF, length zero.
  task automatic new_rxdma_drop(output ebt_rxbuf_drop_t d);
    int unsigned f;
    int unsigned q;
    pick_key(1'b1, f, q);
    d       = '0;
    d.func  = FUNC_W'(f);
    d.qid   = QID_W'(q);
    d.cause = ($urandom_range(1) == 0) ? RXB_DROP_DESC_ERR : RXB_DROP_QUEUE_OFF;
    out_of_range(f, d);
  endtask

  // Model updates, from the handshakes of this cycle.
  task automatic count_meta(ebt_tx_meta_t m);
    int unsigned q;
    int unsigned f;
    if (m.flush || m.tso_bad) return;
    q = int'(m.qid);
    f = int'(m.func);
    m_txq[q][0] += 1;
    m_txq[q][1] += 64'(m.len);
    m_fn[f][0] += 1;
    m_fn[f][1] += 64'(m.len);
    m_ev[0] += 1;
  endtask

  task automatic count_txc(ebt_cmpl_req_t c);
    ebt_tx_cmpl_t e;
    e = ebt_tx_cmpl_t'(c.entry);
    if (e.status == TXS_OK) return;
    m_txq[int'(c.qid)][2] += 1;
    m_fn[int'(c.func)][2] += 1;
    m_ev[1] += 1;
  endtask

  task automatic count_rxc(ebt_cmpl_req_t c);
    ebt_rx_cmpl_t    e;
    longint unsigned err;
    logic            err_bit;
    int unsigned     q;
    int unsigned     f;
    e = ebt_rx_cmpl_t'(c.entry);
    if (e.flags.no_buf) return;
    err_bit = e.flags.ip_bad | e.flags.l4_bad | e.flags.runt | e.flags.fcs_err |
              e.flags.bad_len | e.flags.oversize | e.flags.dma_err;
    err = 64'(err_bit);
    q = int'(c.qid);
    f = int'(c.func);
    m_rxq[q][0] += 1;
    m_rxq[q][1] += 64'(e.length);
    m_rxq[q][3] += err;
    m_fn[f][3] += 1;
    m_fn[f][4] += 64'(e.length);
    m_fn[f][6] += err;
    m_ev[2] += 1;
  endtask

  // Function-level reset scrub in the model: the function's counters and the rows of the
  // queues in its ranges restart from zero. Called after the handshakes of the scrub
  // request's cycle were counted: those events and every earlier one are the old
  // incarnation's, discarded; events of later cycles count.
  task automatic model_scrub(int unsigned f);
    for (int k = 0; k < NumWin; k++) m_fn[f][k] = 0;
    for (int q = 0; q < txq_cnt[f]; q++) for (int k = 0; k < 3; k++) m_txq[f*Region+q][k] = 0;
    for (int q = 0; q < rxq_cnt[f]; q++) for (int k = 0; k < 4; k++) m_rxq[f*Region+q][k] = 0;
  endtask

  // The scrub request as the DUT sampled it at the last rising edge.
  logic              scrub_seen = 1'b0;
  logic [FUNC_W-1:0] scrub_seen_f = '0;
  always @(posedge core_clk) begin
    scrub_seen   <= fm_all_flr_scrub_valid;
    scrub_seen_f <= fm_all_flr_scrub_func;
  end

  // src: the drop source (below NumPorts the admission of that port; NumDrop rxdma).
  task automatic count_drop(int unsigned src, ebt_rxbuf_drop_t d);
    if (d.cause == RXB_DROP_NO_DEST) begin
      // For no function: the port's no-destination counter (a flop counter, never lost).
      if (src < NumPorts) m_nodest[src] += 1;
      return;
    end
    m_fn[int'(d.func)][5] += 1;
    // The queue only when it is the function's: a REPLICA event names none, and a queue
    // outside the function's RX range is another function's or no function's.
    if (d.cause != RXB_DROP_REPLICA) begin
      if (rx_in_range(int'(d.func), int'(d.qid))) m_rxq[int'(d.qid)][2] += 1;
      else n_oor++;
    end
    m_ev[3] += 1;
  endtask

  // Directed drive of the RX_DROP q pipeline's three sources (enqueue drops, flush drops,
  // rxdma drops; index 0, 1, 2): while dir_on, source i is valid in every cycle dir_valid[i]
  // is set, with the event dir_drop[i], and every other drop source is idle.
  bit              dir_on = 1'b0;
  bit              dir_valid     [3];
  ebt_rxbuf_drop_t dir_drop      [3];

  // One process drives every event source at the falling edge and counts the handshakes the
  // DUT took at the rising edge before it (the values have not changed since).
  always @(negedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        txdma_txoff_meta_valid[p] <= 1'b0;
        txdma_txoff_meta_ready[p] <= 1'b0;
        txoff_cmpl_req_valid[p]   <= 1'b0;
        txoff_cmpl_req_ready[p]   <= 1'b0;
        port_stats_rx_drop[p]     <= 1'b0;
      end
      rxdma_cmpl_req_valid <= 1'b0;
      rxdma_cmpl_req_ready <= 1'b0;
      for (int d = 0; d < NumDrop; d++) rxbuf_stats_drop_valid[d] <= 1'b0;
      rxdma_stats_drop_valid <= 1'b0;
      cyc                    <= 0;
    end else begin
      cyc <= cyc + 1;
      if (cyc > 20_000_000) $fatal(1, "watchdog: %0d cycles", cyc);
      for (int p = 0; p < NumPorts; p++) begin
        // TX meta: valid and payload hold until ready.
        if (txdma_txoff_meta_valid[p] && txdma_txoff_meta_ready[p]) begin
          count_meta(txdma_txoff_meta[p]);
        end
        if (!txdma_txoff_meta_valid[p] || txdma_txoff_meta_ready[p]) begin
          ebt_tx_meta_t m;
          new_meta(m);
          txdma_txoff_meta_valid[p] <= traffic_on && fire(pct_meta);
          txdma_txoff_meta[p]       <= m;
        end
        txdma_txoff_meta_ready[p] <= flood || ($urandom_range(99) < pct_ready);
        // TX completions.
        if (txoff_cmpl_req_valid[p] && txoff_cmpl_req_ready[p]) begin
          count_txc(txoff_cmpl_req[p]);
        end
        if (!txoff_cmpl_req_valid[p] || txoff_cmpl_req_ready[p]) begin
          ebt_cmpl_req_t c;
          new_txc(c);
          txoff_cmpl_req_valid[p] <= traffic_on && fire(pct_txc);
          txoff_cmpl_req[p]       <= c;
        end
        txoff_cmpl_req_ready[p] <= flood || ($urandom_range(99) < pct_ready);
        // Port drop pulses.
        if (port_stats_rx_drop[p]) m_port[p] += 1;
        port_stats_rx_drop[p] <= traffic_on && fire(pct_port);
      end
      // RX completions.
      if (rxdma_cmpl_req_valid && rxdma_cmpl_req_ready) count_rxc(rxdma_cmpl_req);
      if (!rxdma_cmpl_req_valid || rxdma_cmpl_req_ready) begin
        ebt_cmpl_req_t c;
        new_rxc(c);
        rxdma_cmpl_req_valid <= traffic_on && fire(pct_rxc);
        rxdma_cmpl_req       <= c;
      end
      rxdma_cmpl_req_ready <= flood || ($urandom_range(99) < pct_ready);
      // RX drops (no ready): admission per port, then enqueue and flush.
      begin
        bit list_busy;  // an enqueue or flush drop in this cycle
        list_busy = 1'b0;
        for (int d = 0; d < NumDrop; d++) begin
          ebt_rxbuf_drop_t e;
          bit              v;
          if (rxbuf_stats_drop_valid[d]) count_drop(d, rxbuf_stats_drop[d]);
          new_drop(d, e);
          v = traffic_on && fire((d < NumPorts) ? pct_adm : pct_enq);
          if (dir_on) begin
            v = (d >= NumPorts) && dir_valid[d-NumPorts];
            if (d >= NumPorts) e = dir_drop[d-NumPorts];
          end
          if (d >= NumPorts) list_busy |= v;
          rxbuf_stats_drop_valid[d] <= v;
          rxbuf_stats_drop[d]       <= e;
        end
        // rxdma drops (no ready), on the enqueue and flush drops' pipeline. Each is a frame
        // rxbuf dequeued, and rxbuf's list pipeline takes one enqueue, dequeue or flush per
        // cycle: outside the flood, an rxdma drop comes in a cycle without the others.
        begin
          ebt_rxbuf_drop_t e;
          if (rxdma_stats_drop_valid) count_drop(NumDrop, rxdma_stats_drop);
          new_rxdma_drop(e);
          if (dir_on) begin
            rxdma_stats_drop_valid <= dir_valid[2];
            rxdma_stats_drop       <= dir_drop[2];
          end else begin
            rxdma_stats_drop_valid <= traffic_on && fire(pct_enq) && (flood || !list_busy);
            rxdma_stats_drop       <= e;
          end
        end
      end
      // After counting the handshakes of the scrub request's cycle.
      if (scrub_seen) model_scrub(int'(scrub_seen_f));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register bus driver: drive and sample at the falling edge, one access at a time
  // ---------------------------------------------------------------------------------------
  int unsigned n_reads;
  longint      t_take;  // cycle of the last request's handshake and of its answer
  longint      t_resp;

  // A PF-region access: regs sets the region flag and gives FSEL (any function) as func.
  bit          req_pf = 1'b0;

  task automatic reg_acc(input bit wr, input int unsigned f, input logic [11:0] ofs,
                         input logic [31:0] wdata, output logic [31:0] rdata);
    int unsigned guard;
    @(negedge core_clk);
    regs_stats_req_valid = 1'b1;
    regs_stats_req       = '0;
    regs_stats_req.wr    = wr;
    regs_stats_req.func  = FUNC_W'(f);
    regs_stats_req.pf    = req_pf;
    regs_stats_req.addr  = ofs;
    regs_stats_req.wdata = wr ? wdata : '0;
    regs_stats_req.wstrb = wr ? 4'hF : 4'h0;
    guard                = 0;
    while (!regs_stats_req_ready) begin
      @(negedge core_clk);
      if (++guard > 5000) $fatal(1, "register request not taken");
    end
    t_take = cyc;
    @(negedge core_clk);
    regs_stats_req_valid = 1'b0;
    regs_stats_req       = ebt_reg_req_t'({$urandom(), $urandom(), $urandom()});
    guard                = 0;
    while (!stats_regs_rsp_valid) begin
      @(negedge core_clk);
      if (++guard > 5000) $fatal(1, "register request not answered");
    end
    if (stats_regs_rsp.err) $fatal(1, "stats answered an error at %h", ofs);
    rdata  = stats_regs_rsp.rdata;
    t_resp = cyc;
    if (!wr) n_reads++;
  endtask

  task automatic reg_wr(int unsigned f, logic [11:0] ofs, logic [31:0] d);
    logic [31:0] unused;
    reg_acc(1'b1, f, ofs, d, unused);
    if (unused !== '0) $fatal(1, "write answered rdata %h", unused);
  endtask

  task automatic reg_rd(input int unsigned f, input logic [11:0] ofs, output logic [31:0] d);
    reg_acc(1'b0, f, ofs, '0, d);
  endtask

  task automatic rd64(input int unsigned f, input logic [11:0] lo_ofs, output longint unsigned v);
    logic [31:0] lo;
    logic [31:0] hi;
    reg_rd(f, lo_ofs, lo);
    reg_rd(f, lo_ofs + 12'd4, hi);
    v = {hi, lo};
  endtask

  function automatic logic [11:0] q_ofs(int unsigned k);
    return REG_STATS_Q_TX_PKTS_LO + 12'(8 * k);
  endfunction
  function automatic logic [11:0] fn_ofs(int unsigned k);
    return REG_STATS_FN_TX_PKTS_LO + 12'(8 * k);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Readout of every counter
  // ---------------------------------------------------------------------------------------
  typedef enum int {
    CMP_EXACT,  // equal to the model
    CMP_BOUND   // at most the model (events may have been lost)
  } cmp_e;

  longint unsigned sum_fn    [NumWin];
  int unsigned     n_foreign;

  task automatic check(string what, longint unsigned got, longint unsigned exp, cmp_e mode);
    if ((mode == CMP_EXACT) ? (got != exp) : (got > exp))
      $fatal(
        1, "%s: read %0d, model %0d (%s)", what, got, exp, (mode == CMP_EXACT) ? "exact" : "bound"
      );
  endtask

  task automatic read_all(cmp_e mode, bit zero);
    longint unsigned        v;
    logic            [31:0] d;
    foreach (sum_fn[k]) sum_fn[k] = 0;
    for (int f = 0; f < NumFunc; f++) begin
      // Queue window: every queue the function could own, one past it and the last number.
      for (int q = 0; q <= Region + 1; q++) begin
        int unsigned qsel;
        int unsigned tq;
        int unsigned rq;
        qsel = (q == Region + 1) ? 1023 : q;
        reg_wr(f, REG_STATS_QSEL, 32'(qsel) | 32'hFFFF_F000);  // bits above the field ignored
        if (q == 0 || q == Region + 1) begin
          reg_rd(f, REG_STATS_QSEL, d);
          if (d !== 32'(qsel)) $fatal(1, "QSEL of %0d reads %h, wrote %0d", f, d, qsel);
        end
        tq = f * Region + qsel;
        rq = f * Region + qsel;
        for (int k = 0; k < NumWin; k++) begin
          longint unsigned e;
          bit              own;
          own = (k < 3) ? (qsel < txq_cnt[f]) : (qsel < rxq_cnt[f]);
          e   = (own && !zero) ? model_q(tq, rq, k) : 0;
          if (!own) n_foreign++;
          // A write to a read-only counter word changes nothing.
          if ($urandom_range(15) == 0) reg_wr(f, q_ofs(k), $urandom());
          rd64(f, q_ofs(k), v);
          check($sformatf("func %0d queue %0d counter %0d", f, qsel, k), v, e,
                own ? mode : CMP_EXACT);
        end
      end
      for (int k = 0; k < NumWin; k++) begin
        rd64(f, fn_ofs(k), v);
        check($sformatf("func %0d counter %0d", f, k), v, zero ? 0 : m_fn[f][k], mode);
        sum_fn[k] += v;
      end
    end
    // Port counters and STATS_LOST: PF only.
    for (int p = 0; p < 2; p++) begin
      rd64(0, REG_STATS_PORT_DROPS_LO + 12'(8 * p), v);
      check($sformatf("port %0d drops", p), v, (p < NumPorts && !zero) ? m_port[p] : 0, CMP_EXACT);
      rd64(NumFunc - 1, REG_STATS_PORT_DROPS_LO + 12'(8 * p), v);
      check("port drops on a function page", v, 0, CMP_EXACT);
      // PF region: FSEL is any function; the counter is the PF's all the same.
      req_pf = 1'b1;
      rd64($urandom_range(NumFunc - 1), REG_STATS_PORT_NODEST_LO + 12'(8 * p), v);
      req_pf = 1'b0;
      check($sformatf("port %0d no-destination drops", p), v,
            (p < NumPorts && !zero) ? m_nodest[p] : 0, CMP_EXACT);
    end
    reg_rd(NumFunc - 1, REG_STATS_LOST, d);
    if (d !== '0) $fatal(1, "STATS_LOST on a function page reads %0d", d);
    // Unused offsets read zero.
    reg_rd(1, 12'h40C, d);
    if (d !== '0) $fatal(1, "unused offset reads %h", d);
    reg_rd(1, 12'h7FC, d);
    if (d !== '0) $fatal(1, "unused offset reads %h", d);
  endtask

  // High halves are latched per function: two functions' reads interleaved.
  task automatic check_latches();
    logic [31:0] lo_a;
    logic [31:0] lo_b;
    logic [31:0] hi_a;
    logic [31:0] hi_b;
    int unsigned fa;
    int unsigned fb;
    fa = hot_tf;
    fb = (hot_tf + 1) % NumFunc;
    reg_rd(fa, fn_ofs(1), lo_a);
    reg_rd(fb, fn_ofs(1), lo_b);
    reg_rd(fa, fn_ofs(1) + 12'd4, hi_a);
    reg_rd(fb, fn_ofs(1) + 12'd4, hi_b);
    if ({hi_a, lo_a} != m_fn[fa][1] || {hi_b, lo_b} != m_fn[fb][1])
      $fatal(
        1,
        "interleaved 64-bit reads: %h%h / %h%h, model %h / %h",
        hi_a,
        lo_a,
        hi_b,
        lo_b,
        m_fn[fa][1],
        m_fn[fb][1]
      );
    if (m_fn[fa][1] < 64'h1_0000_0000) $fatal(1, "flood did not carry into bit 32");
  endtask

  // Reads while traffic runs: never above the model, never below an earlier read.
  task automatic reads_in_flight(int unsigned n);
    longint unsigned last[int];
    for (int i = 0; i < n; i++) begin
      int unsigned     f;
      int unsigned     k;
      longint unsigned v;
      longint unsigned bound;
      f = $urandom_range(3) == 0 ? hot_tf : $urandom_range(NumFunc - 1);
      k = $urandom_range(NumWin - 1);
      rd64(f, fn_ofs(k), v);
      bound = m_fn[f][k];
      if (v > bound) $fatal(1, "in flight: func %0d counter %0d reads %0d > %0d", f, k, v, bound);
      if (last.exists(f * 8 + k) && v < last[f*8+k])
        $fatal(1, "in flight: func %0d counter %0d went back", f, k);
      last[f*8+k] = v;
    end
  endtask

  // Answer latency on an idle unit, handshake to answer, against the unit page's figures.
  task automatic measure_latency();
    logic   [31:0] d;
    longint        lat_flop;
    longint        lat_cnt;
    longint        lat_drop;
    reg_rd(1, REG_STATS_QSEL, d);
    lat_flop = t_resp - t_take;
    reg_rd(1, fn_ofs(0), d);
    lat_cnt = t_resp - t_take;
    reg_rd(1, fn_ofs(5), d);
    lat_drop = t_resp - t_take;
    $display("register read latency: flop %0d, counter %0d, RX drops %0d cycles", lat_flop,
             lat_cnt, lat_drop);
    if (lat_flop > 2 || lat_cnt > 7 || lat_drop > 7 + 5 * NumPorts)
      $fatal(1, "register read slower than specified");
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    flood      = 1'b0;
    repeat (200) @(posedge core_clk);
  endtask

  task automatic set_rates(int unsigned meta, int unsigned txc, int unsigned rxc, int unsigned adm,
                           int unsigned enq, int unsigned port, int unsigned ready,
                           int unsigned hot);
    pct_meta  = meta;
    pct_txc   = txc;
    pct_rxc   = rxc;
    pct_adm   = adm;
    pct_enq   = enq;
    pct_port  = port;
    pct_ready = ready;
    pct_hot   = hot;
  endtask

  task automatic pick_hot();
    do hot_tf = $urandom_range(NumFunc - 1); while (txq_cnt[hot_tf] == 0);
    do hot_rf = $urandom_range(NumFunc - 1); while (rxq_cnt[hot_rf] == 0);
    hot_tq = hot_tf * Region + $urandom_range(txq_cnt[hot_tf] - 1);
    hot_rq = hot_rf * Region + $urandom_range(rxq_cnt[hot_rf] - 1);
  endtask

  function automatic bit sweeping();
    for (int i = 0; i < NumPipes; i++) begin
      if (u_dut.pipe_busy[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_sweep();
    int unsigned guard;
    guard = 0;
    while (sweeping()) begin
      @(posedge core_clk);
      if (++guard > 5000) $fatal(1, "reset sweep did not end");
    end
  endtask

  // Function-level reset scrub of function f (the model clears the function's counters and
  // the rows of its queues from the request's cycle on); exactly one acknowledgement follows
  // within the walk's bound of four cycles per row plus the pipeline.
  task automatic scrub(int unsigned f);
    int unsigned t0;
    int unsigned n_done;
    @(negedge core_clk);
    fm_all_flr_scrub_valid = 1'b1;
    fm_all_flr_scrub_func  = FUNC_W'(f);
    @(negedge core_clk);
    fm_all_flr_scrub_valid = 1'b0;
    t0                     = 0;
    n_done                 = 0;
    while (t0 < 4 * NumRxq + 100) begin
      @(posedge core_clk);
      if (stats_fm_scrub_done) n_done++;
      t0++;
    end
    if (n_done != 1) $fatal(1, "scrub of function %0d: %0d acknowledgements", f, n_done);
  endtask

  // Hot key on function 0's last queue (RX; TX too when tx is set): the walk reaches that
  // row last, so events of the new generation land on it before the walk clears it.
  task automatic hot_scrubbed(bit tx);
    if (tx) begin
      hot_tf = 0;
      hot_tq = Region - 1;
    end
    hot_rf = 0;
    hot_rq = Region - 1;
  endtask

  // The walk under traffic must not take the slots of every source: record that sources were
  // served while it ran.
  task automatic scrub_watch();
    int unsigned n;
    n = 0;
    repeat (4 * NumRxq + 100) begin
      @(posedge core_clk);
      if (u_dut.u_txp.sc_active && u_dut.u_txp.arb_valid) n++;
    end
    if (n == 0) $fatal(1, "no event counted during the scrub walk");
  endtask

  // A drop event of function f's RX queue q (absolute), cause QUEUE_OFF.
  function automatic ebt_rxbuf_drop_t drop_of(int unsigned f, int unsigned q);
    ebt_rxbuf_drop_t d;
    d       = '0;
    d.func  = FUNC_W'(f);
    d.qid   = QID_W'(q);
    d.cause = RXB_DROP_QUEUE_OFF;
    return d;
  endfunction

  // A stale accumulator while its FIFO stays full (the unit page, sections "Function-level
  // reset scrub" and "Source buffer"). The RX_DROP q pipeline's three sources are valid in
  // every cycle, each with one key of another function (fa, fb), so their FIFOs fill (three
  // events a cycle for one slot) and stay full; repeated events of one key merge in the
  // accumulator and none is lost. Then the enqueue source switches to function 0's last RX
  // queue: its first events may find the accumulator holding fa's and be lost (counted),
  // until a pop pushes fa's accumulator and function 0's event takes its place; later ones
  // merge. Function 0 is then scrubbed with its event in that accumulator and the FIFO still
  // full of fa's events ahead of it. The enqueue source goes on with function 0's key
  // through the scrub: the accumulator's old event is dropped and the first new event takes
  // its place, so no event after the request is lost (STATS_LOST as read before the
  // request) and function 0's counters are exactly the events after the request.
  task automatic stale_acc_case();
    int unsigned fa;
    int unsigned fb;
    logic [31:0] lost0;
    logic [31:0] lost1;
    fa = 0;
    fb = 0;
    for (int f = NumFunc - 1; f > 0; f--) begin
      if (rxq_cnt[f] == 0) continue;
      if (fa == 0) fa = f;
      else if (fb == 0) fb = f;
    end
    if (fa == 0 || fb == 0 || rxq_cnt[0] == 0) $fatal(1, "stale accumulator case: no functions");
    dir_drop[0] = drop_of(fa, fa * Region);
    dir_drop[1] = drop_of(fb, fb * Region);
    dir_drop[2] = drop_of(fb, fb * Region + rxq_cnt[fb] - 1);
    foreach (dir_valid[i]) dir_valid[i] = 1'b1;
    dir_on = 1'b1;
    repeat (100) @(posedge core_clk);
    dir_drop[0] = drop_of(0, Region - 1);
    repeat (12) @(posedge core_clk);
    reg_rd(0, REG_STATS_LOST, lost0);
    scrub(0);
    repeat (300) @(posedge core_clk);
    @(negedge core_clk);
    dir_on = 1'b0;
    foreach (dir_valid[i]) dir_valid[i] = 1'b0;
    drain();
    reg_rd(0, REG_STATS_LOST, lost1);
    $display("stale accumulator case: %0d events lost before the scrub request, %0d after it",
             lost0, lost1 - lost0);
    if (lost1 != lost0)
      $fatal(
        1,
        "stale accumulator case: %0d events lost after the scrub request (STATS_LOST %0d, %0d %s",
        lost1 - lost0,
        lost1,
        lost0,
        "before the request)"
      );
    read_all(CMP_EXACT, 1'b0);
    $display("stale accumulator case readout passed");
  endtask

  // The function table's RX queue count of function f (the model's rxq_cnt is left as it is).
  function automatic void set_rxq_count(int unsigned f, int unsigned n);
    fm_all_func_cfg[f].rxq_count = (QID_W + 1)'(n);
  endfunction

  // Rows no function owned: every function takes its whole region of RX queues (the unit
  // page: a counter belongs to the absolute queue and moves with it), and every counter is
  // read exactly, so a drop event counted on a row outside its function's range shows, on
  // another function's row or on one of nobody's. Then the earlier ranges come back.
  task automatic range_grow_case();
    int unsigned cnt_was[NumFunc];
    if (n_oor == 0) $fatal(1, "no drop event outside its function's RX range was sent");
    // Queue numbers past the configuration's queues (Single-25G Compact; on Dual-100G Server
    // every queue number is a queue): the last function's RX range is made to reach two
    // numbers past the last queue, and enqueue and flush drops of those two numbers (as
    // rxbuf sends for a base plus RX_DEFQ past the end) come in every cycle for a while. They
    // count for the function only, never on the rows their low bits would name.
    if (NumRxq < (1 << QID_W)) begin
      set_rxq_count(NumFunc - 1, NumRxq + 2 - (NumFunc - 1) * Region);
      dir_drop[0] = drop_of(NumFunc - 1, NumRxq);
      dir_drop[1] = drop_of(NumFunc - 1, NumRxq + 1);
      dir_valid   = '{1'b1, 1'b1, 1'b0};
      dir_on      = 1'b1;
      repeat (40) @(posedge core_clk);
      @(negedge core_clk);
      dir_on = 1'b0;
      foreach (dir_valid[i]) dir_valid[i] = 1'b0;
      drain();
      set_rxq_count(NumFunc - 1, rxq_cnt[NumFunc-1]);
    end
    for (int f = 0; f < NumFunc; f++) begin
      cnt_was[f] = rxq_cnt[f];
      rxq_cnt[f] = Region;
      set_rxq_count(f, Region);
    end
    read_all(CMP_EXACT, 1'b0);
    for (int f = 0; f < NumFunc; f++) begin
      rxq_cnt[f] = cnt_was[f];
      set_rxq_count(f, cnt_was[f]);
    end
    $display("range readout passed: %0d drop events outside their function's RX range", n_oor);
  endtask

  // ---------------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------------
  initial begin
    int unsigned            seed;
    logic            [31:0] d;
    longint unsigned        lost_sum;
    longint unsigned        short_sum;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    regs_stats_req_valid = 1'b0;
    regs_stats_req       = '0;
    traffic_on           = 1'b0;
    flood                = 1'b0;
    n_reads              = 0;
    n_foreign            = 0;
    n_oor                = 0;
    oor_state            = 32'h9E37_79B9 ^ seed;
    setup_funcs();
    model_clear();
    set_rates(0, 0, 0, 0, 0, 0, 100, 0);
    pick_hot();
    repeat (5) @(posedge core_clk);
    core_rst_n = 1'b1;

    // Events during the reset sweep: a short same-key burst from every source is held in
    // the source buffers and counted after the sweep.
    traffic_on = 1'b1;
    flood      = 1'b1;
    repeat (4) @(posedge core_clk);
    if (!sweeping()) $fatal(1, "events were not sent during the reset sweep");
    traffic_on = 1'b0;
    flood      = 1'b0;
    wait_sweep();

    // Random traffic with a hot key, reads in flight: TX at the line rate of 64-byte frames
    // (one packet per 3.4 cycles per port), RX completions up to one per cycle, admission drops
    // at rxbuf's decision rate (one per two cycles per port), enqueue and flush drops sharing
    // one list operation per cycle.
    set_rates((NumPorts > 1) ? 35 : 80, (NumPorts > 1) ? 35 : 80, 80, 50, 25, 30, 85, 30);
    traffic_on = 1'b1;
    reads_in_flight(300);
    repeat (10000) @(posedge core_clk);
    pick_hot();
    reads_in_flight(300);
    // Drops on every source every cycle (random keys), no register reads meanwhile.
    set_rates((NumPorts > 1) ? 35 : 80, (NumPorts > 1) ? 35 : 80, 100, 100, 35, 30, 85, 30);
    repeat (8000) @(posedge core_clk);
    drain();
    // Same-counter flood from every source at once, every cycle, above the pipelines' rate,
    // with register reads in flight.
    pick_hot();
    traffic_on = 1'b1;
    flood      = 1'b1;
    reads_in_flight(200);
    repeat (20000) @(posedge core_clk);
    drain();

    reg_rd(0, REG_STATS_LOST, d);
    if (d !== '0) $fatal(1, "%0d events lost below the sustained rate", d);
    check_latches();
    measure_latency();
    read_all(CMP_EXACT, 1'b0);
    $display("exact readout passed: events %0d %0d %0d %0d, port drops %0d, reads %0d", m_ev[0],
             m_ev[1], m_ev[2], m_ev[3], m_port[0], n_reads);

    // Function-level reset scrubs: a function with whole ranges, one without TX queues, the
    // last one after losing its TX queues; then exactly their counters read zero.
    scrub(0);
    scrub(1);
    // The last function loses its TX queues just before its reset: its TX function counters
    // still hold traffic and must be cleared without a queue row.
    txq_cnt[NumFunc-1]                   = 0;
    fm_all_func_cfg[NumFunc-1].txq_count = '0;
    scrub(NumFunc - 1);
    read_all(CMP_EXACT, 1'b0);
    $display("scrub readout passed");
    // Traffic counts again after a scrub.
    set_rates(30, 30, 30, 30, 20, 10, 85, 30);
    traffic_on = 1'b1;
    repeat (3000) @(posedge core_clk);
    drain();
    read_all(CMP_EXACT, 1'b0);
    // A scrub under the random-traffic rates, the RX hot key on the scrubbed function (the TX
    // hot key elsewhere keeps other functions' TX events buffered): the walk ends, TX sources
    // are served during it, no event is lost, and every counter is exact (the function's
    // events buffered at the request discarded, later ones counted).
    set_rates((NumPorts > 1) ? 35 : 80, (NumPorts > 1) ? 35 : 80, 80, 50, 25, 30, 85, 30);
    pick_hot();
    hot_scrubbed(1'b0);
    traffic_on = 1'b1;
    repeat (200) @(posedge core_clk);
    fork
      scrub(0);
      scrub_watch();
    join
    drain();
    reg_rd(0, REG_STATS_LOST, d);
    if (d !== '0) $fatal(1, "%0d events lost during a scrub under traffic", d);
    read_all(CMP_EXACT, 1'b0);
    $display("scrub under traffic readout passed");
    // A scrub under a flood of the scrubbed function: every source's accumulator and FIFO
    // hold its events when the request comes, accumulators merge across it, and the walk
    // yields three slots in four (sources are served during it); every counter is exact
    // after the walk.
    hot_scrubbed(1'b1);
    traffic_on = 1'b1;
    flood      = 1'b1;
    repeat (200) @(posedge core_clk);
    fork
      scrub(0);
      scrub_watch();
    join
    repeat (200) @(posedge core_clk);
    drain();
    reg_rd(0, REG_STATS_LOST, d);
    if (d !== '0) $fatal(1, "%0d events lost during a scrub under a flood", d);
    read_all(CMP_EXACT, 1'b0);
    $display("scrub under a flood readout passed");
    stale_acc_case();
    range_grow_case();

    // Reset under traffic: every counter reads zero after the sweep.
    traffic_on = 1'b1;
    repeat (500) @(posedge core_clk);
    @(negedge core_clk);
    core_rst_n = 1'b0;
    traffic_on = 1'b0;
    repeat (3) @(posedge core_clk);
    model_clear();
    @(negedge core_clk);
    core_rst_n = 1'b1;
    wait_sweep();
    reg_rd(0, REG_STATS_QSEL, d);
    if (d !== '0) $fatal(1, "QSEL not reset");
    read_all(CMP_EXACT, 1'b1);

    // Overload with random keys: events may be lost, each one counted in STATS_LOST.
    set_rates(100, 100, 100, 100, 100, 100, 100, 0);
    traffic_on = 1'b1;
    repeat (5000) @(posedge core_clk);
    drain();
    read_all(CMP_BOUND, 1'b0);
    reg_rd(0, REG_STATS_LOST, d);
    lost_sum = 64'(d);
    short_sum  = (m_ev[0] - sum_fn[0]) + (m_ev[1] - sum_fn[2]) + (m_ev[2] - sum_fn[3]) +
                 (m_ev[3] - sum_fn[5]);
    if (short_sum != lost_sum)
      $fatal(
        1, "overload: %0d events missing from the counters, STATS_LOST %0d", short_sum, lost_sum
      );
    if (lost_sum == 0) $fatal(1, "overload phase lost nothing: the overflow path was not tested");
    $display("overload passed: %0d events lost and counted", lost_sum);
    if (n_foreign == 0) $fatal(1, "no foreign queue was read");
    $display("TEST PASSED");
    $finish;
  end

endmodule
