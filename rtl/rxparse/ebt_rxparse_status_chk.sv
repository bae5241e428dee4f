// ebt_rxparse_status_chk: concurrent assertions of ebt_rxparse_status, bound to every instance.
// Function: the pending FIFO (sized by the checksum latency) never refuses a frame, and a
//           frame's sums never arrive without its pending entry.
// Latency:  checker only.
// Handshakes: observes the pending FIFO's push and pop.
module ebt_rxparse_status_chk (
  input logic clk,
  input logic rst_n,
  input logic c2_valid,
  input logic c2_last,
  input logic pend_in_ready,
  input logic pend_valid,
  input logic hdr_sum_valid
);

  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n) c2_valid && c2_last |-> pend_in_ready);

  a_pend_head :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_sum_valid |-> pend_valid);

endmodule
