// ebt_ones_add16: 16-bit one's-complement adder with end-around carry.
// Function: ones_sum = ones_a + ones_b, the carry out of bit 15 added back into bit 0, as in
//           the thesis, section 4.9, and the FPGA TCP/IP checksum paper's adder design. The
//           same function is ebt_csum_pkg::ones_add16 for use inside expressions.
// Latency:  combinational.
// Handshakes: none.
module ebt_ones_add16 (
  // operands
  input  logic [15:0] ones_a,
  input  logic [15:0] ones_b,
  // result
  output logic [15:0] ones_sum
);

  assign ones_sum = ebt_csum_pkg::ones_add16(ones_a, ones_b);

endmodule
