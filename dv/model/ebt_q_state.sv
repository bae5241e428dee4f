// ebt_q_state: the model's and host driver's view of one TX or RX queue.
class ebt_q_state;
  bit        rx;
  int        func;
  int        rel;  // function-relative number
  int        abs_q;
  bit        enabled;
  int        ring_log2;
  int        cq_log2;
  bit [63:0] ring_base;
  bit [63:0] cq_base;
  int        port;  // TX
  int        buf_log2;  // RX
  int        vector;
  int        mod_count;
  int        mod_timer;
  // Host-side indices (16 bits, modulo 2^16).
  int        prod;
  int        cq_cons;
  int        desc_cons;  // descriptors known consumed (from completions)
  int        rx_next_idx;  // scoreboard: ring index expected in the next RX completion
  bit        error;
  int        err_cause;  // model: Q_STATUS error cause and index once error is set
  int        err_idx;
  bit        db_busy;  // host driver: a doorbell of the queue is being written
endclass
