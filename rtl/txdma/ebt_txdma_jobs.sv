// ebt_txdma_jobs: job intake and descriptor collector of txdma.
// Function: takes the ports' jobs round robin (a job queue entry and room for 16 buffers
//           reserved per job) and asks dfetch for the descriptors of each packet job. The
//           collector takes the responses in request order: per job the first descriptor's
//           offload fields, the counts and the length sum; each non-zero buffer goes to the
//           port's buffer queue. A probe whose first descriptor has tso allocates a
//           segmentation context (ebt_txdma_ctx), stores the descriptors there and passes on
//           only the first segment's bytes; its end (stage fin) checks the send's limits.
//           A continuation job is cut from its context by ebt_txdma_cut: min(mss, bytes
//           left), one piece per descriptor from the cursor into the buffer queue. Each job
//           ends with its job-queue entry and, in job order, its charge.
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
  localparam int unsigned           NumPorts = Cfg.num_ports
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
  input  logic                           fin_lk_stop,
  // Job queues to the drains, per port
  output logic                           jq_valid                   [NumPorts],
  input  logic                           jq_ready                   [NumPorts],
  output txd_job_t                       jq_head                    [NumPorts],
  // Buffer queues to the read walker, per port
  output logic                           buf_valid                  [NumPorts],
  input  logic                           buf_ready                  [NumPorts],
  output txd_buf_t                       buf_head                   [NumPorts]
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
  localparam int unsigned MaxFrame = Cfg.max_frame_bytes;
  localparam int unsigned VlanB = 4;  // bytes of an inserted VLAN tag

  if (JobDepth < 2) begin : g_bad_jobs
    $error("ebt_txdma_jobs: tx_jobs_port must be at least 2");
  end
  if (TSO_MAX_SEND != (1 << PKT_LEN_W) - 1) begin : g_bad_max_send
    $error("ebt_txdma_jobs: the send limit is checked as the length field's overflow");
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
  logic                              alloc_en;
  txd_ctx_t                          alloc_fields;
  logic                              alloc_found;
  logic             [      CtxW-1:0] alloc_idx;
  logic                              row_wr_en;
  logic             [      CtxW-1:0] row_wr_ctx;
  logic             [           3:0] row_wr_row;
  txd_row_t                          row_wr_data;
  logic                              fin_live;
  logic                              fin_free;
  txd_cur_t                          fin_cur;
  logic                              lk_hit;
  logic             [      CtxW-1:0] lk_idx;
  logic                              rd_live;
  txd_ctx_t                          rd_fields;
  txd_cur_t                          rd_cur;
  logic             [DESC_CNT_W-1:0] rd_desc_count;
  logic                              cut_en;
  logic                              cut_last;
  logic             [ PKT_LEN_W-1:0] cut_left;
  logic                              cur_wr_en;
  logic             [           3:0] cur_wr_d;
  logic             [ BUF_LEN_W-1:0] cur_wr_off;
  logic                              row_rd_en;
  logic             [           3:0] row_rd_row;
  txd_row_t                          row_rd_data;
  logic             [    NumCtx-1:0] ctx_valid                                           [NumPorts];

  // ---------------------------------------------------------------------------- collector
  // Stage rsp_s0: the registered response, taken by the job at the pending queue's head.
  logic                              rsp_s0_valid;
  ebt_tx_desc_rsp_t                  rsp_s0;
  logic                              col_first;  // next response is the first of its job
  logic             [ PKT_LEN_W-1:0] col_len;
  logic                              col_ov;  // the length sum overflowed the field
  logic             [DESC_CNT_W-1:0] col_cnt;
  logic             [DESC_CNT_W-1:0] col_nbufs;  // buffers pushed so far
  // Only the offload fields of the first descriptor are used.
  /* verilator lint_off UNUSEDSIGNAL */
  ebt_tx_desc_t                      col_desc0;
  ebt_tx_desc_t                      col_d0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [RING_IDX_W-1:0] col_idx0;
  logic             [RING_IDX_W-1:0] col_i0;
  logic             [ PKT_LEN_W-1:0] col_len_next;
  logic             [   PKT_LEN_W:0] col_len_sum;
  logic                              col_ov_next;
  logic             [DESC_CNT_W-1:0] col_cnt_next;
  logic             [DESC_CNT_W-1:0] col_nbufs_next;
  logic                              col_end;
  // Large send of the job being collected
  logic                              col_tso;  // the first descriptor has tso
  logic                              col_ctx_on;  // a context is allocated to the job
  logic             [      CtxW-1:0] col_ctx;
  logic                              col_lim;  // mss and header length within the limits
  logic             [ PKT_LEN_W-1:0] col_target;  // bytes of a full first segment
  logic             [           3:0] col_cur_d;  // cursor after the first segment
  logic             [ BUF_LEN_W-1:0] col_cur_off;
  logic                              tso_now;
  logic                              ctx_on_now;
  logic             [      CtxW-1:0] ctx_now;
  logic                              lim_now;
  logic                              lim_first;
  logic             [ PKT_LEN_W-1:0] target_now;
  logic             [ PKT_LEN_W-1:0] sum_before;
  logic                              below;
  logic             [ PKT_LEN_W-1:0] room;
  logic             [ BUF_LEN_W-1:0] piece;
  logic                              push_ok;
  logic                              crosses;
  logic                              rsp_push;
  txd_buf_t                          rsp_buf;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rsp_s0_valid <= 1'b0;
    end else begin
      rsp_s0_valid <= dfetch_txdma_desc_rsp_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (dfetch_txdma_desc_rsp_valid) begin
      rsp_s0 <= dfetch_txdma_desc_rsp;
    end
  end

  assign col_d0 = col_first ? rsp_s0.desc : col_desc0;
  assign col_i0 = col_first ? rsp_s0.idx : col_idx0;
  // The length saturates: a packet longer than the field can hold is still far over the
  // maximum frame, and txoff drops it as too long; a large send that long is refused.
  assign sum_before = col_first ? '0 : col_len;
  assign col_len_sum = {1'b0, sum_before} + (PKT_LEN_W + 1)'(rsp_s0.desc.len);
  assign col_len_next = col_len_sum[PKT_LEN_W] ? '1 : col_len_sum[PKT_LEN_W-1:0];
  assign col_ov_next = col_len_sum[PKT_LEN_W] || (!col_first && col_ov);
  assign col_cnt_next = (col_first ? '0 : col_cnt) + 1'b1;
  assign col_nbufs_next = (col_first ? '0 : col_nbufs) + DESC_CNT_W'(rsp_push);
  assign col_end = rsp_s0_valid && (rsp_s0.last || rsp_s0.stale);
  assign pend_pop = col_end || cont_pop;

  // First segment of a large send: hdr_len + mss bytes from the packet's start, fewer when
  // the packet ends first. The first descriptor's limits decide whether any read is made.
  assign lim_first = (rsp_s0.desc.mss >= MSS_W'(TSO_MIN_MSS)) &&
                     (rsp_s0.desc.hdr_len >= HDR_LEN_W'(TSO_MIN_HDR)) &&
                     ((PKT_LEN_W'(rsp_s0.desc.hdr_len) + PKT_LEN_W'(rsp_s0.desc.mss) +
                       (rsp_s0.desc.vlan_ins ? PKT_LEN_W'(VlanB) : '0)) <= PKT_LEN_W'(MaxFrame));
  assign tso_now = col_first ? (rsp_s0.desc.tso && !rsp_s0.stale) : col_tso;
  assign ctx_on_now = col_first ? alloc_en : col_ctx_on;
  assign ctx_now = col_first ? alloc_idx : col_ctx;
  assign lim_now = col_first ? lim_first : col_lim;
  assign target_now = col_first ? (PKT_LEN_W'(rsp_s0.desc.hdr_len) + PKT_LEN_W'(rsp_s0.desc.mss)) :
                      col_target;
  assign below = (sum_before < target_now);
  assign room = target_now - sum_before;
  assign crosses = tso_now && below && (PKT_LEN_W'(rsp_s0.desc.len) >= room);
  always_comb begin
    if (!tso_now) begin
      piece = rsp_s0.desc.len;
    end else if (!below) begin
      piece = '0;
    end else if (crosses) begin
      piece = BUF_LEN_W'(room);
    end else begin
      piece = rsp_s0.desc.len;
    end
  end
  // A tso packet that is not a probe holds no context and is refused without reads.
  assign push_ok = !tso_now || (ctx_on_now && lim_now);

  // Allocation: a probe's first descriptor with tso (a free context always exists, since
  // the scheduler's credits never exceed the free contexts).
  assign alloc_en = rsp_s0_valid && col_first && rsp_s0.desc.tso && !rsp_s0.stale &&
                    pend_head.job.probe && !cont_head;
  assign alloc_fields.qid = pend_head.job.qid;
  assign alloc_fields.epoch = pend_head.job.epoch;
  assign alloc_fields.func = pend_head.job.func;
  assign alloc_fields.first_idx = rsp_s0.idx;
  assign alloc_fields.ip_csum = rsp_s0.desc.ip_csum;
  assign alloc_fields.l4_csum = rsp_s0.desc.l4_csum;
  assign alloc_fields.vlan_ins = rsp_s0.desc.vlan_ins;
  assign alloc_fields.vlan_tci = rsp_s0.desc.vlan_tci;
  assign alloc_fields.mss = rsp_s0.desc.mss;
  assign alloc_fields.hdr_len = rsp_s0.desc.hdr_len;

  // Every descriptor of a send with a context is kept, zero-length ones included.
  assign row_wr_en = rsp_s0_valid && !rsp_s0.stale && ctx_on_now;
  assign row_wr_ctx = ctx_now;
  assign row_wr_row = 4'(col_cnt_next - 1'b1);
  assign row_wr_data.addr = rsp_s0.desc.addr;
  assign row_wr_data.len = rsp_s0.desc.len;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      col_first <= 1'b1;
      col_len   <= '0;
      col_ov    <= 1'b0;
      col_cnt   <= '0;
      col_nbufs <= '0;
    end else if (rsp_s0_valid) begin
      col_nbufs <= col_nbufs_next;
      col_first <= col_end;
      col_len   <= col_len_next;
      col_ov    <= col_ov_next;
      col_cnt   <= col_cnt_next;
    end
  end

  always_ff @(posedge core_clk) begin
    if (rsp_s0_valid && col_first) begin
      col_desc0  <= rsp_s0.desc;
      col_idx0   <= rsp_s0.idx;
      col_tso    <= tso_now;
      col_ctx_on <= alloc_en;
      col_ctx    <= alloc_idx;
      col_lim    <= lim_first;
      col_target <= target_now;
    end
    if (rsp_s0_valid && crosses) begin
      col_cur_d   <= 4'(col_cnt_next - 1'b1);
      col_cur_off <= BUF_LEN_W'(room);
    end
  end

  // Buffers of zero length carry no bytes and make no read.
  // Same as piece != 0, without the subtract in the enable: a crossing buffer's piece is
  // the non-zero room before the end of the first segment.
  assign rsp_push     = rsp_s0_valid && !rsp_s0.stale && (rsp_s0.desc.len != '0) && push_ok &&
                        (!tso_now || below);
  assign rsp_buf.port = pend_head.port;
  assign rsp_buf.func = pend_head.job.func;
  assign rsp_buf.addr = rsp_s0.desc.addr;
  assign rsp_buf.len = piece;

  // ---------------------------------------------------------------------------- fin
  // Stage fin: the job's last response is in; decide the meta, the charge and the context.
  logic                            fin_valid;
  logic           [    PORT_W-1:0] fin_port;
  ebt_tx_job_t                     fin_job;
  logic                            fin_stale;
  /* verilator lint_off UNUSEDSIGNAL */
  ebt_tx_desc_t                    fin_d0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [RING_IDX_W-1:0] fin_idx0;
  logic           [DESC_CNT_W-1:0] fin_cnt;
  logic           [ PKT_LEN_W-1:0] fin_len;
  logic                            fin_ov;
  logic           [DESC_CNT_W-1:0] fin_nbufs;
  logic                            fin_tso;
  logic                            fin_ctx_on;
  logic           [      CtxW-1:0] fin_ctx;
  logic                            fin_lim;
  logic           [ PKT_LEN_W-1:0] fin_target;
  logic           [           3:0] fin_cur_d;
  logic           [ BUF_LEN_W-1:0] fin_cur_off;
  logic                            fin_kill;
  logic           [   EPOCH_W-1:0] fin_epoch_q;  // the queue's epoch at the last response
  logic                            fin_stop_q;  // the queue's stop bit at the last response
  logic                            qcfg_s1_free;  // queue operation of the previous cycle
  logic           [     QID_W-1:0] qcfg_s1_qid;
  logic                            fin_good;
  logic                            fin_single;
  txd_job_t                        fin_jq;
  ebt_tx_charge_t                  fin_chg;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fin_valid <= 1'b0;
    end else begin
      fin_valid <= col_end;
    end
  end

  always_ff @(posedge core_clk) begin
    if (col_end) begin
      fin_port    <= pend_head.port;
      fin_epoch_q <= fin_lk_epoch;
      fin_stop_q  <= fin_lk_stop;
      fin_job     <= pend_head.job;
      fin_stale   <= rsp_s0.stale;
      fin_d0      <= col_d0;
      fin_idx0    <= col_i0;
      fin_cnt     <= col_cnt_next;
      fin_len     <= col_len_next;
      fin_ov      <= col_ov_next;
      fin_nbufs   <= col_nbufs_next;
      fin_tso     <= tso_now;
      fin_ctx_on  <= ctx_on_now;
      fin_ctx     <= ctx_now;
      fin_lim     <= lim_now;
      fin_target  <= target_now;
      fin_cur_d   <= crosses ? 4'(col_cnt_next - 1'b1) : col_cur_d;
      fin_cur_off <= crosses ? BUF_LEN_W'(room) : col_cur_off;
    end
  end

  // A queue operation since the grant (seen as a changed epoch or a stop, or in this very
  // cycle) means no one would free the context later: the send is dropped here.
  // The queue state is looked up with the last response (it changes the cycle after a
  // queue operation's stage s0), so the operations of that cycle and the next are compared
  // here directly.
  assign fin_lk_qid = pend_head.job.qid;
  assign fin_kill = (fin_epoch_q != fin_job.epoch) || fin_stop_q ||
                    (qcfg_s0_valid && (qcfg_s0_op != QOP_ENABLE) && (qcfg_s0_qid == fin_job.qid)) ||
                    (qcfg_s1_free && (qcfg_s1_qid == fin_job.qid));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      qcfg_s1_free <= 1'b0;
    end else begin
      qcfg_s1_free <= qcfg_s0_valid && (qcfg_s0_op != QOP_ENABLE);
    end
  end

  always_ff @(posedge core_clk) begin
    if (qcfg_s0_valid) begin
      qcfg_s1_qid <= qcfg_s0_qid;
    end
  end
  // TSO_MAX_SEND is the largest length the field holds: the overflow flag checks it.
  assign fin_good     = fin_lim && !fin_ov && (fin_len > PKT_LEN_W'(fin_d0.hdr_len));
  assign fin_single   = (fin_len <= fin_target);

  assign fin_live     = fin_valid && fin_ctx_on && fin_good && !fin_kill && !fin_single;
  assign fin_free     = fin_valid && fin_ctx_on && !fin_live;
  assign fin_cur.left = fin_len - fin_target;
  assign fin_cur.d    = fin_cur_d;
  assign fin_cur.off  = fin_cur_off;

  always_comb begin
    fin_jq                = '0;
    fin_jq.meta.qid       = fin_job.qid;
    fin_jq.meta.func      = fin_job.func;
    fin_jq.meta.epoch     = fin_job.epoch;
    fin_jq.meta.seq       = fin_job.seq;
    fin_jq.meta.first_idx = fin_idx0;
    fin_chg               = '0;
    fin_chg.qid           = fin_job.qid;
    fin_chg.func          = fin_job.func;
    fin_chg.hold          = fin_job.probe;
    fin_chg.ctx_rel       = fin_job.probe;
    if (fin_stale) begin
      fin_jq.meta.flush = 1'b1;
    end else begin
      fin_jq.meta.desc_count = fin_cnt;
      fin_jq.meta.len        = fin_len;
      fin_jq.meta.ip_csum    = fin_d0.ip_csum;
      fin_jq.meta.l4_csum    = fin_d0.l4_csum;
      fin_jq.meta.tso        = fin_d0.tso;
      fin_jq.meta.vlan_ins   = fin_d0.vlan_ins;
      fin_jq.meta.vlan_tci   = fin_d0.vlan_tci;
      fin_jq.meta.mss        = fin_d0.mss;
      fin_jq.meta.hdr_len    = fin_d0.hdr_len;
      fin_jq.nbufs           = fin_nbufs;
      fin_jq.has_data        = (fin_nbufs != '0);
      fin_chg.bytes          = fin_len;
      if (fin_tso && (!fin_ctx_on || !fin_good)) begin
        // Refused: no data follows (reads already made are discarded by the drain).
        fin_jq.meta.tso_bad = 1'b1;
      end else if (fin_tso && fin_kill) begin
        fin_jq.meta.flush = 1'b1;
        fin_chg.bytes     = '0;
      end else if (fin_tso) begin
        fin_jq.meta.seg       = 1'b1;
        fin_jq.meta.seg_first = 1'b1;
        fin_jq.meta.seg_last  = fin_single;
        fin_jq.meta.ctx       = TSO_CTX_W'(fin_ctx);
        fin_jq.meta.len       = fin_single ? fin_len : fin_target;
        fin_chg.bytes         = fin_jq.meta.len;
        fin_chg.seg_more      = !fin_single;
        fin_chg.ctx_rel       = fin_single;
      end
    end
  end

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
    logic     buf_push_p;
    txd_buf_t buf_in_p;
    logic     jq_push;
    logic     chg_fin;
    logic     chg_ct;

    assign buf_push_p = (rsp_push && (pend_head.port == PORT_W'(p))) ||
                        (eo_valid && (eo_port == PORT_W'(p)));
    assign buf_in_p = eo_valid ? eo_buf : rsp_buf;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        pend_rsv[p] <= '0;
      end else begin
        pend_rsv[p] <= pend_rsv[p] + 2'(job_take && job_grant[p]) -
                       2'(pend_pop && (pend_head.port == PORT_W'(p)));
      end
    end

    ebt_fifo #(
      .Width($bits(txd_buf_t)),
      .Depth(DescDepth)
    ) u_buf (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .in_valid  (buf_push_p),
      .in_ready  (buf_in_ready[p]),
      .in_data   (buf_in_p),
      .out_valid (buf_valid[p]),
      .out_ready (buf_ready[p]),
      .out_data  (buf_head[p]),
      .fifo_count(desc_count[p])
    );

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

  // Entries are reserved before they are requested; these readies, the pending queue's
  // valid and the allocation's found are checked in the checker module.
  logic unused_ready;
  always_comb begin
    unused_ready = pend_out_valid ^ alloc_found ^ (^ctx_valid[0]) ^ ct_state_emit ^ fin_job.cont;
    for (int p = 0; p < NumPorts; p++) begin
      unused_ready = unused_ready ^ jq_in_ready[p] ^ buf_in_ready[p];
    end
  end

endmodule
