// ebt_txoff_credit: job credits of one transmit offload port, returned in job order.
// Function: a job-order FIFO of Cfg.tx_jobs_port one-bit entries (the job is a flush meta)
//           is written with each meta; a count holds the frames the TX buffer reader has
//           released (a sent frame's last beat, a dropped frame's record) whose credit is
//           not yet returned. The head returns its credit when it is a flush, or when it is
//           another job and the count is not zero. The reader releases frames in job order,
//           so each credit is its own job's, and txdma's drain record pops in step.
// Latency:  a meta or a release in cycle t gives its credit at t + 1 at the earliest.
// Handshakes: meta_fire and released are pulses; credit is one pulse per job, at most one
//           per cycle, from flops (FIFO head and count).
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
  // TX buffer reader: a frame released this cycle (sent or dropped), in job order
  input  logic released,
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
  logic [CntW-1:0] rel_count;  // frames released whose credit is not yet returned
  logic            head_pipe_pop;  // the head is a pipeline job and takes a released frame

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

  assign credit        = head_valid && (head_flush || (rel_count != '0));
  assign head_pipe_pop = credit && !head_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_count <= '0;
    end else if (released || head_pipe_pop) begin
      rel_count <= rel_count + CntW'(released) - CntW'(head_pipe_pop);
    end
  end

  // The FIFO's ready and fill level are read by the checker only.
  logic unused_credit;
  assign unused_credit = ^{job_in_ready, job_count};

endmodule
