#!/usr/bin/env python3
"""Generate the receive frame corpus of the top-level testbench with scapy.

Writes dv/tests/cases/rx_corpus.txt: '#' comment lines, then one frame per line as
"<name> <mac_error 0|1> <hex bytes, no FCS> <flags hex> <l3_type> <l4_type>", the last three
being the RX completion fields computed here independently of the SystemVerilog model (the
test checks the model against them). Fixed seed; rerun to regenerate:
    python3 dv/py/gen_corpus.py [-o dv/tests/cases/rx_corpus.txt]
Covers good TCP/UDP over IPv4 (with options) and IPv6 (with extension headers), single and
double VLAN tags, corrupted IPv4 header and L4 checksums, sums equal to FFFF, UDP checksum
zero, odd lengths, short (runt) and padded frames, IPv4 and IPv6 fragments, bad lengths,
oversize frames, MAC frame errors, non-IP frames, broadcast and filter-miss addresses, and
long frames that need several receive buffers.
"""
import argparse
import random

from scapy.all import (Ether, Dot1Q, Dot1AD, IP, IPv6, TCP, UDP, ARP, Raw, IPOption_NOP,
                       IPOption_EOL, IPv6ExtHdrHopByHop, IPv6ExtHdrDestOpt, IPv6ExtHdrRouting,
                       IPv6ExtHdrFragment, checksum, raw)
from scapy.layers.inet import in4_chksum
from scapy.layers.inet6 import in6_chksum

SEED = 20261218
UNICAST = "02:00:00:00:00:01"     # the test function's filter entry
MISS = "02:00:00:00:00:99"        # not in the filter: goes to the PF's default queue
BCAST = "ff:ff:ff:ff:ff:ff"
SRC = "02:00:00:00:20:01"


def payload(rng, n):
    return Raw(bytes(rng.randrange(256) for _ in range(n)))


def l3(rng, v6, opts=0, ext=None):
    if v6:
        base = IPv6(src=f"2001:db8::{rng.randrange(1, 0xffff):x}",
                    dst=f"2001:db8:1::{rng.randrange(1, 0xffff):x}")
        for e in (ext or []):
            base = base / e
        return base
    ip = IP(src=f"10.{rng.randrange(256)}.{rng.randrange(256)}.{rng.randrange(1, 255)}",
            dst=f"10.1.{rng.randrange(256)}.{rng.randrange(1, 255)}", id=rng.randrange(65536))
    if opts:
        ip.options = [IPOption_NOP()] * (4 * opts - 1) + [IPOption_EOL()]
    return ip


def l4(rng, udp):
    if udp:
        return UDP(sport=rng.randrange(1024, 65536), dport=rng.randrange(1, 65536))
    return TCP(sport=rng.randrange(1024, 65536), dport=rng.randrange(1, 65536),
               seq=rng.randrange(1 << 32), flags="PA")


def eth(dst=UNICAST, tags=0, rng=None):
    e = Ether(dst=dst, src=SRC)
    if tags == 1:
        return e / Dot1Q(vlan=rng.randrange(1, 4095), prio=rng.randrange(8))
    if tags == 2:
        return e / Dot1AD(vlan=rng.randrange(1, 4095)) / Dot1Q(vlan=rng.randrange(1, 4095))
    return e


def sum_ffff(rng, v6, udp):
    """A frame whose L4 checksum computes to zero: sent as FFFF for UDP, 0000 for TCP."""
    for _ in range(1000):
        p = eth(rng=rng) / l3(rng, v6) / l4(rng, udp) / payload(rng, 30 + 2 * rng.randrange(8))
        b = bytearray(raw(p))
        off = 14 + (40 if v6 else 20)
        # Zero checksum field and last payload word, then choose the last word so that the
        # one's-complement sum is FFFF.
        co = off + (6 if udp else 16)
        b[co:co + 2] = b"\x00\x00"
        b[-2:] = b"\x00\x00"
        q = Ether(bytes(b))
        ip = q[IPv6] if v6 else q[IP]
        l4b = bytes(b[off:])
        s = (in6_chksum if v6 else in4_chksum)(17 if udp else 6, ip, l4b)
        # s = ~sum; putting s into the last word makes the sum FFFF, so the checksum is 0.
        b[-2:] = s.to_bytes(2, "big")
        b[co:co + 2] = (b"\xff\xff" if udp else b"\x00\x00")
        q = Ether(bytes(b))
        ip = q[IPv6] if v6 else q[IP]
        if (in6_chksum if v6 else in4_chksum)(17 if udp else 6, ip, bytes(b[off:])) == 0:
            return bytes(b)
    raise RuntimeError("no sum-FFFF frame found")


