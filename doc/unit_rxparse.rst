Receive parser and checker (rxparse)
====================================

``ebt_rxparse`` (``rtl/rxparse``), one instance per Ethernet port, parses each received frame
while it streams, sends its header record to rxclass, passes the frame unchanged to rxbuf and
writes the frame's status (length, checksum verdicts, error flags) for the completion.

Files: ``ebt_rxparse.sv`` (input stage, FIFOs, flow control), ``ebt_rxparse_l3.sv`` (header
window, Ethernet, VLAN, fixed L3 fields), ``ebt_rxparse_l4.sv`` (IPv6 extension headers, L4
fields, parse result), ``ebt_rxparse_status.sv`` (data release, checksum masks, status),
``ebt_rxparse_csum.sv`` (the only connection to the checksum engine ``ebt_csum``),
``ebt_rxparse_pkg.sv`` (constants, internal records), ``ebt_rxparse_chk.sv``,
``ebt_rxparse_status_chk.sv`` and ``ebt_rxparse_bind.sv`` (assertions). File list ``rtl/rxparse/rxparse.f``; it needs
``rtl/csum/csum.f`` before it.

Ports
-----

Parameters ``Cfg`` (``ebt_cfg_t``) and ``Port`` (checked below ``Cfg.num_ports``).

- ``core_clk``, ``core_rst_n``.
- Frame in: ``port_rxparse_valid``, ``_ready``, ``_data``, ``_keep``, ``_last``, ``_err``.
- Header record: ``rxparse_rxclass_hdr_valid``, ``_ready``, ``rxparse_rxclass_hdr``
  (``ebt_rx_hdr_t``).
- Frame data: ``rxparse_rxbuf_valid``, ``_ready``, ``_data``, ``_keep``, ``_last``.
- Status: ``rxparse_rxbuf_status_valid``, ``_ready``, ``rxparse_rxbuf_status``
  (``ebt_rx_status_t``).

Microarchitecture
-----------------

::

  port -> s0 beat register -+-> data FIFO (32 beats, RAM) ------------------+
                            |                                               v
                            +-> beat store -> s1 window -> s2 Eth/VLAN       release (gated by
                                -> s3 L3 fields -> s4, s5 walk -> s6 L4      the parse result)
                                -> s7 result -+-> header FIFO (16, RAM) -> rxclass    |
                                              +-> result FIFO (16, RAM) --------------+
                                                                                      v
                               rxbuf <- data ------------------------- c1 beat, offset
                                                                        c2 byte masks
                               rxbuf <- status FIFO (16) <- c3 flags <- ebt_csum x 2

Header window. The first ``RX_HDR_BEATS`` beats (Dual 3 x 64 = 192 bytes, Compact 10 x 16 =
160 bytes; ``ebt_rxparse_pkg::hdr_beats``) of a frame, or all of a shorter frame, are
collected into a byte window; bytes past the frame end read zero. The window is complete at
beat ``RX_HDR_BEATS - 1`` or at the last beat, whichever comes first, so one-beat frames give
one window per cycle. Each beat of the window is written into its place of the beat store
(``RX_HDR_BEATS`` beats) as it passes s0, the completing beat included; s1 reads the window
from the store, with the beats after the completing one (a short frame) read as zero, and
keeps no copy of its own. The store holds the window for that cycle: the first beat that can
overwrite it is the next frame's beat 0, which is in s0 during the window's s1 cycle and is
written at the end of it. Every stage after s1 works on the window at explicit byte offsets:

- s2 (Ethernet): destination MAC bytes 0-5, source MAC 6-11, types at 12, 16 and 20. A type
  of 0x8100 or 0x88A8 at 12 is the outer tag (TCI bytes 14-15, reported); a second one at 16
  is the inner tag. The L3 header starts at 14, 18 or 22; the window is shifted so that L3
  byte 0 is window byte 0 (three-way multiplexer).
- s3 (L3): IPv4 when the type is 0x0800 and the version 4: IHL (byte 0), total length
  (2-3), MF and fragment offset (6-7), protocol (9), source (12-15), destination (16-19).
  IPv6 when the type is 0x86DD and the version 6: payload length (4-5), next header (6),
  source (8-23), destination (24-39). The candidate extension header words (next header,
  length, fragment word) at L3 offsets 40 + 8k are extracted here for every k that fits the
  window (17 on Dual, 13 on Compact), and so are the L4 fields at IHL x 4 (source and
  destination port, UDP checksum field; IHL 5 to 15). The L3 window is not kept after s3:
  the later stages need only these words.
