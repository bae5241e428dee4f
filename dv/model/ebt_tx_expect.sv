// ebt_tx_expect: the model's prediction for one TX packet: completion fields and the frames
// (one, or one per segment of a large send, or none when dropped) in send order.
class ebt_tx_expect;
  int         abs_q;
  int         func;
  int         rel_q;
  int         port;
  int         desc_idx;
  int         desc_count;
  int         status;
  ebt_frame   frames     [$];
  string      name;
  // For the counter model: bytes in host memory and the large-send fields.
  int         host_len;
  bit         tso;
  int         hdr_len;
  int         mss;
  // A tunneled packet (null for a plain one): its decoded request and parse, for the
  // tunnel cover points.
  ebt_tun_hdr tun;
endclass
