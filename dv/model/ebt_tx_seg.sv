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
endclass
