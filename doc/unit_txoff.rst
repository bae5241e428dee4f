Transmit offload pipeline (txoff)
=================================

``ebt_txoff`` (``rtl/txoff``, one instance per port, parameters ``Cfg`` and ``Port``) takes
each job's meta and packet beats from txdma, drops stale jobs, inserts a VLAN tag when asked,
parses the headers, inserts the IPv4 header checksum and the TCP/UDP checksum, pads short
frames, and stores each frame whole in the port's TX buffer before it streams to the port.
It is steps 5 to 7 of the architecture's transmit path. Channels are those of
:doc:`interfaces` (sections "Transmit path" and "Queue configuration push"); descriptor
offload flags and completion status are in :doc:`host_interface`.

Files: ``ebt_txoff_pkg.sv`` (per-frame records), ``ebt_txoff.sv`` (top: epochs, input, VLAN
insertion, header ring, body rows, body checksum, credits), ``ebt_txoff_parse.sv``,
``ebt_txoff_scan.sv``, ``ebt_txoff_fin.sv``, ``ebt_txoff_txbuf.sv``, ``ebt_txoff_chk.sv`` and
``ebt_txoff_bind.sv`` (assertions). Checksums use ``ebt_csum`` (:doc:`unit_csum`).

Ports
-----

``core_clk``, ``core_rst_n``; ``qm_all_qcfg_valid``, ``qm_all_qcfg``; ``txdma_txoff_meta_valid``,
``_ready``, ``txdma_txoff_meta``; ``txdma_txoff_valid``, ``_ready``, ``_data``, ``_keep``,
``_last``, ``_err``; ``txoff_port_valid``, ``_ready``, ``_data``, ``_keep``, ``_last``;
``txoff_cmpl_req_valid``, ``_ready``, ``txoff_cmpl_req``; ``txoff_txsched_credit``.

Not present: ``txoff_qm_qerr_*`` (no txoff event stops a queue: malformed, too long and read
error frames are dropped and the queue continues; the payload read error itself is reported
by txdma) and the register target for 0x8C0-0x8FF (source MAC/VLAN check, not yet built).

Block diagram
-------------

::

   meta --> [epoch check] --+
   beats -----------------> [VLAN insert] --> [route] --+--> header ring (flops, 4,096 bits)
                                                        |       |  parse (6 stages)
                                                        |       |  scan --> 2 x ebt_csum
                                                        |       v          (IPv4 hdr, L4)
                                                        +--> body rows ---------+
                                                        +--> ebt_csum (body) -> |
                                                        +--> frame end record   |
                                                                  |             v
                                              finalize: status, checksums, header rows
                                                  |            |                |
                                      completion FIFO    reader record     TX buffer RAM
                                                                 \              |
                                                              reader --> txoff_port_*

Input, epochs and jobs
----------------------

txoff keeps the epoch of every TX queue (``Cfg.num_txq`` x 4 bits of flops: 4,096 on Dual),
written by every ``qm_all_qcfg`` push with ``rx`` clear. A job whose meta epoch differs from
its queue's is *stale*: its beats are consumed and dropped silently (no completion), and its
credit is returned. A meta with ``flush`` set has no beats; it returns a credit and has no
completion (the epoch rule of :doc:`interfaces`: stale work is discarded silently;
``TXS_FLUSHED`` is therefore never produced by txoff). The next meta is accepted in the cycle
of the previous job's last beat, so jobs follow each other without a gap.

VLAN insertion
--------------

With ``vlan_ins`` the 802.1Q tag (8100 and ``vlan_tci``) is placed after byte 11 (after the
source MAC), before any tag already present; every later byte moves up four bytes. This is a
fixed four-byte shift with a carry register; when the last beat overflows, one extra beat is
sent and the input takes one idle cycle. Everything downstream (parse, lengths, the maximum
frame check) sees the frame as sent. ``vlan_ins`` on a packet shorter than 14 bytes is
malformed.

Header window and ring
----------------------

The first ``WinBytes`` of each frame (Dual 256 bytes = 4 beats, one TX buffer row; Compact
128 bytes = 8 beats, two rows) are its header window. Window beats are held in the header
ring, 4,096 bits of flops (Dual 8 beats, Compact 32 beats), a FIFO of beats: a frame uses as
many ring beats as it has window beats, so several short frames fit. The ring beats of a frame
are written once and read by the parse, the scan and the finalize stage; they are freed when
the frame commits. Beats after the window (the body) are written into the TX buffer as they
arrive: beats 0 to 2 of a row wait in a three-beat stage, the fourth completes the row into a
single pending register that takes the next write slot.

Every header field the pipeline reads or writes must lie in the window: the L4 checksum field
and the minimum L4 header (TCP 20 bytes, UDP 8) through the window's end. That allows IPv4
with any options behind two VLAN tags everywhere, and IPv6 behind two tags with up to 40
bytes (Compact) or 168 bytes (Dual) of extension headers before a TCP header (56 and 184
before UDP).

Parse (ebt_txoff_parse, 6 cycles, one frame per cycle)
------------------------------------------------------

