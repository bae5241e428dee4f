// ebt_txsched_lsend_chk: concurrent assertions of ebt_txsched_lsend, bound to every instance.
// Function: context credits stay within 0..Cfg.tso_ctx (a return never overflows them, a
//           probe needs one); a continuation is granted only to a queue whose send is in
//           progress; a held queue is never granted before its charge; a charge with hold
//           comes only for a held queue, and not in the cycle of its grant's count update;
//           the per-function work counts never wrap; a grant is of an enabled queue with a
//           cached packet or a send in progress, and a probe finds a credit.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_txsched_lsend_chk
  import ebt_pkg::*;
  import ebt_txsched_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           NumQ    = Cfg.num_txq,
  localparam int unsigned           QW      = ebt_cfg_pkg::idx_w(NumQ),
  localparam int unsigned           CtxW    = $clog2(Cfg.tso_ctx + 1)
) (
  input logic               core_clk,
  input logic               core_rst_n,
  input logic [   NumQ-1:0] q_en,
  input logic [   NumQ-1:0] cnt_nz,
  input logic [   CtxW-1:0] ctx_cnt,
  input logic               g_ok,
  input logic               g_probe,
  input logic               g_cont,
  input logic [     QW-1:0] qg,
  input logic [   NumQ-1:0] hold,
  input logic [   NumQ-1:0] seg_act,
  input logic [   NumQ-1:0] tso_any,
  input logic               h_valid,
  input logic               h_hold,
  input logic               h_rel,
  input logic [     QW-1:0] h_q,
  input logic               free_r,
  input logic               gc_valid,
  input logic [     QW-1:0] gc_q,
  input logic [TS_PK_W-1:0] pk        [NumFunc],
  input logic [TS_PK_W-1:0] pt        [NumFunc]
);

  localparam int unsigned MaxWork = NumQ * 16;

  int unsigned ret_n;
  int unsigned take_n;

  assign ret_n  = 32'(h_valid && h_rel) + 32'(free_r);
  assign take_n = 32'(g_ok && g_probe);

  a_ctx_max :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) 32'(ctx_cnt) <= Cfg.tso_ctx);
  a_ctx_ret :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    32'(ctx_cnt) + ret_n <= Cfg.tso_ctx + take_n);
  a_probe_credit :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) g_ok && g_probe |-> ctx_cnt != '0);
  a_cont_active :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    g_ok && g_cont |-> seg_act[qg] && !g_probe);
  a_grant_enabled :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) g_ok |-> q_en[qg]);
  a_grant_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) g_ok && !g_cont |-> cnt_nz[qg]);
  a_grant_kind :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    g_ok |-> g_cont == seg_act[qg] && g_probe == (!seg_act[qg] && tso_any[qg]));
  a_no_grant_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) g_ok |-> !hold[qg]);
  a_hold_charge :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) h_valid && h_hold |-> hold[h_q]);
  a_hold_charge_late :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    h_valid && h_hold |-> !(gc_valid && gc_q == h_q));

  // A wrapped count reads as more work than every queue can hold.
  logic work_wrap;

  always_comb begin
    work_wrap = 1'b0;
    for (int f = 0; f < NumFunc; f++) begin
      if (32'(pk[f]) > MaxWork || 32'(pt[f]) > MaxWork) work_wrap = 1'b1;
    end
  end

  a_work_range :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !work_wrap);

endmodule
