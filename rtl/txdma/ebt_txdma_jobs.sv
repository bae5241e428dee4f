// ebt_txdma_jobs: job intake, job and buffer queues and charges of txdma.
// Function: takes the ports' jobs round robin (a job queue entry and room for 16 buffers
//           reserved per job) and asks dfetch for the descriptors of each packet job; a
//           pending queue keeps every job in request order. The responses are collected by
//           ebt_txdma_col (counts, length sum, buffers, a probe's context and its end, stage
//           fin). A continuation job is cut from its segmentation context (ebt_txdma_ctx) by
//           ebt_txdma_cut: min(mss, bytes left), one piece per descriptor from the cursor
//           into the buffer queue. Each job ends with its job-queue entry and, in job order,
//           its charge.
// Latency:  grant to descriptor request valid 1 cycle; response to buffer queue output 2
//           cycles; last response to job queue output and charge 3 cycles; a continuation at
//           the head to its charge 3 cycles, to its first piece in the buffer queue 4.
// Handshakes: jobs, descriptor request and the queue outputs valid/ready; descriptor
//           responses, charges and ctx_free have no ready. A packet job is taken only while
//           no continuation waits ahead of it, so responses never arrive during a cut.
module ebt_txdma_jobs
  import ebt_pkg::*;
  import ebt_txdma_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumFunc  = Cfg.num_func
) (
  input  logic                           core_clk,
  input  logic                           core_rst_n,
  // Jobs from txsched, per port
  input  logic                           txsched_txdma_job_valid    [NumPorts],
  output logic                           txsched_txdma_job_ready    [NumPorts],
  input  ebt_tx_job_t                    txsched_txdma_job          [NumPorts],
  // Descriptor requests to dfetch
  output logic                           txdma_dfetch_desc_req_valid,
  input  logic                           txdma_dfetch_desc_req_ready,
  output ebt_tx_desc_req_t               txdma_dfetch_desc_req,
  // Descriptor responses from dfetch (no ready)
  input  logic                           dfetch_txdma_desc_rsp_valid,
  input  ebt_tx_desc_rsp_t               dfetch_txdma_desc_rsp,
  // Charges and freed contexts to txsched, per port (no ready)
  output logic                           txdma_txsched_charge_valid [NumPorts],
  output ebt_tx_charge_t                 txdma_txsched_charge       [NumPorts],
  output logic                           txdma_txsched_ctx_free     [NumPorts],
  // Queue configuration stage of the caller (TX pushes only)
  input  logic                           qcfg_s0_valid,
  input  ebt_qop_e                       qcfg_s0_op,
  input  logic             [  QID_W-1:0] qcfg_s0_qid,
  input  logic             [ PORT_W-1:0] qcfg_s0_port,
  // Queue state lookup for the end of a probe, with its last response (combinational in
  // the caller)
  output logic             [  QID_W-1:0] fin_lk_qid,
  input  logic             [EPOCH_W-1:0] fin_lk_epoch,
  // Job queues to the drains, per port
  output logic                           jq_valid                   [NumPorts],
  input  logic                           jq_ready                   [NumPorts],
  output txd_job_t                       jq_head                    [NumPorts],
  // Buffer queues to the read walker, per port
  output logic                           buf_valid                  [NumPorts],
  input  logic                           buf_ready                  [NumPorts],
  output txd_buf_t                       buf_head                   [NumPorts],
  output logic                           buf_gen                    [NumPorts],
  // Per function: its reset generation (ebt_txdma_fbusy), kept with each buffer pushed
  input  logic             [NumFunc-1:0] fn_gen,
  // Per-function work events for the reset drain: job taken, pending pop, buffer pushes
  output logic                           fb_take_valid,
  output logic             [ FUNC_W-1:0] fb_take_func,
  output logic                           fb_pop_valid,
  output logic             [ FUNC_W-1:0] fb_pop_func,
  output logic                           fb_rsp_valid,
  output logic             [ FUNC_W-1:0] fb_rsp_func,
  output logic                           fb_rsp_gen,
  output logic                           fb_eo_valid,
  output logic             [ FUNC_W-1:0] fb_eo_func,
  output logic                           fb_eo_gen,
  // Failures of large sends, per port: from the drain and from txoff
  input  logic                           drn_fail_valid             [NumPorts],
  input  ebt_tx_seg_fail_t               drn_fail                   [NumPorts],
  input  logic                           off_fail_valid             [NumPorts],
  input  ebt_tx_seg_fail_t               off_fail                   [NumPorts]
);

  localparam int unsigned JobDepth = Cfg.tx_jobs_port;
  localparam int unsigned JobCntW = $clog2(JobDepth + 1);
  localparam int unsigned DescDepth = 2 * TXD_DESC_RSV;
  localparam int unsigned DescCntW = $clog2(DescDepth + 1);
  localparam int unsigned PendDepth = NumPorts * DescDepth / TXD_DESC_RSV;
  localparam int unsigned PendCntW = $clog2(PendDepth + 1);
  localparam int unsigned PortIdxW = ebt_cfg_pkg::idx_w(NumPorts);
  localparam int unsigned NumCtx = Cfg.tso_ctx;
  localparam int unsigned CtxW = ebt_cfg_pkg::idx_w(NumCtx);
  localparam int unsigned FIdxW = ebt_cfg_pkg::idx_w(NumFunc);

  if (JobDepth < 2) begin : g_bad_jobs
    $error("ebt_txdma_jobs: tx_jobs_port must be at least 2");
  end
  if (JobDepth * $bits(txd_job_t) > 4096) begin : g_bad_jq
    $error("ebt_txdma_jobs: job queue over 4,096 bits of flops");
  end

  // ---------------------------------------------------------------------------- job intake
  // A job is taken when the request register is free, a pending slot and room for 16
  // buffers are free, and its port's job queue has a reserved entry for it. A packet job
  // also waits while a continuation is pending: its responses could otherwise arrive while
  // the continuation is cut, and responses have no ready.
  logic      [NumPorts-1:0] job_req;
  logic      [NumPorts-1:0] job_grant;
  logic      [PortIdxW-1:0] job_grant_idx;
  logic                     job_grant_valid;
  logic                     job_take;
  logic                     req_free;
  logic                     pend_in_ready;
  logic                     pend_out_valid;
  logic                     pend_pop;
  txd_pend_t                pend_in;
  txd_pend_t                pend_head;
  logic      [         1:0] pend_rsv                                                 [NumPorts];
  logic      [DescCntW-1:0] desc_count                                               [NumPorts];
  logic      [NumPorts-1:0] desc_room;
  logic      [ JobCntW-1:0] job_rsv                                                  [NumPorts];
  logic      [PendCntW-1:0] cont_pend;  // continuation jobs in the pending queue
  logic                     eo_valid;  // a cut piece on its way to the buffer queue
  logic      [  PORT_W-1:0] eo_port;
  logic                     cont_head;  // the pending queue's head is a continuation
  logic                     cont_pop;

  assign req_free = !txdma_dfetch_desc_req_valid || txdma_dfetch_desc_req_ready;

  for (genvar p = 0; p < NumPorts; p++) begin : g_req
    // Room for 16 more buffers of the port beyond those already requested (a cut's last
    // piece may still be in stage eo after its job has left the pending queue).
    assign desc_room[p] = (32'(desc_count[p]) + 32'(eo_valid && (eo_port == PORT_W'(p))) +
                           TXD_DESC_RSV * (32'(pend_rsv[p]) + 1)) <= DescDepth;
    assign job_req[p] = txsched_txdma_job_valid[p] && (job_rsv[p] != JobCntW'(JobDepth)) &&
                        desc_room[p] && (txsched_txdma_job[p].cont || (cont_pend == '0));
  end

  if (NumPorts > 1) begin : g_arb
    ebt_rr_arb #(
      .N(NumPorts)
    ) u_job_arb (
      .clk         (core_clk),
      .rst_n       (core_rst_n),
      .req         (job_req),
      .grant_accept(job_take),
      .grant       (job_grant),
      .grant_idx   (job_grant_idx),
      .grant_valid (job_grant_valid)
    );
  end else begin : g_one
    assign job_grant       = job_req;
    assign job_grant_idx   = '0;
    assign job_grant_valid = job_req[0];
  end

  assign job_take = job_grant_valid && req_free && pend_in_ready;

  for (genvar p = 0; p < NumPorts; p++) begin : g_ready
    assign txsched_txdma_job_ready[p] = job_take && job_grant[p];
  end

  assign pend_in.port = PORT_W'(job_grant_idx);
  assign pend_in.job  = txsched_txdma_job[job_grant_idx];

  // A continuation makes no descriptor request: its descriptors are in its context.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      txdma_dfetch_desc_req_valid <= 1'b0;
    end else if (req_free) begin
      txdma_dfetch_desc_req_valid <= job_take && !pend_in.job.cont;
    end
  end

  always_ff @(posedge core_clk) begin
    if (job_take) begin
      txdma_dfetch_desc_req.qid   <= pend_in.job.qid;
      txdma_dfetch_desc_req.epoch <= pend_in.job.epoch;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cont_pend <= '0;
    end else begin
      cont_pend <= cont_pend + PendCntW'(job_take && pend_in.job.cont) - PendCntW'(cont_pop);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */

  ebt_fifo #(
    .Width($bits(txd_pend_t)),
    .Depth(PendDepth)
  ) u_pend (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .in_valid  (job_take),
    .in_ready  (pend_in_ready),
    .in_data   (pend_in),
    .out_valid (pend_out_valid),
    .out_ready (pend_pop),
    .out_data  (pend_head),
    .fifo_count()                 // fill level not needed
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cont_head = pend_out_valid && pend_head.job.cont;

  // ---------------------------------------------------------------------------- contexts
  logic                            alloc_en;
  txd_ctx_t                        alloc_fields;
  logic                            alloc_found;
  logic           [      CtxW-1:0] alloc_idx;
  logic                            row_wr_en;
  logic           [      CtxW-1:0] row_wr_ctx;
  logic           [           3:0] row_wr_row;
  txd_row_t                        row_wr_data;
  logic                            fin_live;
  logic                            fin_free;
  txd_cur_t                        fin_cur;
  logic                            lk_hit;
  logic           [      CtxW-1:0] lk_idx;
  logic                            rd_live;
  txd_ctx_t                        rd_fields;
  txd_cur_t                        rd_cur;
  logic           [DESC_CNT_W-1:0] rd_desc_count;
  logic                            rd_failed;
  logic                            cut_en;
  logic                            cut_last;
  logic           [ PKT_LEN_W-1:0] cut_left;
  logic                            cur_wr_en;
  logic           [           3:0] cur_wr_d;
  logic           [ BUF_LEN_W-1:0] cur_wr_off;
  logic                            row_rd_en;
  logic           [           3:0] row_rd_row;
  txd_row_t                        row_rd_data;
  logic           [    NumCtx-1:0] ctx_valid     [NumPorts];

  // ---------------------------------------------------------------------------- collector
  logic                            col_end;
  logic                            rsp_push;
  txd_buf_t                        rsp_buf;
  logic                            fin_valid;
  logic           [    PORT_W-1:0] fin_port;
  txd_job_t                        fin_jq;
  ebt_tx_charge_t                  fin_chg;
  logic           [      CtxW-1:0] fin_ctx;
  logic           [DESC_CNT_W-1:0] fin_cnt;

  ebt_txdma_col #(
    .Cfg(Cfg)
  ) u_col (
    .core_clk                   (core_clk),
    .core_rst_n                 (core_rst_n),
    .dfetch_txdma_desc_rsp_valid(dfetch_txdma_desc_rsp_valid),
    .dfetch_txdma_desc_rsp      (dfetch_txdma_desc_rsp),
    .pend_valid                 (pend_out_valid),
    .pend_head                  (pend_head),
    .cont_head                  (cont_head),
    .col_end                    (col_end),
    .rsp_push                   (rsp_push),
    .rsp_buf                    (rsp_buf),
    .alloc_en                   (alloc_en),
    .alloc_fields               (alloc_fields),
    .alloc_idx                  (alloc_idx),
    .row_wr_en                  (row_wr_en),
    .row_wr_ctx                 (row_wr_ctx),
    .row_wr_row                 (row_wr_row),
    .row_wr_data                (row_wr_data),
    .qcfg_s0_valid              (qcfg_s0_valid),
    .qcfg_s0_op                 (qcfg_s0_op),
    .qcfg_s0_qid                (qcfg_s0_qid),
    .fin_lk_qid                 (fin_lk_qid),
    .fin_lk_epoch               (fin_lk_epoch),
    .fin_valid                  (fin_valid),
    .fin_port                   (fin_port),
    .fin_jq                     (fin_jq),
    .fin_chg                    (fin_chg),
    .fin_live                   (fin_live),
    .fin_free                   (fin_free),
    .fin_ctx                    (fin_ctx),
    .fin_cur                    (fin_cur),
    .fin_cnt                    (fin_cnt)
  );

  assign pend_pop      = col_end || cont_pop;

  // A job counts as its function's work from its intake to its pop (then as its buffers);
  // every pushed buffer counts until its reads are cut and answered.
  assign fb_take_valid = job_take;
  assign fb_take_func  = pend_in.job.func;
  assign fb_pop_valid  = pend_pop;
  assign fb_pop_func   = pend_head.job.func;
  assign fb_rsp_valid  = rsp_push;
  assign fb_rsp_func   = rsp_buf.func;
  assign fb_rsp_gen    = fn_gen[rsp_buf.func[FIdxW-1:0]];

  // ---------------------------------------------------------------------------- cutter
  txd_job_t                      cut_jq;
  logic                          cut_chg_valid;
  ebt_tx_charge_t                cut_chg;
  logic                          ct_state_emit;
  logic           [         3:0] em_d;
  logic           [PortIdxW-1:0] rd_port;
  logic           [    CtxW-1:0] rd_ctx;
  logic           [PortIdxW-1:0] cur_wr_port;
  logic           [    CtxW-1:0] cur_wr_ctx;
  txd_buf_t                      eo_buf;

  ebt_txdma_cut #(
    .Cfg(Cfg)
  ) u_cut (
    .core_clk     (core_clk),
    .core_rst_n   (core_rst_n),
    .cont_head    (cont_head),
    .pend_head    (pend_head),
    .fin_valid    (fin_valid),
    .lk_hit       (lk_hit),
    .lk_idx       (lk_idx),
    .rd_port      (rd_port),
    .rd_ctx       (rd_ctx),
    .rd_live      (rd_live),
    .rd_fields    (rd_fields),
    .rd_cur       (rd_cur),
    .rd_desc_count(rd_desc_count),
    .rd_failed    (rd_failed),
    .cut_en       (cut_en),
    .cut_last     (cut_last),
    .cut_left     (cut_left),
    .cur_wr_en    (cur_wr_en),
    .cur_wr_port  (cur_wr_port),
    .cur_wr_ctx   (cur_wr_ctx),
    .cur_wr_d     (cur_wr_d),
    .cur_wr_off   (cur_wr_off),
    .row_rd_en    (row_rd_en),
    .row_rd_row   (row_rd_row),
    .row_rd_data  (row_rd_data),
    .cont_pop     (cont_pop),
    .jq_entry     (cut_jq),
    .chg_valid    (cut_chg_valid),
    .chg          (cut_chg),
    .eo_valid     (eo_valid),
    .eo_port      (eo_port),
    .eo_buf       (eo_buf),
    .ct_state_emit(ct_state_emit),
    .em_d         (em_d)
  );

  assign fb_eo_valid = eo_valid;
  assign fb_eo_func  = eo_buf.func;
  assign fb_eo_gen   = fn_gen[eo_buf.func[FIdxW-1:0]];

  ebt_txdma_ctx #(
    .Cfg(Cfg)
  ) u_ctx (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n),
    .alloc_en              (alloc_en),
    .alloc_port            (PortIdxW'(pend_head.port)),
    .alloc_fields          (alloc_fields),
    .alloc_found           (alloc_found),
    .alloc_idx             (alloc_idx),
    .row_wr_en             (row_wr_en),
    .row_wr_port           (PortIdxW'(pend_head.port)),
    .row_wr_ctx            (row_wr_ctx),
    .row_wr_row            (row_wr_row),
    .row_wr_data           (row_wr_data),
    .fin_live              (fin_live),
    .fin_free              (fin_free),
    .fin_port              (PortIdxW'(fin_port)),
    .fin_ctx               (fin_ctx),
    .fin_cur               (fin_cur),
    .fin_desc_count        (fin_cnt),
    .lk_port               (PortIdxW'(pend_head.port)),
    .lk_qid                (pend_head.job.qid),
    .lk_epoch              (pend_head.job.epoch),
    .lk_hit                (lk_hit),
    .lk_idx                (lk_idx),
    .rd_port               (rd_port),
    .rd_ctx                (rd_ctx),
    .rd_live               (rd_live),
    .rd_fields             (rd_fields),
    .rd_cur                (rd_cur),
    .rd_desc_count         (rd_desc_count),
    .rd_failed             (rd_failed),
    .drn_fail_valid        (drn_fail_valid),
    .drn_fail              (drn_fail),
    .off_fail_valid        (off_fail_valid),
    .off_fail              (off_fail),
    .cut_en                (cut_en),
    .cut_last              (cut_last),
    .cut_left              (cut_left),
    .cur_wr_en             (cur_wr_en),
    .cur_wr_port           (cur_wr_port),
    .cur_wr_ctx            (cur_wr_ctx),
    .cur_wr_d              (cur_wr_d),
    .cur_wr_off            (cur_wr_off),
    .row_rd_en             (row_rd_en),
    .row_rd_row            (row_rd_row),
    .row_rd_data           (row_rd_data),
    .qcfg_s0_valid         (qcfg_s0_valid),
    .qcfg_s0_op            (qcfg_s0_op),
    .qcfg_s0_qid           (qcfg_s0_qid),
    .qcfg_s0_port          (qcfg_s0_port),
    .txdma_txsched_ctx_free(txdma_txsched_ctx_free),
    .ctx_valid_o           (ctx_valid)
  );

  // ---------------------------------------------------------------------------- queues
  // Per port: requests open, the buffer queue (response buffers or cut pieces, never both
  // in one cycle), the job queue (fin or cutter, never both in one cycle) and the charge.
  logic     buf_in_ready[NumPorts];
  logic     jq_in_ready [NumPorts];
  txd_job_t jq_in;
  logic     jq_fin;
  logic     jq_ct;

  assign jq_fin = fin_valid;
  assign jq_ct  = cont_pop;
  assign jq_in  = jq_fin ? fin_jq : cut_jq;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic      buf_push_p;
    txd_bufq_t buf_in_p;
    txd_bufq_t buf_out_p;
    logic      jq_push;
    logic      chg_fin;
    logic      chg_ct;

    assign buf_push_p = (rsp_push && (pend_head.port == PORT_W'(p))) ||
                        (eo_valid && (eo_port == PORT_W'(p)));
    assign buf_in_p.b = eo_valid ? eo_buf : rsp_buf;
    assign buf_in_p.gen = eo_valid ? fb_eo_gen : fb_rsp_gen;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        pend_rsv[p] <= '0;
      end else begin
        pend_rsv[p] <= pend_rsv[p] + 2'(job_take && job_grant[p]) -
                       2'(pend_pop && (pend_head.port == PORT_W'(p)));
      end
    end

    ebt_fifo #(
      .Width($bits(txd_bufq_t)),
      .Depth(DescDepth)
    ) u_buf (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .in_valid  (buf_push_p),
      .in_ready  (buf_in_ready[p]),
      .in_data   (buf_in_p),
      .out_valid (buf_valid[p]),
      .out_ready (buf_ready[p]),
      .out_data  (buf_out_p),
      .fifo_count(desc_count[p])
    );

    assign buf_head[p] = buf_out_p.b;
    assign buf_gen[p] = buf_out_p.gen;

    assign jq_push = (jq_fin && (fin_port == PORT_W'(p))) ||
                     (jq_ct && (pend_head.port == PORT_W'(p)));

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        job_rsv[p] <= '0;
      end else begin
        job_rsv[p] <= job_rsv[p] + JobCntW'(job_take && job_grant[p]) -
                      JobCntW'(jq_valid[p] && jq_ready[p]);
      end
    end

    /* verilator lint_off PINCONNECTEMPTY */
    ebt_fifo #(
      .Width($bits(txd_job_t)),
      .Depth(JobDepth)
    ) u_jobq (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .in_valid  (jq_push),
      .in_ready  (jq_in_ready[p]),
      .in_data   (jq_in),
      .out_valid (jq_valid[p]),
      .out_ready (jq_ready[p]),
      .out_data  (jq_head[p]),
      .fifo_count()                 // fill level not needed
      /* verilator lint_on PINCONNECTEMPTY */
    );

    // Charge: a packet's when its descriptors are in, a segment's when it is cut.
    assign chg_fin = fin_valid && (fin_port == PORT_W'(p));
    assign chg_ct  = cut_chg_valid && (pend_head.port == PORT_W'(p));

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        txdma_txsched_charge_valid[p] <= 1'b0;
      end else begin
        txdma_txsched_charge_valid[p] <= chg_fin || chg_ct;
      end
    end

    always_ff @(posedge core_clk) begin
      if (chg_fin) begin
        txdma_txsched_charge[p] <= fin_chg;
      end else if (chg_ct) begin
        txdma_txsched_charge[p] <= cut_chg;
      end
    end
  end

  // Entries are reserved before they are requested; these readies and the allocation's
  // found are checked in the checker module.
  logic unused_ready;
  always_comb begin
    unused_ready = alloc_found ^ (^ctx_valid[0]) ^ ct_state_emit;
    for (int p = 0; p < NumPorts; p++) begin
      unused_ready = unused_ready ^ jq_in_ready[p] ^ buf_in_ready[p];
    end
  end

endmodule