=========== ================================================================================
stage       work
=========== ================================================================================
s0          EtherType at 12, 16, 20: up to two tags of 8100 or 88A8; L3 offset 14, 18 or 22.
            In the same cycle the L3 words at the three possible offsets are selected:
            IPv4 (version 4, IHL >= 5, header inside the frame, total length >= header
            length; fragment if MF or offset) or IPv6 (version 6, 40 bytes inside the
            frame). IPv4 L4 offset = L3 + 4 IHL; IPv6 walk starts at L3 + 40.
s1 .. s4    one IPv6 extension header per stage: hop-by-hop (0), routing (43), destination
            options (60): (length + 1) x 8 bytes; fragment (44): 8 bytes, sets fragment. A
            header reaching past the window stops the walk (malformed for l4_csum). A fifth
            extension header is not walked: the L4 type is then unknown.
s5          TCP (6) or UDP (17) at the L4 offset; TCP data offset >= 5; the minimum L4
            header inside the window and inside the IP datagram; UDP length equal to the IP
            length minus the L4 offset; not a fragment. Positions of the checksum fields,
            ranges for the scan, pseudo-header sum of protocol and L4 length.
=========== ================================================================================

Offload decisions:

- ``ip_csum``: the frame must be IPv4 as above, else MALFORMED (also on IPv6).
- ``l4_csum``: the frame must be IPv4 or IPv6 with TCP or UDP as above, else MALFORMED. The
  L4 checksum covers the pseudo-header and the L4 bytes up to the IP length (never bytes
  after the datagram). The IP datagram must end inside the frame; a frame longer than the
  window must end exactly with the datagram (its body is summed to the frame end), else
  MALFORMED. A shorter frame may carry bytes after the datagram (host padding); they are
  excluded. The IPv6 pseudo-header uses the IPv6 header's destination (a routing header's
  final destination is not used).
- Without offload flags, nothing is required: any frame (non-IP, runt) is sent as it is.
- The checksum field's old contents are ignored (treated as zero) and overwritten.

Checksums
---------