def build(rng):
    out = []

    def add(name, frame, err=0):
        out.append((name, err, bytes(frame)))

    # Good frames over every L3/L4 combination, with options, extension headers and tags.
    for v6 in (0, 1):
        for udp in (0, 1):
            for tags in (0, 1, 2):
                for n in (0, 1, 17, 64, 301):
                    p = eth(tags=tags, rng=rng) / l3(rng, v6) / l4(rng, udp) / payload(rng, n)
                    nm = f"good_{'v6' if v6 else 'v4'}_{'udp' if udp else 'tcp'}_t{tags}_p{n}"
                    add(nm, raw(p))
    for opts in (1, 3, 10):
        for udp in (0, 1):
            p = eth() / l3(rng, 0, opts=opts) / l4(rng, udp) / payload(rng, 40 + opts)
            add(f"good_v4opt{opts}_{'udp' if udp else 'tcp'}", raw(p))
    exts = {
        "hbh": [IPv6ExtHdrHopByHop()],
        "hbh_dst": [IPv6ExtHdrHopByHop(), IPv6ExtHdrDestOpt()],
        "rt": [IPv6ExtHdrRouting()],
        "hbh_rt_dst": [IPv6ExtHdrHopByHop(), IPv6ExtHdrRouting(), IPv6ExtHdrDestOpt()],
    }
    for nm, ext in exts.items():
        for udp in (0, 1):
            p = eth() / l3(rng, 1, ext=ext) / l4(rng, udp) / payload(rng, 33)
            add(f"good_v6{nm}_{'udp' if udp else 'tcp'}", raw(p))
    # Odd lengths.
    for n in (3, 99, 555, 1001):
        for v6 in (0, 1):
            p = eth() / l3(rng, v6) / l4(rng, 1) / payload(rng, n)
            add(f"odd_{'v6' if v6 else 'v4'}_p{n}", raw(p))
    # Sum equal to FFFF.
    for v6 in (0, 1):
        for udp in (0, 1):
            nm = f"sum_ffff_{'v6' if v6 else 'v4'}_{'udp' if udp else 'tcp'}"
            add(nm, sum_ffff(rng, v6, udp))
    # UDP checksum zero over IPv4 (not computed: not checked).
    p = eth() / l3(rng, 0) / UDP(sport=7, dport=9, chksum=0) / payload(rng, 20)
    add("udp_csum_zero_v4", raw(p))
    p = eth() / l3(rng, 1) / UDP(sport=7, dport=9, chksum=0) / payload(rng, 20)
    add("udp_csum_zero_v6", raw(p))
    # Corrupted checksums.
    for udp in (0, 1):
        p = eth() / l3(rng, 0) / l4(rng, udp) / payload(rng, 50)
        b = bytearray(raw(p))
        b[24] ^= 0x5A                      # IPv4 header checksum
        add(f"bad_ipcsum_{'udp' if udp else 'tcp'}", b)
        b = bytearray(raw(p))
        b[34 + (6 if udp else 16)] ^= 0x01  # L4 checksum
        add(f"bad_l4csum_v4_{'udp' if udp else 'tcp'}", b)
        p = eth() / l3(rng, 1) / l4(rng, udp) / payload(rng, 50)
        b = bytearray(raw(p))
        b[-1] ^= 0x80                      # payload byte: L4 sum wrong
        add(f"bad_l4csum_v6_{'udp' if udp else 'tcp'}", b)
        p = eth(tags=1, rng=rng) / l3(rng, 0) / l4(rng, udp) / payload(rng, 50)
        b = bytearray(raw(p))
        b[28] ^= 0xFF
        add(f"bad_ipcsum_vlan_{'udp' if udp else 'tcp'}", b)
    # Short frames: runts (no padding) and padded minimum frames.
    p = eth() / l3(rng, 0) / UDP(sport=1, dport=2) / payload(rng, 2)
    add("runt_v4_udp_44", raw(p))
    p = eth() / l3(rng, 0) / TCP(sport=1, dport=2)
    add("runt_v4_tcp_54", raw(p))
    p = eth() / l3(rng, 0) / UDP(sport=1, dport=2) / payload(rng, 4)
    add("padded_v4_udp_60", raw(p) + bytes(60 - len(raw(p))))
    add("runt_l2_only_20", raw(Ether(dst=UNICAST, src=SRC, type=0x88B5) / payload(rng, 6)))
    # Fragments.
    p = (eth() / IP(src="10.0.0.1", dst="10.0.0.2", flags="MF", frag=0)
         / UDP(sport=5, dport=6) / payload(rng, 64))
    add("frag_v4_first", raw(p))
    p = eth() / IP(src="10.0.0.1", dst="10.0.0.2", frag=24, proto=17) / payload(rng, 64)
    add("frag_v4_last", raw(p))
    p = (eth() / IP(src="10.0.0.1", dst="10.0.0.2", flags="MF", frag=8, proto=6)
         / payload(rng, 80))
    add("frag_v4_middle", raw(p))
    p = (eth() / l3(rng, 1) / IPv6ExtHdrFragment(m=1, offset=0) / UDP(sport=5, dport=6)
         / payload(rng, 64))
    add("frag_v6_first", raw(p))
    p = eth() / l3(rng, 1) / IPv6ExtHdrFragment(m=0, offset=100, nh=17) / payload(rng, 64)
    add("frag_v6_last", raw(p))
    # Bad lengths.
    p = eth() / l3(rng, 0) / l4(rng, 1) / payload(rng, 40)
    b = bytearray(raw(p))
    il = int.from_bytes(b[16:18], "big") + 20
    b[16:18] = il.to_bytes(2, "big")
    b[24:26] = b"\x00\x00"
    b[24:26] = checksum(bytes(b[14:34])).to_bytes(2, "big")
    add("badlen_v4_long", b)
    b = bytearray(raw(p))
    b[16:18] = (12).to_bytes(2, "big")
    b[24:26] = b"\x00\x00"
    b[24:26] = checksum(bytes(b[14:34])).to_bytes(2, "big")
    add("badlen_v4_below_ihl", b)
    p = eth() / l3(rng, 1) / l4(rng, 0) / payload(rng, 40)
    b = bytearray(raw(p))
    b[18:20] = (int.from_bytes(b[18:20], "big") + 64).to_bytes(2, "big")
    add("badlen_v6_long", b)
    # Oversize (longer than 1522 bytes) and maximum sizes.
    p = eth() / l3(rng, 0) / l4(rng, 1) / payload(rng, 1600)
    add("oversize_v4_udp", raw(p))
    p = eth() / l3(rng, 0) / l4(rng, 0) / payload(rng, 1460)
    add("max_v4_tcp_1514", raw(p))
    p = eth(tags=2, rng=rng) / l3(rng, 0) / l4(rng, 1) / payload(rng, 1472)
    add("max_v4_udp_qinq_1522", raw(p))
    # Long frames over several 256-byte buffers.
    for n in (200, 700, 1200):
        p = eth() / l3(rng, 1) / l4(rng, 0) / payload(rng, n)
        add(f"multi_v6_tcp_p{n}", raw(p))
    # MAC frame errors (tuser with tlast).
    p = eth() / l3(rng, 0) / l4(rng, 0) / payload(rng, 100)
    add("fcs_err_v4_tcp", raw(p), err=1)
    p = eth() / l3(rng, 1) / l4(rng, 1) / payload(rng, 9)
    add("fcs_err_v6_udp", raw(p), err=1)
    # Non-IP, broadcast and filter misses.
    add("arp_bcast", raw(Ether(dst=BCAST, src=SRC) / ARP(psrc="10.0.0.1", pdst="10.0.0.2")))
    p = Ether(dst=BCAST, src=SRC) / l3(rng, 0) / l4(rng, 1) / payload(rng, 30)
    add("bcast_v4_udp", raw(p))
    p = Ether(dst=MISS, src=SRC) / l3(rng, 0) / l4(rng, 0) / payload(rng, 30)
    add("miss_v4_tcp", raw(p))
    p = Ether(dst=MISS, src=SRC) / l3(rng, 1) / l4(rng, 1) / payload(rng, 31)
    add("miss_v6_udp", raw(p))
    p = Ether(dst=UNICAST, src=SRC, type=0x88B5) / payload(rng, 80)
    add("unicast_non_ip", raw(p))
    # Random good traffic for RSS spread.
    for i in range(48):
        v6 = rng.randrange(2)
        udp = rng.randrange(2)
        p = (eth(tags=rng.choice((0, 0, 1)), rng=rng) / l3(rng, v6) / l4(rng, udp)
             / payload(rng, rng.randrange(0, 400)))
        add(f"rss_{i}", raw(p))
    return out


