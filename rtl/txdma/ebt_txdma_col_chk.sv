// ebt_txdma_col_chk: concurrent assertions of ebt_txdma_col (txdma descriptor collector).
// Function: a response arrives only for an open request (a job waits at the pending queue's
//           head) and never while a continuation is at the head; the probe end never both
//           makes a context live and frees it.
// Latency:  checker only.
// Handshakes: observes the collector's response stage, pending head and stage fin.
module ebt_txdma_col_chk (
  input logic core_clk,
  input logic core_rst_n,
  input logic rsp_s0_valid,
  input logic pend_valid,
  input logic cont_head,
  input logic fin_live,
  input logic fin_free
);

  a_rsp_open :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) rsp_s0_valid |-> pend_valid);
  // A packet job waits behind a pending continuation, so no response arrives during a cut.
  a_rsp_not_cont :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) rsp_s0_valid |-> !cont_head);
  a_fin_one :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !(fin_free && fin_live));

endmodule