The scan (``ebt_txoff_scan``) reads each parsed frame's window beats from the ring, one per
cycle, in frame order, into two ``ebt_csum`` engines: the IPv4 header (its checksum field
masked) and the L4 window part plus the pseudo-header addresses (IPv4 bytes 12-19, IPv6 bytes
8-39 of the IP header), with the L4 checksum field's bytes replaced by the pseudo-header
protocol + length sum. A frame that needs no checksum takes one empty beat. A third engine
sums the body beats (the whole beat up to the frame's last byte) as they stream; a frame
without body gives it one empty beat, so every frame has one body sum, in order. All offsets
are even, so no byte swap is needed. The finalize stage adds window and body L4 sums, then
inserts ``~sum`` (TCP/UDP; a UDP result of 0000 is sent as FFFF) and ``~sum`` of the IPv4
header, in network byte order.

Status and drops
----------------

In this order of precedence: stale (silent drop, no completion); ``err`` on the last beat:
``TXS_RD_ERR``; more than 1,522 bytes after VLAN insertion (``Cfg.max_frame_bytes``):
``TXS_TOO_LONG``; malformed header for a requested offload: ``TXS_MALFORMED``; else
``TXS_OK``. A dropped frame is never sent in any part: its header rows are not written and its
TX buffer rows are released in order by the reader without output. Rows beyond the maximum
frame's are never written. A job with ``tso`` set is sent as one normal frame when it fits
1,522 bytes and dropped as ``TXS_TOO_LONG`` otherwise (segmentation is not built; ``mss`` and
``hdr_len`` are ignored). Frames shorter than 60 bytes are padded with zeros at the reader
(the padding is outside every checksum).

Completions and credits
-----------------------

One completion request per job that is not stale or flushed, in job order, when the frame is
committed to the TX buffer (all rows written) or dropped: ``rx`` 0, the job's ``qid``,
``func``, ``epoch``; entry ``ebt_tx_cmpl_t`` with phase 0, ``desc_idx`` = ``first_idx``,
``desc_count`` and status. A four-entry FIFO drives ``txoff_cmpl_req``. One credit per job:
at the flush meta, at the drop, or when the frame's last beat leaves on the port; a counter
turns up to three per cycle into one pulse per cycle.

TX buffer (ebt_txoff_txbuf)
---------------------------

One ``ebt_ram_1rw`` with rows of four beats: Dual 2,048 bits x 256 rows (64 KiB), Compact
512 bits x 128 rows (8 KiB). Fixed time division: even cycles are write slots, odd cycles
read slots. A write slot writes one row (four beats), so writes can reach two beats per
cycle; reads likewise; the stream needs one. A pending body row always takes the next write
slot (asserted: it waits at most one cycle); header rows of the finalize stage take the other
slots. Frames start on a row; a frame is admitted at its first beat when the buffer has room
for a maximum frame (Dual 6 rows, Compact 24), its rows are reserved at its last beat, and
they are freed in order as the reader sends them (or at once for a dropped frame). The
reader takes committed frames in order, reads their rows into a two-row output buffer and
sends each frame at one beat per cycle once started (asserted); reads run ahead of the
output so the buffer never runs dry inside a frame. A frame's first row is sent from the RAM
output in the cycle after its read (and captured at the same time).

Throughput
----------

- Port: 100 Gb/s of 1,518-byte frames (1,538 bytes with preamble and gap) is one frame per
  61.5 core cycles, 24 beats: one beat per 2.6 cycles. The pipeline takes one beat per cycle:
  the unit test measured 2,400 beats of back-to-back 1,518-byte frames with both checksums in
  2,401 cycles, on both configurations.
- Per-frame limits: one header-row write per frame (one write slot per two cycles), eight
  frames between window capture and commit, the scan's one cycle per window beat (never more
  than the frame's own beats). Dual frames of one beat (up to 64 bytes) pass at one per two
  cycles, above the 100 Gb/s rate of 64-byte frames (one per 3.4 cycles).
- The only input bubble: one cycle when VLAN insertion makes a job one beat longer.

Latency
-------

Last beat in to frame valid at the port, idle port (measured over the test's frame mix,
seeds 1 to 10): Dual at most 22 cycles (budget 24), Compact 27. Path for a frame ending in
its last window beat on Dual: VLAN and route registers 2, window record 1, parse 6, scan 4
beats, checksum engine 6, finalize 1, header row write slot 0-1, reader read slot and RAM
1-2 (the first row goes to the port straight from the RAM output, a RAM-to-output path of a
row multiplexer and the padding mask). A longer frame's header is final earlier; its body
sum is final 6 cycles after its last beat.

Reserved for segmentation and the source check
-----------------------------------------------

Segmentation (TSO) will build each segment from the header window kept in the ring: the
parse result already locates the IPv4 identification, total length, TCP sequence number and
flags; ``ebt_csum_incr`` gives the per-segment IPv4 header checksum, and the body engine the
segment payload sum. The source MAC and VLAN check will sit in the finalize stage beside the
status decision (``TXS_SRC_DENIED``), with its registers at 0x8C0-0x8FF.

Assertions (ebt_txoff_chk)
--------------------------

Valid and payload stable until ready on meta, data, port and completion channels; port
frames continuous once started and full beats before the last; the per-frame FIFOs (parse
results, engine results, body sums, frame ends) never full on a push; the two window engines
answer together; a pending body row written within one cycle; frames in flight at most 8.

Verification
------------

``dv/unit/txoff`` (Dual) and ``dv/unit/txoff_compact`` (``-GCfgSel=1``), top ``tb_txoff``. A
behavioural reference (``txoff_ref_pkg``) written from this page parses each packet with a
plain byte loop and computes the checksums byte by byte; ``txoff_pkt_pkg`` builds packets.
Every frame on the port is compared byte for byte, every completion field is compared, the
credit count must equal the job count, and the port stream is checked for continuity and
``keep``.

- Directed (twice: at full rate, then with 20% input gaps, port ready 60%, completion ready
  70%): TCP and UDP over IPv4 with IHL 5, 10, 15 and TCP options, with every combination of
  offloads and VLAN insertion; TCP and UDP over IPv6 with 0 to 4 extension headers
  (hop-by-hop, destination, routing), with insertion, and with ``ip_csum`` (malformed);
  extension headers past the Compact window; IPv6 fragment header and IPv4 fragment;
  one and two tags present, and a tag inserted in front; UDP results of zero (FFFF) over
  IPv4 and IPv6; short frames (1, 14, 42, 59, 60 bytes, a 46-byte UDP frame) padded;
  malformed requests (ARP with ``l4_csum`` or ``ip_csum``, IHL 4, TCP data offset 4, UDP
  length mismatch, IP length beyond the frame, frame longer than the datagram, truncated
  header, insertion into a 10-byte packet); 1,518 and 1,522 bytes with and without
  insertion, 1,523 and 3,000 bytes (too long), ``tso`` at 1,054 (sent) and 1,523 bytes (too
  long); read errors (short, long, and too long); stale jobs and a flush; every length from
  1 byte to the window plus four beats.
- Random: 1,600 jobs in four phases (random gaps up to 30%, port and completion ready down
  to 20-30%), random tags, IPv4 options, IPv6 extension headers, TCP options, lengths, offload
  flags, insertion, TSO flag, read errors, stale jobs and flushes, with epoch changes
  between phases.
- Reset under traffic: reset asserted with 200 random jobs in flight under back-pressure,
  then the directed list again from the clean state; also run from random initial state
  (``+verilator+rand+reset+2``).
- Latency: 60 single frames on an idle port, including frames that end in the last window
  beat or just after it; Dual fails above 24 cycles.
- Throughput: 100 back-to-back 1,518-byte frames.

Seeds 1 to 10 pass on both configurations (and seeds 1 and 5 from random initial state).
Planted faults (no FFFF for a zero UDP result, padding not zeroed) are caught. Yosys
elaboration of ``ebt_txoff`` in both configurations finds no latch, loop or multiple driver.
Not tested here: a real txdma in front (the test's driver follows the interface), frames over
3,000 bytes, IPv6 routing headers with segments left, and coverage; timing is argued, not
measured by synthesis.
