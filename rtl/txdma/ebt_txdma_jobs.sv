// ebt_txdma_jobs: job intake and descriptor collector of txdma.
// Function: takes the ports' jobs round robin (a job queue entry and room for 16 descriptors
//           reserved per job), sends one descriptor request per job, and collects the
//           responses (in request order): per job the first descriptor's offload fields and
//           index, the descriptor and non-zero buffer counts and the saturating length sum.
//           At the job's last (or stale) response it pushes the job with its meta into the
//           port's job queue and sends the charge; each non-zero buffer goes to the port's
//           buffer queue for the read walker.
// Latency:  grant to descriptor request valid 1 cycle; response to buffer queue output 2
//           cycles; last response to job queue output and charge 2 cycles.
// Handshakes: jobs, descriptor request and the queue outputs valid/ready; descriptor
//           responses and charges have no ready.
module ebt_txdma_jobs
  import ebt_pkg::*;
  import ebt_txdma_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports
) (
  input  logic             core_clk,
  input  logic             core_rst_n,
  // Jobs from txsched, per port
  input  logic             txsched_txdma_job_valid    [NumPorts],
  output logic             txsched_txdma_job_ready    [NumPorts],
  input  ebt_tx_job_t      txsched_txdma_job          [NumPorts],
  // Descriptor requests to dfetch
  output logic             txdma_dfetch_desc_req_valid,
  input  logic             txdma_dfetch_desc_req_ready,
  output ebt_tx_desc_req_t txdma_dfetch_desc_req,
  // Descriptor responses from dfetch (no ready)
  input  logic             dfetch_txdma_desc_rsp_valid,
  input  ebt_tx_desc_rsp_t dfetch_txdma_desc_rsp,
  // Charges to txsched, per port (no ready)
  output logic             txdma_txsched_charge_valid [NumPorts],
  output ebt_tx_charge_t   txdma_txsched_charge       [NumPorts],
  // Job queues to the drains, per port
  output logic             jq_valid                   [NumPorts],
  input  logic             jq_ready                   [NumPorts],
  output txd_job_t         jq_head                    [NumPorts],
  // Buffer queues to the read walker, per port
  output logic             buf_valid                  [NumPorts],
  input  logic             buf_ready                  [NumPorts],
  output txd_buf_t         buf_head                   [NumPorts]
);

  localparam int unsigned JobDepth = Cfg.tx_jobs_port;
  localparam int unsigned JobCntW = $clog2(JobDepth + 1);
  localparam int unsigned DescDepth = 2 * TXD_DESC_RSV;
  localparam int unsigned DescCntW = $clog2(DescDepth + 1);
  localparam int unsigned PendDepth = NumPorts * DescDepth / TXD_DESC_RSV;
  localparam int unsigned PortIdxW = ebt_cfg_pkg::idx_w(NumPorts);

  if (JobDepth < 2) begin : g_bad_jobs
    $error("ebt_txdma_jobs: tx_jobs_port must be at least 2");
  end

  // ---------------------------------------------------------------------------- job intake
  // A job is taken when the request register is free, a pending slot and room for 16
  // descriptors are free, and its port's job queue has a reserved entry for it.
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
  logic      [         1:0] pend_rsv        [NumPorts];
  logic      [DescCntW-1:0] desc_count      [NumPorts];
  logic      [NumPorts-1:0] desc_room;
  logic      [ JobCntW-1:0] job_rsv         [NumPorts];

  assign req_free = !txdma_dfetch_desc_req_valid || txdma_dfetch_desc_req_ready;

  for (genvar p = 0; p < NumPorts; p++) begin : g_req
    // Room for 16 more descriptors of the port beyond those already requested.
    assign desc_room[p] = (32'(desc_count[p]) + TXD_DESC_RSV * (32'(pend_rsv[p]) + 1)) <= DescDepth;
    assign job_req[p] = txsched_txdma_job_valid[p] && (job_rsv[p] != JobCntW'(JobDepth)) &&
                        desc_room[p];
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

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      txdma_dfetch_desc_req_valid <= 1'b0;
    end else if (req_free) begin
      txdma_dfetch_desc_req_valid <= job_take;
    end
  end

  always_ff @(posedge core_clk) begin
    if (job_take) begin
      txdma_dfetch_desc_req.qid   <= pend_in.job.qid;
      txdma_dfetch_desc_req.epoch <= pend_in.job.epoch;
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

  // ---------------------------------------------------------------------------- collector
  logic                              rsp_s0_valid;
  ebt_tx_desc_rsp_t                  rsp_s0;
  logic                              col_first;  // next response is the first of its job
  logic             [ PKT_LEN_W-1:0] col_len;
  logic             [DESC_CNT_W-1:0] col_cnt;
  logic             [DESC_CNT_W-1:0] col_nbufs;  // buffers of non-zero length so far
  logic             [DESC_CNT_W-1:0] col_nbufs_next;
  logic             [   PKT_LEN_W:0] col_len_sum;
  // Only the offload fields of the first descriptor are used.
  /* verilator lint_off UNUSEDSIGNAL */
  ebt_tx_desc_t                      col_desc0;  // first descriptor: offload fields
  logic             [RING_IDX_W-1:0] col_idx0;
  logic             [ PKT_LEN_W-1:0] col_len_next;
  logic             [DESC_CNT_W-1:0] col_cnt_next;
  ebt_tx_desc_t                      col_d0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [RING_IDX_W-1:0] col_i0;
  logic                              col_end;
  txd_job_t                          col_job;
  logic                              buf_push;
  logic                              buf_in_ready                                        [NumPorts];
  txd_buf_t                          buf_in;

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

  assign col_d0         = col_first ? rsp_s0.desc : col_desc0;
  assign col_i0         = col_first ? rsp_s0.idx : col_idx0;
  // The length saturates: a packet longer than the field can hold is still far over the
  // maximum frame, and txoff drops it as too long.
  assign col_len_sum    = {1'b0, (col_first ? '0 : col_len)} + (PKT_LEN_W + 1)'(rsp_s0.desc.len);
  assign col_len_next   = col_len_sum[PKT_LEN_W] ? '1 : col_len_sum[PKT_LEN_W-1:0];
  assign col_nbufs_next = (col_first ? '0 : col_nbufs) + DESC_CNT_W'(rsp_s0.desc.len != '0);
  assign col_cnt_next   = (col_first ? '0 : col_cnt) + 1'b1;
  assign col_end        = rsp_s0_valid && (rsp_s0.last || rsp_s0.stale);
  assign pend_pop       = col_end;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      col_first <= 1'b1;
      col_len   <= '0;
      col_cnt   <= '0;
      col_nbufs <= '0;
    end else if (rsp_s0_valid) begin
      col_nbufs <= col_nbufs_next;
      col_first <= col_end;
      col_len   <= col_len_next;
      col_cnt   <= col_cnt_next;
    end
  end

  always_ff @(posedge core_clk) begin
    if (rsp_s0_valid && col_first) begin
      col_desc0 <= rsp_s0.desc;
      col_idx0  <= rsp_s0.idx;
    end
  end

  always_comb begin
    col_job                = '0;
    col_job.meta.qid       = pend_head.job.qid;
    col_job.meta.func      = pend_head.job.func;
    col_job.meta.epoch     = pend_head.job.epoch;
    col_job.meta.seq       = pend_head.job.seq;
    col_job.meta.first_idx = col_i0;
    col_job.meta.flush     = rsp_s0.stale;
    col_job.has_data       = !rsp_s0.stale && (col_nbufs_next != '0);
    col_job.nbufs          = rsp_s0.stale ? '0 : col_nbufs_next;
    if (!rsp_s0.stale) begin
      col_job.meta.desc_count = col_cnt_next;
      col_job.meta.len        = col_len_next;
      col_job.meta.ip_csum    = col_d0.ip_csum;
      col_job.meta.l4_csum    = col_d0.l4_csum;
      col_job.meta.tso        = col_d0.tso;
      col_job.meta.vlan_ins   = col_d0.vlan_ins;
      col_job.meta.vlan_tci   = col_d0.vlan_tci;
      col_job.meta.mss        = col_d0.mss;
      col_job.meta.hdr_len    = col_d0.hdr_len;
    end
  end

  // Buffers of zero length carry no bytes and make no read.
  assign buf_push    = rsp_s0_valid && !rsp_s0.stale && (rsp_s0.desc.len != '0);
  assign buf_in.port = pend_head.port;
  assign buf_in.func = pend_head.job.func;
  assign buf_in.addr = rsp_s0.desc.addr;
  assign buf_in.len  = rsp_s0.desc.len;

  // Per port: requests open, and the port's buffer queue.
  for (genvar p = 0; p < NumPorts; p++) begin : g_buf
    logic buf_push_p;

    assign buf_push_p = buf_push && (pend_head.port == PORT_W'(p));

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        pend_rsv[p] <= '0;
      end else begin
        pend_rsv[p] <= pend_rsv[p] + 2'(job_take && job_grant[p]) -
                       2'(col_end && (pend_head.port == PORT_W'(p)));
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
      .in_data   (buf_in),
      .out_valid (buf_valid[p]),
      .out_ready (buf_ready[p]),
      .out_data  (buf_head[p]),
      .fifo_count(desc_count[p])
    );
  end

  // ---------------------------------------------------------------------------- job queues
  logic jq_in_ready[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic jq_push;

    assign jq_push = col_end && (pend_head.port == PORT_W'(p));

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
      .Width   ($bits(txd_job_t)),
      .Depth   (JobDepth),
      .RamBased(1'b1)
    ) u_jobq (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .in_valid  (jq_push),
      .in_ready  (jq_in_ready[p]),
      .in_data   (col_job),
      .out_valid (jq_valid[p]),
      .out_ready (jq_ready[p]),
      .out_data  (jq_head[p]),
      .fifo_count()                 // fill level not needed
      /* verilator lint_on PINCONNECTEMPTY */
    );

    // Charge: the packet's bytes once all its descriptors are read.
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        txdma_txsched_charge_valid[p] <= 1'b0;
      end else begin
        txdma_txsched_charge_valid[p] <= jq_push && !rsp_s0.stale;
      end
    end

    always_ff @(posedge core_clk) begin
      if (jq_push) begin
        txdma_txsched_charge[p].qid      <= pend_head.job.qid;
        txdma_txsched_charge[p].func     <= pend_head.job.func;
        txdma_txsched_charge[p].bytes    <= col_len_next;
        txdma_txsched_charge[p].hold     <= 1'b0;
        txdma_txsched_charge[p].seg_more <= 1'b0;
        txdma_txsched_charge[p].ctx_rel  <= 1'b0;
      end
    end

  end

  // Entries are reserved before they are requested; these readies and the pending queue's
  // valid are checked in the checker module and are otherwise unused.
  logic unused_ready;
  always_comb begin
    unused_ready = pend_out_valid;
    for (int p = 0; p < NumPorts; p++) begin
      unused_ready = unused_ready ^ jq_in_ready[p] ^ buf_in_ready[p];
    end
  end

endmodule
