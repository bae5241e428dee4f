// ebt_txdma_ctx_chk: concurrent assertions of ebt_txdma_ctx (txdma segmentation contexts).
// Function: a queue owns at most one live context over all ports; a queue operation frees at
//           most one context; a context-free pulse follows a queue operation other than a
//           stop, and a stop leaves every live context of its queue live (only the send's
//           own last cut ends it), so a send in progress at a stop runs to its end.
// Latency:  checker only.
// Handshakes: observes the contexts' state, the queue configuration stage and the cut.
module ebt_txdma_ctx_chk
  import ebt_pkg::*;
  import ebt_txdma_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumCtx   = Cfg.tso_ctx,
  localparam int unsigned           CtxW     = ebt_cfg_pkg::idx_w(NumCtx),
  localparam int unsigned           PortIdxW = ebt_cfg_pkg::idx_w(NumPorts)
) (
  input logic                    core_clk,
  input logic                    core_rst_n,
  input logic                    qcfg_s0_valid,
  input ebt_qop_e                qcfg_s0_op,
  input logic     [   QID_W-1:0] qcfg_s0_qid,
  input logic     [  NumCtx-1:0] ctx_valid             [NumPorts],
  input logic     [  NumCtx-1:0] ctx_live              [NumPorts],
  /* verilator lint_off UNUSEDSIGNAL */  // the queue only
  input txd_ctx_t                ctx_f                 [NumPorts][NumCtx],
  /* verilator lint_on UNUSEDSIGNAL */
  input logic     [  NumCtx-1:0] free_hit              [NumPorts],
  input logic                    cut_en,
  input logic                    cut_last,
  input logic     [PortIdxW-1:0] rd_port,
  input logic     [    CtxW-1:0] rd_ctx,
  input logic                    txdma_txsched_ctx_free[NumPorts]
);

  // Live contexts over every port, each with its queue.
  logic two_live;  // two live contexts of one queue
  int   n_free;  // contexts freed by this cycle's queue operation

  always_comb begin
    two_live = 1'b0;
    n_free   = 0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumCtx; c++) begin
        n_free += int'(free_hit[p][c]);
        for (int p2 = 0; p2 < NumPorts; p2++) begin
          for (int c2 = 0; c2 < NumCtx; c2++) begin
            if ((p2 * NumCtx + c2) > (p * NumCtx + c) && ctx_valid[p][c] && ctx_live[p][c] &&
                ctx_valid[p2][c2] && ctx_live[p2][c2] && (ctx_f[p][c].qid == ctx_f[p2][c2].qid))
              two_live = 1'b1;
          end
        end
      end
    end
  end

  a_one_live_per_queue :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !two_live);
  a_free_one :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) n_free <= 1);

  // The operation of the last cycle, for the pulse that follows it.
  logic     last_valid;
  ebt_qop_e last_op;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last_valid <= 1'b0;
      last_op    <= QOP_ENABLE;
    end else begin
      last_valid <= qcfg_s0_valid;
      last_op    <= qcfg_s0_op;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_free_not_stop :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      txdma_txsched_ctx_free[p] |-> (last_valid && (last_op != QOP_STOP)));

    for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
      logic own_cut;  // the send's own last cut ends the context in this cycle
      assign own_cut = cut_en && cut_last && (32'(rd_port) == p) && (32'(rd_ctx) == c);

      a_stop_keeps :
      assert property (@(posedge core_clk) disable iff (!core_rst_n)
        (qcfg_s0_valid && (qcfg_s0_op == QOP_STOP) && ctx_valid[p][c] && ctx_live[p][c] &&
         (ctx_f[p][c].qid == qcfg_s0_qid) && !own_cut) |=>
        (ctx_valid[p][c] && ctx_live[p][c]));
    end
  end

endmodule
