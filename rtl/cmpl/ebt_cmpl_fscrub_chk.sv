// ebt_cmpl_fscrub_chk: concurrent assertions of ebt_cmpl_fscrub, bound to every instance.
// Function: a scrub request arrives only while none is under way (fm runs one reset at a
//           time); the vector walk starts only after the function's lines, interrupts and
//           write responses have drained; the acknowledgement follows the vector walk and
//           comes once per request.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_cmpl_fscrub_chk (
  input logic       clk,
  input logic       rst_n,
  input logic [2:0] fx_state,
  input logic       fm_all_flr_scrub_valid,
  input logic       f_open,
  input logic       vscrub_valid,
  input logic       vscrub_done,
  input logic       cmpl_fm_scrub_done
);
  // States as in ebt_cmpl_fscrub.
  localparam logic [2:0] FxIdle = 3'd0;
  localparam logic [2:0] FxRet = 3'd4;
  localparam logic [2:0] FxVec = 3'd5;

  a_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    fm_all_flr_scrub_valid |-> fx_state == FxIdle);
  a_walk_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) vscrub_valid |-> $past(
    fx_state == FxRet
  ) && fx_state == FxVec);
  a_done_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_fm_scrub_done |-> $past(
    vscrub_done && fx_state == FxVec
  ) && fx_state == FxIdle);
  a_walk_in_vec :
  assert property (@(posedge clk) disable iff (!rst_n) vscrub_done |-> fx_state == FxVec);
  // No line of the function is open from the vector walk on.
  a_no_line_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) vscrub_valid |-> !f_open);
endmodule
