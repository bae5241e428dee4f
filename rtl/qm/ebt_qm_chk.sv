// ebt_qm_chk: concurrent assertions of the queue manager, bound to ebt_qm.
// Function: valid and payload stable until ready on every output channel with a ready;
//           qcfg pushes at least QCFG_GAP cycles apart; one register answer per cycle and
//           never both front-end and window answers at once; error-report grants one-hot.
// Latency:  checker only.
// Handshakes: observes the channels of ebt_qm.
module ebt_qm_chk
  import ebt_pkg::*;
  import ebt_qm_pkg::*;
#(
  parameter int unsigned NumErr = 5
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic                        qm_all_qcfg_valid,
  input logic                        qm_dfetch_fetch_valid,
  input logic                        qm_dfetch_fetch_ready,
  input ebt_fetch_req_t              qm_dfetch_fetch,
  input logic                        qm_cmpl_cqdb_valid,
  input logic                        qm_cmpl_cqdb_ready,
  input ebt_cq_db_t                  qm_cmpl_cqdb,
  input logic                        qm_cmpl_drain_valid,
  input logic                        qm_cmpl_drain_ready,
  input ebt_qack_t                   qm_cmpl_drain,
  input logic                        qm_fm_fn_err_valid,
  input logic                        qm_fm_fn_err_ready,
  input ebt_fn_err_t                 qm_fm_fn_err,
  input logic                        s1_rsp,
  input logic                        ctx_rsp_valid,
  input logic           [NumErr-1:0] err_grant,
  input logic                        cq_in_valid,
  input logic                        cq_in_ready,
  input logic           [       2:0] cq_count
);

  a_fetch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (qm_dfetch_fetch_valid && !qm_dfetch_fetch_ready)
    |=> (qm_dfetch_fetch_valid && $stable(
    qm_dfetch_fetch
  )));
  a_cqdb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (qm_cmpl_cqdb_valid && !qm_cmpl_cqdb_ready)
    |=> (qm_cmpl_cqdb_valid && $stable(
    qm_cmpl_cqdb
  )));
  a_drain_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (qm_cmpl_drain_valid && !qm_cmpl_drain_ready)
    |=> (qm_cmpl_drain_valid && $stable(
    qm_cmpl_drain
  )));
  a_fnerr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (qm_fm_fn_err_valid && !qm_fm_fn_err_ready)
    |=> (qm_fm_fn_err_valid && $stable(
    qm_fm_fn_err
  )));
  a_qcfg_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    qm_all_qcfg_valid |=> !qm_all_qcfg_valid [* (QCFG_GAP - 1)]);
  a_rsp_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(s1_rsp && ctx_rsp_valid));
  a_err_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(err_grant));

  a_cq_count :
  assert property (@(posedge clk) disable iff (!rst_n) cq_count <= 3'd4);
  a_cq_flow :
  assert property (@(posedge clk) disable iff (!rst_n) (cq_count == 3'd4) |-> !cq_in_ready);
  // cq_in_valid may wait for room: the front end stalls on it.
  c_cq_stall :
  cover property (@(posedge clk) disable iff (!rst_n) cq_in_valid && !cq_in_ready);

endmodule
