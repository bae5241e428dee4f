// ebt_txsched_chk: concurrent assertions of ebt_txsched, bound to every instance.
// Function: the job channel holds until accepted and its seq increments by one per job;
//           grants never exceed the credits and find room in the job FIFO; credits return
//           only for jobs in flight. Drain acknowledgement, against a reference of the
//           QOP_DISABLE and QOP_STOP pushes of this port's TX queues and a shadow of the
//           jobs in flight: an acknowledgement only for such a push not yet acknowledged,
//           never while a job of its queue is in flight nor, for a stop, while the queue's
//           send is in progress (seg_active or hold), and exactly in the cycle after the
//           first cycle, from the third after the push, with neither. Bounded wait: while a
//           function that is on, within its rate and has unclaimed work can be selected (a
//           credit and job FIFO room free), a grant follows within MaxWait cycles. The
//           decision selects only a function that was enabled and not in reset in the cycle
//           before (the registered flags).
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_txsched_chk
  import ebt_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  parameter  int unsigned           Port    = 0,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           NumQ    = Cfg.num_txq,
  localparam int unsigned           Jobs    = Cfg.tx_jobs_port,
  localparam int unsigned           JobsW   = $clog2(Jobs + 1),
  localparam int unsigned           FIdxW   = ebt_cfg_pkg::idx_w(NumFunc),
  localparam int unsigned           QW      = ebt_cfg_pkg::idx_w(NumQ),
  localparam int unsigned           JIdxW   = ebt_cfg_pkg::idx_w(Jobs)
) (
  input logic                        core_clk,
  input logic                        core_rst_n,
  input logic                        qm_all_qcfg_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // ring and completion fields
  input ebt_qcfg_t                   qm_all_qcfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic          [  QID_W-1:0] gr_qid,
  input ebt_qack_t                   txsched_qm_qack,
  input logic          [   NumQ-1:0] send_map,
  input logic                        txsched_txdma_job_valid,
  input logic                        txsched_txdma_job_ready,
  input ebt_tx_job_t                 txsched_txdma_job,
  input logic                        txoff_txsched_credit,
  input logic                        gr_valid,
  input logic                        job_in_ready,
  input logic          [  JobsW-1:0] jobs_out,
  input logic                        txsched_qm_qack_valid,
  input logic                        ack_pend,
  input logic          [NumFunc-1:0] func_on,
  input logic          [NumFunc-1:0] pk_ok,
  input logic          [NumFunc-1:0] tok_ok,
  input logic                        sel_allow,
  input ebt_func_cfg_t               fm_all_func_cfg        [NumFunc],
  input logic                        sel_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // function bits above the table width are zero
  input logic          [ FUNC_W-1:0] sel_func
  /* verilator lint_on UNUSEDSIGNAL */
);

  // The function table's flags of the last cycle: the only ones the decision may act on.
  logic [NumFunc-1:0] on_now;
  logic [NumFunc-1:0] on_last;

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      on_now[f] = fm_all_func_cfg[f].enable && !fm_all_func_cfg[f].flr_active;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      on_last <= '0;
    end else begin
      on_last <= on_now;
    end
  end

  a_sel_on :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    sel_valid |-> on_last[FIdxW'(sel_func)] && func_on[FIdxW'(sel_func)]);

  // Longest wait for a grant with work selectable: DWRR visits repaying deficits (at most the
  // bytes of the jobs in flight, one quantum of at least 64 bytes per visit and cycle) and
  // the three-cycle search pipeline after each.
  localparam int unsigned MaxWait = 16384;

  int unsigned wait_n;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wait_n <= 0;
    end else if (gr_valid || !sel_allow || ((func_on & pk_ok & tok_ok) == '0)) begin
      wait_n <= 0;
    end else begin
      wait_n <= wait_n + 1;
    end
  end

  a_grant_live :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) wait_n < MaxWait);

  a_job_hold :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    txsched_txdma_job_valid && !txsched_txdma_job_ready |=> txsched_txdma_job_valid &&
    $stable(
    txsched_txdma_job
  ));

  a_credit_max :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) 32'(jobs_out) <= Cfg.tx_jobs_port);
  a_grant_credit :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    gr_valid |-> 32'(jobs_out) < Cfg.tx_jobs_port);
  a_credit_ret :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    txoff_txsched_credit |-> jobs_out != '0);
  // The job credit count against a reference kept from the grants and returns (the same
  // properties are proved in place by SymbiYosys: make formal, credit:txsched).
  logic [31:0] ref_jobs;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ref_jobs <= '0;
    end else begin
      ref_jobs <= ref_jobs + 32'(gr_valid) - 32'(txoff_txsched_credit);
    end
  end
  a_credit_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) 32'(jobs_out) == ref_jobs);
  a_job_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) gr_valid |-> job_in_ready);
  a_qack_pend :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) txsched_qm_qack_valid |-> $past(
    ack_pend
  ));

  // ------------------------------------------------------------------ drain acknowledgement
  // Reference: the latest arming push (lat_*) and, for two cycles after it, the one before it
  // if not yet acknowledged (old_*): its acknowledgement may still leave in the cycle the
  // newer push is registered, after which the newer one replaces it. lat_age counts the
  // cycles since the latest push (1 in the cycle after it, saturating at 7).
  logic             arm_in;
  logic             lat_pend;
  logic             lat_stop;
  logic [QID_W-1:0] lat_q;
  logic [      2:0] lat_age;
  logic             old_pend;
  logic             old_stop;
  logic [QID_W-1:0] old_q;
  logic             match_lat;
  logic             match_old;

  assign arm_in = qm_all_qcfg_valid && !qm_all_qcfg.rx &&
                  ((qm_all_qcfg.op == QOP_DISABLE) || (qm_all_qcfg.op == QOP_STOP)) &&
                  (32'(qm_all_qcfg.port) == Port);
  assign match_lat = txsched_qm_qack_valid && lat_pend && (txsched_qm_qack.qid == lat_q) &&
                     (lat_age >= 3'd4);
  assign match_old = txsched_qm_qack_valid && old_pend && (txsched_qm_qack.qid == old_q) &&
                     (lat_age <= 3'd2);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lat_pend <= 1'b0;
      old_pend <= 1'b0;
      lat_age  <= 3'd7;
    end else if (arm_in) begin
      old_pend <= lat_pend && !match_lat;
      lat_pend <= 1'b1;
      lat_age  <= 3'd1;
    end else begin
      if (match_lat) lat_pend <= 1'b0;
      if (match_old || lat_age >= 3'd2) old_pend <= 1'b0;
      if (lat_age != 3'd7) lat_age <= lat_age + 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (arm_in) begin
      old_q    <= lat_q;
      old_stop <= lat_stop;
      lat_q    <= qm_all_qcfg.qid;
      lat_stop <= (qm_all_qcfg.op == QOP_STOP);
    end
  end

  // Shadow of the jobs in flight (grant to credit, in seq order) and its state of the last
  // cycle; the large-send bitmap of the last two cycles.
  logic [QID_W-1:0] sh_qid   [Jobs];
  logic [ Jobs-1:0] sh_vld;
  logic [JIdxW-1:0] sh_wr;
  logic [JIdxW-1:0] sh_rd;
  logic [QID_W-1:0] sh_qid_r [Jobs];
  logic [ Jobs-1:0] sh_vld_r;
  logic [ NumQ-1:0] send_r1;
  logic [ NumQ-1:0] send_r2;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sh_vld   <= '0;
      sh_vld_r <= '0;
      sh_wr    <= '0;
      sh_rd    <= '0;
    end else begin
      sh_vld_r <= sh_vld;
      if (gr_valid) begin
        sh_vld[sh_wr] <= 1'b1;
        sh_wr         <= sh_wr + 1'b1;
      end
      if (txoff_txsched_credit) begin
        sh_vld[sh_rd] <= 1'b0;
        sh_rd         <= sh_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (gr_valid) sh_qid[sh_wr] <= gr_qid;
    sh_qid_r <= sh_qid;
    send_r1  <= send_map;
    send_r2  <= send_r1;
  end

  function automatic logic busy_in(logic [Jobs-1:0] v, logic [QID_W-1:0] ids[Jobs],
                                   logic [QID_W-1:0] q);
    for (int j = 0; j < Jobs; j++) begin
      if (v[j] && ids[j] == q) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic             ack_is_stop;
  logic             lat_busy;  // a job of the latest push's queue in flight
  logic             ack_busy_r;  // a job of the acknowledged queue in flight in the last cycle
  logic             prompt;
  logic [QID_W-1:0] lat_q_r;

  assign ack_is_stop = match_lat ? lat_stop : old_stop;

  assign lat_busy = busy_in(sh_vld, sh_qid, lat_q);
  assign ack_busy_r = busy_in(sh_vld_r, sh_qid_r, txsched_qm_qack.qid);

  // The latest push applied, not yet acknowledged, none of its jobs in flight and, for a
  // stop, its send over in the last cycle: acknowledged in the next cycle.
  assign prompt = lat_pend && !match_lat && (lat_age >= 3'd3) && !lat_busy &&
                  !(lat_stop && send_r1[QW'(lat_q)]);

  always_ff @(posedge core_clk) begin
    lat_q_r <= lat_q;
  end

  a_qack_armed :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    txsched_qm_qack_valid |-> (match_lat || match_old) && !txsched_qm_qack.rx);
  a_qack_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    txsched_qm_qack_valid |-> !ack_busy_r);
  a_qack_send :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    txsched_qm_qack_valid && ack_is_stop |->
    !send_r1[QW'(txsched_qm_qack.qid)] && !send_r2[QW'(txsched_qm_qack.qid)]);
  a_qack_prompt :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    prompt |=> txsched_qm_qack_valid && (txsched_qm_qack.qid == lat_q_r));

  // Consecutive jobs carry consecutive seq numbers.
  logic                 seq_seen;
  logic [JOB_SEQ_W-1:0] seq_next;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      seq_seen <= 1'b0;
      seq_next <= '0;
    end else if (txsched_txdma_job_valid && txsched_txdma_job_ready) begin
      seq_seen <= 1'b1;
      seq_next <= txsched_txdma_job.seq + 1'b1;
    end
  end

  a_seq :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    txsched_txdma_job_valid && seq_seen |-> txsched_txdma_job.seq == seq_next);

endmodule
