#!/usr/bin/env python3
"""Independent recheck of every frame captured on the TX ports by the top-level testbench.

Reads the capture file the testbench writes with +tx_capture=FILE (one frame per line:
"<port> <hex bytes>", no FCS) and checks each frame with scapy, independently of the
SystemVerilog reference model: frame at least 60 bytes, IPv4 header checksum, IPv4 total
length or IPv6 payload length against the bytes present (padding allowed only up to the
60-byte minimum), TCP and UDP checksums over the pseudo-header (UDP over IPv4 may carry zero,
"not computed"; UDP over IPv6 may not), so each segment of a large send is checked like any
frame.

With --sends FILE (the testbench's +tx_sends=FILE: every large send posted, with its packet
as in host memory, MSS, header length, VLAN insertion and what the wire must show), the
captured frames of each send (found by its flow: IP addresses and TCP ports) are grouped and
checked against the send itself, again without the SystemVerilog model: segment count, each
segment's payload at most the MSS and all but the last exactly the MSS, the header equal to
the template but for the rewritten fields, IP length from the segment, IPv4 identification
+ k, consecutive sequence numbers, FIN and PSH on the last segment only, CWR on the first
only, the inserted tag, and the reassembled payload equal to the send's. A send refused must
show no frame; a send failed at segment k exactly its first k segments.

Prints 'N passed, N failed' and exits non-zero on any failure or an empty capture.
"""
import argparse
import sys

from scapy.all import Ether, IP, IPv6, TCP, UDP, Dot1Q, Dot1AD, checksum, raw
from scapy.layers.inet6 import in6_chksum
from scapy.layers.inet import in4_chksum

MIN_FRAME = 60


def l3_offset(frame):
    """Offset of the IP header after up to two VLAN tags, and the ethertype."""
    off = 12
    etype = int.from_bytes(frame[off:off + 2], "big")
    tags = 0
    while etype in (0x8100, 0x88A8) and tags < 2:
        off += 4
        tags += 1
        etype = int.from_bytes(frame[off:off + 2], "big")
    return off + 2, etype


def check_frame(frame):
    """Return a list of error strings (empty: the frame passes)."""
    errs = []
    if len(frame) < MIN_FRAME:
        errs.append(f"frame of {len(frame)} bytes is shorter than {MIN_FRAME}")
    if len(frame) < 14:
        return errs
    l3, etype = l3_offset(frame)
    pkt = Ether(frame)
    if etype == 0x0800:
        ip = pkt[IP]
        ihl = ip.ihl * 4
        hdr = frame[l3:l3 + ihl]
        if checksum(hdr) != 0:
            errs.append(f"IPv4 header checksum {ip.chksum:04x} wrong")
        end = l3 + ip.len
        if end > len(frame):
            errs.append(f"IPv4 total length {ip.len} exceeds the {len(frame) - l3} bytes present")
        elif end < len(frame) and len(frame) > MIN_FRAME:
            errs.append(f"{len(frame) - end} bytes after the IPv4 packet in a frame over 60 bytes")
        if ip.flags.MF or ip.frag:
            return errs
        l4 = frame[l3 + ihl:end]
        if ip.proto in (6, 17) and len(l4) >= (20 if ip.proto == 6 else 8):
            if ip.proto == 17 and int.from_bytes(l4[6:8], "big") == 0:
                return errs
            if in4_chksum(ip.proto, ip, l4) != 0:
                errs.append(f"{'TCP' if ip.proto == 6 else 'UDP'} checksum wrong over IPv4")
            if ip.proto == 17 and int.from_bytes(l4[4:6], "big") != len(l4):
                errs.append("UDP length disagrees with the IP length")
    elif etype == 0x86DD:
        ip6 = pkt[IPv6]
        end = l3 + 40 + ip6.plen
        if end > len(frame):
            errs.append(f"IPv6 payload length {ip6.plen} exceeds the bytes present")
        elif end < len(frame) and len(frame) > MIN_FRAME:
            errs.append(f"{len(frame) - end} bytes after the IPv6 packet in a frame over 60 bytes")
        # Walk the extension headers to the upper layer.
        nh = ip6.nh
        off = l3 + 40
        frag = False
        for _ in range(4):
            if nh not in (0, 43, 44, 60):
                break
            if nh == 44:
                frag = True
                nh, off = frame[off], off + 8
            else:
                nh, off = frame[off], off + 8 * (frame[off + 1] + 1)
        if frag:
            return errs
        l4 = frame[off:end]
        if nh in (6, 17) and len(l4) >= (20 if nh == 6 else 8):
            if in6_chksum(nh, ip6, l4) != 0:
                errs.append(f"{'TCP' if nh == 6 else 'UDP'} checksum wrong over IPv6")
            if nh == 17 and int.from_bytes(l4[6:8], "big") == 0:
                errs.append("UDP checksum zero over IPv6")
    return errs


