// ebt_pkt_build: builds test frames byte by byte: Ethernet with up to two VLAN tags, IPv4
// (with options) or IPv6 (with extension headers), TCP or UDP, payload. Lengths are filled
// in; checksums are correct when good_csum is set (software's own computation, used for
// packets sent without offload) and random garbage otherwise (the block must overwrite).
class ebt_pkt_build;
  bit [47:0] dmac             = 48'h02_00_00_00_00_01;
  bit [47:0] smac             = 48'h02_00_00_00_10_01;
  int        nvlan            = 0;
  bit [15:0] tci          [2] = '{16'h0064, 16'h00C8};
  bit        v6               = 0;
  bit        udp              = 0;
  int        ip_opt_words     = 0;  // IPv4 options, 32-bit words (0..10)
  int        v6_ext           = 0;  // IPv6 extension headers (hop-by-hop, dest. options)
  bit [31:0] src4             = 32'h0A00_0001;
  bit [31:0] dst4             = 32'h0A00_0002;
  bit [ 7:0] ttl              = 8'h40;
  bit [15:0] ip_id            = 16'h1234;
  bit [15:0] sport            = 16'd1024;
  bit [15:0] dport            = 16'd80;
  bit [31:0] seq              = 32'h0100_0000;
  bit [ 7:0] tcp_flags        = 8'h18;  // PSH, ACK
  int        tcp_opt_words    = 0;
  bit        good_ip_csum     = 1;
  bit        good_l4_csum     = 1;
  int        l3_off;
  int        l4_off;

  function void build(ref byte unsigned d[$], const ref byte unsigned payload[$],
                      input ebt_rng rng);
    int ip_start;
    int l4_len;
    d = {};
    for (int i = 5; i >= 0; i--) d.push_back(dmac[8*i+:8]);
    for (int i = 5; i >= 0; i--) d.push_back(smac[8*i+:8]);
    for (int t = 0; t < nvlan; t++) begin
      d.push_back((nvlan == 2 && t == 0) ? 8'h88 : 8'h81);
      d.push_back((nvlan == 2 && t == 0) ? 8'hA8 : 8'h00);
      d.push_back(tci[t][15:8]);
      d.push_back(tci[t][7:0]);
    end
    d.push_back(v6 ? 8'h86 : 8'h08);
    d.push_back(v6 ? 8'hDD : 8'h00);
    l3_off   = d.size();
    ip_start = d.size();
    if (!v6) begin
      d.push_back(8'h40 | 8'(5 + ip_opt_words));
      d.push_back(8'h00);
      d.push_back(0);  // total length, below
      d.push_back(0);
      d.push_back(ip_id[15:8]);
      d.push_back(ip_id[7:0]);
      d.push_back(8'h40);  // DF
      d.push_back(8'h00);
      d.push_back(ttl);
      d.push_back(udp ? 8'd17 : 8'd6);
      d.push_back(8'(rng.next32()));  // header checksum, below
      d.push_back(8'(rng.next32()));
      for (int i = 3; i >= 0; i--) d.push_back(src4[8*i+:8]);
      for (int i = 3; i >= 0; i--) d.push_back(dst4[8*i+:8]);
      for (int i = 0; i < 4 * ip_opt_words; i++) d.push_back((i == 0) ? 8'h01 : 8'h01);  // NOPs
      if (ip_opt_words > 0) d[d.size()-1] = 8'h00;  // end of option list
    end else begin
      d.push_back(8'h60);
      d.push_back(8'h00);
      d.push_back(8'h00);
      d.push_back(8'h00);
      d.push_back(0);  // payload length, below
      d.push_back(0);
      d.push_back((v6_ext > 0) ? 8'd0 : (udp ? 8'd17 : 8'd6));
      d.push_back(ttl);
      for (int i = 0; i < 16; i++) d.push_back(8'(8'h20 + i));
      for (int i = 0; i < 16; i++) d.push_back(8'(8'h40 + i + (dst4[3:0] << 4)));
      for (int e = 0; e < v6_ext; e++) begin
        // hop-by-hop first, then destination options; 8 bytes each, PadN filled.
        d.push_back((e == v6_ext - 1) ? (udp ? 8'd17 : 8'd6) : 8'd60);
        d.push_back(8'h00);
        d.push_back(8'h01);
        d.push_back(8'h04);
        for (int i = 0; i < 4; i++) d.push_back(8'h00);
      end
    end
    l4_off = d.size();
    if (udp) begin
      d.push_back(sport[15:8]);
      d.push_back(sport[7:0]);
      d.push_back(dport[15:8]);
      d.push_back(dport[7:0]);
      d.push_back(0);
      d.push_back(0);
      d.push_back(8'(rng.next32()));
      d.push_back(8'(rng.next32()));
    end else begin
      d.push_back(sport[15:8]);
      d.push_back(sport[7:0]);
      d.push_back(dport[15:8]);
      d.push_back(dport[7:0]);
      for (int i = 3; i >= 0; i--) d.push_back(seq[8*i+:8]);
      for (int i = 0; i < 4; i++) d.push_back(8'(rng.next32()));  // ack
      d.push_back(8'((5 + tcp_opt_words) << 4));
      d.push_back(tcp_flags);
      d.push_back(8'hFF);
      d.push_back(8'hFF);
      d.push_back(8'(rng.next32()));  // checksum
      d.push_back(8'(rng.next32()));
      d.push_back(0);
      d.push_back(0);
      for (int i = 0; i < 4 * tcp_opt_words; i++) d.push_back(8'h01);
    end
    foreach (payload[i]) d.push_back(payload[i]);
    l4_len = d.size() - l4_off;
    if (!v6) ebt_csum::put16(d, ip_start + 2, 16'(d.size() - ip_start));
    else ebt_csum::put16(d, ip_start + 4, 16'(d.size() - ip_start - 40));
    if (udp) ebt_csum::put16(d, l4_off + 4, 16'(l4_len));
    if (good_ip_csum && !v6) ebt_nic_model::put_ip_csum(d, ip_start);
    if (good_l4_csum) ebt_nic_model::put_l4_csum(d, ip_start, v6, l4_off, l4_len, udp);
  endfunction

  // Payload of n bytes whose last two bytes make the L4 one's-complement sum equal FFFF,
  // so the computed checksum is zero (sent as FFFF for UDP).
  function void payload_sum_ffff(ref byte unsigned d[$], input ebt_rng rng);
    bit [15:0] s;
    bit keep;
    byte unsigned p[$];
    for (int i = 0; i < 30; i++) p.push_back(8'(rng.next32()));
    p.push_back(0);
    p.push_back(0);
    keep         = good_l4_csum;
    good_l4_csum = 1;
    build(d, p, rng);
    good_l4_csum = keep;
    // The checksum field of the built frame is ~S with the last word zero; setting the last
    // (even-aligned) word to that value makes the sum FFFF.
    s            = ebt_csum::get16(d, l4_off + (udp ? 6 : 16));
    if (s == 16'hFFFF && udp) s = 16'h0;
    d[d.size()-2] = s[15:8];
    d[d.size()-1] = s[7:0];
    if (keep) begin
      ebt_nic_model::put_l4_csum(d, l3_off, v6, l4_off, d.size() - l4_off, udp);
    end else begin
      d[l4_off+(udp?6 : 16)] = 8'h5A;
      d[l4_off+(udp?7 : 17)] = 8'hC3;
    end
  endfunction
endclass
