// ebt_txsched: transmit scheduler of one Ethernet port.
// Function: per-function token buckets and deficit-weighted round robin by bytes choose a
//           function (ebt_txsched_func); a pipelined hierarchical bitmap search picks the
//           next eligible queue of that function after its last one (ebt_txsched_queue);
//           each grant is one job (a packet, a probe of a possible large send holding a
//           context credit, or the next segment of a send: ebt_txsched_lsend) to txdma,
//           needs one of Cfg.tx_jobs_port credits, and its queue is kept in an in-flight
//           FIFO in seq order until txoff returns the credit. A QOP_DISABLE stops scheduling
//           the queue at once and is acknowledged when no job of the queue is in flight; a
//           QOP_STOP stops its packets, lets its send in progress run to its end and is
//           acknowledged when, besides, that send has ended (seg_active and hold clear).
//           Registers TXS_* of the port (ebt_txsched_regs).
// Latency:  availability accepted to job valid: 9 cycles on an idle port (availability
//           register 1, eligible and work-count change 1, work count 1, decision 1, range
//           stage 1, stages A, B and C 3, job FIFO 1). The function table's enable and reset
//           flags act one cycle after they change. A configuration applies 2 cycles after
//           its push. One grant per cycle sustained.
// Handshakes: avail and job valid/ready; configuration, charge, credit pulse and qack
//           without ready; register requests always ready, response one cycle later.
module ebt_txsched
  import ebt_pkg::*;
  import ebt_txsched_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  parameter  int unsigned           Port    = 0,
  localparam int unsigned           NumFunc = Cfg.num_func
) (
  input  logic           core_clk,
  input  logic           core_rst_n,
  // Queue configuration pushes from qm (no ready)
  input  logic           qm_all_qcfg_valid,
  input  ebt_qcfg_t      qm_all_qcfg,
  // Function table from fm
  input  ebt_func_cfg_t  fm_all_func_cfg           [NumFunc],
  // Packet availability from dfetch (this port)
  input  logic           dfetch_txsched_avail_valid,
  output logic           dfetch_txsched_avail_ready,
  input  ebt_tx_avail_t  dfetch_txsched_avail,
  // Charges from txdma (no ready)
  input  logic           txdma_txsched_charge_valid,
  input  ebt_tx_charge_t txdma_txsched_charge,
  // Segmentation context freed by txdma without a charge (pulse, one credit)
  input  logic           txdma_txsched_ctx_free,
  // Credit return from txoff (one pulse per job)
  input  logic           txoff_txsched_credit,
  // Register target
  input  logic           regs_txsched_req_valid,
  output logic           regs_txsched_req_ready,
  input  ebt_reg_req_t   regs_txsched_req,
  output logic           txsched_regs_rsp_valid,
  output ebt_reg_rsp_t   txsched_regs_rsp,
  // Jobs to txdma
  output logic           txsched_txdma_job_valid,
  input  logic           txsched_txdma_job_ready,
  output ebt_tx_job_t    txsched_txdma_job,
  // Drain acknowledgement to qm (no ready)
  output logic           txsched_qm_qack_valid,
  output ebt_qack_t      txsched_qm_qack
);

  localparam int unsigned Jobs = Cfg.tx_jobs_port;
  localparam int unsigned JobsW = $clog2(Jobs + 1);
  localparam int unsigned JIdxW = ebt_cfg_pkg::idx_w(Jobs);
  // Room for the searches and grants in flight (stages A, B and C) beside the job waiting.
  localparam int unsigned JobDepth = 8;
  localparam int unsigned JobCntW = $clog2(JobDepth + 1);
  localparam int unsigned FIdxW = ebt_cfg_pkg::idx_w(NumFunc);
  localparam int unsigned NumQ = Cfg.num_txq;
  localparam int unsigned QW = ebt_cfg_pkg::idx_w(NumQ);

  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_txsched: inconsistent configuration");
  end
  if (Jobs < 2 || (Jobs & (Jobs - 1)) != 0) begin : g_bad_jobs
    $error("ebt_txsched: tx_jobs_port must be a power of two, at least 2");
  end

  // ------------------------------------------------------------------ configuration
  logic      qc_valid;
  ebt_qcfg_t qc;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      qc_valid <= 1'b0;
    end else begin
      qc_valid <= qm_all_qcfg_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (qm_all_qcfg_valid) qc <= qm_all_qcfg;
  end

  // ------------------------------------------------------------------ registers
  logic [TS_RATE_W-1:0] cfg_rate     [NumFunc];
  logic                 cfg_unlimited[NumFunc];
  logic [TS_RATE_W-1:0] cfg_burst    [NumFunc];
  logic [ TS_WGT_W-1:0] cfg_weight   [NumFunc];
  logic [ TS_PER_W-1:0] cfg_period;

  ebt_txsched_regs #(
    .Cfg (Cfg),
    .Port(Port)
  ) u_regs (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n),
    .regs_txsched_req_valid(regs_txsched_req_valid),
    .regs_txsched_req_ready(regs_txsched_req_ready),
    .regs_txsched_req      (regs_txsched_req),
    .txsched_regs_rsp_valid(txsched_regs_rsp_valid),
    .txsched_regs_rsp      (txsched_regs_rsp),
    .cfg_rate              (cfg_rate),
    .cfg_unlimited         (cfg_unlimited),
    .cfg_burst             (cfg_burst),
    .cfg_weight            (cfg_weight),
    .cfg_period            (cfg_period)
  );

  // ------------------------------------------------------------------ selection
  logic [NumFunc-1:0] func_on;
  logic [NumFunc-1:0] pk_ok;
  logic [NumFunc-1:0] tok_ok;
  logic               sel_allow;
  logic               sel_valid;
  logic [ FUNC_W-1:0] sel_func;
  logic               miss;
  logic [        2:0] inflight;
  logic [  JobsW-1:0] jobs_out;  // granted jobs whose credit has not returned
  logic [JobCntW-1:0] job_count;

  // The function table's flags are registered: the decision starts from flops, and a
  // function enabled, disabled or put in reset is scheduled or stopped one cycle later.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      func_on <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        func_on[f] <= fm_all_func_cfg[f].enable && !fm_all_func_cfg[f].flr_active;
      end
    end
  end

  // A selection reserves a credit and a job FIFO entry for itself and the selections,
  // searches and the grant ahead of it (range stage, stages A, B and C).
  assign sel_allow = (32'(jobs_out) + 32'(inflight) < Jobs) &&
                     (32'(job_count) + 32'(inflight) < JobDepth);

  ebt_txsched_func #(
    .Cfg(Cfg)
  ) u_func (
    .core_clk     (core_clk),
    .core_rst_n   (core_rst_n),
    .cfg_rate     (cfg_rate),
    .cfg_unlimited(cfg_unlimited),
    .cfg_burst    (cfg_burst),
    .cfg_weight   (cfg_weight),
    .cfg_period   (cfg_period),
    .func_on      (func_on),
    .charge_valid (txdma_txsched_charge_valid),
    .charge_func  (FIdxW'(txdma_txsched_charge.func)),
    .charge_bytes (txdma_txsched_charge.bytes),
    .pk_ok        (pk_ok),
    .sel_allow    (sel_allow),
    .miss         (miss),
    .sel_valid    (sel_valid),
    .sel_func     (sel_func),
    .tok_ok       (tok_ok)
  );

  // ------------------------------------------------------------------ queue search
  logic               gr_valid;
  logic [  QID_W-1:0] gr_qid;
  logic [ FUNC_W-1:0] gr_func;
  logic [EPOCH_W-1:0] gr_epoch;
  logic               gr_probe;
  logic               gr_cont;
  logic [   NumQ-1:0] send_map;

  ebt_txsched_queue #(
    .Cfg (Cfg),
    .Port(Port)
  ) u_queue (
    .core_clk       (core_clk),
    .core_rst_n     (core_rst_n),
    .qc_valid       (qc_valid),
    .qc             (qc),
    .fm_all_func_cfg(fm_all_func_cfg),
    .avail_valid    (dfetch_txsched_avail_valid),
    .avail_ready    (dfetch_txsched_avail_ready),
    .avail          (dfetch_txsched_avail),
    .charge_valid   (txdma_txsched_charge_valid),
    .charge         (txdma_txsched_charge),
    .ctx_free       (txdma_txsched_ctx_free),
    .sel_valid      (sel_valid),
    .sel_func       (sel_func),
    .pk_ok          (pk_ok),
    .gr_valid       (gr_valid),
    .gr_qid         (gr_qid),
    .gr_func        (gr_func),
    .gr_epoch       (gr_epoch),
    .gr_probe       (gr_probe),
    .gr_cont        (gr_cont),
    .miss           (miss),
    .send_map       (send_map),
    .inflight       (inflight)
  );

  // ------------------------------------------------------------------ jobs
  logic        [JOB_SEQ_W-1:0] seq;
  ebt_tx_job_t                 job_in;
  logic                        job_in_ready;

  assign job_in.qid   = gr_qid;
  assign job_in.func  = gr_func;
  assign job_in.epoch = gr_epoch;
  assign job_in.seq   = seq;
  assign job_in.probe = gr_probe;
  assign job_in.cont  = gr_cont;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      seq <= '0;
    end else if (gr_valid) begin
      seq <= seq + 1'b1;
    end
  end

  ebt_fifo #(
    .Width($bits(ebt_tx_job_t)),
    .Depth(JobDepth)
  ) u_jobs (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .in_valid  (gr_valid),
    .in_ready  (job_in_ready),
    .in_data   (job_in),
    .out_valid (txsched_txdma_job_valid),
    .out_ready (txsched_txdma_job_ready),
    .out_data  (txsched_txdma_job),
    .fifo_count(job_count)
  );

  // ------------------------------------------------------------------ jobs in flight
  // Queues of granted jobs in seq order; txoff returns credits in the same order.
  logic [QID_W-1:0] infl_qid [Jobs];
  logic [ Jobs-1:0] infl_vld;
  logic [JIdxW-1:0] infl_wr;
  logic [JIdxW-1:0] infl_rd;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      infl_vld <= '0;
      infl_wr  <= '0;
      infl_rd  <= '0;
      jobs_out <= '0;
    end else begin
      if (gr_valid) begin
        infl_vld[infl_wr] <= 1'b1;
        infl_wr           <= infl_wr + 1'b1;
      end
      if (txoff_txsched_credit) begin
        infl_vld[infl_rd] <= 1'b0;
        infl_rd           <= infl_rd + 1'b1;
      end
      if (gr_valid && !txoff_txsched_credit) begin
        jobs_out <= jobs_out + 1'b1;
      end else if (!gr_valid && txoff_txsched_credit) begin
        jobs_out <= jobs_out - 1'b1;
      end
    end
  end

  // Written entry by entry: the drain check compares every entry, so the entries are
  // registers with an enable each, not a memory with a read port per compare.
  always_ff @(posedge core_clk) begin
    for (int j = 0; j < Jobs; j++) begin
      if (gr_valid && infl_wr == JIdxW'(j)) infl_qid[j] <= gr_qid;
    end
  end

  // ------------------------------------------------------------------ drain acknowledgement
  // One acknowledgement is pending at a time (qm handles one disable or stop at a time); a
  // newer arming operation replaces it. A stop's acknowledgement also waits for the end of
  // the queue's send, read from the large-send bitmap by a registered 1,024:1 multiplexer
  // from the ack_qid flops: the read is one cycle old, which only delays the
  // acknowledgement, since a stopped queue gets no probe, so once its seg_active and hold
  // are clear they stay clear. A disable ends the queue's send itself (seg_active cleared; a
  // held job's charge only clears hold), so its acknowledgement waits for the jobs in flight
  // alone.
  logic             ack_pend;
  logic [QID_W-1:0] ack_qid;
  logic             ack_stop;  // the pending acknowledgement is of a QOP_STOP
  logic             ack_send;  // queue ack_qid had a send in progress in the last cycle
  logic             ack_busy;
  logic             ack_done;
  logic             ack_req;  // a DISABLE or STOP of a queue of this port, applied next cycle
  logic             ack_arm;  // ... applied by the queue search this cycle

  assign ack_req = qc_valid && !qc.rx && ((qc.op == QOP_DISABLE) || (qc.op == QOP_STOP)) &&
                   (32'(qc.port) == Port);

  always_comb begin
    ack_busy = 1'b0;
    for (int j = 0; j < Jobs; j++) begin
      if (infl_vld[j] && infl_qid[j] == ack_qid) ack_busy = 1'b1;
    end
  end

  // Not in the arming cycle: the read of a newly armed queue is valid from the next cycle.
  assign ack_done = ack_pend && !ack_arm && !ack_busy && !(ack_stop && ack_send);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ack_pend              <= 1'b0;
      txsched_qm_qack_valid <= 1'b0;
      ack_arm               <= 1'b0;
    end else begin
      txsched_qm_qack_valid <= ack_done;
      ack_arm               <= ack_req;
      if (ack_arm) begin
        ack_pend <= 1'b1;
      end else if (ack_done) begin
        ack_pend <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (ack_req) begin
      ack_qid  <= qc.qid;
      ack_stop <= (qc.op == QOP_STOP);
    end
    if (ack_arm || ack_pend) ack_send <= send_map[QW'(ack_qid)];
    if (ack_done) begin
      txsched_qm_qack.rx  <= 1'b0;
      txsched_qm_qack.qid <= ack_qid;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_top;
  assign unused_top = job_in_ready & (|tok_ok);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
