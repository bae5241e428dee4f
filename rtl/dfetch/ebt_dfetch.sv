// ebt_dfetch: descriptor fetcher, batched prefetch into per-queue descriptor caches.
// Function: keeps producer, fetch, valid and consumer indices of every TX and RX queue in a
//           state RAM (ebt_dfetch_engine), a work list of queues needing a fetch (RAM FIFO,
//           one entry per queue by a pending bit), reads of up to 8 descriptors that never
//           cross the ring end or 4 KB, Cfg.desc_rd_outst tags returning in any order
//           (ebt_dfetch_tags), TX and RX caches of 16 slots per queue (ebt_dfetch_stream),
//           packet availability per port to txsched, descriptor counts to rxdma, read-out
//           streams to txdma and rxdma, error reports and drain acknowledgements to qm.
// Latency:  doorbell accepted to AR valid: 10 cycles on an idle unit (8 on Compact, whose
//           work list is in flops); last R beat to avail valid: about 6 cycles.
// Handshakes: as in the interface specification: valid/ready on doorbell, AR, avail,
//           requests and errors; no ready on configuration, R, responses and acks.
module ebt_dfetch
  import ebt_pkg::*;
  import ebt_dfetch_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           DataW    = Cfg.data_w
) (
  input  logic                         core_clk,
  input  logic                         core_rst_n,
  // Queue configuration pushes from qm (no ready)
  input  logic                         qm_all_qcfg_valid,
  input  ebt_qcfg_t                    qm_all_qcfg,
  // Doorbells from qm
  input  logic                         qm_dfetch_fetch_valid,
  output logic                         qm_dfetch_fetch_ready,
  input  ebt_fetch_req_t               qm_dfetch_fetch,
  // AXI read client: address
  output logic                         dfetch_axi_ar_valid,
  input  logic                         dfetch_axi_ar_ready,
  output ebt_axi_req_t                 dfetch_axi_ar,
  // AXI read client: data (no ready)
  input  logic                         axi_dfetch_r_valid,
  input  logic             [DataW-1:0] axi_dfetch_r_data,
  input  ebt_axi_rinfo_t               axi_dfetch_r,
  // TX packet availability to txsched, per port
  output logic                         dfetch_txsched_avail_valid [NumPorts],
  input  logic                         dfetch_txsched_avail_ready [NumPorts],
  output ebt_tx_avail_t                dfetch_txsched_avail       [NumPorts],
  // TX descriptor read by txdma
  input  logic                         txdma_dfetch_desc_req_valid,
  output logic                         txdma_dfetch_desc_req_ready,
  input  ebt_tx_desc_req_t             txdma_dfetch_desc_req,
  output logic                         dfetch_txdma_desc_rsp_valid,
  output ebt_tx_desc_rsp_t             dfetch_txdma_desc_rsp,
  // RX descriptor availability to rxdma
  output logic                         dfetch_rxdma_avail_valid,
  input  logic                         dfetch_rxdma_avail_ready,
  output ebt_rx_avail_t                dfetch_rxdma_avail,
  // RX descriptor read by rxdma
  input  logic                         rxdma_dfetch_desc_req_valid,
  output logic                         rxdma_dfetch_desc_req_ready,
  input  ebt_rx_desc_req_t             rxdma_dfetch_desc_req,
  output logic                         dfetch_rxdma_desc_rsp_valid,
  output ebt_rx_desc_rsp_t             dfetch_rxdma_desc_rsp,
  // Queue error reports to qm
  output logic                         dfetch_qm_qerr_valid,
  input  logic                         dfetch_qm_qerr_ready,
  output ebt_qerr_t                    dfetch_qm_qerr,
  // Drain acknowledgement to qm (no ready)
  output logic                         dfetch_qm_qack_valid,
  output ebt_qack_t                    dfetch_qm_qack
);

  localparam int unsigned NumTxq = Cfg.num_txq;
  localparam int unsigned NumQ = 2 * NumTxq;
  localparam int unsigned QW = ebt_cfg_pkg::idx_w(NumTxq);
  localparam int unsigned BeatB = DataW / 8;
  localparam int unsigned BeatLg = $clog2(BeatB);
  localparam int unsigned TxLanes = DataW / (TX_DESC_BYTES * 8);
  localparam int unsigned RxLanes = DataW / (RX_DESC_BYTES * 8);
  localparam int unsigned TxRowW = QW + DF_SLOT_W - $clog2(TxLanes);
  localparam int unsigned RxRowW = QW + DF_SLOT_W - $clog2(RxLanes);
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned WorkRam = (NumQ * DF_QX_W > 4096) ? 1 : 0;

  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_dfetch: inconsistent configuration");
  end
  if (TxLanes < 1 || BeatB > 64) begin : g_bad_width
    $error("ebt_dfetch: data width must be 128 to 512 bits");
  end

  // Room for the events in flight behind a room check (engine s1, s2 and one more).
  function automatic logic has_room(logic [OutCntW-1:0] cnt);
    return cnt <= OutCntW'(OutDepth - 4);
  endfunction

  // ------------------------------------------------------------------ configuration
  // qm sends at most one push every 8 cycles; the engine always takes it the next cycle.
  logic      qcfg_valid_s0;
  ebt_qcfg_t qcfg_s0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      qcfg_valid_s0 <= 1'b0;
    end else begin
      qcfg_valid_s0 <= qm_all_qcfg_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (qm_all_qcfg_valid) begin
      qcfg_s0 <= qm_all_qcfg;
    end
  end

  // ------------------------------------------------------------------ work list
  logic                      work_push;
  logic [       DF_QX_W-1:0] work_push_qx;
  logic                      work_valid;
  logic                      work_ready;
  logic [       DF_QX_W-1:0] work_qx;
  logic                      work_in_ready;
  logic [$clog2(NumQ+1)-1:0] work_count;

  // Each queue is listed at most once (pending bit), so NumQ entries never fill.
  ebt_fifo #(
    .Width   (DF_QX_W),
    .Depth   (NumQ),
    .RamBased(WorkRam[0])
  ) u_work (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .in_valid  (work_push),
    .in_ready  (work_in_ready),
    .in_data   (work_push_qx),
    .out_valid (work_valid),
    .out_ready (work_ready),
    .out_data  (work_qx),
    .fifo_count(work_count)
  );

  // ------------------------------------------------------------------ tag table
  logic                   alloc_ok;
  logic    [DF_TAG_W-1:0] alloc_tag;
  logic                   alloc_take;
  logic                   rel_valid;
  logic    [DF_TAG_W-1:0] rel_tag;
  logic                   act_valid;
  df_act_t                act;
  logic                   stale_valid;
  logic    [ DF_QX_W-1:0] stale_qx;
  logic    [ DF_QX_W-1:0] busy_qx;
  logic                   busy;
  logic    [ TxLanes-1:0] txc_wr_en;
  logic    [  TxRowW-1:0] txc_wr_row;
  logic    [ RxLanes-1:0] rxc_wr_en;
  logic    [  RxRowW-1:0] rxc_wr_row;
  logic    [   DataW-1:0] cache_wr_data;
  logic                   ret_valid;
  logic                   ret_ready;
  df_ev_t                 ret_ev;

  ebt_dfetch_tags #(
    .Cfg(Cfg)
  ) u_tags (
    .core_clk          (core_clk),
    .core_rst_n        (core_rst_n),
    .alloc_ok          (alloc_ok),
    .alloc_tag         (alloc_tag),
    .alloc_take        (alloc_take),
    .rel_valid         (rel_valid),
    .rel_tag           (rel_tag),
    .act_valid         (act_valid),
    .act               (act),
    .stale_valid       (stale_valid),
    .stale_qx          (stale_qx),
    .busy_qx           (busy_qx),
    .busy              (busy),
    .axi_dfetch_r_valid(axi_dfetch_r_valid),
    .axi_dfetch_r_data (axi_dfetch_r_data),
    .axi_dfetch_r      (axi_dfetch_r),
    .txc_wr_en         (txc_wr_en),
    .txc_wr_row        (txc_wr_row),
    .rxc_wr_en         (rxc_wr_en),
    .rxc_wr_row        (rxc_wr_row),
    .cache_wr_data     (cache_wr_data),
    .ret_valid         (ret_valid),
    .ret_ready         (ret_ready),
    .ret_ev            (ret_ev)
  );

  // ------------------------------------------------------------------ streams
  logic                     txjob_push;
  df_job_t                  txjob;
  logic                     txjob_room;
  logic                     rxjob_push;
  df_job_t                  rxjob;
  logic                     rxjob_room;
  logic    [   DF_QX_W-1:0] qry_qx;
  logic                     tx_qry_hit;
  logic                     rx_qry_hit;
  logic    [RING_IDX_W-1:0] tx_qry_start;
  logic    [RING_IDX_W-1:0] rx_qry_start;
  logic                     qry_hit;
  logic    [RING_IDX_W-1:0] qry_start;
  logic                     tx_idle;
  logic                     rx_idle;
  logic    [         127:0] tx_rsp_desc;
  logic    [          63:0] rx_rsp_desc;
  logic    [RING_IDX_W-1:0] tx_rsp_idx;
  logic    [RING_IDX_W-1:0] rx_rsp_idx;
  logic                     tx_rsp_last;
  logic                     rx_rsp_last;
  logic                     tx_rsp_stale;
  logic                     rx_rsp_stale;

  ebt_dfetch_stream #(
    .Lanes(TxLanes),
    .LaneW(TX_DESC_BYTES * 8),
    .NumQ (NumTxq)
  ) u_tx_stream (
    .core_clk  (core_clk),
    .core_rst_n(core_rst_n),
    .wr_en     (txc_wr_en),
    .wr_row    (txc_wr_row),
    .wr_data   (cache_wr_data),
    .job_push  (txjob_push),
    .job       (txjob),
    .job_room  (txjob_room),
    .rsp_valid (dfetch_txdma_desc_rsp_valid),
    .rsp_desc  (tx_rsp_desc),
    .rsp_idx   (tx_rsp_idx),
    .rsp_last  (tx_rsp_last),
    .rsp_stale (tx_rsp_stale),
    .qry_qx    (qry_qx),
    .qry_hit   (tx_qry_hit),
    .qry_start (tx_qry_start),
    .idle      (tx_idle)
  );

  ebt_dfetch_stream #(
    .Lanes(RxLanes),
    .LaneW(RX_DESC_BYTES * 8),
    .NumQ (NumTxq)
  ) u_rx_stream (
    .core_clk  (core_clk),
    .core_rst_n(core_rst_n),
    .wr_en     (rxc_wr_en),
    .wr_row    (rxc_wr_row),
    .wr_data   (cache_wr_data),
    .job_push  (rxjob_push),
    .job       (rxjob),
    .job_room  (rxjob_room),
    .rsp_valid (dfetch_rxdma_desc_rsp_valid),
    .rsp_desc  (rx_rsp_desc),
    .rsp_idx   (rx_rsp_idx),
    .rsp_last  (rx_rsp_last),
    .rsp_stale (rx_rsp_stale),
    .qry_qx    (qry_qx),
    .qry_hit   (rx_qry_hit),
    .qry_start (rx_qry_start),
    .idle      (rx_idle)
  );

  // A queue has jobs in one direction's stream only.
  assign qry_hit                     = tx_qry_hit || rx_qry_hit;
  assign qry_start                   = tx_qry_hit ? tx_qry_start : rx_qry_start;

  assign dfetch_txdma_desc_rsp.desc  = ebt_tx_desc_t'(tx_rsp_desc);
  assign dfetch_txdma_desc_rsp.idx   = tx_rsp_idx;
  assign dfetch_txdma_desc_rsp.last  = tx_rsp_last;
  assign dfetch_txdma_desc_rsp.stale = tx_rsp_stale;
  assign dfetch_rxdma_desc_rsp.desc  = ebt_rx_desc_t'(rx_rsp_desc);
  assign dfetch_rxdma_desc_rsp.idx   = rx_rsp_idx;
  assign dfetch_rxdma_desc_rsp.last  = rx_rsp_last;

  // ------------------------------------------------------------------ output FIFOs
  logic                       rd_valid;
  df_rd_t                     rd;
  logic                       txavail_push;
  logic        [  PORT_W-1:0] txavail_port;
  df_txavail_t                txavail;
  logic                       rxavail_push;
  df_avail_t                  rxavail;
  logic                       qerr_push;
  ebt_qerr_t                  qerr;
  logic                       ack_arm;
  logic        [ DF_QX_W-1:0] ack_arm_qx;
  logic                       rd_room;
  logic                       ret_room;
  logic        [NumPorts-1:0] txav_room;
  logic        [NumPorts-1:0] txav_empty;
  logic                       rxav_room;
  logic                       rxav_in_ready;
  logic        [ OutCntW-1:0] rxav_count;
  logic                       qerr_room;
  logic                       qerr_in_ready;
  logic        [ OutCntW-1:0] qerr_count;
  df_avail_t                  rxav_out;

  ebt_fifo #(
    .Width($bits(df_avail_t)),
    .Depth(OutDepth)
  ) u_rxavail (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .in_valid  (rxavail_push),
    .in_ready  (rxav_in_ready),
    .in_data   (rxavail),
    .out_valid (dfetch_rxdma_avail_valid),
    .out_ready (dfetch_rxdma_avail_ready),
    .out_data  (rxav_out),
    .fifo_count(rxav_count)
  );

  assign dfetch_rxdma_avail.qid   = rxav_out.qid;
  assign dfetch_rxdma_avail.count = rxav_out.cnt;
  assign dfetch_rxdma_avail.last  = rxav_out.last;
  assign rxav_room                = has_room(rxav_count);

  ebt_fifo #(
    .Width($bits(ebt_qerr_t)),
    .Depth(OutDepth)
  ) u_qerr (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .in_valid  (qerr_push),
    .in_ready  (qerr_in_ready),
    .in_data   (qerr),
    .out_valid (dfetch_qm_qerr_valid),
    .out_ready (dfetch_qm_qerr_ready),
    .out_data  (dfetch_qm_qerr),
    .fifo_count(qerr_count)
  );

  assign qerr_room = has_room(qerr_count);

  // TX availability: one FIFO entry per retired read, expanded to one event per packet.
  for (genvar p = 0; p < NumPorts; p++) begin : g_txav
    logic                       av_valid;
    logic                       av_pop;
    df_txavail_t                av_out;
    logic                       av_in_ready;
    logic        [ OutCntW-1:0] av_count;
    logic        [DF_CNT_W-1:0] av_sent;

    ebt_fifo #(
      .Width($bits(df_txavail_t)),
      .Depth(OutDepth)
    ) u_txavail (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .in_valid  (txavail_push && (txavail_port == PORT_W'(p))),
      .in_ready  (av_in_ready),
      .in_data   (txavail),
      .out_valid (av_valid),
      .out_ready (av_pop),
      .out_data  (av_out),
      .fifo_count(av_count)
    );

    assign av_pop = av_valid && dfetch_txsched_avail_ready[p] && (av_sent + 1'b1 == av_out.cnt);

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        av_sent <= '0;
      end else if (av_pop) begin
        av_sent <= '0;
      end else if (av_valid && dfetch_txsched_avail_ready[p]) begin
        av_sent <= av_sent + 1'b1;
      end
    end

    assign dfetch_txsched_avail_valid[p] = av_valid;
    assign dfetch_txsched_avail[p].qid   = av_out.qid;
    assign dfetch_txsched_avail[p].tso   = av_out.tso[av_sent[2:0]];
    assign txav_room[p]                  = has_room(av_count);
    assign txav_empty[p]                 = !av_valid;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_av;
    assign unused_av = av_in_ready;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  assign ret_room = (&txav_room) && rxav_room && qerr_room;

  // Packed copies of the per-port availability channel for the checker.
  logic [      NumPorts-1:0] txav_valid_vec;
  logic [      NumPorts-1:0] txav_ready_vec;
  logic [NumPorts*QID_W-1:0] txav_qid_vec;
  logic [      NumPorts-1:0] txav_tso_vec;

  for (genvar p = 0; p < NumPorts; p++) begin : g_txav_vec
    assign txav_valid_vec[p]            = dfetch_txsched_avail_valid[p];
    assign txav_ready_vec[p]            = dfetch_txsched_avail_ready[p];
    assign txav_qid_vec[p*QID_W+:QID_W] = dfetch_txsched_avail[p].qid;
    assign txav_tso_vec[p]              = dfetch_txsched_avail[p].tso;
  end

  // ------------------------------------------------------------------ engine
  ebt_dfetch_engine #(
    .Cfg(Cfg)
  ) u_engine (
    .core_clk    (core_clk),
    .core_rst_n  (core_rst_n),
    .qcfg_valid  (qcfg_valid_s0),
    .qcfg        (qcfg_s0),
    .db_valid    (qm_dfetch_fetch_valid),
    .db_ready    (qm_dfetch_fetch_ready),
    .db          (qm_dfetch_fetch),
    .work_valid  (work_valid),
    .work_ready  (work_ready),
    .work_qx     (work_qx),
    .work_push   (work_push),
    .work_push_qx(work_push_qx),
    .txreq_valid (txdma_dfetch_desc_req_valid),
    .txreq_ready (txdma_dfetch_desc_req_ready),
    .txreq       (txdma_dfetch_desc_req),
    .rxreq_valid (rxdma_dfetch_desc_req_valid),
    .rxreq_ready (rxdma_dfetch_desc_req_ready),
    .rxreq       (rxdma_dfetch_desc_req),
    .ret_valid   (ret_valid),
    .ret_ready   (ret_ready),
    .ret_ev      (ret_ev),
    .qry_qx      (qry_qx),
    .qry_hit     (qry_hit),
    .qry_start   (qry_start),
    .alloc_ok    (alloc_ok),
    .alloc_tag   (alloc_tag),
    .alloc_take  (alloc_take),
    .rel_valid   (rel_valid),
    .rel_tag     (rel_tag),
    .act_valid   (act_valid),
    .act         (act),
    .stale_valid (stale_valid),
    .stale_qx    (stale_qx),
    .rd_room     (rd_room),
    .txjob_room  (txjob_room),
    .rxjob_room  (rxjob_room),
    .ret_room    (ret_room),
    .qerr_room   (qerr_room),
    .rd_valid    (rd_valid),
    .rd          (rd),
    .txjob_push  (txjob_push),
    .txjob       (txjob),
    .rxjob_push  (rxjob_push),
    .rxjob       (rxjob),
    .txavail_push(txavail_push),
    .txavail_port(txavail_port),
    .txavail     (txavail),
    .rxavail_push(rxavail_push),
    .rxavail     (rxavail),
    .qerr_push   (qerr_push),
    .qerr        (qerr),
    .ack_arm     (ack_arm),
    .ack_qx      (ack_arm_qx)
  );

  // ------------------------------------------------------------------ address stage s3
  logic                       rd_valid_s3;
  df_rd_t                     rd_s3;
  logic         [ ADDR_W-1:0] ar_addr_s3;
  logic         [        7:0] ar_bytes_s3;
  logic         [        7:0] ar_end_s3;
  ebt_axi_req_t               ar_s3;
  logic                       ar_in_ready;
  logic         [OutCntW-1:0] ar_count;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rd_valid_s3 <= 1'b0;
    end else begin
      rd_valid_s3 <= rd_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (rd_valid) begin
      rd_s3 <= rd;
    end
  end

  always_comb begin
    if (rd_s3.rx) begin
      ar_addr_s3  = {rd_s3.base, 6'b0} + {45'b0, rd_s3.off, 3'b0};
      ar_bytes_s3 = {1'b0, rd_s3.n, 3'b0};
    end else begin
      ar_addr_s3  = {rd_s3.base, 6'b0} + {44'b0, rd_s3.off, 4'b0};
      ar_bytes_s3 = {rd_s3.n, 4'b0};
    end
    // Last byte's offset from the first beat's start gives the beat count.
    ar_end_s3  = 8'(ar_addr_s3[BeatLg-1:0]) + ar_bytes_s3 - 1'b1;
    ar_s3      = '0;
    ar_s3.tag  = AXI_TAG_W'(rd_s3.tag);
    ar_s3.addr = ar_addr_s3;
    ar_s3.len  = AXI_LEN_W'(ar_end_s3 >> BeatLg);
    ar_s3.func = rd_s3.func;
  end

  ebt_fifo #(
    .Width($bits(ebt_axi_req_t)),
    .Depth(OutDepth)
  ) u_ar (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .in_valid  (rd_valid_s3),
    .in_ready  (ar_in_ready),
    .in_data   (ar_s3),
    .out_valid (dfetch_axi_ar_valid),
    .out_ready (dfetch_axi_ar_ready),
    .out_data  (dfetch_axi_ar),
    .fifo_count(ar_count)
  );

  // Issue events in flight: engine s1, s2 and the address stage.
  assign rd_room = (ar_count <= OutCntW'(OutDepth - 5));

  // ------------------------------------------------------------------ drain acknowledgement
  // qm handles one disable at a time. The queue is drained when no read of it is
  // outstanding (stale ones included), no stream holds work and no availability event of
  // its direction is still queued (a late event must not reach a re-enabled queue).
  logic               ack_pend;
  logic [DF_QX_W-1:0] ack_qx;
  logic               ack_done;

  assign busy_qx = ack_qx;
  assign ack_done = ack_pend && !ack_arm && !busy &&
                    (ack_qx[DF_QX_W-1] ? (rx_idle && !dfetch_rxdma_avail_valid)
                                       : (tx_idle && (&txav_empty)));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ack_pend <= 1'b0;
    end else if (ack_arm) begin
      ack_pend <= 1'b1;
    end else if (ack_done) begin
      ack_pend <= 1'b0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (ack_arm) begin
      ack_qx <= ack_arm_qx;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dfetch_qm_qack_valid <= 1'b0;
    end else begin
      dfetch_qm_qack_valid <= ack_done;
    end
  end

  always_ff @(posedge core_clk) begin
    if (ack_done) begin
      dfetch_qm_qack.rx  <= ack_qx[DF_QX_W-1];
      dfetch_qm_qack.qid <= ack_qx[QID_W-1:0];
    end
  end

  // FIFOs below never refuse: pushes are gated by room; the work list holds every queue.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_top;
  assign unused_top = work_in_ready & rxav_in_ready & qerr_in_ready & ar_in_ready &
                      (|work_count) & rx_rsp_stale;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
