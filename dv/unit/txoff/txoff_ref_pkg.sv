// txoff_ref_pkg: behavioural reference of the transmit offload pipeline, written from its
// specification (doc/unit_txoff.rst): VLAN insertion, header parse, IPv4 header checksum,
// TCP/UDP checksum over the pseudo-header (computed byte by byte), padding, drop status.
// Also builds the test packets.
package txoff_ref_pkg;

  import ebt_pkg::*;

  typedef byte unsigned bytes_t[$];

  // One's-complement sum of bytes as network-order words, the last odd byte padded with zero.
  function automatic int unsigned ones_sum(bytes_t b, int unsigned start, int unsigned stop,
                                           int unsigned init);
    longint unsigned acc;
    acc = init;
    for (int unsigned i = start; i < stop; i += 2) begin
      acc += longint'(b[i]) << 8;
      if (i + 1 < stop) acc += longint'(b[i+1]);
    end
    while (acc > 64'hFFFF) acc = (acc & 64'hFFFF) + (acc >> 16);
    return int'(acc);
  endfunction

  function automatic int unsigned word_at(bytes_t b, int unsigned ofs);
    return (int'(b[ofs]) << 8) | int'(b[ofs+1]);
  endfunction

  // Expected result of one job.
  typedef struct {
    bit             silent;  // stale job: nothing sent, no completion
    ebt_tx_status_e status;
    bytes_t         frame;   // frame sent when status is OK
  } exp_t;

  // Reference processing of one packet. win_bytes: the specification's header window.
  function automatic exp_t ref_process(bytes_t pkt, bit ip_csum, bit l4_csum, bit vlan_ins,
                                       logic [15:0] tci, bit err, bit stale, int unsigned win_bytes,
                                       int unsigned max_frame);
    exp_t        e;
    bytes_t      f;
    int unsigned len;
    int unsigned avail;
    int unsigned off;
    int unsigned l3;
    int unsigned etype;
    int          ntags;
    bit          v4_ok;
    bit          v6_ok;
    bit          l4_ok;
    bit          frag;
    bit          runt;
    int unsigned ihl_bytes;
    int unsigned ip_end;
    int unsigned l4;
    int unsigned nh;
    int unsigned s;
    int unsigned c;
    bit          bad;

    e.silent = stale;
    e.status = TXS_OK;
    f        = pkt;
    runt     = vlan_ins && (pkt.size() < 14);
    if (vlan_ins) begin
      bytes_t t;
      for (int i = 0; i < 12 && i < pkt.size(); i++) t.push_back(pkt[i]);
      t.push_back(8'h81);
      t.push_back(8'h00);
      t.push_back(tci[15:8]);
      t.push_back(tci[7:0]);
      for (int i = 12; i < pkt.size(); i++) t.push_back(pkt[i]);
      f = t;
    end
    len       = f.size();
    avail     = (len < win_bytes) ? len : win_bytes;

    // Parse.
    v4_ok     = 0;
    v6_ok     = 0;
    l4_ok     = 0;
    frag      = 0;
    l3        = 0;
    etype     = 0;
    ip_end    = 0;
    l4        = 0;
    nh        = 256;
    ihl_bytes = 0;
    off       = 12;
    ntags     = 0;
    while ((ntags < 2) && (off + 2 <= len) && ((word_at(
      f, off
    ) == 16'h8100) || (word_at(
      f, off
    ) == 16'h88A8))) begin
      off += 4;
      ntags++;
    end
    l3 = off + 2;
    if (l3 <= avail) etype = word_at(f, off);
    if ((etype == 16'h0800) && (avail >= l3 + 1) && (f[l3][7:4] == 4)) begin
      ihl_bytes = 4 * int'(f[l3][3:0]);
      if ((ihl_bytes >= 20) && (l3 + ihl_bytes <= avail) && (word_at(f, l3 + 2) >= ihl_bytes)) begin
        v4_ok  = 1;
        ip_end = l3 + word_at(f, l3 + 2);
        frag   = f[l3+6][5] || (f[l3+6][4:0] != 0) || (f[l3+7] != 0);
        nh     = f[l3+9];
        l4     = l3 + ihl_bytes;
      end
    end
    if ((etype == 16'h86DD) && (l3 + 40 <= avail) && (f[l3][7:4] == 6)) begin
      int walked;
      bit ext_bad;
      v6_ok   = 1;
      ip_end  = l3 + 40 + word_at(f, l3 + 4);
      nh      = f[l3+6];
      l4      = l3 + 40;
      walked  = 0;
      ext_bad = 0;
      while ((walked < 4) && !ext_bad && ((nh == 0) || (nh == 43) || (nh == 60) || (nh == 44)))
      begin
        if (l4 + 8 > avail) begin
          ext_bad = 1;
        end else begin
          int unsigned sz;
          sz = (nh == 44) ? 8 : 8 * (int'(f[l4+1]) + 1);
          if (nh == 44) frag = 1;
          nh = f[l4];
          l4 += sz;
          walked++;
        end
      end
      if (ext_bad) nh = 256;
    end
    if (v4_ok || v6_ok) begin
      if (nh == 6) begin
        l4_ok = (l4 + 20 <= avail) && (l4 + 20 <= ip_end) && (f[l4+12][7:4] >= 5);
      end else if (nh == 17) begin
        l4_ok = (l4 + 8 <= avail) && (l4 + 8 <= ip_end) && (word_at(f, l4 + 4) == ip_end - l4);
      end
      l4_ok = l4_ok && !frag;
    end

    bad = runt || (ip_csum && !v4_ok) || (l4_csum && !l4_ok);
    if (l4_csum && l4_ok) begin
      if (ip_end > len) bad = 1;
      if ((len > win_bytes) && (ip_end != len)) bad = 1;
    end

    if (err) e.status = TXS_RD_ERR;
    else if (len > max_frame) e.status = TXS_TOO_LONG;
    else if (bad) e.status = TXS_MALFORMED;

    if (e.status == TXS_OK) begin
      if (ip_csum) begin
        f[l3+10] = 0;
        f[l3+11] = 0;
        c        = (~ones_sum(f, l3, l3 + ihl_bytes, 0)) & 16'hFFFF;
        f[l3+10] = c[15:8];
        f[l3+11] = c[7:0];
      end
      if (l4_csum) begin
        int unsigned cofs;
        cofs      = (nh == 6) ? l4 + 16 : l4 + 6;
        f[cofs]   = 0;
        f[cofs+1] = 0;
        s         = nh + (ip_end - l4);
        if (v4_ok) s = ones_sum(f, l3 + 12, l3 + 20, s);
        else s = ones_sum(f, l3 + 8, l3 + 40, s);
        s = ones_sum(f, l4, ip_end, s);
        c = (~s) & 16'hFFFF;
        if ((nh == 17) && (c == 0)) c = 16'hFFFF;
        f[cofs]   = c[15:8];
        f[cofs+1] = c[7:0];
      end
      while (f.size() < 60) f.push_back(8'h00);
    end
    e.frame = f;
    return e;
  endfunction

endpackage
