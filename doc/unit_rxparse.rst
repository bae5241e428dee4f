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
``ebt_rxparse_status_chk.sv`` and ``ebt_rxparse_bind.sv`` (assertions). File list
``rtl/rxparse/rxparse.f``; it needs ``rtl/csum/csum.f`` before it.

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
  window (17 on Dual, 13 on Compact), each with a flag that its bytes 6-7 are zero (the UDP
  checksum field if the L4 header starts there), and so are the L4 fields at IHL x 4
  (source and destination port, UDP checksum field; IHL 5 to 15). The L3 window is not kept
  after s3: the later stages need only these words.
- s4, s5 (extension headers): a walk of two headers per stage over the candidate words:
  hop-by-hop (0), routing (43) and destination options (60) advance by (length + 1) x 8
  bytes, the fragment header (44) by 8 bytes and sets the fragment flag; a routing header
  whose segments left (byte 3 of its word) is not zero sets a flag (no L4 check, below). At
  most four extension headers are followed; a fifth, or one outside the window, leaves the
  L4 type unknown.
- s6 (L4): L4 offset IHL x 4 (IPv4) or 40 + 8 k after the walk (IPv6). IPv4 takes the
  fields extracted in s3; IPv6 takes the ports (bytes 0-3) from candidate word k and the
  zero flag of its bytes 6-7, a multiplexer over the candidates. Of the UDP checksum field
  (bytes 6-7) only whether it is zero matters: over IPv4 a zero field means "not computed",
  over IPv6 it is not allowed (status flags, below). An L4 header whose first 8 bytes are not
  in the window is not recognised (below), so every recognised one starts at a candidate.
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
  IPv6 with a zero field is checked and fails (``l4_bad``) whatever the sum, as that value is
  not allowed there (RFC 8200, "Internet Protocol, Version 6 (IPv6) Specification", section
  8.1): the sum alone cannot tell it, since a datagram whose checksum computes to zero is sent
  with FFFF and 0000 and FFFF are the same one's-complement zero. IPv6 with a routing header
  whose segments left is not zero: neither flag (below, "Routing headers").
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
- Routing headers. The pseudo-header of an upper-layer checksum over IPv6 carries the final
  destination (RFC 8200, section 8.1); at the recipient that is the IPv6 header's
  destination, which the parser sums. A frame at its final destination has segments left
  0 (a routing header with segments left 0 is ignored, section 4.4 of the same RFC): checked
  as any frame. With segments left not zero the frame has not reached its final destination
  (a node on the route, or a Mobile IPv6 node that swaps in its home address from a type 2
  header, RFC 6275, "Mobility Support in IPv6", section 6.4): its checksum covers an
  address that is not in the header's destination field, so the verdict over that field
  would be wrong; no L4 verdict is given (neither flag), whatever the routing type, and the
  host checks it once it has processed the routing header. The L4 type and ports are still
  reported.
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
cycle; the line delivers one per 3.36 cycles per port, one 128-byte frame per 5.9) and 1,600
on Compact (four beats each). The parser takes a new frame's first beat in the cycle after
the previous frame's last, so it adds no cycle between frames; the rate the whole receive
front end must keep (64-byte line rate on both ports) and each stage's cost are in
:doc:`unit_rxbuf`, "Latency and throughput".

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
32 x 146 (Compact); header records 16 x 410; parse results 16 x 108. Flops: the beat store
of the header window (192 bytes on Dual, 160 on Compact), the s2 copy of the L3 window, the
candidate words of s3 to s5 (17 x 33 bits on Dual, 13 x 33 on Compact, each with its zero
flag, and the 48 bits of IPv4 L4 fields), the L3 fields of s3 to s6, the status FIFO (16 entries) and the pending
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

- 47 directed frames: IPv4 TCP/UDP/other, odd payloads, options (IHL 7 and 15), single and
  double VLAN (both TPIDs), IPv6 TCP/UDP, four and five extension headers, IPv6 and IPv4
  first and later fragments, bad IPv4 header checksum, bad TCP and UDP checksums, UDP zero
  checksum over IPv4 and IPv6, a zero UDP checksum field whose sum is FFFF over IPv6 (also
  behind a tag and two extension headers: bad) and over IPv4 (not checked), routing headers
  with segments left 0 (checked) and with segments left (type 2 and type 4, one of them with
  a wrong checksum: not checked), checksums computing to 0000 (TCP) and FFFF (UDP, IPv6 TCP),
  padded frame, runts, FCS error, IP length past the frame and short, IHL 4, oversize, a
  1522-byte double-tagged frame, long IPv6 UDP, frames padded with non-zero bytes, an IPv6
  hop-by-hop header that pushes the L4 header past the header window.
