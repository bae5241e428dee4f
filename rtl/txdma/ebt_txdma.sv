// ebt_txdma: transmit DMA reader, one instance shared by the ports.
// Function: takes jobs from the ports' schedulers (round robin), asks dfetch for each packet
//           job's descriptors, sums their lengths into the job's meta and charge, keeps
//           large sends in segmentation contexts and cuts one segment per job
//           (ebt_txdma_jobs, ebt_txdma_ctx), walks the buffers into payload reads
//           (ebt_txdma_rd: 1 KB split, tags, reorder space reserved at issue), and drains each
//           port's reorder ring in job order (ebt_txdma_drain): meta first, then the packet
//           realigned to lane 0 (a continuation segment to its lane). Keeps each TX queue's
//           epoch (a stop keeps it: work taken before, large sends included, runs to its end)
//           and hold state to flush stale jobs; reports a payload read error once per queue
//           and epoch (in a large send, with its last job). A failed large send (payload read
//           error, or txoff's report of its first segment) is ended at its next cut, so no
//           read of it follows the job carrying its completion. Counts each function's work
//           for fm's reset drain (ebt_txdma_fbusy); drops, without a read, the buffers of a
//           function whose reset walk has ended (fm_txdma_flr_walked) and those queued at done.
// Latency:  job grant to descriptor request 1 cycle; last descriptor to charge 3 cycles;
//           first descriptor response to its first AR valid 6 cycles.
// Handshakes: valid/ready on jobs, descriptor requests, AR, meta, data and qerr; descriptor
//           responses, R beats, qcfg pushes and charges have no ready (room for 16
//           descriptors is reserved per request, a job-queue entry per job).
module ebt_txdma
  import ebt_pkg::*;
  import ebt_txdma_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           DataW    = Cfg.data_w,
  localparam int unsigned           KeepW    = DataW / 8,
  localparam int unsigned           NumFunc  = Cfg.num_func
) (
  input  logic                           core_clk,
  input  logic                           core_rst_n,
  // Jobs from txsched, per port
  input  logic                           txsched_txdma_job_valid    [NumPorts],
  output logic                           txsched_txdma_job_ready    [NumPorts],
  input  ebt_tx_job_t                    txsched_txdma_job          [NumPorts],
  // Queue configuration pushes from qm (no ready); only op, queue and epoch are kept
  input  logic                           qm_all_qcfg_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ebt_qcfg_t                      qm_all_qcfg,
  /* verilator lint_on UNUSEDSIGNAL */
  // Descriptor requests to dfetch
  output logic                           txdma_dfetch_desc_req_valid,
  input  logic                           txdma_dfetch_desc_req_ready,
  output ebt_tx_desc_req_t               txdma_dfetch_desc_req,
  // Descriptor responses from dfetch (no ready)
  input  logic                           dfetch_txdma_desc_rsp_valid,
  input  ebt_tx_desc_rsp_t               dfetch_txdma_desc_rsp,
  // AXI read client: address
  output logic                           txdma_axi_ar_valid,
  input  logic                           txdma_axi_ar_ready,
  output ebt_axi_req_t                   txdma_axi_ar,
  // AXI read client: data (no ready)
  input  logic                           axi_txdma_r_valid,
  input  logic             [  DataW-1:0] axi_txdma_r_data,
  input  ebt_axi_rinfo_t                 axi_txdma_r,
  // Job meta to txoff, per port
  output logic                           txdma_txoff_meta_valid     [NumPorts],
  input  logic                           txdma_txoff_meta_ready     [NumPorts],
  output ebt_tx_meta_t                   txdma_txoff_meta           [NumPorts],
  // Packet beats to txoff, per port
  output logic                           txdma_txoff_valid          [NumPorts],
  input  logic                           txdma_txoff_ready          [NumPorts],
  output logic             [  DataW-1:0] txdma_txoff_data           [NumPorts],
  output logic             [  KeepW-1:0] txdma_txoff_keep           [NumPorts],
  output logic                           txdma_txoff_last           [NumPorts],
  output logic                           txdma_txoff_err            [NumPorts],
  output logic                           txdma_txoff_flush          [NumPorts],
  // Large send failed at its first segment, reported by txoff, per port (pulse)
  input  logic                           txoff_txdma_fail_valid     [NumPorts],
  input  ebt_tx_seg_fail_t               txoff_txdma_fail           [NumPorts],
  // Charges to txsched, per port (no ready)
  output logic                           txdma_txsched_charge_valid [NumPorts],
  output ebt_tx_charge_t                 txdma_txsched_charge       [NumPorts],
  // Segmentation context freed by a queue operation, per port (pulse)
  output logic                           txdma_txsched_ctx_free     [NumPorts],
  // Queue error reports to qm
  output logic                           txdma_qm_qerr_valid,
  input  logic                           txdma_qm_qerr_ready,
  output ebt_qerr_t                      txdma_qm_qerr,
  // Credit returned by txoff, one pulse per job in job order, per port
  input  logic                           txoff_txdma_credit         [NumPorts],
  // Function-level reset drain (fm): per function, its reset walk has ended (level)
  input  logic             [NumFunc-1:0] fm_txdma_flr_walked,
  // Function-level reset drain (fm): per function, work of it in txdma or txoff (level)
  output logic             [NumFunc-1:0] txdma_fm_tx_busy
);

  localparam int unsigned BeatB = DataW / 8;
  localparam int unsigned RobBeats = Cfg.txrob_bytes / BeatB;
  localparam int unsigned RobAddrW = ebt_cfg_pkg::idx_w(RobBeats);
  localparam int unsigned NumTxq = Cfg.num_txq;
  localparam int unsigned QIdxW = ebt_cfg_pkg::idx_w(NumTxq);
  localparam int unsigned SegDepth = txd_seg_depth(Cfg.tx_rd_outst);
  localparam int unsigned SegCntW = $clog2(SegDepth + 1);
  localparam int unsigned PortIdxW = ebt_cfg_pkg::idx_w(NumPorts);

  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_txdma: inconsistent configuration");
  end
  if (RobBeats * BeatB != Cfg.txrob_bytes) begin : g_bad_rob
    $error("ebt_txdma: txrob_bytes must be a whole number of beats");
  end

  // ---------------------------------------------------------------------------- queue state
  // Epoch of every TX queue and a hold bit set by a reported payload error (cleared by the
  // next enable) so that later jobs of the same epoch are flushed, not sent.
  logic                   qcfg_s0_valid;
  ebt_qop_e               qcfg_s0_op;
  logic     [  QID_W-1:0] qcfg_s0_qid;
  logic     [ PORT_W-1:0] qcfg_s0_port;
  logic     [EPOCH_W-1:0] qcfg_s0_epoch;
  logic     [EPOCH_W-1:0] q_epoch       [  NumTxq];
  logic     [ NumTxq-1:0] q_hold;
  logic     [  QID_W-1:0] fin_lk_qid;
  logic     [EPOCH_W-1:0] fin_lk_epoch;
  logic                   hold_set      [NumPorts];
  logic     [  QID_W-1:0] hold_qid      [NumPorts];
  logic     [  QID_W-1:0] lk_qid        [NumPorts];
  logic     [EPOCH_W-1:0] lk_epoch      [NumPorts];
  logic                   lk_hold       [NumPorts];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      qcfg_s0_valid <= 1'b0;
    end else begin
      qcfg_s0_valid <= qm_all_qcfg_valid && !qm_all_qcfg.rx;
    end
  end

  always_ff @(posedge core_clk) begin
    if (qm_all_qcfg_valid) begin
      qcfg_s0_op    <= qm_all_qcfg.op;
      qcfg_s0_qid   <= qm_all_qcfg.qid;
      qcfg_s0_port  <= qm_all_qcfg.port;
      qcfg_s0_epoch <= qm_all_qcfg.epoch;
    end
  end

  // An error stop (QOP_STOP) ends new work only (the scheduler grants no further packet of
  // the queue and the descriptor fetcher stops it) and keeps the epoch: the jobs granted
  // before it finish and a large send in progress gets its remaining segments (its context
  // is kept), so the packets before a descriptor error are still sent; after a payload read
  // error the queue's later jobs are flushed through the hold bit below. A disable or scrub
  // changes the epoch and flushes them.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int q = 0; q < NumTxq; q++) begin
        q_epoch[q] <= '0;
      end
    end else if (qcfg_s0_valid && (qcfg_s0_op != QOP_STOP)) begin
      q_epoch[qcfg_s0_qid[QIdxW-1:0]] <= qcfg_s0_epoch;
    end
  end

  // An enable clears the hold even when an old job of the queue reports in the same cycle.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      q_hold <= '0;
    end else begin
      for (int q = 0; q < NumTxq; q++) begin
        if (qcfg_s0_valid && (qcfg_s0_op == QOP_ENABLE) &&
            (qcfg_s0_qid[QIdxW-1:0] == QIdxW'(q))) begin
          q_hold[q] <= 1'b0;
        end else begin
          for (int p = 0; p < NumPorts; p++) begin
            if (hold_set[p] && (hold_qid[p][QIdxW-1:0] == QIdxW'(q))) begin
              q_hold[q] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign fin_lk_epoch = q_epoch[fin_lk_qid[QIdxW-1:0]];

  // A smaller configuration leaves the upper queue-number bits zero.
  if (QIdxW < QID_W) begin : g_qid_hi
    logic unused_qid_hi;
    assign unused_qid_hi = ^fin_lk_qid[QID_W-1:QIdxW];
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_lk
    assign lk_epoch[p] = q_epoch[lk_qid[p][QIdxW-1:0]];
    assign lk_hold[p]  = q_hold[lk_qid[p][QIdxW-1:0]];
  end

  // ---------------------------------------------------------------------------- jobs
  logic                           jq_valid          [NumPorts];
  txd_job_t                       jq_head           [NumPorts];
  logic                           job_pop           [NumPorts];
  logic                           buf_valid         [NumPorts];
  logic                           buf_ready         [NumPorts];
  txd_buf_t                       buf_head          [NumPorts];
  logic                           buf_gen           [NumPorts];
  logic             [SegCntW-1:0] seg_count         [NumPorts];
  // Per-function work events (ebt_txdma_fbusy)
  logic                           fb_take_valid;
  logic             [ FUNC_W-1:0] fb_take_func;
  logic                           fb_pop_valid;
  logic             [ FUNC_W-1:0] fb_pop_func;
  logic                           fb_rsp_valid;
  logic             [ FUNC_W-1:0] fb_rsp_func;
  logic                           fb_rsp_gen;
  logic                           fb_eo_valid;
  logic             [ FUNC_W-1:0] fb_eo_func;
  logic                           fb_eo_gen;
  logic                           fb_read_valid;
  logic             [ FUNC_W-1:0] fb_read_func;
  logic                           fb_buf_done_valid;
  logic             [ FUNC_W-1:0] fb_buf_done_func;
  logic                           fb_buf_done_gen;
  logic             [NumFunc-1:0] fn_gen;
  logic                           fb_done_valid;
  logic             [ FUNC_W-1:0] fb_done_func;
  logic                           fb_sent_valid     [NumPorts];
  logic                           fb_sent_busy      [NumPorts];
  logic             [ FUNC_W-1:0] fb_sent_func      [NumPorts];
  // Failures of large sends: from each drain, and txoff's reports (registered here)
  logic                           drn_fail_valid    [NumPorts];
  ebt_tx_seg_fail_t               drn_fail          [NumPorts];
  logic                           off_fail_valid    [NumPorts];
  ebt_tx_seg_fail_t               off_fail          [NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_off_fail
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        off_fail_valid[p] <= 1'b0;
      end else begin
        off_fail_valid[p] <= txoff_txdma_fail_valid[p];
      end
    end

    always_ff @(posedge core_clk) begin
      if (txoff_txdma_fail_valid[p]) begin
        off_fail[p] <= txoff_txdma_fail[p];
      end
    end
  end

  ebt_txdma_jobs #(
    .Cfg(Cfg)
  ) u_jobs (
    .core_clk                   (core_clk),
    .core_rst_n                 (core_rst_n),
    .txsched_txdma_job_valid    (txsched_txdma_job_valid),
    .txsched_txdma_job_ready    (txsched_txdma_job_ready),
    .txsched_txdma_job          (txsched_txdma_job),
    .txdma_dfetch_desc_req_valid(txdma_dfetch_desc_req_valid),
    .txdma_dfetch_desc_req_ready(txdma_dfetch_desc_req_ready),
    .txdma_dfetch_desc_req      (txdma_dfetch_desc_req),
    .dfetch_txdma_desc_rsp_valid(dfetch_txdma_desc_rsp_valid),
    .dfetch_txdma_desc_rsp      (dfetch_txdma_desc_rsp),
    .txdma_txsched_charge_valid (txdma_txsched_charge_valid),
    .txdma_txsched_charge       (txdma_txsched_charge),
    .txdma_txsched_ctx_free     (txdma_txsched_ctx_free),
    .qcfg_s0_valid              (qcfg_s0_valid),
    .qcfg_s0_op                 (qcfg_s0_op),
    .qcfg_s0_qid                (qcfg_s0_qid),
    .qcfg_s0_port               (qcfg_s0_port),
    .fin_lk_qid                 (fin_lk_qid),
    .fin_lk_epoch               (fin_lk_epoch),
    .jq_valid                   (jq_valid),
    .jq_ready                   (job_pop),
    .jq_head                    (jq_head),
    .buf_valid                  (buf_valid),
    .buf_ready                  (buf_ready),
    .buf_head                   (buf_head),
    .buf_gen                    (buf_gen),
    .fn_gen                     (fn_gen),
    .fb_take_valid              (fb_take_valid),
    .fb_take_func               (fb_take_func),
    .fb_pop_valid               (fb_pop_valid),
    .fb_pop_func                (fb_pop_func),
    .fb_rsp_valid               (fb_rsp_valid),
    .fb_rsp_func                (fb_rsp_func),
    .fb_rsp_gen                 (fb_rsp_gen),
    .fb_eo_valid                (fb_eo_valid),
    .fb_eo_func                 (fb_eo_func),
    .fb_eo_gen                  (fb_eo_gen),
    .drn_fail_valid             (drn_fail_valid),
    .drn_fail                   (drn_fail),
    .off_fail_valid             (off_fail_valid),
    .off_fail                   (off_fail)
  );

  // ---------------------------------------------------------------------------- per port
  logic                     seg_push     [NumPorts];
  logic                     seg_in_ready [NumPorts];
  txd_seg_t                 seg_in;
  logic                     seg_valid    [NumPorts];
  logic                     seg_pop      [NumPorts];
  txd_seg_t                 seg_head     [NumPorts];
  logic                     rob_wr_en    [NumPorts];
  logic      [RobAddrW-1:0] rob_wr_addr;
  logic      [   DataW-1:0] rob_wr_data;
  logic                     rob_wr_err;
  logic                     rob_free_beat[NumPorts];
  logic                     qe_push      [NumPorts];
  logic                     qe_in_ready  [NumPorts];
  ebt_qerr_t                qe_in        [NumPorts];
  logic      [NumPorts-1:0] qe_valid;
  ebt_qerr_t                qe_head      [NumPorts];
  logic      [NumPorts-1:0] qe_pop;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    ebt_fifo #(
      .Width($bits(txd_seg_t)),
      .Depth(SegDepth)
    ) u_segq (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .in_valid  (seg_push[p]),
      .in_ready  (seg_in_ready[p]),
      .in_data   (seg_in),
      .out_valid (seg_valid[p]),
      .out_ready (seg_pop[p]),
      .out_data  (seg_head[p]),
      .fifo_count(seg_count[p])
    );

    ebt_txdma_drain #(
      .Cfg(Cfg)
    ) u_drain (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .job_valid    (jq_valid[p]),
      .job_ready    (job_pop[p]),
      .job          (jq_head[p]),
      .lk_qid       (lk_qid[p]),
      .lk_epoch     (lk_epoch[p]),
      .lk_hold      (lk_hold[p]),
      .qop_valid    (qcfg_s0_valid && (qcfg_s0_op != QOP_STOP)),
      .qop_end      (qcfg_s0_op != QOP_ENABLE),
      .qop_qid      (qcfg_s0_qid),
      .err_push     (qe_push[p]),
      .err_room     (qe_in_ready[p]),
      .err_data     (qe_in[p]),
      .seg_valid    (seg_valid[p]),
      .seg_ready    (seg_pop[p]),
      .seg          (seg_head[p]),
      .rob_wr_en    (rob_wr_en[p]),
      .rob_wr_addr  (rob_wr_addr),
      .rob_wr_data  (rob_wr_data),
      .rob_wr_err   (rob_wr_err),
      .rob_free_beat(rob_free_beat[p]),
      .meta_valid   (txdma_txoff_meta_valid[p]),
      .meta_ready   (txdma_txoff_meta_ready[p]),
      .meta         (txdma_txoff_meta[p]),
      .out_valid    (txdma_txoff_valid[p]),
      .out_ready    (txdma_txoff_ready[p]),
      .out_data     (txdma_txoff_data[p]),
      .out_keep     (txdma_txoff_keep[p]),
      .out_last     (txdma_txoff_last[p]),
      .out_err      (txdma_txoff_err[p]),
      .out_flush    (txdma_txoff_flush[p]),
      .fail_valid   (drn_fail_valid[p]),
      .fail         (drn_fail[p]),
      .sent_valid   (fb_sent_valid[p]),
      .sent_busy    (fb_sent_busy[p]),
      .sent_func    (fb_sent_func[p])
    );

    assign hold_set[p] = qe_push[p] && qe_in_ready[p];
    assign hold_qid[p] = qe_in[p].qid;

    /* verilator lint_off PINCONNECTEMPTY */

    ebt_fifo #(
      .Width($bits(ebt_qerr_t)),
      .Depth(2)
    ) u_qerrq (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .in_valid  (qe_push[p]),
      .in_ready  (qe_in_ready[p]),
      .in_data   (qe_in[p]),
      .out_valid (qe_valid[p]),
      .out_ready (qe_pop[p]),
      .out_data  (qe_head[p]),
      .fifo_count()                 // fill level not needed
      /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // ---------------------------------------------------------------------------- reads
  ebt_txdma_rd #(
    .Cfg(Cfg)
  ) u_rd (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n),
    .buf_valid          (buf_valid),
    .buf_ready          (buf_ready),
    .buf_data           (buf_head),
    .buf_gen            (buf_gen),
    .seg_count          (seg_count),
    .fm_txdma_flr_walked(fm_txdma_flr_walked),
    .fn_gen             (fn_gen),
    .txdma_axi_ar_valid (txdma_axi_ar_valid),
    .txdma_axi_ar_ready (txdma_axi_ar_ready),
    .txdma_axi_ar       (txdma_axi_ar),
    .axi_txdma_r_valid  (axi_txdma_r_valid),
    .axi_txdma_r_data   (axi_txdma_r_data),
    .axi_txdma_r        (axi_txdma_r),
    .seg_valid          (seg_push),
    .seg_ready          (seg_in_ready),
    .seg_data           (seg_in),
    .rob_wr_en          (rob_wr_en),
    .rob_wr_addr        (rob_wr_addr),
    .rob_wr_data        (rob_wr_data),
    .rob_wr_err         (rob_wr_err),
    .rob_free_beat      (rob_free_beat),
    .fb_read_valid      (fb_read_valid),
    .fb_read_func       (fb_read_func),
    .fb_buf_done_valid  (fb_buf_done_valid),
    .fb_buf_done_func   (fb_buf_done_func),
    .fb_buf_done_gen    (fb_buf_done_gen),
    .fb_done_valid      (fb_done_valid),
    .fb_done_func       (fb_done_func)
  );

  // ---------------------------------------------------------------------------- reset drain
  ebt_txdma_fbusy #(
    .Cfg(Cfg)
  ) u_fbusy (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n),
    .take_valid         (fb_take_valid),
    .take_func          (fb_take_func),
    .pop_valid          (fb_pop_valid),
    .pop_func           (fb_pop_func),
    .rsp_valid          (fb_rsp_valid),
    .rsp_func           (fb_rsp_func),
    .rsp_gen            (fb_rsp_gen),
    .eo_valid           (fb_eo_valid),
    .eo_func            (fb_eo_func),
    .eo_gen             (fb_eo_gen),
    .read_valid         (fb_read_valid),
    .read_func          (fb_read_func),
    .buf_done_valid     (fb_buf_done_valid),
    .buf_done_func      (fb_buf_done_func),
    .buf_done_gen       (fb_buf_done_gen),
    .done_valid         (fb_done_valid),
    .done_func          (fb_done_func),
    .sent_valid         (fb_sent_valid),
    .sent_busy          (fb_sent_busy),
    .sent_func          (fb_sent_func),
    .txoff_txdma_credit (txoff_txdma_credit),
    .fm_txdma_flr_walked(fm_txdma_flr_walked),
    .fn_gen             (fn_gen),
    .txdma_fm_tx_busy   (txdma_fm_tx_busy)
  );

  // ---------------------------------------------------------------------------- qerr out
  logic                qe_sel_valid;
  logic [PortIdxW-1:0] qe_sel_idx;
  logic [NumPorts-1:0] qe_sel;
  logic                qe_out_free;

  assign qe_out_free = !txdma_qm_qerr_valid || txdma_qm_qerr_ready;

  if (NumPorts > 1) begin : g_qe_arb
    ebt_rr_arb #(
      .N(NumPorts)
    ) u_qe_arb (
      .clk         (core_clk),
      .rst_n       (core_rst_n),
      .req         (qe_valid),
      .grant_accept(qe_out_free),
      .grant       (qe_sel),
      .grant_idx   (qe_sel_idx),
      .grant_valid (qe_sel_valid)
    );
  end else begin : g_qe_one
    assign qe_sel       = qe_valid;
    assign qe_sel_idx   = '0;
    assign qe_sel_valid = qe_valid[0];
  end

  assign qe_pop = qe_out_free ? qe_sel : '0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      txdma_qm_qerr_valid <= 1'b0;
    end else if (qe_out_free) begin
      txdma_qm_qerr_valid <= qe_sel_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (qe_out_free && qe_sel_valid) begin
      txdma_qm_qerr <= qe_head[qe_sel_idx];
    end
  end

endmodule
