// ebt_txdma_tb_pkg: packet record of the txdma unit test.
// Function: one transmit packet as the test generates it: its job, its buffers and the
//           expected outcome (error injected, stale descriptor response). Host memory is a
//           pure function of the address, so the expected bytes follow from the buffers.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_txdma_tb_pkg;

  // Byte of host memory at an address (the memory model answers with the same function).
  function automatic logic [7:0] mem_byte(logic [63:0] a);
    return a[7:0] ^ a[15:8] ^ (a[23:16] * 8'd7) ^ a[31:24] ^ 8'h5a;
  endfunction

  class txdma_pkt;
    int unsigned        port;
    int unsigned        qid;
    int unsigned        func;
    int unsigned        epoch;
    int unsigned        seq;
    int unsigned        first_idx;
    bit                 stale;  // dfetch answers this job's request as stale
    bit                 err;  // one buffer lies in the error region of the memory model
    bit          [ 4:0] flags;  // offload flags of the first descriptor (eop excluded)
    bit          [ 7:0] hdr_len;
    bit          [15:0] mss;
    bit          [15:0] tci;
    logic        [63:0] addr                                                            [$];
    int unsigned        len                                                             [$];

    function int unsigned total();
      int unsigned t = 0;
      foreach (len[i]) t += len[i];
      return t;
    endfunction

    // Expected packet bytes: the buffers concatenated.
    function void bytes(ref logic [7:0] q[$]);
      q.delete();
      foreach (addr[i]) begin
        for (int unsigned b = 0; b < len[i]; b++) begin
          q.push_back(mem_byte(addr[i] + 64'(b)));
        end
      end
    endfunction
  endclass

endpackage
