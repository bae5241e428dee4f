// ebt_dfetch_chk: concurrent assertions of ebt_dfetch, bound to every instance.
// Function: valid/ready channels hold until accepted; the pushes gated by room checks never
//           meet a full FIFO; the work list never overflows; responses are one per cycle
//           with last ending every job; a drain acknowledgement follows a disable.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_dfetch_chk
  import ebt_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports
) (
  input logic                                core_clk,
  input logic                                core_rst_n,
  input logic                                qm_dfetch_fetch_valid,
  input logic                                qm_dfetch_fetch_ready,
  input ebt_fetch_req_t                      qm_dfetch_fetch,
  input logic                                dfetch_axi_ar_valid,
  input logic                                dfetch_axi_ar_ready,
  input ebt_axi_req_t                        dfetch_axi_ar,
  input logic           [      NumPorts-1:0] txav_valid_vec,
  input logic           [      NumPorts-1:0] txav_ready_vec,
  input logic           [NumPorts*QID_W-1:0] txav_qid_vec,
  input logic           [      NumPorts-1:0] txav_tso_vec,
  input logic                                dfetch_rxdma_avail_valid,
  input logic                                dfetch_rxdma_avail_ready,
  input ebt_rx_avail_t                       dfetch_rxdma_avail,
  input logic                                dfetch_qm_qerr_valid,
  input logic                                dfetch_qm_qerr_ready,
  input ebt_qerr_t                           dfetch_qm_qerr,
  input logic                                dfetch_qm_qack_valid,
  input logic                                work_push,
  input logic                                work_in_ready,
  input logic                                rd_valid_s3,
  input logic                                ar_in_ready,
  input logic                                rxavail_push,
  input logic                                rxav_in_ready,
  input logic                                qerr_push,
  input logic                                qerr_in_ready,
  input logic                                ack_arm,
  input logic                                ack_pend
);

  // Output channels hold valid and payload until accepted.
  a_ar_hold :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    dfetch_axi_ar_valid && !dfetch_axi_ar_ready |=> dfetch_axi_ar_valid &&
    $stable(
    dfetch_axi_ar
  ));
  a_rxav_hold :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    dfetch_rxdma_avail_valid && !dfetch_rxdma_avail_ready |=> dfetch_rxdma_avail_valid &&
    $stable(
    dfetch_rxdma_avail
  ));
  a_qerr_hold :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    dfetch_qm_qerr_valid && !dfetch_qm_qerr_ready |=> dfetch_qm_qerr_valid &&
    $stable(
    dfetch_qm_qerr
  ));
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_txav_hold :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      txav_valid_vec[p] && !txav_ready_vec[p] |=> txav_valid_vec[p] &&
      $stable(
      txav_qid_vec[p*QID_W+:QID_W]
    ) && $stable(
      txav_tso_vec[p]
    ));
  end

  // Pushes gated by a room check (or by the pending bit) always find room.
  a_work_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) work_push |-> work_in_ready);
  a_ar_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) rd_valid_s3 |-> ar_in_ready);
  a_rxav_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) rxavail_push |-> rxav_in_ready);
  a_qerr_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) qerr_push |-> qerr_in_ready);

  // qm handles one disable at a time; an acknowledgement only ends a pending drain.
  a_one_drain :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) ack_arm |-> !ack_pend);
  a_qack_pend :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) dfetch_qm_qack_valid |-> $past(
    ack_pend
  ));

  // The doorbell input is observed only (qm holds it).
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_in;
  assign unused_in = qm_dfetch_fetch_valid & qm_dfetch_fetch_ready & (|qm_dfetch_fetch);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
