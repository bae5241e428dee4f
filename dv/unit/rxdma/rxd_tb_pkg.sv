// rxd_tb_pkg: frame transaction of the receive DMA writer's queue-operation unit test.
// Function: one receive frame as the test drives it (payload, classification, status) and
//           what the test's model expects to become of it.
// Latency:  none.
// Handshakes: none.
package rxd_tb_pkg;

  // What the model expects to happen to a frame.
  typedef enum int {
    FATE_DELIVER = 0,  // written with a completion
    FATE_ANY     = 1,  // caught by a queue operation: a completion or one drop, not both
    FATE_DROP    = 2   // sent to a queue that is stopped or disabled: one drop
  } fate_e;

  class rxd_frame;
    int id;
    int port;
    int qid;  // absolute
    int life;  // the queue's enable count when the frame was sent
    int len;
    byte unsigned data[];
    logic [31:0] rss;
    logic [3:0] hash_type;
    logic [15:0] flags;  // ebt_rx_flags_t bits
    logic [3:0] l3;
    logic [3:0] l4;
    logic [15:0] vlan;
    int cls_delay;  // cycles after the first beat before the classification
    int st_delay;  // cycles after the last beat before the status
    longint first_cycle;
    fate_e fate;
    bit cls_done;  // its classification was taken (the admission decided)
    bit st_done;  // its status was taken
    bit delivered;

    function new(int id_i, int port_i, int qid_i, int life_i, int len_i);
      id   = id_i;
      port = port_i;
      qid  = qid_i;
      life = life_i;
      len  = len_i;
      data = new[len_i];
      foreach (data[i]) data[i] = 8'($urandom());
      // the frame's identity in its first four bytes
      for (int i = 0; i < 4 && i < len_i; i++) data[i] = 8'(id_i >> (8 * i));
      rss         = $urandom();
      hash_type   = 4'($urandom_range(0, 6));
      flags       = 16'($urandom()) & 16'h0115;  // ip good, l4 good, fragment, oversize bits
      l3          = 4'($urandom_range(0, 2));
      l4          = 4'($urandom_range(0, 2));
      vlan        = 16'($urandom());
      cls_delay   = 0;
      st_delay    = 0;
      first_cycle = 0;
      fate        = FATE_DELIVER;
      cls_done    = 1'b0;
      st_done     = 1'b0;
      delivered   = 1'b0;
    endfunction
  endclass

endpackage
