// ebt_txsched_guard_props: the grant conditions of the transmit scheduler's queue search
//           that stage B takes from the grantable bitmap alone, proved in place by
//           SymbiYosys (txsched_guard.sby beside it).
// Function: at every grant (g_ok) a probe finds a context credit (ctx_ok) and a packet grant
//           finds a non-zero count (cnt_g, the count-not-zero flag of the granted queue), so
//           a guard at grant written with either condition would never refuse a grant: the
//           design with and without it behave the same. Reset is low in the first cycle.
//           One clocked expression per property; the same conditions are concurrent
//           assertions of ebt_txsched_lsend_chk in every simulation.
// Latency:  checker only.
// Handshakes: observes the grant.
module ebt_txsched_guard_props (
  input logic clk,
  input logic rst_n,
  input logic g_ok,
  input logic g_probe,
  input logic g_cont,
  input logic ctx_ok,
  input logic cnt_g
);

  logic fv_first = 1'b1;  // formal harness only: the first cycle

  always_ff @(posedge clk) begin
    fv_first <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk) !fv_first || !rst_n);

  p_credit :
  assert property (@(posedge clk) !rst_n || !(g_ok && g_probe) || ctx_ok);
  p_count :
  assert property (@(posedge clk) !rst_n || !(g_ok && !g_cont) || cnt_g);

endmodule
