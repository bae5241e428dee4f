Host programming model
======================

Everything a driver sees: functions, queues, rings, descriptors, completions, doorbells and
interrupts. Byte order in host memory is little-endian (byte 0 of a structure is bits [7:0] of
its ``ebt_pkg`` struct). Register offsets are in :doc:`registers`.

Functions
---------

Function 0 is the physical function (PF). The PF assigns to every function, through the
PF-reserved region of its own page: a contiguous range of TX queues and of RX queues, the
stream identifier put on AxUSER of every DMA request for the function, RX buffer quota and
common-pool limit, per-port TX rate and weight, allowed source MACs and VLANs, the default RX
queue, and enable. A function addresses its queues by function-relative number ``0 .. count-1``;
the block translates it to the absolute queue ``base + n`` and ignores (and counts) a doorbell
or queue register access whose number is not below ``count``. After reset every function is
disabled and owns no queue.

Rings
-----

Every TX and RX queue has a descriptor ring and its own completion ring in host memory. Both
are ``2^k`` entries, ``k`` from 4 to 15, and start on a 64-byte boundary. Indices are 16 bits and
count entries modulo 2^16; an index selects entry ``index mod 2^k``. The driver owns the
producer index of a descriptor ring and writes it with a doorbell; the ring holds
``prod - cons`` descriptors (the driver never lets that exceed ``2^k``). Enabling a queue resets
its producer, fetch and consumer indices and its completion producer index to zero, and its
completion phase to one.

A completion ring needs one entry per packet (TX) or frame (RX) that the driver has not yet
consumed; a driver sizes it at least as large as the descriptor ring, which guarantees that it
cannot overflow. The block writes completions in ring order; entry ``i`` carries
``phase = 1`` on the first pass and the phase toggles on every wrap, so the driver polls the
entry at its consumer index until the phase it expects appears. The driver reports its
consumer index with the completion-ring doorbell, optionally re-arming the interrupt.

TX descriptor (16 bytes)
------------------------

=========== ====== ===========================================================================
bytes       field  meaning
=========== ====== ===========================================================================
0-7         addr   buffer address, any byte alignment
8-9         len    buffer length in bytes, 1 to 65535 (zero is a descriptor error)
10 bit 0    eop    last descriptor of the packet
10 bit 1    ipcs   insert the IPv4 header checksum (first descriptor of a packet)
10 bit 2    l4cs   insert the TCP or UDP checksum (first descriptor)
10 bit 3    tso    segment the packet at ``mss`` (first descriptor)
10 bit 4    vlan   insert ``vlan_tci`` as an 802.1Q tag after the source MAC (first descriptor)
11          hlen   TSO: header bytes from the destination MAC through the TCP options, at
                   least 54 (large-send limits below)
12-13       mss    TSO: payload bytes per segment, at least 64 (large-send limits below)
14-15       tci    VLAN tag control information to insert
=========== ====== ===========================================================================

A packet is 1 to 16 descriptors; the packet is the concatenation of its buffers and starts with
the Ethernet destination MAC (no FCS). Without TSO a packet, after VLAN insertion, is at most
1522 bytes, the block's maximum frame without FCS; a longer one is dropped with status TOO_LONG.
Frames shorter than 60 bytes are padded with zeros.
Offload flags on a packet whose headers do not parse as the requested protocol drop it with
status MALFORMED. The UDP checksum result zero is sent as FFFF. Over IPv6 with a Routing
header whose Segments Left is not zero, the TCP or UDP checksum covers the final destination:
the address of a type 2 header or Segment List[0] of a type 4 header; another Routing type
there, or a second such header, makes an L4 checksum request MALFORMED (a large send's first
segment fails its header check, status 5; transmit offload page, "Routing headers").

Large-send limits (``tso`` set): ``hlen`` at least 54, ``mss`` at least 64, ``hlen + mss``
(+ 4 with ``vlan``) at most 1,522, at least one payload byte, the send (header included) at
most 262,143 bytes; a send outside them is not sent and completes with status 5. A send whose
first segment's headers are not TCP over IPv4 or IPv6, not a fragment and inside the header
window, with the TCP header ending at ``hlen`` (+ 4 with ``vlan``), is not sent either and
completes with status 5.

