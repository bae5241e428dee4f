// ebt_em_entry: one exact-match five-tuple entry as the receive classifier page defines it
// (section "Exact-match five-tuple table"): the key (owning function, L3 type, L4 type,
// source and destination address with IPv4 in [31:0], source and destination port), the
// action (type, function-relative queue, mark) and the model's count of the frames that
// matched it since it was added (drops included, wrapping at 2^32).
class ebt_em_entry;
  localparam int ACT_QUEUE = 0;
  localparam int ACT_DROP = 1;
  localparam int ACT_MARK = 2;
  localparam int ACT_QUEUE_MARK = 3;

  int                  func;
  int                  l3_type;  // 1 IPv4, 2 IPv6
  int                  l4_type;  // 1 TCP, 2 UDP, 0 other or a fragment
  bit          [127:0] src_ip;
  bit          [127:0] dst_ip;
  bit          [ 15:0] sport;
  bit          [ 15:0] dport;
  int                  act;
  int                  queue;
  bit          [ 31:0] mark;
  int unsigned         hits;

  function bit same_key(ebt_em_entry o);
    return func == o.func && l3_type == o.l3_type && l4_type == o.l4_type &&
        src_ip == o.src_ip && dst_ip == o.dst_ip && sport == o.sport && dport == o.dport;
  endfunction

  // The key of a received frame for function f: the Toeplitz input's fields; l4_type is
  // TCP or UDP exactly when the frame is hashed with its ports (not a fragment), the ports
  // zero otherwise. The address bytes in wire order, the first byte the most significant.
  static function ebt_em_entry key_of(ebt_pkt_info p, int f);
    ebt_em_entry k = new();
    k.func    = f;
    k.l3_type = p.l3_type;
    k.l4_type = (p.l4_type != 0 && !p.fragment) ? p.l4_type : 0;
    k.src_ip  = '0;
    k.dst_ip  = '0;
    foreach (p.src_ip[i]) k.src_ip = {k.src_ip[119:0], p.src_ip[i]};
    foreach (p.dst_ip[i]) k.dst_ip = {k.dst_ip[119:0], p.dst_ip[i]};
    k.sport = (k.l4_type != 0) ? p.sport : 16'h0;
    k.dport = (k.l4_type != 0) ? p.dport : 16'h0;
    return k;
  endfunction
endclass