def headers(frame):
    """(l3 offset, l4 offset, is IPv6, flow key) of an IPv4/IPv6 TCP frame, else None."""
    if len(frame) < 14:
        return None
    l3, etype = l3_offset(frame)
    if etype == 0x0800 and len(frame) >= l3 + 20:
        l4 = l3 + 4 * (frame[l3] & 0x0F)
        if frame[l3 + 9] != 6 or len(frame) < l4 + 20:
            return None
        return l3, l4, False, (frame[l3 + 12:l3 + 20], frame[l4:l4 + 4])
    if etype == 0x86DD and len(frame) >= l3 + 40:
        nh, off = frame[l3 + 6], l3 + 40
        for _ in range(4):
            if nh not in (0, 43, 44, 60) or len(frame) < off + 8:
                break
            if nh == 44:
                nh, off = frame[off], off + 8
            else:
                nh, off = frame[off], off + 8 * (frame[off + 1] + 1)
        if nh != 6 or len(frame) < off + 20:
            return None
        return l3, off, True, (frame[l3 + 8:l3 + 40], frame[off:off + 4])
    return None


class Send:
    """One large send of the sends file and the segments seen of it."""

    def __init__(self, fields):
        (self.id, self.port, self.queue, self.mss, self.hdr_len, self.vlan_ins) = (
            int(x) for x in fields[1:7])
        self.tci = int(fields[7], 16)
        self.expect = fields[8]
        self.pkt = bytes.fromhex(fields[9])
        self.segs = []
        h = headers(self.pkt)
        self.key = None if h is None else (h[3], self.port)
        if h is not None:
            self.l3, self.l4, self.v6 = h[0], h[1], h[2]

    def check(self):
        """Error strings of this send's segments against the send."""
        errs = []
        payload = self.pkt[self.hdr_len:]
        nseg = (len(payload) + self.mss - 1) // self.mss
        if self.expect == "all":
            want = nseg
        elif self.expect == "none":
            want = 0
        else:
            want = int(self.expect.split(":")[1])
        if len(self.segs) != want:
            errs.append(f"{len(self.segs)} segments on the wire, expected {want} "
                        f"({self.expect}, {nseg} for the whole send)")
        if want == 0:
            return errs  # a refused send: its header need not be consistent
        if self.hdr_len < self.l4 + 20 or self.mss == 0:
            return errs + [f"header length {self.hdr_len} ends before the TCP header"]
        tmpl = self.pkt[:self.hdr_len]
        l3, l4 = self.l3, self.l4
        ins = 4 if self.vlan_ins else 0
        seq0 = int.from_bytes(tmpl[l4 + 4:l4 + 8], "big")
        id0 = int.from_bytes(tmpl[l3 + 4:l3 + 6], "big")
        flags0 = tmpl[l4 + 13]
        data = b""
        for k, fr in enumerate(self.segs):
            pre = f"segment {k}: "
            if self.vlan_ins:
                tag = fr[12:16]
                if tag != bytes([0x81, 0x00]) + self.tci.to_bytes(2, "big"):
                    errs.append(pre + f"inserted tag {tag.hex()}")
                fr = fr[:12] + fr[16:]
            if self.v6:
                end = l3 + 40 + int.from_bytes(fr[l3 + 4:l3 + 6], "big")
            else:
                end = l3 + int.from_bytes(fr[l3 + 2:l3 + 4], "big")
            if end > len(fr) or end < self.hdr_len:
                errs.append(pre + f"IP length gives {end} bytes of {len(fr)}")
                continue
            seg = fr[self.hdr_len:end]
            last = (k == nseg - 1)
            if len(seg) > self.mss or (not last and len(seg) != self.mss) or not seg:
                errs.append(pre + f"{len(seg)} payload bytes at MSS {self.mss}")
            if len(fr) + ins > 60 and end != len(fr):
                errs.append(pre + f"{len(fr) - end} bytes after the IP packet")
            if fr[end:] != bytes(len(fr) - end):
                errs.append(pre + "padding not zero")
            hdr = fr[:self.hdr_len]
            # Fields rewritten per segment; everything else is the template's.
            skip = {l4 + 4, l4 + 5, l4 + 6, l4 + 7, l4 + 13, l4 + 16, l4 + 17}
            skip |= {l3 + 4, l3 + 5} if self.v6 else {l3 + 2, l3 + 3, l3 + 4, l3 + 5,
                                                       l3 + 10, l3 + 11}
            diff = [i for i in range(self.hdr_len) if i not in skip and hdr[i] != tmpl[i]]
            if diff:
                errs.append(pre + f"header differs from the template at bytes {diff[:8]}")
            if not self.v6:
                ident = int.from_bytes(hdr[l3 + 4:l3 + 6], "big")
                if ident != (id0 + k) & 0xFFFF:
                    errs.append(pre + f"identification {ident:04x}, expected "
                                f"{(id0 + k) & 0xFFFF:04x}")
            seq = int.from_bytes(hdr[l4 + 4:l4 + 8], "big")
            if seq != (seq0 + len(data)) & 0xFFFFFFFF:
                errs.append(pre + f"sequence {seq:08x}, expected "
                            f"{(seq0 + len(data)) & 0xFFFFFFFF:08x}")
            want_flags = flags0
            if not last:
                want_flags &= ~0x09 & 0xFF  # FIN and PSH on the last segment only
            if k != 0:
                want_flags &= ~0x80 & 0xFF  # CWR on the first segment only
            if hdr[l4 + 13] != want_flags:
                errs.append(pre + f"TCP flags {hdr[l4 + 13]:02x}, expected {want_flags:02x}")
            data += seg
        if self.expect == "all" and data != payload:
            errs.append(f"reassembled payload ({len(data)} bytes) differs from the send's "
                        f"({len(payload)} bytes)")
        elif data != payload[:len(data)]:
            errs.append("segments' payload differs from the start of the send's")
        return errs


