// ebt_pkt_info: header parse of one frame as the specification describes it: Ethernet, up
// to two VLAN tags (TPID 8100 or 88A8), IPv4 with options, IPv6 with up to four extension
// headers (hop-by-hop, routing, fragment, destination options), TCP and UDP.
class ebt_pkt_info;
  int                  len;
  int                  nvlan;
  bit           [15:0] outer_tci;
  bit           [15:0] etype;
  int                  l3_off;
  int                  l3_type;  // 0 none, 1 IPv4, 2 IPv6
  int                  ip_hlen;  // IPv4 IHL*4; IPv6 40 plus extension headers
  int                  ip_len;  // IPv4 total length; IPv6 40 + payload length
  bit           [ 7:0] proto;  // final next header
  bit                  fragment;
  bit                  frag_first;  // fragment with offset zero
  int                  l4_type;  // 0 none, 1 TCP, 2 UDP
  int                  l4_off;
  int                  l4_len;  // from the IP length
  int                  l4_hlen;  // TCP data offset * 4, UDP 8
  bit                  bad_len;  // IP length disagrees with the bytes present
  bit                  malformed;  // header cut short or impossible field
  byte unsigned        src_ip                                                 [$];
  byte unsigned        dst_ip                                                 [$];
  bit           [15:0] sport;
  bit           [15:0] dport;

  static function ebt_pkt_info parse(const ref byte unsigned d[$]);
    ebt_pkt_info p = new();
    int o;
    int n;
    bit [7:0] nh;
    int ext;
    p.len     = d.size();
    p.l3_type = 0;
    p.l4_type = 0;
    p.nvlan   = 0;
    if (p.len < 14) begin
      p.malformed = 1;
      return p;
    end
    o       = 12;
    p.etype = {d[o], d[o+1]};
    while ((p.etype == 16'h8100 || p.etype == 16'h88A8) && p.nvlan < 2) begin
      if (o + 6 > p.len) begin
        p.malformed = 1;
        return p;
      end
      if (p.nvlan == 0) p.outer_tci = {d[o+2], d[o+3]};
      p.nvlan++;
      o += 4;
      p.etype = {d[o], d[o+1]};
    end
    o += 2;
    p.l3_off = o;
    if (p.etype == 16'h0800) begin
      if (o + 20 > p.len || d[o][7:4] != 4 || d[o][3:0] < 5) begin
        p.malformed = 1;
        p.bad_len   = (o + 20 > p.len);
        if (o + 1 <= p.len && d[o][7:4] == 4) p.l3_type = 1;
        return p;
      end
      p.l3_type    = 1;
      p.ip_hlen    = 4 * int'(d[o][3:0]);
      p.ip_len     = int'({d[o+2], d[o+3]});
      p.proto      = d[o+9];
      p.fragment   = (d[o+6][5] == 1'b1) || ({d[o+6][4:0], d[o+7]} != 0);
      p.frag_first = ({d[o+6][4:0], d[o+7]} == 0);
      for (int i = 0; i < 4; i++) p.src_ip.push_back(d[o+12+i]);
      for (int i = 0; i < 4; i++) p.dst_ip.push_back(d[o+16+i]);
      if (o + p.ip_hlen > p.len || p.ip_len < p.ip_hlen || o + p.ip_len > p.len) p.bad_len = 1;
      if (o + p.ip_hlen > p.len) begin
        p.malformed = 1;
        return p;
      end
      n = o + p.ip_hlen;
    end else if (p.etype == 16'h86DD) begin
      if (o + 40 > p.len || d[o][7:4] != 6) begin
        p.malformed = 1;
        p.bad_len   = (o + 40 > p.len);
        if (o + 1 <= p.len && d[o][7:4] == 6) p.l3_type = 2;
        return p;
      end
      p.l3_type = 2;
      p.ip_len  = 40 + int'({d[o+4], d[o+5]});
      for (int i = 0; i < 16; i++) p.src_ip.push_back(d[o+8+i]);
      for (int i = 0; i < 16; i++) p.dst_ip.push_back(d[o+24+i]);
      if (o + p.ip_len > p.len) p.bad_len = 1;
      nh           = d[o+6];
      n            = o + 40;
      ext          = 0;
      p.frag_first = 1;
      while ((nh == 0 || nh == 43 || nh == 44 || nh == 60) && ext < 4) begin
        if (n + 8 > p.len) begin
          p.malformed = 1;
          p.ip_hlen   = n - o;
          return p;
        end
        if (nh == 44) begin
          p.fragment   = 1;
          p.frag_first = ({d[n+2], d[n+3][7:3]} == 0);
          nh           = d[n];
          n += 8;
        end else begin
          int el;
          el = 8 * (int'(d[n+1]) + 1);
          nh = d[n];
          n += el;
        end
        ext++;
      end
      p.proto   = nh;
      p.ip_hlen = n - o;
      if (n > p.len) begin
        p.malformed = 1;
        return p;
      end
    end else begin
      return p;
    end
    p.l4_off = n;
    p.l4_len = p.ip_len - (n - o);
    if (p.fragment && !p.frag_first) return p;
    if (p.proto == 6 && n + 20 <= p.len) begin
      p.l4_type = 1;
      p.l4_hlen = 4 * int'(d[n+12][7:4]);
      p.sport   = {d[n], d[n+1]};
      p.dport   = {d[n+2], d[n+3]};
    end else if (p.proto == 17 && n + 8 <= p.len) begin
      p.l4_type = 2;
      p.l4_hlen = 8;
      p.sport   = {d[n], d[n+1]};
      p.dport   = {d[n+2], d[n+3]};
    end else if (p.proto == 6 || p.proto == 17) begin
      p.malformed = 1;
    end
    return p;
  endfunction
endclass
