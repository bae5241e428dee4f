// ebt_csum_chk: assertions of ebt_csum.
// Function: the result appears exactly the stated latency after each last beat, and the
//           start/last framing is well formed (a frame starts with in_start after a last).
// Latency:  checker only.
// Handshakes: none.
module ebt_csum_chk #(
  parameter int unsigned Lanes = 32
) (
  input logic clk,
  input logic rst_n,
  input logic in_valid,
  input logic in_start,
  input logic in_last,
  input logic out_valid
);

  localparam int unsigned Lat = ebt_csum_pkg::csum_latency(Lanes);

  logic in_frame;  // a frame has started and not yet ended

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
    end else if (in_valid) begin
      in_frame <= !in_last;
    end
  end

  // Assertions sample the asynchronous reset synchronously through disable iff.
  /* verilator lint_off SYNCASYNCNET */
  a_start_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_frame |-> in_start);
  a_no_start_inside :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_frame |-> !in_start);
  a_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_last |-> ##Lat out_valid);
  a_out_only_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(
    in_valid && in_last, Lat
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule
