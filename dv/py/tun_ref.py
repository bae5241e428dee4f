"""Transmit rules of the VXLAN and GENEVE offload, in Python, for the tunnel corpus and the
TX recheck; written from the host interface page, section "Tunnel offload fields", and the
transmit offload page, section "Tunnel offload", independently of the SystemVerilog model.
Every checksum is computed with scapy's Internet checksum (scapy.utils.checksum).

Protocol facts used: VXLAN (RFC 7348, "Virtual eXtensible Local Area Network (VXLAN)",
section 5): 8-byte header after the outer UDP header, I flag 08 in its first byte. GENEVE
(RFC 8926, "Geneve: Generic Network Virtualization Encapsulation", sections 3.3 to 3.5):
8-byte header, version in the top two bits of byte 0 (0), Opt Len in its low six bits (4-byte
words of options), Protocol Type 6558 in bytes 2-3 for an Ethernet payload.
"""
from scapy.all import checksum

OK, MALFORMED, TOO_LONG, TSO_BAD = 0, 2, 3, 5
TUN_NONE, TUN_VXLAN, TUN_GENEVE = 0, 1, 2
MAX_FRAME = 1522
MIN_MSS = 64
MIN_HDR_TUN = 104
MAX_SEND = (1 << 18) - 1
TPIDS = (0x8100, 0x88A8)


def window(cfg):
    """Tunnel header window of the configuration (0 Dual, 1 Compact), transmit."""
    return 256 if cfg == 1 else 512


def g16(b, o):
    return int.from_bytes(b[o:o + 2], "big")


def p16(b, o, v):
    b[o:o + 2] = (v & 0xFFFF).to_bytes(2, "big")


class Desc:
    """Fields of a TX descriptor in the tunnel layout (host interface page)."""

    def __init__(self, raw16):
        b = bytes(raw16)
        f = b[10]
        self.ipcs = (f >> 1) & 1
        self.l4cs = (f >> 2) & 1
        self.tso = (f >> 3) & 1
        self.vlan = (f >> 4) & 1
        self.tun = (f >> 5) & 3
        self.hlen = 2 * b[11]
        m = int.from_bytes(b[12:14], "little")
        self.mss = m & 0x3FFF
        self.iipcs = (m >> 14) & 1
        self.il4cs = (m >> 15) & 1
        self.tci = int.from_bytes(b[14:16], "little")

    def any_req(self):
        return bool(self.ipcs or self.l4cs or self.iipcs or self.il4cs or self.tso)


def encode_desc(tun, ipcs=0, l4cs=0, iipcs=0, il4cs=0, tso=0, vlan=0, hlen=0, mss=0, tci=0):
    """The 16 descriptor bytes (address and length zero, eop clear) of a tunnel request."""
    b = bytearray(16)
    b[10] = (ipcs << 1) | (l4cs << 2) | (tso << 3) | (vlan << 4) | (tun << 5)
    b[11] = hlen // 2
    b[12:14] = ((mss & 0x3FFF) | (iipcs << 14) | (il4cs << 15)).to_bytes(2, "little")
    b[14:16] = tci.to_bytes(2, "little")
    return bytes(b)


def insert_vlan(frame, tci):
    return frame[:12] + bytes([0x81, 0x00]) + tci.to_bytes(2, "big") + frame[12:]