def read_sends(path):
    """Sends of the sends file, by flow key, with later 'expect' lines applied."""
    sends, by_id = {}, {}
    with open(path, encoding="ascii") as f:
        for line in f:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "send":
                s = Send(fields)
                by_id[s.id] = s
                if s.key is None:
                    continue  # not TCP over IP: refused, and no frame can carry its flow
                if s.key in sends:
                    sys.exit(f"sends file: sends {sends[s.key].id} and {s.id} share a flow")
                sends[s.key] = s
            elif fields[0] == "expect":
                by_id[int(fields[1])].expect = fields[2]
            else:
                sys.exit(f"sends file: unknown line '{line.strip()}'")
    return sends, by_id


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("capture", help="capture file written by the testbench (+tx_capture=)")
    ap.add_argument("--sends", help="large sends written by the testbench (+tx_sends=)")
    ap.add_argument("--model", action="store_true",
                    help="the capture is the model's (+tx_model_capture=): a send failed by a "
                    "read error the test planted after posting it shows every segment")
    ap.add_argument("-v", "--verbose", action="store_true")
    args = ap.parse_args()
    sends, by_id = read_sends(args.sends) if args.sends else ({}, {})
    if args.model:
        for s in by_id.values():
            if s.expect.startswith("prefix:"):
                s.expect = "all"
    passed = failed = 0
    with open(args.capture, encoding="ascii") as f:
        for n, line in enumerate(f, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            port, hx = line.split()
            frame = bytes.fromhex(hx)
            errs = check_frame(frame)
            h = headers(frame)
            if h is not None and (h[3], int(port)) in sends:
                sends[(h[3], int(port))].segs.append(frame)
            if errs:
                failed += 1
                print(f"line {n} (port {port}, {len(hx) // 2} bytes): " + "; ".join(errs))
            else:
                passed += 1
                if args.verbose:
                    print(f"line {n} (port {port}): ok")
    print(f"{passed} passed, {failed} failed")
    if by_id:
        s_ok = s_bad = 0
        for s in sorted(by_id.values(), key=lambda x: x.id):
            errs = s.check() if s.key is not None else (
                [] if s.expect == "none" else ["not TCP over IP but expected on the wire"])
            if errs:
                s_bad += 1
                print(f"send {s.id} (queue {s.queue}, MSS {s.mss}): " + "; ".join(errs[:6]))
            else:
                s_ok += 1
                if args.verbose:
                    print(f"send {s.id}: {len(s.segs)} segments ok ({s.expect})")
        print(f"large sends: {s_ok} passed, {s_bad} failed")
        failed += s_bad
    if failed or passed + len(by_id) == 0:
        sys.exit(1)


if __name__ == "__main__":
    main()
