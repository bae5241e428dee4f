// ebt_txdma_chk: concurrent assertions of ebt_txdma, bound to every instance.
// Function: valid and payload held until ready on the unit's shared output channels
//           (descriptor request, AR, qerr). The job intake is checked by ebt_txdma_jobs_chk,
//           the per-port channels by ebt_txdma_drain_chk.
// Latency:  checker only.
// Handshakes: observes the unit's channels.
module ebt_txdma_chk
  import ebt_pkg::*;
(
  input logic             core_clk,
  input logic             core_rst_n,
  input logic             txdma_dfetch_desc_req_valid,
  input logic             txdma_dfetch_desc_req_ready,
  input ebt_tx_desc_req_t txdma_dfetch_desc_req,
  input logic             txdma_axi_ar_valid,
  input logic             txdma_axi_ar_ready,
  input ebt_axi_req_t     txdma_axi_ar,
  input logic             txdma_qm_qerr_valid,
  input logic             txdma_qm_qerr_ready,
  input ebt_qerr_t        txdma_qm_qerr
);

  a_dreq_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (txdma_dfetch_desc_req_valid && !txdma_dfetch_desc_req_ready) |=>
    (txdma_dfetch_desc_req_valid && $stable(
    txdma_dfetch_desc_req
  )));
  a_ar_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (txdma_axi_ar_valid && !txdma_axi_ar_ready) |=>
    (txdma_axi_ar_valid && $stable(
    txdma_axi_ar
  )));
  a_qerr_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (txdma_qm_qerr_valid && !txdma_qm_qerr_ready) |=>
    (txdma_qm_qerr_valid && $stable(
    txdma_qm_qerr
  )));

endmodule
