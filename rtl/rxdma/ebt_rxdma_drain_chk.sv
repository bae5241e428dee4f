// ebt_rxdma_drain_chk: assertions of the receive DMA writer's drain acknowledgement against
//                      the queue configuration pushes, bound to every ebt_rxdma instance.
// Function: keeps its own record of the last QOP_DISABLE or QOP_STOP push of an RX queue and
//           its own count, per queue, of the frames between their selection and their
//           retirement (a stale selection dropped before issue retires at its drop; the
//           frames in the retirement ring retire in the order they started, mirrored). An
//           acknowledgement answers that push, once, after rxbuf's flushed event of the
//           queue; unless the queue was enabled or scrubbed since (qm gave the drain up),
//           no frame of the queue is then left in the writer and no completion request of
//           it waits for cmpl.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_rxdma_drain_chk
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  parameter  int unsigned           RetDepth = 16,
  localparam int unsigned           NumQ     = Cfg.num_rxq,
  localparam int unsigned           QIdxW    = ebt_cfg_pkg::idx_w(NumQ)
) (
  input logic                       clk,
  input logic                       rst_n,
  // queue configuration pushes (qm)
  input logic                       qcfg_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // only op, rx and qid of a push matter here
  input ebt_qcfg_t                  qcfg,
  /* verilator lint_on UNUSEDSIGNAL */
  // rxbuf's queue events (the flushed event)
  input logic                       qev_valid,
  input logic                       qev_ready,
  /* verilator lint_off UNUSEDSIGNAL */  // the head frame's length is not needed
  input ebt_rxbuf_qev_t             qev,
  /* verilator lint_on UNUSEDSIGNAL */
  // selections, stale drops at the selection FIFO's head, frame starts, retirements
  input logic                       sel_valid,
  input logic           [QIdxW-1:0] sel_q,
  input logic                       sel_skip,
  input logic           [QIdxW-1:0] head_q,
  input logic                       ag_start,
  input logic           [QIdxW-1:0] meta_q,
  input logic                       retire_valid,
  input logic                       retire_skip,
  // completion requests (cmpl) and drain acknowledgements (qm)
  input logic                       cmpl_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // only the queue of a request matters here
  input ebt_cmpl_req_t              cmpl,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                       qack_valid,
  input ebt_qack_t                  qack
);

  localparam int unsigned CntW = 10;  // frames of one queue in flight, above the writer's
  localparam int unsigned MirDepth = 2 * RetDepth;  // frames started and not yet retired
  localparam int unsigned PtrW = $clog2(MirDepth);

  logic             cfg_rx;
  logic [QIdxW-1:0] cfg_q;
  logic             drain_push;

  assign cfg_rx     = qcfg_valid && qcfg.rx;
  assign cfg_q      = qcfg.qid[QIdxW-1:0];
  assign drain_push = cfg_rx && ((qcfg.op == QOP_DISABLE) || (qcfg.op == QOP_STOP));

  // ------------------------------------------------------------------ the drain pushed
  logic             pend;  // a disable or stop push waits for its acknowledgement
  logic             pend_live;  // its queue not enabled or scrubbed since the push
  logic             pend_flushed;  // rxbuf's flushed event of the queue since the push
  logic [QIdxW-1:0] pend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend         <= 1'b0;
      pend_live    <= 1'b0;
      pend_flushed <= 1'b0;
      pend_q       <= '0;
    end else if (drain_push) begin
      pend         <= 1'b1;
      pend_live    <= 1'b1;
      pend_flushed <= 1'b0;
      pend_q       <= cfg_q;
    end else begin
      if (qack_valid) begin
        pend <= 1'b0;
      end
      if (cfg_rx && (cfg_q == pend_q)) begin
        pend_live <= 1'b0;
      end
      if (qev_valid && qev_ready && qev.flushed && (qev.qid[QIdxW-1:0] == pend_q)) begin
        pend_flushed <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------ frames per queue
  logic [QIdxW-1:0] mir[MirDepth];  // queues of the frames started, in start order
  logic [PtrW:0] mir_wp;
  logic [PtrW:0] mir_rp;
  logic [QIdxW-1:0] mir_head;
  logic ring_ret;  // a frame that started retires (not a stale selection)
  logic [CntW-1:0] cnt[NumQ];

  assign mir_head = mir[mir_rp[PtrW-1:0]];
  assign ring_ret = retire_valid && !retire_skip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_wp <= '0;
      mir_rp <= '0;
      for (int q = 0; q < NumQ; q++) begin
        cnt[q] <= '0;
      end
    end else begin
      if (ag_start) begin
        mir_wp <= mir_wp + 1'b1;
      end
      if (ring_ret) begin
        mir_rp <= mir_rp + 1'b1;
      end
      for (int q = 0; q < NumQ; q++) begin
        cnt[q] <= cnt[q] + CntW'(sel_valid && (sel_q == QIdxW'(q))) -
                  CntW'(sel_skip && (head_q == QIdxW'(q))) -
                  CntW'(ring_ret && (mir_head == QIdxW'(q)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ag_start) begin
      mir[mir_wp[PtrW-1:0]] <= meta_q;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the mirror in step with the retirement ring
  a_dmir_room :
  assert property (ag_start |-> ((mir_wp - mir_rp) < (PtrW + 1)'(MirDepth)));
  a_dmir_pop :
  assert property (ring_ret |-> (mir_wp != mir_rp));
  // a retirement or a stale drop of a queue with a frame in flight
  a_dcnt_ret :
  assert property (ring_ret |-> (cnt[mir_head] != '0));
  a_dcnt_skip :
  assert property (sel_skip |-> (cnt[head_q] != '0));
  // an acknowledgement answers the last disable or stop push of an RX queue, once, after
  // rxbuf has flushed the queue
  a_qack_push :
  assert property (qack_valid |-> pend && qack.rx && (qack.qid[QIdxW-1:0] == pend_q));
  a_qack_flushed :
  assert property (qack_valid |-> pend_flushed);
  // every frame of the queue selected before the push has retired, its completion request
  // taken by cmpl (after a stop those issued before it are written and completed)
  a_qack_empty :
  assert property (qack_valid && pend_live |-> (cnt[pend_q] == '0) &&
                   !(cmpl_valid && (cmpl.qid[QIdxW-1:0] == pend_q)));

endmodule
