// ebt_txoff_credit_chk: concurrent assertions of ebt_txoff_credit.
// Function: the job-order FIFO never refuses a meta; the released-frame count never exceeds
//           the pipeline jobs (not flushes) waiting for their credit, kept here by its own
//           count, nor the jobs in the FIFO; a release never comes without such a job; a
//           credit only for a job.
// Latency:  checker only.
// Handshakes: observes the pulses and the FIFO.
module ebt_txoff_credit_chk #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg  = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           Jobs = Cfg.tx_jobs_port,
  localparam int unsigned           CntW = $clog2(Jobs + 1)
) (
  input logic            clk,
  input logic            rst_n,
  input logic            meta_fire,
  input logic            meta_flush,
  input logic            released,
  input logic            credit,
  input logic            job_in_ready,
  input logic            head_valid,
  input logic            head_flush,
  input logic [CntW-1:0] rel_count,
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

  // Pipeline jobs (not flushes) taken and not yet credited.
  int unsigned pipe_jobs;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_jobs <= 0;
    end else begin
      pipe_jobs <= pipe_jobs + 32'(meta_fire && !meta_flush) - 32'(credit && !head_flush);
    end
  end

  a_order_room :
  assert property (@(posedge clk) disable iff (!chk_on) meta_fire |-> job_in_ready);
  a_credit_has_job :
  assert property (@(posedge clk) disable iff (!chk_on) credit |-> head_valid);
  a_release_has_job :
  assert property (@(posedge clk) disable iff (!chk_on) released |-> (32'(rel_count) < pipe_jobs));
  a_rel_within_jobs :
  assert property (@(posedge clk) disable iff (!chk_on)
    (32'(rel_count) <= pipe_jobs) && (pipe_jobs <= 32'(job_count)) && (32'(job_count) <= Jobs));
  a_pipe_credit_released :
  assert property (@(posedge clk) disable iff (!chk_on)
    (credit && !head_flush) |-> (rel_count != '0));

endmodule
