// ebt_fm_err: function error events of the function manager.
// Function: takes queue errors forwarded by qm (cause, function) and MSI write errors reported
//           by cmpl (function; cause QERR_CMPL_WR). Each event sets the function's cause bit
//           and raises its 32-bit error count; a queue error also makes an event MSI pending.
//           MSI write errors wait as a small count per function (at most 4 * NumFunc),
//           drained round robin and added to the error count in one step, so every one is
//           counted at one report per cycle sustained. Pending MSIs (one per function: events
//           coalesce while one waits) are sent round robin on the function's FN_EVENT_VEC
//           vector; mailbox events and the end of a function-level reset (for the PF) join
//           the same pending bits. A function in reset gets no event MSI; its scrub clears
//           its count, its pending MSI and its waiting MSI write errors.
// Latency:  event taken to cause and count updated: 2 cycles; to MSI valid: 3 cycles or
//           more. One event (a queue error, or all waiting MSI write errors of one function)
//           is taken every two cycles: a read-add-write of the count without forwarding.
// Handshakes: qm_fm_fn_err valid/ready; cmpl_fm_msi_err no ready (kept in the per-function
//           waiting counts, which cannot saturate); fm_cmpl_fn_msi valid/ready from an
//           output register.
module ebt_fm_err
  import ebt_pkg::*;
