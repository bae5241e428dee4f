// ebt_axi_txn: one AXI4 burst as seen by the memory agent, with the cycles at which its
// address became valid, was accepted, and was answered (core cycles).
class ebt_axi_txn;
  bit             is_write;
  bit     [  7:0] id;
  bit     [ 63:0] addr;
  bit     [  7:0] len;
  bit     [ 15:0] user;
  longint         valid_cycle;  // first cycle the address was seen valid
  longint         hs_cycle;  // address handshake
  longint         ready_cycle;  // response may start
  longint         resp_cycle;  // B handshake, or last R beat
  int             beat;  // next R beat to send
  bit     [  1:0] resp;  // write response chosen
  bit     [511:0] wdata                                                  [$];
  bit     [ 63:0] wstrb                                                  [$];
  longint         wlast_cycle;
  bit     [511:0] rsnap                                                  [$];  // held read data

  // Byte address of beat b (INCR, full-width beats, first beat possibly unaligned).
  function bit [63:0] beat_addr(int b, int beat_bytes);
    bit [63:0] base;
    base = addr & ~(64'(beat_bytes) - 1);
    return base + 64'(b * beat_bytes);
  endfunction
endclass
