// ebt_tun_hdr: the tunnel request of a TX descriptor and the header parse of a tunneled
// frame (VXLAN, GENEVE), written from the host interface page, section "Tunnel offload
// fields" (descriptor layout, frames handled, status), and the transmit offload page,
// section "Tunnel offload" (decision stage). VXLAN: RFC 7348, "Virtual eXtensible Local Area
// Network (VXLAN)", section 5; GENEVE: RFC 8926, "Geneve: Generic Network Virtualization
// Encapsulation", sections 3.3 to 3.5.
// Function: decode() reads the tunnel layout of the first descriptor; parse() finds every
//           header of a frame as sent (after VLAN insertion) and records the first rule it
//           breaks; packet_status() and put_csums() give a tunneled packet's status and its
//           four checksums; record() writes the packet to the sends file of the Python
//           recheck.
class ebt_tun_hdr;
  // Tunnel header window, transmit (host interface page, "Frames handled"): Dual 512 bytes,
  // Compact 256; the smallest tunneled large-send header (VXLAN over IPv4 with inner IPv4
  // and TCP) is 104 bytes.
  localparam int WinDual = 512;
  localparam int WinCompact = 256;
  localparam int MinHdr = 104;
  static int        n_records                                    = 0;

  // Descriptor, tunnel layout ("TX descriptor: tunnel request"): byte 10 [6:5] tun, bit 1
  // ipcs (outer IPv4 header), bit 2 l4cs (outer UDP), bit 3 tso, bit 4 vlan; byte 11 hlen2
  // (header bytes / 2); bytes 12-13 [13:0] mss, bit 14 iipcs, bit 15 il4cs; bytes 14-15 tci.
  int               tun;
  bit               ipcs;
  bit               l4cs;
  bit               iipcs;
  bit               il4cs;
  bit               tso;
  bit               vlan_ins;
  bit        [15:0] tci;
  int               hlen;
  int               mss;

  // Parse of a frame as sent. err: the outer headers, the tunnel header or the inner
  // Ethernet header break a rule ("" when not); in_err: the inner TCP/UDP over IPv4/IPv6
  // is not usable for il4cs; iv4_err: the inner header is not usable for iipcs.
  string            err;
  string            in_err;
  string            iv4_err;
  int               otags;
  int               ol3;
  bit               ov6;
  int               oip_len;
  int               ol4;
  int               oend;  // end of the outer IP datagram
  int               opt_bytes;  // GENEVE options (-1 for VXLAN)
  int               eth;  // inner Ethernet header
  int               itag;
  int               il3;
  int               il3_type;  // 0 none, 1 IPv4, 2 IPv6
  bit               iv6;
  int               iip_len;
  int               il4;
  int               il4_type;  // 0 none, 1 TCP, 2 UDP
  bit               il4_tcp;
  int               itcp_end;

  static function bit is_tun(bit [127:0] d);
    return d[86:85] != 2'd0;
  endfunction

  static function int window(ebt_tb_cfg cfg);
    return (cfg.cfg_sel == 1) ? WinCompact : WinDual;
  endfunction

  static function ebt_tun_hdr decode(bit [127:0] d);
    ebt_tun_hdr t = new();
    t.ipcs     = d[81];
    t.l4cs     = d[82];
    t.tso      = d[83];
    t.vlan_ins = d[84];
    t.tun      = int'(d[86:85]);
    t.hlen     = 2 * int'(d[95:88]);
    t.mss      = int'(d[109:96]);
    t.iipcs    = d[110];
    t.il4cs    = d[111];
    t.tci      = d[127:112];
    return t;
  endfunction

  // First descriptor of a tunnel request (address, length and eop zero).
  static function bit [127:0] encode(int tun, bit ipcs, bit l4cs, bit iipcs, bit il4cs, bit tso = 0,
                                     bit vlan = 0, int hlen = 0, int mss = 0,
                                     bit [15:0] tci = 16'h0);
    bit [127:0] d;
    d          = '0;
    d[81]      = ipcs;
    d[82]      = l4cs;
    d[83]      = tso;
    d[84]      = vlan;
    d[86:85]   = 2'(tun);
    d[95:88]   = 8'(hlen / 2);
    d[109:96]  = 14'(mss);
    d[110]     = iipcs;
    d[111]     = il4cs;
    d[127:112] = tci;
    return d;
  endfunction

  function bit any_csum();
    return ipcs || l4cs || iipcs || il4cs;
  endfunction

  local static function bit [15:0] g16(const ref byte unsigned d[$], input int o);
    return (o + 2 <= d.size()) ? {d[o], d[o+1]} : 16'h0;
  endfunction

  local static function bit is_tpid(bit [15:0] et);
    return et == 16'h8100 || et == 16'h88A8;
  endfunction

  // Outer headers: Ethernet, up to two tags, IPv4 (not a fragment) or IPv6 with up to four
  // extension headers (no fragment header), UDP with its length equal to the IP length minus
  // the L4 offset, every header inside the window; the datagram inside the frame, and ending
  // with the frame when the frame is longer than the window. With `segment`, the length
  // fields are not read: every datagram ends with the frame (a large send's segment, whose
  // lengths the block rewrites).
  local function bit parse_outer(const ref byte unsigned d[$], input int win, bit segment);
    int n;
    int o;
    bit [15:0] et;
    n     = d.size();
    otags = 0;
    if (n < 14) begin
      err = "shorter than an Ethernet header";
      return 0;
    end
    o  = 12;
    et = g16(d, o);
    while (is_tpid(
      et
    ) && otags < 2) begin
      otags++;
      o += 4;
      et = g16(d, o);
    end
    o += 2;
    ol3 = o;
    if (et == 16'h0800) begin
      int hl;
      if (o + 20 > n || d[o][7:4] != 4'd4 || d[o][3:0] < 4'd5) begin
        err = "outer IPv4 header";
        return 0;
      end
      hl = 4 * int'(d[o][3:0]);
      if (o + hl > win) begin
        err = "outer IPv4 header past the window";
        return 0;
      end
      oip_len = segment ? n - o : int'(g16(d, o + 2));
      if (oip_len < hl) begin
        err = "outer IPv4 total length below the header";
        return 0;
      end
      if (d[o+6][5] || {d[o+6][4:0], d[o+7]} != 13'h0) begin
        err = "outer IPv4 fragment";
        return 0;
      end
      if (d[o+9] != 8'd17) begin
        err = "outer L4 not UDP";
        return 0;
      end
      ol4 = o + hl;
    end else if (et == 16'h86DD) begin
      bit [7:0] nh;
      int q;
      if (o + 40 > n || o + 40 > win || d[o][7:4] != 4'd6) begin
        err = "outer IPv6 header";
        return 0;
      end
      ov6     = 1;
      oip_len = segment ? n - o : 40 + int'(g16(d, o + 4));
      nh      = d[o+6];
      q       = o + 40;
      for (int i = 0; i < 4; i++) begin
        if (nh != 8'd0 && nh != 8'd43 && nh != 8'd44 && nh != 8'd60) break;
        if (nh == 8'd44) begin
          err = "outer IPv6 fragment header";
          return 0;
        end
        if (q + 8 > n || q + 8 > win) begin
          err = "outer IPv6 extension header past the window";
          return 0;
        end
        nh = d[q];
        q += 8 * (int'(d[q+1]) + 1);
      end
      if (nh != 8'd17) begin
        err = "outer L4 not UDP";
        return 0;
      end
      ol4 = q;
    end else begin
      err = "outer EtherType not IP";
      return 0;
    end
    oend = ol3 + oip_len;
    if (oend > n) begin
      err = "outer IP datagram longer than the frame";
      return 0;
    end
    if (n > win && oend != n) begin
      err = "frame longer than the window does not end with the outer datagram";
      return 0;
    end
    if (ol4 + 8 > win || ol4 + 8 > oend) begin
      err = "outer UDP header past the window or the datagram";
      return 0;
    end
    if (!segment && int'(g16(d, ol4 + 4)) != oend - ol4) begin
      err = "outer UDP length disagrees with the IP length";
      return 0;
    end
    return 1;
  endfunction

  // Tunnel header at T = outer L4 + 8 (the descriptor's type: the UDP port is not
  // compared): VXLAN with the I flag (08) set; GENEVE version 0 and Protocol Type 6558,
  // the inner Ethernet header after 4 x Opt Len bytes of options; then the inner Ethernet
  // header (at most one tag) inside the datagram and the window.
  local function bit parse_tunnel(const ref byte unsigned d[$], input int win);
    int t;
    bit [15:0] et;
    t = ol4 + 8;
    if (t + 8 > win || t + 8 > oend) begin
      err = "tunnel header past the window or the datagram";
      return 0;
    end
    if (tun == 1) begin
      if (!d[t][3]) begin
        err = "VXLAN I flag clear";
        return 0;
      end
      opt_bytes = -1;
      eth       = t + 8;
    end else begin
      if (d[t][7:6] != 2'd0) begin
        err = "GENEVE version not 0";
        return 0;
      end
      if (g16(d, t + 2) != 16'h6558) begin
        err = "GENEVE Protocol Type not 6558";
        return 0;
      end
      opt_bytes = 4 * int'(d[t][5:0]);
      eth       = t + 8 + opt_bytes;
    end
    if (eth + 14 > oend || eth + 14 > win) begin
      err = "inner Ethernet header past the window or the datagram";
      return 0;
    end
    et  = g16(d, eth + 12);
    il3 = eth + 14;
    if (is_tpid(et)) begin
      if (eth + 18 > oend || eth + 18 > win) begin
        err = "inner tag past the window or the datagram";
        return 0;
      end
      itag = 1;
      il3  = eth + 18;
    end
    return 1;
  endfunction

  // Inner IPv4 (IHL >= 5, the header inside the window, the datagram ending with the outer
  // one) or IPv6 without extension headers, TCP (data offset >= 5) or UDP (length equal to
  // the inner IP length minus the L4 offset), the minimum L4 header inside the window; a
  // fragment is not usable for il4cs.
  local function void parse_inner(const ref byte unsigned d[$], input int win, bit segment);
    bit [15:0] et;
    bit [7:0] proto;
    int i;
    i  = il3;
    et = g16(d, il3 - 2);
    if (et == 16'h0800) begin
      int hl;
      if (i + 20 > win || i + 20 > oend || d[i][7:4] != 4'd4 || d[i][3:0] < 4'd5) begin
        in_err  = "inner IPv4 header";
        iv4_err = in_err;
        return;
      end
      il3_type = 1;
      hl       = 4 * int'(d[i][3:0]);
      if (i + hl > win || i + hl > oend) begin
        in_err  = "inner IPv4 header past the window";
        iv4_err = in_err;
        return;
      end
      iip_len = segment ? oend - i : int'(g16(d, i + 2));
      if (iip_len < hl || i + iip_len != oend) begin
        in_err  = "inner IPv4 length";
        iv4_err = in_err;
        return;
      end
      iv4_err = "";
      if (d[i+6][5] || {d[i+6][4:0], d[i+7]} != 13'h0) begin
        in_err = "inner IPv4 fragment";
        return;
      end
      proto = d[i+9];
      il4   = i + hl;
    end else if (et == 16'h86DD) begin
      iv4_err = "inner L3 is IPv6";
      if (i + 40 > win || i + 40 > oend || d[i][7:4] != 4'd6) begin
        in_err = "inner IPv6 header";
        return;
      end
      il3_type = 2;
      iv6      = 1;
      iip_len  = segment ? oend - i : 40 + int'(g16(d, i + 4));
      if (i + iip_len != oend) begin
        in_err = "inner IPv6 length";
        return;
      end
      proto = d[i+6];
      il4   = i + 40;
    end else begin
      in_err  = "inner EtherType not IP";
      iv4_err = in_err;
      return;
    end
    if (proto == 8'd6) begin
      if (il4 + 20 > win || il4 + 20 > oend || d[il4+12][7:4] < 4'd5) begin
        in_err = "inner TCP header";
        return;
      end
      il4_type = 1;
      il4_tcp  = 1;
      itcp_end = il4 + 4 * int'(d[il4+12][7:4]);
    end else if (proto == 8'd17) begin
      if (il4 + 8 > win || il4 + 8 > oend) begin
        in_err = "inner UDP header";
        return;
      end
      il4_type = 2;
      if (!segment && int'(g16(d, il4 + 4)) != oend - il4) begin
        in_err = "inner UDP length disagrees with the IP length";
        return;
      end
    end else begin
      in_err = "inner L4 not TCP or UDP";
      return;
    end
    in_err = "";
  endfunction

  function void parse(const ref byte unsigned d[$], input int win, bit segment = 0);
    err       = "not parsed";
    in_err    = "not parsed";
    iv4_err   = "not parsed";
    ov6       = 0;
    iv6       = 0;
    itag      = 0;
    il3_type  = 0;
    il4_type  = 0;
    il4_tcp   = 0;
    opt_bytes = -1;
    if (tun != 1 && tun != 2) begin
      err = "tunnel type reserved";
      return;
    end
    if (!parse_outer(d, win, segment)) return;
    if (!parse_tunnel(d, win)) return;
    err = "";
    parse_inner(d, win, segment);
  endfunction

  // Status of a tunneled packet without a large send (host interface page, "Status"): too
  // long, then malformed; the source check follows in the model. A tunnel type with no
  // checksum request is sent as written; tunnel type 3 is MALFORMED.
  function int packet_status(const ref byte unsigned fr[$], input int win, int max_frame);
    if (fr.size() > max_frame) return ebt_pkg::TXS_TOO_LONG;
    if (tun == 3) return ebt_pkg::TXS_MALFORMED;
    if (!any_csum()) return ebt_pkg::TXS_OK;
    parse(fr, win);
    if (err != "") return ebt_pkg::TXS_MALFORMED;
    if (ipcs && ov6) return ebt_pkg::TXS_MALFORMED;
    if (iipcs && iv4_err != "") return ebt_pkg::TXS_MALFORMED;
    if (il4cs && in_err != "") return ebt_pkg::TXS_MALFORMED;
    // Over outer IPv6 a zero UDP checksum is not used: an inner request needs l4cs.
    if (ov6 && (iipcs || il4cs) && !l4cs) return ebt_pkg::TXS_MALFORMED;
    return ebt_pkg::TXS_OK;
  endfunction

  // The checksums of a parsed packet, in the order of the transmit offload page's finalize
  // stage: inner IPv4 header, inner TCP/UDP over the inner pseudo-header, outer UDP over
  // the outer pseudo-header and the whole datagram (the inner checksums as inserted; 0000
  // sent as FFFF), or zero over outer IPv4 when not requested; outer IPv4 header.
  function void put_csums(ref byte unsigned d[$]);
    if (!any_csum()) return;
    if (iipcs) ebt_nic_model::put_ip_csum(d, il3);
    if (il4cs) ebt_nic_model::put_l4_csum(d, il3, iv6, il4, oend - il4, !il4_tcp);
    if (l4cs) ebt_nic_model::put_l4_csum(d, ol3, ov6, ol4, oend - ol4, 1);
    else if (!ov6) ebt_csum::put16(d, ol4 + 6, 16'h0);
    if (ipcs) ebt_nic_model::put_ip_csum(d, ol3);
  endfunction

  // One line of the sends file (+tx_sends) for the Python recheck: "tun <id> <port>
  // <queue> <window> <all|none> <first descriptor, 16 bytes hex> <packet hex>".
  static function void record(int fd, ebt_tx_expect e, int abs_q, ebt_tb_cfg cfg, bit [127:0] d0,
                              const ref byte unsigned pkt[$]);
    if (fd == 0) return;
    $fwrite(fd, "tun %0d %0d %0d %0d %s ", n_records++, e.port, abs_q, window(cfg),
            (e.status == ebt_pkg::TXS_OK) ? "all" : "none");
    for (int i = 0; i < 16; i++) $fwrite(fd, "%02x", d0[8*i+:8]);
    $fwrite(fd, " ");
    foreach (pkt[i]) $fwrite(fd, "%02x", pkt[i]);
    $fwrite(fd, "\n");
    $fflush(fd);
  endfunction
endclass