class Parse:
    """Outer and inner header positions of a tunneled frame as sent (after VLAN insertion).
    `err` names the first rule the outer headers, tunnel header or inner Ethernet header
    break (None: they parse); `in_err` the first inner L3/L4 rule broken (None: inner TCP or
    UDP over IPv4 or IPv6, usable for the inner L4 checksum); `iv4_err` the inner IPv4 rule
    broken (None: usable for the inner IPv4 header checksum). With `segment` the IP and UDP
    length fields are not read: every datagram ends with the frame (a segment of a large
    send, whose lengths the block rewrites)."""

    def __init__(self, d, tun, win, segment=False):
        self.err = self.in_err = self.iv4_err = "not parsed"
        self.ov6 = self.iv6 = False
        self.il4_tcp = False
        n = len(d)
        if tun not in (TUN_VXLAN, TUN_GENEVE):
            self.err = f"tunnel type {tun}"
            return
        if n < 14:
            self.err = "shorter than an Ethernet header"
            return
        o, tags = 12, 0
        et = g16(d, o)
        while et in TPIDS and tags < 2:
            tags += 1
            o += 4
            et = g16(d, o) if o + 2 <= n else 0
        self.otags = tags
        o += 2
        self.ol3 = o
        if et == 0x0800:
            if o + 20 > n or d[o] >> 4 != 4 or d[o] & 15 < 5:
                self.err = "outer IPv4 header"
                return
            hl = 4 * (d[o] & 15)
            if o + hl > win:
                self.err = "outer IPv4 header past the window"
                return
            self.oip_len = n - o if segment else g16(d, o + 2)
            if self.oip_len < hl:
                self.err = "outer IPv4 total length below the header"
                return
            fo = g16(d, o + 6)
            if fo & 0x2000 or fo & 0x1FFF:
                self.err = "outer IPv4 fragment"
                return
            if d[o + 9] != 17:
                self.err = "outer L4 not UDP"
                return
            self.ol4 = o + hl
        elif et == 0x86DD:
            if o + 40 > min(n, win) or d[o] >> 4 != 6:
                self.err = "outer IPv6 header"
                return
            self.ov6 = True
            self.oip_len = n - o if segment else 40 + g16(d, o + 4)
            nh, q = d[o + 6], o + 40
            for _ in range(4):
                if nh not in (0, 43, 44, 60):
                    break
                if nh == 44:
                    self.err = "outer IPv6 fragment header"
                    return
                if q + 8 > min(n, win):
                    self.err = "outer IPv6 extension header past the window"
                    return
                nh, q = d[q], q + 8 * (d[q + 1] + 1)
            if nh != 17:
                self.err = "outer L4 not UDP"
                return
            self.ol4 = q
        else:
            self.err = f"outer EtherType {et:04x}"
            return
        self.oend = o + self.oip_len
        if self.oend > n:
            self.err = "outer IP datagram longer than the frame"
            return
        if n > win and self.oend != n:
            self.err = "frame longer than the window does not end with the outer datagram"
            return
        if self.ol4 + 8 > win or self.ol4 + 8 > self.oend:
            self.err = "outer UDP header past the window or the datagram"
            return
        if not segment and g16(d, self.ol4 + 4) != self.oend - self.ol4:
            self.err = "outer UDP length disagrees with the IP length"
            return
        t = self.ol4 + 8
        if t + 8 > win or t + 8 > self.oend:
            self.err = "tunnel header past the window or the datagram"
            return
        if tun == TUN_VXLAN:
            if not d[t] & 0x08:
                self.err = "VXLAN I flag clear"
                return
            e = t + 8
        else:
            if d[t] >> 6 != 0:
                self.err = f"GENEVE version {d[t] >> 6}"
                return
            if g16(d, t + 2) != 0x6558:
                self.err = f"GENEVE Protocol Type {g16(d, t + 2):04x}"
                return
            e = t + 8 + 4 * (d[t] & 0x3F)
        self.eth = e
        if e + 14 > self.oend or e + 14 > win:
            self.err = "inner Ethernet header past the window or the datagram"
            return
        et = g16(d, e + 12)
        i = e + 14
        if et in TPIDS:
            if e + 18 > self.oend or e + 18 > win:
                self.err = "inner tag past the window or the datagram"
                return
            et = g16(d, e + 16)
            i = e + 18
        self.err = None
        self.il3 = i
        # Inner L3 and L4.
        if et == 0x0800:
            if i + 20 > win or i + 20 > self.oend or d[i] >> 4 != 4 or d[i] & 15 < 5:
                self.in_err = self.iv4_err = "inner IPv4 header"
                return
            hl = 4 * (d[i] & 15)
            if i + hl > win or i + hl > self.oend:
                self.in_err = self.iv4_err = "inner IPv4 header past the window"
                return
            self.iip_len = self.oend - i if segment else g16(d, i + 2)
            if self.iip_len < hl or i + self.iip_len != self.oend:
                self.in_err = self.iv4_err = "inner IPv4 length"
                return
            self.iv4_err = None
            fo = g16(d, i + 6)
            if fo & 0x2000 or fo & 0x1FFF:
                self.in_err = "inner IPv4 fragment"
                return
            proto = d[i + 9]
            self.il4 = i + hl
        elif et == 0x86DD:
            self.iv4_err = "inner L3 is IPv6"
            if i + 40 > win or i + 40 > self.oend or d[i] >> 4 != 6:
                self.in_err = "inner IPv6 header"
                return
            self.iv6 = True
            self.iip_len = self.oend - i if segment else 40 + g16(d, i + 4)
            if i + self.iip_len != self.oend:
                self.in_err = "inner IPv6 length"
                return
            proto = d[i + 6]
            self.il4 = i + 40
        else:
            self.in_err = self.iv4_err = f"inner EtherType {et:04x}"
            return
        if proto == 6:
            if self.il4 + 20 > win or self.il4 + 20 > self.oend or d[self.il4 + 12] >> 4 < 5:
                self.in_err = "inner TCP header"
                return
            self.il4_tcp = True
            self.itcp_end = self.il4 + 4 * (d[self.il4 + 12] >> 4)
        elif proto == 17:
            if self.il4 + 8 > win or self.il4 + 8 > self.oend:
                self.in_err = "inner UDP header"
                return
            if not segment and g16(d, self.il4 + 4) != self.oend - self.il4:
                self.in_err = "inner UDP length disagrees with the IP length"
                return
        else:
            self.in_err = f"inner L4 protocol {proto}"
            return
        self.in_err = None