RX descriptor (8 bytes)
-----------------------

Bytes 0-7: buffer address, 64-byte aligned (bits [5:0] ignored). Every RX buffer of a queue has
the queue's buffer size, ``2^b`` bytes, ``b`` from 8 to 14. A frame larger than one buffer uses
consecutive descriptors; its completion gives the count.

Completion entry (16 bytes)
---------------------------

TX completion, one per packet:

=========== ============ ======================================================================
bytes       field        meaning
=========== ============ ======================================================================
0-1         desc_idx     the 16-bit ring index (not reduced modulo the ring size) of the
                         packet's first descriptor
2           desc_count   descriptors of the packet
3           status       0 OK, 1 payload read error, 2 malformed, 3 too long, 4 source denied,
                         5 TSO header inconsistent; 6 is reserved (a job flushed by a queue
                         disable or function-level reset has no completion)
15 bit 7    phase
=========== ============ ======================================================================

RX completion, one per frame:

=========== ============ ======================================================================
bytes       field        meaning
=========== ============ ======================================================================
0-1         length       bytes delivered, without FCS (the frame's, or 1,536 if oversize)
2           buf_count    buffers used
3 [3:0]     l3_type      0 none, 1 IPv4, 2 IPv6
3 [7:4]     l4_type      0 none, 1 TCP, 2 UDP
4-5         desc_idx     the 16-bit ring index (not reduced modulo the ring size) of the first
                         buffer's descriptor
6-7         vlan_tci     outer VLAN tag (when flag vlan)
8-11        rss_hash     Toeplitz hash, or the mark of an exact-match entry (hash_type 7)
12 [3:0]    hash_type    0 none, 1 IPv4, 2 IPv4 TCP, 3 IPv4 UDP, 4 IPv6, 5 IPv6 TCP, 6 IPv6 UDP,
                         7 mark: bytes 8-11 hold the 32-bit mark of the exact-match entry the
                         frame matched (action mark, or queue and mark; classifier page,
                         "Exact-match five-tuple table"), not a hash. A frame that matched an
                         entry with action queue reports the hash as RSS would
13-14       flags        bit 0 IPv4 header checksum good, 1 bad, 2 L4 checksum good, 3 bad,
                         4 fragment, 5 runt, 6 FCS error, 7 bad length, 8 oversize,
                         9 DMA error, 10 VLAN tag present, 11 no buffer (frame dropped,
                         see below), 12 exact-match hit (the frame matched an entry of the
                         function's exact-match table with action queue, mark, or queue
                         and mark; classifier page, "Exact-match five-tuple table");
                         bits 13-15 zero
15 bit 7    phase
=========== ============ ======================================================================

An L4 checksum is checked for TCP and UDP over IPv4 and IPv6 frames that are not fragments;
otherwise neither good nor bad is set. A UDP checksum of zero over IPv4 means "not computed"
and is reported as not checked; over IPv6 that value is not allowed and is reported bad. An
IPv6 frame with a Routing header whose Segments Left is not zero has not reached its final
destination, whose address its checksum covers: neither good nor bad is set (receive parser
page, "Choices and limits").

A completion with flag 11 (no buffer) reports a frame that was dropped, not delivered: the
queue stopped at a descriptor-read error (below) with fewer good buffers before the failing
index than the frame needs. ``length`` is 0, ``buf_count`` is the number of descriptors the
frame took, from ``desc_idx`` on; those buffers were not written and go back to software
unused. Every other field and flag is zero. It is the queue's last completion (frames
behind it are dropped and counted without completion), and it counts as an RX drop
of the function and queue, not as a received packet. No other frame is dropped with a
completion; every other RX drop is counted only (:doc:`unit_stats`).

