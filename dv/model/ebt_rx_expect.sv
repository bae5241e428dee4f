// ebt_rx_expect: the model's prediction for one delivery of a received frame to one queue:
// the bytes that must land in the queue's buffers and the RX completion fields.
class ebt_rx_expect;
  int                  func;
  int                  abs_q;
  int                  port;
  byte unsigned        data                                                                   [$];
  int                  length;
  int                  buf_count;
  int                  l3_type;
  int                  l4_type;
  bit           [15:0] vlan_tci;
  bit           [31:0] rss_hash;
  int                  hash_type;
  bit           [15:0] flags;
  string               name;
  ebt_frame            frm;  // the frame as sent (its last-beat cycle is set when sent)
  bit                  dma_err;  // its payload write fails: buffer bytes are not compared
  bit                  exact;  // optional (tolerated), but checked field by field if it comes
endclass
