// ebt_stats_bank_chk: concurrent assertions of ebt_stats_bank, bound to every instance.
// Function: no update during the reset sweep; the sweep ends once and never restarts; a
//           forwarding hit always names a valid older update.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_stats_bank_chk (
  input logic clk,
  input logic rst_n,
  input logic upd_valid_s0,
  input logic upd_valid_s1,
  input logic upd_valid_s2,
  input logic fwd_s2_s0,
  input logic fwd_s3_s0,
  input logic clr_busy
);
  logic chk_on;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_on <= 1'b0;
    end else begin
      chk_on <= 1'b1;
    end
  end

  a_no_upd_in_clear :
  assert property (@(posedge clk) disable iff (!chk_on) clr_busy |-> !upd_valid_s0);
  a_clear_once :
  assert property (@(posedge clk) disable iff (!chk_on) !clr_busy |=> !clr_busy);
  a_fwd_s2_valid :
  assert property (@(posedge clk) disable iff (!chk_on) fwd_s2_s0 |-> upd_valid_s1);
  a_fwd_s3_valid :
  assert property (@(posedge clk) disable iff (!chk_on) fwd_s3_s0 |-> upd_valid_s2);

endmodule
