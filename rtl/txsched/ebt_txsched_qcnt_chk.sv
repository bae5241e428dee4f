// ebt_txsched_qcnt_chk: concurrent assertions of ebt_txsched_qcnt, bound to every instance.
// Function: every update follows a read of its port in the cycle before; an availability
//           and a configuration never share a cycle; a configuration's clearing never meets
//           a grant's update (D's write port).
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_txsched_qcnt_chk (
  input logic clk,
  input logic rst_n,
  input logic s_rd,
  input logic s_inc,
  input logic s_clr,
  input logic g_rd,
  input logic g_dec
);

  a_s_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_inc || s_clr |-> $past(s_rd));
  a_g_read :
  assert property (@(posedge clk) disable iff (!rst_n) g_dec |-> $past(g_rd));
  a_s_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_inc && s_clr));
  a_d_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_clr && g_dec));

endmodule
