// ebt_qm_ctx_chk: concurrent assertions of the qm context pipeline, bound to ebt_qm_ctx.
// Function: at most one tag matches; credited FIFOs (qcfg, fn_err, disable, miss queue)
//           never receive a push when full; the push credit never underflows; a fill
//           never installs a key that is already cached; the qcfg FIFO's key shadow holds
//           as many entries as the FIFO, and Q_STATUS never reads enabled and enable_pend
//           both set. Error stops: an error report neither pushes nor makes its error visible
//           on an enabled queue; QOP_STOP is pushed by COP_SSTART only; an enabled queue
//           becomes error only at COP_SDONE; fn_err comes only from a Q_CTRL write, an error
//           on a draining queue or COP_SDONE; Q_STATUS of an enabled (stopping) queue shows
//           no error; a doorbell of a stopping queue is not applied.
// Latency:  checker only.
// Handshakes: observes internal signals of ebt_qm_ctx.
module ebt_qm_ctx_chk
  import ebt_pkg::*;
  import ebt_qm_pkg::*;
#(
  localparam int unsigned DisCntW  = $clog2(QM_DIS_DEPTH + 1),
  localparam int unsigned MissCntW = $clog2(QM_MISS_DEPTH + 1)
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic        [ QM_WAYS-1:0] c0_match,
  input logic                       c0_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // only the operation code is checked
  input ebt_qm_op_t                 c0_op,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                       c0_found,
  input logic                       c2_apply,
  input logic                       qcfg_push,
  input logic                       qcfg_in_ready,
  input logic                       fnerr_push,
  input logic                       fnerr_in_ready,
  input logic                       dis_push_valid,
  input logic        [ DisCntW-1:0] dis_count,
  input logic                       c2_to_miss,
  input logic        [MissCntW-1:0] mq_count,
  input logic        [         4:0] pend_push,
  input logic                       c0_in_push,
  input logic                       c2_push_done,
  input logic        [         2:0] sh_wr,
  input logic        [         2:0] sh_rd,
  input logic        [         3:0] qcfg_count,
  input logic                       rsp_valid,
  input logic        [        31:0] rsp_rdata,
  /* verilator lint_off UNUSEDSIGNAL */  // only the register word and states are checked
  input ebt_qm_op_t                 c2_op,
  input ebt_qm_ctx_t                c2_base,
  input ebt_qm_ctx_t                c2_new,
  /* verilator lint_on UNUSEDSIGNAL */
  input ebt_qm_cop_e                c2_eff_op,
  input ebt_qop_e                   qcfg_op,
  input logic                       c2_stopping,
  input logic                       line_wr_en,
  input logic                       prod_wr_valid,
  input logic                       stop_set_valid
);

  a_shadow_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    ({1'b0, 3'(sh_wr - sh_rd)} == qcfg_count) || ((qcfg_count == 4'd8) && (sh_wr == sh_rd)));
  a_status_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp_valid && (c2_op.word == QR_STATUS))
    |-> !(rsp_rdata[ebt_regmap_pkg::REG_Q_STATUS_ENABLED_LSB]
          && rsp_rdata[ebt_regmap_pkg::REG_Q_STATUS_ENABLE_PEND_LSB]));

  a_tag_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(c0_match));
  a_fill_new :
  assert property (@(posedge clk) disable iff (!rst_n)
    (c0_valid && (c0_op.op == COP_FILL)) |-> !c0_found);
  a_qcfg_room :
  assert property (@(posedge clk) disable iff (!rst_n) (c2_apply && qcfg_push) |-> qcfg_in_ready);
  a_fnerr_room :
  assert property (@(posedge clk) disable iff (!rst_n) (c2_apply && fnerr_push) |-> fnerr_in_ready);
  a_dis_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    dis_push_valid |-> (dis_count < DisCntW'(QM_DIS_DEPTH)));
  a_miss_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    c2_to_miss |-> (mq_count < MissCntW'(QM_MISS_DEPTH)));
  a_stop_push_sstart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (c2_apply && qcfg_push && (qcfg_op == QOP_STOP)) |-> (c2_eff_op == COP_SSTART));
  a_err_hidden :
  assert property (@(posedge clk) disable iff (!rst_n)
    (c2_apply && (c2_eff_op == COP_ERR))
    |-> !qcfg_push && !(fnerr_push && (c2_base.state == QS_ENABLED))
        && (c2_new.state == c2_base.state));
  a_stop_set_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop_set_valid |-> (c2_eff_op == COP_ERR) && (c2_base.state == QS_ENABLED) && !c2_base.err);
  a_error_at_sdone :
  assert property (@(posedge clk) disable iff (!rst_n)
    (line_wr_en && (c2_base.state == QS_ENABLED) && (c2_new.state == QS_ERROR))
    |-> (c2_eff_op == COP_SDONE) && c2_stopping);
  a_fnerr_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    (c2_apply && fnerr_push)
    |-> (c2_eff_op == COP_WR) || (c2_eff_op == COP_SDONE)
        || ((c2_eff_op == COP_ERR) && (c2_base.state == QS_DRAINING)));
  a_status_stopping :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp_valid && (c2_op.word == QR_STATUS) && (c2_base.state == QS_ENABLED))
    |-> (rsp_rdata[31:12] == '0) && !rsp_rdata[ebt_regmap_pkg::REG_Q_STATUS_ERROR_LSB]);
  a_db_stopping :
  assert property (@(posedge clk) disable iff (!rst_n)
    (c2_apply && (c2_eff_op == COP_DB) && c2_stopping) |-> !prod_wr_valid);
  a_credit_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pend_push == '0) |-> (!c2_push_done || c0_in_push));

endmodule