- s4, s5 (extension headers): a walk of two headers per stage over the candidate words:
  hop-by-hop (0), routing (43) and destination options (60) advance by (length + 1) x 8
  bytes, the fragment header (44) by 8 bytes and sets the fragment flag. At most four
  extension headers are followed; a fifth, or one outside the window, leaves the L4 type
  unknown.
- s6 (L4): L4 offset IHL x 4 (IPv4) or 40 + 8 k after the walk (IPv6). IPv4 takes the
  fields extracted in s3; IPv6 takes the ports (bytes 0-3) from candidate word k, a
  multiplexer over the candidates. The UDP checksum field (bytes 6-7) matters only over
  IPv4 (a zero field there means "not computed"); over IPv6 it is not read. An L4 header
  whose first 8 bytes are not in the window is not recognised (below), so every recognised
  one starts at a candidate.
- s7 (result): header record and parse result, pushed in the same cycle into the header FIFO
  and the result FIFO (both RAM-based ``ebt_fifo``, so the result never becomes visible before
  the header record).

Checksums. A frame's beats leave the data FIFO only when its parse result is at the head of
the result FIFO, so every beat knows the byte ranges to check. Per beat (c1 -> c2) the byte
masks are built from the beat's frame offset with range compares per lane: IPv4 header
``[L3, L3 + IHL x 4)``; L4 ``[L4, L3 + IP length)`` plus the pseudo-header addresses
(IPv4 L3 + 12..19, IPv6 L3 + 8..39), which lie inside the frame. Two ``ebt_csum`` instances
(through ``ebt_rxparse_csum``) sum the masked bytes over the frame. Every range starts on an
even frame byte (L3 offsets 14/18/22, IHL x 4, multiples of 8), so the engine's lane pairing
is the checksum's word alignment and no byte swap is used. The constant part of the
pseudo-header (protocol + L4 length) is added after the engine with
``ebt_csum_pkg::ones_add16``. A checksum is good when the one's-complement sum over the
range, checksum field included, is FFFF; a checksum computing to 0000 (sent as 0000 in TCP
and as FFFF in UDP) gives FFFF too. Ethernet padding past the IP length is never summed.

Status flags
------------

- ``ip_good`` / ``ip_bad``: IPv4 with IHL >= 5 whose header lies in the frame.
- ``l4_good`` / ``l4_bad``: TCP or UDP over IPv4 or IPv6, not a fragment, lengths
  consistent; a UDP checksum field of zero over IPv4 is "not computed" (neither flag). UDP over
  IPv6 with a zero field is checked (and fails), as that value is not allowed there.
- ``fragment``: IPv4 MF or offset != 0, or an IPv6 fragment header. The first fragment
  (offset 0) still reports its L4 type and ports in the header record (rxclass hashes
  fragments over the addresses only); later fragments report ``L4_NONE``. No L4 check.
- ``runt``: fewer than 60 bytes. ``oversize``: more than ``Cfg.max_frame_bytes`` (1522).
  ``fcs_err``: ``port_rxparse_err`` on the last beat. ``vlan``: outer tag present.
- ``bad_len``: IPv4 IHL < 5, the IPv4 header longer than the frame, total length < IHL x 4,
  an IPv6 header cut by the frame end, an L4 header start past the IP length, a TCP length
  below 20 or a UDP length below 8, or the IP datagram (L3 offset + IP length) longer than
  the frame. No L4 verdict is given then.
- ``len`` saturates at 16383 (``FRM_LEN_W``).

Choices and limits
------------------

- The L4 type and ports are recognised only when the first 8 L4 bytes lie in the header
  window (192 / 160 bytes): IPv4 always (22 + 60 + 8 < 160); IPv6 with extension headers
  up to about 120 bytes in all. Beyond that the frame reports ``L4_NONE`` and no L4 verdict.
- A non-IP frame, or an Ethertype of IPv4/IPv6 with the wrong version nibble, is
  ``L3_NONE`` without a flag.
- Both TPIDs are accepted for either tag position.
- The header record of a frame is in the header FIFO before the frame's first data beat
  leaves, which is earlier than the interface requires (no later than beat
  ``RX_HDR_BEATS``).

Flow control and throughput
---------------------------

There are no internal stalls: s0..s7 and c1..c3 always advance. ``port_rxparse_ready`` is
computed from registered fill levels: room in the data FIFO for the beat in s0 plus one, and
room in the header and result FIFOs for every window accepted but not yet written (counter
``win_inflight``). A beat leaves to rxbuf only if the status FIFO has room for every frame
whose status is still being computed (``stat_inflight``). The header FIFO and result FIFO
(16 each) cover the 8 windows in flight plus the RAM FIFO's output latency; the data FIFO (32
beats) covers the wait of a frame's beats for its parse result (11 beats on Dual, about 20 on
Compact). Measured: 400 back-to-back 64-byte frames take 400 cycles on Dual (one frame per
cycle; the line delivers one per 5.9 cycles per port) and 1,600 on Compact (four beats each).

