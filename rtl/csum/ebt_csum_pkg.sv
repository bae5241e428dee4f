// ebt_csum_pkg: one's-complement arithmetic of the checksum unit.
// Function: the 16-bit one's-complement add with end-around carry (the adder of the thesis,
//           section 4.9, and of the FPGA TCP/IP checksum paper's adder design), a byte swap
//           and the latency of ebt_csum for a lane count.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_csum_pkg;

  localparam int unsigned CSUM_WORD_W = 16;

  // a + b in one's complement: the carry out of bit 15 is added back into bit 0. The second
  // add cannot carry again: with a carry out the low 16 bits are at most 0xFFFE.
  function automatic logic [CSUM_WORD_W-1:0] ones_add16(logic [CSUM_WORD_W-1:0] a,
                                                        logic [CSUM_WORD_W-1:0] b);
    logic [CSUM_WORD_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[CSUM_WORD_W-1:0] + {{(CSUM_WORD_W - 1) {1'b0}}, sum[CSUM_WORD_W]};
  endfunction

  // Exchange the two bytes of a word (sum of words that start on an odd byte).
  function automatic logic [CSUM_WORD_W-1:0] byte_swap16(logic [CSUM_WORD_W-1:0] x);
    return {x[7:0], x[15:8]};
  endfunction

  // Registered tree stages of ebt_csum: the input register plus one register per two adder
  // levels (rounded up).
  function automatic int unsigned csum_tree_stages(int unsigned lanes);
    return 32'd1 + (unsigned'($clog2(lanes)) + 32'd1) / 32'd2;
  endfunction

  // Cycles from the cycle a last beat is presented to ebt_csum to its out_valid: the tree
  // stages, the fold stage and the accumulator.
  function automatic int unsigned csum_latency(int unsigned lanes);
    return csum_tree_stages(lanes) + 2;
  endfunction

endpackage