#(
  parameter  int unsigned NumFunc  = 64,
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc),
  localparam int unsigned CauseW   = 2 ** $bits(ebt_qerr_cause_e),
  // Waiting MSI write errors of one function never exceed 4 * NumFunc (see below).
  localparam int unsigned WaitMax  = 4 * NumFunc,
  localparam int unsigned WaitW    = $clog2(WaitMax + 1)
) (
  input  logic                       core_clk,
  input  logic                       core_rst_n,
  // queue errors from qm
  input  logic                       qm_fm_fn_err_valid,
  output logic                       qm_fm_fn_err_ready,
  input  ebt_fn_err_t                qm_fm_fn_err,
  // MSI write errors from cmpl
  input  logic                       cmpl_fm_msi_err_valid,
  input  logic        [  FUNC_W-1:0] cmpl_fm_msi_err_func,
  // event MSI requests to cmpl
  output logic                       fm_cmpl_fn_msi_valid,
  input  logic                       fm_cmpl_fn_msi_ready,
  output ebt_fn_msi_t                fm_cmpl_fn_msi,
  // mailbox events: an event MSI for the receiving function
  input  logic                       mbox_msi_valid,
  input  logic        [FuncIdxW-1:0] mbox_msi_func,
  // function-level reset: end (event MSI for the PF), functions in reset, function scrub
  input  logic                       flr_end_valid,
  input  logic        [ NumFunc-1:0] flr_active,
  input  logic                       scrub_valid,
  input  logic        [FuncIdxW-1:0] scrub_func,
  // function state
  input  logic        [   VEC_W-1:0] fn_event_vec         [NumFunc],
  output logic                       err_set_valid,
  output logic        [FuncIdxW-1:0] err_set_func,
  output logic        [  CauseW-1:0] err_set_cause,
  output logic        [        31:0] err_count            [NumFunc]
);

  if (NumFunc < 2) begin : g_bad_func
    $error("ebt_fm_err: at least two functions");
  end

  // ---------------------------------------------------------------------------------------
  // Event sources: qm's channel and the waiting MSI write errors, alternating when both wait
  // ---------------------------------------------------------------------------------------
  // Bound of the waiting count: a take is possible every other cycle and the two sources
  // alternate, so while any MSI write error waits one function's errors are taken at least
  // every four cycles; the round robin takes every other waiting function at most once
  // before a waiting function f, so f is taken within 4 * NumFunc cycles of its first
  // waiting error. At most one error is reported per cycle, so f's count holds at most
  // 4 * NumFunc when taken, and a take leaves at most the one error of that cycle.
  logic            [   WaitW-1:0] msi_err_wait                                   [NumFunc];
  logic            [ NumFunc-1:0] msi_err_pend;  // msi_err_wait[f] is not zero
  logic            [ NumFunc-1:0] msi_err_grant;
  logic                           msi_err_found;
  logic            [FuncIdxW-1:0] msi_err_idx;
  logic            [FuncIdxW-1:0] msi_err_in_func;
  logic                           ev_valid_s0;
  logic            [FuncIdxW-1:0] ev_func_s0;
  ebt_qerr_cause_e                ev_cause_s0;
  logic                           ev_msi_s0;
  logic            [   WaitW-1:0] ev_n_s0;  // errors the event adds to the count
  logic                           ev_valid_s1;
  logic            [FuncIdxW-1:0] ev_func_s1;
  ebt_qerr_cause_e                ev_cause_s1;
  logic                           ev_msi_s1;
  logic            [   WaitW-1:0] ev_n_s1;
  logic            [        31:0] cnt_s1;
  logic                           ev_free;
  logic                           take_qm;
  logic                           take_msi_err;
  logic                           prio_qm;

  assign msi_err_in_func = cmpl_fm_msi_err_func[FuncIdxW-1:0];

  ebt_rr_arb #(
    .N(NumFunc)
  ) u_msi_err_arb (
    .clk         (core_clk),
    .rst_n       (core_rst_n),
    .req         (msi_err_pend),
    .grant_accept(take_msi_err),
    .grant       (msi_err_grant),
    .grant_idx   (msi_err_idx),
    .grant_valid (msi_err_found)
  );

  // An event leaves s0 for s1 every time, so the count an event in s0 reads at the end of
  // its cycle already holds the write of the event before it (in s1 in that same cycle).
  assign ev_free            = !ev_valid_s0;
  assign take_qm            = ev_free && qm_fm_fn_err_valid && (prio_qm || !msi_err_found);
  assign take_msi_err       = ev_free && msi_err_found && !take_qm;
  assign qm_fm_fn_err_ready = take_qm;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      prio_qm <= 1'b1;
    end else if (take_qm || take_msi_err) begin
      prio_qm <= take_msi_err;
    end
  end

  // Waiting counts: a report adds one; a take moves the whole count into the pipeline (a
  // report of the same cycle stays waiting); a scrub clears the count (a report of the
  // scrub's cycle stays waiting, as it comes after the scrub).
  for (genvar f = 0; f < NumFunc; f++) begin : g_wait
    logic in_f;
    logic take_f;
    logic scrub_f;
    assign in_f    = cmpl_fm_msi_err_valid && (msi_err_in_func == FuncIdxW'(f));
    assign take_f  = take_msi_err && msi_err_grant[f];
    assign scrub_f = scrub_valid && (scrub_func == FuncIdxW'(f));
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        msi_err_wait[f] <= '0;
        msi_err_pend[f] <= 1'b0;
      end else if (take_f || scrub_f) begin
        msi_err_wait[f] <= WaitW'(in_f);
        msi_err_pend[f] <= in_f;
      end else if (in_f) begin
        msi_err_wait[f] <= msi_err_wait[f] + 1'b1;
        msi_err_pend[f] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // s0: event registered; s1: count read; end of s1: count, cause and MSI pending written
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ev_valid_s0 <= 1'b0;
      ev_valid_s1 <= 1'b0;
    end else begin
      ev_valid_s0 <= take_qm || take_msi_err;
      ev_valid_s1 <= ev_valid_s0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (take_qm) begin
      ev_func_s0  <= qm_fm_fn_err.func[FuncIdxW-1:0];
      ev_cause_s0 <= qm_fm_fn_err.cause;
      ev_msi_s0   <= 1'b1;
      ev_n_s0     <= WaitW'(1);
    end else if (take_msi_err) begin
      ev_func_s0  <= msi_err_idx;
      ev_cause_s0 <= QERR_CMPL_WR;
      ev_msi_s0   <= 1'b0;
      ev_n_s0     <= msi_err_wait[msi_err_idx];
    end
    if (ev_valid_s0) begin
      ev_func_s1  <= ev_func_s0;
      ev_cause_s1 <= ev_cause_s0;
      ev_msi_s1   <= ev_msi_s0;
      ev_n_s1     <= ev_n_s0;
      // An event in s0 while its function is scrubbed counts from zero after the scrub, so
      // the scrub is never undone by the count read before it.
      if (scrub_valid && (scrub_func == ev_func_s0)) begin
        cnt_s1 <= '0;
      end else begin
        cnt_s1 <= err_count[ev_func_s0];
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        err_count[f] <= '0;
      end
    end else begin
      // A scrub wins over an update of its function in the same cycle.
      if (ev_valid_s1) begin
        err_count[ev_func_s1] <= cnt_s1 + 32'(ev_n_s1);
      end
      if (scrub_valid) begin
        err_count[scrub_func] <= '0;
      end
    end
  end

  assign err_set_valid = ev_valid_s1;
  assign err_set_func  = ev_func_s1;
  assign err_set_cause = CauseW'(1) << ev_cause_s1;

  // ---------------------------------------------------------------------------------------
  // Event MSIs: one pending bit per function, round robin, output register
  // ---------------------------------------------------------------------------------------
  logic [ NumFunc-1:0] msi_pend;
  logic [ NumFunc-1:0] msi_req;
  logic [ NumFunc-1:0] msi_grant;
  logic [FuncIdxW-1:0] msi_grant_idx;
  logic                msi_grant_valid;
  logic                msi_load;

  assign msi_load = msi_grant_valid && (!fm_cmpl_fn_msi_valid || fm_cmpl_fn_msi_ready);

  ebt_rr_arb #(
    .N(NumFunc)
  ) u_msi_arb (
    .clk         (core_clk),
    .rst_n       (core_rst_n),
    .req         (msi_req),
    .grant_accept(msi_load),
    .grant       (msi_grant),
    .grant_idx   (msi_grant_idx),
    .grant_valid (msi_grant_valid)
  );

  // A function in reset gets no event: its pending MSI waits and its scrub clears it.
  assign msi_req = msi_pend & ~flr_active;

  // An event arriving while its function's MSI is being taken makes a new one pending.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      msi_pend <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        if ((f == 0) && flr_end_valid) begin
          msi_pend[f] <= 1'b1;
        end else if (scrub_valid && (scrub_func == FuncIdxW'(f))) begin
          msi_pend[f] <= 1'b0;
        end else if ((ev_valid_s1 && ev_msi_s1 && (ev_func_s1 == FuncIdxW'(f)))
            || (mbox_msi_valid && (mbox_msi_func == FuncIdxW'(f)))) begin
          msi_pend[f] <= 1'b1;
        end else if (msi_load && msi_grant[f]) begin
          msi_pend[f] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fm_cmpl_fn_msi_valid <= 1'b0;
    end else if (!fm_cmpl_fn_msi_valid || fm_cmpl_fn_msi_ready) begin
      fm_cmpl_fn_msi_valid <= msi_grant_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (msi_load) begin
      fm_cmpl_fn_msi.func   <= FUNC_W'(msi_grant_idx);
      fm_cmpl_fn_msi.vector <= fn_event_vec[msi_grant_idx];
    end
  end

  // Function numbers above the table width do not exist (NumFunc of the configuration).
  logic unused_func;
  assign unused_func = ^{qm_fm_fn_err.func, cmpl_fm_msi_err_func};

endmodule
