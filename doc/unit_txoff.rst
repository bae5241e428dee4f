Transmit offload pipeline (txoff)
=================================

``ebt_txoff`` (``rtl/txoff``, one instance per port, parameters ``Cfg`` and ``Port``) takes
each job's meta and packet beats from txdma, inserts a VLAN tag when asked, builds each
segment of a large send from its context's header template, checks the source MAC and VLAN
against the function's allowed set, parses the headers, inserts the IPv4 header checksum and
the TCP/UDP checksum, rewrites the per-segment fields of a large send, pads short frames, and
stores each frame whole in the port's TX buffer before it streams to the port. It is steps 5
to 7 of the architecture's transmit path. Channels are those of :doc:`interfaces` (sections
"Transmit path", "Large sends (TSO)", "Source address check" and "Queue configuration push");
descriptor offload flags and completion status are in :doc:`host_interface`.

Files: ``ebt_txoff_pkg.sv`` (per-frame records), ``ebt_fifo_ram.sv`` (the per-frame
record FIFOs, each in one RAM), ``ebt_txoff_recq.sv`` (the parser's record queues),
``ebt_txoff.sv`` (top: route stage, header ring
writes, template writes, body rows, body checksum, credits), ``ebt_txoff_in.sv`` (input stage:
contexts, meta and beats, template RAM and injection, VLAN insertion, up to the stage register),
``ebt_txoff_parse.sv`` (parse on the streaming window beats), ``ebt_txoff_parse_ext.sv`` (one
IPv6 extension-header stage of the parse, one instance per stage), ``ebt_txoff_scan.sv`` (window sums
on the same beats), ``ebt_txoff_fin.sv`` (finalize: the header ring's RAM banks, header rows,
status, completion), ``ebt_txoff_txbuf.sv``, ``ebt_txoff_srccheck.sv`` (source address check:
lookup, answers, compare), ``ebt_txoff_chk.sv`` and ``ebt_txoff_bind.sv`` (assertions).
Checksums use ``ebt_csum`` and ``ebt_csum_incr`` (:doc:`unit_csum`). The allowed-set table
``ebt_txoff_sav`` (one instance for all ports, register target of 0x8C0-0x8FF) is its own module
in the same folder.

Ports
-----

``core_clk``, ``core_rst_n``; ``qm_all_qcfg_valid``, ``qm_all_qcfg``; ``txdma_txoff_meta_valid``,
``_ready``, ``txdma_txoff_meta``; ``txdma_txoff_valid``, ``_ready``, ``_data``, ``_keep``,
``_last``, ``_err``, ``_flush``; ``txoff_port_valid``, ``_ready``, ``_data``, ``_keep``, ``_last``;
``txoff_sav_req_valid``, ``txoff_sav_req_func``, ``sav_txoff_rsp``;
``txoff_cmpl_req_valid``, ``_ready``, ``txoff_cmpl_req``; ``txoff_txsched_credit``;
``txoff_txdma_fail_valid``, ``txoff_txdma_fail``.

Not present: ``txoff_qm_qerr_*`` (no txoff event stops a queue: malformed, too long, refused
and read error frames are dropped and the queue continues; the payload read error itself is
reported by txdma). The queue configuration push is used only to forget a large send
(below); txoff keeps no queue epochs.

Block diagram
-------------

::

   meta --> [contexts, SAV lookup] --+          template RAM (per context) --+
                                     |               ^ first segment         | continuation
   beats ---------------------------> [VLAN insert / template beats] <------+
                                              |
                                              v
                                     [SAV check, route] --+--> window beats --> parse stages
                                                        |   |  (fixed fields, 4 x IPv6 ext,
                                                        |   |   L4 fields, decision, segment)
                                                        |   |         |  beats + state
                                                        |   |         v
                                                        |   |  window sums: 2 x ebt_csum
                                                        |   |  (IPv4 hdr, L4) + parse result
                                                        |   v
                                                        |  header ring (ebt_ram_1r1w banks)
                                                        +--> body rows ---------+
                                                        +--> ebt_csum (body) -> |
                                                        +--> frame end record   |
                                                                  |             v
                                 finalize: status, checksums, header rows read from the ring,
                                           fields written at their beat and lane
                                                  |            |                |
                                      completion FIFO    reader record     TX buffer RAM
                                                                 \              |
                                                              reader --> txoff_port_*

Input and jobs
--------------

txdma decides staleness: a job of a disabled or scrubbed queue, or a later job of a queue
after its payload read error, arrives as a meta with ``flush`` set and no beats; it returns a credit and has no completion (``TXS_FLUSHED``
is therefore never produced by txoff). txoff keeps no queue epochs. A job whose last beat
carries ``flush`` (txdma flushed it after its meta: its queue was disabled or scrubbed, or its
function's reset walk ended, while its reads were walked) is dropped like a silent one: nothing
sent, no completion, no error counted. A meta with ``tso_bad`` (a large send refused by
txdma, no beats) or ``seg_end`` (the end of a failed large send, no beats) enters the pipeline
as one empty beat so that its completion keeps its place in job order; it sends nothing. The next meta is
accepted in the cycle of the previous job's last beat, so jobs follow each other without a
gap (a refused send and a continuation segment take one idle input cycle).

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
128 bytes = 8 beats, two rows) are its header window. The window beats stream, as they are
routed, into the parser (below) and into the header ring, a FIFO of 4,096 bits of beats
(Dual 8 beats, Compact 32) in which a frame uses as many beats as it has window beats, so
several short frames fit. The ring is held in ``ebt_ram_1r1w`` banks, ring beat q in bank q
mod ``HdrBanks``: Dual four banks of 2 x 512 bits (a row in one read; the RAM mapping keeps
banks this small in flops), Compact two banks of 16 x 128 bits (each a register-file tile;
two reads per row). The ring is written once per beat and read only by the finalize stage,
one group of ``HdrBanks`` beats per read (rotated to beat order: a frame may start in any
bank); a frame's beats are freed when it commits. Beats after the window (the body) are
written into the TX buffer as they arrive: beats 0 to 2 of a row wait in a three-beat stage,
the fourth completes the row into a single pending register that takes the next write slot.

Every header field the pipeline reads or writes must lie in the window: the L4 checksum field
and the minimum L4 header (TCP 20 bytes, UDP 8) through the window's end. That allows IPv4
with any options behind two VLAN tags everywhere, and IPv6 behind two tags with up to 40
bytes (Compact) or 168 bytes (Dual) of extension headers before a TCP header (56 and 184
before UDP).

Parse (ebt_txoff_parse, on the streaming beats)
-----------------------------------------------

The parser reads no stored window: each field is taken from the beat that holds it as the
window beats pass, by a compare of the field's offset with the beat's index and a lane
multiplexer of the beat's 16-bit words. The beats pass through a chain of registers, one
stage per header step, each with the frame's parse state as of that beat (the fields of the
beats so far; a field of a later beat holds an older value until its beat passes). A stage
that finds its header in a beat hands the decoded state on with that beat, so the next stage
can find its own header in the same beat one cycle later. A stage keeps what it decoded for
the frame's later beats. Every decision is taken at the window's last beat, when every field
inside the window has passed.