def expect(frame, err):
    """Receive flags, L3 and L4 type as the host programming model defines them, computed
    here independently of the SystemVerilog model (bit numbers of the RX completion flags)."""
    fl = 0
    n = len(frame)
    if err:
        fl |= 1 << 6
    if n < 60:
        fl |= 1 << 5
    if n > 1522:
        fl |= 1 << 8
    off = 12
    et = int.from_bytes(frame[off:off + 2], "big")
    tags = 0
    while et in (0x8100, 0x88A8) and tags < 2:
        tags += 1
        off += 4
        et = int.from_bytes(frame[off:off + 2], "big")
    if tags:
        fl |= 1 << 10
    l3o = off + 2
    l3t = l4t = 0
    if et == 0x0800 and n >= l3o + 20 and frame[l3o] >> 4 == 4:
        l3t = 1
        ihl = 4 * (frame[l3o] & 15)
        tl = int.from_bytes(frame[l3o + 2:l3o + 4], "big")
        proto = frame[l3o + 9]
        fo = int.from_bytes(frame[l3o + 6:l3o + 8], "big")
        frag = bool(fo & 0x2000) or (fo & 0x1FFF) != 0
        first = (fo & 0x1FFF) == 0
        badlen = l3o + ihl > n or tl < ihl or l3o + tl > n
        if l3o + ihl <= n:
            fl |= 1 if checksum(frame[l3o:l3o + ihl]) == 0 else 2
        l4o = l3o + ihl
        l4len = tl - ihl
        ipobj = IP(frame[l3o:])
    elif et == 0x86DD and n >= l3o + 40 and frame[l3o] >> 4 == 6:
        l3t = 2
        tl = 40 + int.from_bytes(frame[l3o + 4:l3o + 6], "big")
        badlen = l3o + tl > n
        nh = frame[l3o + 6]
        o = l3o + 40
        frag = False
        first = True
        for _ in range(4):
            if nh not in (0, 43, 44, 60):
                break
            if nh == 44:
                frag = True
                first = (int.from_bytes(frame[o + 2:o + 4], "big") >> 3) == 0
                nh, o = frame[o], o + 8
            else:
                nh, o = frame[o], o + 8 * (frame[o + 1] + 1)
        proto = nh
        l4o = o
        l4len = tl - (o - l3o)
        ipobj = IPv6(frame[l3o:])
    else:
        return fl, 0, 0
    if frag:
        fl |= 1 << 4
    if badlen:
        fl |= 1 << 7
    if first and proto in (6, 17) and l4o + (20 if proto == 6 else 8) <= n:
        l4t = 1 if proto == 6 else 2
        # An oversize frame is delivered truncated: L4 checksum neither good nor bad.
        if not frag and not badlen and n <= 1522:
            l4b = frame[l4o:l4o + l4len]
            if proto == 17 and l3t == 1 and l4b[6:8] == b"\x00\x00":
                pass
            else:
                c = (in4_chksum if l3t == 1 else in6_chksum)(proto, ipobj, l4b)
                fl |= (1 << 2) if c == 0 else (1 << 3)
    return fl, l3t, l4t


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("-o", "--out", default="dv/tests/cases/rx_corpus.txt")
    args = ap.parse_args()
    rng = random.Random(SEED)
    frames = build(rng)
    with open(args.out, "w", encoding="ascii") as f:
        f.write("# Generated by dv/py/gen_corpus.py (scapy, seed %d); do not edit.\n" % SEED)
        f.write("# Format: <name> <mac_error 0|1> <frame bytes in hex, no FCS> <expected RX\n")
        f.write("# completion flags in hex> <expected l3_type> <expected l4_type>\n")
        for name, err, b in frames:
            fl, l3t, l4t = expect(b, err)
            f.write(f"{name} {err} {b.hex()} {fl:04x} {l3t} {l4t}\n")
    print(f"{len(frames)} frames written to {args.out}")


if __name__ == "__main__":
    main()