Latency
-------

- Header record in its FIFO 8 cycles after the beat that completes the window, readable 3
  cycles later (RAM FIFO).
- First data beat: 11 cycles after the window's last beat at the earliest.
- Status: csum latency (6 on Dual, 5 on Compact) plus c1, c2, c3 and the status FIFO: valid
  10 (Compact 9) cycles after the cycle the last data beat leaves; the test checks <= 16 on
  every frame.
- Last input beat to status (computed, idle unit, one-beat frame on Dual): about 21 cycles
  (acceptance, s0..s7, result FIFO, release, c1, c2, checksum engine, c3, status FIFO).

RAMs
----

Three ``ebt_fifo`` instances with ``RamBased`` (``ebt_ram_1r1w``): data 32 x 578 bits (Dual) /
32 x 146 (Compact); header records 16 x 410; parse results 16 x 107. Flops: the beat store
of the header window (192 bytes on Dual, 160 on Compact), the s2 copy of the L3 window, the
candidate words of s3 to s5 (17 x 32 bits on Dual, 13 x 32 on Compact, with the 48 bits of
IPv4 L4 fields), the L3 fields of s3 to s6, the status FIFO (16 entries) and the pending
FIFO (8 entries). The pending FIFO holds a frame from its last beat in c2 until its sums
arrive, ``csum_latency`` cycles later (6 on Dual, 5 on Compact), and the checksum engine
never stalls, so at one frame per cycle it holds at most ``csum_latency`` frames when the
next is pushed; its depth is that plus two, rounded up to a power of two (8), and an
assertion (``ebt_rxparse_status_chk``) checks that it never refuses a frame.

Assertions (``ebt_rxparse_chk``)
--------------------------------

Output valid/payload stable until accepted on the three outputs; keep lane 0 set on every
beat; the data, header and result FIFOs never see a refused push; a frame's first data beat
never leaves before its header record is available. ``ebt_rxparse_status_chk`` (bound to
``ebt_rxparse_status``): the pending FIFO never refuses a frame and never runs empty when
a frame's sums arrive.

Verification
------------

Tests ``dv/unit/rxparse`` (Dual) and ``dv/unit/rxparse_compact`` (``-GCfgSel=1``), testbench
``tb_rxparse`` with the frame builder and reference model ``rxparse_model_pkg`` (its own
one's-complement sum, parse rules written from this page and the interface specification):

- 41 directed frames: IPv4 TCP/UDP/other, odd payloads, options (IHL 7 and 15), single and
  double VLAN (both TPIDs), IPv6 TCP/UDP, four and five extension headers, IPv6 and IPv4
  first and later fragments, bad IPv4 header checksum, bad TCP and UDP checksums, UDP zero
  checksum over IPv4 and IPv6, checksums computing to 0000 (TCP) and FFFF (UDP, IPv6 TCP),
  padded frame, runts, FCS error, IP length past the frame and short, IHL 4, oversize, a
  1522-byte double-tagged frame, long IPv6 UDP, frames padded with non-zero bytes, an IPv6
  hop-by-hop header that pushes the L4 header past the header window.
- 1,500 random frames (seeded) with random input gaps and random back-pressure on all three
  outputs; every header record, data byte and status compared.
- 400 back-to-back 64-byte frames (IPv4 TCP/UDP, IPv6 UDP), outputs ready: throughput, header
  before data, status within 16 cycles of the last beat.
- 200 back-to-back 16-byte frames (runts of one beat, so one window per cycle on every
  configuration), outputs ready: every header record and status compared, one frame per
  cycle.

Seeds 1 to 4 pass on both configurations. Five hand-made one-line faults were each caught:
L4 checksum compare, second VLAN tag ignored, extension header length unit, runt bound, and
the L4 range end one byte long (caught only once the padding bytes were made non-zero, which
the builder now does at random and in four directed frames).

Not tested: reset in the middle of traffic, frames longer than 16383 bytes. Not synthesized
or timed yet: the deepest stages are expected to be the extension header walk (two steps of
a 17-way multiplexer and an add per stage) and the per-lane range compares of c1.

Oversize frames
---------------

A frame longer than the maximum frame is flagged oversize; the receive buffer delivers it
truncated to its reservation of a maximum frame, so rxparse reports its L4 checksum as not
checked (neither good nor bad). The IPv4 header check is reported as for any frame.

