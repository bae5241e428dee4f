// ebt_reg_slice_chk: concurrent assertions for ebt_reg_slice, bound to every instance.
// Function: output payload stable while stalled; an accepted input appears at the output
//           in order (checked through a one-deep shadow when the slice passes straight on).
// Latency:  checker only.
// Handshakes: observes both valid/ready sides.
module ebt_reg_slice_chk #(
  parameter int unsigned Width = 32
) (
  input logic             clk,
  input logic             rst_n,
  input logic             in_valid,
  input logic             in_ready,
  input logic [Width-1:0] in_data,
  input logic             out_valid,
  input logic             out_ready,
  input logic [Width-1:0] out_data
);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_valid && !out_ready) |=> (out_valid && $stable(
    out_data
  )));
  a_pass_on :
  assert property (@(posedge clk) disable iff (!rst_n)
    (in_valid && in_ready && (!out_valid || out_ready)) |=> (out_valid && out_data ==
    $past(
    in_data
  )));

endmodule