Only what a later stage or the window sums read per beat travels with the beats: the beat's
index, the frame's tunnel type and segment flag, and the parse state (offsets, types, the
IPv6 walk, the inner offsets). What only the decision reads waits in three record queues
(``ebt_txoff_recq``), each an ``ebt_ram_1r1w`` of ``TXOFF_REC_DEPTH`` (32) rows, one row per
frame, written as the frame's last window beat passes the stage that has the fields and read
one cycle before that beat reaches the decision (the chain never stalls, so rows are read in the order written; at
most ten frames lie between the two): the window record (job fields, window bytes, segment
fields), written as the beat is routed; the IPv4 IHL, total length and identification, written
at the fixed stage; the TCP/UDP words (UDP length, sequence number, data offset, flags),
written at the L4 fields stage. The tunnel header and the inner IPv4 length checks are
reduced to flags in the stage that reads them.

=========== ================================================================================
stage       work (beat in stage k is the beat routed k + 1 cycles before)
=========== ================================================================================
fixed       Words at offsets 12 to 30, each from the beat that holds it: EtherType at 12,
            16, 20 (up to two tags of 8100 or 88A8, L3 offset 14, 18 or 22) and the L3
            words at the three possible offsets, selected by the tag count: IPv4 version,
            IHL, total length, identification, fragment, protocol; IPv6 version, payload
            length, next header. IPv4 L4 offset = L3 + 4 IHL; the IPv6 walk starts at
            L3 + 40.
ext 1 .. 4  one IPv6 extension header per stage, from the beat holding its first word:
            hop-by-hop (0), routing (43), destination options (60): (length + 1) x 8 bytes;
            fragment (44): 8 bytes, sets fragment. A fifth extension header is not walked:
            the L4 type is then unknown. A routing header's type and segments left (the
            word at its offset + 2, from the beat that holds it: the beat of its first word
            or, when that word ends the beat, the next one) place its final destination
            (section "Routing headers") in the state from that beat on.
L4 fields   TCP/UDP words at the L4 offset + 4 (UDP length, sequence number high word),
            + 6 (low word) and + 12 (TCP data offset and flags), each from its beat; they
            travel in the beat's state to the decision.
tunnel (3)  three stages: the tunnel header and the inner headers of a tunneled frame
            (section "Tunnel offload"); a plain frame passes them with its state unchanged.
decision    At the window's last beat: IPv4 (version 4, IHL >= 5, header inside the
            window, total length >= header length; fragment if MF or offset) or IPv6
            (version 6, 40 bytes inside the window); an extension header reaching past the
            window stops the walk (malformed for l4_csum); TCP (6) or UDP (17) at the L4
            offset; TCP data offset >= 5; the minimum L4 header inside the window and inside
            the IP datagram; UDP length equal to the IP length minus the L4 offset; not a
            fragment. Field positions and the pseudo-header sum of protocol and L4 length.
segment     Segment of a large send (values unused for a packet): the rewritten IPv4
            total length or IPv6 payload length, identification + k, sequence number +
            ``seg_off`` and the one's-complement sum of the segment's total length and
            identification, at once into their own FIFO of the window sums. The header
            check, the flags and the sum of the template's total length and
            identification are taken at the decision, whose record (checksum enables,
            malformed, offsets, datagram end, inner positions and fields as written, and
            these) goes at once into the decision FIFO of the window sums. From the
            decision on, only the fix sums travel down the stages.
fix 1, 2    The sum of the values the window's L4 sum leaves out: the pseudo-header sum and,
            for a segment over TCP, its sequence number words and flags (two adder levels).
=========== ================================================================================

A beat enters the fixed stage one cycle after it is routed and leaves for the window sums
nine cycles after (after the three tunnel stages of section "Tunnel offload", which every
frame passes); the parse result is ready 14 cycles after the window's last beat is routed.
One beat per cycle, no stall.

Offload decisions:

