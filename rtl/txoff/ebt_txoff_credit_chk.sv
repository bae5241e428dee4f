// ebt_txoff_credit_chk: concurrent assertions of ebt_txoff_credit.
// Function: neither FIFO ever refuses its write; the released-frame count never exceeds the
//           committed jobs, nor these the pipeline jobs (not flushes) waiting for their
//           credit, kept here by its own count, nor these the jobs in the FIFO; a release
//           never comes without a committed job; the taken count never exceeds the committed
//           jobs with a completion request, kept here, and a take never comes without a
//           request pushed and not taken; a credit only for a job; a pipeline job's credit
//           only after its release and, with a completion request, after its take.
// Latency:  checker only.
// Handshakes: observes the pulses and the FIFOs.
module ebt_txoff_credit_chk #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg  = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           Jobs = Cfg.tx_jobs_port,
  localparam int unsigned           CntW = $clog2(Jobs + 1)
) (
  input logic            clk,
  input logic            rst_n,
  input logic            meta_fire,
  input logic            meta_flush,
  input logic            committed,
  input logic            committed_cmpl,
  input logic            released,
  input logic            cmpl_taken,
  input logic            credit,
  input logic            job_in_ready,
  input logic            head_valid,
  input logic            head_flush,
  input logic            cmt_in_ready,
  input logic            cmt_valid,
  input logic            cmt_cmpl,
  input logic [CntW-1:0] cmt_count,
  input logic [CntW-1:0] rel_count,
  input logic [CntW-1:0] taken_count,
  input logic [CntW-1:0] job_count
);

  logic chk_on;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_on <= 1'b0;
    end else begin
      chk_on <= 1'b1;
    end
  end

  // Pipeline jobs (not flushes) taken and not yet credited; committed jobs with a completion
  // request not yet credited; completion requests pushed and not yet taken.
  int unsigned pipe_jobs;
  int unsigned cmpl_jobs;
  int unsigned cmpl_pend;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_jobs <= 0;
      cmpl_jobs <= 0;
      cmpl_pend <= 0;
    end else begin
      pipe_jobs <= pipe_jobs + 32'(meta_fire && !meta_flush) - 32'(credit && !head_flush);
      cmpl_jobs <= cmpl_jobs + 32'(committed && committed_cmpl)
                 - 32'(credit && !head_flush && cmt_cmpl);
      cmpl_pend <= cmpl_pend + 32'(committed && committed_cmpl) - 32'(cmpl_taken);
    end
  end

  a_order_room :
  assert property (@(posedge clk) disable iff (!chk_on) meta_fire |-> job_in_ready);
  a_commit_room :
  assert property (@(posedge clk) disable iff (!chk_on) committed |-> cmt_in_ready);
  a_credit_has_job :
  assert property (@(posedge clk) disable iff (!chk_on) credit |-> head_valid);
  a_release_has_job :
  assert property (@(posedge clk) disable iff (!chk_on) released |-> (rel_count < cmt_count));
  a_rel_within_jobs :
  assert property (@(posedge clk) disable iff (!chk_on)
    (rel_count <= cmt_count) && (32'(cmt_count) <= pipe_jobs)
    && (pipe_jobs <= 32'(job_count)) && (32'(job_count) <= Jobs));
  a_take_has_request :
  assert property (@(posedge clk) disable iff (!chk_on) cmpl_taken |-> (cmpl_pend > 0));
  a_taken_within_jobs :
  assert property (@(posedge clk) disable iff (!chk_on)
    (32'(taken_count) + cmpl_pend == cmpl_jobs) && (cmpl_jobs <= 32'(cmt_count)));
  a_pipe_credit_released :
  assert property (@(posedge clk) disable iff (!chk_on)
    (credit && !head_flush) |-> (rel_count != '0) && cmt_valid);
  a_pipe_credit_taken :
  assert property (@(posedge clk) disable iff (!chk_on)
    (credit && !head_flush && cmt_cmpl) |-> (taken_count != '0));

endmodule
