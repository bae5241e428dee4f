// ebt_rxdma: receive DMA writer (one instance).
// Function: keeps the RX queues' enable, stop and epoch state from the queue configuration
//           pushes, selects frames whose queue caches enough descriptors (ebt_rxdma_sel),
//           writes them to host buffers and requests their completions after their write
//           responses (ebt_rxdma_wr), and acknowledges a queue disable or stop once rxbuf
//           has flushed the queue and every frame selected before the push has retired (its
//           completion taken by cmpl, or none made).
//           Every frame taken from rxbuf that gets no ordinary completion is reported to
//           the statistics unit as a drop of its function and queue.
// Latency:  selection to payload AW about 10 cycles when the descriptors answer at once.
// Handshakes: as in the interface specification; the rxbuf channels are specified in the
//           rxbuf unit page.
module ebt_rxdma
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg        = ebt_cfg_pkg::CFG_DUAL,
  parameter  int unsigned           FrmCredits = 8,
  parameter  int unsigned           RowCredits = 4,
  localparam int unsigned           NumFunc    = Cfg.num_func,
  localparam int unsigned           DataW      = Cfg.data_w,
  localparam int unsigned           StrbW      = DataW / 8,
  localparam int unsigned           RowW       = RXB_ROW_BEATS * DataW
) (
  input  logic                         core_clk,
  input  logic                         core_rst_n,
  // queue configuration (qm) and function table (fm)
  input  logic                         qm_all_qcfg_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // ring and interrupt fields belong to other units
  input  ebt_qcfg_t                    qm_all_qcfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  ebt_func_cfg_t                fm_all_func_cfg            [NumFunc],
  // rxbuf: queue events, dequeue, frames, rows, releases
  input  logic                         rxbuf_rxdma_qev_valid,
  output logic                         rxbuf_rxdma_qev_ready,
  input  ebt_rxbuf_qev_t               rxbuf_rxdma_qev,
  output logic                         rxdma_rxbuf_deq_valid,
  input  logic                         rxdma_rxbuf_deq_ready,
  output ebt_rxbuf_deq_t               rxdma_rxbuf_deq,
  input  logic                         rxbuf_rxdma_frm_valid,
  input  ebt_rxbuf_frm_t               rxbuf_rxdma_frm,
  input  logic                         rxbuf_rxdma_row_valid,
  input  ebt_rxbuf_row_t               rxbuf_rxdma_row,
  input  logic             [ RowW-1:0] rxbuf_rxdma_row_data,
  output logic                         rxdma_rxbuf_row_credit,
  output logic                         rxdma_rxbuf_rel_valid,
  output ebt_rxbuf_rel_t               rxdma_rxbuf_rel,
  // descriptor cache (dfetch)
  input  logic                         dfetch_rxdma_avail_valid,
  output logic                         dfetch_rxdma_avail_ready,
  input  ebt_rx_avail_t                dfetch_rxdma_avail,
  output logic                         rxdma_dfetch_desc_req_valid,
  input  logic                         rxdma_dfetch_desc_req_ready,
  output ebt_rx_desc_req_t             rxdma_dfetch_desc_req,
  input  logic                         dfetch_rxdma_desc_rsp_valid,
  input  ebt_rx_desc_rsp_t             dfetch_rxdma_desc_rsp,
  // AXI write client (axi)
  output logic                         rxdma_axi_aw_valid,
  input  logic                         rxdma_axi_aw_ready,
  output ebt_axi_req_t                 rxdma_axi_aw,
  output logic                         rxdma_axi_w_valid,
  input  logic                         rxdma_axi_w_ready,
  output logic             [DataW-1:0] rxdma_axi_w_data,
  output logic             [StrbW-1:0] rxdma_axi_w_strb,
  output logic                         rxdma_axi_w_last,
  input  logic                         axi_rxdma_b_valid,
  input  ebt_axi_binfo_t               axi_rxdma_b,
  // completion requests (cmpl)
  output logic                         rxdma_cmpl_req_valid,
  input  logic                         rxdma_cmpl_req_ready,
  output ebt_cmpl_req_t                rxdma_cmpl_req,
  // queue errors and drain acknowledgements (qm)
  output logic                         rxdma_qm_qerr_valid,
  input  logic                         rxdma_qm_qerr_ready,
  output ebt_qerr_t                    rxdma_qm_qerr,
  output logic                         rxdma_qm_qack_valid,
  output ebt_qack_t                    rxdma_qm_qack,
  // drop events (stats), no ready
  output logic                         rxdma_stats_drop_valid,
  output ebt_rxbuf_drop_t              rxdma_stats_drop,
  // the frame's function generation, sampled from stats for every frame taken from rxbuf
  output logic                         rxdma_stats_drop_gen,
  input  logic                         stats_rxdma_func_gen       [NumFunc]
);

  localparam int unsigned NumQ = Cfg.num_rxq;
  localparam int unsigned QIdxW = ebt_cfg_pkg::idx_w(NumQ);
  localparam int unsigned FlyW = 10;  // frames between selection and retirement, counted
  // Retirement ring of the writer: twice the write slots, so that a frame's piece bound of
  // entries (up to 12) is free while every slot but one holds an unanswered write, and at
  // least 16 entries, so that frames waiting for their completion to be taken (cmpl has its
  // own write limit) never hold back payload writes when the write limit is small (Compact).
  localparam int unsigned RetDepth = (2 * Cfg.rx_wr_outst < 16) ? 16 : 2 * Cfg.rx_wr_outst;

  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_rxdma: inconsistent configuration");
  end
  if ((1 << FlyW) <= (RetDepth + 4 * FrmCredits)) begin : g_bad_fly
    $error("ebt_rxdma: FlyW too small for the frames in flight");
  end

  logic clk;
  logic rst_n;
  assign clk   = core_clk;
  assign rst_n = core_rst_n;

  // ------------------------------------------------------------------ queue state
  logic [   NumQ-1:0] q_en;
  logic [   NumQ-1:0] q_stop;
  logic [   NumQ-1:0] q_on;
  logic [   NumQ-1:0] q_live;
  logic [EPOCH_W-1:0] q_epoch    [NumQ];
  logic [  QIdxW-1:0] cfg_q;
  logic               cfg_rx;
  logic               stop_valid;
  logic [  QIdxW-1:0] stop_q;

  assign cfg_q  = qm_all_qcfg.qid[QIdxW-1:0];
  assign cfg_rx = qm_all_qcfg_valid && qm_all_qcfg.rx;
  assign q_on   = q_en & ~q_stop;
  assign q_live = ~q_stop;

  // q_on gates selection and new descriptor requests. A QOP_STOP (qm's error stop) ends new
  // work only: it clears the enable but keeps the epoch, so frames already issued, whose
  // descriptors were asked for before the stop, are still written and completed (cmpl keeps
  // the enable epoch too), and the stop's drain acknowledgement waits for them. dfetch
  // releases a descriptor-read error only after rxdma has asked for every good descriptor,
  // so these frames are exactly those placed before the failing index. A disable or scrub
  // changes the epoch and discards them; a write error of the queue (q_stop) discards its
  // later frames.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_en   <= '0;
      q_stop <= '0;
      for (int q = 0; q < NumQ; q++) begin
        q_epoch[q] <= '0;
      end
    end else begin
      if (stop_valid) begin
        q_stop[stop_q] <= 1'b1;
      end
      if (cfg_rx) begin
        if (qm_all_qcfg.op != QOP_STOP) begin
          q_epoch[cfg_q] <= qm_all_qcfg.epoch;
        end
        q_en[cfg_q] <= (qm_all_qcfg.op == QOP_ENABLE);
        if (qm_all_qcfg.op == QOP_ENABLE) begin
          q_stop[cfg_q] <= 1'b0;
        end
      end
    end
  end

  // A disable, stop or scrub push ends the queue's eligibility for selection at once.
  logic q_off_valid;
  assign q_off_valid = cfg_rx && (qm_all_qcfg.op != QOP_ENABLE);

  // Enable pushes wait for the state pipeline (at most one every eight cycles arrives).
  logic              en_pend;
  logic [ QIdxW-1:0] en_q;
  logic [FUNC_W-1:0] en_func;
  logic [       3:0] en_buf_log2;
  logic              en_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_pend <= 1'b0;
    end else if (cfg_rx && (qm_all_qcfg.op == QOP_ENABLE)) begin
      en_pend <= 1'b1;
    end else if (en_ready) begin
      en_pend <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_rx && (qm_all_qcfg.op == QOP_ENABLE)) begin
      en_q        <= cfg_q;
      en_func     <= qm_all_qcfg.func;
      en_buf_log2 <= qm_all_qcfg.buf_log2;
    end
  end

  // ------------------------------------------------------------------ selection
  logic              sel_room;
  logic              grant_valid;
  logic              sel_valid;
  logic [ QIdxW-1:0] sel_q;
  logic [FUNC_W-1:0] sel_func;
  logic [       3:0] sel_buf_log2;
  logic [       2:0] sel_bufs;
  logic [       3:0] sel_pieces;
  logic              sel_drop;
  logic              flushed_valid;
  logic [ QIdxW-1:0] flushed_q;

  ebt_rxdma_sel #(
    .Cfg(Cfg)
  ) u_sel (
    .clk          (clk),
    .rst_n        (rst_n),
    .en_valid     (en_pend),
    .en_ready     (en_ready),
    .en_q         (en_q),
    .en_func      (en_func),
    .en_buf_log2  (en_buf_log2),
    .q_on         (q_on),
    .off_valid    (q_off_valid),
    .off_q        (cfg_q),
    .off_func     (qm_all_qcfg.func),
    .func_cfg     (fm_all_func_cfg),
    .qev_valid    (rxbuf_rxdma_qev_valid),
    .qev_ready    (rxbuf_rxdma_qev_ready),
    .qev          (rxbuf_rxdma_qev),
    .flushed_valid(flushed_valid),
    .flushed_q    (flushed_q),
    .avail_valid  (dfetch_rxdma_avail_valid),
    .avail_ready  (dfetch_rxdma_avail_ready),
    .avail        (dfetch_rxdma_avail),
    .sel_room     (sel_room),
    .grant_valid  (grant_valid),
    .sel_valid    (sel_valid),
    .sel_q        (sel_q),
    .sel_func     (sel_func),
    .sel_buf_log2 (sel_buf_log2),
    .sel_bufs     (sel_bufs),
    .sel_pieces   (sel_pieces),
    .sel_drop     (sel_drop)
  );

  // ------------------------------------------------------------------ writer
  logic retire_valid;
  logic retire_skip;
  logic sel_popped;
  logic [NumFunc-1:0] func_gen;

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      func_gen[f] = stats_rxdma_func_gen[f];
    end
  end

  ebt_rxdma_wr #(
    .Cfg       (Cfg),
    .FrmCredits(FrmCredits),
    .RowCredits(RowCredits),
    .RetDepth  (RetDepth)
  ) u_wr (
    .clk           (clk),
    .rst_n         (rst_n),
    .sel_valid     (sel_valid),
    .sel_q         (sel_q),
    .sel_func      (sel_func),
    .sel_buf_log2  (sel_buf_log2),
    .sel_bufs      (sel_bufs),
    .sel_pieces    (sel_pieces),
    .sel_drop      (sel_drop),
    .sel_room      (sel_room),
    .q_on          (q_on),
    .q_live        (q_live),
    .q_epoch       (q_epoch),
    .deq_valid     (rxdma_rxbuf_deq_valid),
    .deq_ready     (rxdma_rxbuf_deq_ready),
    .deq           (rxdma_rxbuf_deq),
    .frm_valid     (rxbuf_rxdma_frm_valid),
    .frm           (rxbuf_rxdma_frm),
    .row_valid     (rxbuf_rxdma_row_valid),
    .row           (rxbuf_rxdma_row),
    .row_data      (rxbuf_rxdma_row_data),
    .row_credit    (rxdma_rxbuf_row_credit),
    .rel_valid     (rxdma_rxbuf_rel_valid),
    .rel           (rxdma_rxbuf_rel),
    .desc_req_valid(rxdma_dfetch_desc_req_valid),
    .desc_req_ready(rxdma_dfetch_desc_req_ready),
    .desc_req      (rxdma_dfetch_desc_req),
    .desc_rsp_valid(dfetch_rxdma_desc_rsp_valid),
    .desc_rsp      (dfetch_rxdma_desc_rsp),
    .aw_valid      (rxdma_axi_aw_valid),
    .aw_ready      (rxdma_axi_aw_ready),
    .aw            (rxdma_axi_aw),
    .w_valid       (rxdma_axi_w_valid),
    .w_ready       (rxdma_axi_w_ready),
    .w_data        (rxdma_axi_w_data),
    .w_strb        (rxdma_axi_w_strb),
    .w_last        (rxdma_axi_w_last),
    .b_valid       (axi_rxdma_b_valid),
    .b             (axi_rxdma_b),
    .cmpl_valid    (rxdma_cmpl_req_valid),
    .cmpl_ready    (rxdma_cmpl_req_ready),
    .cmpl          (rxdma_cmpl_req),
    .qerr_valid    (rxdma_qm_qerr_valid),
    .qerr_ready    (rxdma_qm_qerr_ready),
    .qerr          (rxdma_qm_qerr),
    .drop_valid    (rxdma_stats_drop_valid),
    .drop          (rxdma_stats_drop),
    .drop_gen      (rxdma_stats_drop_gen),
    .func_gen      (func_gen),
    .stop_valid    (stop_valid),
    .stop_q        (stop_q),
    .retire_valid  (retire_valid),
    .retire_skip   (retire_skip),
    .sel_popped    (sel_popped)
  );

  // ------------------------------------------------------------------ drain
  // Frames granted and not yet retired, counted; a disable or a stop snapshots the count
  // (with this cycle's grant) and waits for that many retirements and for rxbuf's flushed
  // event (rxbuf flushes the queue on either push). A frame with a completion retires when
  // cmpl takes the completion, so the acknowledgement, and the drain qm then sends to cmpl,
  // come after every such completion is in cmpl's pipeline. After a disable the queue's
  // frames retire discarded (new epoch); after a stop (epoch kept) those issued before it
  // are written and retire with their completions, and those still waiting for issue are
  // consumed without writes. qm handles one disable or stop at a time; a push that starts a
  // drain while another is pending (qm gave up that one at a scrub) replaces it.
  // Retirements from the ring come in grant order, but a stale selection dropped before
  // issue retires at once, ahead of every frame in the ring (all granted before it). It is
  // one of the snapshot's frames only while selections of the snapshot are still waiting
  // for issue (selections leave the selection FIFO in grant order); one granted after the
  // push must not take the count of an older frame still writing into a queue. A stale
  // selection is of a queue enabled again with a new epoch, never of the queue whose drain
  // qm waits for: that queue is enabled again only after the acknowledgement.
  logic [ FlyW-1:0] in_flight;
  logic [ FlyW-1:0] in_flight_next;
  logic [ FlyW-1:0] sel_wait;  // selections granted, not yet issued or dropped
  logic [ FlyW-1:0] sel_wait_next;
  logic             dr_active;
  logic [QIdxW-1:0] dr_q;
  logic [ FlyW-1:0] dr_left;
  logic [ FlyW-1:0] dr_sel_left;  // selections of the snapshot not yet issued or dropped
  logic             dr_retire;  // a retirement of a frame of the snapshot
  logic             dr_flushed;
  logic             dr_start;
  logic             dr_done;

  // The counts plus or minus one come from their flops; the late grant, retirement and
  // issue only select among them (the grant ends the selection's search stage 2).
  logic [ FlyW-1:0] in_flight_inc;
  logic [ FlyW-1:0] in_flight_dec;
  logic [ FlyW-1:0] sel_wait_inc;
  logic [ FlyW-1:0] sel_wait_dec;

  assign in_flight_inc = in_flight + 1'b1;
  assign in_flight_dec = in_flight - 1'b1;
  assign sel_wait_inc  = sel_wait + 1'b1;
  assign sel_wait_dec  = sel_wait - 1'b1;

  logic [1:0] fly_step;  // {grant, retirement}
  logic [1:0] wait_step;  // {grant, issue or drop}
  assign fly_step  = {grant_valid, retire_valid};
  assign wait_step = {grant_valid, sel_popped};

  always_comb begin
    case (fly_step)
      2'b10:   in_flight_next = in_flight_inc;
      2'b01:   in_flight_next = in_flight_dec;
      default: in_flight_next = in_flight;
    endcase
    case (wait_step)
      2'b10:   sel_wait_next = sel_wait_inc;
      2'b01:   sel_wait_next = sel_wait_dec;
      default: sel_wait_next = sel_wait;
    endcase
  end

  assign dr_start  = cfg_rx && ((qm_all_qcfg.op == QOP_DISABLE) || (qm_all_qcfg.op == QOP_STOP));
  assign dr_done   = dr_active && dr_flushed && (dr_left == '0);
  assign dr_retire = retire_valid && (!retire_skip || (dr_sel_left != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight   <= '0;
      sel_wait    <= '0;
      dr_active   <= 1'b0;
      dr_q        <= '0;
      dr_left     <= '0;
      dr_sel_left <= '0;
      dr_flushed  <= 1'b0;
    end else begin
      in_flight <= in_flight_next;
      sel_wait  <= sel_wait_next;
      if (dr_start) begin
        dr_active   <= 1'b1;
        dr_q        <= cfg_q;
        dr_left     <= in_flight_next;
        dr_sel_left <= sel_wait_next;
        dr_flushed  <= 1'b0;
      end else begin
        if (dr_done) begin
          dr_active <= 1'b0;
        end
        if (dr_active && dr_retire && (dr_left != '0)) begin
          dr_left <= dr_left - 1'b1;
        end
        if (dr_active && sel_popped && (dr_sel_left != '0)) begin
          dr_sel_left <= dr_sel_left - 1'b1;
        end
        if (dr_active && flushed_valid && (flushed_q == dr_q)) begin
          dr_flushed <= 1'b1;
        end
      end
    end
  end

  assign rxdma_qm_qack_valid = dr_done;
  assign rxdma_qm_qack       = '{rx: 1'b1, qid: QID_W'(dr_q)};

endmodule
