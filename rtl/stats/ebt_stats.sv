// ebt_stats: packet, byte, drop and error counters per queue, per function and per port.
// Function: observes the channels of each counted event (never drives their ready) and
//           counts in 64-bit wrapping counters: per TX queue and function TX packets and bytes
//           (txdma meta; flush and refused large sends excluded) and TX errors (txoff
//           completions not OK); per RX queue and function RX packets, bytes and errors (rxdma
//           completions without no_buf) and RX drops (rxbuf drops other than NO_DEST, rxdma
//           drops; on the queue only when it is in the function's RX range); per port RX FIFO
//           drops and NO_DEST drops. Counter pipelines (ebt_stats_pipe) hold queue and
//           function counters in RAM: TX packets, TX errors, RX completions, RX drops in
//           NumPorts + 1 parts that a read sums; port counters and the lost-event count are
//           flops. Register target "stats" (ebt_stats_regs). A function-level reset scrub
//           clears the function's and its queues' counters (each pipeline walks its rows, at
//           least one per four cycles), then pulses stats_fm_scrub_done; its request toggles
//           the function's generation: every event still buffered from before it is dropped.
// Latency:  event to counter RAM 6 cycles on an idle pipeline (observe register, buffer,
//           arbiter, read, add, write), 7 for an RX drop (its range stage); register reads
//           as in ebt_stats_regs.
// Handshakes: events are sampled on valid && ready (valid for no-ready channels and port
//           pulses); register bus as in the interface specification. Counting waits for the
//           reset sweep of the counter RAMs (Cfg.num_rxq cycles); events wait in the buffers.
module ebt_stats
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
  import ebt_stats_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumFunc  = Cfg.num_func,
  localparam int unsigned           NumDrop  = NumPorts + 2
) (
  input  logic                         core_clk,
  input  logic                         core_rst_n,
  // register target (regs)
  input  logic                         regs_stats_req_valid,
  output logic                         regs_stats_req_ready,
  input  ebt_reg_req_t                 regs_stats_req,
  output logic                         stats_regs_rsp_valid,
  output ebt_reg_rsp_t                 stats_regs_rsp,
  // function table and function-level reset scrub (fm)
  input  ebt_func_cfg_t                fm_all_func_cfg       [ NumFunc],
  input  logic                         fm_all_flr_scrub_valid,
  input  logic            [FUNC_W-1:0] fm_all_flr_scrub_func,
  output logic                         stats_fm_scrub_done,
  // TX job meta (txdma -> txoff), observed
  input  logic                         txdma_txoff_meta_valid[NumPorts],
  input  logic                         txdma_txoff_meta_ready[NumPorts],
  input  ebt_tx_meta_t                 txdma_txoff_meta      [NumPorts],
  // TX completion requests (txoff -> cmpl), observed
  input  logic                         txoff_cmpl_req_valid  [NumPorts],
  input  logic                         txoff_cmpl_req_ready  [NumPorts],
  input  ebt_cmpl_req_t                txoff_cmpl_req        [NumPorts],
  // RX completion requests (rxdma -> cmpl), observed
  input  logic                         rxdma_cmpl_req_valid,
  input  logic                         rxdma_cmpl_req_ready,
  input  ebt_cmpl_req_t                rxdma_cmpl_req,
  // RX drop events (rxbuf): [p] admission at port p, [NumPorts] enqueue, [NumPorts+1] flush
  input  logic                         rxbuf_stats_drop_valid[ NumDrop],
  input  ebt_rxbuf_drop_t              rxbuf_stats_drop      [ NumDrop],
  // RX drop events (rxdma): frames taken from rxbuf that get no ordinary completion
  input  logic                         rxdma_stats_drop_valid,
  input  ebt_rxbuf_drop_t              rxdma_stats_drop,
  // generation of the frame's function when rxdma took it (from stats_rxdma_func_gen)
  input  logic                         rxdma_stats_drop_gen,
  // current generation of every function, sampled by rxdma for each frame it takes
  output logic                         stats_rxdma_func_gen  [ NumFunc],
  // RX FIFO drops (port), one core-clock pulse per frame
  input  logic                         port_stats_rx_drop    [NumPorts]
);

  localparam int unsigned WordW = MAX_CNTS * CNT_W;
  // Drop sources: rxbuf's NumDrop, then rxdma's.
  localparam int unsigned NumDropSrc = NumDrop + 1;
  localparam int unsigned NumLostSrc = 2 * NumPorts + 1 + NumDropSrc;
  localparam int unsigned NumPipes = num_pipes(Cfg.num_ports);
  localparam int unsigned FIdxW = ebt_cfg_pkg::idx_w(NumFunc);

  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_stats: inconsistent configuration");
  end
  if (NumPipes > (1 << PIPE_W)) begin : g_bad_pipes
    $error("ebt_stats: more counter pipelines than the pipeline index can name");
  end
  if (NumPorts > 2) begin : g_bad_ports
    $error("ebt_stats: the register map has port counters for two ports");
  end

  // ---------------------------------------------------------------------------------------
  // Function generations: a scrub request toggles its function's bit. An event takes the
  // bit of its function in its handshake cycle, so an event of the scrub request's cycle or
  // earlier carries the old generation and is discarded wherever it is still buffered.
  // ---------------------------------------------------------------------------------------
  logic [NumFunc-1:0] func_gen;

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      stats_rxdma_func_gen[f] = func_gen[f];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      func_gen <= '0;
    end else if (fm_all_flr_scrub_valid) begin
      func_gen[fm_all_flr_scrub_func[FIdxW-1:0]] <= !func_gen[fm_all_flr_scrub_func[FIdxW-1:0]];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Event observation: every event is registered once (s0 of its source) and decoded
  // ---------------------------------------------------------------------------------------
  // TX packets: txdma meta handshakes without flush.
  logic                                   txp_valid[NumPorts];
  ebt_stats_key_t                         txp_key  [NumPorts];
  logic           [TX_PKT_CNTS*INC_W-1:0] txp_inc  [NumPorts];
  // TX errors: txoff completion requests with a status other than OK.
  logic                                   txe_valid[NumPorts];
  ebt_stats_key_t                         txe_key  [NumPorts];
  logic           [TX_ERR_CNTS*INC_W-1:0] txe_inc  [NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_tx
    ebt_tx_cmpl_t tx_cmpl;
    assign tx_cmpl = ebt_tx_cmpl_t'(txoff_cmpl_req[p].entry);
    // Only the status of a TX completion is counted.
    logic unused_cmpl;
    assign unused_cmpl = ^tx_cmpl;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        txp_valid[p] <= 1'b0;
        txe_valid[p] <= 1'b0;
      end else begin
        // One packet per meta: a whole packet or one segment of a large send (len is the
        // segment's bytes before VLAN insertion, header included). A flushed job and a
        // refused large send (tso_bad) carry no data and are not transmitted.
        txp_valid[p] <= txdma_txoff_meta_valid[p] && txdma_txoff_meta_ready[p] &&
                        !txdma_txoff_meta[p].flush && !txdma_txoff_meta[p].tso_bad;
        txe_valid[p] <= txoff_cmpl_req_valid[p] && txoff_cmpl_req_ready[p] &&
                        (tx_cmpl.status != TXS_OK);
      end
    end

    always_ff @(posedge core_clk) begin
      if (txdma_txoff_meta_valid[p] && txdma_txoff_meta_ready[p]) begin
        txp_key[p] <= '{
          qen: 1'b1,
          qid: txdma_txoff_meta[p].qid,
          func: txdma_txoff_meta[p].func,
          gen: func_gen[txdma_txoff_meta[p].func[FIdxW-1:0]]
        };
        txp_inc[p] <= {INC_W'(txdma_txoff_meta[p].len), INC_W'(1)};
      end
      if (txoff_cmpl_req_valid[p] && txoff_cmpl_req_ready[p]) begin
        txe_key[p] <= '{
          qen: 1'b1,
          qid: txoff_cmpl_req[p].qid,
          func: txoff_cmpl_req[p].func,
          gen: func_gen[txoff_cmpl_req[p].func[FIdxW-1:0]]
        };
        txe_inc[p] <= INC_W'(1);
      end
    end
  end

  // RX packets, bytes and errors: rxdma completion requests.
  logic                                   rxp_valid[1];
  ebt_stats_key_t                         rxp_key  [1];
  logic           [RX_PKT_CNTS*INC_W-1:0] rxp_inc  [1];
  ebt_rx_cmpl_t                           rx_cmpl;
  logic                                   rx_err;

  assign rx_cmpl = ebt_rx_cmpl_t'(rxdma_cmpl_req.entry);
  // Fragment is a property of the frame, not an error; vlan and the good flags neither.
  assign rx_err  = rx_cmpl.flags.ip_bad || rx_cmpl.flags.l4_bad || rx_cmpl.flags.runt ||
                   rx_cmpl.flags.fcs_err || rx_cmpl.flags.bad_len || rx_cmpl.flags.oversize ||
                   rx_cmpl.flags.dma_err;

  // A no-buffer completion reports a dropped frame: rxdma's drop event counts it.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rxp_valid[0] <= 1'b0;
    end else begin
      rxp_valid[0] <= rxdma_cmpl_req_valid && rxdma_cmpl_req_ready && !rx_cmpl.flags.no_buf;
    end
  end

  always_ff @(posedge core_clk) begin
    if (rxdma_cmpl_req_valid && rxdma_cmpl_req_ready) begin
      rxp_key[0] <= '{
        qen: 1'b1,
        qid: rxdma_cmpl_req.qid,
        func: rxdma_cmpl_req.func,
        gen: func_gen[rxdma_cmpl_req.func[FIdxW-1:0]]
      };
      rxp_inc[0] <= {INC_W'(rx_err), INC_W'(rx_cmpl.length), INC_W'(1)};
    end
  end

  // RX drops: rxbuf drop events, then rxdma's, in two registered stages. The observe stage
  // (s0) takes the event; a replica has no queue and counts for the function only, and a
  // frame with no destination counts for its port only (below), never as a drop of a
  // function. The range stage (s1) looks up the event's function in the function table
  // (flops in fm) and keeps the queue only when it lies in the function's RX range: a
  // replica whose RX_DEFQ is outside the range (QUEUE_OFF, or FUNC_OFF while its function is
  // in reset), or a frame whose queue the PF has given to another function, names a queue of
  // another function or of none, and must not move that queue's counter. The range stage also
  // discards an event whose handshake was in its function's scrub request cycle (its
  // generation is already old there).
  logic                                     rxd_valid_s0 [NumDropSrc];
  ebt_stats_key_t                           rxd_key_s0   [NumDropSrc];
  logic                                     rxd_valid_s1 [NumDropSrc];
  ebt_stats_key_t                           rxd_key_s1   [NumDropSrc];
  logic            [RX_DROP_CNTS*INC_W-1:0] rxd_inc      [NumDropSrc];
  logic                                     drop_in_valid[NumDropSrc];
  ebt_rxbuf_drop_t                          drop_in      [NumDropSrc];
  logic                                     nodest_in    [  NumPorts];

  always_comb begin
    for (int d = 0; d < NumDrop; d++) begin
      drop_in_valid[d] = rxbuf_stats_drop_valid[d];
      drop_in[d]       = rxbuf_stats_drop[d];
    end
    drop_in_valid[NumDrop] = rxdma_stats_drop_valid;
    drop_in[NumDrop]       = rxdma_stats_drop;
    // NO_DEST comes only from admission (source p is port p).
    for (int p = 0; p < NumPorts; p++) begin
      nodest_in[p] = rxbuf_stats_drop_valid[p] && (rxbuf_stats_drop[p].cause == RXB_DROP_NO_DEST);
    end
  end

  for (genvar d = 0; d < NumDropSrc; d++) begin : g_drop
    logic                      drop_qen;
    logic                      drop_func;
    logic                      drop_old;
    ebt_func_cfg_t             range_cfg_s0;
    logic          [QID_W-1:0] range_rel_s0;
    logic                      range_in_s0;
    logic                      range_stale_s0;
    assign drop_qen  = (drop_in[d].cause != RXB_DROP_REPLICA);
    assign drop_func = (drop_in[d].cause != RXB_DROP_NO_DEST);
    // An rxdma drop of a frame taken before its function's scrub request belongs to the old
    // incarnation (it can retire after the scrub, behind other functions' writes): it is
    // discarded on entry, like every old event.
    if (d == NumDrop) begin : g_dma
      assign drop_old = (rxdma_stats_drop_gen != func_gen[drop_in[d].func[FIdxW-1:0]]);
    end else begin : g_buf
      assign drop_old = 1'b0;
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        rxd_valid_s0[d] <= 1'b0;
      end else begin
        rxd_valid_s0[d] <= drop_in_valid[d] && drop_func && !drop_old;
      end
    end

    always_ff @(posedge core_clk) begin
      if (drop_in_valid[d]) begin
        rxd_key_s0[d] <= '{
          qen: drop_qen,
          qid: drop_qen ? drop_in[d].qid : '0,
          func: drop_in[d].func,
          gen: func_gen[drop_in[d].func[FIdxW-1:0]]
        };
      end
    end

    // Range stage, from flops only: the queue's distance above the function's first RX queue
    // (modulo the queue numbers, as the register window translates STATS_QSEL) must be below
    // its queue count, and the queue one the configuration has (a larger number would alias
    // a row of a smaller bank). The table is read one cycle after the event's handshake.
    assign range_cfg_s0 = fm_all_func_cfg[rxd_key_s0[d].func[FIdxW-1:0]];
    assign range_rel_s0 = rxd_key_s0[d].qid - range_cfg_s0.rxq_base;
    assign range_in_s0    = ({1'b0, range_rel_s0} < range_cfg_s0.rxq_count) &&
                            ({1'b0, rxd_key_s0[d].qid} < (QID_W + 1)'(Cfg.num_rxq));
    assign range_stale_s0 = (rxd_key_s0[d].gen != func_gen[rxd_key_s0[d].func[FIdxW-1:0]]);

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        rxd_valid_s1[d] <= 1'b0;
      end else begin
        rxd_valid_s1[d] <= rxd_valid_s0[d] && !range_stale_s0;
      end
    end

    always_ff @(posedge core_clk) begin
      if (rxd_valid_s0[d]) begin
        rxd_key_s1[d] <= '{
          qen: rxd_key_s0[d].qen && range_in_s0,
          qid: range_in_s0 ? rxd_key_s0[d].qid : '0,
          func: rxd_key_s0[d].func,
          gen: rxd_key_s0[d].gen
        };
      end
    end

    // Every drop counts one.
    assign rxd_inc[d] = INC_W'(1);

    // The rest of the function's entry is not needed here.
    logic unused_cfg;
    assign unused_cfg = ^range_cfg_s0;
  end

  // ---------------------------------------------------------------------------------------
  // Counter pipelines
  // ---------------------------------------------------------------------------------------
  logic                         pipe_rd_valid   [  NumPipes];
  logic                         pipe_rd_ready   [  NumPipes];
  logic [            QID_W-1:0] pipe_rd_qid;
  logic [           FUNC_W-1:0] pipe_rd_func;
  logic                         pipe_rsp_valid  [  NumPipes];
  logic [            WordW-1:0] pipe_rsp_q      [  NumPipes];
  logic [            WordW-1:0] pipe_rsp_f      [  NumPipes];
  logic                         pipe_busy       [  NumPipes];
  logic [TX_PKT_CNTS*CNT_W-1:0] txp_rsp_q;
  logic [TX_PKT_CNTS*CNT_W-1:0] txp_rsp_f;
  logic [TX_ERR_CNTS*CNT_W-1:0] txe_rsp_q;
  logic [TX_ERR_CNTS*CNT_W-1:0] txe_rsp_f;
  logic [RX_PKT_CNTS*CNT_W-1:0] rxp_rsp_q;
  logic [RX_PKT_CNTS*CNT_W-1:0] rxp_rsp_f;
  logic                         txp_lost        [  NumPorts];
  logic                         txe_lost        [  NumPorts];
  logic                         rxp_lost        [         1];
  logic                         rxd_lost        [NumDropSrc];
  // Function scrub: the pulse, then the function's ranges from the table one cycle later.
  logic                         sc_req_s0;
  logic [           FUNC_W-1:0] sc_func_s0;
  logic                         sc_valid_s1;
  logic [           FUNC_W-1:0] sc_func_s1;
  logic [            QID_W-1:0] sc_txq_base_s1;
  logic [              QID_W:0] sc_txq_count_s1;
  logic [            QID_W-1:0] sc_rxq_base_s1;
  logic [              QID_W:0] sc_rxq_count_s1;
  logic                         pipe_sc_done    [  NumPipes];
  logic [         NumPipes-1:0] sc_seen;
  logic [         NumPipes-1:0] sc_now;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sc_req_s0   <= 1'b0;
      sc_valid_s1 <= 1'b0;
    end else begin
      sc_req_s0   <= fm_all_flr_scrub_valid;
      sc_valid_s1 <= sc_req_s0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (fm_all_flr_scrub_valid) begin
      sc_func_s0 <= fm_all_flr_scrub_func;
    end
    if (sc_req_s0) begin
      sc_func_s1      <= sc_func_s0;
      sc_txq_base_s1  <= fm_all_func_cfg[sc_func_s0[ebt_cfg_pkg::idx_w(NumFunc)-1:0]].txq_base;
      sc_txq_count_s1 <= fm_all_func_cfg[sc_func_s0[ebt_cfg_pkg::idx_w(NumFunc)-1:0]].txq_count;
      sc_rxq_base_s1  <= fm_all_func_cfg[sc_func_s0[ebt_cfg_pkg::idx_w(NumFunc)-1:0]].rxq_base;
      sc_rxq_count_s1 <= fm_all_func_cfg[sc_func_s0[ebt_cfg_pkg::idx_w(NumFunc)-1:0]].rxq_count;
    end
  end

  // Every pipeline's walk ends once; the acknowledgement follows the last.
  always_comb begin
    for (int i = 0; i < NumPipes; i++) begin
      sc_now[i] = sc_seen[i] || pipe_sc_done[i];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sc_seen             <= '0;
      stats_fm_scrub_done <= 1'b0;
    end else begin
      stats_fm_scrub_done <= (sc_seen != '1) && (sc_now == '1);
      sc_seen             <= (sc_now == '1) ? '0 : sc_now;
    end
  end

  ebt_stats_pipe #(
    .NumSrc(NumPorts),
    .Cnts  (TX_PKT_CNTS),
    .NumQ  (Cfg.num_txq),
    .NumF  (NumFunc)
  ) u_txp (
    .clk         (core_clk),
    .rst_n       (core_rst_n),
    .func_gen    (func_gen),
    .ev_valid    (txp_valid),
    .ev_key      (txp_key),
    .ev_inc      (txp_inc),
    .src_lost    (txp_lost),
    .rd_req_valid(pipe_rd_valid[PIPE_TX_PKT]),
    .rd_req_ready(pipe_rd_ready[PIPE_TX_PKT]),
    .rd_req_qid  (pipe_rd_qid),
    .rd_req_func (pipe_rd_func),
    .rd_rsp_valid(pipe_rsp_valid[PIPE_TX_PKT]),
    .rd_rsp_q    (txp_rsp_q),
    .rd_rsp_f    (txp_rsp_f),
    .scrub_valid (sc_valid_s1),
    .scrub_func  (sc_func_s1),
    .scrub_base  (sc_txq_base_s1),
    .scrub_count (sc_txq_count_s1),
    .scrub_done  (pipe_sc_done[PIPE_TX_PKT]),
    .busy        (pipe_busy[PIPE_TX_PKT])
  );

  ebt_stats_pipe #(
    .NumSrc(NumPorts),
    .Cnts  (TX_ERR_CNTS),
    .NumQ  (Cfg.num_txq),
    .NumF  (NumFunc)
  ) u_txe (
    .clk         (core_clk),
    .rst_n       (core_rst_n),
    .func_gen    (func_gen),
    .ev_valid    (txe_valid),
    .ev_key      (txe_key),
    .ev_inc      (txe_inc),
    .src_lost    (txe_lost),
    .rd_req_valid(pipe_rd_valid[PIPE_TX_ERR]),
    .rd_req_ready(pipe_rd_ready[PIPE_TX_ERR]),
    .rd_req_qid  (pipe_rd_qid),
    .rd_req_func (pipe_rd_func),
    .rd_rsp_valid(pipe_rsp_valid[PIPE_TX_ERR]),
    .rd_rsp_q    (txe_rsp_q),
    .rd_rsp_f    (txe_rsp_f),
    .scrub_valid (sc_valid_s1),
    .scrub_func  (sc_func_s1),
    .scrub_base  (sc_txq_base_s1),
    .scrub_count (sc_txq_count_s1),
    .scrub_done  (pipe_sc_done[PIPE_TX_ERR]),
    .busy        (pipe_busy[PIPE_TX_ERR])
  );

  ebt_stats_pipe #(
    .NumSrc(1),
    .Cnts  (RX_PKT_CNTS),
    .NumQ  (Cfg.num_rxq),
    .NumF  (NumFunc)
  ) u_rxp (
    .clk         (core_clk),
    .rst_n       (core_rst_n),
    .func_gen    (func_gen),
    .ev_valid    (rxp_valid),
    .ev_key      (rxp_key),
    .ev_inc      (rxp_inc),
    .src_lost    (rxp_lost),
    .rd_req_valid(pipe_rd_valid[PIPE_RX_PKT]),
    .rd_req_ready(pipe_rd_ready[PIPE_RX_PKT]),
    .rd_req_qid  (pipe_rd_qid),
    .rd_req_func (pipe_rd_func),
    .rd_rsp_valid(pipe_rsp_valid[PIPE_RX_PKT]),
    .rd_rsp_q    (rxp_rsp_q),
    .rd_rsp_f    (rxp_rsp_f),
    .scrub_valid (sc_valid_s1),
    .scrub_func  (sc_func_s1),
    .scrub_base  (sc_rxq_base_s1),
    .scrub_count (sc_rxq_count_s1),
    .scrub_done  (pipe_sc_done[PIPE_RX_PKT]),
    .busy        (pipe_busy[PIPE_RX_PKT])
  );

  // RX drops: one part per port's admission (up to one drop per cycle each), one for the
  // enqueue engine and the flush (one list operation per cycle between them) and rxdma.
  for (genvar d = 0; d <= NumPorts; d++) begin : g_rxd
    localparam int unsigned NumSrcD = (d < NumPorts) ? 1 : 3;
    localparam int unsigned FirstD = d;
    logic                                    part_valid [NumSrcD];
    ebt_stats_key_t                          part_key   [NumSrcD];
    logic           [RX_DROP_CNTS*INC_W-1:0] part_inc   [NumSrcD];
    logic                                    part_lost  [NumSrcD];
    logic           [RX_DROP_CNTS*CNT_W-1:0] part_rsp_q;
    logic           [RX_DROP_CNTS*CNT_W-1:0] part_rsp_f;

    for (genvar k = 0; k < NumSrcD; k++) begin : g_src
      assign part_valid[k]      = rxd_valid_s1[FirstD+k];
      assign part_key[k]        = rxd_key_s1[FirstD+k];
      assign part_inc[k]        = rxd_inc[FirstD+k];
      assign rxd_lost[FirstD+k] = part_lost[k];
    end

    ebt_stats_pipe #(
      .NumSrc(NumSrcD),
      .Cnts  (RX_DROP_CNTS),
      .NumQ  (Cfg.num_rxq),
      .NumF  (NumFunc)
    ) u_rxd (
      .clk         (core_clk),
      .rst_n       (core_rst_n),
      .func_gen    (func_gen),
      .ev_valid    (part_valid),
      .ev_key      (part_key),
      .ev_inc      (part_inc),
      .src_lost    (part_lost),
      .rd_req_valid(pipe_rd_valid[PIPE_RX_DROP+d]),
      .rd_req_ready(pipe_rd_ready[PIPE_RX_DROP+d]),
      .rd_req_qid  (pipe_rd_qid),
      .rd_req_func (pipe_rd_func),
      .rd_rsp_valid(pipe_rsp_valid[PIPE_RX_DROP+d]),
      .rd_rsp_q    (part_rsp_q),
      .rd_rsp_f    (part_rsp_f),
      .scrub_valid (sc_valid_s1),
      .scrub_func  (sc_func_s1),
      .scrub_base  (sc_rxq_base_s1),
      .scrub_count (sc_rxq_count_s1),
      .scrub_done  (pipe_sc_done[PIPE_RX_DROP+d]),
      .busy        (pipe_busy[PIPE_RX_DROP+d])
    );

    assign pipe_rsp_q[PIPE_RX_DROP+d] = WordW'(part_rsp_q);
    assign pipe_rsp_f[PIPE_RX_DROP+d] = WordW'(part_rsp_f);
  end

  assign pipe_rsp_q[PIPE_TX_PKT] = WordW'(txp_rsp_q);
  assign pipe_rsp_f[PIPE_TX_PKT] = WordW'(txp_rsp_f);
  assign pipe_rsp_q[PIPE_TX_ERR] = WordW'(txe_rsp_q);
  assign pipe_rsp_f[PIPE_TX_ERR] = WordW'(txe_rsp_f);
  assign pipe_rsp_q[PIPE_RX_PKT] = WordW'(rxp_rsp_q);
  assign pipe_rsp_f[PIPE_RX_PKT] = WordW'(rxp_rsp_f);

  // ---------------------------------------------------------------------------------------
  // Port RX FIFO drops and lost events: flop counters
  // ---------------------------------------------------------------------------------------
  logic [ CNT_W-1:0] port_drops [  NumPorts];
  logic [ CNT_W-1:0] port_nodest[  NumPorts];
  logic [LOST_W-1:0] lost_count;
  logic [       4:0] lost_now;
  logic              lost_vec   [NumLostSrc];

  // Each event is registered on entry (it then drives the counter's enables from a flop) and
  // counted one cycle after its pulse by a counter whose carries between 16-bit segments are
  // registered flags (ebt_stats_cnt).
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic drop_s0;
    logic nodest_s0;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        drop_s0   <= 1'b0;
        nodest_s0 <= 1'b0;
      end else begin
        drop_s0   <= port_stats_rx_drop[p];
        nodest_s0 <= nodest_in[p];
      end
    end

    ebt_stats_cnt #(
      .Width(CNT_W)
    ) u_drops (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .inc  (drop_s0),
      .count(port_drops[p])
    );

    // Frames with no destination: the same counter, from the admission events.
    ebt_stats_cnt #(
      .Width(CNT_W)
    ) u_nodest (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .inc  (nodest_s0),
      .count(port_nodest[p])
    );
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      lost_vec[p]          = txp_lost[p];
      lost_vec[NumPorts+p] = txe_lost[p];
    end
    lost_vec[2*NumPorts] = rxp_lost[0];
    for (int d = 0; d < NumDropSrc; d++) begin
      lost_vec[2*NumPorts+1+d] = rxd_lost[d];
    end
  end

  always_comb begin
    lost_now = '0;
    for (int k = 0; k < NumLostSrc; k++) begin
      lost_now = lost_now + 5'(lost_vec[k]);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lost_count <= '0;
    end else if (lost_now != '0) begin
      lost_count <= lost_count + LOST_W'(lost_now);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register target
  // ---------------------------------------------------------------------------------------
  ebt_stats_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk                 (core_clk),
    .rst_n               (core_rst_n),
    .regs_stats_req_valid(regs_stats_req_valid),
    .regs_stats_req_ready(regs_stats_req_ready),
    .regs_stats_req      (regs_stats_req),
    .stats_regs_rsp_valid(stats_regs_rsp_valid),
    .stats_regs_rsp      (stats_regs_rsp),
    .fm_all_func_cfg     (fm_all_func_cfg),
    .pipe_rd_valid       (pipe_rd_valid),
    .pipe_rd_ready       (pipe_rd_ready),
    .pipe_rd_qid         (pipe_rd_qid),
    .pipe_rd_func        (pipe_rd_func),
    .pipe_rsp_valid      (pipe_rsp_valid),
    .pipe_rsp_q          (pipe_rsp_q),
    .pipe_rsp_f          (pipe_rsp_f),
    .port_drops          (port_drops),
    .port_nodest         (port_nodest),
    .lost_count          (lost_count)
  );

  // Fields not counted: the rest of each observed struct (epochs, offload flags, completion
  // fields other than status, length and flags, drop lengths). pipe_busy is read by the
  // checker.
  logic unused_bits;
  always_comb begin
    unused_bits = ^{rxdma_cmpl_req, rx_cmpl};
    for (int p = 0; p < NumPorts; p++) begin
      unused_bits ^= ^{txdma_txoff_meta[p], txoff_cmpl_req[p]};
    end
    for (int d = 0; d < NumDropSrc; d++) begin
      unused_bits ^= ^drop_in[d];
    end
    for (int i = 0; i < NumPipes; i++) begin
      unused_bits ^= pipe_busy[i];
    end
  end

endmodule
