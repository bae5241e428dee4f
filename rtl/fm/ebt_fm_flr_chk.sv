// ebt_fm_flr_chk: concurrent assertions of ebt_fm_flr, bound to every instance.
// Function: the sequence state is one-hot; the function scrub pulse comes only at the end
//           of the drain wait; done comes only after both scrub acknowledgements (cmpl and
//           stats) and fm's own scrub; flr_active names at most one function; the queue
//           scrub request holds until taken and is made only while the table shows the
//           function in reset.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_fm_flr_chk
  import ebt_pkg::*;
#(
  parameter  int unsigned NumFunc  = 64,
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc)
) (
  input logic                core_clk,
  input logic                core_rst_n,
  input logic [         5:0] state,
  input logic                fm_qm_flr_valid,
  input logic                fm_qm_flr_ready,
  input logic [  FUNC_W-1:0] fm_qm_flr_func,
  input logic                tbl_flr_active,
  input logic                fm_all_flr_scrub_valid,
  input logic                ack_cmpl,
  input logic                ack_stats,
  input logic                ack_own,
  input logic                cmpl_fm_scrub_done,
  input logic                stats_fm_scrub_done,
  input logic                own_scrub_done,
  input logic [ NumFunc-1:0] flr_active,
  input logic                flr_end_valid,
  input logic [FuncIdxW-1:0] flr_cur
);
  // State bits as in ebt_fm_flr.
  localparam int unsigned BitDrain = 3;
  localparam int unsigned BitScrub = 4;

  logic chk_on;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chk_on <= 1'b0;
    end else begin
      chk_on <= 1'b1;
    end
  end

  a_state_onehot :
  assert property (@(posedge core_clk) disable iff (!chk_on) $onehot(state));
  a_active_onehot0 :
  assert property (@(posedge core_clk) disable iff (!chk_on) $onehot0(flr_active));
  // The scrub pulse follows the last cycle of the drain wait.
  a_scrub_after_drain :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    fm_all_flr_scrub_valid |-> state[BitScrub] && $past(
    state[BitDrain]
  ));
  // Done (the end of flr_active) only with every scrub acknowledgement in.
  a_done_after_acks :
  assert property (@(posedge core_clk) disable iff (!chk_on) flr_end_valid |-> $past(
    state[BitScrub]
    && (ack_cmpl || cmpl_fm_scrub_done)
    && (ack_stats || stats_fm_scrub_done)
    && (ack_own || own_scrub_done)
  ));
  a_qreq_hold :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    fm_qm_flr_valid && !fm_qm_flr_ready |=> fm_qm_flr_valid && $stable(
    fm_qm_flr_func
  ));
  a_qreq_quiesced :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    fm_qm_flr_valid |-> tbl_flr_active && flr_active[flr_cur]);
  // Acknowledgements arrive only during the function scrub.
  a_ack_in_scrub :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    cmpl_fm_scrub_done || stats_fm_scrub_done |-> state[BitScrub]);
endmodule
