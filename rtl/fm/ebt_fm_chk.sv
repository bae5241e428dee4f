// ebt_fm_chk: concurrent assertions of ebt_fm, bound to every instance.
// Function: the event MSI request holds until accepted; every register request taken is
//           answered exactly two cycles later.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_fm_chk
  import ebt_pkg::*;
(
  input logic        core_clk,
  input logic        core_rst_n,
  input logic        regs_fm_req_valid,
  input logic        regs_fm_req_ready,
  input logic        fm_regs_rsp_valid,
  input logic        fm_cmpl_fn_msi_valid,
  input logic        fm_cmpl_fn_msi_ready,
  input ebt_fn_msi_t fm_cmpl_fn_msi,
  input logic        qm_fm_fn_err_valid,
  input logic        qm_fm_fn_err_ready,
  input ebt_fn_err_t qm_fm_fn_err
);
  logic chk_on;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chk_on <= 1'b0;
    end else begin
      chk_on <= 1'b1;
    end
  end

  a_msi_stable :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    fm_cmpl_fn_msi_valid && !fm_cmpl_fn_msi_ready |=> fm_cmpl_fn_msi_valid
    && $stable(
    fm_cmpl_fn_msi
  ));
  a_rsp_once :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    regs_fm_req_valid && regs_fm_req_ready |=> ##1 fm_regs_rsp_valid);
  a_rsp_only :
  assert property (@(posedge core_clk) disable iff (!chk_on) fm_regs_rsp_valid |-> $past(
    regs_fm_req_valid && regs_fm_req_ready, 2
  ));
  // Assumption on qm, checked: the error report holds until taken.
  a_err_hold :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    qm_fm_fn_err_valid && !qm_fm_fn_err_ready |=> qm_fm_fn_err_valid
    && $stable(
    qm_fm_fn_err
  ));
endmodule