def ip_hdr_csum(d, o):
    """Insert the IPv4 header checksum of the header at o."""
    hl = 4 * (d[o] & 15)
    p16(d, o + 10, 0)
    p16(d, o + 10, checksum(bytes(d[o:o + hl])))


def l4_csum(d, l3, v6, l4, end, udp):
    """Insert the TCP or UDP checksum of the L4 bytes [l4, end) over the pseudo-header of the
    IP header at l3 (IPv6: the header's own destination); a UDP result of 0000 is sent as
    FFFF."""
    co = l4 + (6 if udp else 16)
    p16(d, co, 0)
    n = end - l4
    if v6:
        ph = bytes(d[l3 + 8:l3 + 40]) + n.to_bytes(4, "big") + bytes([0, 0, 0, 17 if udp else 6])
    else:
        ph = bytes(d[l3 + 12:l3 + 20]) + bytes([0, 17 if udp else 6]) + n.to_bytes(2, "big")
    c = checksum(ph + bytes(d[l4:end]))
    if udp and c == 0:
        c = 0xFFFF
    p16(d, co, c)


def l4_ok(d, l3, v6, l4, end, udp):
    """True when the TCP or UDP checksum of [l4, end) verifies over the pseudo-header."""
    n = end - l4
    if v6:
        ph = bytes(d[l3 + 8:l3 + 40]) + n.to_bytes(4, "big") + bytes([0, 0, 0, 17 if udp else 6])
    else:
        ph = bytes(d[l3 + 12:l3 + 20]) + bytes([0, 17 if udp else 6]) + n.to_bytes(2, "big")
    return checksum(ph + bytes(d[l4:end])) == 0


def ip_ok(d, o):
    return checksum(bytes(d[o:o + 4 * (d[o] & 15)])) == 0


def packet_status(pkt, ds, win, max_frame=MAX_FRAME):
    """(status, reason) of a tunneled packet without TSO."""
    fr = insert_vlan(pkt, ds.tci) if ds.vlan else bytes(pkt)
    if len(fr) > max_frame:
        return TOO_LONG, "longer than the maximum frame"
    if ds.tun == 3:
        return MALFORMED, "tunnel type 3 is reserved"
    if not (ds.ipcs or ds.l4cs or ds.iipcs or ds.il4cs):
        return OK, "no request: sent as written"
    p = Parse(fr, ds.tun, win)
    if p.err:
        return MALFORMED, p.err
    if ds.ipcs and p.ov6:
        return MALFORMED, "outer IPv4 checksum asked over outer IPv6"
    if ds.iipcs and p.iv4_err:
        return MALFORMED, p.iv4_err
    if ds.il4cs and p.in_err:
        return MALFORMED, p.in_err
    if p.ov6 and (ds.iipcs or ds.il4cs) and not ds.l4cs:
        return MALFORMED, "inner request over outer IPv6 without the outer UDP checksum"
    return OK, "ok"