A frame longer than the maximum frame (1,522 bytes without FCS) is delivered with the
oversize flag, truncated to 1,536 bytes (the receive buffer's reservation of a maximum
frame); the completion's length gives the bytes delivered, and neither L4 good nor L4 bad is
set (the IPv4 header flags stay as checked).

Tunnel offload fields
---------------------

This section specifies the descriptor and completion fields of the tunnel offload (VXLAN and
GENEVE: inner checksums, segmentation of tunneled large sends, inner hashing). Built: the TX
descriptor's tunnel request for packets (the decode, the four checksum requests, the drop
statuses, the source check on the outer header), with the tunnel header window equal to the
plain header window (Dual 256 bytes, Compact 128: the larger window below is not yet built).
Not yet built: segmentation of tunneled large sends (such a send is refused with status 5,
nothing sent), the RX completion's tunnel layout (the receive side treats a tunneled frame
as an ordinary UDP frame). The units' microarchitecture is in the sections "Tunnel offload"
of the pages of the transmit offload pipeline and the checksum engine, and "Tunnel offload
(specification, not yet built)" of the receive parser and classifier pages; the planned
registers are listed in the classifier's section (they join the register map only when they
are built).

Protocols. VXLAN: IETF RFC 7348, "Virtual eXtensible Local Area Network (VXLAN)", section 5
(VXLAN Frame Format): outer UDP, then an 8-byte header whose first byte holds the flags (the
I flag, 08, must be set for a valid VNI; the other bits are reserved and ignored on receipt)
and whose bytes 4-6 hold the 24-bit VNI, then the inner Ethernet frame; the UDP checksum
should be sent as zero and a zero checksum is accepted. GENEVE: IETF RFC 8926, "Geneve:
Generic Network Virtualization Encapsulation", sections 3.3 (UDP Header), 3.4 (Tunnel
Header Fields) and 3.5 (Tunnel Options): an 8-byte header (version, 2 bits, must be 0; Opt
Len, 6 bits, the options' length in 4-byte words, so 0 to 252 bytes; the O and C flags;
Protocol Type, 6558 for an Ethernet payload; the VNI in bytes 4-6), then the options, then
the inner frame. The block does not interpret GENEVE options: it steps over them.

Frames handled. Outer: Ethernet, up to two VLAN tags (8100 or 88A8), IPv4 with options or
IPv6 with up to four extension headers (hop-by-hop, routing, destination options; a
fragment header or an IPv4 fragment is never a tunnel), UDP, then the VXLAN header, or the
GENEVE header with Protocol Type 6558 and its options. Inner: Ethernet, at most one VLAN
tag, IPv4 with options or IPv6 without extension headers, TCP or UDP. Every header up to the
inner L4 header must lie in the tunnel header window of the configuration (specified:
transmit Dual 512 bytes, Compact 256; receive the same), which is the limit on the GENEVE
options: on Dual every option length (252 bytes) fits behind two outer tags with any IPv4
options both outside and inside and 40 bytes of TCP options; on Compact 60 bytes of options
always fit (two outer tags, an inner tag, outer and inner IPv6 without extension headers, 40
bytes of TCP options), and more when the other headers are shorter. As built, transmit uses
the plain header window for tunneled frames too (Dual 256 bytes, Compact 128): on Dual that
holds VXLAN, or GENEVE with up to about 100 bytes of options, in most layouts; on Compact
VXLAN over outer IPv4 with inner IPv4 and TCP (104 bytes) and a few bytes more, but not an
inner IPv6 header with TCP (144 bytes). A tunneled packet whose headers reach past the
window as built is dropped as MALFORMED when it asks for a checksum.

