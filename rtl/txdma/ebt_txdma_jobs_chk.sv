// ebt_txdma_jobs_chk: concurrent assertions of ebt_txdma_jobs (txdma job intake).
// Function: the reservations that replace ready on the descriptor responses hold: a buffer
//           queue and a job queue never refuse a push, and a response arrives only while a
//           request is open; job ready only with valid; the job-queue reservation count stays
//           within the queue's depth.
// Latency:  checker only.
// Handshakes: observes the intake's channels and reservation counters.
module ebt_txdma_jobs_chk
  import ebt_pkg::*;
  import ebt_txdma_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           JobCntW  = $clog2(Cfg.tx_jobs_port + 1)
) (
  input logic core_clk,
  input logic core_rst_n,
  input logic txsched_txdma_job_valid[NumPorts],
  input logic txsched_txdma_job_ready[NumPorts],
  input logic rsp_s0_valid,
  input logic buf_push,
  input logic buf_in_ready[NumPorts],
  input logic col_end,
  /* verilator lint_off UNUSEDSIGNAL */
  input txd_pend_t pend_head,  // the checker needs the port only
  /* verilator lint_on UNUSEDSIGNAL */
  input logic pend_out_valid,
  input logic jq_in_ready[NumPorts],
  input logic [JobCntW-1:0] job_rsv[NumPorts]
);

  a_buf_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    buf_push |-> buf_in_ready[pend_head.port]);
  a_jobq_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    col_end |-> jq_in_ready[pend_head.port]);
  a_rsp_open :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) rsp_s0_valid |-> pend_out_valid);

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_job_ready :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      txsched_txdma_job_ready[p] |-> txsched_txdma_job_valid[p]);
    a_job_rsv_max :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      32'(job_rsv[p]) <= Cfg.tx_jobs_port);
  end

endmodule
