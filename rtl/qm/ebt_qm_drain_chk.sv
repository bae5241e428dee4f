// ebt_qm_drain_chk: concurrent assertions of the qm drain engine, bound to ebt_qm_drain.
// Function: the engine state is a legal one; a queue is taken only while idle, from one
//           source at a time (disable FIFO or one stop bitmap), and a bitmap grant is taken
//           only while valid; acknowledgements are recorded only while the engine waits for
//           them; cmpl's drain is requested only after the drain set (a stop needs no dfetch
//           acknowledgement); the done operation (COP_DDONE, COP_SDONE: the stop's fn_err)
//           is issued only after cmpl's acknowledgement of the queue, and matches the kind;
//           the start and done results come back only while waited for.
// Latency:  checker only.
// Handshakes: observes internal signals of ebt_qm_drain.
module ebt_qm_drain_chk
  import ebt_pkg::*;
  import ebt_qm_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input ebt_qm_drain_state_e d_state,
  input ebt_qm_drain_state_e d_state_next,
  input logic                take,
  input logic                take_stop,
  input logic                fifo_pop,
  input logic                bm_grant_valid     [2],
  input logic                bm_grant_ready     [2],
  input logic                cur_stop,
  input ebt_qack_t           cur_q,
  input logic                ack_fetch,
  input logic                ack_unit,
  input logic                fetch_ack_now,
  input logic                unit_ack_now,
  input logic                drn_op_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // only the operation code is checked
  input ebt_qm_op_t          drn_op,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                dstart_done,
  input logic                ddone,
  input logic                qm_cmpl_drain_valid,
  input logic                cmpl_qm_qack_valid,
  input ebt_qack_t           cmpl_qm_qack
);

  logic done_op;
  assign done_op = drn_op_valid && ((drn_op.op == COP_DDONE) || (drn_op.op == COP_SDONE));

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    d_state inside {D_IDLE, D_START, D_ACKS, D_CMPL, D_CWAIT, D_DONE, D_DWAIT});
  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
    {fifo_pop, bm_grant_ready[0], bm_grant_ready[1]}
  ));
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fifo_pop || bm_grant_ready[0] || bm_grant_ready[1]) |-> take && (d_state == D_IDLE));
  a_grant_tx :
  assert property (@(posedge clk) disable iff (!rst_n) bm_grant_ready[0] |-> bm_grant_valid[0]);
  a_grant_rx :
  assert property (@(posedge clk) disable iff (!rst_n) bm_grant_ready[1] |-> bm_grant_valid[1]);
  a_take_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> (take_stop ? (bm_grant_ready[0] || bm_grant_ready[1]) : fifo_pop));
  a_kind_taken :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> (cur_stop == $past(take_stop)));
  a_ack_fetch_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
    ack_fetch
  ) |-> $past(
    d_state == D_ACKS
  ));
  a_ack_unit_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
    ack_unit
  ) |-> $past(
    d_state == D_ACKS
  ));
  a_cmpl_after_acks :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((d_state == D_ACKS) && (d_state_next == D_CMPL))
    |-> (ack_unit || unit_ack_now) && (cur_stop || ack_fetch || fetch_ack_now));
  a_cmpl_req_state :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
    qm_cmpl_drain_valid
  ) |-> $past(
    d_state == D_ACKS
  ));
  a_done_after_cack :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
    d_state == D_DONE
  ) |-> $past(
    cmpl_qm_qack_valid && (cmpl_qm_qack == cur_q) && (d_state == D_CWAIT)
  ));
  a_done_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_op |-> (d_state == D_DONE) && (drn_op.op == (cur_stop ? COP_SDONE : COP_DDONE)));
  a_start_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    (drn_op_valid && !done_op)
    |-> (d_state == D_START) && (drn_op.op == (cur_stop ? COP_SSTART : COP_DSTART)));
  a_start_result :
  assert property (@(posedge clk) disable iff (!rst_n) dstart_done |-> (d_state == D_START));
  a_done_result :
  assert property (@(posedge clk) disable iff (!rst_n) ddone |-> (d_state == D_DWAIT));

endmodule
