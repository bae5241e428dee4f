// ebt_fm_err_chk: concurrent assertions of ebt_fm_err, bound to every instance.
// Function: the waiting MSI write errors of a function stay within their stated bound
//           (4 * NumFunc) and its pending bit says whether any wait; a take moves a non-zero
//           count; an event enters the pipeline only while it is free; and every error is
//           counted: per function, the error count plus its waiting errors plus the errors of
//           its events in the pipeline equals a ledger of every queue error taken and every
//           MSI write error reported (modulo 2^32, as the count wraps). After a scrub of the
//           function the ledger restarts from the count once none of its events is waiting or
//           in the pipeline.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_fm_err_chk
  import ebt_pkg::*;
#(
  parameter  int unsigned NumFunc  = 64,
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc),
  localparam int unsigned WaitMax  = 4 * NumFunc,
  localparam int unsigned WaitW    = $clog2(WaitMax + 1)
) (
  input logic                       core_clk,
  input logic                       core_rst_n,
  input logic                       qm_fm_fn_err_valid,
  input logic                       qm_fm_fn_err_ready,
  /* verilator lint_off UNUSEDSIGNAL */  // the cause is not needed here
  input ebt_fn_err_t                qm_fm_fn_err,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                       cmpl_fm_msi_err_valid,
  input logic        [  FUNC_W-1:0] cmpl_fm_msi_err_func,
  input logic                       scrub_valid,
  input logic        [FuncIdxW-1:0] scrub_func,
  input logic        [   WaitW-1:0] msi_err_wait         [NumFunc],
  input logic        [ NumFunc-1:0] msi_err_pend,
  input logic                       take_msi_err,
  input logic                       take_qm,
  input logic        [FuncIdxW-1:0] msi_err_idx,
  input logic                       ev_valid_s0,
  input logic        [FuncIdxW-1:0] ev_func_s0,
  input logic        [   WaitW-1:0] ev_n_s0,
  input logic                       ev_valid_s1,
  input logic        [FuncIdxW-1:0] ev_func_s1,
  input logic        [   WaitW-1:0] ev_n_s1,
  input logic        [        31:0] err_count            [NumFunc]
);

  default clocking cb @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n); a_take_one :
  assert property (!(take_qm && take_msi_err));
  a_take_free :
  assert property ((take_qm || take_msi_err) |-> !ev_valid_s0);
  a_take_nonzero :
  assert property (take_msi_err |-> msi_err_wait[msi_err_idx] != '0);
  a_s0_nonzero :
  assert property (ev_valid_s0 |-> ev_n_s0 != '0);

  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    logic        in_f;
    logic        qm_f;
    logic        s0_f;
    logic        s1_f;
    logic        scrub_f;
    logic [31:0] held;
    logic [31:0] ledger;
    logic        resync;  // a scrub happened; the ledger waits for a quiet function
    assign in_f = cmpl_fm_msi_err_valid && (int'(cmpl_fm_msi_err_func) == f);
    assign qm_f = qm_fm_fn_err_valid && qm_fm_fn_err_ready && (int'(qm_fm_fn_err.func) == f);
    assign s0_f = ev_valid_s0 && (int'(ev_func_s0) == f);
    assign s1_f = ev_valid_s1 && (int'(ev_func_s1) == f);
    assign scrub_f = scrub_valid && (int'(scrub_func) == f);
    assign held    = err_count[f] + 32'(msi_err_wait[f]) + (s0_f ? 32'(ev_n_s0) : '0) +
                     (s1_f ? 32'(ev_n_s1) : '0);

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        ledger <= '0;
        resync <= 1'b0;
      end else if (scrub_f) begin
        resync <= 1'b1;
      end else if (resync) begin
        if (!s0_f && !s1_f && (msi_err_wait[f] == '0) && !in_f && !qm_f) begin
          resync <= 1'b0;
          ledger <= err_count[f];
        end
      end else begin
        ledger <= ledger + 32'(in_f) + 32'(qm_f);
      end
    end

    a_wait_bound :
    assert property (msi_err_wait[f] <= WaitW'(WaitMax));
    a_pend_is_wait :
    assert property (msi_err_pend[f] == (msi_err_wait[f] != '0));
    a_every_error_counted :
    assert property (!resync && !scrub_f |-> held == ledger);
  end

endmodule