TX descriptor: tunnel request
  A non-zero ``tun`` selects the tunnel layout of bytes 11 to 13 of the packet's first
  descriptor. This is the format change of the feature and ``tun`` is its version field: a
  descriptor with ``tun`` = 0 (every descriptor of a packet without a tunnel request) keeps
  the layout of section "TX descriptor" bit for bit.

  ============ ======= =====================================================================
  bytes        field   meaning (first descriptor of a packet, ``tun`` != 0)
  ============ ======= =====================================================================
  10 [6:5]     tun     0 no tunnel; 1 VXLAN; 2 GENEVE; 3 reserved (packet MALFORMED)
  10 [7]       -       reserved, zero
  10 bit 1     ipcs    insert the outer IPv4 header checksum
  10 bit 2     l4cs    insert the outer UDP checksum (below)
  10 bit 3     tso     tunneled large send: segment the inner TCP payload at ``mss``
  10 bit 4     vlan    insert ``tci`` as the outer tag, as for every packet
  11           hlen2   TSO: header bytes / 2, from the outer destination MAC through the
                       inner TCP options (every header length of these protocols is even),
                       at most the tunnel header window
  12-13 [13:0] mss     TSO: inner payload bytes per segment (14 bits)
  13 bit 6     iipcs   insert the inner IPv4 header checksum
  13 bit 7     il4cs   insert the inner TCP or UDP checksum over the inner pseudo-header
  14-15        tci     VLAN tag control information to insert (outer)
  ============ ======= =====================================================================

  The descriptor carries no outer or inner header offsets or lengths: the offload pipeline
  finds every header itself as the beats stream (transmit offload page), so that no
  offset given by software can misplace a checksum or a rewritten field, and the header
  length of a large send is the only length it is given (checked against the parse).

  The four checksum requests are independent. ``ipcs`` and ``l4cs`` keep their meaning for
  the frame's first IP and L4 headers, which in a tunneled frame are the outer ones; the
  inner requests are new. The outer UDP checksum, when ``l4cs`` is set, covers the outer
  pseudo-header and the whole UDP datagram (UDP header, tunnel header, options and the inner
  frame, with the inner checksums as inserted); a result of 0000 is sent as FFFF. With
  ``l4cs`` clear over outer IPv4, on a tunneled packet that asks for any checksum, the block
  writes zero into the outer UDP checksum field, the value both tunnel specifications allow (a checksum left as software wrote it would be wrong
  after any inner insertion or segmentation). Over outer IPv6 a zero UDP checksum is not
  used: a tunneled packet over outer IPv6 that asks for an inner checksum or a large send
  without ``l4cs`` is dropped (MALFORMED, or TSO header inconsistent for a large send); one
  that asks for nothing inner is sent with the outer UDP checksum field as written.

  Not yet built: a tunneled large send is refused with status 5 (TSO header inconsistent),
  nothing sent (the transmit pipeline's first-segment check finds UDP, not TCP, after the
  outer IP header). txdma checks the descriptor limits below as specified. As specified:
  a tunneled large send (``tso`` and ``tun``) implies ``ipcs`` on outer IPv4, ``iipcs`` on
  inner IPv4 and ``il4cs``, whatever those bits say; ``l4cs`` is as requested (zero written
  per segment over IPv4 without it). Per segment the block rewrites: outer IPv4 total
  length, identification + k and header checksum (incremental update), or outer IPv6 payload
  length; outer UDP length, and the outer UDP checksum when requested (else zero); inner
  IPv4 total length, identification + k and header checksum (incremental update), or inner
  IPv6 payload length; inner TCP sequence number + k x ``mss``, flags (FIN and PSH on the
  last segment only, CWR on the first only) and checksum. The outer UDP source port stays as
  software wrote it in every segment. Limits: ``mss`` at least 64; the header at least
  104 bytes (VXLAN over IPv4 with inner IPv4 and TCP) and within the window; the inner L4
  TCP; otherwise TSO header inconsistent (status 5), nothing sent.

  Status. A tunnel request (``tun`` != 0 with any checksum request or ``tso``) on a packet
  whose headers do not parse as the requested tunnel (the outer headers as above, UDP, a
  VXLAN header with the I flag set or a GENEVE header of version 0 and Protocol Type 6558,
  an inner Ethernet header, an inner IPv4 header for ``iipcs``, inner TCP or UDP over IPv4
  or IPv6 for ``il4cs``), or that reaches past the tunnel header window, is dropped with status 2
  (MALFORMED), as a plain packet is; ``ipcs`` over outer IPv6 and ``iipcs`` over inner
  IPv6 are malformed too. The outer UDP destination port is not compared with the port's
  tunnel ports: the descriptor says what follows the UDP header. ``tun`` 1 or 2 with no
  request is sent as it is; ``tun`` = 3 is MALFORMED with or without a request (a large send
  with it is refused with status 5). The source MAC and VLAN check applies to the outer header only (the inner
  addresses are the overlay's and are not checked), with status 4 as built.

RX completion: tunnel layout (specification, not yet built)
  A frame that the receive parser recognises as VXLAN or GENEVE (outer headers as above,
  not a fragment, outer lengths consistent, UDP destination port equal to the port's
  VXLAN or GENEVE port, and a valid tunnel header) is completed in the tunnel layout when
  its destination function has enabled tunnel completions (RX_TUN_CTRL, classifier page);
  otherwise, and for every other frame, the layout of section "Completion entry" is used
  unchanged, with ``tun_type`` = 0. ``tun_type`` (byte 15 [5:4]) is the layout's version
  field: the plain layout always has it zero.

  =============== ============ ==============================================================
  bits            field        meaning (``tun_type`` != 0)
  =============== ============ ==============================================================
  [15:0]          length       as in the plain layout
  [23:16]         buf_count    as in the plain layout
  [27:24]         l3_type      inner L3: 0 none, 1 IPv4, 2 IPv6
  [31:28]         l4_type      inner L4: 0 none, 1 TCP, 2 UDP
  [47:32]         desc_idx     as in the plain layout
  [63:48]         vni [15:0]   VNI bits 15:0 (the outer tag is not repeated here: the frame
                               is delivered with its tags in place, flag 10 says whether
                               the outer one is present)
  [95:64]         rss_hash     as in the plain layout
  [99:96]         hash_type    as in the plain layout, plus 9 inner IPv4, 10 inner IPv4 TCP,
                               11 inner IPv4 UDP, 12 inner IPv6, 13 inner IPv6 TCP, 14 inner
                               IPv6 UDP (8 + the plain code: the hash was taken over the
                               inner headers); 8 and 15 reserved
  [100]           oip_good     outer IPv4 header checksum right
  [101]           oip_bad      outer IPv4 header checksum wrong (neither: outer IPv6)
  [102]           oudp_good    outer UDP checksum right
  [103]           oudp_bad     outer UDP checksum wrong (neither: the field is zero, not
                               checked, over IPv4 and IPv6 alike)
  [115:104]       flags        bits 0-3 the inner IPv4 header and inner L4 checksums (good,
                               bad; neither when not checked); bit 4 the inner packet is a
                               fragment; bit 7 an inner length is bad; the other bits as in
                               the plain layout (runt, FCS error, oversize, DMA error, VLAN
                               tag present on the outer header, no buffer); the plain layout's
                               bit 12 (exact-match hit) has no place here: a tunneled frame
                               completed in this layout reports a mark only by hash_type 7
  [123:116]       vni [23:16]  VNI bits 23:16
  [125:124]       tun_type     1 VXLAN, 2 GENEVE
  [126]           -            reserved, zero
  [127]           phase
  =============== ============ ==============================================================

  Inner checks follow the plain rules: the inner IPv4 header checksum when the inner header
  lies in the frame; the inner L4 checksum for TCP and UDP over inner IPv4 or IPv6, not a
  fragment, lengths consistent (a zero inner UDP checksum over inner IPv4 is not checked,
  over inner IPv6 it is checked and fails). Inner bad length: inner IHL below 5, the inner
  IPv4 header or IPv6 header cut by the outer datagram's end, an inner total length below
  the header, an inner L4 header start past the inner IP length, a TCP length below 20 or a
  UDP length below 8, or the inner datagram longer than the outer UDP payload leaves for
  it. An oversize frame has neither L4 verdict at either layer. An inner IPv6 header with a
  next header other than TCP or UDP, or inner headers past the tunnel header window, give
  inner L4 none (no verdict). A tunneled frame whose outer headers fail (fragment, bad
  length) is not recognised and completes in the plain layout with the outer results.

  Hash type. ``hash_type`` names the tuple the Toeplitz hash was taken over, as selected by
  the function's hash-type enables (RSS_TYPES, classifier page): a plain code (1 to 6) for
  the outer headers of a tunneled frame or the headers of a plain one, 8 + that code for the
  inner headers, 0 when no enabled type applied (the frame went to RX_DEFQ), 7 for a mark.

Doorbells
---------

=============== ===================================================================================
register        write data
=============== ===================================================================================
TXDB, RXDB      [25:16] function-relative queue, [15:0] new producer index
CQDB            [31] re-arm interrupt, [30] 1 RX queue / 0 TX queue, [25:16] queue,
                [15:0] consumer index of the completion ring
=============== ===================================================================================

Interrupts
----------

Each function has 16 MSI vectors: address (64 bits), data (32 bits), mask, and a pending bit.
A queue names one vector. Moderation per queue: an armed queue fires its vector when
``mod_count`` completions have been written since it was armed (0 means 1), or when
``mod_timer`` moderation ticks (256 core cycles each) have passed since the first such
completion's entry into the completion engine (its write to host memory may come later,
after write combining), whichever comes first (``mod_timer = 0``: no timer, only the
count); firing disarms the queue. A fired vector that is masked sets its pending bit
instead of writing; unmasking a pending vector writes it and clears the bit. The MSI write is
issued only after the write response of the last completion it reports. Function events
(queue errors, function-level reset done, mailbox) use the function's event vector
(FN_EVENT_VEC).

