// ebt_txoff_credit: job credits of one transmit offload port, returned in job order.
// Function: a job-order FIFO of Cfg.tx_jobs_port one-bit entries (the job is a flush meta)
//           is written with each meta; a commit-order FIFO of as many one-bit entries (the
//           frame has a completion request) with each frame committed; a count holds the
//           frames the TX buffer reader has released (a sent frame's last beat, a dropped
//           frame's record), another the completion requests cmpl has taken, whose credit is
//           not yet returned. The head returns its credit when it is a flush, or when it is
//           another job, the release count is not zero and the job has no completion
//           request or the taken count is not zero. Frames commit, release and push their
//           completion requests in job order, so each count's oldest unit is the head's: a
//           job's credit follows both its frame's release and cmpl's acceptance of its
//           completion, every acknowledgement that waits for the credit (a disable's drain,
//           a function-level reset's work count) comes after that acceptance, and txdma's
//           drain record pops in step.
// Latency:  a meta, release or take in cycle t gives its credit at t + 1 at the earliest.
// Handshakes: meta_fire, committed, released and cmpl_taken are pulses; credit is one pulse
//           per job, at most one per cycle, from flops (FIFO heads and counts).
module ebt_txoff_credit #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg  = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           Jobs = Cfg.tx_jobs_port,
  localparam int unsigned           CntW = $clog2(Jobs + 1)
) (
  input  logic clk,
  input  logic rst_n,
  // job intake: a meta taken this cycle, and whether it is a flush
  input  logic meta_fire,
  input  logic meta_flush,
  // finalize stage: a frame committed this cycle, and whether it pushed a completion request
  input  logic committed,
  input  logic committed_cmpl,
  // TX buffer reader: a frame released this cycle (sent or dropped), in job order
  input  logic released,
  // completion request FIFO: a request taken by cmpl this cycle (valid and ready)
  input  logic cmpl_taken,
  // job credit (txoff -> txsched, txdma)
  output logic credit
);

  if (Jobs < 2) begin : g_bad_jobs
    $error("ebt_txoff_credit: tx_jobs_port must be at least 2");
  end

  logic            job_in_ready;  // never low on a meta (jobs within the credits); checked
  logic            head_valid;
  logic            head_flush;
  logic [CntW-1:0] job_count;  // jobs in txoff whose credit is not yet returned
  logic            cmt_in_ready;  // never low on a commit (committed jobs within the jobs)
  logic            cmt_valid;  // the oldest committed job without its credit is known
  logic            cmt_cmpl;  // ... and has a completion request
  logic [CntW-1:0] cmt_count;  // committed jobs whose credit is not yet returned
  logic [CntW-1:0] rel_count;  // frames released whose credit is not yet returned
  logic [CntW-1:0] taken_count;  // completion requests taken whose credit is not yet returned
  logic            head_pipe_pop;  // the head is a pipeline job and takes a released frame
  logic            head_pipe_ok;  // ... and its completion request, if any, was taken

  ebt_fifo #(
    .Width(1),
    .Depth(Jobs)
  ) u_order (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (meta_fire),
    .in_ready  (job_in_ready),
    .in_data   (meta_flush),
    .out_valid (head_valid),
    .out_ready (credit),
    .out_data  (head_flush),
    .fifo_count(job_count)
  );

  ebt_fifo #(
    .Width(1),
    .Depth(Jobs)
  ) u_commit (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (committed),
    .in_ready  (cmt_in_ready),
    .in_data   (committed_cmpl),
    .out_valid (cmt_valid),
    .out_ready (head_pipe_pop),
    .out_data  (cmt_cmpl),
    .fifo_count(cmt_count)
  );

  // A released frame was committed before, so the commit FIFO's head is the head job's.
  assign head_pipe_ok  = (rel_count != '0) && (!cmt_cmpl || (taken_count != '0));
  assign credit        = head_valid && (head_flush || head_pipe_ok);
  assign head_pipe_pop = credit && !head_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_count <= '0;
    end else if (released || head_pipe_pop) begin
      rel_count <= rel_count + CntW'(released) - CntW'(head_pipe_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= '0;
    end else if (cmpl_taken || (head_pipe_pop && cmt_cmpl)) begin
      taken_count <= taken_count + CntW'(cmpl_taken) - CntW'(head_pipe_pop && cmt_cmpl);
    end
  end

  // The FIFOs' readies and fill levels are read by the checker only.
  logic unused_credit;
  assign unused_credit = ^{job_in_ready, job_count, cmt_in_ready, cmt_valid, cmt_count};

endmodule