def packet_frame(pkt, ds, win):
    """The frame on the wire of a tunneled packet that packet_status passes."""
    d = bytearray(insert_vlan(pkt, ds.tci) if ds.vlan else pkt)
    if not (ds.ipcs or ds.l4cs or ds.iipcs or ds.il4cs):
        return bytes(d + bytes(max(0, 60 - len(d))))
    p = Parse(bytes(d), ds.tun, win)
    if ds.iipcs:
        ip_hdr_csum(d, p.il3)
    if ds.il4cs:
        l4_csum(d, p.il3, p.iv6, p.il4, p.oend, not p.il4_tcp)
    if ds.l4cs:
        l4_csum(d, p.ol3, p.ov6, p.ol4, p.oend, True)
    elif not p.ov6:
        p16(d, p.ol4 + 6, 0)
    if ds.ipcs:
        ip_hdr_csum(d, p.ol3)
    return bytes(d + bytes(max(0, 60 - len(d))))


def seg_lengths(d, p, k):
    """Rewrite the per-segment lengths and identifications of segment k in d (as sent)."""
    n = len(d)
    if p.ov6:
        p16(d, p.ol3 + 4, n - p.ol3 - 40)
    else:
        p16(d, p.ol3 + 2, n - p.ol3)
        p16(d, p.ol3 + 4, g16(d, p.ol3 + 4) + k)
    p16(d, p.ol4 + 4, n - p.ol4)
    if p.iv6:
        p16(d, p.il3 + 4, n - p.il3 - 40)
    else:
        p16(d, p.il3 + 2, n - p.il3)
        p16(d, p.il3 + 4, g16(d, p.il3 + 4) + k)


def tso_status(pkt, ds, win, max_frame=MAX_FRAME):
    """(status, reason) of a tunneled large send."""
    h, vl = ds.hlen, (4 if ds.vlan else 0)
    if ds.tun == 3:
        return packet_status(pkt, ds, win, max_frame)
    if ds.mss < MIN_MSS:
        return TSO_BAD, "MSS below 64"
    if h < MIN_HDR_TUN:
        return TSO_BAD, "header below 104 bytes"
    if h + vl > win:
        return TSO_BAD, "header past the tunnel window"
    if h + ds.mss + vl > max_frame:
        return TSO_BAD, "header and MSS over the maximum frame"
    if len(pkt) - h < 1:
        return TSO_BAD, "no payload"
    if len(pkt) > MAX_SEND:
        return TSO_BAD, "send too long"
    first = bytearray(insert_vlan(pkt[:h], ds.tci) if ds.vlan else pkt[:h])
    first += pkt[h:h + ds.mss]
    # The first segment is parsed like a packet, with its own lengths.
    p0 = Parse(bytes(first), ds.tun, win, segment=True)
    if p0.err:
        return TSO_BAD, p0.err
    seg_lengths(first, p0, 0)
    p = Parse(bytes(first), ds.tun, win)
    if p.err:
        return TSO_BAD, p.err
    if p.in_err:
        return TSO_BAD, p.in_err
    if not p.il4_tcp:
        return TSO_BAD, "inner L4 not TCP"
    if p.itcp_end != h + vl:
        return TSO_BAD, "inner TCP header does not end at the header length"
    if p.ov6 and not ds.l4cs:
        return TSO_BAD, "outer IPv6 without the outer UDP checksum"
    return OK, "ok"


def tso_segments(pkt, ds, win):
    """The frames on the wire of a tunneled large send that tso_status passes."""
    h, mss = ds.hlen, ds.mss
    tmpl = insert_vlan(pkt[:h], ds.tci) if ds.vlan else bytes(pkt[:h])
    pay = pkt[h:]
    nseg = (len(pay) + mss - 1) // mss
    p = Parse(bytes(tmpl + pay[:mss]), ds.tun, win, segment=True)
    out = []
    for k in range(nseg):
        d = bytearray(tmpl + pay[k * mss:(k + 1) * mss])
        seg_lengths(d, p, k)
        t = p.il4
        seq = (int.from_bytes(d[t + 4:t + 8], "big") + k * mss) & 0xFFFFFFFF
        d[t + 4:t + 8] = seq.to_bytes(4, "big")
        if k != nseg - 1:
            d[t + 13] &= 0xF6  # FIN and PSH on the last segment only
        if k != 0:
            d[t + 13] &= 0x7F  # CWR on the first segment only
        if not p.iv6:
            ip_hdr_csum(d, p.il3)
        l4_csum(d, p.il3, p.iv6, p.il4, len(d), False)
        if ds.l4cs:
            l4_csum(d, p.ol3, p.ov6, p.ol4, len(d), True)
        else:
            p16(d, p.ol4 + 6, 0)
        if not p.ov6:
            ip_hdr_csum(d, p.ol3)
        out.append(bytes(d))
    return out