Re-arm rule. A CQDB with the arm bit re-arms a disarmed queue (on an armed queue the arm bit
does nothing). Let ``w`` be the completions written to the ring and not yet covered by the
consumer index of that CQDB (the producer index minus ``cons_idx``, modulo 2^16), and
``n = max(mod_count, 1)``:

- ``w >= n``: the MSI is sent at once (after the write responses of those completions) and
  the queue is disarmed again;
- ``0 < w < n`` and ``mod_timer != 0``: the moderation timer starts at the re-arm; the MSI is
  sent when it expires or when the count, which starts at ``w``, reaches ``n``, whichever is
  first;
- ``0 < w < n`` and ``mod_timer = 0``: the queue waits armed with its count at ``w``; the MSI
  is sent when the count reaches ``n``;
- ``w = 0``: the queue waits armed; the count and the timer start from its next completion.

A driver that re-arms with a stale consumer index therefore gets an interrupt for the
completions it has not consumed, within the moderation it configured.

Descriptor errors
-----------------

A descriptor read answered SLVERR or DECERR, or a TX descriptor of length zero, stops the
queue at the failing index: the descriptors before it are still used (TX: the whole packets
before it are sent, each with its completion; descriptors of a packet left incomplete by the
error are not; RX: the frames placed in buffers before it are written, each with its
completion). Only when that work has ended does Q_STATUS show the error, its cause and the
failing index, and is the function event raised: every packet sent and every frame written
before the failing index then has its completion written (and any interrupt it was due
fired), and no completion or interrupt of the queue follows until it is enabled again, so an
enable or a disable written then finds none of that work in flight. Until the error shows,
Q_STATUS reads the queue enabled with error, cause and index zero; doorbells written once the
block has recorded the error are ignored (not counted). The queue's other errors (payload
read or write, completion write) show in the same way, once the work the queue had in
flight has ended (sent, written or flushed).