- ``ip_csum``: the frame must be IPv4 as above, else MALFORMED (also on IPv6).
- ``l4_csum``: the frame must be IPv4 or IPv6 with TCP or UDP as above, else MALFORMED. The
  L4 checksum covers the pseudo-header and the L4 bytes up to the IP length (never bytes
  after the datagram). The IP datagram must end inside the frame; a frame longer than the
  window must end exactly with the datagram (its body is summed to the frame end), else
  MALFORMED. A shorter frame may carry bytes after the datagram (host padding); they are
  excluded. The IPv6 pseudo-header uses the final destination (section "Routing
  headers"); a routing header with segments left whose final destination the offload does
  not take makes the request MALFORMED.
- Without offload flags, nothing is required: any frame (non-IP, runt) is sent as it is.
- The checksum field's old contents are ignored (treated as zero) and overwritten.

Routing headers
---------------

The pseudo-header of TCP and UDP over IPv6 carries the final destination (RFC 8200,
"Internet Protocol, Version 6 (IPv6) Specification", section 8.1); at the originating node,
with a routing header, that is the last address the routing header lists. The walk reads
each routing header's type and segments left (bytes 2 and 3, RFC 8200 section 4.4):

- Segments left 0, any type: the routing header is ignored (section 4.4) and the IPv6
  header's destination is the final one.
- Type 2 (Mobile IPv6, RFC 6275, "Mobility Support in IPv6", section 6.4) with Hdr Ext Len
  2, and type 4 (Segment Routing Header, RFC 8754, "IPv6 Segment Routing Header (SRH)",
  section 2) with Hdr Ext Len 2 or more, segments left not zero: the final destination is
  the 16 bytes at routing header + 8 (type 2: the home address, its only address; type 4:
  Segment List[0], which holds the last segment of the path).
- Any other routing header with segments left not zero (type 0, deprecated by RFC 5095;
  type 3, whose addresses are compressed, RFC 6554; any other type; a type 2 of another
  length; a type 4 without an address), or a second routing header with segments left not
  zero (RFC 8200 section 4.1 allows one): no pseudo-header the offload can build. A packet
  asking ``l4_csum`` (or a tunnel request over it) is MALFORMED; a large send's first segment
  fails the header check (``TXS_TSO_BAD``). Nothing is sent with a checksum known to be
  wrong.

The same rule holds for a packet, for every segment of a large send (their checksums use the
template's pseudo-header) and for a tunneled packet's outer IPv6 header (the outer walk is
this walk); the inner headers of a tunnel are not walked, so an inner routing header leaves
the inner L4 type unknown (an inner request is MALFORMED). The final destination can lie
beats after the IPv6 header, and after its destination field, whose bytes the window sums
see first: they therefore sum the header's destination apart (on the IPv4 header engine,
which has no IPv4 header to sum on an IPv6 frame) and the final destination, when the walk
has found one, on the L4 engine as the state of its own beats says. At the engines' answer
the result register adds the header's destination to the L4 sum only when no final
destination was found (a three-input one's-complement add: a carry-save level before the
register's end-around add). No second pass over the frame, no search, no stage of its own,
so no added latency.

Checksums
---------

The window sums (``ebt_txoff_scan``) take each window beat as it leaves the parser's walk,
with the frame's parse state as of that beat, into two ``ebt_csum`` engines with byte masks
from that state: the IPv4 header (its checksum field excluded) and the L4 window part plus
the pseudo-header addresses (IPv4 bytes 12-19 of the IP header; IPv6 its source, bytes
8-23, and a routing header's final destination, the header's destination, bytes 24-39,
being summed on the IPv4 header engine and added at the answer when there is none: section
"Routing headers"), with the L4 checksum field excluded and, for a segment over TCP, the
template's sequence number and flags excluded. Every byte a mask selects lies after the fields that place it (tags, IHL,
IP length, the extension headers' lengths, the next header), so the state of its own beat
decides it; bytes after the IP datagram's end or past the beat's bytes are excluded. The
frame's parse result is delayed to the engines' answer (Dual one cycle, Compact none) and
joins the sums in a register that also adds the parser's sum of the excluded values (the
pseudo-header protocol + length, the segment's sequence number and flags) and, on IPv6
without a final destination in a routing header, the header's destination to the L4 sum: the
window sums are ready ``csum_latency`` + 1 cycles after the last window beat left the walk
(Dual 7, Compact 6), in order, into the sums FIFO (used directly when it holds nothing). The
frame's decision waits in the decision FIFO from the decision on (five cycles or more before
its sums), a segment's rewritten fields in theirs from the cycle after; the finalize stage
takes the three heads together as the frame's window result. The three FIFOs, and the frame
end FIFO, are ``ebt_fifo_ram`` instances: an ``ebt_ram_1r1w``
of ``TXOFF_REC_DEPTH`` (32) rows, the smallest register-file macro, of which the frames in
flight use ``TXOFF_MAX_FRAMES`` (8), with the RAM's read data as the output word (it holds
until the next read, so no word is kept in flops; the next word is read in the cycle the
head pops); a word written into an empty FIFO is at its output two cycles later. Bytes are
selected for the engines by splitting each range boundary into its beat and lane: a byte
lies at or after the boundary when its beat is after the boundary's, or is that beat and its
lane is at or after the boundary's lane; one compare of the beat index and one decode of the
lane per boundary, not a magnitude compare per byte and boundary. A third engine sums the
body beats (the whole beat up to the frame's last byte) as they stream; a frame without body
gives it one empty beat, so every frame has one body sum, in order. All
offsets are even, so no byte swap is needed. The finalize stage adds window and body L4 sums,
then inserts ``~sum`` (TCP/UDP; a UDP result of 0000 is sent as FFFF) and ``~sum`` of the
IPv4 header, in network byte order. One's-complement sums are exact under this reordering:
the pseudo-header sum is never zero, so no result takes the other representation of zero.

Header rows
-----------

The finalize stage reads a frame's header rows from the ring: the first group of beats in
the cycle the frame's three records join, the row's further groups (Compact) in the next
cycles, the next row's first group in the cycle the previous row is written. The groups
before the last wait in a staging register; the last is used from the RAM output. Each field
it writes (IPv4 total length or IPv6 payload length, identification, header checksum; TCP
sequence number words, flags; TCP/UDP checksum) has an enable, its frame offset and its value;
each 16-bit word of the row takes the field whose offset is its own in the row being
written (the IP fields can lie only in bytes 16 to 33, the L4 fields only from byte 38; at
most one field lies in a word). A header row is written into its reserved TX buffer row one
cycle after the join on Dual, two on Compact (a segment over IPv4 waits for the incremental
update: two cycles).

Status and drops
----------------

In this order of precedence: a job with ``flush`` on its last beat and a segment of a
forgotten send (silent drop, no completion); a segment of a failed send (silent drop; the
send's last job takes the failed segment's status); ``err`` on the last beat: ``TXS_RD_ERR``; more than 1,522 bytes after VLAN
insertion (``Cfg.max_frame_bytes``): ``TXS_TOO_LONG``; a ``tso_bad`` meta: ``TXS_TSO_BAD``;
a packet with a malformed header for a requested offload: ``TXS_MALFORMED``; source address
check failed (a packet or a first segment): ``TXS_SRC_DENIED``; a first segment failing the
large-send header check: ``TXS_TSO_BAD``; else ``TXS_OK``. A dropped frame is never sent in
any part: its header rows are not written and its TX buffer rows are released in order by
the reader without output. Rows beyond the maximum frame's are never written. A job with
``tso`` set but no ``seg`` (not a large send for txdma) is a packet: it is sent as one frame
when it fits 1,522 bytes and dropped as ``TXS_TOO_LONG`` otherwise. Frames shorter than 60
bytes are padded with zeros at the reader (the padding is outside every checksum).

Completions and credits
-----------------------

One completion request per packet and one per large send, in job order, when the frame (the
send's last job: its last segment, or the end txdma sends for a failed send) is committed to
the TX buffer (all rows written) or dropped: ``rx`` 0, the job's ``qid``,
``func``, ``epoch``; entry ``ebt_tx_cmpl_t`` with phase 0, ``desc_idx`` = ``first_idx``,
``desc_count`` and status. A four-entry FIFO drives ``txoff_cmpl_req``. No read of the
packet's or send's buffers is outstanding or still to come then: txdma sends a job's data,
and the meta of a job without data, only once the reads of that job and of the earlier jobs
of the port are answered, and ends a failed send before reading more of it (interface page,
"Large sends"), so a completion never precedes a payload read of what it gives back. A job
that is not completed (flushed, forgotten, a failed send's segment) is not counted as a TX
error either, since the error count is taken from the completions.

One credit per job on ``txoff_txsched_credit``, at most one pulse per cycle, returned in job
order (the order of the metas, flush metas included); txdma's reset-drain count relies on
that order (transmit DMA reader page, section "Function-level reset"). A job is done:

- a flush meta: when its meta is taken;
- any other job (a packet, a segment, a refused or silently dropped one): when the TX
  buffer reader has released its frame record (the last beat of a sent frame leaves on the
  port, or the reader takes a dropped frame's record, its rows freed) and, if the job has a
  completion request, cmpl has taken that request from the FIFO (``txoff_cmpl_req_valid``
  and ``_ready``; a request of a function in reset is taken at once and discarded). The
  reader takes the records in job order, behind the frames still leaving before them.

The credit is what every acknowledgement of the job's queue waits for: txsched's drain of a
disabled queue (and so qm's drain request to cmpl, completion engine page, "Drain") and
txdma's reset-drain work count (``txdma_fm_tx_busy``). Since a job's credit follows cmpl's
acceptance of its completion, the completion is in cmpl's state pipeline ahead of the
queue's drain operation, and a function's reset drain never ends while a completion of the
function still waits in the FIFO behind another function's request: it is taken, and
discarded as a dead request, while the reset is active. While cmpl has no room, credits of
completing jobs wait; cmpl's room depends only on its own write path, never on txoff's
credits, so they always come back.

A job-order FIFO of ``Cfg.tx_jobs_port`` one-bit entries (flush or not) is written with each
meta; jobs in txoff never exceed the scheduler's credits, so it never refuses a meta
(asserted). A commit-order FIFO of as many one-bit entries (the frame has a completion
request) is written when the finalize stage commits a frame; a count (up to
``Cfg.tx_jobs_port``) holds the frames the reader has released, another the completion
requests cmpl has taken, whose credit has not yet been returned. The job-order FIFO's head
returns its credit when it is a flush entry, or when it is another job, the release count
is not zero and either the commit-order FIFO's head says the frame has no completion
request or the taken count is not zero (the counts and the commit-order FIFO then drop by
one). Frames commit (and push their completion requests), are released and have their
requests taken in job order, so the oldest unit of each count belongs to the head job. A
flush meta's credit therefore waits for every earlier job of the port, and a dropped job's
for the earlier frames still leaving (at most the TX buffer's contents at line rate, the
port term of the function manager page's reset length bound) and the earlier completion
requests still waiting for cmpl. The pulse comes from flops (FIFO heads and counts): a
release, a take or a flush meta in cycle ``t`` gives its credit at ``t + 1`` at the
earliest. Cost per port: 2 x ``Cfg.tx_jobs_port`` flops of the two FIFOs, their pointers
and two counts (6 bits each on Dual, 4 on Compact).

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
- Per-frame limits: one header-row write per frame on Dual (one write slot per two cycles;
  the row's read is issued at the join, so a frame takes two cycles in the finalize stage),
  two reads and one write slot per header row on Compact, eight frames between window
  capture and commit. Parse and window sums take the beats as they are routed and never
  stall. Dual frames of one beat (up to 64 bytes) pass at one per two cycles, above the
  100 Gb/s rate of 64-byte frames (one per 3.4 cycles).
- Input bubbles: one cycle when VLAN insertion makes a job one beat longer, one per
  continuation segment (the template read) and one per refused send.

Latency
-------

Last beat in to frame valid at the port, idle port (measured over the test's frame mix): on
the RTL of commit 924d527 Compact at most 24 cycles (``make build/unit/txoff_compact/result``,
seed 1); on the RTL of commit 359cb74 (seed 1, built without coverage) Dual at most 21
cycles, Compact 23. The unit test fails any frame or segment above 24
cycles on every run. Path for a frame ending in its last window beat on
Dual: VLAN and route registers 2, parse stages to the window sums 9, checksum engine 6,
result register 1, finalize join 0 (the row read issued), row from the RAM output 1, header
row write slot 0-1, reader read slot and RAM 1-2 (the first row goes to the port straight
from the RAM output, a RAM-to-output path of a row multiplexer and the padding mask). A
longer frame's header is final earlier; its body sum is final 6 cycles after its last beat.

Timing (500 MHz)
----------------

Measured with ``nice -n 10 make synth SYN_CFG=compact SYN_UNIT=txoff SYN_THREADS=2`` (and
``SYN_CFG=dual``): the unit alone (one port) with the configuration's parameters, slow
corner, ideal clocks, 20% of the 2.0 ns period as input and output delay on every port; WNS
as synthesized (OpenSTA, high-fanout nets unbuffered) and after fanout buffering
(``repair_design -pre_placement``, fanout 16, wire load models, no placement), the second
being the one that says whether the logic depth fits. Cells, flops, macros and area as
synthesized (cells after buffering in brackets), on commit a86619e (this version's RTL but
for the input stage, which on this version keeps a large send across an error stop).

============ ========= ========= ================= ====== ====== =========
config       WNS ps    WNS ps    cells             flops  macros area um2
             synth.    buffered
============ ========= ========= ================= ====== ====== =========
Dual         +442.5    +397.3    157,601 (176,286) 24,103     30 46,730
Compact      +696.7    +637.1    51,720 (58,514)    7,665     31 11,841
============ ========= ========= ================= ====== ====== =========

Both configurations meet the 2.0 ns core clock with more than 300 ps after buffering. On
Dual the worst path runs from the ``txdma_txoff_keep`` input through the beat's byte count (a
sum of the 64 keep bits) into the stage register's byte count ``fb_nb``; the extra-beat test
of an inserted tag reads keep bit ``BeatBytes`` - 4 (a job that inserts a tag is a packet or
a first segment, whose keep is contiguous from lane 0: asserted), so that sum does not reach
the source-check request ``txoff_sav_req_valid``. On Compact that path is the worst as
synthesized; after buffering the worst is the TX buffer reader's record (its frame length)
through the padding compare into ``txoff_port_keep`` (+637.1 ps), then the inner header
stage's offset compare from the beat index into the state register and the template's
length and identification sum from the IPv4 record queue's RAM into the decision FIFO
(+655.7 ps).

Size
----

Each Compact unit must lay out alone on the project's machine: at most 60,000 cells as
synthesized (implementation page, "Size of Single-25G Compact"); Compact txoff is 51,720
(section "Timing"). What keeps it there:

- Per-frame records in register-file macros: the decision, segment values, window sums and
  frame end FIFOs are ``ebt_fifo_ram`` instances (a RAM each, the read data as the output
  word), and the window record, the IPv4 words and the TCP/UDP words that only the decision
  reads wait in three record queues (sections "Parse" and "Checksums"). A segment's header
  check, flags and template sum of total length and identification are taken with the
  decision into its FIFO; the rewritten lengths, identification, sequence number and the
  segment's sum go from the segment stage into their own FIFO, read with the decision; only
  the fix sums travel down the later stages with the beats, and the sums FIFO holds only
  the four sums. The tunnel header and the inner IPv4 length checks are reduced to flags
  where they are read. The 31 macros take 4,794 um2.
- No second copy of what a register already holds. The TX buffer reader's two-row output
  buffer keeps its head row in a register and the next row in the RAM's output, which holds
  it until the next read (no read is issued while two rows are held). A completed body row
  is written within two cycles, before the next row's beats 1 and 2 reach the stage, so only
  its beat 0 and its completing beat are kept apart from the stage. The route stage keeps of
  a frame's first beat only the two job fields that differ from the later beats' (the
  source check result and the runt flag). The source check answers wait in a two-entry
  FIFO: at most two lookups are unused at a time, the one of a first beat waiting in the
  stage register and the one of the job behind it, whose beats can enter only once that
  first beat has routed. The answers stay in flops (an answer must be usable in the cycle
  it arrives), and so does the completion FIFO (a RAM would put each request out a cycle
  later).
- Decodes instead of arithmetic per lane or word: the window masks split each range
  boundary into its beat and lane (a compare of the beat index and a lane decode, no
  subtraction per boundary), and the header row writer places each field from one decode
  of the offset it is placed from (the L3 offset's three values, the L4 offset, the two
  inner checksum positions).

Each stage of the parse chain exists once and extracts its fields from the beat by offset
compare: the inner header stages read offsets that only the outer walk gives, so one set of
stages used for both layers would need every beat to pass it twice (half the beat rate).
The window sums and the body sum take the same beats in the same cycles, so each has its
engine, with one exception: with beats of 16 bytes (Compact) the outer and inner IPv4
headers never share a beat (the inner header starts at least 30 bytes after the last byte
the outer engine sums: outer UDP 8, tunnel header 8, inner Ethernet 14), so one engine sums
the outer range as the frame's first part, up to the beat holding its last byte (known from
the fields of beat 1 on), and the inner range as the rest of the window; the first part's
result waits in a register for the window's and both join the sums in the same cycle as
from two engines (asserted: neither part's bytes in the other's beats). Compact has four
engines, Dual five.

Large sends (segmentation)
--------------------------

A large send arrives as one job per segment (``seg`` set), in job order, possibly interleaved
with other jobs of the port. Its first segment (``seg_first``) carries ``hdr_len`` header
bytes and ``mss`` payload bytes (fewer if it is also the last) from lane 0; a continuation
carries only its payload, from lane ``lane`` = (``hdr_len`` + 4 with ``vlan_ins``) mod the
beat's bytes.

Contexts
  ``Cfg.tso_ctx`` per port (Dual 16, Compact 2). Per context: the header template, one header
  window of beats as sent (after VLAN insertion), in one ``ebt_ram_1r1w`` of ``tso_ctx`` x
  window beats (Dual 64 x 512 bits = 32 Kbit, Compact 16 x 128 bits); a live bit and the
  send's queue (flops, at the input); a failed bit (flops, in the finalize stage). The
  template is written from the first segment's window beats as they are routed, no earlier
  than its first beat. The positions and values each segment needs (L3 and L4 offsets,
  IPv4 or IPv6, the template's identification, sequence number and flags, the template's
  IPv4 header sum, the pseudo-header parts) are not stored: the parse and the window engine
  derive them again from the template beats of every segment as they stream, in the
  pipeline that every frame passes anyway. ``first_idx`` and ``desc_count`` come with every
  segment's meta.

Continuation segments
  The input sends the template's whole header beats ((``hdr_len`` + 4 with ``vlan_ins``) /
  beat bytes of them) into the VLAN stage register without taking input, then one beat
  whose bytes below ``lane`` come from the template and the rest from the first payload
  beat; later payload beats pass unchanged. The template RAM is read one beat ahead; the
  first read waits one cycle after the meta (the first segment's last header beat may be
  written in the meta's cycle; a read of the word being written would return the old one).
  From there on the segment is a frame like any other: window, parse, window sums, body sum.

Per-segment rewrites (first segment included)
  IPv4 total length or IPv6 payload length = segment length - L3 offset (- 40); IPv4
  identification + k (``seg_idx``); TCP sequence number + ``seg_off``; FIN and PSH kept only
  on the last segment, CWR only on the first. The parse treats a segment's datagram as ending
  at the segment's end, so the pseudo-header carries the segment's TCP length. The L4 window sum
  leaves the template's sequence number and flags out and the parser's fix-up sum adds the
  segment's; with the
  segment's payload sum from the body engine, the finalize stage inserts the TCP checksum. The
  IPv4 engine sums the template's header (checksum field excluded): its complement is the
  template's checksum HC, and the finalize stage applies the incremental update of the FPGA
  TCP/IP checksum paper (section on checksum incremental update), HC' = ~(~HC + ~m + m'),
  with ``ebt_csum_incr``, m the one's-complement sum of the template's total length and
  identification and m' that of the segment's (two 16-bit fields changed at once are one
  change of their sum). The update takes two cycles after the join, so a segment's first
  header row (which holds the field) is written two cycles later than a packet's. A large
  send implies both checksums (the IPv4 one on IPv4), whatever ``ip_csum`` and ``l4_csum``
  say. The finalize stage patches all rewritten words into the header rows.

Checks and completion
  The first segment is parsed like a packet and checked: TCP over IPv4 or IPv6 (four
  extension headers at most, no routing header with segments left whose final destination
  the offload does not take: section "Routing headers"), not a fragment, the header inside
  the window, the TCP header
  ending at ``hdr_len`` (+ 4 with ``vlan_ins``); else ``TXS_TSO_BAD``. Its source address
  check covers the whole send. A segment that fails (a first segment by a read error,
  source denied or the header check; a continuation by a read error) sets the context's
  failed bit and keeps its status; a first segment that fails and does not end the send is
  reported to txdma at its commit (``txoff_txdma_fail``: the context and the segment's
  ``seq``), so that txdma ends the send at its next cut. A later segment of a failed send is
  dropped silently (nothing sent, credit returned); the send's last job, its last segment
  or the end that txdma sends in its place (meta ``seg_end``, one empty beat), completes it
  with the kept status. By then every read of the send is answered (section "Completions and
  credits"), which the failing segment's commit does not guarantee: txdma has cut and
  issued the reads of later segments before the failure is known. The send's last segment,
  when nothing failed, completes it with ``TXS_OK`` when it is committed. The failed bit and
  status are read at the join as they will be after the frame committing in the same cycle.

Context reuse and forgetting
  A new send may take a context right after the old send's last segment: the old segment's
  template reads end before its last beat enters, and the new send writes the template at
  its first segment's routed beats, strictly later. A ``QOP_DISABLE`` or ``QOP_SCRUB`` push
  of a send's queue clears the context's live bit: a later continuation of it (not a flush)
  is dropped silently without template reads; segments accepted before the push finish
  normally. A ``QOP_STOP`` push forgets nothing: the send's remaining segments, or the end
  of a failed send, still arrive and complete it, with the status of its segments.

Throughput and latency of segments
  A continuation costs one input cycle more than its beats (the template read). The unit
  test's 64 KB send at MSS 1460 (45 segments, port always ready) took 24 cycles per segment
  on Dual (the port's line rate is one 1,514-byte segment per 61.5) and 95 on Compact (line
  rate 246); last beat in to the segment's frame valid at the port was at most 15 cycles on
  Dual and 23 on Compact. The incremental update adds up to two cycles to a segment whose
  header is final last (a short final segment).

Source address check
--------------------

At each meta that needs a check (a packet or a first segment) txoff sends
``txoff_sav_req_valid`` with the job's function; the answer (``ebt_sav_entry_t``) arrives
``SAV_LAT`` (2) cycles later, which is no later than the job's first beat can reach the route
stage, and waits in order in a two-entry FIFO (used directly when it arrives in that cycle;
at most two lookups are unused at a time, section "Size").
On the frame's first beat as sent (after VLAN insertion), with ``enable``: the source MAC
(bytes 6-11, network order, as the entry's 48-bit value) must equal a valid entry; if bytes
12-13 are 8100 or 88A8, the outer VLAN ID (low 12 bits of bytes 14-15) must equal a valid
entry, else ``untagged_ok`` must be set; a frame shorter than 14 bytes, or tagged and shorter
than 16, fails. A failure is ``TXS_SRC_DENIED`` (after the malformed check for a packet,
before the header check for a large send): nothing is sent.

Tunnel offload
--------------

VXLAN and GENEVE transmit offload of packets is built as described here; the descriptor
fields, statuses and protocol references are in the host interface page, section "Tunnel
offload fields". Two parts of the feature are not yet built (end of this section): the
tunnel window larger than the plain window, and the segmentation of tunneled large sends.
txoff reads no new register: the descriptor's ``tun`` says what follows the outer UDP header,
so the ports' tunnel UDP ports (classifier page) are used only on receive.

Meta
  ``ebt_tx_meta_t`` carries ``tun`` (2 bits: 0 none, 1 VXLAN, 2 GENEVE, 3 reserved),
  ``iip_csum`` and ``il4_csum``; ``hdr_len`` is 9 bits (bytes: txdma decodes the tunnel
  layout's ``hlen2`` x 2, and ``mss`` from 14 bits; transmit DMA reader page, "Descriptor
  decode"). ``ip_csum`` and ``l4_csum`` keep their names and mean the outer checksums of a
  tunneled packet. txdma refuses a tunneled large send (``tso_bad``) whose header is below
  104 bytes or beyond the tunnel window as built, or whose ``tun`` is 3. The job record and
  the window record of each frame carry ``tun`` and the two inner requests to the parser.

Header window
  A tunneled frame has the same header window as a plain one (Dual 256 bytes, Compact 128;
  "Header window and ring"), so the ring, the template RAM, the rows written per frame and
  the plain frames' decisions are the same for both. Every header field the tunnel offload reads or
  writes must lie in that window; a tunneled packet that asks for a checksum and whose
  headers reach past it is MALFORMED.

Parse chain (outer and inner headers on the streaming beats)
  The plain frame's stages parse the outer headers (fixed: outer Ethernet, tags, L3
  words; ext 1 to 4: outer IPv6 extension headers; L4 fields, whose three words travel
  in the beat's state to the decision). Three stages follow the L4 fields, each with the
  same structure as the others: a field is taken from the beat that holds it by a compare
  of its offset with the beat's index and a multiplexer of the beat's 16-bit words, and the
  decoded state travels with the beat.

  =========== ================================================================================
  stage       work (a frame whose meta has ``tun`` 1 or 2; any other frame passes with its
              state unchanged)
  =========== ================================================================================
  tunnel      only when the outer walk ended at UDP: the tunnel header at T = outer L4 + 8:
              the word at T (VXLAN flags byte; GENEVE version and Opt Len) and at T + 2
              (GENEVE Protocol Type). Inner Ethernet offset E = T + 8 (VXLAN) or T + 8 + 4 x
              Opt Len (GENEVE): one add. A flag in the state marks E valid from the beat
              holding T on (cleared at the frame's first beat), so no inner field is taken
              from a beat before E is known.
  inner fixed the nine words at E + 12 to E + 28: one tag of 8100 or 88A8 (inner L3 offset
              I = E + 14 or E + 18) and the inner L3 words at both possible offsets, selected
              by the tag: IPv4 version, IHL, total length, identification, fragment,
              protocol, header checksum; IPv6 version, payload length, next header. Inner L4
              offset I + 4 IHL or I + 40 (no inner extension headers).
  inner L4    inner TCP/UDP words at inner L4 + 4 (UDP length), + 12 (TCP data offset) and
              the checksum field (+ 16 TCP, + 6 UDP), registered with the beat into the
              decision.
  decision    as built for the outer headers, plus for a tunneled frame: the outer walk at
              UDP with the outer rules of a plain UDP frame (not a fragment, UDP length equal
              to the IP length minus the L4 offset), the tunnel header as requested (VXLAN I
              flag; GENEVE version 0 and Protocol Type 6558), E + 14 inside the window and
              the outer UDP datagram; for ``iip_csum`` an inner IPv4 header (IHL >= 5,
              inside the window, total length >= header length); for ``il4_csum`` inner TCP
              or UDP over IPv4 or IPv6 with the plain rules (minimum header inside the
              window and the inner datagram, data offset >= 5, UDP length), not a fragment,
              and the inner datagram ending with the outer one. The inner pseudo-header sum
              of protocol and length, the positions of both inner checksum fields, and their
              values as written.
  =========== ================================================================================

  The chain has three stages for the tunnel and inner headers, for every frame: a beat
  leaves for the window sums nine cycles after it is routed, and the parse result is ready
  14 cycles after the window's last beat. One beat per cycle, no stall. The
  window sums take the beats after the inner fixed stage, so every inner range is placed by
  fields of earlier beats or of the same beat, as for the outer ranges.

Offload decisions of a tunneled frame (``tun`` != 0)
  - A request is any of ``ip_csum``, ``l4_csum``, ``iip_csum``, ``il4_csum``. ``tun`` = 3 is
    MALFORMED with or without a request; ``tun`` 1 or 2 without a request is sent as it is.
  - With a request, the frame must parse as the requested tunnel (above), else MALFORMED.
  - ``ip_csum``: outer IPv4 (else MALFORMED); ``l4_csum``: the outer UDP checksum over the
    outer pseudo-header and the whole outer datagram, the inner checksums as inserted, 0000
    sent as FFFF; without ``l4_csum`` over outer IPv4 the outer UDP checksum field is
    written 0000; over outer IPv6 an inner request without ``l4_csum`` is MALFORMED, and
    otherwise the field stays as written.
  - ``iip_csum``: inner IPv4 (MALFORMED on inner IPv6 or without a valid inner header);
    ``il4_csum``: inner TCP or UDP as above (0000 sent as FFFF for UDP), else MALFORMED.
  - Lengths: with ``l4_csum`` or ``il4_csum`` the outer datagram must end inside the frame,
    and a frame longer than the window must end exactly with it (its body is summed to the
    frame end), else MALFORMED, as for a plain frame.

Two checksum layers (``ebt_txoff_scan``, ``ebt_txoff_fin``)
  Four window sums take each window beat as it leaves the walk, each with its own byte mask
  from the beat's state. Plain frames use the first two only (the inner masks are empty).
  Each has its ``ebt_csum`` engine, except on Compact, where the outer and inner IPv4 header
  sums share one (section "Size").

  =================== =========================================================================
  engine              bytes summed
  =================== =========================================================================
  outer IPv4 header   as built (outer header, its checksum field excluded)
  outer L4 window     as built ([outer L4, outer datagram end) in the window, the outer
                      pseudo-header addresses, the checksum field excluded), and for a
                      tunneled frame both inner checksum fields excluded wherever the parse
                      places them inside the outer datagram (whether they are inserted is
                      decided only at the window's last beat)
  inner IPv4 header   [I, I + 4 IHL), its checksum field excluded
  inner L4 window     [inner L4, inner datagram end) in the window and the inner
                      pseudo-header addresses, its checksum field excluded
  =================== =========================================================================

  The body engine is not duplicated: every body byte lies in both datagrams (a tunneled
  frame longer than its window must end with its inner and outer datagrams), so the one
  body sum is added to both L4 layers. The scan's result register adds the inner
  pseudo-header sum (protocol and length) to the inner L4 sum, as it adds the outer one.
  The finalize stage computes, from the join:

  1. inner IPv4 header checksum ``~sum`` of the inner engine;
  2. inner L4 checksum ``~(inner window + inner fix + body)``, 0000 sent as FFFF for UDP;
  3. outer UDP checksum ``~(outer window + fix + body + F_iip + F_il4)``, 0000 sent as
     FFFF, where each F is the inner field as sent: the inserted value, or the field as
     written where the window sum left it out and it is not inserted (zero where it was not
     left out); two registered ``ones_add16`` levels after the join;
  4. outer IPv4 header checksum ``~sum``, as built.

  A tunneled packet's header rows are written three cycles after the join (a plain packet's
  one on Dual, two on Compact). All ranges start on even frame bytes (every tunnel, option
  and header length is a multiple of 2), so no byte swap is needed. Each word of a header
  row takes the one field whose offset is its own: outer IP fields lie in bytes 16 to 33,
  outer L4 fields from byte 38, the inner checksum fields from byte 74 (the shortest
  tunnel: 14 + 20 + 8 + 8 + 14 bytes to the inner IPv4 header, + 10).

Status, drops and the source check
  Precedence as in "Status and drops"; a failed tunnel parse is MALFORMED exactly where a
  plain frame's is. The source address check is a plain frame's and reads the frame's first beat,
  which is the outer header: outer source MAC and outer VLAN. The inner Ethernet addresses
  and tag are not checked.

Tunneled large sends (not yet built)
  A large send with ``tun`` != 0 that passes txdma's limits reaches txoff as segments; its
  first segment fails the large-send header check (the L4 header after the outer IP header
  is UDP, not TCP, and the check requires ``tun`` = 0), so the send fails there: its
  later segments are dropped silently, txdma ends it, and it completes with ``TXS_TSO_BAD``
  at its last job. Nothing is sent. The
  segmentation specified below is not built.

Not yet built (specification)
  - Tunnel window: ``TunWinBytes`` Dual 512 bytes (8 beats, two TX buffer rows), Compact
    256 bytes (16 beats, four rows) for a frame with ``tun`` != 0, known from the meta at
    the frame's first beat; the header ring doubled (Dual 16 beats, four banks of 4 x 512
    bits; Compact 64 beats, two banks of 32 x 128) so that two whole tunnel windows fit
    beside the frame being finalized; the template RAM one tunnel window per context (Dual
    128 x 512 bits, Compact 32 x 128); frame offsets of 10 bits.
  - Per-segment rewrites of a tunneled large send, from the template and the segment's
    ``seg_idx`` (k), ``seg_off`` and length L (after VLAN insertion): outer IPv4 total length
    L - outer L3, identification + k, header checksum by incremental update; or outer IPv6
    payload length L - outer L3 - 40; outer UDP length L - outer L4; outer UDP checksum
    (requested) or 0000 (IPv4, not requested); inner IPv4 total length L - I, identification
    + k, header checksum by incremental update in a second ``ebt_csum_incr``; or inner IPv6
    payload length L - I - 40; inner TCP sequence number + ``seg_off``, flags (FIN and PSH
    on the last segment only, CWR on the first only), checksum over the inner pseudo-header
    with the segment's inner TCP length. The outer UDP source port, the tunnel header and
    the options are copied from the template unchanged. The outer window sum then also
    leaves out the template's outer UDP length, inner total length, identification,
    sequence number and flags, and the fix stages add the segment's.
  - First-segment check: the requested tunnel as in the decision stage, inner TCP over
    inner IPv4 or IPv6, neither layer a fragment, the whole header inside the tunnel window,
    the inner TCP header ending at ``hdr_len`` (+ 4 with ``vlan_ins``), and ``l4_csum`` over
    outer IPv6; else ``TXS_TSO_BAD``.
  - Targets: a tunneled 64 KB send at MSS 1,410 (104-byte header, 1,514-byte segments, 24
    beats as a plain 1,460 segment) with its first beat within 1,200 core cycles of the
    doorbell if last beat to segment valid stays within 24 cycles (the built 15 on Dual,
    plus three parse stages, plus the two finalize cycles), the rest at line rate;
    continuations cost their template beats plus one input cycle.
  - Resources still to add: 4,096 bits of header ring, the doubled template RAM (Dual 32
    Kbit, Compact 2 Kbit) and one ``ebt_csum_incr``.

Assertions (ebt_txoff_chk)
--------------------------

Valid and payload stable until ready on meta, data, port and completion channels; port
frames continuous once started and full beats before the last; keep contiguous from lane 0
on the beats of a job that inserts a tag (the input stage's extra-beat test reads one keep
bit); the per-frame FIFOs (decisions, segment values, window sums, body sums, frame ends,
source check answers) never full on a push; the window engines answer together, with the
frame's delayed parse result, and a segment's rewritten fields are there with them; a shared
outer and inner IPv4 header engine finds neither part's bytes in the other's beats; a
pending body row written within one cycle; frames
in flight at most 8. Large sends: template reads only for a continuation that found its
context live at its meta; a continuation's lane equal to its header length (+ 4) modulo the
beat; one completion per send; never more credits returned than jobs taken; the job-order
FIFO never full on a meta, the commit-order FIFO never full on a commit, the released-frame
count never past the committed jobs, the taken count plus the requests still in the FIFO
equal to the committed jobs with a request and not yet credited, a take only of a request
pushed, and a credit of a job that is not a flush only with a released frame counted and,
for a job with a completion request, a taken request counted (``ebt_txoff_credit_chk``). Source check:
the answer is there whenever a first beat that needs it waits at the route stage. Send
ends: a large send's completion only at its last job; the end of a failed send
(``seg_end``) completes it with a failure status; a failure report only at the commit of a
failed first segment that does not end its send; no completion for a job that ends with
``flush`` (valid only on a last beat, never with ``err``). Each
``ebt_fifo_ram`` carries the common FIFO checker (``ebt_fifo_chk``, bound in
``ebt_txoff_bind``): output stable while stalled, fill level within its depth and tracking
pushes and pops, not ready when full, not valid when empty.

Verification
------------

``dv/unit/txoff`` (Dual) and ``dv/unit/txoff_compact`` (``-GCfgSel=1``), top ``tb_txoff``. A
behavioural reference (``txoff_ref_pkg``) written from this page and the interface page
parses each packet with a plain byte loop and computes the checksums byte by byte (the
IPv6 pseudo-header over the final destination its own walk finds); for a
large send it cuts the segments as txdma presents them and builds every segment frame from
scratch (lengths, identification, sequence number, flags, and both checksums recomputed in
full, so the incremental update is checked against an independent computation);
``txoff_pkt_pkg`` builds packets; the test answers the source check lookups from its own
table ``SAV_LAT`` cycles later. Every frame on the port is compared byte for byte, every
completion field is compared, the credit count must equal the job count, and the port
stream is checked for continuity and ``keep``. Like the scheduler, the test keeps at most
``Cfg.tx_jobs_port`` jobs in txoff (a meta is offered only while one more fits), which the
job-order FIFO of the credits relies on.

- Directed packets (full rate; with 20% input gaps, port ready 60%, completion ready 70%;
  and again after a reset with jobs in flight): TCP and UDP over IPv4 with IHL 5, 10, 15 and
  TCP options, with every combination of offloads and VLAN insertion; TCP and UDP over IPv6
  with 0 to 4 extension headers (hop-by-hop, destination, routing), with insertion, and with
  ``ip_csum`` (malformed); routing headers, TCP and UDP, each with and without insertion and
  without a request: type 2 with segments left 0 and 1, type 4 (Segment List[0]) with
  segments left 2 behind a hop-by-hop header, two tags with a UDP result of zero, a longer
  packet, and malformed: type 4 without an address, types 0 and 3, two routing headers with
  segments left; extension headers past the Compact window; IPv6 fragment header
  and IPv4 fragment; one and two tags present, and a tag inserted in front; UDP results of
  zero (FFFF) over IPv4 and IPv6; short frames (1, 14, 42, 59, 60 bytes, a 46-byte UDP
  frame) padded; malformed requests (ARP with ``l4_csum`` or ``ip_csum``, IHL 4, TCP data
  offset 4, UDP length mismatch, IP length beyond the frame, frame longer than the datagram,
  truncated header, insertion into a 10-byte packet); 1,518 and 1,522 bytes with and without
  insertion, 1,523 and 3,000 bytes (too long), ``tso`` without ``seg`` at 1,054 (sent) and
  1,523 bytes (too long); read errors (short, long, and too long); flush metas; every length
  from 1 byte to the window plus four beats.
- Random packets: 1,600 jobs in four phases (random gaps up to 30%, port and completion
  ready down to 20-30%), random tags, IPv4 options, IPv6 extension headers (their routing
  headers with segments left 0, type 2, type 4, or a type or length not taken), TCP options,
  lengths, offload flags, insertion, TSO flag, read errors and flushes.
- Source address check: four functions (check disabled; untagged allowed; tagged only; no
  valid entry), packets and large sends with 0, 1 and 2 tags, with and without insertion,
  every frame first with its own random source MAC and VLAN, then made to match an entry;
  frames of 12 to 16 bytes of a checked function.
- Large sends, directed (full rate, then under back-pressure): payloads of 1, 2, 63, 64,
  1,459, 1,460, 1,461, 2,921 and 10,000 bytes over IPv4 (IHL 5; IHL 15 with TCP options and
  insertion at the largest MSS) and IPv6 (0 to 2 tags, hop-by-hop and destination options
  headers) at odd MSS; sends over IPv6 with a type 2 routing header (segments left 1, with
  and without insertion) and with a type 4 one (segments left 2, one tag, insertion), every
  segment's checksum over the final destination, and with a type 0 one (``TXS_TSO_BAD``);
  64 KB sends over IPv4 at 1,460 and over IPv6 with an extension header
  at 1,001 with insertion; MSS 64 and 65 with final segments of one byte; header mismatches
  (header length a word too long or short, with insertion, UDP, IPv4 fragment, IPv6 fragment
  header, not IP, extension headers past the Compact window), each refused as
  ``TXS_TSO_BAD`` with its later segments dropped silently; ``tso_bad`` metas; read errors in
  segment 0, 1 and 2 with the later segments as flushes or as data; a queue disabled,
  stopped or scrubbed in mid-send (later segments as data or flushes, no completion) and the
  context reused at once; four sends back to back on one context with the smallest
  segments.
- Large sends, random: 160 sends in four phases, interleaved at segment boundaries with
  packets, refused sends and flushes, up to ``tso_ctx`` sends in progress, a freed context
  taken again first; random headers (tags, IPv4 options, IPv6 extension headers, TCP
  options), insertion, MSS from 64 (odd values included) to the largest the header allows,
  payloads from 1 byte to 6,000 (64 KB in the last phase), read errors, header length
  mismatches, random source check tables; random gaps and back-pressure.
- Reset under traffic: reset asserted with random jobs and large sends in flight under
  back-pressure, then the directed packet list again from the clean state.
- Latency: 60 single frames on an idle port, including frames that end in the last window
  beat or just after it; Dual fails above 24 cycles. A 64 KB send at MSS 1460: fails below
  the port's line rate or (Dual) with a segment above 24 cycles.
- Throughput: 100 back-to-back 1,518-byte frames.
- Tunnels (last phase; reference ``txoff_tun_pkg``, written from the host interface page
  and section "Tunnel offload", builds VXLAN and GENEVE packets around ``txoff_pkt_pkg``'s
  inner frames and computes the expected frame byte by byte: outer and inner parse, the
  inner IPv4 header, inner L4, outer UDP and outer IPv4 checksums in that order, over the
  whole datagrams): directed at full rate and again with 20% input gaps, port ready 60%,
  completion ready 70%: each tunnel over outer IPv4 (IHL 5 and 15) and IPv6 (two extension
  headers), two outer tags, inner IPv4 (with options) and IPv6, inner tag, TCP (with
  options) and UDP, GENEVE options of 0 to 3 words and the window's largest, every
  combination of the four checksum requests, VLAN insertion; an outer type 2 routing
  header with segments left 1 (the outer UDP checksum over its address); inner UDP results of 0000
  (FFFF); frames longer than the window; malformed: VXLAN without the I flag, GENEVE
  version 1 or Protocol Type 0800, outer UDP length mismatch, outer IPv4 fragment, the
  other tunnel type, ``tun`` = 3 (with and without a request), ``iip_csum`` on inner IPv6,
  an inner request over outer IPv6 without ``l4_csum``; a tunneled large send of three
  segments (refused, later segments silent). Then 300 random tunneled packets mixed with
  plain ones under random back-pressure.

The suite runs seed 1 of both (``make build/unit/txoff/result``, ``txoff_compact``, with the
coverage flags); both pass in the ``.ci/run`` of commit 36c5e2d. On the RTL of commit
924d527 Compact seed 1 checks 7,502 jobs, 4,741 frames and 5,400 completions: latency at
most 24 cycles, throughput 9,500 beats in 9,501 cycles, the 64 KB send 95 cycles per
segment (latency at most 22). Figures of the RTL of commit 359cb74 (the unit with the
tunnel offload), seeds 1 to 3 on both configurations (built
without the coverage flags): Dual latency at most 21 cycles, Compact 23 and 24; throughput
2,400 beats in 2,401 cycles on Dual, 9,500 in 9,501 on Compact; the 64 KB send 24 cycles per
segment on Dual (latency at most 15), 95 on Compact (at most 23). Planted faults (on copies),
each caught on seed 1: the outer UDP sum adding the inner IPv4 header checksum field as
written instead of as inserted (Compact, in the first tunnel phase: the outer UDP checksum
bytes of a frame differ); on the RTL of commit f79c07a and before (not planted on this
version's), the incremental update given the template's sum as the new value (wrong IPv4 header
checksum), FIN and PSH kept on every segment, later segments of a failed send not dropped,
an untagged frame passing a check without ``untagged_ok``. Not tested here: a real txdma in
front (the test's driver follows the interface), frames over 3,000 bytes that are not large
sends, and a random initial state; timing is in "Timing" above.
