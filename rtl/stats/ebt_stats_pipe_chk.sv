// ebt_stats_pipe_chk: concurrent assertions of ebt_stats_pipe, bound to every instance.
// Function: no event of a generation older than its function's is ever applied (an event in
//           s0 carries its function's generation as it stood at the grant); a scrub starts
//           only while no walk is running (the fresh flags rely on every walk ending); fresh
//           updates only during a walk.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_stats_pipe_chk
  import ebt_stats_pkg::*;
#(
  parameter  int unsigned NumF  = 64,
  localparam int unsigned FIdxW = (NumF <= 2) ? 1 : $clog2(NumF)
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic           [NumF-1:0] func_gen,
  input logic                      scrub_valid,
  input logic                      sc_active,
  input logic                      upd_valid_s0,
  input logic                      upd_clr_s0,
  input logic                      upd_rd_s0,
  input logic                      upd_fresh_q_s0,
  input logic                      upd_fresh_f_s0,
  input ebt_stats_key_t            upd_key_s0
);
  logic chk_on;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_on <= 1'b0;
    end else begin
      chk_on <= 1'b1;
    end
  end

  // Generations as they stood in the cycle of the grant (the cycle before s0).
  logic [NumF-1:0] gen_at_grant;
  logic            upd_ev_s0;
  logic            gen_ok_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_at_grant <= '0;
    end else begin
      gen_at_grant <= func_gen;
    end
  end

  assign upd_ev_s0 = upd_valid_s0 && !upd_clr_s0 && !upd_rd_s0;
  assign gen_ok_s0 = (upd_key_s0.gen == gen_at_grant[upd_key_s0.func[FIdxW-1:0]]);

  // Only the key's function and generation are checked.
  logic unused_key;
  assign unused_key = ^{upd_key_s0.qen, upd_key_s0.qid, upd_key_s0.func};

  a_no_stale_applied :
  assert property (@(posedge clk) disable iff (!chk_on) upd_ev_s0 |-> gen_ok_s0);
  a_scrub_one_walk :
  assert property (@(posedge clk) disable iff (!chk_on) scrub_valid |-> !sc_active);
  a_fresh_only_events :
  assert property (@(posedge clk) disable iff (!chk_on)
    (upd_fresh_q_s0 || upd_fresh_f_s0) |-> upd_ev_s0);

endmodule