On an RX queue the error becomes visible only once received frames have used the buffers
cached before the failing index; a queue that receives nothing keeps them and shows no error
yet. A frame that needs more buffers than are left before the failing index takes the rest
of them and is reported by a completion with the no-buffer flag (above). A disable in the
meantime ends the queue without the error if the block has not yet recorded it; a disable
written once it is recorded (the queue still reads enabled) shows the error at once, raises
the function event, and drains the queue as any disable does (poll Q_STATUS.drained).

Queue setup sequence
--------------------

1. PF: write FSEL, the function's queue ranges, stream ID and enable.
2. Function: write QSEL with the queue (and RX bit), the ring and completion-ring registers,
   the vector and moderation, the port (TX) or buffer size (RX).
3. Function: write Q_CTRL.enable = 1; Q_STATUS.enabled reads one when the configuration has
   reached every unit.
4. RX: write descriptors, then RXDB with the producer index. TX: write descriptors, then TXDB.
5. Disable: write Q_CTRL.enable = 0, then poll Q_STATUS.drained. Once drained reads one, no
   completion and no MSI of the queue follows until it is enabled again (its moderation
   count and timer are cleared). A TX packet caught by the disable is either sent, with
   status 0 unless one of its own reads fails, or flushed without a completion.

An enable from the error state (Q_STATUS.error one, enabled and drained zero) meets no
completion or interrupt of the queue's earlier work: that work ended before the error showed.
A queue disabled while its error did not yet show is draining: wait for drained (step 5)
before enabling it again.

