// rxb_tb_pkg: frame transaction of the receive buffer and DMA writer unit test.
// Function: one receive frame as the test drives it (payload, classification, status) and
//           what the test's model expects to become of it.
// Latency:  none.
// Handshakes: none.
package rxb_tb_pkg;

  // What the model expects to happen to a frame.
  typedef enum int {
    FATE_DELIVER  = 0,  // admitted and written with a completion
    FATE_ADM_DROP = 1,  // refused at frame start
    FATE_POST     = 2,  // admitted, then dropped (flush or errored-frame discard)
    FATE_PAIR     = 3,  // one of two simultaneous frames of which exactly one fits
    FATE_ANY      = 4   // queue with a write error: completion with error, discard or drop
  } fate_e;

  class rxb_frame;
    int id;
    int port;
    int func;
    int qid;  // absolute
    int len;
    byte unsigned data[];
    bit cls_drop;
    bit replicate;
    logic [31:0] rss;
    logic [3:0] hash_type;
    logic [15:0] flags;  // ebt_rx_flags_t bits
    logic [3:0] l3;
    logic [3:0] l4;
    logic [15:0] vlan;
    int cls_delay;  // cycles after the first beat before the classification
    longint cls_cycle;  // if nonzero, the classification waits for this cycle
    int st_delay;  // cycles after the last beat before the status
    longint first_cycle;
    longint last_cycle;
    fate_e fate;
    int adm_cause;  // expected drop cause when refused
    bit decided;
    bit admitted;
    bit delivered;
    logic [63:0] map;  // subscribed functions of a replicated frame
    int rep_q[$];  // queues a replica is expected on
    int rep_got[$];  // queues a replica arrived on
    int resp_left;  // admission responses still to come
    int exp_admits;  // admitted destinations the model expects
    int admits;

    function new(int id_i, int port_i, int func_i, int qid_i, int len_i);
      id   = id_i;
      port = port_i;
      func = func_i;
      qid  = qid_i;
      len  = len_i;
      data = new[len_i];
      foreach (data[i]) data[i] = 8'($urandom());
      // the frame's identity in its first four bytes
      for (int i = 0; i < 4 && i < len_i; i++) data[i] = 8'(id_i >> (8 * i));
      cls_drop   = 1'b0;
      replicate  = 1'b0;
      rss        = $urandom();
      hash_type  = 4'($urandom_range(0, 6));
      flags      = 16'($urandom()) & 16'h0115;  // ip good, l4 good, fragment, oversize bits
      l3         = 4'($urandom_range(0, 2));
      l4         = 4'($urandom_range(0, 2));
      vlan       = 16'($urandom());
      cls_delay  = 0;
      cls_cycle  = 0;
      st_delay   = 0;
      fate       = FATE_DELIVER;
      adm_cause  = 0;
      decided    = 1'b0;
      admitted   = 1'b0;
      delivered  = 1'b0;
      map        = '0;
      resp_left  = 1;
      exp_admits = 1;
      admits     = 0;
    endfunction
  endclass

endpackage
