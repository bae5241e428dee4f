// ebt_txdma_fbusy: per-function transmit work of txdma for the function-level reset drain.
// Function: one count per function of its work that can still make a payload read or a
//           frame: jobs taken and waiting for their descriptors or cut, buffers not yet cut
//           into reads, reads cut and not yet answered (last R beat), and jobs sent to txoff
//           without flush whose credit txoff has not yet returned (a FIFO per port of the
//           function and sent bit of every job the drain took, popped by the credit, which
//           comes back in job order). A job waiting in a job queue whose reads have all been
//           answered is not counted: once its function's queues are scrubbed it is flushed
//           at the head of its port's drain, and sends nothing. Buffers are counted apart,
//           per reset generation (flipped at done), and the current generation's are left
//           out of the level while the function's reset walk has ended
//           (fm_txdma_flr_walked): such a buffer, like an older generation's, makes no read
//           when it reaches w0.
// Latency:  events registered once, count one cycle later: an event in cycle t shows in
//           txdma_fm_tx_busy at t + 2. A pending job's pop is registered twice, so that the
//           buffer a continuation's cut pushes one cycle after its pop is counted first.
// Handshakes: events are single-cycle pulses without ready; the sent FIFOs never refuse a
//           push (jobs in flight per port are within the scheduler's credits).
module ebt_txdma_fbusy
  import ebt_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumFunc  = Cfg.num_func
) (
  input  logic               core_clk,
  input  logic               core_rst_n,
  // Job intake: a job taken into the pending queue; the pending queue's pop
  input  logic               take_valid,
  input  logic [ FUNC_W-1:0] take_func,
  input  logic               pop_valid,
  input  logic [ FUNC_W-1:0] pop_func,
  // Buffers pushed into a buffer queue: from a descriptor response, from a cut
  input  logic               rsp_valid,
  input  logic [ FUNC_W-1:0] rsp_func,
  input  logic               rsp_gen,
  input  logic               eo_valid,
  input  logic [ FUNC_W-1:0] eo_func,
  input  logic               eo_gen,
  // Read walker: a read cut from a buffer; a buffer leaves w0 (its last read cut, or its
  // rest dropped); a read's last beat returned
  input  logic               read_valid,
  input  logic [ FUNC_W-1:0] read_func,
  input  logic               buf_done_valid,
  input  logic [ FUNC_W-1:0] buf_done_func,
  input  logic               buf_done_gen,
  input  logic               done_valid,
  input  logic [ FUNC_W-1:0] done_func,
  // Drains: a job taken (sent: not flushed), per port
  input  logic               sent_valid         [NumPorts],
  input  logic               sent_busy          [NumPorts],
  input  logic [ FUNC_W-1:0] sent_func          [NumPorts],
  // Credit returned by txoff, one per job in job order, per port
  input  logic               txoff_txdma_credit [NumPorts],
  // From fm: per function, its reset walk has ended (level)
  input  logic [NumFunc-1:0] fm_txdma_flr_walked,
  // Per function: its reset generation, kept with every buffer pushed (flops)
  output logic [NumFunc-1:0] fn_gen,
  // To fm: per function, work of it is in txdma or in txoff (level)
  output logic [NumFunc-1:0] txdma_fm_tx_busy
);

  localparam int unsigned Jobs = Cfg.tx_jobs_port;
  localparam int unsigned FIdxW = ebt_cfg_pkg::idx_w(NumFunc);
  // Largest count: pending jobs, buffer queues (32 each) and walker stages, tags, jobs
  // in txoff; the checker asserts it.
  localparam int unsigned MaxWork = 8 + NumPorts * (64 + Jobs) + Cfg.tx_rd_outst;
  localparam int unsigned CntW = $clog2(MaxWork + 1);
  localparam int unsigned NumInc = 2 + NumPorts;
  localparam int unsigned NumDec = 2 + NumPorts;
  localparam int unsigned NumBufInc = 2;

  typedef struct packed {
    logic             busy;
    logic [FIdxW-1:0] func;
  } sent_t;

  // ---------------------------------------------------------------------------- sent FIFOs
  logic  sent_out_valid[NumPorts];
  sent_t sent_head     [NumPorts];
  logic  sent_in_ready [NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_sent
    sent_t sent_in;
    assign sent_in.busy = sent_busy[p];
    assign sent_in.func = sent_func[p][FIdxW-1:0];

    /* verilator lint_off PINCONNECTEMPTY */
    ebt_fifo #(
      .Width($bits(sent_t)),
      .Depth(Jobs)
    ) u_sent (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .in_valid  (sent_valid[p]),
      .in_ready  (sent_in_ready[p]),
      .in_data   (sent_in),
      .out_valid (sent_out_valid[p]),
      .out_ready (txoff_txdma_credit[p]),
      .out_data  (sent_head[p]),
      .fifo_count()                        // fill level not needed
      /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // ---------------------------------------------------------------------------- events
  // Registered once (the decodes and adds then start from flops); the pending pop twice.
  logic [   NumInc-1:0] inc_v_s1;
  logic [    FIdxW-1:0] inc_f_s1  [   NumInc];
  logic [   NumDec-1:0] dec_v_s1;
  logic [    FIdxW-1:0] dec_f_s1  [   NumDec];
  logic                 pop_v_s0;
  logic [    FIdxW-1:0] pop_f_s0;
  // Buffer events: pushed from a response, pushed from a cut; leaves w0.
  logic [NumBufInc-1:0] binc_v_s1;
  logic [    FIdxW-1:0] binc_f_s1 [NumBufInc];
  logic [NumBufInc-1:0] binc_g_s1;
  logic                 bdec_v_s1;
  logic [    FIdxW-1:0] bdec_f_s1;
  logic                 bdec_g_s1;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      inc_v_s1  <= '0;
      dec_v_s1  <= '0;
      pop_v_s0  <= 1'b0;
      binc_v_s1 <= '0;
      bdec_v_s1 <= 1'b0;
    end else begin
      pop_v_s0     <= pop_valid;
      inc_v_s1[0]  <= take_valid;
      inc_v_s1[1]  <= read_valid;
      dec_v_s1[0]  <= pop_v_s0;
      dec_v_s1[1]  <= done_valid;
      binc_v_s1[0] <= rsp_valid;
      binc_v_s1[1] <= eo_valid;
      bdec_v_s1    <= buf_done_valid;
      for (int p = 0; p < NumPorts; p++) begin
        inc_v_s1[2+p] <= sent_valid[p] && sent_busy[p];
        dec_v_s1[2+p] <= txoff_txdma_credit[p] && sent_out_valid[p] && sent_head[p].busy;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (pop_valid) pop_f_s0 <= pop_func[FIdxW-1:0];
    if (take_valid) inc_f_s1[0] <= take_func[FIdxW-1:0];
    if (read_valid) inc_f_s1[1] <= read_func[FIdxW-1:0];
    if (rsp_valid) binc_f_s1[0] <= rsp_func[FIdxW-1:0];
    if (rsp_valid) binc_g_s1[0] <= rsp_gen;
    if (eo_valid) binc_f_s1[1] <= eo_func[FIdxW-1:0];
    if (eo_valid) binc_g_s1[1] <= eo_gen;
    if (buf_done_valid) bdec_f_s1 <= buf_done_func[FIdxW-1:0];
    if (buf_done_valid) bdec_g_s1 <= buf_done_gen;
    if (pop_v_s0) dec_f_s1[0] <= pop_f_s0;
    if (done_valid) dec_f_s1[1] <= done_func[FIdxW-1:0];
    for (int p = 0; p < NumPorts; p++) begin
      if (sent_valid[p]) inc_f_s1[2+p] <= sent_func[p][FIdxW-1:0];
      if (txoff_txdma_credit[p]) dec_f_s1[2+p] <= sent_head[p].func;
    end
  end

  // ---------------------------------------------------------------------------- counts
  // Buffers are counted per generation (index: the generation kept with the buffer).
  logic [CntW-1:0] work_cnt[NumFunc];
  logic [     3:0] work_inc[NumFunc];
  logic [     3:0] work_dec[NumFunc];
  logic [CntW-1:0] buf_cnt [NumFunc] [2];
  logic [     1:0] buf_inc [NumFunc] [2];
  logic            buf_dec [NumFunc] [2];

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      work_inc[f] = '0;
      work_dec[f] = '0;
      for (int i = 0; i < NumInc; i++) begin
        work_inc[f] = work_inc[f] + 4'(inc_v_s1[i] && (inc_f_s1[i] == FIdxW'(f)));
      end
      for (int i = 0; i < NumDec; i++) begin
        work_dec[f] = work_dec[f] + 4'(dec_v_s1[i] && (dec_f_s1[i] == FIdxW'(f)));
      end
      for (int g = 0; g < 2; g++) begin
        buf_inc[f][g] = 2'(binc_v_s1[0] && (binc_f_s1[0] == FIdxW'(f)) && (binc_g_s1[0] == g[0]))
                      + 2'(binc_v_s1[1] && (binc_f_s1[1] == FIdxW'(f)) && (binc_g_s1[1] == g[0]));
        buf_dec[f][g] = bdec_v_s1 && (bdec_f_s1 == FIdxW'(f)) && (bdec_g_s1 == g[0]);
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        work_cnt[f]   <= '0;
        buf_cnt[f][0] <= '0;
        buf_cnt[f][1] <= '0;
      end
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        work_cnt[f] <= work_cnt[f] + CntW'(work_inc[f]) - CntW'(work_dec[f]);
        for (int g = 0; g < 2; g++) begin
          buf_cnt[f][g] <= buf_cnt[f][g] + CntW'(buf_inc[f][g]) - CntW'(buf_dec[f][g]);
        end
      end
    end
  end

  // A buffer of a function whose reset walk has ended is dropped at w0: it can no longer
  // make a read or a frame, so it does not hold the function's drain. The level is used
  // here two cycles after w0 sees it, when the read of a buffer cut just before w0 saw it
  // is in the work count: the function's level never drops between the hand-over.
  // The generation flips at done (the walk level falls), so that the buffers still queued
  // then, all of the old incarnation, stay dropped at w0 after done. They stay in the
  // level (stale count) until dropped: the function's next reset waits for them, so that no
  // buffer is two generations old when the generation flips back.
  logic [NumFunc-1:0] walked_s1;
  logic [NumFunc-1:0] walked_s2;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      walked_s1 <= '0;
      walked_s2 <= '0;
      fn_gen    <= '0;
    end else begin
      walked_s1 <= fm_txdma_flr_walked;
      walked_s2 <= walked_s1 & fm_txdma_flr_walked;
      fn_gen    <= fn_gen ^ (walked_s1 & ~fm_txdma_flr_walked);
    end
  end

  logic [NumFunc-1:0] buf_cur;  // buffers of the function's generation
  logic [NumFunc-1:0] buf_stale;  // buffers of the generation before

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      buf_cur[f]          = buf_cnt[f][fn_gen[f]] != '0;
      buf_stale[f]        = buf_cnt[f][!fn_gen[f]] != '0;
      txdma_fm_tx_busy[f] = (work_cnt[f] != '0) || (buf_cur[f] && !walked_s2[f]) || buf_stale[f];
    end
  end

  // Function numbers above the table width are not used; the FIFO readies are checked in
  // the checker module.
  logic unused_fbusy;
  always_comb begin
    unused_fbusy = ^take_func ^ ^pop_func ^ ^rsp_func ^ ^eo_func ^ ^read_func ^ ^done_func ^
                   ^buf_done_func;
    for (int p = 0; p < NumPorts; p++) begin
      unused_fbusy = unused_fbusy ^ sent_in_ready[p] ^ (^sent_func[p]);
    end
  end

endmodule