Exact-match steering
--------------------

A function steers single flows of its own with the exact-match table (classifier page,
section "Exact-match five-tuple table"; registers EM_* on the register page): it writes the
key (addresses, ports, L3 and L4 type), the action (queue, drop, mark, or queue and mark) and
the mark into its operand registers, then EM_CMD with the operation, and reads EM_CMD until
busy is low for the status (done, full, duplicate, not found, not owned) and the slot. A
counter read of a slot returns the entry's hits in EM_COUNT; a query returns the action in
EM_ACT and EM_MARK. The PF assigns each function a quota of entries (EM_QUOTA, FSEL; 0 after
reset, the PF's own included) and may add, delete, query and read the counters of any
function's entries by naming the owner in EM_CMD. Commands may run under traffic: each frame
sees an entry wholly before or wholly after its command. A delivered frame that matched an
entry has completion flag 12 set and, with a mark action, the mark in bytes 8-11 with
hash_type 7. The driver calls are ``ebt_em_add``, ``ebt_em_del``, ``ebt_em_query`` and
``ebt_em_count`` (``sw/ebt_drv.h``), and ``ebt_em_quota`` for the PF.

Function-level reset
--------------------

The PF resets a function by writing FN_FLR.req (with FSEL selecting it); a function resets
itself by writing FN_CTRL.flr on its own page (the PF too). Resets of several functions run
at once; a request of a function already in reset is absorbed. FN_FLR shows busy (pending or
in progress), done (the last reset has ended; cleared by the function's next request) and
timeout (the last reset ended without the function's AXI transactions draining within
``FLR_DRAIN_CYCLES``, 65,536 cycles); the function sees busy and done in FN_STATUS.

While the reset is under way the function is quiesced: its doorbells, CQDBs and queue
register accesses are ignored and counted in DB_DROPPED, its queues are not scheduled, its
received frames are dropped and counted, its completions and interrupts are discarded and it
gets no event. The block then scrubs every queue of the function's ranges (each returns to
its reset state, disabled, with a new epoch; a disable in progress is abandoned, and so is
a queue error that does not show yet), waits for its outstanding AXI reads and writes and RX
buffer frames to drain, and clears its
completion-ring and moderation state, its 16 MSI vectors (address and data zero, masked, not
pending), its counters and those of its queues, its RSS key and indirection table, its
mailboxes both ways, its error cause and count and its event vector, and deletes its
exact-match entries (every entry the function owns, whoever added it) and zeroes its
exact-match operand registers and command status. DB_DROPPED is not cleared by a
function-level reset. Then done sets and the PF gets an event MSI on its event vector.
Everything the PF assigned (queue ranges, stream ID, enable, RX discard, quotas, the
exact-match quota, TX rates and weights, filter and source-check entries) survives; the
function can set up and enable its queues again at once. Late responses to the
function's old requests never reach a reused queue (epochs). Other functions run on
throughout. A reset of the PF itself follows the same steps for the PF's own queues and
state (its event vector included, so the end-of-reset MSI uses vector 0 unless the PF writes
FN_EVENT_VEC again).