- 1,500 random frames (seeded) with random input gaps and random back-pressure on all three
  outputs (routing headers of random type, a quarter with segments left); every header
  record, data byte and status compared. The model's sender computes the checksum of a
  frame with a type 2 or type 4 routing header with segments left over its final
  destination, as RFC 8200 asks.
- 400 back-to-back 64-byte frames (IPv4 TCP/UDP, IPv6 UDP), outputs ready: throughput, header
  before data, status within 16 cycles of the last beat.
- 200 back-to-back 16-byte frames (runts of one beat, so one window per cycle on every
  configuration), outputs ready: every header record and status compared, one frame per
  cycle.

Seeds 1 to 4 pass on both configurations. Five hand-made one-line faults were each caught:
L4 checksum compare, second VLAN tag ignored, extension header length unit, runt bound, and
the L4 range end one byte long (caught through the padding bytes, which the builder makes
non-zero at random and in four directed frames).

Not tested: reset in the middle of traffic, frames longer than 16383 bytes. Timing: the unit
alone, on commit 4417462 (this version's RTL), meets the 2.0 ns core clock: Dual ``make synth
SYN_CFG=dual SYN_UNIT=rxparse SYN_THREADS=1`` +513.9 ps as synthesized and +570.8 ps after
fanout buffering, worst path the L4 extension stage ``s4_ext`` to ``s5_ext``; on Compact its
layout (``make pnr SYN_CFG=compact``) passes with +381.6 ps of setup slack (implementation
page, "Units of Dual-100G Server alone" and "Layout results"). The
deepest stages are the extension header walk (two steps of a 17-way multiplexer and an add
per stage) and the per-lane range compares of c1.

Oversize frames
---------------

A frame longer than the maximum frame is flagged oversize; the receive buffer delivers it
truncated to its reservation of a maximum frame, so rxparse reports its L4 checksum as not
checked (neither good nor bad). The IPv4 header check is reported as for any frame.

Tunnel offload (specification, not yet built)
---------------------------------------------

The receive side of VXLAN and GENEVE: recognise the outer and inner headers while the frame
streams, check the four checksums, and hand the inner tuple to the classifier. Formats,
protocol references and the completion's tunnel layout are in the host interface page,
section "Tunnel offload fields"; the per-port UDP ports and
the per-function enables are planned registers of the classifier (its section of the same
name). Nothing of it is in the RTL yet.

Where each header is recognised
  - Outer headers and the tunnel header: in the existing header window (Dual 192 bytes,
    Compact 160), by s2 to s6 as built. s6 compares the outer UDP destination port with the
    port's VXLAN and GENEVE ports (``rxclass_rxparse_tun_port [NumPorts]``, two 16-bit values
    from the classifier's registers; 0 disables that type) and reads the 8-byte tunnel
    header at L4 + 8. The tunnel header must lie in the window: on IPv4 it always does (22 +
    60 + 16 = 98 bytes); on IPv6 with up to 114 bytes of extension headers on Dual and 82 on
    Compact, beyond which the frame is plain UDP. For this, the candidate words at L3 offsets
    40 + 8k widen from 32 to 64 bits (bytes 0 to 7 of each 8-byte position): the tunnel
    header over IPv6 is candidate k + 1 of the L4 header's k, and bytes 6-7 of candidate k
    are the outer UDP checksum field; over IPv4 the 8 bytes at IHL x 4 + 8 are extracted in
    s3 beside the L4 fields (11 positions).
  - Recognition (s6): not a fragment, the outer UDP length equal to the outer IP length
    minus the L4 offset and the datagram inside the frame, destination port equal to a
    non-zero tunnel port, and VXLAN: I flag (08) set (the other flag bits and the reserved
    bytes are ignored: RFC 7348, "Virtual eXtensible Local Area Network (VXLAN)", section 5,
    VXLAN Frame Format); GENEVE: version 0 and Protocol Type 6558 (RFC 8926, "Geneve:
    Generic Network Virtualization Encapsulation", section 3.4, Tunnel Header Fields). The
    result gives the tunnel type, the VNI (tunnel header bytes 4-6)
    and the inner Ethernet offset E = L4 + 16 (VXLAN) or L4 + 16 + 4 x Opt Len (GENEVE), a
    9-bit add. A frame that fails any of these is a plain frame exactly as built.
  - Inner headers: on the streaming beats, after the data FIFO. A frame's beats are released
    from the data FIFO only when its parse result is at the head of the result FIFO (as
    as built), so every released beat knows E. Three stages between the release and c1 work as
    the transmit offload pipeline's parse chain does: each field is taken from the beat
    that holds it by a compare of its frame offset with the beat's offset and a multiplexer
    of the beat's 16-bit words, and the decoded state travels with the beat:

    ====== =============================================================================
    stage  work (tunneled frames; a plain frame passes unchanged)
    ====== =============================================================================
    i1     inner Ethernet: types at E + 12 and E + 16 (at most one tag, 8100 or 88A8);
           inner L3 offset I = E + 14 or E + 18
    i2     inner L3 at I: IPv4 version, IHL, total length, MF and offset, protocol, source
           and destination; IPv6 version, payload length, next header, source and
           destination (each 16-bit word captured from the beat that holds it: an address
           may span two beats); inner L4 offset I + 4 IHL or
           I + 40 (inner extension headers are not walked: another next header is L4 none)
    i3     inner L4 at the inner L4 offset: source and destination port, the UDP checksum
           field (zero over inner IPv4: not checked)
    ====== =============================================================================

  - Tunnel window: every inner field used must lie in the first ``TunWinBytes`` of the
    frame (Dual 512 bytes, 8 beats; Compact 256 bytes, 16 beats), the first 8 bytes of the
    inner L4 header included; past it the inner L4 type is none (the tunnel type, VNI and
    outer verdicts are still reported). This is the GENEVE option length limit: on Dual
    every Opt Len (252 bytes) with outer and inner IPv4 options of any length behind two
    outer tags and an inner tag (22 + 60 + 16 + 252 + 18 + 60 + 8 = 436 bytes); on Compact
    112 bytes of options with outer and inner IPv6 behind two outer tags and an inner tag
    (22 + 40 + 16 + 112 + 18 + 40 + 8 = 256), and up to 164 bytes over IPv4 without tags or
    IPv4 options. (Transmit guarantees less on Compact, 60 bytes, because a large send's
    header includes the TCP options.)

Checksums: two layers, four engines
  The mask stage c1 builds four byte masks per beat from the beat's state (outer ranges
  from the parse result, inner ranges from the state i1 to i3 hand on; every masked byte
  lies after the fields that place it):

  ================== =======================================================================
  engine             range
  ================== =======================================================================
  outer IPv4 header  ``[L3, L3 + IHL x 4)``, as built
  outer L4           ``[L4, L3 + IP length)`` plus the outer pseudo-header addresses, as built
  inner IPv4 header  ``[I, I + inner IHL x 4)``
  inner L4           ``[inner L4, I + inner IP length)`` plus the inner pseudo-header
                     addresses
  ================== =======================================================================

  Two ``ebt_csum`` instances are added in ``ebt_rxparse_csum``; the constant pseudo-header
  parts (protocol + L4 length) of both layers are added after the engines with
  ``ones_add16``, as built. Every range starts on an even frame byte (tunnel headers and
  options are multiples of 4 bytes), so no swap. The outer L4 sum covers the inner frame as
  received; the layers are checked independently: a corrupted inner checksum field makes
  the inner L4 verdict bad and, when the outer UDP checksum is non-zero, the outer verdict
  bad too, as it should (the outer checksum covers it).

  Verdicts for a tunneled frame: outer IPv4 header good/bad; outer UDP good/bad when the
  field is non-zero, not checked when zero over IPv4 and IPv6 alike (the VXLAN
  specification, section 5, and the Geneve specification, section 3.3, UDP Header, allow a
  zero checksum on a tunnel); inner IPv4 header and inner L4 by
  the plain rules of "Status flags" applied to the inner packet, with the outer UDP
  datagram's end as the inner frame's end (inner padding inside the outer datagram is not
  summed), so inner fragments and inner bad lengths are flagged as for plain frames.
  Oversize: neither L4 verdict at either layer.

  The status record (``ebt_rx_status_t``) carries both readings, because the layout is
  chosen later per destination function: the plain flags as built (outer IPv4 and outer UDP
  under the plain rules, where a zero UDP checksum over IPv6 fails) and the tunnel fields
  (``tun_type``, ``vni``, inner L3/L4 types, the outer verdict pairs under the tunnel rule,
  the inner verdict pairs, inner fragment and bad length). rxdma writes the tunnel layout
  for a function with tunnel completions enabled and the plain one otherwise.

Header record and interface changes
  ``ebt_rx_hdr_t`` gains ``tun_type``, ``vni``, inner L3 and L4 types, inner fragment,
  inner addresses and ports (about 330 bits). The record of every frame is pushed to
  rxclass at the exit of i3: a plain frame's with its first released beat, a tunneled
  frame's with the beat that completes its inner L4 ports (or its last beat, or the last
  beat of the tunnel window), so records stay in frame order with one push point. The
  header FIFO after s7 becomes part of the result FIFO (the outer record travels with the
  parse result), and a small output FIFO (four entries, flops) holds the records for
  rxclass; a beat is released only when that FIFO and the status FIFO have room for its
  frame. Interface change: a tunneled frame's header record is sent no later than its
  ``RX_TUN_BEATS`` data beat (Dual 8, Compact 16), and rxbuf holds up to
  ``RX_TUN_BEATS + RX_CLS_LAT`` data beats per port until the classification arrives (Dual
  24, Compact 32; 19 and 26 as built).

