// ebt_txsched_qtab_chk: concurrent assertions of ebt_txsched_qtab, bound to every instance.
// Function: a write request comes with port S's read of the same entry; port G does not
//           read the entry being written.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_txsched_qtab_chk #(
  parameter  int unsigned Depth = 1024,
  localparam int unsigned AddrW = (Depth <= 2) ? 1 : $clog2(Depth)
) (
  input logic             clk,
  input logic             rst_n,
  input logic             s_en,
  input logic [AddrW-1:0] s_q,
  input logic             g_en,
  input logic [AddrW-1:0] g_q,
  input logic             w_en,
  input logic [AddrW-1:0] w_q,
  input logic             wr_v,
  input logic [AddrW-1:0] wr_q
);

  a_w_read :
  assert property (@(posedge clk) disable iff (!rst_n) w_en |-> s_en && s_q == w_q);
  a_g_written :
  assert property (@(posedge clk) disable iff (!rst_n) !(g_en && wr_v && g_q == wr_q));

endmodule
