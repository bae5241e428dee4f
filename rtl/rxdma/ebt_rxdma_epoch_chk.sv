// ebt_rxdma_epoch_chk: assertions of the receive DMA writer on selections and frames against
//                      the queue configuration pushes, bound to every ebt_rxdma instance.
// Function: keeps its own count of each RX queue's epoch changes (every enable, disable and
//           scrub push; a stop keeps the epoch) and of its enable, and mirrors the selection
//           FIFO and the frames between issue and frame start. A selection is dropped as
//           stale only when its queue's epoch changed since the selection and the queue is
//           enabled again; such a selection is never issued with a descriptor request. A
//           frame issued with its descriptors, of a queue whose epoch did not change and that
//           no write error stopped, found in rxbuf and not a drop after a descriptor-read
//           error, is never consumed without its writes. Pops follow pushes in order.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_rxdma_epoch_chk
  import ebt_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg   = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumQ  = Cfg.num_rxq,
  localparam int unsigned           QIdxW = ebt_cfg_pkg::idx_w(NumQ)
) (
  input logic                  clk,
  input logic                  rst_n,
  // queue configuration pushes (qm)
  input logic                  qcfg_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // only op, rx and qid of a push matter here
  input ebt_qcfg_t             qcfg,
  /* verilator lint_on UNUSEDSIGNAL */
  // write errors of the writer (the queue's later frames are discarded)
  input logic      [ NumQ-1:0] q_live,
  // selections into the writer's selection FIFO, and its head
  input logic                  sel_valid,
  input logic      [QIdxW-1:0] sel_q,
  input logic                  sel_pop,
  input logic                  sel_skip,
  input logic                  iss_take,
  input logic      [QIdxW-1:0] head_q,
  // frame start of the AW generator
  input logic                  ag_start,
  input logic                  disc_now,
  input logic      [QIdxW-1:0] meta_q,
  input logic                  meta_drop,
  input logic                  meta_desc_sent,
  input logic                  frm_empty
);

  localparam int unsigned GenW = 8;  // epoch changes counted modulo 256
  localparam int unsigned MirDepth = 16;  // above the selection FIFO and the frame credits
  localparam int unsigned PtrW = $clog2(MirDepth);

  typedef struct packed {
    logic [QIdxW-1:0] q;
    logic [GenW-1:0]  gen;
  } sel_mir_t;

  typedef struct packed {
    logic [QIdxW-1:0] q;
    logic [GenW-1:0]  gen;
    logic             asked;  // issued with a descriptor request
  } frm_mir_t;

  logic [ GenW-1:0] gen    [NumQ];
  logic [ NumQ-1:0] en;
  logic             cfg_rx;
  logic [QIdxW-1:0] cfg_q;

  assign cfg_rx = qcfg_valid && qcfg.rx;
  assign cfg_q  = qcfg.qid[QIdxW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en <= '0;
      for (int q = 0; q < NumQ; q++) begin
        gen[q] <= '0;
      end
    end else if (cfg_rx) begin
      en[cfg_q] <= (qcfg.op == QOP_ENABLE);
      if (qcfg.op != QOP_STOP) begin
        gen[cfg_q] <= gen[cfg_q] + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------ selection mirror
  sel_mir_t          sel_mir     [MirDepth];
  logic     [PtrW:0] sel_wp;
  logic     [PtrW:0] sel_rp;
  sel_mir_t          sel_head;
  logic              sel_changed;

  assign sel_head    = sel_mir[sel_rp[PtrW-1:0]];
  assign sel_changed = (gen[sel_head.q] != sel_head.gen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_wp <= '0;
      sel_rp <= '0;
    end else begin
      if (sel_valid) begin
        sel_wp <= sel_wp + 1'b1;
      end
      if (sel_pop) begin
        sel_rp <= sel_rp + 1'b1;
      end
    end
  end

  // The epoch is recorded in the cycle of the push, as the writer does.
  always_ff @(posedge clk) begin
    if (sel_valid) begin
      sel_mir[sel_wp[PtrW-1:0]] <= '{q: sel_q, gen: gen[sel_q]};
    end
  end

  // ------------------------------------------------------------------ frame mirror
  frm_mir_t          frm_mir  [MirDepth];
  logic     [PtrW:0] frm_wp;
  logic     [PtrW:0] frm_rp;
  frm_mir_t          frm_head;

  assign frm_head = frm_mir[frm_rp[PtrW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_wp <= '0;
      frm_rp <= '0;
    end else begin
      if (iss_take) begin
        frm_wp <= frm_wp + 1'b1;
      end
      if (ag_start) begin
        frm_rp <= frm_rp + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (iss_take) begin
      frm_mir[frm_wp[PtrW-1:0]] <= '{
        q: sel_head.q,
        gen: sel_head.gen,
        asked: en[sel_head.q] && q_live[sel_head.q]
      };
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // mirrors in step with the writer's FIFOs
  a_sel_room :
  assert property (sel_valid |-> ((sel_wp - sel_rp) < (PtrW + 1)'(MirDepth)));
  a_sel_pop :
  assert property (sel_pop |-> (sel_wp != sel_rp) && (sel_head.q == head_q));
  a_frm_room :
  assert property (iss_take |-> ((frm_wp - frm_rp) < (PtrW + 1)'(MirDepth)));
  a_frm_pop :
  assert property (ag_start |-> (frm_wp != frm_rp) && (frm_head.q == meta_q));

  // a selection is dropped as stale only when its queue's epoch changed and the queue is
  // enabled again; a changed selection of an enabled queue is never issued
  a_skip_stale :
  assert property (sel_skip |-> sel_changed && en[sel_head.q]);
  a_stale_issue :
  assert property (iss_take && sel_changed |-> !(en[sel_head.q] && q_live[sel_head.q]));
  // descriptors are requested exactly for a frame whose queue is enabled at issue
  a_asked :
  assert property (ag_start |-> (meta_desc_sent == frm_head.asked));
  // a frame of an unchanged, live queue is written, not consumed without writes
  a_no_loss :
  assert property (ag_start && frm_head.asked && !meta_drop && !frm_empty &&
                   (gen[meta_q] == frm_head.gen) && q_live[meta_q] |-> !disc_now);

endmodule
