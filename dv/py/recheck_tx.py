#!/usr/bin/env python3
"""Independent recheck of every frame captured on the TX ports by the top-level testbench.

Reads the capture file the testbench writes with +tx_capture=FILE (one frame per line:
"<port> <hex bytes>", no FCS) and checks each frame with scapy, independently of the
SystemVerilog reference model: frame at least 60 bytes, IPv4 header checksum, IPv4 total
length or IPv6 payload length against the bytes present (padding allowed only up to the
60-byte minimum), TCP and UDP checksums over the pseudo-header (UDP over IPv4 may carry zero,
"not computed"; UDP over IPv6 may not), so each segment of a large send is checked like any
frame. Prints 'N passed, N failed' and exits non-zero on any failure or an empty capture.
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


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("capture", help="capture file written by the testbench (+tx_capture=)")
    ap.add_argument("-v", "--verbose", action="store_true")
    args = ap.parse_args()
    passed = failed = 0
    with open(args.capture, encoding="ascii") as f:
        for n, line in enumerate(f, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            port, hx = line.split()
            errs = check_frame(bytes.fromhex(hx))
            if errs:
                failed += 1
                print(f"line {n} (port {port}, {len(hx) // 2} bytes): " + "; ".join(errs))
            else:
                passed += 1
                if args.verbose:
                    print(f"line {n} (port {port}): ok")
    print(f"{passed} passed, {failed} failed")
    if failed or passed == 0:
        sys.exit(1)


if __name__ == "__main__":
    main()
