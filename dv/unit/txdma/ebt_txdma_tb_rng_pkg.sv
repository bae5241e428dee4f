// ebt_txdma_tb_rng_pkg: random streams of the txdma unit test.
// Function: one random stream per testbench process. Each process that draws numbers owns a
//           stream seeded from the test seed and the stream's own number, so the values a
//           process draws do not depend on the order in which the simulator runs the
//           processes of one clock edge. One shared $urandom stream hands its values out in
//           that order, which differs between builds of the same source (with and without
//           coverage instrumentation, for one). Generator: SplitMix64.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_txdma_tb_rng_pkg;

  class txdma_rng;
    longint unsigned state;

    function new(int unsigned seed, int unsigned stream);
      state = {32'(seed), 32'(stream)} ^ 64'h5851_f42d_4c95_7f2d;
      void'(next());
    endfunction

    // The next 32-bit number of the stream.
    function int unsigned next();
      longint unsigned z;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      z     = state;
      z     = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z     = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      z     = z ^ (z >> 31);
      return z[63:32];
    endfunction

    // A number from lo to hi, both included.
    function int unsigned range(int unsigned lo, int unsigned hi);
      return lo + (next() % (hi - lo + 1));
    endfunction
  endclass

endpackage