Throughput and latency (targets of the tunnel feature, not yet measured)
  - No stall is added: i1 to i3 and the four engines take one beat per cycle; one window per
    cycle for one-beat frames, as built.
  - Tunneled 128-byte frames at line rate on both ports with no drop in 100,000: two beats
    on Dual (one frame per 2 cycles through the parser, against one per 5.9 cycles per port
    at line rate); eight beats on Compact against one frame per 23.7 cycles at 25 Gb/s.
    Classification, admission and the DMA writer see the same frame rate as plain 128-byte
    frames, for which the target is met as built.
  - Status: three more cycles (i1 to i3): valid 13 (Compact 12) cycles after the last data
    beat leaves, within the interface's 16. The RX latency budget (150 cycles, measured 69
    on plain 64-byte frames) takes the three cycles and the header record's later push
    (at most four cycles for a plain frame).
  - Timing: i1 to i3 repeat the offset-compare and word-multiplexer structure of the
    transmit parse chain (32:1 on Dual); s6's recognition adds two 16-bit compares and a
    9-bit add to the existing L4 stage, which can take one more register if it is the
    deepest stage.

Resources to add
  Dual: the candidate words widen by 17 x 32 bits in s3 to s5; three 512-bit beat stages
  with their state (about 1,900 flops); two 32-lane engines; result FIFO entries grow by
  the outer record and tunnel fields; the status FIFO and pending FIFO by about 40 bits;
  the output header FIFO 4 x 740 bits. Compact: 13 x 32 bits of candidates, three 128-bit
  stages, two 8-lane engines.

Unit test to add (``dv/unit/rxparse``, ``rxparse_compact``)
  ``rxparse_model_pkg`` gains the tunnel parse and the four checksums, written from this
  section and the host interface page. Directed: VXLAN and GENEVE over outer IPv4 (IHL 5
  and 15) and IPv6 (0 to 4 extension headers), 0 to 2 outer tags, inner tag, inner IPv4
  and IPv6, TCP and UDP, GENEVE options 0, 4, 60, 124 and 252 (Dual); each of the four
  checksums corrupted alone and outer UDP zero; wrong port, port register 0, I flag clear,
  GENEVE version 1 and type 0800 (plain frames); inner fragment, inner bad lengths, inner
  headers past the tunnel window, tunnel header past the outer window; port registers
  changed between frames. Random tunneled and plain frames with gaps and back-pressure; a
  back-to-back phase of tunneled 128-byte frames (one per two cycles on Dual).
