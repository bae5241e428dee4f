// ebt_txsched_rehold_props: the re-set of a granted queue's bit in the queue search of the
//           transmit scheduler, proved in place by SymbiYosys (txsched_guard.sby beside it).
// Function: in the second cycle after a grant (reset2) the re-set writes the granted
//           queue's bit; when an availability of that queue is counted in the same cycle
//           (meet), the re-set value (reset_val) is one. The availability's own set of the
//           bit is held off in that cycle, and it would write the same one, so a hold kept
//           for the first cycle only behaves as the design does. Reset is low in the first
//           cycle. One clocked expression per property.
// Latency:  checker only.
// Handshakes: observes the re-set and the availability.
module ebt_txsched_rehold_props (
  input logic clk,
  input logic rst_n,
  input logic meet,
  input logic reset_val
);

  logic fv_first = 1'b1;  // formal harness only: the first cycle

  always_ff @(posedge clk) begin
    fv_first <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk) !fv_first || !rst_n);

  p_meet_set :
  assert property (@(posedge clk) !rst_n || !meet || reset_val);

endmodule
