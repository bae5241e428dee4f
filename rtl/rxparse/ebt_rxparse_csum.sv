// ebt_rxparse_csum: the receive parser's connection to the checksum engine ebt_csum.
// Function: sums the bytes of a frame selected by csum_mask, in network-order 16-bit words
//           aligned to even frame bytes (every range checked starts on an even byte, and a
//           beat has an even byte count, so no byte swap is needed), over the beats from
//           csum_start to csum_last.
// Latency:  sum_valid ebt_csum_pkg::csum_latency(DataW / 16) cycles after the last beat.
//           One beat per cycle; one sum per frame, in frame order.
// Handshakes: csum_valid and sum_valid have no ready.
module ebt_rxparse_csum #(
  parameter int unsigned DataW = 512
) (
  input  logic               clk,
  input  logic               rst_n,
  // beats
  input  logic               csum_valid,
  input  logic               csum_start,
  input  logic               csum_last,
  input  logic [  DataW-1:0] csum_data,
  input  logic [DataW/8-1:0] csum_mask,
  // sum of the frame (one's-complement, not complemented)
  output logic               sum_valid,
  output logic [       15:0] sum
);

  ebt_csum #(
    .Lanes(DataW / 16)
  ) u_csum (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (csum_valid),
    .in_start (csum_start),
    .in_last  (csum_last),
    .in_swap  (1'b0),
    .in_data  (csum_data),
    .in_mask  (csum_mask),
    .out_valid(sum_valid),
    .out_sum  (sum)
  );

endmodule
