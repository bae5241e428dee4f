// ebt_rxdma_wr_iss: frame issue of the receive DMA writer.
// Function: keeps the selections of ebt_rxdma_sel in a FIFO; the head selection is taken
//           for issue when a frame credit, room for its descriptors and its reservation
//           (ring entries and write slots, ebt_rxdma_resv) are free; the frame is then asked
//           of rxbuf and its descriptors of dfetch (the queue's epoch and enable sampled at
//           the take), and its record is pushed for the AW generation. A selection whose
//           queue was enabled again since it was made is dropped before issue and retires at
//           once, in a cycle without another retirement. Part of ebt_rxdma_wr, which
//           declares the records (sel_t, meta_t).
// Latency:  selection to frame and descriptor requests 1 cycle.
// Handshakes: selections have no ready (sel_room: room for the searches in flight); frame
//           and descriptor requests valid/ready; the record push waits for meta_in_ready.
module ebt_rxdma_wr_iss
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg        = ebt_cfg_pkg::CFG_DUAL,
  parameter  int unsigned           FrmCredits = 8,
  parameter  int unsigned           DescDepth  = 32,
  parameter  type                   sel_t      = logic,
  parameter  type                   meta_t     = logic,
  localparam int unsigned           NumQ       = Cfg.num_rxq,
  localparam int unsigned           QIdxW      = ebt_cfg_pkg::idx_w(NumQ),
  localparam int unsigned           FrmCntW    = $clog2(FrmCredits + 1)
) (
  input  logic                           clk,
  input  logic                           rst_n,
  // selections (ebt_rxdma_sel)
  input  logic                           sel_valid,
  input  logic             [  QIdxW-1:0] sel_q,
  input  logic             [ FUNC_W-1:0] sel_func,
  input  logic             [        3:0] sel_buf_log2,
  input  logic             [        2:0] sel_bufs,
  input  logic             [        3:0] sel_pieces,
  input  logic                           sel_drop,
  output logic                           sel_room,
  // live queue state (ebt_rxdma)
  input  logic             [   NumQ-1:0] q_on,
  input  logic             [EPOCH_W-1:0] q_epoch       [NumQ],
  // head selection, its reservation (ebt_rxdma_resv) and the take
  output sel_t                           sel_head,
  output logic                           sel_pop,
  output logic                           sel_skip,
  output logic                           iss_take,
  input  logic                           resv_ok,
  input  logic             [        3:0] resv_slots,
  input  logic                           resv_part,
  // a frame retires in this cycle (ebt_rxdma_wr_ret)
  input  logic                           ret_now,
  // frame credits and descriptor room returned (AW generation, W channel)
  input  logic                           frm_done_rel,
  input  logic                           frm_done_empty,
  input  logic                           desc_pop,
  output logic             [FrmCntW-1:0] frm_inflight,
  // rxbuf
  output logic                           deq_valid,
  input  logic                           deq_ready,
  output ebt_rxbuf_deq_t                 deq,
  // dfetch
  output logic                           desc_req_valid,
  input  logic                           desc_req_ready,
  output ebt_rx_desc_req_t               desc_req,
  // issued frame record to the AW generation's FIFO
  output logic                           iss_finish,
  output meta_t                          iss,
  input  logic                           meta_in_ready
);

  localparam int unsigned SelDepth = 8;
  localparam int unsigned DescCntW = $clog2(DescDepth + 1);

  if (FrmCredits < 1 || DescDepth < 6) begin : g_bad_depth
    $error(
      "ebt_rxdma_wr_iss: FrmCredits at least 1, DescDepth at least the six buffers of a frame"
    );
  end

  // ------------------------------------------------------------------ selection FIFO
  logic sel_head_valid;
  logic [$clog2(SelDepth+1)-1:0] sel_count;
  logic sel_in_ready;

  // At most three searches are in flight between the room check and the push.
  assign sel_room = (sel_count <= ($clog2(SelDepth + 1))'(SelDepth - 4));

  ebt_fifo #(
    .Width   ($bits(sel_t)),
    .Depth   (SelDepth),
    .RamBased(1'b0)
  ) u_sel (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (sel_valid),
    .in_ready  (sel_in_ready),
    .in_data   ({sel_q, sel_func, sel_buf_log2, sel_bufs, sel_pieces, sel_drop, q_epoch[sel_q]}),
    .out_valid (sel_head_valid),
    .out_ready (sel_pop),
    .out_data  (sel_head),
    .fifo_count(sel_count)
  );

  // ------------------------------------------------------------------ issue
  logic [DescCntW-1:0] desc_resv;  // descriptors asked for and not yet used
  logic                iss_busy;
  logic                iss_deq_done;
  logic                iss_desc_done;

  assign iss_finish = iss_busy && (iss_deq_done || deq_ready) &&
                      (!iss.desc_sent || iss_desc_done || desc_req_ready) && meta_in_ready;
  // A selection made before its queue was disabled (or scrubbed) and enabled again belongs
  // to a frame that is gone: issued, it would dequeue the new head frame of the queue with
  // the old frame's buffer count and take another frame's descriptors. It is dropped
  // without a request and retires at once, in a cycle without another retirement.
  logic sel_stale;
  assign sel_stale = sel_head_valid && q_on[sel_head.q] && (q_epoch[sel_head.q] != sel_head.epoch);
  assign sel_skip = sel_stale && !ret_now;
  assign iss_take   = sel_head_valid && !sel_stale && (!iss_busy || iss_finish) &&
                      (frm_inflight < FrmCntW'(FrmCredits)) &&
                      ((desc_resv + DescCntW'(sel_head.bufs)) <= DescCntW'(DescDepth)) &&
                      resv_ok;
  assign sel_pop = iss_take || sel_skip;

  assign deq_valid = iss_busy && !iss_deq_done;
  assign deq.qid = QID_W'(iss.q);
  assign desc_req_valid = iss_busy && iss.desc_sent && !iss_desc_done;
  assign desc_req.qid = QID_W'(iss.q);
  assign desc_req.count = DESC_CNT_W'(iss.bufs);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_busy      <= 1'b0;
      iss_deq_done  <= 1'b0;
      iss_desc_done <= 1'b0;
      frm_inflight  <= '0;
      desc_resv     <= '0;
    end else begin
      if (iss_take) begin
        iss_busy      <= 1'b1;
        iss_deq_done  <= 1'b0;
        iss_desc_done <= 1'b0;
      end else begin
        if (iss_finish) begin
          iss_busy <= 1'b0;
        end
        if (deq_valid && deq_ready) begin
          iss_deq_done <= 1'b1;
        end
        if (desc_req_valid && desc_req_ready) begin
          iss_desc_done <= 1'b1;
        end
      end
      frm_inflight <= frm_inflight + FrmCntW'(iss_take) - FrmCntW'(frm_done_rel) -
                      FrmCntW'(frm_done_empty);
      desc_resv    <= desc_resv + ((iss_take && q_on[sel_head.q]) ?
                                   DescCntW'(sel_head.bufs) : '0) - DescCntW'(desc_pop);
    end
  end

  // The epoch and the enable are sampled when the frame is taken for issue.
  always_ff @(posedge clk) begin
    if (iss_take) begin
      iss.q         <= sel_head.q;
      iss.func      <= sel_head.func;
      iss.buf_log2  <= sel_head.buf_log2;
      iss.bufs      <= sel_head.bufs;
      iss.drop      <= sel_head.drop;
      iss.epoch     <= q_epoch[sel_head.q];
      iss.desc_sent <= q_on[sel_head.q];
      iss.pieces    <= sel_head.pieces;
      iss.slots     <= resv_slots;
      iss.part      <= resv_part;
    end
  end

  // Room in the selection FIFO is guaranteed by sel_room.
  logic unused_ready;
  assign unused_ready = sel_in_ready;

endmodule
