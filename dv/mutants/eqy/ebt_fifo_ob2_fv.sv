// ebt_fifo_ob2_fv: harness for the equivalence proof of a planted fault in ebt_fifo
// (dv/mutants/eqy/M19.eqy); not part of the design.
// Function: ebt_fifo with a RAM and the two-entry output stage (4-bit words, Depth 4),
//           reset in the first cycle (rst_seen starts at zero) and by rst_in_n at any time
//           after; what the FIFO shows at its ports is registered into obs: in_ready,
//           out_valid, fifo_count, and the output word while out_valid (zero otherwise, as
//           the word has no meaning without out_valid).
// Latency:  obs one cycle after the FIFO's ports. Handshakes: those of ebt_fifo.
module ebt_fifo_ob2_fv (
  input  logic       clk,
  input  logic       rst_in_n,
  input  logic       in_valid,
  input  logic [3:0] in_data,
  input  logic       out_ready,
  output logic [9:0] obs
);

  logic       rst_seen = 1'b0;
  logic [9:0] obs_q = '0;
  logic       in_ready;
  logic       out_valid;
  logic [3:0] out_data;
  logic [2:0] fifo_count;

  // The observation goes through a register so that eqy keeps the whole FIFO in one
  // partition (out_valid and the word are then not cut apart).
  always_ff @(posedge clk) begin
    rst_seen <= 1'b1;
    obs_q    <= {in_ready, out_valid, fifo_count, out_valid ? out_data : 4'd0, 1'b0};
  end
  assign obs = obs_q;

  ebt_fifo #(
    .Width   (4),
    .Depth   (4),
    .RamBased(1'b1),
    .OutDepth(2)
  ) u_fifo (
    .clk       (clk),
    .rst_n     (rst_seen && rst_in_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .fifo_count(fifo_count)
  );

endmodule
