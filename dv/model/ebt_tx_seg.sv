// ebt_tx_seg: the model's large-send (TSO) rules, written from "Large sends (TSO)" of the
// inter-unit interfaces page and the TX descriptor of the host programming model.
// Function: check() applies the specification's limits (MSS at least 64, header at least 54
//           bytes, header + MSS (+4 with VLAN insertion) within the maximum frame, at least one
//           payload byte, at most 262,143 bytes in all; TCP over IPv4 or IPv6, not a
//           fragment, header inside the header window after insertion, TCP header end equal
//           to the header length) and gives TXS_OK or TXS_TSO_BAD; segments() cuts a send
//           into its frames on the wire: a copy of the header template per segment with the
//           IPv4 total length or IPv6 payload length, IPv4 identification + k, sequence
//           number + k * MSS, FIN and PSH on the last segment only, CWR on the first only,
//           the VLAN tag inserted, both checksums recomputed and short frames padded.
//           check_tun() and segments_tun() do the same for a tunneled large send (host
//           interface page, "Tunnel offload fields", TX descriptor: tunnel request; transmit
//           offload page, "Tunnel offload", per-segment rewrites and first-segment check):
//           every segment built from the template at both layers, every checksum computed
//           in full (so the block's incremental updates are checked against it).
class ebt_tx_seg;
  // Header window of txoff (Dual 256 bytes, Compact 128): every header byte of a large send,
  // after VLAN insertion, must lie inside it.
  static function int win_bytes(ebt_tb_cfg cfg);
    return (cfg.cfg_sel == 1) ? 128 : 256;
  endfunction

  // Number of segments of a send of `payload` bytes at `mss`.
  static function int nseg(int payload, int mss);
    return (payload + mss - 1) / mss;
  endfunction

  static function int check(const ref byte unsigned pkt[$], input ebt_pkt_info p,
                            ebt_pkg::ebt_tx_desc_t d0, ebt_tb_cfg cfg);
    int h;
    int vl;
    h  = int'(d0.hdr_len);
    vl = d0.vlan_ins ? 4 : 0;
    if (int'(d0.mss) < int'(ebt_pkg::TSO_MIN_MSS)) return ebt_pkg::TXS_TSO_BAD;
    if (h < int'(ebt_pkg::TSO_MIN_HDR)) return ebt_pkg::TXS_TSO_BAD;
    if (h + int'(d0.mss) + vl > int'(cfg.max_frame)) return ebt_pkg::TXS_TSO_BAD;
    if (pkt.size() - h < 1) return ebt_pkg::TXS_TSO_BAD;
    if (pkt.size() > int'(ebt_pkg::TSO_MAX_SEND)) return ebt_pkg::TXS_TSO_BAD;
    // The header as txoff parses it, after insertion: at most two tags in all.
    if (p.nvlan + (d0.vlan_ins ? 1 : 0) > 2) return ebt_pkg::TXS_TSO_BAD;
    if (p.l3_type == 0 || p.l4_type != 1 || p.fragment) return ebt_pkg::TXS_TSO_BAD;
    if (p.l4_hlen < 20 || p.l4_off + p.l4_hlen != h) return ebt_pkg::TXS_TSO_BAD;
    if (h + vl > win_bytes(cfg)) return ebt_pkg::TXS_TSO_BAD;
    return ebt_pkg::TXS_OK;
  endfunction

  // Frames of an accepted send, in send order, appended to e.frames.
  static function void segments(ebt_tx_expect e, const ref byte unsigned pkt[$],
                                input ebt_pkt_info p, ebt_pkg::ebt_tx_desc_t d0);
    int h;
    int mss;
    int total;
    int ns;
    int sh;
    h     = int'(d0.hdr_len);
    total = pkt.size() - h;
    mss   = int'(d0.mss);
    ns    = nseg(total, mss);
    sh    = d0.vlan_ins ? 4 : 0;
    for (int k = 0; k < ns; k++) begin
      ebt_frame fr = new(e.port);
      int n;
      bit [31:0] seq;
      bit [15:0] id;
      n = (k == ns - 1) ? total - k * mss : mss;
      for (int i = 0; i < h; i++) fr.data.push_back(pkt[i]);
      for (int i = 0; i < n; i++) fr.data.push_back(pkt[h+k*mss+i]);
      if (p.l3_type == 1) begin
        ebt_csum::put16(fr.data, p.l3_off + 2, 16'(h - p.l3_off + n));
        id = ebt_csum::get16(fr.data, p.l3_off + 4) + 16'(k);
        ebt_csum::put16(fr.data, p.l3_off + 4, id);
      end else begin
        ebt_csum::put16(fr.data, p.l3_off + 4, 16'(h - p.l3_off - 40 + n));
      end
      seq = {fr.data[p.l4_off+4], fr.data[p.l4_off+5], fr.data[p.l4_off+6], fr.data[p.l4_off+7]};
      seq += 32'(k) * 32'(mss);
      for (int i = 0; i < 4; i++) fr.data[p.l4_off+4+i] = seq[31-8*i-:8];
      if (k != ns - 1) fr.data[p.l4_off+13] &= 8'hF6;  // FIN (0x01) and PSH (0x08) last only
      if (k != 0) fr.data[p.l4_off+13] &= 8'h7F;  // CWR (0x80) first only
      if (d0.vlan_ins) ebt_nic_model::insert_vlan(fr.data, d0.vlan_tci);
      if (p.l3_type == 1) ebt_nic_model::put_ip_csum(fr.data, p.l3_off + sh);
      ebt_nic_model::put_l4_csum(fr.data, p.l3_off + sh, p.l3_type == 2, p.l4_off + sh,
                                 (h - p.l4_off) + n, 0);
      ebt_nic_model::pad(fr.data);
      e.frames.push_back(fr);
    end
  endfunction

  // Per-segment lengths and identifications of segment k of a tunneled send, in the frame
  // as sent (t parsed from the first segment): outer IPv4 total length and identification
  // + k, or outer IPv6 payload length; outer UDP length; inner IPv4 total length and
  // identification + k, or inner IPv6 payload length.
  static function void tun_lengths(ref byte unsigned d[$], input ebt_tun_hdr t, int k);
    int n;
    n = d.size();
    if (t.ov6) begin
      ebt_csum::put16(d, t.ol3 + 4, 16'(n - t.ol3 - 40));
    end else begin
      ebt_csum::put16(d, t.ol3 + 2, 16'(n - t.ol3));
      ebt_csum::put16(d, t.ol3 + 4, ebt_csum::get16(d, t.ol3 + 4) + 16'(k));
    end
    ebt_csum::put16(d, t.ol4 + 4, 16'(n - t.ol4));
    if (t.iv6) begin
      ebt_csum::put16(d, t.il3 + 4, 16'(n - t.il3 - 40));
    end else begin
      ebt_csum::put16(d, t.il3 + 2, 16'(n - t.il3));
      ebt_csum::put16(d, t.il3 + 4, ebt_csum::get16(d, t.il3 + 4) + 16'(k));
    end
  endfunction

  // The template of a tunneled send as sent: its hlen header bytes, the tag inserted.
  static function void tun_template(const ref byte unsigned pkt[$], input ebt_tun_hdr t,
                                    ref byte unsigned h[$]);
    h = {};
    for (int i = 0; i < t.hlen && i < pkt.size(); i++) h.push_back(pkt[i]);
    if (t.vlan_ins) ebt_nic_model::insert_vlan(h, t.tci);
  endfunction

  // Status of a tunneled large send: the descriptor limits (MSS at least 64, header of 104
  // bytes or more inside the tunnel window, header and MSS within the maximum frame, a
  // payload, the largest send), then the first segment parsed like a packet with its own
  // lengths: the requested tunnel, inner TCP over IPv4 or IPv6, neither layer a fragment,
  // the inner TCP header ending at the header length (+ 4 with VLAN insertion), and the
  // outer UDP checksum requested over outer IPv6. Leaves t parsed from the first segment.
  static function int check_tun(const ref byte unsigned pkt[$], input ebt_tun_hdr t,
                                ebt_tb_cfg cfg);
    int h;
    int vl;
    int win;
    byte unsigned fr[$];
    h   = t.hlen;
    vl  = t.vlan_ins ? 4 : 0;
    win = ebt_tun_hdr::window(cfg);
    if (t.mss < int'(ebt_pkg::TSO_MIN_MSS)) return ebt_pkg::TXS_TSO_BAD;
    if (h < ebt_tun_hdr::MinHdr || h + vl > win) return ebt_pkg::TXS_TSO_BAD;
    if (h + t.mss + vl > int'(cfg.max_frame)) return ebt_pkg::TXS_TSO_BAD;
    if (pkt.size() - h < 1) return ebt_pkg::TXS_TSO_BAD;
    if (pkt.size() > int'(ebt_pkg::TSO_MAX_SEND)) return ebt_pkg::TXS_TSO_BAD;
    tun_template(pkt, t, fr);
    for (int i = 0; i < t.mss && h + i < pkt.size(); i++) fr.push_back(pkt[h+i]);
    t.parse(fr, win, 1);
    if (t.err != "") return ebt_pkg::TXS_TSO_BAD;
    tun_lengths(fr, t, 0);
    t.parse(fr, win, 0);
    if (t.err != "" || t.in_err != "" || !t.il4_tcp) return ebt_pkg::TXS_TSO_BAD;
    if (t.itcp_end != h + vl) return ebt_pkg::TXS_TSO_BAD;
    if (t.ov6 && !t.l4cs) return ebt_pkg::TXS_TSO_BAD;
    return ebt_pkg::TXS_OK;
  endfunction

  // Frames of an accepted tunneled send (t as check_tun left it), appended to e.frames:
  // per segment the lengths and identifications, inner sequence number + k x MSS, FIN and
  // PSH on the last segment only, CWR on the first only; the inner IPv4 header checksum
  // (inner IPv4), the inner TCP checksum, the outer UDP checksum when requested (zero over
  // outer IPv4 when not), the outer IPv4 header checksum (outer IPv4). The outer UDP source
  // port, tunnel header and options stay as in the template.
  static function void segments_tun(ebt_tx_expect e, const ref byte unsigned pkt[$],
                                    input ebt_tun_hdr t);
    byte unsigned tmpl[$];
    int total;
    int ns;
    total = pkt.size() - t.hlen;
    ns    = nseg(total, t.mss);
    tun_template(pkt, t, tmpl);
    for (int k = 0; k < ns; k++) begin
      ebt_frame fr = new(e.port);
      int n;
      bit [31:0] seq;
      n       = (k == ns - 1) ? total - k * t.mss : t.mss;
      fr.data = tmpl;
      for (int i = 0; i < n; i++) fr.data.push_back(pkt[t.hlen+k*t.mss+i]);
      tun_lengths(fr.data, t, k);
      seq = {fr.data[t.il4+4], fr.data[t.il4+5], fr.data[t.il4+6], fr.data[t.il4+7]};
      seq += 32'(k) * 32'(t.mss);
      for (int i = 0; i < 4; i++) fr.data[t.il4+4+i] = seq[31-8*i-:8];
      if (k != ns - 1) fr.data[t.il4+13] &= 8'hF6;  // FIN (0x01) and PSH (0x08) last only
      if (k != 0) fr.data[t.il4+13] &= 8'h7F;  // CWR (0x80) first only
      if (!t.iv6) ebt_nic_model::put_ip_csum(fr.data, t.il3);
      ebt_nic_model::put_l4_csum(fr.data, t.il3, t.iv6, t.il4, fr.data.size() - t.il4, 0);
      if (t.l4cs)
        ebt_nic_model::put_l4_csum(fr.data, t.ol3, t.ov6, t.ol4, fr.data.size() - t.ol4, 1);
      else ebt_csum::put16(fr.data, t.ol4 + 6, 16'h0);
      if (!t.ov6) ebt_nic_model::put_ip_csum(fr.data, t.ol3);
      ebt_nic_model::pad(fr.data);
      e.frames.push_back(fr);
    end
  endfunction
endclass
